// Equalizer block normalizer, four values on one shift

module rfl_eq_norm #(
    parameter integer IN_W   = 40,
    parameter integer OUT_W  = 16,
    parameter integer LEAD_W = 6,
    parameter integer SH_W   = 11
) (
    clk,
    eq_norm_in,
    eq_norm_out,
    eq_norm_shift
);

  localparam integer NVAL = 4;
  localparam integer PAD_W = OUT_W - 1;
  localparam integer WIDE_W = IN_W + PAD_W;
  localparam integer KEEP_W = OUT_W + 1;
  localparam integer ROUND_W = KEEP_W + 1;
  localparam integer TOP_INT = OUT_W - 2;
  localparam signed [SH_W-1:0] TOP = TOP_INT[SH_W-1:0];
  localparam signed [ROUND_W-1:0] ROUND_ONE = 1;
  localparam signed [ROUND_W-1:0] OUT_MAX = {3'b000, {(OUT_W - 1) {1'b1}}};

  input wire clk;
  input wire [NVAL*IN_W-1:0] eq_norm_in;
  output wire [NVAL*OUT_W-1:0] eq_norm_out;
  output wire [SH_W-1:0] eq_norm_shift;

  reg [IN_W-1:0] eq_magnitude;
  reg [LEAD_W-1:0] eq_lead;
  integer value_index;
  integer bit_index;

  reg [NVAL*IN_W-1:0] eq_value_s1;
  reg [LEAD_W-1:0] eq_lead_s1;

  // Find the leading one of all magnitudes together
  always @(*) begin
    eq_magnitude = {IN_W{1'b0}};
    for (value_index = 0; value_index < NVAL; value_index = value_index + 1) begin
      eq_magnitude = eq_magnitude | (eq_norm_in[value_index*IN_W+:IN_W] ^
          {IN_W{eq_norm_in[value_index*IN_W+IN_W-1]}});
    end
    eq_lead = {LEAD_W{1'b0}};
    for (bit_index = 0; bit_index < IN_W; bit_index = bit_index + 1) begin
      if (eq_magnitude[bit_index]) begin
        eq_lead = bit_index[LEAD_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    eq_value_s1 <= eq_norm_in;
    eq_lead_s1  <= eq_lead;
  end

  // Shift so that the leading one lands below the sign bit, rounding when
  // bits leave and saturating the one case that rounds up to full scale
  genvar lane;
  generate
    for (lane = 0; lane < NVAL; lane = lane + 1) begin : g_value
      wire signed [WIDE_W-1:0] eq_wide = {eq_value_s1[lane*IN_W+:IN_W], {PAD_W{1'b0}}};
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [WIDE_W-1:0] eq_shifted = eq_wide >>> eq_lead_s1;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [ROUND_W-1:0] eq_keep = {eq_shifted[KEEP_W-1], eq_shifted[KEEP_W-1:0]};
      wire signed [ROUND_W-1:0] eq_round = (eq_keep + ROUND_ONE) >>> 1;
      wire eq_over = (eq_round > OUT_MAX);
      assign eq_norm_out[lane*OUT_W+:OUT_W] = eq_over ? OUT_MAX[OUT_W-1:0] : eq_round[OUT_W-1:0];
    end
  endgenerate

  assign eq_norm_shift = $signed({{(SH_W - LEAD_W) {1'b0}}, eq_lead_s1}) - TOP;

endmodule
