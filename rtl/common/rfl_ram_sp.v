// One-port RAM wrapper

module rfl_ram_sp #(
    parameter integer DEPTH = 1024,
    parameter integer WIDTH = 24,
    parameter integer AW = 10
) (
    input  wire             clk,
    input  wire             ram_en,
    input  wire             ram_we,
    input  wire [   AW-1:0] ram_addr,
    input  wire [WIDTH-1:0] ram_wdata,
    output reg  [WIDTH-1:0] ram_rdata
);

`ifdef RFL_ASAP7_MACROS
  // The flow takes arrays over 4,096 bits from the platform's macros
  localparam integer USE_MACROS = (DEPTH * WIDTH > 4096) ? 1 : 0;
`else
  localparam integer USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS != 0) begin : g_macros
      wire [WIDTH-1:0] macro_rdata;

      rfl_ram_sp_macros #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH),
          .AW   (AW)
      ) u_macros (
          .clk      (clk),
          .ram_en   (ram_en),
          .ram_we   (ram_we),
          .ram_addr (ram_addr),
          .ram_wdata(ram_wdata),
          .ram_rdata(macro_rdata)
      );

      always @(*) begin
        ram_rdata = macro_rdata;
      end
    end else begin : g_array
      // Behavioural model of the macro: read data one cycle after the address
      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (ram_en) begin
          if (ram_we) begin
            ram_mem[ram_addr] <= ram_wdata;
          end else begin
            ram_rdata <= ram_mem[ram_addr];
          end
        end
      end
    end
  endgenerate

endmodule
