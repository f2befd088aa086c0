// Reset synchronizer

module rfl_reset_sync #(
    parameter integer STAGES = 2
) (
    input  wire clk,
    input  wire rst_n_async,
    output wire rst_n_sync
);

  // The chain is the reset of everything else, so it is both flopped and
  // used asynchronously by design
  /* verilator lint_off SYNCASYNCNET */
  reg [STAGES-1:0] rst_chain;
  /* verilator lint_on SYNCASYNCNET */

  // Assert at once, release after STAGES clock edges
  always @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      rst_chain <= {STAGES{1'b0}};
    end else begin
      rst_chain <= {rst_chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_sync = rst_chain[STAGES-1];

endmodule
