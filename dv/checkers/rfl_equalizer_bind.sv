// Equalizer checker binding

bind rfl_equalizer rfl_equalizer_checker u_equalizer_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .srst         (srst),
    .che_eq_valid (che_eq_valid),
    .eq_che_ready (eq_che_ready),
    .eq_slot      (eq_slot),
    .eq_push      (eq_push),
    .eq_fifo_ready(u_out.eq_fifo_ready),
    .m_data_tvalid(m_data_tvalid),
    .m_data_tready(m_data_tready),
    .m_data_tdata (m_data_tdata),
    .m_data_tlast (m_data_tlast),
    .m_data_tuser (m_data_tuser),
    .eq_job_done  (eq_job_done),
    .eq_out_idle  (eq_out_idle)
);
