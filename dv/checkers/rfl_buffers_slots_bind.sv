// RE buffer slot checker binding

bind rfl_buffers_slots rfl_buffers_slots_checker #(
    .NSLOT(RFL_NBSLOT),
    .NSYM (RFL_NSYM)
) u_slots_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .srst             (srst),
    .ctl_ctx_valid    (ctl_ctx_valid),
    .ctl_ctx_abort    (ctl_ctx_abort),
    .fft_slot_req     (fft_slot_req),
    .buf_slot_ready   (buf_slot_ready),
    .buf_slot_id      (buf_slot_id),
    .fft_sym_done     (fft_sym_done),
    .fft_done_slot    (fft_done_slot),
    .buf_job_act      (buf_job_act),
    .buf_job_hold     (buf_job_hold),
    .buf_job_dm       (buf_job_dm),
    .buf_job_use      (buf_job_use),
    .buf_che_take     (buf_che_take),
    .buf_che_take_slot(buf_che_take_slot),
    .buf_che_fin      (buf_che_fin),
    .buf_che_fin_slot (buf_che_fin_slot),
    .buf_enum_fin     (buf_enum_fin),
    .buf_enum_fin_slot(buf_enum_fin_slot),
    .buf_pdc_live     (buf_pdc_live),
    .buf_pdc_need     (buf_pdc_need),
    .buf_pdc_take     (buf_pdc_take),
    .buf_pdc_take_slot(buf_pdc_take_slot),
    .buf_pdc_fin      (buf_pdc_fin),
    .buf_pdc_fin_slot (buf_pdc_fin_slot),
    .buf_slot_state   (buf_slot_state),
    .buf_slot_ctx     (buf_slot_ctx),
    .buf_slot_sym     (buf_slot_sym),
    .slot_release     (slot_release)
);
