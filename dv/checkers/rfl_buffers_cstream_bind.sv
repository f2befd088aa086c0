// Control-stream stage checker binding

bind rfl_buffers_cstream rfl_buffers_cstream_checker u_cstream_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .srst          (srst),
    .ssb_cs_valid  (ssb_cs_valid),
    .cs_ssb_ready  (cs_ssb_ready),
    .che_cs_valid  (che_cs_valid),
    .cs_che_ready  (cs_che_ready),
    .cs_push       (cs_push),
    .cs_queue_ready(cs_queue_ready),
    .m_ctrl_tvalid (m_ctrl_tvalid),
    .m_ctrl_tready (m_ctrl_tready),
    .m_ctrl_tdata  (m_ctrl_tdata),
    .m_ctrl_tlast  (m_ctrl_tlast),
    .m_ctrl_tuser  (m_ctrl_tuser),
    .cs_final_done (cs_final_done),
    .cs_out_idle   (cs_out_idle)
);
