// Control-stream stage assertions

module rfl_buffers_cstream_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        srst,
    input logic        ssb_cs_valid,
    input logic        cs_ssb_ready,
    input logic        che_cs_valid,
    input logic        cs_che_ready,
    input logic        cs_push,
    input logic        cs_queue_ready,
    input logic        m_ctrl_tvalid,
    input logic        m_ctrl_tready,
    input logic [63:0] m_ctrl_tdata,
    input logic        m_ctrl_tlast,
    input logic [15:0] m_ctrl_tuser,
    input logic        cs_final_done,
    input logic        cs_out_idle
);

  // A presented beat stays, unchanged, until it is taken
  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ctrl_tvalid && !m_ctrl_tready |=>
      m_ctrl_tvalid && $stable(
      m_ctrl_tdata
  ) && $stable(
      m_ctrl_tlast
  ) && $stable(
      m_ctrl_tuser
  ));

  a_abort_beat_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ctrl_tvalid && m_ctrl_tuser[8] |-> m_ctrl_tlast && m_ctrl_tdata == '0);

  a_idle_means_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n) cs_out_idle |-> !m_ctrl_tvalid);

  // Only one source at a time, and nothing accepted during a soft reset
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(cs_ssb_ready && cs_che_ready));

  a_no_ready_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) srst |-> !cs_ssb_ready && !cs_che_ready);

  a_no_final_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) srst |-> !cs_final_done);

  a_final_on_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_final_done |-> m_ctrl_tvalid && m_ctrl_tready && m_ctrl_tlast);

  // Sources hold an offered item until it is taken
  a_ssb_item_held :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      ssb_cs_valid && !cs_ssb_ready |=> ssb_cs_valid);

  a_che_item_held :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      che_cs_valid && !cs_che_ready |=> che_cs_valid);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) cs_push |-> cs_queue_ready);

endmodule
