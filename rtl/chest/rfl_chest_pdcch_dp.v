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
    pdc_dp_in_j,
    pdc_dp_in_kp,
    pdc_dp_in_rb_first,
    pdc_dp_in_prev_ok,
    pdc_dp_in_next_ok,
    pdc_dp_in_last,
    pdc_dp_in_seq,
    pdc_ls_valid,
    pdc_ls_res_ok,
    pdc_ls_l0,
    pdc_ls_l1,
    pdc_y_valid,
    pdc_y_y0,
    pdc_y_y1,
    pdc_y_last,
    pdc_item_valid,
    pdc_item_h0,
    pdc_item_h1,
    pdc_dp_busy
);

  `include "rfl_defs.vh"

  localparam integer LS_W = 13;
  localparam integer LS_CPLX_W = 2 * LS_W;
  localparam integer NUM_W = 16;
  localparam integer PROD_W = 26;
  localparam integer SH_W = 5;
  localparam integer J_W = 4;
  localparam integer NLANE = 2;
  localparam integer HALF_W = NLANE * LS_W;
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
  input wire [J_W-1:0] pdc_dp_in_j;
  input wire [1:0] pdc_dp_in_kp;
  input wire pdc_dp_in_rb_first;
  input wire pdc_dp_in_prev_ok;
  input wire pdc_dp_in_next_ok;
  input wire pdc_dp_in_last;
  input wire [1:0] pdc_dp_in_seq;
  output reg pdc_ls_valid;
  output reg pdc_ls_res_ok;
  output reg [LS_CPLX_W-1:0] pdc_ls_l0;
  output reg [LS_CPLX_W-1:0] pdc_ls_l1;
  output wire pdc_y_valid;
  output wire [RFL_CPLX_W-1:0] pdc_y_y0;
  output wire [RFL_CPLX_W-1:0] pdc_y_y1;
  output wire pdc_y_last;
  output wire pdc_item_valid;
  output wire [RFL_CPLX_W-1:0] pdc_item_h0;
  output wire [RFL_CPLX_W-1:0] pdc_item_h1;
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
  reg [J_W-1:0] s1_j;
  reg [1:0] s1_kp;
  reg s1_rb_first;
  reg s1_prev_ok;
  reg s1_next_ok;
  reg s1_last;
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
      s1_j <= pdc_dp_in_j;
      s1_kp <= pdc_dp_in_kp;
      s1_rb_first <= pdc_dp_in_rb_first;
      s1_prev_ok <= pdc_dp_in_prev_ok;
      s1_next_ok <= pdc_dp_in_next_ok;
      s1_last <= pdc_dp_in_last;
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

  // Stage 2: pilot estimates. Pass 2 reads every pilot just ahead of the
  // first data RE that needs it and after the last one that needs the value
  // it replaces, so one register per pilot position is enough.
  wire [  LS_CPLX_W-1:0] s1_l0 = ls_times_root2(s1_y0, s1_seq);
  wire [  LS_CPLX_W-1:0] s1_l1 = ls_times_root2(s1_y1, s1_seq);

  reg  [2*LS_CPLX_W-1:0] pil_p1;
  reg  [2*LS_CPLX_W-1:0] pil_p5;
  reg  [2*LS_CPLX_W-1:0] pil_p9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pdc_ls_valid <= 1'b0;
    end else if (srst || pdc_dp_flush) begin
      pdc_ls_valid <= 1'b0;
    end else begin
      pdc_ls_valid <= s1_valid && s1_pilot && !pdc_dp_full;
    end
  end

  always @(posedge clk) begin
    if (s1_valid && s1_pilot) begin
      pdc_ls_res_ok <= (s1_kp == 2'd2) || !s1_rb_first;
      pdc_ls_l0 <= s1_l0;
      pdc_ls_l1 <= s1_l1;
    end
    if (s1_valid && s1_pilot && pdc_dp_full) begin
      case (s1_j)
        4'd1: pil_p1 <= {s1_l1, s1_l0};
        4'd5: pil_p5 <= {s1_l1, s1_l0};
        default: pil_p9 <= {s1_l1, s1_l0};
      endcase
    end
  end

  // Choose the two pilots and the weight of the upper one in quarters.
  // Subcarriers 0, 10 and 11 lie between pilot 9 of one RB and pilot 1 of
  // the next.
  reg [2*LS_CPLX_W-1:0] pick_lo;
  reg [2*LS_CPLX_W-1:0] pick_hi;
  reg [2:0] pick_w;
  always @(*) begin
    pick_lo = pil_p1;
    pick_hi = pil_p5;
    pick_w  = 3'd0;
    case (s1_j)
      4'd0: begin
        pick_lo = pil_p9;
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
        pick_hi = pil_p1;
        pick_w  = s1_next_ok ? {1'b0, s1_j[1:0]} - 3'd1 : 3'd0;
      end
    endcase
  end

  // Data REs arrive at least two cycles apart, so each one holds stage 2
  // for two cycles: antenna 0 goes through the two lanes in the first and
  // antenna 1 in the second.
  reg s2_valid;
  reg s2_second;
  reg [2*LS_CPLX_W-1:0] s2_lo;
  reg [2*LS_CPLX_W-1:0] s2_hi;
  reg [2:0] s2_w;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid  <= 1'b0;
      s2_second <= 1'b0;
    end else if (srst || pdc_dp_flush) begin
      s2_valid  <= 1'b0;
      s2_second <= 1'b0;
    end else begin
      s2_valid  <= s1_valid && !s1_pilot && pdc_dp_full;
      s2_second <= s2_valid;
    end
  end

  always @(posedge clk) begin
    if (s1_valid && !s1_pilot) begin
      s2_lo <= pick_lo;
      s2_hi <= pick_hi;
      s2_w  <= pick_w;
    end
  end

  // Stage 3: quarters of the interpolated estimate, one antenna per cycle
  wire [2:0] s2_w_lo = 3'd4 - s2_w;
  wire [HALF_W-1:0] s2_lo_half = s2_second ? s2_lo[HALF_W+:HALF_W] : s2_lo[0+:HALF_W];
  wire [HALF_W-1:0] s2_hi_half = s2_second ? s2_hi[HALF_W+:HALF_W] : s2_hi[0+:HALF_W];
  reg s3_valid;
  reg s3_second;
  reg [NLANE*NUM_W-1:0] s3_num;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid  <= 1'b0;
      s3_second <= 1'b0;
    end else if (srst || pdc_dp_flush) begin
      s3_valid  <= 1'b0;
      s3_second <= 1'b0;
    end else begin
      s3_valid  <= s2_valid || s2_second;
      s3_second <= s2_second;
    end
  end

  always @(posedge clk) begin : quarters
    integer lane;
    if (s2_valid || s2_second) begin
      for (lane = 0; lane < NLANE; lane = lane + 1) begin
        s3_num[lane*NUM_W+:NUM_W] <= times_w(s2_lo_half[lane*LS_W+:LS_W], s2_w_lo) +
            times_w(s2_hi_half[lane*LS_W+:LS_W], s2_w);
      end
    end
  end

  // Stages 4 to 6: times 1/sqrt(2) as 2^-1 + 2^-3 + 2^-4 + 2^-6 + 2^-8 + 2^-14
  // + 2^-16, with 8 fractional bits and the rounding constant of the shift
  wire [SH_W-1:0] half_at = {1'b0, pdc_dp_sexp} + 5'd9;
  wire [SH_W-1:0] h_shift = {1'b0, pdc_dp_sexp} + 5'd10;
  wire [PROD_W-1:0] round_half = {{(PROD_W - 1) {1'b0}}, 1'b1} << half_at;

  reg [HSTAGE-2:0] h_valid;
  reg [HSTAGE-2:0] h_second;
  reg [NLANE*PROD_W-1:0] h4_a;
  reg [NLANE*PROD_W-1:0] h4_b;
  reg [NLANE*PROD_W-1:0] h4_c;
  reg [NLANE*PROD_W-1:0] h4_d;
  reg [NLANE*PROD_W-1:0] h5_ab;
  reg [NLANE*PROD_W-1:0] h5_cd;
  reg [NLANE*PROD_W-1:0] h6_prod;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_valid  <= {(HSTAGE - 1) {1'b0}};
      h_second <= {(HSTAGE - 1) {1'b0}};
    end else if (srst || pdc_dp_flush) begin
      h_valid  <= {(HSTAGE - 1) {1'b0}};
      h_second <= {(HSTAGE - 1) {1'b0}};
    end else begin
      h_valid  <= {h_valid[HSTAGE-3:0], s3_valid};
      h_second <= {h_second[HSTAGE-3:0], s3_second};
    end
  end

  always @(posedge clk) begin : root_half
    integer lane;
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
  end

  // Stage 7: shift to the packet exponent, antenna 0 first. The estimate
  // is complete when antenna 1 has been written.
  reg s7_valid;
  reg [2*NLANE*RFL_IQ_W-1:0] s7_h;

  wire h6_valid = h_valid[HSTAGE-2];
  wire h6_second = h_second[HSTAGE-2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s7_valid <= 1'b0;
    end else if (srst || pdc_dp_flush) begin
      s7_valid <= 1'b0;
    end else begin
      s7_valid <= h6_valid && h6_second;
    end
  end

  // Only the low 12 bits remain after the shift
  /* verilator lint_off UNUSEDSIGNAL */
  always @(posedge clk) begin : to_exponent
    integer lane;
    reg signed [PROD_W-1:0] prod;
    if (h6_valid) begin
      for (lane = 0; lane < NLANE; lane = lane + 1) begin
        prod = $signed(h6_prod[lane*PROD_W+:PROD_W]) >>> h_shift;
        if (h6_second) begin
          s7_h[(NLANE+lane)*RFL_IQ_W+:RFL_IQ_W] <= prod[RFL_IQ_W-1:0];
        end else begin
          s7_h[lane*RFL_IQ_W+:RFL_IQ_W] <= prod[RFL_IQ_W-1:0];
        end
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // The rounded values of a data RE leave at once, ahead of its estimate
  assign pdc_y_valid = s1_valid && !s1_pilot && pdc_dp_full;
  assign pdc_y_y0 = s1_y0;
  assign pdc_y_y1 = s1_y1;
  assign pdc_y_last = s1_last;
  assign pdc_item_valid = s7_valid;
  assign pdc_item_h0 = s7_h[0+:RFL_CPLX_W];
  assign pdc_item_h1 = s7_h[RFL_CPLX_W+:RFL_CPLX_W];
  assign pdc_dp_busy = s1_valid || pdc_ls_valid || s2_valid || s2_second || s3_valid
      || (|h_valid) || s7_valid;

endmodule
