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

endmodule
