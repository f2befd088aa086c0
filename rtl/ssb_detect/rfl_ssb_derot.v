// SSB window phase ramp removal

module rfl_ssb_derot (
    clk,
    rst_n,
    srst,
    dr_ramp,
    dr_common,
    in_valid,
    in_ant,
    in_sc,
    in_data,
    in_exp,
    in_last,
    out_valid,
    out_ant,
    out_sc,
    out_data,
    out_exp,
    out_half,
    out_last,
    dr_busy
);

  `include "rfl_defs.vh"

  localparam integer PHASE_W = 16;
  localparam integer SIN_W = 9;
  localparam integer COMP_W = 8;
  localparam integer TRIG_W = 11;
  localparam integer PROD_W = RFL_IQ_W + TRIG_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer ROM_AW = 5;
  localparam integer OCT_W = 5;
  localparam integer FRAC = 9;
  localparam signed [TRIG_W-1:0] TRIG_ONE = 11'sd512;
  // sin and 512 - cos of 45 degrees, one entry past the table
  localparam [SIN_W-1:0] MID_SIN = 9'd362;
  localparam [COMP_W-1:0] MID_COMP = 8'd150;
  localparam signed [SUM_W-FRAC-1:0] IQ_MAX = (1 <<< (RFL_IQ_W - 1)) - 1;
  localparam signed [SUM_W-FRAC-1:0] IQ_MIN = -(1 <<< (RFL_IQ_W - 1));

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [PHASE_W-1:0] dr_ramp;
  input wire [PHASE_W-1:0] dr_common;
  input wire in_valid;
  input wire in_ant;
  input wire [RFL_SSB_SC_W-1:0] in_sc;
  input wire [RFL_CPLX_W-1:0] in_data;
  input wire [RFL_EXP_W-1:0] in_exp;
  input wire in_last;
  output reg out_valid;
  output reg out_ant;
  output reg [RFL_SSB_SC_W-1:0] out_sc;
  output reg [RFL_CPLX_W-1:0] out_data;
  output reg [RFL_EXP_W-1:0] out_exp;
  output reg out_half;
  output reg out_last;
  output wire dr_busy;

  // Phase of subcarrier 0, -120 ramp plus the symbol's common phase, with
  // the half step of the table index
  reg [PHASE_W-1:0] ramp_init;

  always @(posedge clk) begin
    ramp_init <= {dr_ramp[PHASE_W-4:0], 3'b0} - {dr_ramp[PHASE_W-8:0], 7'b0} + dr_common + 16'd128;
  end

  // Phase of the word, (k - 120) ramp, in 2^-16 turns
  reg [PHASE_W-1:0] phase_prev;
  wire in_first = (in_sc == {RFL_SSB_SC_W{1'b0}});
  wire in_turn = (dr_ramp != {PHASE_W{1'b0}}) || (dr_common != {PHASE_W{1'b0}});
  wire [PHASE_W-1:0] phase_cur = in_first ? ramp_init : phase_prev + dr_ramp;
  // Octant of the phase, 256 steps per turn, and the step within it, mirrored
  // in the odd octants
  wire [2:0] phase_oct = phase_cur[PHASE_W-1:PHASE_W-3];
  wire [OCT_W-1:0] phase_step = phase_cur[PHASE_W-4:PHASE_W-3-OCT_W];
  wire [ROM_AW-1:0] rom_addr = phase_oct[0] ? -phase_step : phase_step;
  wire phase_mid = phase_oct[0] && (phase_step == {OCT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_prev <= {PHASE_W{1'b0}};
    end else if (srst) begin
      phase_prev <= {PHASE_W{1'b0}};
    end else if (in_valid) begin
      phase_prev <= phase_cur;
    end
  end

  // Sine and 512 less the cosine of the folded angle
  wire [SIN_W+COMP_W-1:0] rom_data;

  rfl_ssb_ramp_rom u_rom (
      .clk     (clk),
      .rom_addr(rom_addr),
      .rom_data(rom_data)
  );

  // Stage 1: table read
  reg s1_valid;
  reg s1_ant;
  reg [RFL_SSB_SC_W-1:0] s1_sc;
  reg [RFL_CPLX_W-1:0] s1_data;
  reg [RFL_EXP_W-1:0] s1_exp;
  reg s1_half;
  reg s1_last;
  reg [2:0] s1_oct;
  reg s1_mid;

  // Stage 2: signed sine and cosine of the quadrant
  reg s2_valid;
  reg s2_ant;
  reg [RFL_SSB_SC_W-1:0] s2_sc;
  reg [RFL_CPLX_W-1:0] s2_data;
  reg [RFL_EXP_W-1:0] s2_exp;
  reg s2_half;
  reg s2_last;
  reg signed [TRIG_W-1:0] s2_cos;
  reg signed [TRIG_W-1:0] s2_sin;

  // Stage 3: products
  reg s3_valid;
  reg s3_ant;
  reg [RFL_SSB_SC_W-1:0] s3_sc;
  reg [RFL_EXP_W-1:0] s3_exp;
  reg s3_half;
  reg s3_last;
  reg signed [PROD_W-1:0] s3_rc;
  reg signed [PROD_W-1:0] s3_is;
  reg signed [PROD_W-1:0] s3_rs;
  reg signed [PROD_W-1:0] s3_ic;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s2_valid  <= 1'b0;
      s3_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else if (srst) begin
      s1_valid  <= 1'b0;
      s2_valid  <= 1'b0;
      s3_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      s1_valid  <= in_valid;
      s2_valid  <= s1_valid;
      s3_valid  <= s2_valid;
      out_valid <= s3_valid;
    end
  end

  wire [SIN_W-1:0] s1_sin_abs = s1_mid ? MID_SIN : rom_data[SIN_W+COMP_W-1:COMP_W];
  wire [COMP_W-1:0] s1_comp = s1_mid ? MID_COMP : rom_data[COMP_W-1:0];
  wire signed [TRIG_W-1:0] s1_sin_pos = {2'b0, s1_sin_abs};
  wire signed [TRIG_W-1:0] s1_cos_pos = TRIG_ONE - {3'b0, s1_comp};
  wire signed [RFL_IQ_W-1:0] s2_re = s2_data[RFL_IQ_W-1:0];
  wire signed [RFL_IQ_W-1:0] s2_im = s2_data[RFL_CPLX_W-1:RFL_IQ_W];

  always @(posedge clk) begin
    if (in_valid) begin
      s1_ant  <= in_ant;
      s1_sc   <= in_sc;
      s1_data <= in_data;
      s1_exp  <= in_exp;
      s1_half <= in_turn && (in_exp != {RFL_EXP_W{1'b1}});
      s1_last <= in_last;
      s1_oct  <= phase_oct;
      s1_mid  <= phase_mid;
    end
    if (s1_valid) begin
      s2_ant  <= s1_ant;
      s2_sc   <= s1_sc;
      s2_data <= s1_data;
      s2_exp  <= s1_exp;
      s2_half <= s1_half;
      s2_last <= s1_last;
      case (s1_oct)
        3'd0: begin
          s2_cos <= s1_cos_pos;
          s2_sin <= s1_sin_pos;
        end
        3'd1: begin
          s2_cos <= s1_sin_pos;
          s2_sin <= s1_cos_pos;
        end
        3'd2: begin
          s2_cos <= -s1_sin_pos;
          s2_sin <= s1_cos_pos;
        end
        3'd3: begin
          s2_cos <= -s1_cos_pos;
          s2_sin <= s1_sin_pos;
        end
        3'd4: begin
          s2_cos <= -s1_cos_pos;
          s2_sin <= -s1_sin_pos;
        end
        3'd5: begin
          s2_cos <= -s1_sin_pos;
          s2_sin <= -s1_cos_pos;
        end
        3'd6: begin
          s2_cos <= s1_sin_pos;
          s2_sin <= -s1_cos_pos;
        end
        default: begin
          s2_cos <= s1_cos_pos;
          s2_sin <= -s1_sin_pos;
        end
      endcase
    end
    if (s2_valid) begin
      s3_ant  <= s2_ant;
      s3_sc   <= s2_sc;
      s3_exp  <= s2_exp;
      s3_half <= s2_half;
      s3_last <= s2_last;
      s3_rc   <= s2_re * s2_cos;
      s3_is   <= s2_im * s2_sin;
      s3_rs   <= s2_re * s2_sin;
      s3_ic   <= s2_im * s2_cos;
    end
  end

  // Stage 4: sums, rounded half to even and saturated to the input width. A
  // rotated word is halved and its exponent raised by one, because a
  // rotation can lift a part by up to sqrt 2 and saturation would distort
  // the largest words.
  // The low bits of the biased sum are the dropped fraction
  /* verilator lint_off UNUSEDSIGNAL */
  function [RFL_IQ_W-1:0] round_sat;
    input signed [SUM_W-1:0] value;
    input half;
    reg signed [SUM_W-1:0] biased;
    reg signed [SUM_W-FRAC-1:0] shifted;
    reg tie;
    begin
      biased  = value + (half ? (1 <<< FRAC) : (1 <<< (FRAC - 1)));
      shifted = half ? {biased[SUM_W-1], biased[SUM_W-1:FRAC+1]} : biased[SUM_W-1:FRAC];
      tie = (biased[FRAC-1:0] == {FRAC{1'b0}}) && (!half || !biased[FRAC]);
      shifted[0] = shifted[0] & !tie;
      if (shifted > IQ_MAX) begin
        round_sat = IQ_MAX[RFL_IQ_W-1:0];
      end else if (shifted < IQ_MIN) begin
        round_sat = IQ_MIN[RFL_IQ_W-1:0];
      end else begin
        round_sat = shifted[RFL_IQ_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [SUM_W-1:0] s3_sum_re = s3_rc - s3_is;
  wire signed [SUM_W-1:0] s3_sum_im = s3_rs + s3_ic;

  always @(posedge clk) begin
    if (s3_valid) begin
      out_ant  <= s3_ant;
      out_sc   <= s3_sc;
      out_exp  <= s3_exp + {{(RFL_EXP_W - 1) {1'b0}}, s3_half};
      out_half <= s3_half;
      out_last <= s3_last;
      out_data <= {round_sat(s3_sum_im, s3_half), round_sat(s3_sum_re, s3_half)};
    end
  end

  assign dr_busy = s1_valid || s2_valid || s3_valid || out_valid;

endmodule
