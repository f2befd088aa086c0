// FFT sequencer and butterfly proof harness

module rfl_fft_seq_bfly (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        seq_req_valid,
    output wire        seq_req_ready,
    input  wire [ 1:0] seq_req_mem,
    input  wire [ 3:0] seq_req_log2n,
    input  wire [10:0] seq_req_base,
    input  wire [10:0] seq_req_peak,
    input  wire [ 5:0] seq_req_exp,
    input  wire        seq_req_copy,
    input  wire [ 9:0] seq_req_pos,
    input  wire [15:0] seq_req_rot,
    input  wire [15:0] seq_req_phase,
    input  wire        seq_abort,
    output wire        seq_done,
    output wire [ 5:0] seq_done_exp,
    output wire [ 1:0] seq_mem,
    output wire        seq_rd_en,
    output wire [10:0] seq_rd_addr_a,
    output wire [10:0] seq_rd_addr_b,
    output wire        seq_wr_en,
    output wire [10:0] seq_wr_addr_a,
    output wire [10:0] seq_wr_addr_b,
    output wire        seq_copy,
    output wire        seq_cap_rd_en,
    output wire [ 9:0] seq_cap_rd_addr,
    output wire        seq_copy_s2,
    output wire        seq_copy_ant_s2,
    output wire        seq_copy_neg_s2,
    output wire [10:0] seq_copy_peak0,
    output wire [10:0] seq_copy_peak1,
    output wire [ 9:0] seq_tw_idx,
    input  wire [23:0] bf_rd_a,
    input  wire [23:0] bf_rd_b,
    input  wire [12:0] tw_cos,
    input  wire [12:0] tw_sin,
    output wire [23:0] bf_wr_a,
    output wire [23:0] bf_wr_b
);

  wire [ 3:0] seq_shift;
  wire [10:0] bf_out_mag;
  wire [10:0] bf_mag_b;

  // Memory read data and twiddles are left free
  rfl_fft_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .srst           (srst),
      .seq_req_valid  (seq_req_valid),
      .seq_req_ready  (seq_req_ready),
      .seq_req_mem    (seq_req_mem),
      .seq_req_log2n  (seq_req_log2n),
      .seq_req_base   (seq_req_base),
      .seq_req_peak   (seq_req_peak),
      .seq_req_exp    (seq_req_exp),
      .seq_req_copy   (seq_req_copy),
      .seq_req_pos    (seq_req_pos),
      .seq_req_rot    (seq_req_rot),
      .seq_req_phase  (seq_req_phase),
      .seq_abort      (seq_abort),
      .seq_done       (seq_done),
      .seq_done_exp   (seq_done_exp),
      .seq_mem        (seq_mem),
      .seq_rd_en      (seq_rd_en),
      .seq_rd_addr_a  (seq_rd_addr_a),
      .seq_rd_addr_b  (seq_rd_addr_b),
      .seq_wr_en      (seq_wr_en),
      .seq_wr_addr_a  (seq_wr_addr_a),
      .seq_wr_addr_b  (seq_wr_addr_b),
      .seq_copy       (seq_copy),
      .seq_cap_rd_en  (seq_cap_rd_en),
      .seq_cap_rd_addr(seq_cap_rd_addr),
      .seq_copy_s2    (seq_copy_s2),
      .seq_copy_ant_s2(seq_copy_ant_s2),
      .seq_copy_neg_s2(seq_copy_neg_s2),
      .seq_copy_peak0 (seq_copy_peak0),
      .seq_copy_peak1 (seq_copy_peak1),
      .seq_tw_idx     (seq_tw_idx),
      .seq_shift      (seq_shift),
      .bf_out_mag     (bf_out_mag),
      .bf_mag_b       (bf_mag_b)
  );

  rfl_fft_bfly u_bfly (
      .clk       (clk),
      .bf_rd_a   (bf_rd_a),
      .bf_rd_b   (bf_rd_b),
      .tw_cos    (tw_cos),
      .tw_sin    (tw_sin),
      .bf_shift  (seq_shift),
      .bf_wr_a   (bf_wr_a),
      .bf_wr_b   (bf_wr_b),
      .bf_out_mag(bf_out_mag),
      .bf_mag_b  (bf_mag_b)
  );

endmodule
