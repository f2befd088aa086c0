// PDCCH least squares and interpolation

module rfl_chest_pdcch_dp (
    clk,
    rst_n,
    srst,
    pdc_dp_full,
    pdc_dp_bexp0,
    pdc_dp_bexp1,
    pdc_dp_exp0,
    pdc_dp_exp,
    pdc_dp_sexp,
    pdc_dp_flush,
    pdc_dp_in_valid,
    pdc_dp_in_y0,
    pdc_dp_in_y1,
    pdc_dp_in_pilot,
    pdc_dp_in_ahead,
    pdc_dp_in_j,
    pdc_dp_in_kp,
    pdc_dp_in_rb_first,
    pdc_dp_in_prev_ok,
    pdc_dp_in_next_ok,
    pdc_dp_in_last,
    pdc_dp_in_sc,
    pdc_dp_in_seq,
    pdc_ls_valid,
    pdc_ls_res_ok,
    pdc_ls_l0,
    pdc_ls_l1,
    pdc_item_valid,
    pdc_item_sc,
    pdc_item_y0,
    pdc_item_y1,
    pdc_item_h0,
    pdc_item_h1,
    pdc_item_last,
    pdc_dp_busy
);

  `include "rfl_defs.vh"

  localparam integer LS_W = 13;
  localparam integer LS_CPLX_W = 2 * LS_W;
  localparam integer NUM_W = 16;
  localparam integer PROD_W = 26;
  localparam integer SH_W = 5;
  localparam integer J_W = 4;
  localparam integer NLANE = 4;
  localparam integer HSTAGE = 4;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire pdc_dp_full;
  input wire [RFL_EXP_W-1:0] pdc_dp_bexp0;
  input wire [RFL_EXP_W-1:0] pdc_dp_bexp1;
  input wire [RFL_TUSER_EXP_W-1:0] pdc_dp_exp0;
  input wire [RFL_TUSER_EXP_W-1:0] pdc_dp_exp;
  input wire [RFL_EXP_W-1:0] pdc_dp_sexp;
  input wire pdc_dp_flush;
  input wire pdc_dp_in_valid;
  input wire [RFL_CPLX_W-1:0] pdc_dp_in_y0;
  input wire [RFL_CPLX_W-1:0] pdc_dp_in_y1;
  input wire pdc_dp_in_pilot;
  input wire pdc_dp_in_ahead;
  input wire [J_W-1:0] pdc_dp_in_j;
  input wire [1:0] pdc_dp_in_kp;
  input wire pdc_dp_in_rb_first;
  input wire pdc_dp_in_prev_ok;
  input wire pdc_dp_in_next_ok;
  input wire pdc_dp_in_last;
  input wire [RFL_SC_W-1:0] pdc_dp_in_sc;
  input wire [1:0] pdc_dp_in_seq;
  output reg pdc_ls_valid;
  output reg pdc_ls_res_ok;
  output reg [LS_CPLX_W-1:0] pdc_ls_l0;
  output reg [LS_CPLX_W-1:0] pdc_ls_l1;
  output wire pdc_item_valid;
  output wire [RFL_SC_W-1:0] pdc_item_sc;
  output wire [RFL_CPLX_W-1:0] pdc_item_y0;
  output wire [RFL_CPLX_W-1:0] pdc_item_y1;
  output wire [RFL_CPLX_W-1:0] pdc_item_h0;
  output wire [RFL_CPLX_W-1:0] pdc_item_h1;
  output wire pdc_item_last;
  output wire pdc_dp_busy;

  // Round a stored part to the exponent asked for, ties upward
  function automatic [RFL_IQ_W-1:0] round_part;
    input [RFL_IQ_W-1:0] part;
    input [SH_W-1:0] shift;
    reg signed [RFL_IQ_W:0] wide;
    reg [RFL_IQ_W:0] half;
    reg [SH_W-1:0] amount;
    begin
      amount = (shift > 5'd12) ? 5'd12 : shift;
      half = (amount == {SH_W{1'b0}}) ? {(RFL_IQ_W + 1) {1'b0}} :
          {{RFL_IQ_W{1'b0}}, 1'b1} << (amount - 5'd1);
      wide = $signed({part[RFL_IQ_W-1], part}) + $signed(half);
      wide = wide >>> amount;
      round_part = wide[RFL_IQ_W-1:0];
    end
  endfunction

  // Least squares times sqrt(2): y (a - jb) with a, b = 1 - 2c
  function automatic [LS_CPLX_W-1:0] ls_times_root2;
    input [RFL_CPLX_W-1:0] y;
    input [1:0] seq;
    reg signed [LS_W-1:0] yi;
    reg signed [LS_W-1:0] yq;
    reg signed [LS_W-1:0] li;
    reg signed [LS_W-1:0] lq;
    begin
      yi = {y[RFL_IQ_W-1], y[RFL_IQ_W-1:0]};
      yq = {y[RFL_CPLX_W-1], y[RFL_CPLX_W-1:RFL_IQ_W]};
      case (seq)
        2'b00: begin
          li = yi + yq;
          lq = yq - yi;
        end
        2'b01: begin
          li = yq - yi;
          lq = -yq - yi;
        end
        2'b10: begin
          li = yi - yq;
          lq = yq + yi;
        end
        default: begin
          li = -yi - yq;
          lq = yi - yq;
        end
      endcase
      ls_times_root2 = {lq, li};
    end
  endfunction

  // Weight a part by 0 to 4 quarters
  function automatic signed [NUM_W-1:0] times_w;
    input signed [LS_W-1:0] part;
    input [2:0] weight;
    reg signed [NUM_W-1:0] wide;
    begin
      wide = {{(NUM_W - LS_W) {part[LS_W-1]}}, part};
      case (weight)
        3'd0: times_w = {NUM_W{1'b0}};
        3'd1: times_w = wide;
        3'd2: times_w = wide <<< 1;
        3'd3: times_w = (wide <<< 1) + wide;
        default: times_w = wide <<< 2;
      endcase
    end
  endfunction

  // Stage 1: round both antennas, pilots to E0 and data to E
  wire [SH_W-1:0] sh0 = pdc_dp_in_pilot ? (pdc_dp_exp0 - {1'b0, pdc_dp_bexp0}) :
      (pdc_dp_exp - {1'b0, pdc_dp_bexp0});
  wire [SH_W-1:0] sh1 = pdc_dp_in_pilot ? (pdc_dp_exp0 - {1'b0, pdc_dp_bexp1}) :
      (pdc_dp_exp - {1'b0, pdc_dp_bexp1});

  reg s1_valid;
  reg s1_pilot;
  reg s1_ahead;
  reg [J_W-1:0] s1_j;
  reg [1:0] s1_kp;
  reg s1_rb_first;
  reg s1_prev_ok;
  reg s1_next_ok;
  reg s1_last;
  reg [RFL_SC_W-1:0] s1_sc;
  reg [1:0] s1_seq;
  reg [RFL_CPLX_W-1:0] s1_y0;
  reg [RFL_CPLX_W-1:0] s1_y1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (srst || pdc_dp_flush) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= pdc_dp_in_valid;
    end
  end

  always @(posedge clk) begin
    if (pdc_dp_in_valid) begin
      s1_pilot <= pdc_dp_in_pilot;
      s1_ahead <= pdc_dp_in_ahead;
      s1_j <= pdc_dp_in_j;
      s1_kp <= pdc_dp_in_kp;
      s1_rb_first <= pdc_dp_in_rb_first;
      s1_prev_ok <= pdc_dp_in_prev_ok;
      s1_next_ok <= pdc_dp_in_next_ok;
      s1_last <= pdc_dp_in_last;
      s1_sc <= pdc_dp_in_sc;
      s1_seq <= pdc_dp_in_seq;
      s1_y0 <= {
        round_part(pdc_dp_in_y0[RFL_CPLX_W-1:RFL_IQ_W], sh0),
        round_part(pdc_dp_in_y0[RFL_IQ_W-1:0], sh0)
      };
      s1_y1 <= {
        round_part(pdc_dp_in_y1[RFL_CPLX_W-1:RFL_IQ_W], sh1),
        round_part(pdc_dp_in_y1[RFL_IQ_W-1:0], sh1)
      };
    end
  end

  // Stage 2: pilot estimates, kept per RB for the data that follows
  wire [LS_CPLX_W-1:0] s1_l0 = ls_times_root2(s1_y0, s1_seq);
  wire [LS_CPLX_W-1:0] s1_l1 = ls_times_root2(s1_y1, s1_seq);

  reg [2*LS_CPLX_W-1:0] pil_p9_prev;
  reg [2*LS_CPLX_W-1:0] pil_p1;
  reg [2*LS_CPLX_W-1:0] pil_p5;
  reg [2*LS_CPLX_W-1:0] pil_p9;
  reg [2*LS_CPLX_W-1:0] pil_p1_next;
  reg pil_p1_fresh;

  wire pil_write = s1_valid && s1_pilot && pdc_dp_full && !s1_ahead;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pdc_ls_valid <= 1'b0;
      pil_p1_fresh <= 1'b0;
    end else if (srst || pdc_dp_flush) begin
      pdc_ls_valid <= 1'b0;
      pil_p1_fresh <= 1'b0;
    end else begin
      pdc_ls_valid <= s1_valid && s1_pilot && !pdc_dp_full;
      if (pil_write && s1_j == 4'd1) begin
        pil_p1_fresh <= 1'b1;
      end else if (pil_write && s1_j == 4'd5) begin
        pil_p1_fresh <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s1_valid && s1_pilot) begin
      pdc_ls_res_ok <= (s1_kp == 2'd2) || !s1_rb_first;
      pdc_ls_l0 <= s1_l0;
      pdc_ls_l1 <= s1_l1;
    end
    if (s1_valid && s1_pilot && pdc_dp_full) begin
      if (s1_ahead) begin
        pil_p1_next <= {s1_l1, s1_l0};
      end else if (s1_j == 4'd1) begin
        pil_p1 <= {s1_l1, s1_l0};
      end else if (s1_j == 4'd5) begin
        // Every RB after the first takes its pilot 1 from the read ahead
        pil_p5 <= {s1_l1, s1_l0};
        if (!pil_p1_fresh) begin
          pil_p9_prev <= pil_p9;
          pil_p1 <= pil_p1_next;
        end
      end else begin
        pil_p9 <= {s1_l1, s1_l0};
      end
    end
  end

  // Choose the two pilots and the weight of the upper one in quarters
  reg [2*LS_CPLX_W-1:0] pick_lo;
  reg [2*LS_CPLX_W-1:0] pick_hi;
  reg [2:0] pick_w;
  always @(*) begin
    pick_lo = pil_p1;
    pick_hi = pil_p5;
    pick_w  = 3'd0;
    case (s1_j)
      4'd0: begin
        pick_lo = pil_p9_prev;
        pick_hi = pil_p1;
        pick_w  = s1_prev_ok ? 3'd3 : 3'd4;
      end
      4'd2, 4'd3, 4'd4: begin
        pick_lo = pil_p1;
        pick_hi = pil_p5;
        pick_w  = s1_j[2:0] - 3'd1;
      end
      4'd6, 4'd7, 4'd8: begin
        pick_lo = pil_p5;
        pick_hi = pil_p9;
        pick_w  = s1_j[2:0] + 3'd3;
      end
      default: begin
        pick_lo = pil_p9;
        pick_hi = pil_p1_next;
        pick_w  = s1_next_ok ? {1'b0, s1_j[1:0]} - 3'd1 : 3'd0;
      end
    endcase
  end

  // The stage-2 pilot write and a following data RE never meet in one cycle
  // on the same register, because two reads separate them in every RB.
  reg s2_valid;
  reg [2*LS_CPLX_W-1:0] s2_lo;
  reg [2*LS_CPLX_W-1:0] s2_hi;
  reg [2:0] s2_w;
  reg [RFL_SC_W-1:0] s2_sc;
  reg [RFL_CPLX_W-1:0] s2_y0;
  reg [RFL_CPLX_W-1:0] s2_y1;
  reg s2_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else if (srst || pdc_dp_flush) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid && !s1_pilot && pdc_dp_full;
    end
  end

  always @(posedge clk) begin
    if (s1_valid && !s1_pilot) begin
      s2_lo <= pick_lo;
      s2_hi <= pick_hi;
      s2_w <= pick_w;
      s2_sc <= s1_sc;
      s2_y0 <= s1_y0;
      s2_y1 <= s1_y1;
      s2_last <= s1_last;
    end
  end

  // Stage 3: four quarters of the interpolated estimate, per lane
  wire [2:0] s2_w_lo = 3'd4 - s2_w;
  reg s3_valid;
  reg [NLANE*NUM_W-1:0] s3_num;
  reg [RFL_SC_W-1:0] s3_sc;
  reg [RFL_CPLX_W-1:0] s3_y0;
  reg [RFL_CPLX_W-1:0] s3_y1;
  reg s3_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else if (srst || pdc_dp_flush) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always @(posedge clk) begin : quarters
    integer lane;
    if (s2_valid) begin
      for (lane = 0; lane < NLANE; lane = lane + 1) begin
        s3_num[lane*NUM_W+:NUM_W] <= times_w(s2_lo[lane*LS_W+:LS_W], s2_w_lo) +
            times_w(s2_hi[lane*LS_W+:LS_W], s2_w);
      end
      s3_sc   <= s2_sc;
      s3_y0   <= s2_y0;
      s3_y1   <= s2_y1;
      s3_last <= s2_last;
    end
  end

  // Stages 4 to 6: times 1/sqrt(2) as 2^-1 + 2^-3 + 2^-4 + 2^-6 + 2^-8 + 2^-14
  // + 2^-16, with 8 fractional bits and the rounding constant of the shift
  wire [SH_W-1:0] half_at = {1'b0, pdc_dp_sexp} + 5'd9;
  wire [SH_W-1:0] h_shift = {1'b0, pdc_dp_sexp} + 5'd10;
  wire [PROD_W-1:0] round_half = {{(PROD_W - 1) {1'b0}}, 1'b1} << half_at;

  reg [HSTAGE-2:0] h_valid;
  reg [NLANE*PROD_W-1:0] h4_a;
  reg [NLANE*PROD_W-1:0] h4_b;
  reg [NLANE*PROD_W-1:0] h4_c;
  reg [NLANE*PROD_W-1:0] h4_d;
  reg [NLANE*PROD_W-1:0] h5_ab;
  reg [NLANE*PROD_W-1:0] h5_cd;
  reg [NLANE*PROD_W-1:0] h6_prod;
  reg [RFL_SC_W-1:0] h_sc[0:HSTAGE-2];
  reg [RFL_CPLX_W-1:0] h_y0[0:HSTAGE-2];
  reg [RFL_CPLX_W-1:0] h_y1[0:HSTAGE-2];
  reg [HSTAGE-2:0] h_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_valid <= {(HSTAGE - 1) {1'b0}};
    end else if (srst || pdc_dp_flush) begin
      h_valid <= {(HSTAGE - 1) {1'b0}};
    end else begin
      h_valid <= {h_valid[HSTAGE-3:0], s3_valid};
    end
  end

  always @(posedge clk) begin : root_half
    integer lane;
    integer stage;
    reg signed [PROD_W-1:0] num;
    for (lane = 0; lane < NLANE; lane = lane + 1) begin
      num = {{(PROD_W - NUM_W) {s3_num[lane*NUM_W+NUM_W-1]}}, s3_num[lane*NUM_W+:NUM_W]};
      h4_a[lane*PROD_W+:PROD_W] <= (num <<< 7) + (num <<< 5);
      h4_b[lane*PROD_W+:PROD_W] <= (num <<< 4) + (num <<< 2);
      h4_c[lane*PROD_W+:PROD_W] <= num + (num >>> 6);
      h4_d[lane*PROD_W+:PROD_W] <= (num >>> 8) + $signed(round_half);
      h5_ab[lane*PROD_W+:PROD_W] <= h4_a[lane*PROD_W+:PROD_W] + h4_b[lane*PROD_W+:PROD_W];
      h5_cd[lane*PROD_W+:PROD_W] <= h4_c[lane*PROD_W+:PROD_W] + h4_d[lane*PROD_W+:PROD_W];
      h6_prod[lane*PROD_W+:PROD_W] <= h5_ab[lane*PROD_W+:PROD_W] + h5_cd[lane*PROD_W+:PROD_W];
    end
    h_sc[0]   <= s3_sc;
    h_y0[0]   <= s3_y0;
    h_y1[0]   <= s3_y1;
    h_last[0] <= s3_last;
    for (stage = 1; stage < HSTAGE - 1; stage = stage + 1) begin
      h_sc[stage]   <= h_sc[stage-1];
      h_y0[stage]   <= h_y0[stage-1];
      h_y1[stage]   <= h_y1[stage-1];
      h_last[stage] <= h_last[stage-1];
    end
  end

  // Stage 7: shift to the packet exponent
  reg s7_valid;
  reg [RFL_SC_W-1:0] s7_sc;
  reg [RFL_CPLX_W-1:0] s7_y0;
  reg [RFL_CPLX_W-1:0] s7_y1;
  reg [NLANE*RFL_IQ_W-1:0] s7_h;
  reg s7_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s7_valid <= 1'b0;
    end else if (srst || pdc_dp_flush) begin
      s7_valid <= 1'b0;
    end else begin
      s7_valid <= h_valid[HSTAGE-2];
    end
  end

  // Only the low 12 bits remain after the shift
  /* verilator lint_off UNUSEDSIGNAL */
  always @(posedge clk) begin : to_exponent
    integer lane;
    reg signed [PROD_W-1:0] prod;
    if (h_valid[HSTAGE-2]) begin
      for (lane = 0; lane < NLANE; lane = lane + 1) begin
        prod = $signed(h6_prod[lane*PROD_W+:PROD_W]) >>> h_shift;
        s7_h[lane*RFL_IQ_W+:RFL_IQ_W] <= prod[RFL_IQ_W-1:0];
      end
      s7_sc   <= h_sc[HSTAGE-2];
      s7_y0   <= h_y0[HSTAGE-2];
      s7_y1   <= h_y1[HSTAGE-2];
      s7_last <= h_last[HSTAGE-2];
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  assign pdc_item_valid = s7_valid;
  assign pdc_item_sc = s7_sc;
  assign pdc_item_y0 = s7_y0;
  assign pdc_item_y1 = s7_y1;
  assign pdc_item_h0 = s7_h[0+:RFL_CPLX_W];
  assign pdc_item_h1 = s7_h[RFL_CPLX_W+:RFL_CPLX_W];
  assign pdc_item_last = s7_last;
  assign pdc_dp_busy = s1_valid || pdc_ls_valid || s2_valid || s3_valid || (|h_valid) || s7_valid;

endmodule
