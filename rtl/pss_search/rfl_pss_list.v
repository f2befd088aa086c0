// PSS frequency offset and peak list

module rfl_pss_list (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         srst,
    input  wire         srch_clear,
    input  wire         srch_mu,
    input  wire [ 31:0] srch_time0,
    input  wire         peak_valid,
    output wire         peak_ready,
    input  wire [  1:0] peak_nid2,
    input  wire [ 21:0] peak_index,
    input  wire [  9:0] peak_pos,
    input  wire [ 15:0] peak_metric,
    input  wire [ 51:0] peak_phase,
    output reg          pss_cand_valid,
    output reg  [  1:0] pss_cand_entry,
    output reg  [ 31:0] pss_cand_time,
    output reg  [  9:0] pss_cand_pos,
    output reg  [  1:0] pss_cand_nid2,
    output reg  [ 15:0] pss_cand_rot,
    output reg  [ 15:0] pss_cand_metric,
    output reg  [  3:0] pss_peak_valid,
    output wire [127:0] pss_peak_time,
    output wire [  7:0] pss_peak_nid2,
    output wire [127:0] pss_peak_ffo,
    output wire [ 63:0] pss_peak_metric,
    output reg  [  3:0] pss_peak_new,
    output wire         list_idle
);

  `include "rfl_defs.vh"

  localparam integer LS_PH_W = 26;
  localparam integer LS_NORM_W = 15;
  localparam integer LS_XY_W = 18;
  localparam integer LS_ANG_W = 18;
  localparam integer LS_STEPS = 16;
  localparam integer LS_STEP_W = 4;
  localparam integer LS_IDX_W = 22;
  // A segment step is 64 SSB-rate samples, so the rotation is angle / 64
  localparam integer LS_ROT_SHIFT = LS_ANG_W - RFL_SSB_ROT_W + 6;
  localparam integer LS_NPEAK = RFL_PSS_NPEAK;
  localparam [LS_ANG_W-1:0] LS_HALF_TURN = 18'h20000;
  localparam [LS_ANG_W-1:0] LS_ROT_HALF = 18'h00080;
  localparam [LS_STEP_W-1:0] LS_STEP_LAST = 4'd15;

  localparam [2:0] LS_IDLE = 3'd0;
  localparam [2:0] LS_NORM = 3'd1;
  localparam [2:0] LS_TURN = 3'd2;
  localparam [2:0] LS_ITER = 3'd3;
  localparam [2:0] LS_RANK = 3'd4;
  localparam [2:0] LS_WRITE = 3'd5;

  reg [2:0] ls_state;
  reg [LS_STEP_W-1:0] ls_step;
  reg [1:0] ls_nid2;
  reg [LS_IDX_W-1:0] ls_index;
  reg [RFL_CAP_AW-1:0] ls_pos;
  reg [RFL_METRIC_W-1:0] ls_metric;
  reg signed [LS_PH_W-1:0] ls_re;
  reg signed [LS_PH_W-1:0] ls_im;
  reg signed [LS_XY_W-1:0] ls_x;
  reg signed [LS_XY_W-1:0] ls_y;
  reg [LS_ANG_W-1:0] ls_angle;
  reg [2:0] ls_rank;

  assign peak_ready = (ls_state == LS_IDLE);

  // Normalize until both parts fit the CORDIC input width
  wire [LS_PH_W-LS_NORM_W:0] ls_re_top = ls_re[LS_PH_W-1:LS_NORM_W-1];
  wire [LS_PH_W-LS_NORM_W:0] ls_im_top = ls_im[LS_PH_W-1:LS_NORM_W-1];
  wire ls_re_fits = (ls_re_top == {(LS_PH_W - LS_NORM_W + 1) {1'b0}}) ||
      (ls_re_top == {(LS_PH_W - LS_NORM_W + 1) {1'b1}});
  wire ls_im_fits = (ls_im_top == {(LS_PH_W - LS_NORM_W + 1) {1'b0}}) ||
      (ls_im_top == {(LS_PH_W - LS_NORM_W + 1) {1'b1}});
  wire signed [LS_XY_W-1:0] ls_re_short = {
    {(LS_XY_W - LS_NORM_W) {ls_re[LS_NORM_W-1]}}, ls_re[LS_NORM_W-1:0]
  };
  wire signed [LS_XY_W-1:0] ls_im_short = {
    {(LS_XY_W - LS_NORM_W) {ls_im[LS_NORM_W-1]}}, ls_im[LS_NORM_W-1:0]
  };

  // Vectoring iteration
  wire [15:0] ls_atan;

  rfl_pss_atan_rom u_atan (
      .rom_step (ls_step),
      .rom_angle(ls_atan)
  );

  wire signed [LS_XY_W-1:0] ls_x_shift = ls_x >>> ls_step;
  wire signed [LS_XY_W-1:0] ls_y_shift = ls_y >>> ls_step;
  wire ls_down = !ls_y[LS_XY_W-1];
  wire [LS_ANG_W-1:0] ls_atan_ext = {{(LS_ANG_W - 16) {1'b0}}, ls_atan};

  // Rank among the kept peaks, ties to the earlier peak
  reg [RFL_METRIC_W-1:0] ls_list_metric[0:LS_NPEAK-1];
  reg [RFL_TIME_W-1:0] ls_list_time[0:LS_NPEAK-1];
  reg [1:0] ls_list_nid2[0:LS_NPEAK-1];
  reg [RFL_PSS_FFO_W-1:0] ls_list_ffo[0:LS_NPEAK-1];
  reg [2:0] ls_rank_count;
  integer e;

  always @(*) begin
    ls_rank_count = 3'd0;
    for (e = 0; e < LS_NPEAK; e = e + 1) begin
      if (pss_peak_valid[e] && (ls_list_metric[e] >= ls_metric)) begin
        ls_rank_count = ls_rank_count + 1'b1;
      end
    end
  end

  // Entries from the rank down move one place, the last one falls out
  reg [LS_NPEAK-1:0] ls_valid_next;
  reg [LS_NPEAK-1:0] ls_new_mask;

  always @(*) begin
    ls_valid_next = pss_peak_valid;
    ls_new_mask   = {LS_NPEAK{1'b0}};
    for (e = 0; e < LS_NPEAK; e = e + 1) begin
      if (e[2:0] == ls_rank) begin
        ls_valid_next[e] = 1'b1;
        ls_new_mask[e]   = 1'b1;
      end
    end
    for (e = 1; e < LS_NPEAK; e = e + 1) begin
      if ((e[2:0] > ls_rank) && pss_peak_valid[e-1]) begin
        ls_valid_next[e] = 1'b1;
        ls_new_mask[e]   = 1'b1;
      end
    end
  end

  // Results of the peak
  wire signed [RFL_PSS_FFO_W-1:0] ls_angle_ext = {
    {(RFL_PSS_FFO_W - LS_ANG_W) {ls_angle[LS_ANG_W-1]}}, ls_angle
  };
  wire [RFL_PSS_FFO_W-1:0] ls_ffo = srch_mu ? (ls_angle_ext <<< 6) : (ls_angle_ext <<< 5);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LS_ANG_W-1:0] ls_angle_round = ls_angle + LS_ROT_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [LS_ANG_W-LS_ROT_SHIFT-1:0] ls_rot_short = ls_angle_round[LS_ANG_W-1:LS_ROT_SHIFT];
  wire signed [RFL_SSB_ROT_W-1:0] ls_rot = {
    {(RFL_SSB_ROT_W - LS_ANG_W + LS_ROT_SHIFT) {ls_rot_short[LS_ANG_W-LS_ROT_SHIFT-1]}},
    ls_rot_short
  };
  wire [RFL_TIME_W-1:0] ls_index_ext = {{(RFL_TIME_W - LS_IDX_W) {1'b0}}, ls_index};
  wire [RFL_TIME_W-1:0] ls_time = srch_time0 + (srch_mu ? (ls_index_ext << 3) : (ls_index_ext << 4));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_state <= LS_IDLE;
      ls_step <= {LS_STEP_W{1'b0}};
      pss_peak_valid <= {LS_NPEAK{1'b0}};
      pss_peak_new <= {LS_NPEAK{1'b0}};
      pss_cand_valid <= 1'b0;
    end else if (srst || srch_clear) begin
      ls_state <= LS_IDLE;
      ls_step <= {LS_STEP_W{1'b0}};
      pss_peak_valid <= {LS_NPEAK{1'b0}};
      pss_peak_new <= {LS_NPEAK{1'b0}};
      pss_cand_valid <= 1'b0;
    end else begin
      pss_peak_new   <= {LS_NPEAK{1'b0}};
      pss_cand_valid <= 1'b0;
      case (ls_state)
        LS_IDLE: begin
          if (peak_valid) begin
            ls_state <= LS_NORM;
          end
        end
        LS_NORM: begin
          if (ls_re_fits && ls_im_fits) begin
            ls_state <= LS_TURN;
          end
        end
        LS_TURN: begin
          ls_state <= LS_ITER;
          ls_step  <= {LS_STEP_W{1'b0}};
        end
        LS_ITER: begin
          ls_step <= ls_step + 1'b1;
          if (ls_step == LS_STEP_LAST) begin
            ls_state <= LS_RANK;
          end
        end
        LS_RANK: begin
          ls_state <= LS_WRITE;
        end
        default: begin
          ls_state <= LS_IDLE;
          if (!ls_rank[2]) begin
            pss_cand_valid <= 1'b1;
            pss_peak_valid <= ls_valid_next;
            pss_peak_new   <= ls_new_mask;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    case (ls_state)
      LS_IDLE: begin
        if (peak_valid) begin
          ls_nid2 <= peak_nid2;
          ls_index <= peak_index;
          ls_pos <= peak_pos;
          ls_metric <= peak_metric;
          ls_re <= peak_phase[LS_PH_W-1:0];
          ls_im <= peak_phase[2*LS_PH_W-1:LS_PH_W];
        end
      end
      LS_NORM: begin
        if (!(ls_re_fits && ls_im_fits)) begin
          ls_re <= ls_re >>> 1;
          ls_im <= ls_im >>> 1;
        end
      end
      LS_TURN: begin
        // Start in the right half plane
        if (ls_re_short < 0) begin
          ls_x <= -ls_re_short;
          ls_y <= -ls_im_short;
          ls_angle <= LS_HALF_TURN;
        end else begin
          ls_x <= ls_re_short;
          ls_y <= ls_im_short;
          ls_angle <= {LS_ANG_W{1'b0}};
        end
      end
      LS_ITER: begin
        if (ls_down) begin
          ls_x <= ls_x + ls_y_shift;
          ls_y <= ls_y - ls_x_shift;
          ls_angle <= ls_angle + ls_atan_ext;
        end else begin
          ls_x <= ls_x - ls_y_shift;
          ls_y <= ls_y + ls_x_shift;
          ls_angle <= ls_angle - ls_atan_ext;
        end
      end
      LS_RANK: begin
        ls_rank <= ls_rank_count;
      end
      default: begin
        if (!ls_rank[2]) begin
          for (e = 1; e < LS_NPEAK; e = e + 1) begin
            if (e[2:0] > ls_rank) begin
              ls_list_metric[e] <= ls_list_metric[e-1];
              ls_list_time[e] <= ls_list_time[e-1];
              ls_list_nid2[e] <= ls_list_nid2[e-1];
              ls_list_ffo[e] <= ls_list_ffo[e-1];
            end
          end
          ls_list_metric[ls_rank[RFL_PSS_ENTRY_W-1:0]] <= ls_metric;
          ls_list_time[ls_rank[RFL_PSS_ENTRY_W-1:0]] <= ls_time;
          ls_list_nid2[ls_rank[RFL_PSS_ENTRY_W-1:0]] <= ls_nid2;
          ls_list_ffo[ls_rank[RFL_PSS_ENTRY_W-1:0]] <= ls_ffo;
          pss_cand_entry <= ls_rank[RFL_PSS_ENTRY_W-1:0];
          pss_cand_time <= ls_time;
          pss_cand_pos <= ls_pos;
          pss_cand_nid2 <= ls_nid2;
          pss_cand_rot <= ls_rot;
          pss_cand_metric <= ls_metric;
        end
      end
    endcase
  end

  genvar g;
  generate
    for (g = 0; g < LS_NPEAK; g = g + 1) begin : g_entry
      assign pss_peak_time[g*RFL_TIME_W+:RFL_TIME_W] = ls_list_time[g];
      assign pss_peak_nid2[g*RFL_NID2_W+:RFL_NID2_W] = ls_list_nid2[g];
      assign pss_peak_ffo[g*RFL_PSS_FFO_W+:RFL_PSS_FFO_W] = ls_list_ffo[g];
      assign pss_peak_metric[g*RFL_METRIC_W+:RFL_METRIC_W] = ls_list_metric[g];
    end
  endgenerate

  assign list_idle = (ls_state == LS_IDLE) && !peak_valid;

endmodule
