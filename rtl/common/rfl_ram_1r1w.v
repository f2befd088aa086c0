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

endmodule
