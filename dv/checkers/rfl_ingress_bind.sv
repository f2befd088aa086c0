// Ingress checker binding

bind rfl_ingress rfl_ingress_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .srst          (srst),
    .in_valid      (in_valid),
    .ing_push      (ing_push),
    .ing_drop      (ing_drop),
    .ing_drain     (ing_drain),
    .ing_fifo_level(ing_fifo_level),
    .ing_stage     (ing_stage),
    .ing_smp_valid (ing_smp_valid),
    .ing_time      (ing_time),
    .ing_overrun   (ing_overrun),
    .ing_drops     (ing_drops),
    .ing_pwr_ready (ing_pwr_ready)
);
