// Ingress gain shift, rounding and saturation

module rfl_ingress_gain (
    input  wire        clk,
    input  wire [ 2:0] gain_shift,
    input  wire [36:0] gain_re,
    input  wire [36:0] gain_im,
    output reg  [11:0] gain_out_re,
    output reg  [11:0] gain_out_im
);

  `include "rfl_defs.vh"

  // The derotated word carries 15 fraction bits from the NCO and 4 from the
  // DC removal, and the output drops 4 more, so a gain of 0 shifts right by
  // 23 with rounding
  localparam integer GAIN_IN_W = 37;
  localparam integer GAIN_BASE_SHIFT = 22;
  localparam integer GAIN_MAX = 7;
  localparam integer GAIN_AMT_W = 6;
  localparam integer GAIN_MID_W = GAIN_IN_W - (GAIN_BASE_SHIFT - GAIN_MAX);
  localparam integer GAIN_RND_W = GAIN_MID_W + 1;
  localparam integer GAIN_EXT_W = GAIN_BASE_SHIFT + GAIN_MID_W;
  localparam signed [GAIN_RND_W-1:0] GAIN_OUT_MAX = (1 <<< (RFL_IQ_W - 1)) - 1;
  localparam signed [GAIN_RND_W-1:0] GAIN_OUT_MIN = -(1 <<< (RFL_IQ_W - 1));

  reg signed [GAIN_MID_W-1:0] gain_re_s1;
  reg signed [GAIN_MID_W-1:0] gain_im_s1;
  reg signed [GAIN_RND_W-1:0] gain_re_s2;
  reg signed [GAIN_RND_W-1:0] gain_im_s2;

  wire [GAIN_AMT_W-1:0] gain_amount = GAIN_BASE_SHIFT[GAIN_AMT_W-1:0] - {3'b000, gain_shift};
  wire [GAIN_EXT_W-1:0] gain_re_ext = {{(GAIN_EXT_W - GAIN_IN_W) {gain_re[GAIN_IN_W-1]}}, gain_re};
  wire [GAIN_EXT_W-1:0] gain_im_ext = {{(GAIN_EXT_W - GAIN_IN_W) {gain_im[GAIN_IN_W-1]}}, gain_im};
  wire signed [GAIN_RND_W-1:0] gain_re_half = gain_re_s2 >>> 1;
  wire signed [GAIN_RND_W-1:0] gain_im_half = gain_im_s2 >>> 1;

  // Shift to one bit below the output LSB
  always @(posedge clk) begin
    gain_re_s1 <= gain_re_ext[gain_amount+:GAIN_MID_W];
    gain_im_s1 <= gain_im_ext[gain_amount+:GAIN_MID_W];
  end

  // Add the rounding half
  always @(posedge clk) begin
    gain_re_s2 <= {gain_re_s1[GAIN_MID_W-1], gain_re_s1} + 1'b1;
    gain_im_s2 <= {gain_im_s1[GAIN_MID_W-1], gain_im_s1} + 1'b1;
  end

  // Drop the half bit and saturate to 12 bits
  always @(posedge clk) begin
    if (gain_re_half > GAIN_OUT_MAX) begin
      gain_out_re <= GAIN_OUT_MAX[RFL_IQ_W-1:0];
    end else if (gain_re_half < GAIN_OUT_MIN) begin
      gain_out_re <= GAIN_OUT_MIN[RFL_IQ_W-1:0];
    end else begin
      gain_out_re <= gain_re_half[RFL_IQ_W-1:0];
    end
    if (gain_im_half > GAIN_OUT_MAX) begin
      gain_out_im <= GAIN_OUT_MAX[RFL_IQ_W-1:0];
    end else if (gain_im_half < GAIN_OUT_MIN) begin
      gain_out_im <= GAIN_OUT_MIN[RFL_IQ_W-1:0];
    end else begin
      gain_out_im <= gain_im_half[RFL_IQ_W-1:0];
    end
  end

endmodule
