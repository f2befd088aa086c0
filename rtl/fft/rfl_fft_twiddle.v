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
  localparam integer TW_VALUE_W = 12;
  localparam integer TW_W = TW_VALUE_W + 1;
  // 2^11 cos(pi/4), the one point that falls outside the table
  localparam [TW_VALUE_W-1:0] TW_DIAGONAL = 12'd1448;
  localparam [1:0] OCT_0 = 2'd0;
  localparam [1:0] OCT_1 = 2'd1;
  localparam [1:0] OCT_2 = 2'd2;
  localparam [1:0] OCT_3 = 2'd3;

  wire [             1:0] octant = tw_idx[TW_IDX_W-1-:2];
  wire [   TW_ROM_AW-1:0] offset = tw_idx[TW_ROM_AW-1:0];

  reg  [   TW_ROM_AW-1:0] rom_addr_s1;
  reg  [             1:0] octant_s1;
  reg                     diagonal_s1;
  reg  [             1:0] octant_s2;
  reg                     diagonal_s2;
  wire [2*TW_VALUE_W-1:0] rom_data_s2;

  // Fold odd octants onto the table
  always @(posedge clk) begin
    rom_addr_s1 <= octant[0] ? (~offset + 1'b1) : offset;
    octant_s1   <= octant;
    diagonal_s1 <= octant[0] && (offset == {TW_ROM_AW{1'b0}});
    octant_s2   <= octant_s1;
    diagonal_s2 <= diagonal_s1;
  end

  rfl_fft_twiddle_rom u_rom (
      .clk     (clk),
      .rom_addr(rom_addr_s1),
      .rom_data(rom_data_s2)
  );

  wire [TW_VALUE_W-1:0] cos_s2 = diagonal_s2 ? TW_DIAGONAL : rom_data_s2[TW_VALUE_W-1:0];
  wire [TW_VALUE_W-1:0] sin_s2 = diagonal_s2 ? TW_DIAGONAL : rom_data_s2[2*TW_VALUE_W-1:TW_VALUE_W];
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
