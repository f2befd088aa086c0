// PSS metric normalization and peak picking

module rfl_pss_peak (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        srch_clear,
    input  wire        srch_flush,
    input  wire [15:0] srch_thresh,
    input  wire [ 7:0] srch_spacing,
    input  wire        met_valid,
    output wire        met_ready,
    input  wire [24:0] met_num,
    input  wire [23:0] met_energy,
    input  wire [51:0] met_phase,
    input  wire [ 1:0] met_nid2,
    input  wire [21:0] met_index,
    input  wire [ 9:0] met_pos,
    output reg         div_valid,
    output wire [15:0] div_metric,
    output wire [ 1:0] div_nid2,
    output wire [21:0] div_index,
    output wire        peak_valid,
    input  wire        peak_ready,
    output wire [ 1:0] peak_nid2,
    output wire [21:0] peak_index,
    output wire [ 9:0] peak_pos,
    output wire [15:0] peak_metric,
    output wire [51:0] peak_phase,
    output wire        peak_idle
);

  `include "rfl_defs.vh"

  localparam integer PK_NUM_W = 25;
  localparam integer PK_E_W = 24;
  localparam integer PK_DEN_W = PK_E_W + 1;
  localparam integer PK_REM_W = PK_DEN_W + 1;
  localparam integer PK_M_W = RFL_METRIC_W;
  localparam integer PK_STEP_W = 5;
  localparam integer PK_IDX_W = 22;
  localparam integer PK_PH_W = 52;
  localparam integer PK_HYP = 3;
  localparam integer PK_DEPTH = 4;
  localparam integer PK_CNT_W = 3;
  localparam integer PK_TIX_W = 9;
  localparam integer PK_SP_W = RFL_PSS_SPACING_W;
  localparam [PK_M_W-1:0] PK_M_MAX = {PK_M_W{1'b1}};
  localparam [PK_STEP_W-1:0] PK_STEP_LAST = 5'd15;
  localparam [PK_CNT_W-1:0] PK_FULL = 3'd4;

  // Divider, M = num / 2E with 16 fractional bits, one quotient bit a cycle
  reg pk_div_busy;
  reg [PK_STEP_W-1:0] pk_div_step;
  reg [PK_REM_W-1:0] pk_div_rem;
  reg [PK_M_W-1:0] pk_div_quot;
  reg [PK_DEN_W-1:0] pk_div_den;
  reg [1:0] pk_div_nid2;
  reg [PK_IDX_W-1:0] pk_div_index;
  reg [RFL_CAP_AW-1:0] pk_div_pos;
  reg [PK_PH_W-1:0] pk_div_phase;
  wire pk_div_take = met_valid && met_ready;
  wire [PK_REM_W:0] pk_div_shift = {pk_div_rem, 1'b0};
  wire pk_div_ge = (pk_div_shift >= {2'b00, pk_div_den});
  // The difference is only used when it is not negative
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PK_REM_W:0] pk_div_diff = pk_div_shift - {2'b00, pk_div_den};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PK_DEN_W-1:0] pk_den = {met_energy, 1'b0};
  wire pk_div_zero = (met_energy == {PK_E_W{1'b0}});
  wire pk_div_sat = !pk_div_zero && (met_num >= pk_den);

  // One result in two cycles at most, so the two tracking stages never meet
  assign met_ready = !pk_div_busy && !div_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_div_busy <= 1'b0;
      pk_div_step <= {PK_STEP_W{1'b0}};
      div_valid   <= 1'b0;
    end else if (srst || srch_clear) begin
      pk_div_busy <= 1'b0;
      pk_div_step <= {PK_STEP_W{1'b0}};
      div_valid   <= 1'b0;
    end else begin
      div_valid <= 1'b0;
      if (pk_div_take) begin
        if (pk_div_zero || pk_div_sat) begin
          div_valid <= 1'b1;
        end else begin
          pk_div_busy <= 1'b1;
          pk_div_step <= {PK_STEP_W{1'b0}};
        end
      end else if (pk_div_busy) begin
        pk_div_step <= pk_div_step + 1'b1;
        if (pk_div_step == PK_STEP_LAST) begin
          pk_div_busy <= 1'b0;
          div_valid   <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (pk_div_take) begin
      pk_div_rem   <= {1'b0, met_num};
      pk_div_den   <= pk_den;
      pk_div_quot  <= pk_div_sat ? PK_M_MAX : {PK_M_W{1'b0}};
      pk_div_nid2  <= met_nid2;
      pk_div_index <= met_index;
      pk_div_pos   <= met_pos;
      pk_div_phase <= met_phase;
    end else if (pk_div_busy) begin
      pk_div_rem  <= pk_div_ge ? pk_div_diff[PK_REM_W-1:0] : pk_div_shift[PK_REM_W-1:0];
      pk_div_quot <= {pk_div_quot[PK_M_W-2:0], pk_div_ge};
    end
  end

  // The quotient and its window stay in place through the result cycle
  assign div_metric = pk_div_quot;
  assign div_nid2   = pk_div_nid2;
  assign div_index  = pk_div_index;

  // Peak tracking state per hypothesis: a list of metrics above the threshold,
  // each no larger than the one before it, whose first entry is the candidate
  // while it has not been beaten
  reg [PK_M_W-1:0] pk_val[0:PK_HYP*PK_DEPTH-1];
  reg [PK_TIX_W-1:0] pk_tix[0:PK_HYP*PK_DEPTH-1];
  reg [PK_CNT_W-1:0] pk_cnt[0:PK_HYP-1];
  reg [PK_HYP-1:0] pk_cand;
  reg [PK_IDX_W-1:0] pk_cand_index[0:PK_HYP-1];
  reg [RFL_CAP_AW-1:0] pk_cand_pos[0:PK_HYP-1];
  reg [PK_M_W-1:0] pk_cand_metric[0:PK_HYP-1];
  reg [PK_PH_W-1:0] pk_cand_phase[0:PK_HYP-1];

  // Stage 1: drop the oldest entry once it is more than SPACING behind
  reg pk_e_valid;
  reg [1:0] pk_e_nid2;
  reg [PK_M_W-1:0] pk_e_metric;
  reg [PK_IDX_W-1:0] pk_e_index;
  reg [RFL_CAP_AW-1:0] pk_e_pos;
  reg [PK_PH_W-1:0] pk_e_phase;
  wire [1:0] pk_h = div_nid2;
  wire [PK_TIX_W-1:0] pk_age_front = div_index[PK_TIX_W-1:0] - pk_tix[pk_h*PK_DEPTH];
  wire pk_expire = div_valid && (pk_cnt[pk_h] != {PK_CNT_W{1'b0}}) &&
      (pk_age_front > {{(PK_TIX_W - PK_SP_W) {1'b0}}, srch_spacing});

  // Stage 2: insert the new metric and confirm a candidate SPACING samples old
  wire [1:0] pk_g = pk_e_nid2;
  wire pk_above = (pk_e_metric > srch_thresh);
  reg [PK_CNT_W-1:0] pk_keep;
  integer i;

  always @(*) begin
    pk_keep = {PK_CNT_W{1'b0}};
    for (i = 0; i < PK_DEPTH; i = i + 1) begin
      if ((i[PK_CNT_W-1:0] < pk_cnt[pk_g]) && (pk_val[pk_g*PK_DEPTH+i] >= pk_e_metric)) begin
        pk_keep = pk_keep + 1'b1;
      end
    end
  end

  wire pk_new_cand = pk_e_valid && pk_above && (pk_keep == {PK_CNT_W{1'b0}});
  wire [PK_TIX_W-1:0] pk_age_cand = pk_e_index[PK_TIX_W-1:0] - pk_tix[pk_g*PK_DEPTH];
  wire pk_confirm = pk_e_valid && (pk_new_cand ? (srch_spacing == {PK_SP_W{1'b0}}) :
      (pk_cand[pk_g] && (pk_age_cand >= {{(PK_TIX_W - PK_SP_W) {1'b0}}, srch_spacing})));

  // Emission registers, one per hypothesis
  reg [PK_HYP-1:0] pk_emit;
  reg [PK_IDX_W-1:0] pk_emit_index[0:PK_HYP-1];
  reg [RFL_CAP_AW-1:0] pk_emit_pos[0:PK_HYP-1];
  reg [PK_M_W-1:0] pk_emit_metric[0:PK_HYP-1];
  reg [PK_PH_W-1:0] pk_emit_phase[0:PK_HYP-1];
  wire [1:0] pk_out_h = pk_emit[0] ? 2'd0 : pk_emit[1] ? 2'd1 : 2'd2;
  wire pk_out_take = peak_valid && peak_ready;
  integer h;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_e_valid <= 1'b0;
      pk_cand <= {PK_HYP{1'b0}};
      pk_emit <= {PK_HYP{1'b0}};
      for (h = 0; h < PK_HYP; h = h + 1) begin
        pk_cnt[h] <= {PK_CNT_W{1'b0}};
      end
    end else if (srst || srch_clear) begin
      pk_e_valid <= 1'b0;
      pk_cand <= {PK_HYP{1'b0}};
      pk_emit <= {PK_HYP{1'b0}};
      for (h = 0; h < PK_HYP; h = h + 1) begin
        pk_cnt[h] <= {PK_CNT_W{1'b0}};
      end
    end else begin
      pk_e_valid <= div_valid;

      // Expiry
      if (pk_expire) begin
        pk_cnt[pk_h]  <= pk_cnt[pk_h] - 1'b1;
        pk_cand[pk_h] <= 1'b0;
      end

      // Insertion and confirmation
      if (pk_e_valid && pk_above) begin
        if (pk_new_cand) begin
          pk_cnt[pk_g]  <= 1;
          pk_cand[pk_g] <= !pk_confirm;
        end else if (pk_keep < PK_FULL) begin
          pk_cnt[pk_g] <= pk_keep + 1'b1;
          if (pk_confirm) begin
            pk_cand[pk_g] <= 1'b0;
          end
        end else if (pk_confirm) begin
          pk_cand[pk_g] <= 1'b0;
        end
      end else if (pk_confirm) begin
        pk_cand[pk_g] <= 1'b0;
      end

      // Emission of confirmed peaks, and of every open candidate at the end
      for (h = 0; h < PK_HYP; h = h + 1) begin
        if ((pk_confirm && (pk_g == h[1:0])) || (srch_flush && pk_cand[h])) begin
          pk_emit[h] <= 1'b1;
        end else if (pk_out_take && (pk_out_h == h[1:0])) begin
          pk_emit[h] <= 1'b0;
        end
      end
      if (srch_flush) begin
        pk_cand <= {PK_HYP{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    // Stage 1 shift
    if (div_valid) begin
      pk_e_nid2 <= div_nid2;
      pk_e_metric <= div_metric;
      pk_e_index <= div_index;
      pk_e_pos <= pk_div_pos;
      pk_e_phase <= pk_div_phase;
    end
    if (pk_expire) begin
      for (i = 0; i < PK_DEPTH - 1; i = i + 1) begin
        pk_val[pk_h*PK_DEPTH+i] <= pk_val[pk_h*PK_DEPTH+i+1];
        pk_tix[pk_h*PK_DEPTH+i] <= pk_tix[pk_h*PK_DEPTH+i+1];
      end
    end

    // Stage 2 write, or a later time for a full list
    if (pk_e_valid && pk_above) begin
      if (pk_keep < PK_FULL) begin
        pk_val[pk_g*PK_DEPTH+{29'd0, pk_keep}] <= pk_e_metric;
        pk_tix[pk_g*PK_DEPTH+{29'd0, pk_keep}] <= pk_e_index[PK_TIX_W-1:0];
      end else begin
        pk_tix[pk_g*PK_DEPTH+PK_DEPTH-1] <= pk_e_index[PK_TIX_W-1:0];
      end
    end
    if (pk_new_cand) begin
      pk_cand_index[pk_g]  <= pk_e_index;
      pk_cand_pos[pk_g]    <= pk_e_pos;
      pk_cand_metric[pk_g] <= pk_e_metric;
      pk_cand_phase[pk_g]  <= pk_e_phase;
    end

    // Emission data
    for (h = 0; h < PK_HYP; h = h + 1) begin
      if (pk_confirm && (pk_g == h[1:0])) begin
        pk_emit_index[h]  <= pk_new_cand ? pk_e_index : pk_cand_index[h];
        pk_emit_pos[h]    <= pk_new_cand ? pk_e_pos : pk_cand_pos[h];
        pk_emit_metric[h] <= pk_new_cand ? pk_e_metric : pk_cand_metric[h];
        pk_emit_phase[h]  <= pk_new_cand ? pk_e_phase : pk_cand_phase[h];
      end else if (srch_flush && pk_cand[h]) begin
        pk_emit_index[h]  <= pk_cand_index[h];
        pk_emit_pos[h]    <= pk_cand_pos[h];
        pk_emit_metric[h] <= pk_cand_metric[h];
        pk_emit_phase[h]  <= pk_cand_phase[h];
      end
    end
  end

  assign peak_valid = (pk_emit != {PK_HYP{1'b0}});
  assign peak_nid2 = pk_out_h;
  assign peak_index = pk_emit_index[pk_out_h];
  assign peak_pos = pk_emit_pos[pk_out_h];
  assign peak_metric = pk_emit_metric[pk_out_h];
  assign peak_phase = pk_emit_phase[pk_out_h];
  assign peak_idle = !pk_div_busy && !div_valid && !pk_e_valid;

endmodule
