// Vectoring CORDIC, angle of a complex sum

module rfl_ssb_cordic #(
    parameter integer IN_W = 32
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   srst,
    input  wire                   cordic_start,
    input  wire signed [IN_W-1:0] cordic_x,
    input  wire signed [IN_W-1:0] cordic_y,
    output reg                    cordic_done,
    output wire signed [    15:0] cordic_angle
);

  localparam integer WORK_W = 24;
  localparam integer FIT_W = 21;
  localparam integer ANG_W = 20;
  localparam integer ITER = 16;
  localparam integer ITER_W = 4;

  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_FIT = 2'd1;
  localparam [STATE_W-1:0] ST_ROT = 2'd2;

  // atan(2^-i) in 2^-20 turns, round(2^20 atan(2^-i) / (2 pi))
  function [ANG_W-1:0] atan_step;
    input [ITER_W-1:0] i;
    begin
      case (i)
        4'd0: atan_step = 20'd131072;
        4'd1: atan_step = 20'd77376;
        4'd2: atan_step = 20'd40884;
        4'd3: atan_step = 20'd20753;
        4'd4: atan_step = 20'd10417;
        4'd5: atan_step = 20'd5213;
        4'd6: atan_step = 20'd2607;
        4'd7: atan_step = 20'd1304;
        4'd8: atan_step = 20'd652;
        4'd9: atan_step = 20'd326;
        4'd10: atan_step = 20'd163;
        4'd11: atan_step = 20'd81;
        4'd12: atan_step = 20'd41;
        4'd13: atan_step = 20'd20;
        4'd14: atan_step = 20'd10;
        default: atan_step = 20'd5;
      endcase
    end
  endfunction

  reg [STATE_W-1:0] cordic_state;
  reg signed [IN_W-1:0] fit_x;
  reg signed [IN_W-1:0] fit_y;
  reg signed [WORK_W-1:0] rot_x;
  reg signed [WORK_W-1:0] rot_y;
  reg [ANG_W-1:0] rot_z;
  reg [ITER_W-1:0] rot_i;

  // Shift right until both parts fit FIT_W bits, one bit per cycle
  wire signed [IN_W-1:0] fit_lim = $signed({{(IN_W - FIT_W + 1) {1'b0}}, {(FIT_W - 1) {1'b1}}});
  wire fit_ok = (fit_x <= fit_lim) && (fit_x >= -fit_lim) && (fit_y <= fit_lim) &&
      (fit_y >= -fit_lim);

  // Start in the right half plane
  wire fit_left = fit_x[IN_W-1];
  wire signed [WORK_W-1:0] start_x = fit_left ? -fit_x[WORK_W-1:0] : fit_x[WORK_W-1:0];
  wire signed [WORK_W-1:0] start_y = fit_left ? -fit_y[WORK_W-1:0] : fit_y[WORK_W-1:0];
  wire [ANG_W-1:0] start_z = fit_left ? {1'b1, {(ANG_W - 1) {1'b0}}} : {ANG_W{1'b0}};

  wire signed [WORK_W-1:0] step_x = rot_x >>> rot_i;
  wire signed [WORK_W-1:0] step_y = rot_y >>> rot_i;
  wire rot_up = !rot_y[WORK_W-1];
  wire [ANG_W-1:0] rot_atan = atan_step(rot_i);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_state <= ST_IDLE;
      cordic_done <= 1'b0;
      rot_i <= {ITER_W{1'b0}};
    end else if (srst) begin
      cordic_state <= ST_IDLE;
      cordic_done <= 1'b0;
      rot_i <= {ITER_W{1'b0}};
    end else begin
      cordic_done <= 1'b0;
      case (cordic_state)
        ST_IDLE: begin
          if (cordic_start) begin
            cordic_state <= ST_FIT;
          end
        end
        ST_FIT: begin
          if (fit_ok) begin
            cordic_state <= ST_ROT;
            rot_i <= {ITER_W{1'b0}};
          end
        end
        ST_ROT: begin
          rot_i <= rot_i + 1'b1;
          if (rot_i == ITER[ITER_W-1:0] - 1'b1) begin
            cordic_state <= ST_IDLE;
            cordic_done  <= 1'b1;
          end
        end
        default: cordic_state <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if ((cordic_state == ST_IDLE) && cordic_start) begin
      fit_x <= cordic_x;
      fit_y <= cordic_y;
    end else if ((cordic_state == ST_FIT) && !fit_ok) begin
      fit_x <= fit_x >>> 1;
      fit_y <= fit_y >>> 1;
    end
    if ((cordic_state == ST_FIT) && fit_ok) begin
      rot_x <= start_x;
      rot_y <= start_y;
      rot_z <= start_z;
    end else if (cordic_state == ST_ROT) begin
      rot_x <= rot_up ? rot_x + step_y : rot_x - step_y;
      rot_y <= rot_up ? rot_y - step_x : rot_y + step_x;
      rot_z <= rot_up ? rot_z + rot_atan : rot_z - rot_atan;
    end
  end

  // Round to 2^-16 turns
  // The low four bits are the dropped fraction
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ANG_W-1:0] angle_round = rot_z + 20'd8;
  /* verilator lint_on UNUSEDSIGNAL */
  assign cordic_angle = angle_round[ANG_W-1:ANG_W-16];

endmodule
