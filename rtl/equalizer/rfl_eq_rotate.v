// Equalizer phase rotator, quadrant step and thirteen CORDIC iterations

module rfl_eq_rotate (
    clk,
    rst_n,
    srst,
    eq_rot_load,
    eq_rot_angle,
    eq_rot_y0,
    eq_rot_y1,
    eq_rot_out0,
    eq_rot_out1
);

  `include "rfl_defs.vh"

  localparam integer ANGLE_W = 19;
  localparam integer FRAC_W = 7;
  localparam integer XY_W = 21;
  localparam integer Z_W = 19;
  localparam integer ITER_W = 4;
  localparam integer NITER = 13;
  localparam integer OUT_FRAC_W = 3;
  localparam integer OUT_W = 16;
  localparam integer PART_W = XY_W + 16;
  localparam integer ROUND_DROP = 20;
  localparam integer EXACT_DROP = FRAC_W - OUT_FRAC_W;
  localparam [ITER_W-1:0] ITER_LAST = NITER[ITER_W-1:0];
  localparam [ITER_W-1:0] ITER_IDLE = 4'd15;
  localparam signed [PART_W-1:0] ROUND_HALF = 37'sh80000;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire eq_rot_load;
  input wire [ANGLE_W-1:0] eq_rot_angle;
  input wire [RFL_CPLX_W-1:0] eq_rot_y0;
  input wire [RFL_CPLX_W-1:0] eq_rot_y1;
  output reg [2*OUT_W-1:0] eq_rot_out0;
  output reg [2*OUT_W-1:0] eq_rot_out1;

  // Arctangent of 2^-i in 2^-19 turns
  function signed [Z_W-1:0] atan_step;
    input [ITER_W-1:0] step;
    begin
      case (step)
        4'd0: atan_step = 19'sd65536;
        4'd1: atan_step = 19'sd38688;
        4'd2: atan_step = 19'sd20442;
        4'd3: atan_step = 19'sd10377;
        4'd4: atan_step = 19'sd5208;
        4'd5: atan_step = 19'sd2607;
        4'd6: atan_step = 19'sd1304;
        4'd7: atan_step = 19'sd652;
        4'd8: atan_step = 19'sd326;
        4'd9: atan_step = 19'sd163;
        4'd10: atan_step = 19'sd81;
        4'd11: atan_step = 19'sd41;
        default: atan_step = 19'sd20;
      endcase
    end
  endfunction

  // Widen a 12-bit part to the iteration format
  function signed [XY_W-1:0] widen;
    input [RFL_IQ_W-1:0] half;
    begin
      widen = {{(XY_W - RFL_IQ_W - FRAC_W) {half[RFL_IQ_W-1]}}, half, {FRAC_W{1'b0}}};
    end
  endfunction

  reg [ITER_W-1:0] eq_iter;
  reg eq_exact;
  reg eq_scale_take;
  reg signed [Z_W-1:0] eq_z;
  reg signed [XY_W-1:0] eq_re[0:1];
  reg signed [XY_W-1:0] eq_im[0:1];
  reg signed [PART_W-1:0] eq_part_hi[0:3];
  reg signed [PART_W-1:0] eq_part_lo[0:3];
  reg eq_exact_s1;

  // Nearest quarter turn and the residual angle, in [-1/8, 1/8) turn. The
  // residual is the angle below a quarter turn read as signed, so it needs
  // no adder.
  wire [1:0] eq_quadrant = eq_rot_angle[ANGLE_W-1-:2] + {1'b0, eq_rot_angle[ANGLE_W-3]};
  wire signed [Z_W-1:0] eq_residual = {{2{eq_rot_angle[ANGLE_W-3]}}, eq_rot_angle[ANGLE_W-3:0]};

  wire [RFL_CPLX_W-1:0] eq_load_y[0:1];
  assign eq_load_y[0] = eq_rot_y0;
  assign eq_load_y[1] = eq_rot_y1;

  wire eq_load_dir = eq_residual[Z_W-1];
  wire eq_load_exact = (eq_residual == {Z_W{1'b0}});
  wire eq_step = (eq_iter < ITER_LAST) && !eq_exact;
  wire eq_dir = !eq_z[Z_W-1];
  wire signed [Z_W-1:0] eq_atan = atan_step(eq_iter);

  // Iteration control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_iter <= ITER_IDLE;
      eq_exact <= 1'b0;
      eq_scale_take <= 1'b0;
    end else if (srst) begin
      eq_iter <= ITER_IDLE;
      eq_exact <= 1'b0;
      eq_scale_take <= 1'b0;
    end else begin
      if (eq_rot_load) begin
        eq_iter  <= {{(ITER_W - 1) {1'b0}}, 1'b1};
        eq_exact <= eq_load_exact;
      end else if (eq_iter != ITER_IDLE) begin
        eq_iter <= eq_iter + 1'b1;
      end
      eq_scale_take <= (eq_iter == ITER_LAST);
    end
  end

  // Quarter-turn step of the loaded item
  reg signed [XY_W-1:0] eq_quad_re[0:1];
  reg signed [XY_W-1:0] eq_quad_im[0:1];
  integer ant;

  always @(*) begin
    for (ant = 0; ant < 2; ant = ant + 1) begin
      case (eq_quadrant)
        2'd0: begin
          eq_quad_re[ant] = widen(eq_load_y[ant][0+:RFL_IQ_W]);
          eq_quad_im[ant] = widen(eq_load_y[ant][RFL_IQ_W+:RFL_IQ_W]);
        end
        2'd1: begin
          eq_quad_re[ant] = widen(eq_load_y[ant][RFL_IQ_W+:RFL_IQ_W]);
          eq_quad_im[ant] = -widen(eq_load_y[ant][0+:RFL_IQ_W]);
        end
        2'd2: begin
          eq_quad_re[ant] = -widen(eq_load_y[ant][0+:RFL_IQ_W]);
          eq_quad_im[ant] = -widen(eq_load_y[ant][RFL_IQ_W+:RFL_IQ_W]);
        end
        default: begin
          eq_quad_re[ant] = -widen(eq_load_y[ant][RFL_IQ_W+:RFL_IQ_W]);
          eq_quad_im[ant] = widen(eq_load_y[ant][0+:RFL_IQ_W]);
        end
      endcase
    end
  end

  // Load with the quarter-turn step and the first iteration, then rotate the
  // residual away. Both antennas follow the direction decided on the shared
  // angle. An exact quarter turn is loaded without the iteration.
  always @(posedge clk) begin
    if (eq_rot_load) begin
      if (eq_load_exact) begin
        eq_z <= {Z_W{1'b0}};
      end else begin
        eq_z <= eq_load_dir ?
            (-eq_residual - atan_step({ITER_W{1'b0}})) : (-eq_residual + atan_step({ITER_W{1'b0}}));
      end
      for (ant = 0; ant < 2; ant = ant + 1) begin
        if (eq_load_exact) begin
          eq_re[ant] <= eq_quad_re[ant];
          eq_im[ant] <= eq_quad_im[ant];
        end else if (eq_load_dir) begin
          eq_re[ant] <= eq_quad_re[ant] - eq_quad_im[ant];
          eq_im[ant] <= eq_quad_im[ant] + eq_quad_re[ant];
        end else begin
          eq_re[ant] <= eq_quad_re[ant] + eq_quad_im[ant];
          eq_im[ant] <= eq_quad_im[ant] - eq_quad_re[ant];
        end
      end
    end else if (eq_step) begin
      eq_z <= eq_dir ? (eq_z - eq_atan) : (eq_z + eq_atan);
      for (ant = 0; ant < 2; ant = ant + 1) begin
        eq_re[ant] <= eq_dir ? (eq_re[ant] - (eq_im[ant] >>> eq_iter)) :
            (eq_re[ant] + (eq_im[ant] >>> eq_iter));
        eq_im[ant] <= eq_dir ? (eq_im[ant] + (eq_re[ant] >>> eq_iter)) :
            (eq_im[ant] - (eq_re[ant] >>> eq_iter));
      end
    end
  end

  // Undo the CORDIC gain, K = 2^-1 + 2^-3 - 2^-6 - 2^-9 - 2^-12 + 2^-14 + 2^-16
  // within 1.1e-6, in two adder stages. An exact step passes unscaled.
  wire signed [XY_W-1:0] eq_part_in[0:3];
  assign eq_part_in[0] = eq_re[0];
  assign eq_part_in[1] = eq_im[0];
  assign eq_part_in[2] = eq_re[1];
  assign eq_part_in[3] = eq_im[1];

  integer part;
  always @(posedge clk) begin
    eq_exact_s1 <= eq_exact;
    for (part = 0; part < 4; part = part + 1) begin
      if (eq_exact) begin
        eq_part_hi[part] <= {{(PART_W - XY_W) {eq_part_in[part][XY_W-1]}}, eq_part_in[part]};
        eq_part_lo[part] <= {PART_W{1'b0}};
      end else begin
        eq_part_hi[part] <= ($signed(
            {{(PART_W - XY_W) {eq_part_in[part][XY_W-1]}}, eq_part_in[part]}
        ) <<< 15) + ($signed(
            {{(PART_W - XY_W) {eq_part_in[part][XY_W-1]}}, eq_part_in[part]}
        ) <<< 13) - ($signed(
            {{(PART_W - XY_W) {eq_part_in[part][XY_W-1]}}, eq_part_in[part]}
        ) <<< 10);
        eq_part_lo[part] <= ($signed(
            {{(PART_W - XY_W) {eq_part_in[part][XY_W-1]}}, eq_part_in[part]}
        ) <<< 2) + $signed(
            {{(PART_W - XY_W) {eq_part_in[part][XY_W-1]}}, eq_part_in[part]}
        ) - ($signed(
            {{(PART_W - XY_W) {eq_part_in[part][XY_W-1]}}, eq_part_in[part]}
        ) <<< 7) - ($signed(
            {{(PART_W - XY_W) {eq_part_in[part][XY_W-1]}}, eq_part_in[part]}
        ) <<< 4);
      end
    end
  end

  // Output with three fraction bits, rounded
  reg signed [PART_W-1:0] eq_sum[0:3];
  reg [OUT_W-1:0] eq_out_part[0:3];
  integer out_index;

  /* verilator lint_off UNUSEDSIGNAL */
  always @(*) begin
    for (out_index = 0; out_index < 4; out_index = out_index + 1) begin
      if (eq_exact_s1) begin
        eq_sum[out_index] = eq_part_hi[out_index] >>> EXACT_DROP;
      end else begin
        eq_sum[out_index] = (eq_part_hi[out_index] + eq_part_lo[out_index] + ROUND_HALF) >>> ROUND_DROP;
      end
      eq_out_part[out_index] = eq_sum[out_index][OUT_W-1:0];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (eq_scale_take) begin
      eq_rot_out0 <= {eq_out_part[1], eq_out_part[0]};
      eq_rot_out1 <= {eq_out_part[3], eq_out_part[2]};
    end
  end

endmodule
