// Ingress complex multiplier, shared by derotation and power

module rfl_ingress_cmul (
    input  wire        clk,
    input  wire        cm_load,
    input  wire [19:0] cm_a_re,
    input  wire [19:0] cm_a_im,
    input  wire [15:0] cm_b_re,
    input  wire [15:0] cm_b_im,
    output reg  [36:0] cm_re,
    output reg  [36:0] cm_im
);

  `include "rfl_defs.vh"

  localparam integer CM_A_W = RFL_IN_W + 4;
  localparam integer CM_IN_W = RFL_IN_W;
  localparam integer CM_PROD_W = CM_A_W + CM_IN_W;
  localparam integer CM_SUM_W = CM_PROD_W + 1;

  reg signed [   CM_A_W-1:0] cm_a_re_s1;
  reg signed [   CM_A_W-1:0] cm_a_im_s1;
  reg signed [  CM_IN_W-1:0] cm_b_re_s1;
  reg signed [  CM_IN_W-1:0] cm_b_im_s1;
  reg signed [CM_PROD_W-1:0] cm_rr_s2;
  reg signed [CM_PROD_W-1:0] cm_ii_s2;
  reg signed [CM_PROD_W-1:0] cm_ir_s2;
  reg signed [CM_PROD_W-1:0] cm_ri_s2;

  // Operands
  always @(posedge clk) begin
    if (cm_load) begin
      cm_a_re_s1 <= cm_a_re;
      cm_a_im_s1 <= cm_a_im;
      cm_b_re_s1 <= cm_b_re;
      cm_b_im_s1 <= cm_b_im;
    end
  end

  // Products
  always @(posedge clk) begin
    cm_rr_s2 <= cm_a_re_s1 * cm_b_re_s1;
    cm_ii_s2 <= cm_a_im_s1 * cm_b_im_s1;
    cm_ir_s2 <= cm_a_im_s1 * cm_b_re_s1;
    cm_ri_s2 <= cm_a_re_s1 * cm_b_im_s1;
  end

  // Sums, a times the conjugate of b
  always @(posedge clk) begin
    cm_re <= $signed(
        {cm_rr_s2[CM_PROD_W-1], cm_rr_s2}
    ) + $signed(
        {cm_ii_s2[CM_PROD_W-1], cm_ii_s2}
    );
    cm_im <= $signed(
        {cm_ir_s2[CM_PROD_W-1], cm_ir_s2}
    ) - $signed(
        {cm_ri_s2[CM_PROD_W-1], cm_ri_s2}
    );
  end

endmodule
