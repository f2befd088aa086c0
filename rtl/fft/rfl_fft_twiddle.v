// FFT twiddle lookup

module rfl_fft_twiddle (
    input  wire        clk,
    input  wire [ 9:0] tw_idx,
    output reg  [12:0] tw_cos,
    output reg  [12:0] tw_sin
);

  `include "rfl_defs.vh"

  localparam integer TW_IDX_W = 10;
  localparam integer TW_ROM_AW = 8;
  localparam integer TW_SEGMENT_W = 4;
  localparam integer TW_X_W = TW_ROM_AW - TW_SEGMENT_W;
  localparam integer TW_SLOPE_W = 7;
  localparam integer TW_PROD_W = TW_X_W + TW_SLOPE_W;
  localparam integer TW_SLOPE_SHIFT = 4;
  localparam integer TW_VALUE_W = 12;
  localparam integer TW_W = TW_VALUE_W + 1;
  localparam integer TW_SIN_RES_W = 1;
  localparam integer TW_COS_RES_W = 1;
  localparam integer TW_ROM_W = TW_SIN_RES_W + TW_COS_RES_W;

  // 2^11 cos(pi/4), the one point that falls outside the table
  localparam [TW_VALUE_W-1:0] TW_DIAGONAL = 12'd1448;
  localparam [1:0] OCT_0 = 2'd0;
  localparam [1:0] OCT_1 = 2'd1;
  localparam [1:0] OCT_2 = 2'd2;
  localparam [1:0] OCT_3 = 2'd3;

  wire [           1:0] octant = tw_idx[TW_IDX_W-1-:2];
  wire [ TW_ROM_AW-1:0] offset = tw_idx[TW_ROM_AW-1:0];

  reg  [ TW_ROM_AW-1:0] rom_addr_s1;
  reg  [           1:0] octant_s1;
  reg                   diagonal_s1;
  reg  [           1:0] octant_s2;
  reg                   diagonal_s2;
  reg  [TW_VALUE_W-1:0] sin_line_s2;
  reg  [TW_VALUE_W-1:0] cos_line_s2;
  wire [  TW_ROM_W-1:0] rom_data_s2;

  // Fold odd octants onto the table
  always @(posedge clk) begin
    rom_addr_s1 <= octant[0] ? (~offset + 1'b1) : offset;
    octant_s1   <= octant;
    diagonal_s1 <= octant[0] && (offset == {TW_ROM_AW{1'b0}});
    octant_s2   <= octant_s1;
    diagonal_s2 <= diagonal_s1;
  end

  // Line of the sixteenth of the table that the entry falls in
  wire [TW_SLOPE_W-1:0] sin_slope;
  wire [TW_SLOPE_W-1:0] cos_slope;
  wire [TW_VALUE_W-1:0] sin_base;
  wire [TW_VALUE_W-1:0] cos_base;

  wire [TW_X_W-1:0] x_s1 = rom_addr_s1[TW_X_W-1:0];
  // The products' four fraction bits are dropped, as in the generator
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TW_PROD_W-1:0] sin_step = x_s1 * sin_slope;
  wire [TW_PROD_W-1:0] cos_step = x_s1 * cos_slope;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TW_VALUE_W-1:0] sin_rise = {
    {(TW_VALUE_W - TW_PROD_W + TW_SLOPE_SHIFT) {1'b0}}, sin_step[TW_PROD_W-1:TW_SLOPE_SHIFT]
  };
  wire [TW_VALUE_W-1:0] cos_fall = {
    {(TW_VALUE_W - TW_PROD_W + TW_SLOPE_SHIFT) {1'b0}}, cos_step[TW_PROD_W-1:TW_SLOPE_SHIFT]
  };

  // Evaluate the line beside the table read
  always @(posedge clk) begin
    sin_line_s2 <= sin_base + sin_rise;
    cos_line_s2 <= cos_base - cos_fall;
  end

  rfl_fft_twiddle_rom u_rom (
      .clk           (clk),
      .rom_addr      (rom_addr_s1),
      .rom_data      (rom_data_s2),
      .line_segment  (rom_addr_s1[TW_ROM_AW-1-:TW_SEGMENT_W]),
      .line_sin_base (sin_base),
      .line_sin_slope(sin_slope),
      .line_cos_base (cos_base),
      .line_cos_slope(cos_slope)
  );

  // Add the residuals
  wire [TW_SIN_RES_W-1:0] sin_res_s2 = rom_data_s2[TW_SIN_RES_W-1:0];
  wire [TW_COS_RES_W-1:0] cos_res_s2 = rom_data_s2[TW_ROM_W-1:TW_SIN_RES_W];
  wire [TW_VALUE_W-1:0] sin_table_s2 = sin_line_s2 +
      {{(TW_VALUE_W - TW_SIN_RES_W) {1'b0}}, sin_res_s2};
  wire [TW_VALUE_W-1:0] cos_table_s2 = cos_line_s2 -
      {{(TW_VALUE_W - TW_COS_RES_W) {1'b0}}, cos_res_s2};

  wire [TW_VALUE_W-1:0] cos_s2 = diagonal_s2 ? TW_DIAGONAL : cos_table_s2;
  wire [TW_VALUE_W-1:0] sin_s2 = diagonal_s2 ? TW_DIAGONAL : sin_table_s2;
  wire [TW_W-1:0] cos_ext = {1'b0, cos_s2};
  wire [TW_W-1:0] sin_ext = {1'b0, sin_s2};

  // Apply the octant symmetry
  always @(posedge clk) begin
    case (octant_s2)
      OCT_0: begin
        tw_cos <= cos_ext;
        tw_sin <= sin_ext;
      end
      OCT_1: begin
        tw_cos <= sin_ext;
        tw_sin <= cos_ext;
      end
      OCT_2: begin
        tw_cos <= ~sin_ext + 1'b1;
        tw_sin <= cos_ext;
      end
      OCT_3: begin
        tw_cos <= ~cos_ext + 1'b1;
        tw_sin <= sin_ext;
      end
    endcase
  end

endmodule
