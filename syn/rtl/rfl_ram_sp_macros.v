// One-port RAM from ASAP7 fakeram macros

module rfl_ram_sp_macros #(
    parameter integer DEPTH = 1024,
    parameter integer WIDTH = 24,
    parameter integer AW = 10
) (
    input  wire             clk,
    input  wire             ram_en,
    input  wire             ram_we,
    input  wire [   AW-1:0] ram_addr,
    input  wire [WIDTH-1:0] ram_wdata,
    output wire [WIDTH-1:0] ram_rdata
);

  // Macro table: depth, width, and footprint in units of 10 nm from the LEF
  // views, each side grown by the 2 um placement halo
  localparam integer MACRO_N = 15;
  localparam integer HALO = 400;

  function integer macro_depth(input integer index);
    case (index)
      0: macro_depth = 128;
      1: macro_depth = 2048;
      2: macro_depth = 256;
      3: macro_depth = 256;
      4: macro_depth = 256;
      5: macro_depth = 64;
      6: macro_depth = 64;
      7: macro_depth = 64;
      8: macro_depth = 64;
      9: macro_depth = 256;
      10: macro_depth = 256;
      11: macro_depth = 32;
      12: macro_depth = 512;
      13: macro_depth = 64;
      default: macro_depth = 64;
    endcase
  endfunction

  function integer macro_width(input integer index);
    case (index)
      0: macro_width = 64;
      1: macro_width = 39;
      2: macro_width = 256;
      3: macro_width = 32;
      4: macro_width = 34;
      5: macro_width = 21;
      6: macro_width = 25;
      7: macro_width = 256;
      8: macro_width = 28;
      9: macro_width = 128;
      10: macro_width = 64;
      11: macro_width = 46;
      12: macro_width = 8;
      13: macro_width = 20;
      default: macro_width = 22;
    endcase
  endfunction

  function integer macro_area(input integer index);
    integer x;
    integer y;
    begin
      case (index)
        0: begin
          x = 1672;
          y = 2160;
        end
        1: begin
          x = 2033;
          y = 16660;
        end
        2: begin
          x = 3325;
          y = 8400;
        end
        3: begin
          x = 836;
          y = 4200;
        end
        4: begin
          x = 893;
          y = 4200;
        end
        5: begin
          x = 551;
          y = 1120;
        end
        6: begin
          x = 1311;
          y = 600;
        end
        7: begin
          x = 3325;
          y = 4680;
        end
        8: begin
          x = 1463;
          y = 600;
        end
        9: begin
          x = 1672;
          y = 8400;
        end
        10: begin
          x = 1672;
          y = 4200;
        end
        11: begin
          x = 608;
          y = 1120;
        end
        12: begin
          x = 418;
          y = 4200;
        end
        13: begin
          x = 532;
          y = 1120;
        end
        default: begin
          x = 589;
          y = 1120;
        end
      endcase
      macro_area = (x + HALO) * (y + HALO);
    end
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

  // Split the address into row and macro address
  wire [MACRO_AW-1:0] macro_addr;
  wire [   ROW_W-1:0] row;

  generate
    if (AW >= MACRO_AW) begin : g_long_addr
      assign macro_addr = ram_addr[MACRO_AW-1:0];
    end else begin : g_short_addr
      assign macro_addr = {{(MACRO_AW - AW) {1'b0}}, ram_addr};
    end

    if (ROWS > 1) begin : g_rows
      assign row = ram_addr[MACRO_AW+:ROW_W];
    end else begin : g_one_row
      assign row = 1'b0;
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
    if (ram_en && !ram_we) begin
      read_row <= row;
    end
  end

  // Macro grid, one enable per row
  wire [PAD_W-1:0] row_rdata[0:ROWS-1];

  genvar r;
  genvar c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire row_ce = ram_en && (row == r);

      for (c = 0; c < COLS; c = c + 1) begin : g_col
        wire [MACRO_WIDTH-1:0] wd = pad_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        wire [MACRO_WIDTH-1:0] rd;

        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rd;

        if (MACRO == 0) begin : g_m
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (MACRO == 1) begin : g_m
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (MACRO == 2) begin : g_m
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (MACRO == 3) begin : g_m
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (MACRO == 4) begin : g_m
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (MACRO == 5) begin : g_m
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (MACRO == 6) begin : g_m
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (MACRO == 7) begin : g_m
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (MACRO == 8) begin : g_m
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (MACRO == 9) begin : g_m
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (MACRO == 10) begin : g_m
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (MACRO == 11) begin : g_m
          fakeram_32x46 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (MACRO == 12) begin : g_m
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (MACRO == 13) begin : g_m
          fakeram_64x20 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else begin : g_m
          fakeram_64x22 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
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
