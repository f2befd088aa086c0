// One-read one-write RAM wrapper

module rfl_ram_1r1w #(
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

      rfl_ram_1r1w_macros #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH),
          .AW   (AW)
      ) u_macros (
          .clk      (clk),
          .ram_wen  (ram_wen),
          .ram_waddr(ram_waddr),
          .ram_wdata(ram_wdata),
          .ram_ren  (ram_ren),
          .ram_raddr(ram_raddr),
          .ram_rdata(macro_rdata)
      );

      always @(*) begin
        ram_rdata = macro_rdata;
      end
    end else begin : g_array
      // Behavioural model: a read of the address written in the same cycle
      // returns the old word, as the register-file macros do
      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (ram_wen) begin
          ram_mem[ram_waddr] <= ram_wdata;
        end
      end

      always @(posedge clk) begin
        if (ram_ren) begin
          ram_rdata <= ram_mem[ram_raddr];
        end
      end
    end
  endgenerate

endmodule
