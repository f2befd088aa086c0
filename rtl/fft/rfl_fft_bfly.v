// FFT radix-2 butterfly datapath

module rfl_fft_bfly (
    input  wire        clk,
    input  wire [23:0] bf_rd_a,
    input  wire [23:0] bf_rd_b,
    input  wire [12:0] tw_cos,
    input  wire [12:0] tw_sin,
    input  wire [ 3:0] bf_shift,
    output reg  [23:0] bf_wr_a,
    output reg  [23:0] bf_wr_b,
    output wire [10:0] bf_out_mag,
    output wire [10:0] bf_mag_b
);

  `include "rfl_defs.vh"

  localparam integer BF_W = RFL_IQ_W;
  localparam integer BF_SUM_W = BF_W + 1;
  localparam integer BF_TW_W = 13;
  localparam integer BF_TW_FRAC = 11;
  localparam integer BF_PROD_W = BF_SUM_W + BF_TW_W;
  localparam integer BF_ACC_W = BF_PROD_W + 1;
  localparam integer BF_SHIFT_W = 4;
  localparam integer BF_K_W = 5;
  localparam integer BF_MAG_W = BF_W - 1;

  // Register operands
  reg signed [BF_W-1:0] a_re_s2;
  reg signed [BF_W-1:0] a_im_s2;
  reg signed [BF_W-1:0] b_re_s2;
  reg signed [BF_W-1:0] b_im_s2;

  always @(posedge clk) begin
    a_re_s2 <= bf_rd_a[BF_W-1:0];
    a_im_s2 <= bf_rd_a[2*BF_W-1:BF_W];
    b_re_s2 <= bf_rd_b[BF_W-1:0];
    b_im_s2 <= bf_rd_b[2*BF_W-1:BF_W];
  end

  // Form sum and difference
  reg signed [BF_SUM_W-1:0] u_re_s3;
  reg signed [BF_SUM_W-1:0] u_im_s3;
  reg signed [BF_SUM_W-1:0] d_re_s3;
  reg signed [BF_SUM_W-1:0] d_im_s3;

  always @(posedge clk) begin
    u_re_s3 <= a_re_s2 + b_re_s2;
    u_im_s3 <= a_im_s2 + b_im_s2;
    d_re_s3 <= a_re_s2 - b_re_s2;
    d_im_s3 <= a_im_s2 - b_im_s2;
  end

  // Multiply the difference by W = cos - j sin
  reg signed  [BF_PROD_W-1:0] p_re_cos_s4;
  reg signed  [BF_PROD_W-1:0] p_im_sin_s4;
  reg signed  [BF_PROD_W-1:0] p_im_cos_s4;
  reg signed  [BF_PROD_W-1:0] p_re_sin_s4;
  reg signed  [ BF_SUM_W-1:0] u_re_s4;
  reg signed  [ BF_SUM_W-1:0] u_im_s4;

  wire signed [  BF_TW_W-1:0] tw_cos_s3 = tw_cos;
  wire signed [  BF_TW_W-1:0] tw_sin_s3 = tw_sin;

  always @(posedge clk) begin
    p_re_cos_s4 <= d_re_s3 * tw_cos_s3;
    p_im_sin_s4 <= d_im_s3 * tw_sin_s3;
    p_im_cos_s4 <= d_im_s3 * tw_cos_s3;
    p_re_sin_s4 <= d_re_s3 * tw_sin_s3;
    u_re_s4     <= u_re_s3;
    u_im_s4     <= u_im_s3;
  end

  // Add the products
  reg signed [BF_ACC_W-1:0] v_re_s5;
  reg signed [BF_ACC_W-1:0] v_im_s5;
  reg signed [BF_ACC_W-1:0] u_re_s5;
  reg signed [BF_ACC_W-1:0] u_im_s5;

  always @(posedge clk) begin
    v_re_s5 <= {p_re_cos_s4[BF_PROD_W-1], p_re_cos_s4} + {p_im_sin_s4[BF_PROD_W-1], p_im_sin_s4};
    v_im_s5 <= {p_im_cos_s4[BF_PROD_W-1], p_im_cos_s4} - {p_re_sin_s4[BF_PROD_W-1], p_re_sin_s4};
    u_re_s5 <= {
      {(BF_ACC_W - BF_SUM_W - BF_TW_FRAC) {u_re_s4[BF_SUM_W-1]}}, u_re_s4, {BF_TW_FRAC{1'b0}}
    };
    u_im_s5 <= {
      {(BF_ACC_W - BF_SUM_W - BF_TW_FRAC) {u_im_s4[BF_SUM_W-1]}}, u_im_s4, {BF_TW_FRAC{1'b0}}
    };
  end

  // Scale by 2^-(11 + shift), rounding half to even
  //
  // All four values carry 11 fraction bits here, so one rounding rule serves
  // both outputs and a negative stage shift is an exact left shift.
  localparam [BF_K_W-1:0] BF_K_BASE = 5'd11;
  wire [BF_K_W-1:0] round_k = BF_K_BASE + {{(BF_K_W - BF_SHIFT_W) {bf_shift[BF_SHIFT_W-1]}}, bf_shift};
  wire [BF_ACC_W-1:0] below_k = ~({BF_ACC_W{1'b1}} << round_k);
  wire [BF_ACC_W-1:0] sticky_mask = below_k >> 1;
  wire [BF_ACC_W-1:0] guard_mask = below_k & ~sticky_mask;

  function [BF_W:0] round_split;
    input [BF_ACC_W-1:0] value;
    input [BF_K_W-1:0] k;
    // Bits above the result are sign copies of a value that fits
    // verilator lint_off UNUSEDSIGNAL
    reg [BF_ACC_W-1:0] shifted;
    // verilator lint_on UNUSEDSIGNAL
    reg guard;
    reg sticky;
    begin
      shifted = $signed(value) >>> k;
      guard = |(value & guard_mask);
      sticky = |(value & sticky_mask);
      round_split = {shifted[BF_W-1:0], guard & (sticky | shifted[0])};
    end
  endfunction

  reg [BF_W-1:0] t_ure_s6;
  reg [BF_W-1:0] t_uim_s6;
  reg [BF_W-1:0] t_vre_s6;
  reg [BF_W-1:0] t_vim_s6;
  reg            inc_ure_s6;
  reg            inc_uim_s6;
  reg            inc_vre_s6;
  reg            inc_vim_s6;

  always @(posedge clk) begin
    {t_ure_s6, inc_ure_s6} <= round_split(u_re_s5, round_k);
    {t_uim_s6, inc_uim_s6} <= round_split(u_im_s5, round_k);
    {t_vre_s6, inc_vre_s6} <= round_split(v_re_s5, round_k);
    {t_vim_s6, inc_vim_s6} <= round_split(v_im_s5, round_k);
  end

  // Round and write back
  always @(posedge clk) begin
    bf_wr_a <= {
      t_uim_s6 + {{(BF_W - 1) {1'b0}}, inc_uim_s6}, t_ure_s6 + {{(BF_W - 1) {1'b0}}, inc_ure_s6}
    };
    bf_wr_b <= {
      t_vim_s6 + {{(BF_W - 1) {1'b0}}, inc_vim_s6}, t_vre_s6 + {{(BF_W - 1) {1'b0}}, inc_vre_s6}
    };
  end

  // Collect ones' complement magnitudes for the stage peak
  function [BF_MAG_W-1:0] magnitude;
    input [BF_W-1:0] value;
    begin
      magnitude = value[BF_MAG_W-1:0] ^ {BF_MAG_W{value[BF_W-1]}};
    end
  endfunction

  assign bf_mag_b   = magnitude(bf_wr_b[BF_W-1:0]) | magnitude(bf_wr_b[2*BF_W-1:BF_W]);
  assign bf_out_mag = magnitude(bf_wr_a[BF_W-1:0]) | magnitude(bf_wr_a[2*BF_W-1:BF_W]) | bf_mag_b;

endmodule
