// Ingress NCO, phase accumulator and interpolated sine and cosine

module rfl_ingress_nco (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        nco_step,
    input  wire [31:0] nco_freq,
    input  wire [31:0] nco_trk_freq,
    input  wire        nco_trk_load,
    output reg  [15:0] nco_sin,
    output reg  [15:0] nco_cos
);

  `include "rfl_defs.vh"

  localparam integer NCO_PHASE_W = 32;
  localparam integer NCO_QUAD_W = 2;
  localparam integer NCO_INDEX_W = 7;
  localparam integer NCO_FRAC_W = 12;
  localparam integer NCO_REST_W = NCO_INDEX_W + NCO_FRAC_W;
  localparam integer NCO_USED_W = NCO_QUAD_W + NCO_REST_W;
  localparam integer NCO_VALUE_W = 15;
  localparam integer NCO_DELTA_W = 9;
  localparam integer NCO_ROM_W = NCO_DELTA_W + NCO_VALUE_W;
  localparam integer NCO_PROD_W = NCO_DELTA_W + NCO_FRAC_W;
  localparam integer NCO_OUT_W = 16;

  reg  [NCO_PHASE_W-1:0] nco_phase;
  reg  [NCO_PHASE_W-1:0] nco_trk;
  reg  [NCO_PHASE_W-1:0] nco_inc;
  reg                    nco_add;
  reg  [ NCO_USED_W-1:0] nco_phase_s1;
  reg                    nco_fold_sin;
  reg                    nco_fold_cos;
  reg                    nco_valid_s2;
  reg                    nco_valid_s3;
  reg                    nco_valid_s4;
  reg                    nco_cos_s2;
  reg                    nco_cos_s3;
  reg                    nco_cos_s4;

  reg  [ NCO_FRAC_W-1:0] nco_frac_s2;
  reg                    nco_neg_s2;
  reg  [ NCO_PROD_W-1:0] nco_prod_s3;
  reg  [NCO_VALUE_W-1:0] nco_value_s3;
  reg                    nco_neg_s3;
  reg  [NCO_VALUE_W-1:0] nco_mag_s4;
  reg                    nco_neg_s4;

  wire [  NCO_ROM_W-1:0] nco_rom_data;
  wire [ NCO_QUAD_W-1:0] nco_quad_sin = nco_phase_s1[NCO_USED_W-1-:NCO_QUAD_W];
  wire [ NCO_QUAD_W-1:0] nco_quad_cos = nco_quad_sin + 1'b1;
  wire [ NCO_QUAD_W-1:0] nco_quad = nco_fold_cos ? nco_quad_cos : nco_quad_sin;
  wire [ NCO_REST_W-1:0] nco_rest = nco_phase_s1[NCO_REST_W-1:0];
  wire [ NCO_REST_W-1:0] nco_fold = nco_quad[0] ? ~nco_rest : nco_rest;
  wire [NCO_INDEX_W-1:0] nco_index = nco_fold[NCO_REST_W-1-:NCO_INDEX_W];
  wire [ NCO_FRAC_W-1:0] nco_frac = nco_fold[NCO_FRAC_W-1:0];
  wire [NCO_VALUE_W-1:0] nco_rom_value = nco_rom_data[NCO_VALUE_W-1:0];
  wire [NCO_DELTA_W-1:0] nco_rom_delta = nco_rom_data[NCO_ROM_W-1-:NCO_DELTA_W];
  wire [  NCO_OUT_W-1:0] nco_signed = nco_neg_s4 ? -{1'b0, nco_mag_s4} : {1'b0, nco_mag_s4};

  // Hold the loop's word between symbol boundaries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_trk <= {NCO_PHASE_W{1'b0}};
    end else if (srst) begin
      nco_trk <= {NCO_PHASE_W{1'b0}};
    end else if (nco_trk_load) begin
      nco_trk <= nco_trk_freq;
    end
  end

  // Register the increment of each pair and add it in the next cycle, so the
  // accumulator adds a registered word. Pairs are at least two cycles apart,
  // so the phase read at a pair already holds every earlier increment.
  always @(posedge clk) begin
    if (nco_step) begin
      nco_inc <= nco_freq + nco_trk;
    end
  end

  // Advance the phase once per pair; configuration never reloads it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_add   <= 1'b0;
      nco_phase <= {NCO_PHASE_W{1'b0}};
    end else if (srst) begin
      nco_add   <= 1'b0;
      nco_phase <= {NCO_PHASE_W{1'b0}};
    end else begin
      nco_add <= nco_step;
      if (nco_add) begin
        nco_phase <= nco_phase + nco_inc;
      end
    end
  end

  always @(posedge clk) begin
    if (nco_step) begin
      nco_phase_s1 <= nco_phase[NCO_PHASE_W-1-:NCO_USED_W];
    end
  end

  // Stage valids and cosine tags, sine then cosine through the shared stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_fold_sin <= 1'b0;
      nco_fold_cos <= 1'b0;
      nco_valid_s2 <= 1'b0;
      nco_valid_s3 <= 1'b0;
      nco_valid_s4 <= 1'b0;
      nco_cos_s2   <= 1'b0;
      nco_cos_s3   <= 1'b0;
      nco_cos_s4   <= 1'b0;
    end else if (srst) begin
      nco_fold_sin <= 1'b0;
      nco_fold_cos <= 1'b0;
      nco_valid_s2 <= 1'b0;
      nco_valid_s3 <= 1'b0;
      nco_valid_s4 <= 1'b0;
      nco_cos_s2   <= 1'b0;
      nco_cos_s3   <= 1'b0;
      nco_cos_s4   <= 1'b0;
    end else begin
      nco_fold_sin <= nco_step;
      nco_fold_cos <= nco_fold_sin;
      nco_valid_s2 <= nco_fold_sin || nco_fold_cos;
      nco_valid_s3 <= nco_valid_s2;
      nco_valid_s4 <= nco_valid_s3;
      nco_cos_s2   <= nco_fold_cos;
      nco_cos_s3   <= nco_cos_s2;
      nco_cos_s4   <= nco_cos_s3;
    end
  end

  // Quarter-wave table
  rfl_ingress_sine_rom u_sine_rom (
      .clk     (clk),
      .rom_addr(nco_index),
      .rom_data(nco_rom_data)
  );

  // Fold, interpolate and restore the sign
  always @(posedge clk) begin
    nco_frac_s2 <= nco_frac;
    nco_neg_s2  <= nco_quad[1];
    if (nco_valid_s2) begin
      nco_prod_s3  <= nco_rom_delta * nco_frac_s2;
      nco_value_s3 <= nco_rom_value;
      nco_neg_s3   <= nco_neg_s2;
    end
    if (nco_valid_s3) begin
      nco_mag_s4 <= nco_value_s3 + {{(NCO_VALUE_W - NCO_DELTA_W) {1'b0}}, nco_prod_s3[NCO_PROD_W-1:NCO_FRAC_W]}
          + {{(NCO_VALUE_W - 1) {1'b0}}, nco_prod_s3[NCO_FRAC_W-1]};
      nco_neg_s4 <= nco_neg_s3;
    end
  end

  always @(posedge clk) begin
    if (nco_valid_s4 && !nco_cos_s4) begin
      nco_sin <= nco_signed;
    end
    if (nco_valid_s4 && nco_cos_s4) begin
      nco_cos <= nco_signed;
    end
  end

endmodule
