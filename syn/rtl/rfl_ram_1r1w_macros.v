// One-read one-write RAM from ASAP7 fakeregfile macros

module rfl_ram_1r1w_macros #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32,
    parameter integer AW = 6
) (
    input  wire             clk,
    input  wire             ram_wen,
    input  wire [   AW-1:0] ram_waddr,
    input  wire [WIDTH-1:0] ram_wdata,
    input  wire             ram_ren,
    input  wire [   AW-1:0] ram_raddr,
    output wire [WIDTH-1:0] ram_rdata
);

  // Macro table: depth, width, and footprint in units of 10 nm from the LEF
  // views, each side grown by the 2 um placement halo
  localparam integer MACRO_N = 3;
  localparam integer HALO = 400;

  function integer macro_depth(input integer index);
    case (index)
      0: macro_depth = 128;
      1: macro_depth = 32;
      default: macro_depth = 64;
    endcase
  endfunction

  function integer macro_width(input integer index);
    case (index)
      0: macro_width = 64;
      1: macro_width = 46;
      default: macro_width = 64;
    endcase
  endfunction

  function integer macro_area(input integer index);
    case (index)
      0: macro_area = (836 + HALO) * (3360 + HALO);
      1: macro_area = (608 + HALO) * (1680 + HALO);
      default: macro_area = (836 + HALO) * (2800 + HALO);
    endcase
  endfunction

  function integer tiles(input integer index, input integer depth, input integer width);
    tiles = ((depth + macro_depth(index) - 1) / macro_depth(index)) *
        ((width + macro_width(index) - 1) / macro_width(index));
  endfunction

  // Pick the macro whose tiling takes the least floor area, then the fewest
  // tiles
  function integer best_macro(input integer depth, input integer width);
    integer index;
    integer cost;
    integer best_cost;
    begin
      best_macro = 0;
      best_cost  = tiles(0, depth, width) * macro_area(0);
      for (index = 1; index < MACRO_N; index = index + 1) begin
        cost = tiles(index, depth, width) * macro_area(index);
        if (cost < best_cost || (cost == best_cost && tiles(
                index, depth, width
            ) < tiles(
                best_macro, depth, width
            ))) begin
          best_macro = index;
          best_cost  = cost;
        end
      end
    end
  endfunction

  localparam integer MACRO = best_macro(DEPTH, WIDTH);
  localparam integer MACRO_DEPTH = macro_depth(MACRO);
  localparam integer MACRO_WIDTH = macro_width(MACRO);
  localparam integer MACRO_AW = $clog2(MACRO_DEPTH);
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam integer PAD_W = COLS * MACRO_WIDTH;

  // Split both addresses into row and macro address
  wire [MACRO_AW-1:0] macro_waddr;
  wire [MACRO_AW-1:0] macro_raddr;
  wire [   ROW_W-1:0] write_row;
  wire [   ROW_W-1:0] read_addr_row;

  generate
    if (AW >= MACRO_AW) begin : g_long_addr
      assign macro_waddr = ram_waddr[MACRO_AW-1:0];
      assign macro_raddr = ram_raddr[MACRO_AW-1:0];
    end else begin : g_short_addr
      assign macro_waddr = {{(MACRO_AW - AW) {1'b0}}, ram_waddr};
      assign macro_raddr = {{(MACRO_AW - AW) {1'b0}}, ram_raddr};
    end

    if (ROWS > 1) begin : g_rows
      assign write_row = ram_waddr[MACRO_AW+:ROW_W];
      assign read_addr_row = ram_raddr[MACRO_AW+:ROW_W];
    end else begin : g_one_row
      assign write_row = 1'b0;
      assign read_addr_row = 1'b0;
    end
  endgenerate

  // Pad the write word to whole macros
  wire [PAD_W-1:0] pad_wdata;

  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign pad_wdata = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};
    end else begin : g_no_pad
      assign pad_wdata = ram_wdata;
    end
  endgenerate

  // Remember the row of the last read for the output select. It has no
  // reset, like the wrapper, and matters only once a read has set it.
  reg [ROW_W-1:0] read_row;

  always @(posedge clk) begin
    if (ram_ren) begin
      read_row <= read_addr_row;
    end
  end

  // Macro grid, one write and one read enable per row
  wire [PAD_W-1:0] row_rdata[0:ROWS-1];
  wire [MACRO_WIDTH-1:0] write_mask = {MACRO_WIDTH{1'b1}};

  genvar r;
  genvar c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire row_wen = ram_wen && (write_row == r);
      wire row_ren = ram_ren && (read_addr_row == r);

      for (c = 0; c < COLS; c = c + 1) begin : g_col
        wire [MACRO_WIDTH-1:0] wd = pad_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        wire [MACRO_WIDTH-1:0] rd;

        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rd;

        if (MACRO == 0) begin : g_m
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (macro_waddr),
              .wdata_in (wd),
              .wmask_in (write_mask),
              .rclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (macro_raddr),
              .rdata_out(rd)
          );
        end else if (MACRO == 1) begin : g_m
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (macro_waddr),
              .wdata_in (wd),
              .wmask_in (write_mask),
              .rclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (macro_raddr),
              .rdata_out(rd)
          );
        end else begin : g_m
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (macro_waddr),
              .wdata_in (wd),
              .wmask_in (write_mask),
              .rclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (macro_raddr),
              .rdata_out(rd)
          );
        end
      end
    end
  endgenerate

  // Select the row that was read. The padding bits of the last column are
  // never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] read_word = row_rdata[read_row];
  /* verilator lint_on UNUSEDSIGNAL */

  assign ram_rdata = read_word[WIDTH-1:0];

endmodule
