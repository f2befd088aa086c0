// Ingress DC estimator, one component

module rfl_ingress_dc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        dc_start,
    input  wire [15:0] dc_x,
    input  wire [ 3:0] dc_shift,
    input  wire        dc_freeze,
    output reg  [19:0] dc_fine,
    output wire [15:0] dc_int
);

  `include "rfl_defs.vh"

  localparam integer DC_FRAC_W = 16;
  localparam integer DC_W = RFL_IN_W + DC_FRAC_W;
  localparam integer DC_DIFF_W = DC_W + 1;
  localparam integer DC_KEEP_W = 4;
  localparam integer DC_FINE_W = RFL_IN_W + DC_KEEP_W;
  localparam integer DC_FSUB_W = DC_FINE_W + 2;
  localparam integer DC_DROP_W = DC_FRAC_W - DC_KEEP_W;
  localparam signed [DC_FSUB_W-1:0] DC_FINE_MAX = (1 <<< (DC_FINE_W - 1)) - 1;
  localparam signed [DC_FSUB_W-1:0] DC_FINE_MIN = -(1 <<< (DC_FINE_W - 1));

  reg signed [DC_W-1:0] dc_acc;
  // Bit 0 lies below the smallest shift, so it never reaches the step
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [DC_DIFF_W-1:0] dc_biased_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [DC_W-1:0] dc_step_s3;
  reg dc_valid_s2;
  reg dc_valid_s3;
  reg dc_valid_s4;

  wire signed [RFL_IN_W-1:0] dc_x_signed = dc_x;
  wire signed [DC_DIFF_W-1:0] dc_x_wide = {dc_x_signed[RFL_IN_W-1], dc_x_signed, {DC_FRAC_W{1'b0}}};
  wire signed [DC_DIFF_W-1:0] dc_acc_inv = ~{dc_acc[DC_W-1], dc_acc};

  // The step is x - dc, rounded away from zero by adding 2^s - 1 when
  // positive. Both sums are formed side by side as x + ~dc + 1 and
  // x + ~dc + 2^s, and the power of two is ORed into the fraction bits of x,
  // which are zero, so each sum takes one adder.
  wire signed [DC_DIFF_W-1:0] dc_one_up = {{(DC_DIFF_W - 1) {1'b0}}, 1'b1} << dc_shift;
  wire signed [DC_DIFF_W-1:0] dc_diff = dc_x_wide + dc_acc_inv + 1'b1;
  wire signed [DC_DIFF_W-1:0] dc_raised = (dc_x_wide | dc_one_up) + dc_acc_inv;

  assign dc_int = dc_acc[DC_W-1:DC_FRAC_W];

  // The difference with the estimate rounded to 2^-4, for the derotation.
  // Subtracting only the integer part would leave a mean offset of up to one
  // input LSB on the DC subcarrier. The rounding half is folded into the
  // carry of the subtraction, x - a - b = x + ~a + !b, to keep one adder.
  wire [DC_FINE_W-1:0] dc_coarse = dc_acc[DC_W-1:DC_DROP_W];
  wire dc_half = dc_acc[DC_DROP_W-1];
  wire signed [DC_FSUB_W-1:0] dc_fine_sub = $signed(
      {{2{dc_x_signed[RFL_IN_W-1]}}, dc_x_signed, {DC_KEEP_W{1'b0}}}
  ) + $signed(
      ~{{2{dc_coarse[DC_FINE_W-1]}}, dc_coarse}
  ) + $signed(
      {{(DC_FSUB_W - 1) {1'b0}}, !dc_half}
  );

  // Stage valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_valid_s2 <= 1'b0;
      dc_valid_s3 <= 1'b0;
      dc_valid_s4 <= 1'b0;
    end else if (srst) begin
      dc_valid_s2 <= 1'b0;
      dc_valid_s3 <= 1'b0;
      dc_valid_s4 <= 1'b0;
    end else begin
      dc_valid_s2 <= dc_start;
      dc_valid_s3 <= dc_valid_s2;
      dc_valid_s4 <= dc_valid_s3;
    end
  end

  // Subtract the estimate and form the rounded error
  always @(posedge clk) begin
    if (dc_start) begin
      if (dc_fine_sub > DC_FINE_MAX) begin
        dc_fine <= DC_FINE_MAX[DC_FINE_W-1:0];
      end else if (dc_fine_sub < DC_FINE_MIN) begin
        dc_fine <= DC_FINE_MIN[DC_FINE_W-1:0];
      end else begin
        dc_fine <= dc_fine_sub[DC_FINE_W-1:0];
      end
      dc_biased_s2 <= (dc_diff > 0) ? dc_raised : dc_diff;
    end
  end

  // Scale the step
  always @(posedge clk) begin
    if (dc_valid_s2) begin
      dc_step_s3 <= $signed(dc_biased_s2[DC_DIFF_W-1:1]) >>> (dc_shift - 1'b1);
    end
  end

  // Update the estimate a cycle after the step is scaled, which keeps the
  // specified cycle of the change. The step holds until the next pair.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_acc <= {DC_W{1'b0}};
    end else if (srst) begin
      dc_acc <= {DC_W{1'b0}};
    end else if (dc_valid_s4 && !dc_freeze) begin
      dc_acc <= dc_acc + dc_step_s3;
    end
  end

endmodule
