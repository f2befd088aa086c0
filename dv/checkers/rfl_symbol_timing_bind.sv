// Symbol timing checker binding

bind rfl_symbol_timing rfl_symbol_timing_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .srst            (srst),
    .ing_smp_valid   (ing_smp_valid),
    .ctl_grid_start  (ctl_grid_start),
    .st_win          (st_win),
    .sym_win_valid   (sym_win_valid),
    .sym_win_idx     (sym_win_idx),
    .sym_win_first   (sym_win_first),
    .sym_win_last    (sym_win_last),
    .sym_win_sym     (sym_win_sym),
    .sym_win_slot    (sym_win_slot),
    .sym_win_ctx     (sym_win_ctx),
    .sym_win_mu      (sym_win_mu),
    .sym_sym_end     (sym_sym_end),
    .sym_end_sym     (sym_end_sym),
    .sym_grid_run    (sym_grid_run),
    .sym_grid_started(sym_grid_started),
    .sym_mu          (sym_mu),
    .sym_sym         (sym_sym)
);
