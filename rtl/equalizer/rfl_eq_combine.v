// Equalizer combining: w^H y, reciprocals, x and post-SINR per layer

module rfl_eq_combine #(
    parameter integer EQ_SLOT_W = 4,
    parameter integer EQ_OP_W   = 16,
    parameter integer EQ_ACC_W  = 36,
    parameter integer EQ_AA_W   = 40,
    parameter integer EQ_SH_W   = 11
) (
    clk,
    eq_slot,
    eq_y0,
    eq_y1,
    eq_yexp0_p3,
    eq_yexp1_p3,
    eq_wm0,
    eq_wm1,
    eq_wexp0,
    eq_wexp1,
    eq_nu0,
    eq_nu1,
    eq_den0,
    eq_den1,
    eq_nuexp0,
    eq_nuexp1,
    eq_denexp0,
    eq_denexp1,
    eq_recip_arg,
    eq_recip_mant,
    eq_recip_lead,
    eq_recip_value,
    eq_x0,
    eq_x1,
    eq_sinr0,
    eq_sinr1
);

  `include "rfl_defs.vh"

  localparam integer NVAL = 4;
  localparam integer LEAD_W = 6;
  localparam integer CORR_W = 2 * EQ_OP_W + 1;
  localparam integer Z_W = CORR_W + 1;
  localparam integer ZQ_W = Z_W + 1;
  localparam integer ZSH_W = 5;
  localparam integer PROD_W = 2 * EQ_OP_W;
  localparam integer FQ_W = PROD_W + 1;
  localparam integer RSH_W = 5;
  localparam integer X_W = 16;
  localparam integer SINR_W = RFL_SINR_W;
  localparam integer ZM_TOP = EQ_OP_W - 1;
  localparam [ZSH_W-1:0] ZSH_ZERO = 5'd0;
  localparam [X_W-1:0] X_MAX = 16'h7fff;
  localparam [X_W-1:0] X_MIN = 16'h8000;
  localparam [SINR_W-1:0] SINR_MAX = 16'hffff;
  localparam signed [ZQ_W-1:0] ZQ_HALF = 1;
  localparam signed [FQ_W-1:0] FQ_HALF = 1;
  localparam signed [EQ_SH_W-1:0] RSH_MAX = 11'sd31;
  localparam [RSH_W-1:0] RSH_LIMIT = 5'd31;
  // x is Q3.12 from a 2^15 reciprocal, and y carries three fraction bits
  localparam signed [EQ_SH_W-1:0] X_BIAS = -11'sd6;
  // The SINR is Q12.4 from a 2^14 mantissa and a 2^15 reciprocal
  localparam signed [EQ_SH_W-1:0] SINR_BIAS = -11'sd25;

  // Steps by slot, with the cycle after acceptance
  localparam [EQ_SLOT_W-1:0] SLOT_ZR00 = 4'd1;  // c27
  localparam [EQ_SLOT_W-1:0] SLOT_ZR10 = 4'd2;  // c28
  localparam [EQ_SLOT_W-1:0] SLOT_ZR01 = 4'd3;  // c29
  localparam [EQ_SLOT_W-1:0] SLOT_ZR11 = 4'd4;  // c30
  localparam [EQ_SLOT_W-1:0] SLOT_SCALE = 4'd4;  // c30, and the copy at c43
  localparam [EQ_SLOT_W-1:0] SLOT_ZI00 = 4'd5;  // c31
  localparam [EQ_SLOT_W-1:0] SLOT_ZI10 = 4'd6;  // c32
  localparam [EQ_SLOT_W-1:0] SLOT_ZI01 = 4'd7;  // c33
  localparam [EQ_SLOT_W-1:0] SLOT_ZI11 = 4'd8;  // c34
  localparam [EQ_SLOT_W-1:0] SLOT_ZSUM0 = 4'd8;  // c34
  localparam [EQ_SLOT_W-1:0] SLOT_ZSUM1 = 4'd9;  // c35
  localparam [EQ_SLOT_W-1:0] SLOT_ARG_NU0 = 4'd10;  // c36
  localparam [EQ_SLOT_W-1:0] SLOT_ARG_NU1 = 4'd11;  // c37
  localparam [EQ_SLOT_W-1:0] SLOT_ZM0 = 4'd11;  // c37
  localparam [EQ_SLOT_W-1:0] SLOT_ARG_DEN0 = 4'd12;  // c38
  localparam [EQ_SLOT_W-1:0] SLOT_ZM1 = 4'd12;  // c38
  localparam [EQ_SLOT_W-1:0] SLOT_GM0 = 4'd12;  // c38
  localparam [EQ_SLOT_W-1:0] SLOT_ARG_DEN1 = 4'd0;  // c39
  localparam [EQ_SLOT_W-1:0] SLOT_GM1 = 4'd0;  // c39
  localparam [EQ_SLOT_W-1:0] SLOT_RNU0 = 4'd4;  // c43
  localparam [EQ_SLOT_W-1:0] SLOT_RNU1 = 4'd5;  // c44
  localparam [EQ_SLOT_W-1:0] SLOT_RDEN0 = 4'd6;  // c45
  localparam [EQ_SLOT_W-1:0] SLOT_RDEN1 = 4'd7;  // c46
  localparam [EQ_SLOT_W-1:0] SLOT_SHIFT = 4'd8;  // c47
  localparam [EQ_SLOT_W-1:0] SLOT_LIMIT = 4'd9;  // c48
  localparam [EQ_SLOT_W-1:0] SLOT_PX0 = 4'd9;  // c48
  localparam [EQ_SLOT_W-1:0] SLOT_PX1 = 4'd10;  // c49
  localparam [EQ_SLOT_W-1:0] SLOT_XSHIFT0 = 4'd10;  // c49
  localparam [EQ_SLOT_W-1:0] SLOT_XSHIFT1 = 4'd11;  // c50
  localparam [EQ_SLOT_W-1:0] SLOT_XROUND0 = 4'd11;  // c50
  localparam [EQ_SLOT_W-1:0] SLOT_XROUND1 = 4'd12;  // c51
  localparam [EQ_SLOT_W-1:0] SLOT_PSINR = 4'd11;  // c50
  localparam [EQ_SLOT_W-1:0] SLOT_SSHIFT = 4'd12;  // c51
  localparam [EQ_SLOT_W-1:0] SLOT_SROUND = 4'd0;  // c52

  input wire clk;
  input wire [EQ_SLOT_W-1:0] eq_slot;
  input wire [2*EQ_OP_W-1:0] eq_y0;
  input wire [2*EQ_OP_W-1:0] eq_y1;
  input wire [RFL_EXP_W-1:0] eq_yexp0_p3;
  input wire [RFL_EXP_W-1:0] eq_yexp1_p3;
  input wire [NVAL*EQ_OP_W-1:0] eq_wm0;
  input wire [NVAL*EQ_OP_W-1:0] eq_wm1;
  input wire [EQ_SH_W-1:0] eq_wexp0;
  input wire [EQ_SH_W-1:0] eq_wexp1;
  input wire [EQ_AA_W-1:0] eq_nu0;
  input wire [EQ_AA_W-1:0] eq_nu1;
  input wire [EQ_AA_W-1:0] eq_den0;
  input wire [EQ_AA_W-1:0] eq_den1;
  input wire [EQ_SH_W-1:0] eq_nuexp0;
  input wire [EQ_SH_W-1:0] eq_nuexp1;
  input wire [EQ_SH_W-1:0] eq_denexp0;
  input wire [EQ_SH_W-1:0] eq_denexp1;
  output reg [EQ_AA_W-1:0] eq_recip_arg;
  input wire [EQ_OP_W-2:0] eq_recip_mant;
  input wire [LEAD_W-1:0] eq_recip_lead;
  input wire [EQ_OP_W-1:0] eq_recip_value;
  output reg [2*X_W-1:0] eq_x0;
  output reg [2*X_W-1:0] eq_x1;
  output reg [SINR_W-1:0] eq_sinr0;
  output reg [SINR_W-1:0] eq_sinr1;

  // Signed views of the weights' exponents and terms
  wire signed [EQ_SH_W-1:0] wexp0 = eq_wexp0;
  wire signed [EQ_SH_W-1:0] wexp1 = eq_wexp1;
  wire signed [EQ_SH_W-1:0] nuexp0 = eq_nuexp0;
  wire signed [EQ_SH_W-1:0] nuexp1 = eq_nuexp1;
  wire signed [EQ_SH_W-1:0] denexp0 = eq_denexp0;
  wire signed [EQ_SH_W-1:0] denexp1 = eq_denexp1;
  wire signed [EQ_AA_W-1:0] nu0 = eq_nu0;
  wire signed [EQ_AA_W-1:0] nu1 = eq_nu1;
  wire signed [EQ_AA_W-1:0] den0 = eq_den0;
  wire signed [EQ_AA_W-1:0] den1 = eq_den1;

  // Saturate a signed value to the output width
  function [X_W-1:0] clip_signed;
    input [FQ_W-1:0] value;
    begin
      if (!value[FQ_W-1] && (|value[FQ_W-2:X_W-1])) begin
        clip_signed = X_MAX;
      end else if (value[FQ_W-1] && !(&value[FQ_W-2:X_W-1])) begin
        clip_signed = X_MIN;
      end else begin
        clip_signed = value[X_W-1:0];
      end
    end
  endfunction

  function [X_W-1:0] clip_mantissa;
    input [ZQ_W-1:0] value;
    begin
      if (!value[ZQ_W-1] && (|value[ZQ_W-2:X_W-1])) begin
        clip_mantissa = X_MAX;
      end else if (value[ZQ_W-1] && !(&value[ZQ_W-2:X_W-1])) begin
        clip_mantissa = X_MIN;
      end else begin
        clip_mantissa = value[X_W-1:0];
      end
    end
  endfunction

  // Right shift that leaves a signed value within the operand width
  function [ZSH_W-1:0] mant_shift;
    input [Z_W-1:0] value;
    reg [Z_W-1:0] magnitude;
    reg [ZSH_W-1:0] step;
    integer bit_index;
    begin
      magnitude = value ^ {Z_W{value[Z_W-1]}};
      mant_shift = ZSH_ZERO;
      step = ZSH_ZERO;
      for (bit_index = ZM_TOP; bit_index < Z_W - 1; bit_index = bit_index + 1) begin
        step = step + 1'b1;
        if (magnitude[bit_index]) begin
          mant_shift = step;
        end
      end
    end
  endfunction

  function [RSH_W-1:0] right_limit;
    input signed [EQ_SH_W-1:0] shift;
    reg signed [EQ_SH_W-1:0] right;
    begin
      right = -shift;
      right_limit = (right > RSH_MAX) ? RSH_LIMIT : right[RSH_W-1:0];
    end
  endfunction

  // Operand names
  wire signed [EQ_OP_W-1:0] y0r = eq_y0[0+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] y0i = eq_y0[EQ_OP_W+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] y1r = eq_y1[0+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] y1i = eq_y1[EQ_OP_W+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] w00r = eq_wm0[0*EQ_OP_W+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] w00i = eq_wm0[1*EQ_OP_W+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] w01r = eq_wm0[2*EQ_OP_W+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] w01i = eq_wm0[3*EQ_OP_W+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] w10r = eq_wm1[0*EQ_OP_W+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] w10i = eq_wm1[1*EQ_OP_W+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] w11r = eq_wm1[2*EQ_OP_W+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] w11i = eq_wm1[3*EQ_OP_W+:EQ_OP_W];

  reg signed [EQ_OP_W-1:0] zm0_re;
  reg signed [EQ_OP_W-1:0] zm0_im;
  reg signed [EQ_OP_W-1:0] zm1_re;
  reg signed [EQ_OP_W-1:0] zm1_im;
  reg [EQ_OP_W-1:0] rnu0;
  reg [EQ_OP_W-1:0] rnu1;
  reg [EQ_OP_W-1:0] rden0;
  reg [EQ_OP_W-1:0] rden1;
  reg [EQ_OP_W-1:0] gm0;
  reg [EQ_OP_W-1:0] gm1;

  // Microprogram of the two lanes: conj(w) y per antenna, layer 0 on lane
  // 0 and layer 1 on lane 1, then x and the SINR
  reg signed [EQ_OP_W-1:0] c0_a;
  reg signed [EQ_OP_W-1:0] c0_b;
  reg c0_first;
  reg c0_neg;
  reg signed [EQ_OP_W-1:0] c1_a;
  reg signed [EQ_OP_W-1:0] c1_b;
  reg c1_first;
  reg c1_neg;

  always @(*) begin
    c0_a = w00r;
    c0_b = y0r;
    c0_first = 1'b1;
    c0_neg = 1'b0;
    case (eq_slot)
      // Antenna 0, real: w00r y0r + w00i y0i
      4'd10:   c0_first = 1'b1;
      4'd11: begin
        c0_a = w00i;
        c0_b = y0i;
        c0_first = 1'b0;
      end
      // Antenna 1, real
      4'd12: begin
        c0_a = w01r;
        c0_b = y1r;
      end
      4'd0: begin
        c0_a = w01i;
        c0_b = y1i;
        c0_first = 1'b0;
      end
      // Antenna 0, imaginary: w00r y0i - w00i y0r
      4'd1: begin
        c0_b = y0i;
      end
      4'd2: begin
        c0_a = w00i;
        c0_first = 1'b0;
        c0_neg = 1'b1;
      end
      // Antenna 1, imaginary
      4'd3: begin
        c0_a = w01r;
        c0_b = y1i;
      end
      4'd4: begin
        c0_a = w01i;
        c0_b = y1r;
        c0_first = 1'b0;
        c0_neg = 1'b1;
      end
      // x and SINR of layer 0, x of layer 1
      4'd6: begin
        c0_a = zm0_re;
        c0_b = rnu0;
      end
      4'd7: begin
        c0_a = zm1_re;
        c0_b = rnu1;
      end
      4'd8: begin
        c0_a = gm0;
        c0_b = rden0;
      end
      default: ;
    endcase
  end

  always @(*) begin
    c1_a = w10r;
    c1_b = y0r;
    c1_first = 1'b1;
    c1_neg = 1'b0;
    case (eq_slot)
      // Antenna 0, real
      4'd11:   c1_first = 1'b1;
      4'd12: begin
        c1_a = w10i;
        c1_b = y0i;
        c1_first = 1'b0;
      end
      // Antenna 1, real
      4'd0: begin
        c1_a = w11r;
        c1_b = y1r;
      end
      4'd1: begin
        c1_a = w11i;
        c1_b = y1i;
        c1_first = 1'b0;
      end
      // Antenna 0, imaginary
      4'd2: begin
        c1_b = y0i;
      end
      4'd3: begin
        c1_a = w10i;
        c1_first = 1'b0;
        c1_neg = 1'b1;
      end
      // Antenna 1, imaginary
      4'd4: begin
        c1_a = w11r;
        c1_b = y1i;
      end
      4'd5: begin
        c1_a = w11i;
        c1_b = y1r;
        c1_first = 1'b0;
        c1_neg = 1'b1;
      end
      // x of both layers, SINR of layer 1
      4'd6: begin
        c1_a = zm0_im;
        c1_b = rnu0;
      end
      4'd7: begin
        c1_a = zm1_im;
        c1_b = rnu1;
      end
      4'd8: begin
        c1_a = gm1;
        c1_b = rden1;
      end
      default: ;
    endcase
  end

  // Every chain here fits 33 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [EQ_ACC_W-1:0] acc0;
  wire signed [EQ_ACC_W-1:0] acc1;
  /* verilator lint_on UNUSEDSIGNAL */

  rfl_eq_lane #(
      .OP_W (EQ_OP_W),
      .ACC_W(EQ_ACC_W)
  ) u_lane0 (
      .clk          (clk),
      .eq_lane_a    (c0_a),
      .eq_lane_b    (c0_b),
      .eq_lane_first(c0_first),
      .eq_lane_neg  (c0_neg),
      .eq_lane_acc  (acc0)
  );

  rfl_eq_lane #(
      .OP_W (EQ_OP_W),
      .ACC_W(EQ_ACC_W)
  ) u_lane1 (
      .clk          (clk),
      .eq_lane_a    (c1_a),
      .eq_lane_b    (c1_b),
      .eq_lane_first(c1_first),
      .eq_lane_neg  (c1_neg),
      .eq_lane_acc  (acc1)
  );

  // Align each antenna term on the larger y exponent as it is taken, with
  // one guard bit
  wire [RFL_EXP_W-1:0] ye = (eq_yexp0_p3 > eq_yexp1_p3) ? eq_yexp0_p3 : eq_yexp1_p3;
  wire [RFL_EXP_W-1:0] ydrop0 = ye - eq_yexp0_p3;
  wire [RFL_EXP_W-1:0] ydrop1 = ye - eq_yexp1_p3;
  wire signed [Z_W-1:0] align0_ant0 = $signed({acc0[CORR_W-1:0], 1'b0}) >>> ydrop0;
  wire signed [Z_W-1:0] align0_ant1 = $signed({acc0[CORR_W-1:0], 1'b0}) >>> ydrop1;
  wire signed [Z_W-1:0] align1_ant0 = $signed({acc1[CORR_W-1:0], 1'b0}) >>> ydrop0;
  wire signed [Z_W-1:0] align1_ant1 = $signed({acc1[CORR_W-1:0], 1'b0}) >>> ydrop1;

  reg signed [Z_W-1:0] zr00;
  reg signed [Z_W-1:0] zr01;
  reg signed [Z_W-1:0] zi00;
  reg signed [Z_W-1:0] zi01;
  reg signed [Z_W-1:0] zr10;
  reg signed [Z_W-1:0] zr11;
  reg signed [Z_W-1:0] zi10;
  reg signed [Z_W-1:0] zi11;

  always @(posedge clk) begin
    case (eq_slot)
      SLOT_ZR00: zr00 <= align0_ant0;
      SLOT_ZR10: zr10 <= align1_ant0;
      SLOT_ZR01: zr01 <= align0_ant1;
      SLOT_ZR11: zr11 <= align1_ant1;
      SLOT_ZI00: zi00 <= align0_ant0;
      SLOT_ZI10: zi10 <= align1_ant0;
      SLOT_ZI01: zi01 <= align0_ant1;
      SLOT_ZI11: zi11 <= align1_ant1;
      default:   ;
    endcase
  end

  // Matched filter of one layer per cycle: sum, leading one, shift, round
  reg signed [Z_W-1:0] zsum_re;
  reg signed [Z_W-1:0] zsum_im;
  reg signed [Z_W-1:0] zlead_re;
  reg signed [Z_W-1:0] zlead_im;
  reg [ZSH_W-1:0] zsh_re;
  reg [ZSH_W-1:0] zsh_im;
  reg signed [ZQ_W-1:0] zq_re;
  reg signed [ZQ_W-1:0] zq_im;
  reg [ZSH_W-1:0] zq_sh_re;
  reg [ZSH_W-1:0] zq_sh_im;
  reg [ZSH_W-1:0] zm0_sh_re;
  reg [ZSH_W-1:0] zm0_sh_im;
  reg [ZSH_W-1:0] zm1_sh_re;
  reg [ZSH_W-1:0] zm1_sh_im;

  wire layer1_sum = (eq_slot == SLOT_ZSUM1);
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [Z_W:0] zsum_re_full = (layer1_sum ? {zr10[Z_W-1], zr10} : {zr00[Z_W-1], zr00}) +
      (layer1_sum ? {zr11[Z_W-1], zr11} : {zr01[Z_W-1], zr01}) + 1'b1;
  wire signed [Z_W:0] zsum_im_full = (layer1_sum ? {zi10[Z_W-1], zi10} : {zi00[Z_W-1], zi00}) +
      (layer1_sum ? {zi11[Z_W-1], zi11} : {zi01[Z_W-1], zi01}) + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ZQ_W-1:0] zq_re_round = (zq_re + ZQ_HALF) >>> 1;
  wire signed [ZQ_W-1:0] zq_im_round = (zq_im + ZQ_HALF) >>> 1;
  wire [X_W-1:0] zm_re_next = clip_mantissa(zq_re_round);
  wire [X_W-1:0] zm_im_next = clip_mantissa(zq_im_round);

  always @(posedge clk) begin
    zsum_re  <= zsum_re_full[Z_W:1];
    zsum_im  <= zsum_im_full[Z_W:1];
    zlead_re <= zsum_re;
    zlead_im <= zsum_im;
    zsh_re   <= mant_shift(zsum_re);
    zsh_im   <= mant_shift(zsum_im);
    zq_re    <= $signed({zlead_re, 1'b0}) >>> zsh_re;
    zq_im    <= $signed({zlead_im, 1'b0}) >>> zsh_im;
    zq_sh_re <= zsh_re;
    zq_sh_im <= zsh_im;
    if (eq_slot == SLOT_ZM0) begin
      zm0_re <= zm_re_next;
      zm0_im <= zm_im_next;
      zm0_sh_re <= zq_sh_re;
      zm0_sh_im <= zq_sh_im;
    end
    if (eq_slot == SLOT_ZM1) begin
      zm1_re <= zm_re_next;
      zm1_im <= zm_im_next;
      zm1_sh_re <= zq_sh_re;
      zm1_sh_im <= zq_sh_im;
    end
  end

  // Scale terms: x = zm r 2^(a + xb - k) and SINR = gm rd 2^(k - kd + sb)
  wire signed [EQ_SH_W-1:0] ye_ext = $signed({{(EQ_SH_W - RFL_EXP_W) {1'b0}}, ye});
  reg signed [EQ_SH_W-1:0] xb0;
  reg signed [EQ_SH_W-1:0] xb1;
  reg signed [EQ_SH_W-1:0] sb0;
  reg signed [EQ_SH_W-1:0] sb1;
  reg nu_pos0;
  reg nu_pos1;
  reg den_pos0;
  reg den_pos1;
  reg signed [EQ_SH_W-1:0] xb0_late;
  reg signed [EQ_SH_W-1:0] xb1_late;
  reg signed [EQ_SH_W-1:0] sb0_late;
  reg signed [EQ_SH_W-1:0] sb1_late;
  reg nu_pos0_late;
  reg nu_pos1_late;
  reg den_pos0_late;
  reg den_pos1_late;

  always @(posedge clk) begin
    if (eq_slot == SLOT_SCALE) begin
      xb0 <= wexp0 + ye_ext - nuexp0 + X_BIAS;
      xb1 <= wexp1 + ye_ext - nuexp1 + X_BIAS;
      sb0 <= nuexp0 - denexp0 + SINR_BIAS;
      sb1 <= nuexp1 - denexp1 + SINR_BIAS;
      nu_pos0 <= (nu0 > 0);
      nu_pos1 <= (nu1 > 0);
      den_pos0 <= (den0 > 0);
      den_pos1 <= (den1 > 0);
      xb0_late <= xb0;
      xb1_late <= xb1;
      sb0_late <= sb0;
      sb1_late <= sb1;
      nu_pos0_late <= nu_pos0;
      nu_pos1_late <= nu_pos1;
      den_pos0_late <= den_pos0;
      den_pos1_late <= den_pos1;
    end
  end

  // Shared reciprocal: nu'_0, nu'_1, den_0, den_1, a non-positive argument
  // is sent as zero and handled by the flags above
  always @(*) begin
    case (eq_slot)
      SLOT_ARG_NU0: eq_recip_arg = (nu0 > 0) ? nu0 : {EQ_AA_W{1'b0}};
      SLOT_ARG_NU1: eq_recip_arg = (nu1 > 0) ? nu1 : {EQ_AA_W{1'b0}};
      SLOT_ARG_DEN0: eq_recip_arg = (den0 > 0) ? den0 : {EQ_AA_W{1'b0}};
      SLOT_ARG_DEN1: eq_recip_arg = (den1 > 0) ? den1 : {EQ_AA_W{1'b0}};
      default: eq_recip_arg = {EQ_AA_W{1'b0}};
    endcase
  end

  reg [LEAD_W-1:0] knu0;
  reg [LEAD_W-1:0] knu1;
  reg [LEAD_W-1:0] kden0;
  reg [LEAD_W-1:0] kden1;

  always @(posedge clk) begin
    case (eq_slot)
      SLOT_GM0: gm0 <= {1'b0, eq_recip_mant};
      SLOT_GM1: gm1 <= {1'b0, eq_recip_mant};
      SLOT_RNU0: begin
        rnu0 <= eq_recip_value;
        knu0 <= eq_recip_lead;
      end
      SLOT_RNU1: begin
        rnu1 <= eq_recip_value;
        knu1 <= eq_recip_lead;
      end
      SLOT_RDEN0: begin
        rden0 <= eq_recip_value;
        kden0 <= eq_recip_lead;
      end
      SLOT_RDEN1: begin
        rden1 <= eq_recip_value;
        kden1 <= eq_recip_lead;
      end
      default:  ;
    endcase
  end

  // Output shifts, then the saturation limits
  wire signed [EQ_SH_W-1:0] knu0_ext = $signed({{(EQ_SH_W - LEAD_W) {1'b0}}, knu0});
  wire signed [EQ_SH_W-1:0] knu1_ext = $signed({{(EQ_SH_W - LEAD_W) {1'b0}}, knu1});
  wire signed [EQ_SH_W-1:0] kden0_ext = $signed({{(EQ_SH_W - LEAD_W) {1'b0}}, kden0});
  wire signed [EQ_SH_W-1:0] kden1_ext = $signed({{(EQ_SH_W - LEAD_W) {1'b0}}, kden1});
  reg signed [EQ_SH_W-1:0] sx0_re;
  reg signed [EQ_SH_W-1:0] sx0_im;
  reg signed [EQ_SH_W-1:0] sx1_re;
  reg signed [EQ_SH_W-1:0] sx1_im;
  reg signed [EQ_SH_W-1:0] ss0;
  reg signed [EQ_SH_W-1:0] ss1;
  reg xsat0_re;
  reg xsat0_im;
  reg xsat1_re;
  reg xsat1_im;
  reg [RSH_W-1:0] xr0_re;
  reg [RSH_W-1:0] xr0_im;
  reg [RSH_W-1:0] xr1_re;
  reg [RSH_W-1:0] xr1_im;
  reg ssat0;
  reg ssat1;
  reg sr_zero0;
  reg sr_zero1;
  reg [RSH_W-1:0] sr0;
  reg [RSH_W-1:0] sr1;
  reg xzero0;
  reg xzero1;

  always @(posedge clk) begin
    if (eq_slot == SLOT_SHIFT) begin
      sx0_re <= $signed({{(EQ_SH_W - ZSH_W) {1'b0}}, zm0_sh_re}) + xb0_late - knu0_ext;
      sx0_im <= $signed({{(EQ_SH_W - ZSH_W) {1'b0}}, zm0_sh_im}) + xb0_late - knu0_ext;
      sx1_re <= $signed({{(EQ_SH_W - ZSH_W) {1'b0}}, zm1_sh_re}) + xb1_late - knu1_ext;
      sx1_im <= $signed({{(EQ_SH_W - ZSH_W) {1'b0}}, zm1_sh_im}) + xb1_late - knu1_ext;
      ss0 <= knu0_ext - kden0_ext + sb0_late;
      ss1 <= knu1_ext - kden1_ext + sb1_late;
    end
    if (eq_slot == SLOT_LIMIT) begin
      xsat0_re <= (sx0_re > 0);
      xsat0_im <= (sx0_im > 0);
      xsat1_re <= (sx1_re > 0);
      xsat1_im <= (sx1_im > 0);
      xr0_re <= right_limit(sx0_re);
      xr0_im <= right_limit(sx0_im);
      xr1_re <= right_limit(sx1_re);
      xr1_im <= right_limit(sx1_im);
      ssat0 <= (ss0 >= 0) || !den_pos0_late;
      ssat1 <= (ss1 >= 0) || !den_pos1_late;
      sr0 <= right_limit(ss0);
      sr1 <= right_limit(ss1);
      sr_zero0 <= !nu_pos0_late;
      sr_zero1 <= !nu_pos1_late;
      xzero0 <= !nu_pos0_late;
      xzero1 <= !nu_pos1_late;
    end
  end

  // Equalized symbol, one layer per cycle: shift, then round and saturate
  reg signed [PROD_W-1:0] px0_re;
  reg signed [PROD_W-1:0] px0_im;
  reg signed [PROD_W-1:0] px1_re;
  reg signed [PROD_W-1:0] px1_im;
  reg signed [FQ_W-1:0] xq_re;
  reg signed [FQ_W-1:0] xq_im;
  reg xq_sat_re;
  reg xq_sat_im;
  reg xq_zero_re;
  reg xq_zero_im;
  reg xq_neg_re;
  reg xq_neg_im;
  reg xq_force;

  always @(posedge clk) begin
    if (eq_slot == SLOT_PX0) begin
      px0_re <= acc0[PROD_W-1:0];
      px0_im <= acc1[PROD_W-1:0];
    end
    if (eq_slot == SLOT_PX1) begin
      px1_re <= acc0[PROD_W-1:0];
      px1_im <= acc1[PROD_W-1:0];
    end
  end

  wire xshift1 = (eq_slot == SLOT_XSHIFT1);
  wire signed [PROD_W-1:0] xsel_re = xshift1 ? px1_re : px0_re;
  wire signed [PROD_W-1:0] xsel_im = xshift1 ? px1_im : px0_im;
  wire signed [FQ_W-1:0] xq_re_round = (xq_re + FQ_HALF) >>> 1;
  wire signed [FQ_W-1:0] xq_im_round = (xq_im + FQ_HALF) >>> 1;
  wire [X_W-1:0] x_re_next = xq_force ? {X_W{1'b0}} :
      (xq_sat_re ? (xq_zero_re ? {X_W{1'b0}} : (xq_neg_re ? X_MIN : X_MAX)) : clip_signed(
      xq_re_round
  ));
  wire [X_W-1:0] x_im_next = xq_force ? {X_W{1'b0}} :
      (xq_sat_im ? (xq_zero_im ? {X_W{1'b0}} : (xq_neg_im ? X_MIN : X_MAX)) : clip_signed(
      xq_im_round
  ));

  always @(posedge clk) begin
    if ((eq_slot == SLOT_XSHIFT0) || xshift1) begin
      xq_re <= $signed({xsel_re, 1'b0}) >>> (xshift1 ? xr1_re : xr0_re);
      xq_im <= $signed({xsel_im, 1'b0}) >>> (xshift1 ? xr1_im : xr0_im);
      xq_sat_re <= xshift1 ? xsat1_re : xsat0_re;
      xq_sat_im <= xshift1 ? xsat1_im : xsat0_im;
      xq_zero_re <= (xsel_re == {PROD_W{1'b0}});
      xq_zero_im <= (xsel_im == {PROD_W{1'b0}});
      xq_neg_re <= xsel_re[PROD_W-1];
      xq_neg_im <= xsel_im[PROD_W-1];
      xq_force <= xshift1 ? xzero1 : xzero0;
    end
    if (eq_slot == SLOT_XROUND0) begin
      eq_x0 <= {x_im_next, x_re_next};
    end
    if (eq_slot == SLOT_XROUND1) begin
      eq_x1 <= {x_im_next, x_re_next};
    end
  end

  // Post-SINR of both layers, rounded and saturated
  reg [PROD_W-1:0] ps0;
  reg [PROD_W-1:0] ps1;
  reg [FQ_W-1:0] sq0;
  reg [FQ_W-1:0] sq1;
  reg sq_zero0;
  reg sq_zero1;
  wire [FQ_W-1:0] sq0_round = (sq0 + 1'b1) >> 1;
  wire [FQ_W-1:0] sq1_round = (sq1 + 1'b1) >> 1;

  always @(posedge clk) begin
    if (eq_slot == SLOT_PSINR) begin
      ps0 <= acc0[PROD_W-1:0];
      ps1 <= acc1[PROD_W-1:0];
    end
    if (eq_slot == SLOT_SSHIFT) begin
      sq0 <= {ps0, 1'b0} >> sr0;
      sq1 <= {ps1, 1'b0} >> sr1;
      sq_zero0 <= (ps0 == {PROD_W{1'b0}});
      sq_zero1 <= (ps1 == {PROD_W{1'b0}});
    end
    if (eq_slot == SLOT_SROUND) begin
      if (sr_zero0) begin
        eq_sinr0 <= {SINR_W{1'b0}};
      end else if (ssat0) begin
        eq_sinr0 <= sq_zero0 ? {SINR_W{1'b0}} : SINR_MAX;
      end else if (|sq0_round[FQ_W-1:SINR_W]) begin
        eq_sinr0 <= SINR_MAX;
      end else begin
        eq_sinr0 <= sq0_round[SINR_W-1:0];
      end
      if (sr_zero1) begin
        eq_sinr1 <= {SINR_W{1'b0}};
      end else if (ssat1) begin
        eq_sinr1 <= sq_zero1 ? {SINR_W{1'b0}} : SINR_MAX;
      end else if (|sq1_round[FQ_W-1:SINR_W]) begin
        eq_sinr1 <= SINR_MAX;
      end else begin
        eq_sinr1 <= sq1_round[SINR_W-1:0];
      end
    end
  end

endmodule
