// Synchronous FIFO in registers

module rfl_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4,
    parameter integer AW = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             srst,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output reg  [     AW:0] fifo_level
);

  reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];
  reg [   AW-1:0] fifo_wptr;
  reg [   AW-1:0] fifo_rptr;

  wire fifo_push = in_valid && in_ready;
  wire fifo_pop = out_valid && out_ready;

  assign in_ready  = (fifo_level != DEPTH[AW:0]);
  assign out_valid = (fifo_level != {(AW + 1) {1'b0}});
  assign out_data  = fifo_mem[fifo_rptr];

  // Pointers and level
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wptr  <= {AW{1'b0}};
      fifo_rptr  <= {AW{1'b0}};
      fifo_level <= {(AW + 1) {1'b0}};
    end else if (srst) begin
      fifo_wptr  <= {AW{1'b0}};
      fifo_rptr  <= {AW{1'b0}};
      fifo_level <= {(AW + 1) {1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wptr <= (fifo_wptr == DEPTH[AW-1:0] - 1'b1) ? {AW{1'b0}} : fifo_wptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rptr <= (fifo_rptr == DEPTH[AW-1:0] - 1'b1) ? {AW{1'b0}} : fifo_rptr + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        fifo_level <= fifo_level + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        fifo_level <= fifo_level - 1'b1;
      end
    end
  end

  // Storage
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wptr] <= in_data;
    end
  end

endmodule
