// Equalizer reciprocal, normalize, seed table and one Newton step

module rfl_eq_recip #(
    parameter integer ARG_W   = 33,
    parameter integer LEAD_W  = 6,
    parameter integer MANT_W  = 16,
    parameter integer VALUE_W = 16
) (
    clk,
    eq_recip_arg,
    eq_recip_mant,
    eq_recip_lead,
    eq_recip_zero,
    eq_recip_value
);

  `include "rfl_defs.vh"

  localparam integer SEED_AW = 7;
  localparam integer SEED_W = 10;
  localparam integer OFFSET_W = 4;
  localparam integer SLOPE_W = 8;
  localparam integer SLOPE_FRAC = 4;
  localparam integer REST_W = 2;
  localparam integer STEP_W = SLOPE_W + OFFSET_W;
  localparam integer PROD_W = MANT_W + SEED_W;
  localparam integer CORR_DROP = 8;
  localparam integer CORR_W = PROD_W - CORR_DROP;
  localparam integer REFINED_W = SEED_W + CORR_W;
  localparam integer ROUND_DROP = 12;
  localparam integer ROUNDED_W = REFINED_W - ROUND_DROP + 1;
  localparam [REFINED_W-1:0] ROUND_HALF = {
    {(REFINED_W - ROUND_DROP) {1'b0}}, 1'b1, {(ROUND_DROP - 1) {1'b0}}
  };
  localparam [VALUE_W-1:0] VALUE_MAX = {1'b0, {(VALUE_W - 1) {1'b1}}};
  localparam integer TOP_INT = ARG_W - 1;
  localparam [LEAD_W-1:0] TOP = TOP_INT[LEAD_W-1:0];

  input wire clk;
  input wire [ARG_W-1:0] eq_recip_arg;
  output wire [MANT_W-2:0] eq_recip_mant;
  output wire [LEAD_W-1:0] eq_recip_lead;
  output wire eq_recip_zero;
  output wire [VALUE_W-1:0] eq_recip_value;

  reg [LEAD_W-1:0] eq_lead;
  integer bit_index;

  reg [ARG_W-1:0] eq_arg_s1;
  reg [LEAD_W-1:0] eq_lead_s1;
  reg eq_zero_s1;
  reg [MANT_W-1:0] eq_mant_s2;
  reg [LEAD_W-1:0] eq_lead_s2;
  reg eq_zero_s2;
  reg [MANT_W-1:0] eq_mant_s3;
  reg [LEAD_W-1:0] eq_lead_s3;
  reg eq_zero_s3;
  reg [PROD_W-1:0] eq_prod_s4;
  reg [SEED_W-1:0] eq_seed_s4;
  reg [LEAD_W-1:0] eq_lead_s4;
  reg eq_zero_s4;
  reg [CORR_W-1:0] eq_corr_s5;
  reg [SEED_W-1:0] eq_seed_s5;
  reg [LEAD_W-1:0] eq_lead_s5;
  reg eq_zero_s5;
  reg [REFINED_W-1:0] eq_refined_s6;
  reg [LEAD_W-1:0] eq_lead_s6;
  reg eq_zero_s6;
  reg [VALUE_W-1:0] eq_value_s7;
  reg [LEAD_W-1:0] eq_lead_s7;
  reg eq_zero_s7;

  reg [SEED_W-1:0] eq_seed_s3;
  wire [SEED_W-1:0] eq_seed_base;
  wire [SLOPE_W-1:0] eq_seed_slope;
  wire [REST_W-1:0] eq_seed_rest;

  // Each of these keeps only its upper bits, by design
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ARG_W-1:0] eq_norm_s1 = eq_arg_s1 << (TOP - eq_lead_s1);
  wire [PROD_W:0] eq_corr_full_s4 = {1'b1, {PROD_W{1'b0}}} - {1'b0, eq_prod_s4};
  wire [REFINED_W-1:0] eq_round_s6 = eq_refined_s6 + ROUND_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROUNDED_W-1:0] eq_rounded_s6 = {1'b0, eq_round_s6[REFINED_W-1:ROUND_DROP]};

  // Find the leading one
  always @(*) begin
    eq_lead = {LEAD_W{1'b0}};
    for (bit_index = 0; bit_index < ARG_W; bit_index = bit_index + 1) begin
      if (eq_recip_arg[bit_index]) begin
        eq_lead = bit_index[LEAD_W-1:0];
      end
    end
  end

  // Normalize to a mantissa in [1, 2)
  always @(posedge clk) begin
    eq_arg_s1  <= eq_recip_arg;
    eq_lead_s1 <= eq_lead;
    eq_zero_s1 <= (eq_recip_arg == {ARG_W{1'b0}});
    eq_mant_s2 <= eq_norm_s1[ARG_W-1-:MANT_W];
    eq_lead_s2 <= eq_lead_s1;
    eq_zero_s2 <= eq_zero_s1;
  end

  rfl_eq_recip_table u_seed (
      .eq_seed_index(eq_mant_s2[MANT_W-2-:SEED_AW]),
      .eq_seed_base (eq_seed_base),
      .eq_seed_slope(eq_seed_slope),
      .eq_seed_rest (eq_seed_rest)
  );

  // Rebuild the seed from its segment line and rest
  wire [OFFSET_W-1:0] eq_seed_offset = eq_mant_s2[MANT_W-2-SEED_AW+OFFSET_W-:OFFSET_W];
  // The step's fraction bits are dropped, as in the table generator
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STEP_W-1:0] eq_seed_step = eq_seed_slope * eq_seed_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SEED_W-1:0] eq_seed_fall = {{(SEED_W - STEP_W + SLOPE_FRAC) {1'b0}}, eq_seed_step[STEP_W-1:SLOPE_FRAC]};

  always @(posedge clk) begin
    eq_seed_s3 <= eq_seed_base - eq_seed_fall + {{(SEED_W - REST_W) {1'b0}}, eq_seed_rest};
  end

  // Newton step r1 = r0 (2 - m r0)
  always @(posedge clk) begin
    eq_mant_s3    <= eq_mant_s2;
    eq_lead_s3    <= eq_lead_s2;
    eq_zero_s3    <= eq_zero_s2;
    eq_prod_s4    <= eq_mant_s3 * eq_seed_s3;
    eq_seed_s4    <= eq_seed_s3;
    eq_lead_s4    <= eq_lead_s3;
    eq_zero_s4    <= eq_zero_s3;
    eq_corr_s5    <= eq_corr_full_s4[PROD_W-1:CORR_DROP];
    eq_seed_s5    <= eq_seed_s4;
    eq_lead_s5    <= eq_lead_s4;
    eq_zero_s5    <= eq_zero_s4;
    eq_refined_s6 <= eq_seed_s5 * eq_corr_s5;
    eq_lead_s6    <= eq_lead_s5;
    eq_zero_s6    <= eq_zero_s5;
  end

  // Round, and clamp the one case that reaches 1.0
  always @(posedge clk) begin
    if (eq_zero_s6 || (eq_rounded_s6 > {{(ROUNDED_W - VALUE_W) {1'b0}}, VALUE_MAX})) begin
      eq_value_s7 <= VALUE_MAX;
    end else begin
      eq_value_s7 <= eq_rounded_s6[VALUE_W-1:0];
    end
    eq_lead_s7 <= eq_lead_s6;
    eq_zero_s7 <= eq_zero_s6;
  end

  assign eq_recip_mant  = eq_mant_s2[MANT_W-1:1];
  assign eq_recip_lead  = eq_lead_s7;
  assign eq_recip_zero  = eq_zero_s7;
  assign eq_recip_value = eq_value_s7;

endmodule
