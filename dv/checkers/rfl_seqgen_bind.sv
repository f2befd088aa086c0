// Sequence generator checker binding

bind rfl_seqgen rfl_seqgen_checker #(
    .NUSER(NUSER)
) u_seqgen_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .srst         (srst),
    .usr_req_valid(usr_req_valid),
    .seq_req_ready(seq_req_ready),
    .seq_out_valid(seq_out_valid),
    .usr_out_ready(usr_out_ready),
    .seq_out_data (seq_out_data),
    .seq_out_last (seq_out_last)
);
