// Equalizer weights adj(A) h per layer, nu' and the SINR denominators

module rfl_eq_weights #(
    parameter integer EQ_SLOT_W = 4,
    parameter integer EQ_OP_W   = 16,
    parameter integer EQ_ACC_W  = 36,
    parameter integer EQ_AA_W   = 40,
    parameter integer EQ_SH_W   = 11
) (
    clk,
    eq_slot,
    eq_irc_p2,
    eq_irc_p3,
    eq_h0,
    eq_h1,
    eq_h2,
    eq_h3,
    eq_hexp_p2,
    eq_nexp_p2,
    eq_hexp_p3,
    eq_nexp_p3,
    eq_nvar_p3,
    eq_det_re,
    eq_det_im,
    eq_u0,
    eq_u1,
    eq_dm_pow,
    eq_det_r,
    eq_dm,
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
    eq_denexp1
);

  `include "rfl_defs.vh"

  localparam integer NVAL = 4;
  localparam integer LEAD_W = 6;
  localparam integer GUARD_W = 4;
  localparam integer CAP_W = 6;
  localparam integer CAP_INT = (1 << CAP_W) - 1;
  localparam signed [EQ_SH_W-1:0] CAP = CAP_INT[EQ_SH_W-1:0];
  localparam signed [EQ_SH_W-1:0] GUARD = GUARD_W[EQ_SH_W-1:0];

  // Steps by slot, with the cycle after acceptance
  localparam [EQ_SLOT_W-1:0] SLOT_NORM_D = 4'd6;  // c6
  localparam [EQ_SLOT_W-1:0] SLOT_TAKE_D = 4'd7;  // c7
  localparam [EQ_SLOT_W-1:0] SLOT_H_COPY = 4'd8;  // c8
  localparam [EQ_SLOT_W-1:0] SLOT_NORM_U0 = 4'd11;  // c11
  localparam [EQ_SLOT_W-1:0] SLOT_TAKE_U0 = 4'd12;  // c12
  localparam [EQ_SLOT_W-1:0] SLOT_T0_LOW = 4'd0;  // c13
  localparam [EQ_SLOT_W-1:0] SLOT_T0_HIGH = 4'd2;  // c15
  localparam [EQ_SLOT_W-1:0] SLOT_PREP_W0 = 4'd2;  // c15
  localparam [EQ_SLOT_W-1:0] SLOT_NORM_U1 = 4'd3;  // c16
  localparam [EQ_SLOT_W-1:0] SLOT_SHIFT_W0 = 4'd3;  // c16
  localparam [EQ_SLOT_W-1:0] SLOT_TAKE_U1 = 4'd4;  // c17
  localparam [EQ_SLOT_W-1:0] SLOT_NORM_DETR = 4'd4;  // c17
  localparam [EQ_SLOT_W-1:0] SLOT_TAKE_DETR = 4'd5;  // c18
  localparam [EQ_SLOT_W-1:0] SLOT_T1_LOW = 4'd4;  // c17
  localparam [EQ_SLOT_W-1:0] SLOT_ADD_W0 = 4'd4;  // c17
  localparam [EQ_SLOT_W-1:0] SLOT_NORM_W0 = 4'd5;  // c18
  localparam [EQ_SLOT_W-1:0] SLOT_TAKE_W0 = 4'd6;  // c19
  localparam [EQ_SLOT_W-1:0] SLOT_T1_HIGH = 4'd6;  // c19
  localparam [EQ_SLOT_W-1:0] SLOT_PREP_W1 = 4'd6;  // c19
  localparam [EQ_SLOT_W-1:0] SLOT_SHIFT_W1 = 4'd7;  // c20
  localparam [EQ_SLOT_W-1:0] SLOT_ADD_W1 = 4'd8;  // c21
  localparam [EQ_SLOT_W-1:0] SLOT_NORM_W1 = 4'd9;  // c22
  localparam [EQ_SLOT_W-1:0] SLOT_TAKE_W1 = 4'd10;  // c23
  localparam [EQ_SLOT_W-1:0] SLOT_S0 = 4'd10;  // c23
  localparam [EQ_SLOT_W-1:0] SLOT_S1 = 4'd11;  // c24
  localparam [EQ_SLOT_W-1:0] SLOT_PREP_ND = 4'd11;  // c24
  localparam [EQ_SLOT_W-1:0] SLOT_SHIFT_ND = 4'd12;  // c25
  localparam [EQ_SLOT_W-1:0] SLOT_ADD_ND = 4'd0;  // c26

  input wire clk;
  input wire [EQ_SLOT_W-1:0] eq_slot;
  input wire eq_irc_p2;
  input wire eq_irc_p3;
  input wire [2*EQ_OP_W-1:0] eq_h0;
  input wire [2*EQ_OP_W-1:0] eq_h1;
  input wire [2*EQ_OP_W-1:0] eq_h2;
  input wire [2*EQ_OP_W-1:0] eq_h3;
  input wire [RFL_HEXP_W-1:0] eq_hexp_p2;
  input wire [RFL_NEXP_W-1:0] eq_nexp_p2;
  input wire [RFL_HEXP_W-1:0] eq_hexp_p3;
  input wire [RFL_NEXP_W-1:0] eq_nexp_p3;
  input wire [RFL_NVAR_W-1:0] eq_nvar_p3;
  input wire [EQ_ACC_W-1:0] eq_det_re;
  input wire [EQ_ACC_W-1:0] eq_det_im;
  input wire [NVAL*EQ_ACC_W-1:0] eq_u0;
  input wire [NVAL*EQ_ACC_W-1:0] eq_u1;
  input wire [EQ_ACC_W-1:0] eq_dm_pow;
  input wire [EQ_ACC_W-1:0] eq_det_r;
  output reg [2*EQ_OP_W-1:0] eq_dm;
  output reg [NVAL*EQ_OP_W-1:0] eq_wm0;
  output reg [NVAL*EQ_OP_W-1:0] eq_wm1;
  output reg signed [EQ_SH_W-1:0] eq_wexp0;
  output reg signed [EQ_SH_W-1:0] eq_wexp1;
  output reg [EQ_AA_W-1:0] eq_nu0;
  output reg [EQ_AA_W-1:0] eq_nu1;
  output reg [EQ_AA_W-1:0] eq_den0;
  output reg [EQ_AA_W-1:0] eq_den1;
  output reg signed [EQ_SH_W-1:0] eq_nuexp0;
  output reg signed [EQ_SH_W-1:0] eq_nuexp1;
  output reg signed [EQ_SH_W-1:0] eq_denexp0;
  output reg signed [EQ_SH_W-1:0] eq_denexp1;

  // Sign-extend to the align-add width
  function [EQ_AA_W-1:0] grow;
    input [EQ_ACC_W-1:0] value;
    begin
      grow = {{(EQ_AA_W - EQ_ACC_W) {value[EQ_ACC_W-1]}}, value};
    end
  endfunction

  function [EQ_AA_W-1:0] grow_op;
    input [EQ_OP_W-1:0] value;
    begin
      grow_op = {{(EQ_AA_W - EQ_OP_W) {value[EQ_OP_W-1]}}, value};
    end
  endfunction

  // Right shift of the smaller term, capped
  function [CAP_W-1:0] cap_shift;
    input signed [EQ_SH_W-1:0] distance;
    begin
      cap_shift = (distance > CAP) ? CAP_INT[CAP_W-1:0] : distance[CAP_W-1:0];
    end
  endfunction

  function signed [EQ_SH_W-1:0] larger;
    input signed [EQ_SH_W-1:0] first;
    input signed [EQ_SH_W-1:0] second;
    begin
      larger = (first > second) ? first : second;
    end
  endfunction

  // Exponents of this item
  wire signed [EQ_SH_W-1:0] hexp2 = {
    {(EQ_SH_W - RFL_HEXP_W) {eq_hexp_p2[RFL_HEXP_W-1]}}, eq_hexp_p2
  };
  wire signed [EQ_SH_W-1:0] nexp2 = {
    {(EQ_SH_W - RFL_NEXP_W) {eq_nexp_p2[RFL_NEXP_W-1]}}, eq_nexp_p2
  };
  wire signed [EQ_SH_W-1:0] hexp3 = {
    {(EQ_SH_W - RFL_HEXP_W) {eq_hexp_p3[RFL_HEXP_W-1]}}, eq_hexp_p3
  };
  wire signed [EQ_SH_W-1:0] nexp3 = {
    {(EQ_SH_W - RFL_NEXP_W) {eq_nexp_p3[RFL_NEXP_W-1]}}, eq_nexp_p3
  };

  // Shared normalizer: det H, adj(R) h per layer and the weights per layer
  reg [NVAL*EQ_AA_W-1:0] norm_in;
  wire [NVAL*EQ_OP_W-1:0] norm_out;
  wire signed [EQ_SH_W-1:0] norm_shift;
  reg [NVAL*EQ_AA_W-1:0] w0_sum;
  reg [NVAL*EQ_AA_W-1:0] w1_sum;
  integer val;

  always @(*) begin
    norm_in = {(NVAL * EQ_AA_W) {1'b0}};
    case (eq_slot)
      SLOT_NORM_D: norm_in = {{(2 * EQ_AA_W) {1'b0}}, grow(eq_det_im), grow(eq_det_re)};
      SLOT_NORM_U0: begin
        for (val = 0; val < NVAL; val = val + 1) begin
          norm_in[val*EQ_AA_W+:EQ_AA_W] = grow(eq_u0[val*EQ_ACC_W+:EQ_ACC_W]);
        end
      end
      SLOT_NORM_U1: begin
        for (val = 0; val < NVAL; val = val + 1) begin
          norm_in[val*EQ_AA_W+:EQ_AA_W] = grow(eq_u1[val*EQ_ACC_W+:EQ_ACC_W]);
        end
      end
      SLOT_NORM_DETR: norm_in = {{(3 * EQ_AA_W) {1'b0}}, grow(eq_det_r)};
      SLOT_NORM_W0: norm_in = w0_sum;
      SLOT_NORM_W1: norm_in = w1_sum;
      default: ;
    endcase
  end

  rfl_eq_norm #(
      .IN_W  (EQ_AA_W),
      .OUT_W (EQ_OP_W),
      .LEAD_W(LEAD_W),
      .SH_W  (EQ_SH_W)
  ) u_norm (
      .clk          (clk),
      .eq_norm_in   (norm_in),
      .eq_norm_out  (norm_out),
      .eq_norm_shift(norm_shift)
  );

  reg signed [EQ_SH_W-1:0] dm_shift;
  reg [NVAL*EQ_OP_W-1:0] um0;
  reg [NVAL*EQ_OP_W-1:0] um1;
  reg signed [EQ_SH_W-1:0] um0_shift;
  reg signed [EQ_SH_W-1:0] um1_shift;
  reg [2*EQ_OP_W-1:0] hb0;
  reg [2*EQ_OP_W-1:0] hb1;
  reg [2*EQ_OP_W-1:0] hb2;
  reg [2*EQ_OP_W-1:0] hb3;
  reg signed [EQ_SH_W-1:0] aa_exp[0:NVAL-1];
  reg [EQ_OP_W-1:0] detr_m;
  reg signed [EQ_SH_W-1:0] detr_exp;

  always @(posedge clk) begin
    case (eq_slot)
      SLOT_TAKE_D: begin
        eq_dm <= norm_out[0+:2*EQ_OP_W];
        dm_shift <= norm_shift;
      end
      SLOT_TAKE_U0: begin
        um0 <= norm_out;
        um0_shift <= norm_shift;
      end
      SLOT_TAKE_U1: begin
        um1 <= norm_out;
        um1_shift <= norm_shift;
      end
      // det R is exact but may be a few bits only, so it is normalized like
      // the other terms before it meets s
      SLOT_TAKE_DETR: begin
        detr_m   <= norm_out[0+:EQ_OP_W];
        detr_exp <= (nexp2 <<< 1) + norm_shift;
      end
      SLOT_TAKE_W0: begin
        // One layer takes h itself as its weight
        if (eq_irc_p2) begin
          eq_wm0   <= norm_out;
          eq_wexp0 <= aa_exp[0] + norm_shift;
        end else begin
          eq_wm0   <= {hb1, hb0};
          eq_wexp0 <= hexp2;
        end
      end
      SLOT_TAKE_W1: begin
        eq_wm1   <= norm_out;
        eq_wexp1 <= aa_exp[0] + norm_shift;
      end
      default: ;
    endcase
    if (eq_slot == SLOT_H_COPY) begin
      hb0 <= eq_h0;
      hb1 <= eq_h1;
      hb2 <= eq_h2;
      hb3 <= eq_h3;
    end
  end

  // Operand names
  wire signed [EQ_OP_W-1:0] dmr = eq_dm[0+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] dmi = eq_dm[EQ_OP_W+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] h0r = hb0[0+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] h0i = hb0[EQ_OP_W+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] h1r = hb1[0+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] h1i = hb1[EQ_OP_W+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] h2r = hb2[0+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] h2i = hb2[EQ_OP_W+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] h3r = hb3[0+:EQ_OP_W];
  wire signed [EQ_OP_W-1:0] h3i = hb3[EQ_OP_W+:EQ_OP_W];

  // Microprogram of the two lanes: D g per layer, then h^H u per layer
  reg signed [EQ_OP_W-1:0] b0_a;
  reg signed [EQ_OP_W-1:0] b0_b;
  reg b0_first;
  reg b0_neg;
  reg signed [EQ_OP_W-1:0] b1_a;
  reg signed [EQ_OP_W-1:0] b1_b;
  reg b1_first;
  reg b1_neg;

  always @(*) begin
    b0_a = dmr;
    b0_b = h3r;
    b0_first = 1'b0;
    b0_neg = 1'b0;
    case (eq_slot)
      // D conj(h3), real
      4'd9: b0_first = 1'b1;
      4'd10: begin
        b0_a = dmi;
        b0_b = h3i;
      end
      // -D conj(h2), real
      4'd11: begin
        b0_b = h2r;
        b0_first = 1'b1;
        b0_neg = 1'b1;
      end
      4'd12: begin
        b0_a   = dmi;
        b0_b   = h2i;
        b0_neg = 1'b1;
      end
      // -D conj(h1), real
      4'd0: begin
        b0_b = h1r;
        b0_first = 1'b1;
        b0_neg = 1'b1;
      end
      4'd1: begin
        b0_a   = dmi;
        b0_b   = h1i;
        b0_neg = 1'b1;
      end
      // D conj(h0), real
      4'd2: begin
        b0_b = h0r;
        b0_first = 1'b1;
      end
      4'd3: begin
        b0_a = dmi;
        b0_b = h0i;
      end
      // Layer 0 h^H u, or |h|^2 for one layer
      4'd4: begin
        b0_a = h0r;
        b0_b = eq_irc_p2 ? $signed(um0[0*EQ_OP_W+:EQ_OP_W]) : h0r;
        b0_first = 1'b1;
      end
      4'd5: begin
        b0_a = h0i;
        b0_b = eq_irc_p2 ? $signed(um0[1*EQ_OP_W+:EQ_OP_W]) : h0i;
      end
      4'd6: begin
        b0_a = h1r;
        b0_b = eq_irc_p2 ? $signed(um0[2*EQ_OP_W+:EQ_OP_W]) : h1r;
      end
      4'd7: begin
        b0_a = h1i;
        b0_b = eq_irc_p2 ? $signed(um0[3*EQ_OP_W+:EQ_OP_W]) : h1i;
      end
      default: b0_first = 1'b1;
    endcase
  end

  always @(*) begin
    b1_a = dmi;
    b1_b = h3r;
    b1_first = 1'b0;
    b1_neg = 1'b0;
    case (eq_slot)
      // D conj(h3), imaginary
      4'd9: b1_first = 1'b1;
      4'd10: begin
        b1_a   = dmr;
        b1_b   = h3i;
        b1_neg = 1'b1;
      end
      // -D conj(h2), imaginary
      4'd11: begin
        b1_b = h2r;
        b1_first = 1'b1;
        b1_neg = 1'b1;
      end
      4'd12: begin
        b1_a = dmr;
        b1_b = h2i;
      end
      // -D conj(h1), imaginary
      4'd0: begin
        b1_b = h1r;
        b1_first = 1'b1;
        b1_neg = 1'b1;
      end
      4'd1: begin
        b1_a = dmr;
        b1_b = h1i;
      end
      // D conj(h0), imaginary
      4'd2: begin
        b1_b = h0r;
        b1_first = 1'b1;
      end
      4'd3: begin
        b1_a   = dmr;
        b1_b   = h0i;
        b1_neg = 1'b1;
      end
      4'd4: b1_first = 1'b1;
      // Layer 1 h^H u
      4'd5: begin
        b1_a = h2r;
        b1_b = um1[0*EQ_OP_W+:EQ_OP_W];
        b1_first = 1'b1;
      end
      4'd6: begin
        b1_a = h2i;
        b1_b = um1[1*EQ_OP_W+:EQ_OP_W];
      end
      4'd7: begin
        b1_a = h3r;
        b1_b = um1[2*EQ_OP_W+:EQ_OP_W];
      end
      default: begin
        b1_a = h3i;
        b1_b = um1[3*EQ_OP_W+:EQ_OP_W];
      end
    endcase
  end

  wire signed [EQ_ACC_W-1:0] acc0;
  wire signed [EQ_ACC_W-1:0] acc1;

  rfl_eq_lane #(
      .OP_W (EQ_OP_W),
      .ACC_W(EQ_ACC_W)
  ) u_lane0 (
      .clk          (clk),
      .eq_lane_a    (b0_a),
      .eq_lane_b    (b0_b),
      .eq_lane_first(b0_first),
      .eq_lane_neg  (b0_neg),
      .eq_lane_acc  (acc0)
  );

  rfl_eq_lane #(
      .OP_W (EQ_OP_W),
      .ACC_W(EQ_ACC_W)
  ) u_lane1 (
      .clk          (clk),
      .eq_lane_a    (b1_a),
      .eq_lane_b    (b1_b),
      .eq_lane_first(b1_first),
      .eq_lane_neg  (b1_neg),
      .eq_lane_acc  (acc1)
  );

  // Chain results
  reg [NVAL*EQ_ACC_W-1:0] t0;
  reg [NVAL*EQ_ACC_W-1:0] t1;
  reg [EQ_ACC_W-1:0] s0;
  reg [EQ_ACC_W-1:0] s1;

  always @(posedge clk) begin
    case (eq_slot)
      SLOT_T0_LOW: t0[0+:2*EQ_ACC_W] <= {acc1, acc0};
      SLOT_T0_HIGH: t0[2*EQ_ACC_W+:2*EQ_ACC_W] <= {acc1, acc0};
      SLOT_T1_LOW: t1[0+:2*EQ_ACC_W] <= {acc1, acc0};
      SLOT_T1_HIGH: t1[2*EQ_ACC_W+:2*EQ_ACC_W] <= {acc1, acc0};
      default: ;
    endcase
    if (eq_slot == SLOT_S0) begin
      s0 <= acc0;
    end
    if (eq_slot == SLOT_S1) begin
      s1 <= acc1;
    end
  end

  // Align-add exponents: w = D g + u per layer, then nu' = |D|^2 + s and
  // den = det R + s of the other layer
  wire signed [EQ_SH_W-1:0] exp_dg = hexp2 + (hexp2 <<< 1) + dm_shift;
  wire signed [EQ_SH_W-1:0] exp_u0 = nexp2 + hexp2 + um0_shift;
  wire signed [EQ_SH_W-1:0] exp_u1 = nexp2 + hexp2 + um1_shift;
  wire signed [EQ_SH_W-1:0] exp_s0 = (hexp2 <<< 1) + nexp2 + um0_shift;
  wire signed [EQ_SH_W-1:0] exp_s1 = (hexp2 <<< 1) + nexp2 + um1_shift;
  reg signed [EQ_SH_W-1:0] exp_dpow;

  reg signed [EQ_SH_W-1:0] prep_a[0:NVAL-1];
  reg signed [EQ_SH_W-1:0] prep_b[0:NVAL-1];
  reg signed [EQ_SH_W-1:0] prep_top[0:NVAL-1];
  reg [CAP_W-1:0] aa_sh_a[0:NVAL-1];
  reg [CAP_W-1:0] aa_sh_b[0:NVAL-1];
  integer lane_index;

  always @(*) begin
    for (lane_index = 0; lane_index < NVAL; lane_index = lane_index + 1) begin
      prep_a[lane_index] = exp_dg;
      prep_b[lane_index] = exp_u0;
    end
    case (eq_slot)
      SLOT_PREP_W1: begin
        for (lane_index = 0; lane_index < NVAL; lane_index = lane_index + 1) begin
          prep_b[lane_index] = exp_u1;
        end
      end
      SLOT_PREP_ND: begin
        prep_a[0] = exp_dpow;
        prep_b[0] = exp_s0;
        prep_a[1] = exp_dpow;
        prep_b[1] = exp_s1;
        prep_a[2] = detr_exp;
        prep_b[2] = exp_s1;
        prep_a[3] = detr_exp;
        prep_b[3] = exp_s0;
      end
      default: ;
    endcase
    for (lane_index = 0; lane_index < NVAL; lane_index = lane_index + 1) begin
      prep_top[lane_index] = larger(prep_a[lane_index], prep_b[lane_index]);
    end
  end

  reg signed [EQ_SH_W-1:0] aa_exp_a  [0:NVAL-1];
  reg signed [EQ_SH_W-1:0] aa_exp_b  [0:NVAL-1];
  reg signed [EQ_SH_W-1:0] aa_exp_top[0:NVAL-1];

  always @(posedge clk) begin
    if (eq_slot == SLOT_PREP_W0) begin
      exp_dpow <= (exp_dg <<< 1) - (hexp2 <<< 1);
    end
    if ((eq_slot == SLOT_PREP_W0) || (eq_slot == SLOT_PREP_W1) || (eq_slot == SLOT_PREP_ND)) begin
      for (lane_index = 0; lane_index < NVAL; lane_index = lane_index + 1) begin
        aa_sh_a[lane_index] <= cap_shift(prep_top[lane_index] - prep_a[lane_index]);
        aa_sh_b[lane_index] <= cap_shift(prep_top[lane_index] - prep_b[lane_index]);
        aa_exp_a[lane_index] <= prep_a[lane_index] - GUARD;
        aa_exp_b[lane_index] <= prep_b[lane_index] - GUARD;
        aa_exp_top[lane_index] <= prep_top[lane_index] - GUARD;
      end
    end
  end

  // Align-add: both terms get four guard bits, the smaller one is shifted
  // right, and the sum keeps the guard bits
  reg [EQ_AA_W-1:0] aa_in_a[0:NVAL-1];
  reg [EQ_AA_W-1:0] aa_in_b[0:NVAL-1];
  reg signed [EQ_AA_W-1:0] aa_a[0:NVAL-1];
  reg signed [EQ_AA_W-1:0] aa_b[0:NVAL-1];
  wire signed [EQ_AA_W-1:0] aa_sum[0:NVAL-1];

  always @(*) begin
    for (lane_index = 0; lane_index < NVAL; lane_index = lane_index + 1) begin
      aa_in_a[lane_index] = grow(t0[lane_index*EQ_ACC_W+:EQ_ACC_W]);
      aa_in_b[lane_index] = grow_op(um0[lane_index*EQ_OP_W+:EQ_OP_W]);
    end
    case (eq_slot)
      SLOT_SHIFT_W1: begin
        for (lane_index = 0; lane_index < NVAL; lane_index = lane_index + 1) begin
          aa_in_a[lane_index] = grow(t1[lane_index*EQ_ACC_W+:EQ_ACC_W]);
          aa_in_b[lane_index] = grow_op(um1[lane_index*EQ_OP_W+:EQ_OP_W]);
        end
      end
      SLOT_SHIFT_ND: begin
        aa_in_a[0] = grow(eq_dm_pow);
        aa_in_b[0] = grow(s0);
        aa_in_a[1] = grow(eq_dm_pow);
        aa_in_b[1] = grow(s1);
        aa_in_a[2] = grow_op(detr_m);
        aa_in_b[2] = grow(s1);
        aa_in_a[3] = grow_op(detr_m);
        aa_in_b[3] = grow(s0);
      end
      default: ;
    endcase
  end

  // A zero term takes no part: the other one keeps its own exponent, so a
  // zero with a large exponent cannot shift the other term away
  reg aa_zero_a[0:NVAL-1];
  reg aa_zero_b[0:NVAL-1];
  reg [CAP_W-1:0] aa_use_a[0:NVAL-1];
  reg [CAP_W-1:0] aa_use_b[0:NVAL-1];

  // The weights of one layer share one exponent, so their terms are tested
  // as blocks
  reg aa_block_a;
  reg aa_block_b;
  wire aa_blockwise = (eq_slot != SLOT_SHIFT_ND);

  always @(*) begin
    aa_block_a = 1'b1;
    aa_block_b = 1'b1;
    for (lane_index = 0; lane_index < NVAL; lane_index = lane_index + 1) begin
      aa_block_a = aa_block_a && (aa_in_a[lane_index] == {EQ_AA_W{1'b0}});
      aa_block_b = aa_block_b && (aa_in_b[lane_index] == {EQ_AA_W{1'b0}});
    end
    for (lane_index = 0; lane_index < NVAL; lane_index = lane_index + 1) begin
      aa_zero_a[lane_index] = aa_blockwise ? aa_block_a : (aa_in_a[lane_index] == {EQ_AA_W{1'b0}});
      aa_zero_b[lane_index] = aa_blockwise ? aa_block_b : (aa_in_b[lane_index] == {EQ_AA_W{1'b0}});
      aa_use_a[lane_index]  = aa_zero_b[lane_index] ? {CAP_W{1'b0}} : aa_sh_a[lane_index];
      aa_use_b[lane_index]  = aa_zero_a[lane_index] ? {CAP_W{1'b0}} : aa_sh_b[lane_index];
    end
  end

  always @(posedge clk) begin
    for (lane_index = 0; lane_index < NVAL; lane_index = lane_index + 1) begin
      aa_a[lane_index] <= $signed(aa_in_a[lane_index] << GUARD_W) >>> aa_use_a[lane_index];
      aa_b[lane_index] <= $signed(aa_in_b[lane_index] << GUARD_W) >>> aa_use_b[lane_index];
    end
    if ((eq_slot == SLOT_SHIFT_W0) || (eq_slot == SLOT_SHIFT_W1) || (eq_slot == SLOT_SHIFT_ND)) begin
      for (lane_index = 0; lane_index < NVAL; lane_index = lane_index + 1) begin
        if (aa_zero_a[lane_index]) begin
          aa_exp[lane_index] <= aa_exp_b[lane_index];
        end else if (aa_zero_b[lane_index]) begin
          aa_exp[lane_index] <= aa_exp_a[lane_index];
        end else begin
          aa_exp[lane_index] <= aa_exp_top[lane_index];
        end
      end
    end
  end

  genvar sum_lane;
  generate
    for (sum_lane = 0; sum_lane < NVAL; sum_lane = sum_lane + 1) begin : g_sum
      assign aa_sum[sum_lane] = aa_a[sum_lane] + aa_b[sum_lane];
    end
  endgenerate

  always @(posedge clk) begin
    case (eq_slot)
      SLOT_ADD_W0: begin
        for (lane_index = 0; lane_index < NVAL; lane_index = lane_index + 1) begin
          w0_sum[lane_index*EQ_AA_W+:EQ_AA_W] <= aa_sum[lane_index];
        end
      end
      SLOT_ADD_W1: begin
        for (lane_index = 0; lane_index < NVAL; lane_index = lane_index + 1) begin
          w1_sum[lane_index*EQ_AA_W+:EQ_AA_W] <= aa_sum[lane_index];
        end
      end
      SLOT_ADD_ND: begin
        if (eq_irc_p3) begin
          eq_nu0 <= aa_sum[0];
          eq_nu1 <= aa_sum[1];
          eq_den0 <= aa_sum[2];
          eq_den1 <= aa_sum[3];
          eq_nuexp0 <= aa_exp[0];
          eq_nuexp1 <= aa_exp[1];
          eq_denexp0 <= aa_exp[2];
          eq_denexp1 <= aa_exp[3];
        end else begin
          // One layer: nu' is the gain |h|^2 and the denominator sigma^2
          eq_nu0 <= grow(s0);
          eq_den0 <= {{(EQ_AA_W - RFL_NVAR_W) {1'b0}}, eq_nvar_p3};
          eq_nuexp0 <= hexp3 <<< 1;
          eq_denexp0 <= nexp3;
          eq_nu1 <= {EQ_AA_W{1'b0}};
          eq_den1 <= {EQ_AA_W{1'b0}};
          eq_nuexp1 <= {EQ_SH_W{1'b0}};
          eq_denexp1 <= {EQ_SH_W{1'b0}};
        end
      end
      default: ;
    endcase
  end

endmodule
