// Job FIFO and context checker binding

bind rfl_control_jobs rfl_control_jobs_checker #(
    .TAG_W      (RFL_TAG_W),
    .D_W        (RFL_D_W),
    .TAG_LSB    (RFL_D_TAG_LSB),
    .PDSCH_BIT  (RFL_D_PDSCH_BIT),
    .PENDING_BIT(RFL_D_PENDING_BIT)
) u_jobs_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .srst          (srst),
    .jb_push       (jb_push),
    .jb_full       (jb_full),
    .push_tag      (jb_push_data[RFL_D_TAG_LSB+:RFL_TAG_W]),
    .jb_level      (jb_level),
    .fifo_pop      (fifo_pop),
    .head_tag      (head_tag),
    .act_late      (act_late),
    .act_start     (act_start),
    .act_no_ctx    (act_no_ctx),
    .ctx_free_pick (ctx_free_pick),
    .bnd_state     (bnd_state),
    .bnd_avail     (bnd_avail),
    .sym_slot_start(sym_slot_start),
    .sym_sym_end   (sym_sym_end),
    .sym_end_sym   (sym_end_sym),
    .st_bnd_req    (st_bnd_req),
    .st_bnd_ready  (st_bnd_ready),
    .st_end_req    (st_end_req),
    .ctl_ctx_valid (ctl_ctx_valid),
    .ctl_ctx_abort (ctl_ctx_abort),
    .ctl_ctx_desc  (ctl_ctx_desc),
    .ctl_job_start (ctl_job_start),
    .ctl_job_ctx   (ctl_job_ctx),
    .ctl_slot_job  (ctl_slot_job),
    .ctl_slot_ctx  (ctl_slot_ctx),
    .data_fin      (data_fin)
);
