// NCO checker binding

bind rfl_ingress_nco rfl_ingress_nco_checker u_nco_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .srst        (srst),
    .nco_step    (nco_step),
    .nco_freq    (nco_freq),
    .nco_trk_freq(nco_trk_freq),
    .nco_trk_load(nco_trk_load),
    .nco_trk     (nco_trk),
    .nco_inc     (nco_inc),
    .nco_add     (nco_add),
    .nco_phase   (nco_phase)
);
