// Functional coverage of slips, backpressure, resets and SSB spacing

`ifdef RFL_COVERAGE
module rfl_tb_cover (
    input logic clk,
    input logic rst_n,
    input logic srst,
    input logic slot_start,
    input logic slip_take,
    input logic slip_late,
    input logic [3:0] symbol,
    input logic ssb_mu,
    input logic data_mu,
    input logic ssb_meas,
    input logic data_tvalid,
    input logic data_tready,
    input logic data_tlast,
    input logic ctrl_tvalid,
    input logic ctrl_tready,
    input logic ctrl_tlast
);

  logic data_open;
  logic ctrl_open;

  // Follow open packets on both streams
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_open <= 1'b0;
      ctrl_open <= 1'b0;
    end else begin
      if (data_tvalid && data_tready) data_open <= !data_tlast;
      if (ctrl_tvalid && ctrl_tready) ctrl_open <= !ctrl_tlast;
    end
  end

  // Slips
  c_slip_late : cover property (@(posedge clk) disable iff (!rst_n) slip_take && slip_late);
  c_slip_early : cover property (@(posedge clk) disable iff (!rst_n) slip_take && !slip_late);
  c_slip_in_slot : cover property (@(posedge clk) disable iff (!rst_n) slip_take && symbol != 4'd0);

  // Backpressure, also at a slot boundary
  c_data_hold : cover property (@(posedge clk) disable iff (!rst_n) data_tvalid && !data_tready);
  c_ctrl_hold : cover property (@(posedge clk) disable iff (!rst_n) ctrl_tvalid && !ctrl_tready);
  c_boundary_hold : cover property (@(posedge clk) disable iff (!rst_n)
      slot_start && data_tvalid && !data_tready);

  // Resets in mid-packet and in the first cycle after
  c_srst_data_open : cover property (@(posedge clk) disable iff (!rst_n) $rose(srst) && data_open);
  c_srst_ctrl_open : cover property (@(posedge clk) disable iff (!rst_n) $rose(srst) && ctrl_open);
  c_hw_reset_open : cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(data_open || ctrl_open));
  c_srst_end : cover property (@(posedge clk) disable iff (!rst_n) $fell(srst));

  // SSB spacing against the data numerology
  c_ssb_15_on_15 : cover property (@(posedge clk) disable iff (!rst_n) ssb_meas && !ssb_mu && !data_mu);
  c_ssb_30_on_15 : cover property (@(posedge clk) disable iff (!rst_n) ssb_meas && ssb_mu && !data_mu);
  c_ssb_15_on_30 : cover property (@(posedge clk) disable iff (!rst_n) ssb_meas && !ssb_mu && data_mu);
  c_ssb_30_on_30 : cover property (@(posedge clk) disable iff (!rst_n) ssb_meas && ssb_mu && data_mu);

endmodule
`endif
