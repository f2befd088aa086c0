// Register FIFO checker binding

bind rfl_fifo rfl_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .AW   (AW)
) u_fifo_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .srst      (srst),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .fifo_level(fifo_level)
);
