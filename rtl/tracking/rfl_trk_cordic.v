// Tracking angle of a 16-bit complex value

module rfl_trk_cordic (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        cordic_start,
    input  wire [31:0] cordic_value,
    output reg         cordic_done,
    output wire [15:0] cordic_angle
);

  localparam integer CD_PART_W = 16;
  localparam integer CD_WORK_W = 19;
  localparam integer CD_ANGLE_W = 20;
  localparam integer CD_STEPS = 16;
  localparam integer CD_STEP_W = 4;
  localparam integer CD_OUT_W = 16;
  localparam [CD_ANGLE_W-1:0] CD_HALF_TURN = 20'h80000;
  localparam [CD_ANGLE_W-1:0] CD_ROUND = 20'h00008;

  // Arctangent of 2^-i in 2^-20 turns
  function [CD_ANGLE_W-1:0] arctan;
    input [CD_STEP_W-1:0] step;
    begin
      case (step)
        4'd0: arctan = 20'd131072;
        4'd1: arctan = 20'd77376;
        4'd2: arctan = 20'd40884;
        4'd3: arctan = 20'd20753;
        4'd4: arctan = 20'd10417;
        4'd5: arctan = 20'd5213;
        4'd6: arctan = 20'd2607;
        4'd7: arctan = 20'd1304;
        4'd8: arctan = 20'd652;
        4'd9: arctan = 20'd326;
        4'd10: arctan = 20'd163;
        4'd11: arctan = 20'd81;
        4'd12: arctan = 20'd41;
        4'd13: arctan = 20'd20;
        4'd14: arctan = 20'd10;
        default: arctan = 20'd5;
      endcase
    end
  endfunction

  reg cd_run;
  reg [CD_STEP_W-1:0] cd_step;
  reg signed [CD_WORK_W-1:0] cd_x;
  reg signed [CD_WORK_W-1:0] cd_y;
  reg [CD_ANGLE_W-1:0] cd_z;

  // Fold the left half plane onto the right one with a half turn
  wire signed [CD_WORK_W-1:0] in_re = {
    {(CD_WORK_W - CD_PART_W) {cordic_value[CD_PART_W-1]}}, cordic_value[CD_PART_W-1:0]
  };
  wire signed [CD_WORK_W-1:0] in_im = {
    {(CD_WORK_W - CD_PART_W) {cordic_value[2*CD_PART_W-1]}}, cordic_value[2*CD_PART_W-1:CD_PART_W]
  };
  wire in_left = in_re[CD_WORK_W-1];

  // Rotate toward the real axis and add up the angles turned
  wire signed [CD_WORK_W-1:0] x_shift = cd_x >>> cd_step;
  wire signed [CD_WORK_W-1:0] y_shift = cd_y >>> cd_step;
  wire cd_above = !cd_y[CD_WORK_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_run      <= 1'b0;
      cd_step     <= {CD_STEP_W{1'b0}};
      cordic_done <= 1'b0;
    end else if (srst) begin
      cd_run      <= 1'b0;
      cd_step     <= {CD_STEP_W{1'b0}};
      cordic_done <= 1'b0;
    end else begin
      cordic_done <= cd_run && (cd_step == CD_STEPS[CD_STEP_W-1:0] - 1'b1);
      if (cordic_start) begin
        cd_run  <= 1'b1;
        cd_step <= {CD_STEP_W{1'b0}};
      end else if (cd_run) begin
        cd_run  <= (cd_step != CD_STEPS[CD_STEP_W-1:0] - 1'b1);
        cd_step <= cd_step + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cordic_start) begin
      cd_x <= in_left ? -in_re : in_re;
      cd_y <= in_left ? -in_im : in_im;
      cd_z <= in_left ? CD_HALF_TURN : {CD_ANGLE_W{1'b0}};
    end else if (cd_run) begin
      cd_x <= cd_above ? cd_x + y_shift : cd_x - y_shift;
      cd_y <= cd_above ? cd_y - x_shift : cd_y + x_shift;
      cd_z <= cd_above ? cd_z + arctan(cd_step) : cd_z - arctan(cd_step);
    end
  end

  // Round to 2^-16 turns; the low bits only carry the rounding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CD_ANGLE_W-1:0] angle_rounded = cd_z + CD_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  assign cordic_angle = angle_rounded[CD_ANGLE_W-1-:CD_OUT_W];

endmodule
