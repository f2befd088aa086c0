// Equalizer channel terms: det H, adj(R) h, det R and the phase ramp product

module rfl_eq_terms #(
    parameter integer EQ_SLOT_W = 4,
    parameter integer EQ_OP_W   = 16,
    parameter integer EQ_WIDE_W = 17,
    parameter integer EQ_ACC_W  = 36
) (
    clk,
    eq_slot,
    eq_h0,
    eq_h1,
    eq_h2,
    eq_h3,
    eq_r00,
    eq_r11,
    eq_r01,
    eq_dtau,
    eq_kk,
    eq_dm,
    eq_det_re,
    eq_det_im,
    eq_u0,
    eq_u1,
    eq_dm_pow,
    eq_det_r,
    eq_ramp
);

  `include "rfl_defs.vh"

  input wire clk;
  input wire [EQ_SLOT_W-1:0] eq_slot;
  input wire [2*RFL_HVAL_W-1:0] eq_h0;
  input wire [2*RFL_HVAL_W-1:0] eq_h1;
  input wire [2*RFL_HVAL_W-1:0] eq_h2;
  input wire [2*RFL_HVAL_W-1:0] eq_h3;
  input wire [RFL_NCOV_W-1:0] eq_r00;
  input wire [RFL_NCOV_W-1:0] eq_r11;
  input wire [2*RFL_NCOV_W-1:0] eq_r01;
  input wire [EQ_OP_W-1:0] eq_dtau;
  input wire [EQ_OP_W-1:0] eq_kk;
  input wire [2*EQ_OP_W-1:0] eq_dm;
  output wire [EQ_ACC_W-1:0] eq_det_re;
  output wire [EQ_ACC_W-1:0] eq_det_im;
  output wire [4*EQ_ACC_W-1:0] eq_u0;
  output wire [4*EQ_ACC_W-1:0] eq_u1;
  output reg [EQ_ACC_W-1:0] eq_dm_pow;
  output reg [EQ_ACC_W-1:0] eq_det_r;
  output wire [EQ_ACC_W-1:0] eq_ramp;

  // Issue slots, the step's cycle after acceptance
  localparam [EQ_SLOT_W-1:0] SLOT_C6 = 4'd6;
  localparam [EQ_SLOT_W-1:0] SLOT_C9 = 4'd9;
  localparam [EQ_SLOT_W-1:0] SLOT_C10 = 4'd10;
  localparam [EQ_SLOT_W-1:0] SLOT_C12 = 4'd12;
  localparam [EQ_SLOT_W-1:0] SLOT_C13 = 4'd0;
  localparam [EQ_SLOT_W-1:0] SLOT_C15 = 4'd2;

  // Operand names, sign-extended to the lane width
  function signed [EQ_WIDE_W-1:0] wide;
    input [EQ_OP_W-1:0] value;
    begin
      wide = {{(EQ_WIDE_W - EQ_OP_W) {value[EQ_OP_W-1]}}, value};
    end
  endfunction

  wire signed [EQ_WIDE_W-1:0] h0r = wide(eq_h0[0+:EQ_OP_W]);
  wire signed [EQ_WIDE_W-1:0] h0i = wide(eq_h0[EQ_OP_W+:EQ_OP_W]);
  wire signed [EQ_WIDE_W-1:0] h1r = wide(eq_h1[0+:EQ_OP_W]);
  wire signed [EQ_WIDE_W-1:0] h1i = wide(eq_h1[EQ_OP_W+:EQ_OP_W]);
  wire signed [EQ_WIDE_W-1:0] h2r = wide(eq_h2[0+:EQ_OP_W]);
  wire signed [EQ_WIDE_W-1:0] h2i = wide(eq_h2[EQ_OP_W+:EQ_OP_W]);
  wire signed [EQ_WIDE_W-1:0] h3r = wide(eq_h3[0+:EQ_OP_W]);
  wire signed [EQ_WIDE_W-1:0] h3i = wide(eq_h3[EQ_OP_W+:EQ_OP_W]);
  wire signed [EQ_WIDE_W-1:0] dmr = wide(eq_dm[0+:EQ_OP_W]);
  wire signed [EQ_WIDE_W-1:0] dmi = wide(eq_dm[EQ_OP_W+:EQ_OP_W]);
  wire signed [EQ_WIDE_W-1:0] dtau = wide(eq_dtau);
  wire signed [EQ_WIDE_W-1:0] kk = wide(eq_kk);

  // The unsigned diagonal of R needs the seventeenth operand bit, which keeps
  // det R and adj(R) h exact
  wire signed [EQ_WIDE_W-1:0] r00 = {1'b0, eq_r00};
  wire signed [EQ_WIDE_W-1:0] r11 = {1'b0, eq_r11};
  wire signed [EQ_WIDE_W-1:0] r01r = {eq_r01[RFL_NCOV_W-1], eq_r01[0+:RFL_NCOV_W]};
  wire signed [EQ_WIDE_W-1:0] r01i = {eq_r01[2*RFL_NCOV_W-1], eq_r01[RFL_NCOV_W+:RFL_NCOV_W]};

  // Microprogram of the three lanes: operands, chain start and sign
  reg signed [EQ_WIDE_W-1:0] a0_a;
  reg signed [EQ_WIDE_W-1:0] a0_b;
  reg a0_first;
  reg a0_neg;
  reg signed [EQ_WIDE_W-1:0] a1_a;
  reg signed [EQ_WIDE_W-1:0] a1_b;
  reg a1_first;
  reg a1_neg;
  reg signed [EQ_WIDE_W-1:0] a2_a;
  reg signed [EQ_WIDE_W-1:0] a2_b;
  reg a2_first;
  reg a2_neg;

  always @(*) begin
    a0_a = h0r;
    a0_b = h3r;
    a0_first = 1'b0;
    a0_neg = 1'b0;
    case (eq_slot)
      // det H, real part
      4'd0: a0_first = 1'b1;
      4'd1: begin
        a0_a   = h0i;
        a0_b   = h3i;
        a0_neg = 1'b1;
      end
      4'd2: begin
        a0_a   = h2r;
        a0_b   = h1r;
        a0_neg = 1'b1;
      end
      4'd3: begin
        a0_a = h2i;
        a0_b = h1i;
      end
      // u0 antenna 0, imaginary: r11 h0i - r01r h1i - r01i h1r
      4'd4: begin
        a0_a = r11;
        a0_b = h0i;
        a0_first = 1'b1;
      end
      4'd5: begin
        a0_a   = r01r;
        a0_b   = h1i;
        a0_neg = 1'b1;
      end
      4'd6: begin
        a0_a   = r01i;
        a0_b   = h1r;
        a0_neg = 1'b1;
      end
      // u1 antenna 0, real: r11 h2r - r01r h3r + r01i h3i
      4'd7: begin
        a0_a = r11;
        a0_b = h2r;
        a0_first = 1'b1;
      end
      4'd8: begin
        a0_a   = r01r;
        a0_b   = h3r;
        a0_neg = 1'b1;
      end
      4'd9: begin
        a0_a = r01i;
        a0_b = h3i;
      end
      // u1 antenna 1, imaginary: r00 h3i - r01r h2i + r01i h2r
      4'd10: begin
        a0_a = r00;
        a0_b = h3i;
        a0_first = 1'b1;
      end
      4'd11: begin
        a0_a   = r01r;
        a0_b   = h2i;
        a0_neg = 1'b1;
      end
      default: begin
        a0_a = r01i;
        a0_b = h2r;
      end
    endcase
  end

  always @(*) begin
    a1_a = h0r;
    a1_b = h3i;
    a1_first = 1'b0;
    a1_neg = 1'b0;
    case (eq_slot)
      // det H, imaginary part
      4'd0: a1_first = 1'b1;
      4'd1: begin
        a1_a = h0i;
        a1_b = h3r;
      end
      4'd2: begin
        a1_a   = h2r;
        a1_b   = h1i;
        a1_neg = 1'b1;
      end
      4'd3: begin
        a1_a   = h2i;
        a1_b   = h1r;
        a1_neg = 1'b1;
      end
      // Timing ramp dtau (k - 6 NRB)
      4'd4: begin
        a1_a = dtau;
        a1_b = kk;
        a1_first = 1'b1;
      end
      // u0 antenna 1, imaginary: r00 h1i - r01r h0i + r01i h0r
      4'd5: begin
        a1_a = r00;
        a1_b = h1i;
        a1_first = 1'b1;
      end
      4'd6: begin
        a1_a   = r01r;
        a1_b   = h0i;
        a1_neg = 1'b1;
      end
      4'd7: begin
        a1_a = r01i;
        a1_b = h0r;
      end
      // u1 antenna 1, real: r00 h3r - r01r h2r - r01i h2i
      4'd8: begin
        a1_a = r00;
        a1_b = h3r;
        a1_first = 1'b1;
      end
      4'd9: begin
        a1_a   = r01r;
        a1_b   = h2r;
        a1_neg = 1'b1;
      end
      4'd10: begin
        a1_a   = r01i;
        a1_b   = h2i;
        a1_neg = 1'b1;
      end
      // |D|^2 of the normalized det H
      4'd11: begin
        a1_a = dmr;
        a1_b = dmr;
        a1_first = 1'b1;
      end
      default: begin
        a1_a = dmi;
        a1_b = dmi;
      end
    endcase
  end

  always @(*) begin
    a2_a = r11;
    a2_b = h0r;
    a2_first = 1'b0;
    a2_neg = 1'b0;
    case (eq_slot)
      // Idle
      4'd0: a2_first = 1'b1;
      // u0 antenna 0, real: r11 h0r - r01r h1r + r01i h1i
      4'd1: a2_first = 1'b1;
      4'd2: begin
        a2_a   = r01r;
        a2_b   = h1r;
        a2_neg = 1'b1;
      end
      4'd3: begin
        a2_a = r01i;
        a2_b = h1i;
      end
      // u0 antenna 1, real: r00 h1r - r01r h0r - r01i h0i
      4'd4: begin
        a2_a = r00;
        a2_b = h1r;
        a2_first = 1'b1;
      end
      4'd5: begin
        a2_a   = r01r;
        a2_b   = h0r;
        a2_neg = 1'b1;
      end
      4'd6: begin
        a2_a   = r01i;
        a2_b   = h0i;
        a2_neg = 1'b1;
      end
      // u1 antenna 0, imaginary: r11 h2i - r01r h3i - r01i h3r
      4'd7: begin
        a2_a = r11;
        a2_b = h2i;
        a2_first = 1'b1;
      end
      4'd8: begin
        a2_a   = r01r;
        a2_b   = h3i;
        a2_neg = 1'b1;
      end
      4'd9: begin
        a2_a   = r01i;
        a2_b   = h3r;
        a2_neg = 1'b1;
      end
      // det R = r00 r11 - r01r^2 - r01i^2
      4'd10: begin
        a2_a = r00;
        a2_b = r11;
        a2_first = 1'b1;
      end
      4'd11: begin
        a2_a   = r01r;
        a2_b   = r01r;
        a2_neg = 1'b1;
      end
      default: begin
        a2_a   = r01i;
        a2_b   = r01i;
        a2_neg = 1'b1;
      end
    endcase
  end

  wire signed [EQ_ACC_W-1:0] acc0;
  wire signed [EQ_ACC_W-1:0] acc1;
  wire signed [EQ_ACC_W-1:0] acc2;

  rfl_eq_lane #(
      .OP_W (EQ_WIDE_W),
      .ACC_W(EQ_ACC_W)
  ) u_lane0 (
      .clk          (clk),
      .eq_lane_a    (a0_a),
      .eq_lane_b    (a0_b),
      .eq_lane_first(a0_first),
      .eq_lane_neg  (a0_neg),
      .eq_lane_acc  (acc0)
  );

  rfl_eq_lane #(
      .OP_W (EQ_WIDE_W),
      .ACC_W(EQ_ACC_W)
  ) u_lane1 (
      .clk          (clk),
      .eq_lane_a    (a1_a),
      .eq_lane_b    (a1_b),
      .eq_lane_first(a1_first),
      .eq_lane_neg  (a1_neg),
      .eq_lane_acc  (acc1)
  );

  rfl_eq_lane #(
      .OP_W (EQ_WIDE_W),
      .ACC_W(EQ_ACC_W)
  ) u_lane2 (
      .clk          (clk),
      .eq_lane_a    (a2_a),
      .eq_lane_b    (a2_b),
      .eq_lane_first(a2_first),
      .eq_lane_neg  (a2_neg),
      .eq_lane_acc  (acc2)
  );

  // Capture each chain three cycles after its last product
  reg [EQ_ACC_W-1:0] u00r;
  reg [EQ_ACC_W-1:0] u00i;
  reg [EQ_ACC_W-1:0] u01r;
  reg [EQ_ACC_W-1:0] u01i;
  reg [EQ_ACC_W-1:0] u10r;
  reg [EQ_ACC_W-1:0] u10i;
  reg [EQ_ACC_W-1:0] u11r;
  reg [EQ_ACC_W-1:0] u11i;

  always @(posedge clk) begin
    case (eq_slot)
      SLOT_C6:  u00r <= acc2;
      SLOT_C9: begin
        u00i <= acc0;
        u01r <= acc2;
      end
      SLOT_C10: u01i <= acc1;
      SLOT_C12: begin
        u10r <= acc0;
        u10i <= acc2;
      end
      SLOT_C13: u11r <= acc1;
      SLOT_C15: begin
        u11i <= acc0;
        eq_dm_pow <= acc1;
        eq_det_r <= acc2;
      end
      default:  ;
    endcase
  end

  assign eq_det_re = acc0;
  assign eq_det_im = acc1;
  assign eq_ramp = acc1;
  assign eq_u0 = {u01i, u01r, u00i, u00r};
  assign eq_u1 = {u11i, u11r, u10i, u10r};

endmodule
