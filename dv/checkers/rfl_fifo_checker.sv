// Register FIFO order checker

module rfl_fifo_checker #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter int AW = 2
) (
    input logic clk,
    input logic rst_n,
    input logic srst,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [AW:0] fifo_level
);

  logic [WIDTH-1:0] chk_held[$];
  logic [WIDTH-1:0] chk_head;
  int unsigned chk_count;

  // Follow the pushed entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || srst) begin
      chk_held.delete();
    end else begin
      if (out_valid && out_ready && chk_held.size() != 0) void'(chk_held.pop_front());
      if (in_valid && in_ready) chk_held.push_back(in_data);
    end
  end

  always_comb begin
    chk_count = chk_held.size();
    chk_head  = (chk_count != 0) ? chk_held[0] : '0;
  end

  // Order, loss and duplication
  a_order : assert property (@(posedge clk) disable iff (!rst_n || srst)
      out_valid |-> out_data == chk_head)
  else $error("FIFO head differs from the oldest entry pushed");

  a_level : assert property (@(posedge clk) disable iff (!rst_n || srst)
      fifo_level == chk_count && fifo_level <= DEPTH)
  else $error("FIFO level %0d against %0d entries held", fifo_level, chk_count);

  // Full and empty
  a_full_exact : assert property (@(posedge clk) disable iff (!rst_n || srst)
      in_ready == (fifo_level != DEPTH))
  else $error("FIFO ready does not follow its level");

  a_empty_exact : assert property (@(posedge clk) disable iff (!rst_n || srst)
      out_valid == (fifo_level != 0))
  else $error("FIFO valid does not follow its level");

endmodule
