// Top-level testbench

`timescale 1ps / 1ps

module tb_top;

  logic clk = 1'b0;

  // Generate the 460.8 MHz clock. Only its rising edge is used, so it falls
  // 1 ps before the next rise, in the time slot where the testbench samples,
  // which saves the simulator a time slot per cycle.
  initial begin
    #1085;
    forever begin
      clk = 1'b1;
      #2169 clk = 1'b0;
      #1;
    end
  end

  rfl_sys_if sys_if (.clk(clk));
  rfl_apb_if apb_if (.clk(clk));
  rfl_in_if in_if (.clk(clk));
  rfl_axis_if data_if (.clk(clk));
  rfl_axis_if ctrl_if (.clk(clk));

  rfl_top dut (
      .clk(clk),
      .rst_n(sys_if.rst_n),
      .in_valid(in_if.valid),
      .in_a0_i(in_if.a0_i),
      .in_a0_q(in_if.a0_q),
      .in_a1_i(in_if.a1_i),
      .in_a1_q(in_if.a1_q),
      .apb_psel(apb_if.psel),
      .apb_penable(apb_if.penable),
      .apb_pwrite(apb_if.pwrite),
      .apb_paddr(apb_if.paddr),
      .apb_pwdata(apb_if.pwdata),
      .apb_pstrb(apb_if.pstrb),
      .apb_pprot(apb_if.pprot),
      .apb_prdata(apb_if.prdata),
      .apb_pready(apb_if.pready),
      .apb_pslverr(apb_if.pslverr),
      .m_data_tvalid(data_if.tvalid),
      .m_data_tready(data_if.tready),
      .m_data_tdata(data_if.tdata),
      .m_data_tlast(data_if.tlast),
      .m_data_tuser(data_if.tuser),
      .m_ctrl_tvalid(ctrl_if.tvalid),
      .m_ctrl_tready(ctrl_if.tready),
      .m_ctrl_tdata(ctrl_if.tdata),
      .m_ctrl_tlast(ctrl_if.tlast),
      .m_ctrl_tuser(ctrl_if.tuser),
      .irq(sys_if.irq)
  );

  // Hold a presented data beat until it is taken
  property p_stream_hold(logic valid, logic ready, logic [80:0] payload);
    @(posedge clk) disable iff (!sys_if.rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  a_data_hold :
  assert property (p_stream_hold(
      data_if.tvalid, data_if.tready, {data_if.tdata, data_if.tlast, data_if.tuser}
  ))
  else $error("data stream: beat withdrawn or changed before it was taken");

  a_ctrl_hold :
  assert property (p_stream_hold(
      ctrl_if.tvalid, ctrl_if.tready, {ctrl_if.tdata, ctrl_if.tlast, ctrl_if.tuser}
  ))
  else $error("control stream: beat withdrawn or changed before it was taken");

  // Keep outputs quiet while the hardware reset is asserted. The first clock
  // edge is skipped, because a reset synchronizer that powers up at 0 gives
  // the design no falling reset edge in this two-state simulation, so its
  // registers clear on that edge instead of at once.
  a_reset_quiet :
  assert property (@(posedge clk) !sys_if.rst_n && sys_if.cycle != 0 |->
                   !data_if.tvalid && !ctrl_if.tvalid && !apb_if.pready && !sys_if.irq)
  else $error("an output is active while rst_n is asserted");

  // Run the test named by +TEST
  initial begin
    rfl_tb_pkg::rfl_test_main(sys_if, apb_if, in_if, data_if, ctrl_if);
  end

`ifdef RFL_COVERAGE
  rfl_tb_cover u_cover (
      .clk        (clk),
      .rst_n      (sys_if.rst_n),
      .srst       (dut.ctl_srst),
      .slot_start (dut.sym_slot_start),
      .slip_take  (dut.sym_slip_take),
      .slip_late  (dut.sym_slip_take_late),
      .symbol     (dut.sym_sym),
      .ssb_mu     (dut.ctl_ssb_mu),
      .data_mu    (dut.ctl_act_mu),
      .ssb_meas   (dut.u_control.event_set[13]),
      .data_tvalid(data_if.tvalid),
      .data_tready(data_if.tready),
      .data_tlast (data_if.tlast),
      .ctrl_tvalid(ctrl_if.tvalid),
      .ctrl_tready(ctrl_if.tready),
      .ctrl_tlast (ctrl_if.tlast)
  );
`endif

endmodule
