// Equalizer multiply-accumulate lane

module rfl_eq_lane #(
    parameter integer OP_W  = 16,
    parameter integer ACC_W = 36
) (
    clk,
    eq_lane_a,
    eq_lane_b,
    eq_lane_first,
    eq_lane_neg,
    eq_lane_acc
);

  localparam integer PROD_W = 2 * OP_W;

  input wire clk;
  input wire [OP_W-1:0] eq_lane_a;
  input wire [OP_W-1:0] eq_lane_b;
  input wire eq_lane_first;
  input wire eq_lane_neg;
  output wire [ACC_W-1:0] eq_lane_acc;

  reg signed [OP_W-1:0] eq_op_a;
  reg signed [OP_W-1:0] eq_op_b;
  reg eq_first_d1;
  reg eq_neg_d1;
  reg signed [PROD_W-1:0] eq_prod;
  reg eq_first_d2;
  reg eq_neg_d2;
  reg signed [ACC_W-1:0] eq_acc;

  wire signed [ACC_W-1:0] eq_prod_ext = {{(ACC_W - PROD_W) {eq_prod[PROD_W-1]}}, eq_prod};
  wire signed [ACC_W-1:0] eq_acc_base = eq_first_d2 ? {ACC_W{1'b0}} : eq_acc;

  // Operand registers, product register, then the sum
  always @(posedge clk) begin
    eq_op_a <= eq_lane_a;
    eq_op_b <= eq_lane_b;
    eq_first_d1 <= eq_lane_first;
    eq_neg_d1 <= eq_lane_neg;
    eq_prod <= eq_op_a * eq_op_b;
    eq_first_d2 <= eq_first_d1;
    eq_neg_d2 <= eq_neg_d1;
    eq_acc <= eq_neg_d2 ? (eq_acc_base - eq_prod_ext) : (eq_acc_base + eq_prod_ext);
  end

  assign eq_lane_acc = eq_acc;

endmodule
