// Pilot rotation by the symbol's window timing

module rfl_chest_rotate (
    clk,
    rst_n,
    srst,
    rot_flush,
    rot_time,
    rot_mu,
    rot_type,
    rot_in_valid,
    rot_in_value,
    rot_in_chunk,
    rot_in_pilot,
    rot_in_index,
    rot_out_valid,
    rot_out_value,
    rot_out_chunk,
    rot_out_pilot
);

  `include "rfl_defs.vh"

  localparam integer CHUNK_W = 4;
  localparam integer T_W = 10;
  localparam integer ROT_W = T_W + 1;
  localparam integer IDX_W = 11;
  localparam integer TURN_W = 20;
  localparam integer XW = 15;
  localparam integer ZW = 13;
  localparam integer ANGLE_W = 14;
  localparam integer CORDIC_N = 5;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire rot_flush;
  input wire [RFL_TRK_TIME_W-1:0] rot_time;
  input wire rot_mu;
  input wire rot_type;
  input wire rot_in_valid;
  input wire [1:0] rot_in_value;
  input wire [CHUNK_W-1:0] rot_in_chunk;
  input wire [2*T_W-1:0] rot_in_pilot;
  input wire [IDX_W-1:0] rot_in_index;
  output reg rot_out_valid;
  output reg [1:0] rot_out_value;
  output reg [CHUNK_W-1:0] rot_out_chunk;
  output reg [2*ROT_W-1:0] rot_out_pilot;

  // Angle of atan(2^-i) in 2^-14 turns
  function [ZW-1:0] atan_turns;
    input integer step;
    begin
      case (step)
        0: atan_turns = 13'd2048;
        1: atan_turns = 13'd1209;
        2: atan_turns = 13'd639;
        3: atan_turns = 13'd324;
        4: atan_turns = 13'd163;
        5: atan_turns = 13'd81;
        6: atan_turns = 13'd41;
        7: atan_turns = 13'd20;
        8: atan_turns = 13'd10;
        default: atan_turns = 13'd5;
      endcase
    end
  endfunction

  // Two CORDIC iterations that turn (x, y) by -z
  function [2*XW+ZW-1:0] derotate_two;
    input [XW-1:0] x_in;
    input [XW-1:0] y_in;
    input [ZW-1:0] z_in;
    input integer first;
    reg signed [XW-1:0] x;
    reg signed [XW-1:0] y;
    reg signed [XW-1:0] x_next;
    reg signed [ZW-1:0] z;
    integer step;
    begin
      x = x_in;
      y = y_in;
      z = z_in;
      for (step = first; step < first + 2; step = step + 1) begin
        if (!z[ZW-1]) begin
          x_next = x + (y >>> step);
          y = y - (x >>> step);
          z = z - atan_turns(step);
        end else begin
          x_next = x - (y >>> step);
          y = y + (x >>> step);
          z = z + atan_turns(step);
        end
        x = x_next;
      end
      derotate_two = {x, y, z};
    end
  endfunction

  // Stage 2: D times the index, in 2^(mu - 20) turns per unit
  reg v_t2;
  reg [1:0] value_t2;
  reg [CHUNK_W-1:0] chunk_t2;
  reg [2*T_W-1:0] pilot_t2;
  reg [TURN_W-2:0] turn_t2;
  wire signed [RFL_TRK_TIME_W+IDX_W-1:0] turn_product = $signed(rot_time) * $signed(rot_in_index);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_t2 <= 1'b0;
    end else if (srst) begin
      v_t2 <= 1'b0;
    end else begin
      v_t2 <= rot_in_valid && !rot_flush;
    end
  end

  // Only the bits below one turn are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RFL_TRK_TIME_W+IDX_W-1:0] turn_bits = turn_product;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rot_in_valid) begin
      value_t2 <= rot_in_value;
      chunk_t2 <= rot_in_chunk;
      pilot_t2 <= rot_in_pilot;
      turn_t2  <= turn_bits[TURN_W-2:0];
    end
  end

  // Stage 3: angle in 2^-14 turns, then the nearest quarter turn by swaps
  // and ones' complements, which leave at most one LSB of the 15-bit parts
  wire [TURN_W-1:0] time_wide = {
    {(TURN_W - RFL_TRK_TIME_W) {rot_time[RFL_TRK_TIME_W-1]}}, rot_time
  };
  wire [TURN_W-1:0] turn_full = rot_type ? {turn_t2[TURN_W-3:0], 2'b00} + time_wide : {turn_t2, 1'b0};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TURN_W-1:0] turn_mu = rot_mu ? {turn_full[TURN_W-2:0], 1'b0} : turn_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ANGLE_W-1:0] angle = turn_mu[TURN_W-1-:ANGLE_W];
  wire [1:0] quarter = angle[ANGLE_W-1-:2] + {1'b0, angle[ANGLE_W-3]};
  wire signed [XW-1:0] in_x = {{(XW - T_W - 3) {pilot_t2[T_W-1]}}, pilot_t2[T_W-1:0], 3'b000};
  wire signed [XW-1:0] in_y = {{(XW - T_W - 3) {pilot_t2[2*T_W-1]}}, pilot_t2[2*T_W-1:T_W], 3'b000};

  reg v_t3;
  reg [1:0] value_t3;
  reg [CHUNK_W-1:0] chunk_t3;
  reg [XW-1:0] x_t3;
  reg [XW-1:0] y_t3;
  reg [ZW-1:0] z_t3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_t3 <= 1'b0;
    end else if (srst) begin
      v_t3 <= 1'b0;
    end else begin
      v_t3 <= v_t2 && !rot_flush;
    end
  end

  always @(posedge clk) begin
    if (v_t2) begin
      value_t3 <= value_t2;
      chunk_t3 <= chunk_t2;
      z_t3 <= {angle[ANGLE_W-3], angle[ANGLE_W-3:0]};
      case (quarter)
        2'd0: begin
          x_t3 <= in_x;
          y_t3 <= in_y;
        end
        2'd1: begin
          x_t3 <= in_y;
          y_t3 <= ~in_x;
        end
        2'd2: begin
          x_t3 <= ~in_x;
          y_t3 <= ~in_y;
        end
        default: begin
          x_t3 <= ~in_y;
          y_t3 <= in_x;
        end
      endcase
    end
  end

  // Stages 4 to 8: ten CORDIC iterations, two per stage. Fewer would leave
  // a residual of up to atan(2^-7) that does not average out where the
  // angle is near zero across the band, as for a small record.
  localparam integer CSTAGE_W = 1 + 2 + CHUNK_W + 2 * XW + ZW;
  wire [CSTAGE_W-1:0] cordic_stage[0:CORDIC_N];

  assign cordic_stage[0] = {v_t3, value_t3, chunk_t3, x_t3, y_t3, z_t3};

  genvar gc;
  generate
    for (gc = 0; gc < CORDIC_N; gc = gc + 1) begin : g_cordic
      wire [CSTAGE_W-1:0] stage_in = cordic_stage[gc];
      wire [2*XW+ZW-1:0] turned = derotate_two(
          stage_in[2*XW+ZW-1-:XW], stage_in[XW+ZW-1-:XW], stage_in[ZW-1:0], 2 * gc
      );
      reg v_c;
      reg [1+CHUNK_W:0] tags_c;
      reg [2*XW+ZW-1:0] data_c;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          v_c <= 1'b0;
        end else if (srst) begin
          v_c <= 1'b0;
        end else begin
          v_c <= stage_in[CSTAGE_W-1] && !rot_flush;
        end
      end

      always @(posedge clk) begin
        if (stage_in[CSTAGE_W-1]) begin
          tags_c <= stage_in[CSTAGE_W-2-:2+CHUNK_W];
          data_c <= turned;
        end
      end

      assign cordic_stage[gc+1] = {v_c, tags_c, data_c};
    end
  endgenerate

  // Stage 9: round to 11 bits. The rotated pilot is 0.823 times the plain
  // one (half the CORDIC gain), the same for every pilot.
  wire [CSTAGE_W-1:0] cordic_out = cordic_stage[CORDIC_N];
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [XW-1:0] out_x = cordic_out[2*XW+ZW-1-:XW];
  wire signed [XW-1:0] out_y = cordic_out[XW+ZW-1-:XW];
  wire signed [XW-1:0] round_x = out_x + 15'sd8;
  wire signed [XW-1:0] round_y = out_y + 15'sd8;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_out_valid <= 1'b0;
    end else if (srst) begin
      rot_out_valid <= 1'b0;
    end else begin
      rot_out_valid <= cordic_out[CSTAGE_W-1] && !rot_flush;
    end
  end

  always @(posedge clk) begin
    if (cordic_out[CSTAGE_W-1]) begin
      {rot_out_value, rot_out_chunk} <= cordic_out[CSTAGE_W-2-:2+CHUNK_W];
      rot_out_pilot <= {round_y[XW-1-:ROT_W], round_x[XW-1-:ROT_W]};
    end
  end

endmodule
