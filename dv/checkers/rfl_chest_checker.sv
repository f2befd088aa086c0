// Channel estimation assertions

module rfl_chest_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         srst,
    // Job port
    input logic         buf_che_valid,
    input logic         che_buf_ready,
    input logic         che_buf_done,
    input logic         job_busy,
    input logic         job_set,
    // Sequence requests
    input logic         che_seq_req_valid,
    input logic         seq_req_ready,
    input logic [ 30:0] che_seq_req_cinit,
    input logic [ 16:0] che_seq_req_start,
    input logic [  6:0] che_seq_req_words,
    // RE buffer reads
    input logic         che_rb_req,
    input logic         buf_rb_gnt,
    input logic [  1:0] che_rb_slot,
    input logic         che_rb_ant,
    input logic [ 10:0] che_rb_sc,
    input logic         buf_rb_rvalid,
    input logic         read_tag_valid,
    // Estimate set ports
    input logic [  1:0] che_es_en,
    input logic [  1:0] che_es_we,
    input logic         ls_we,
    input logic         fir_es_en,
    input logic         fir_es_set,
    // RE stream in and out
    input logic         buf_re_valid,
    input logic         che_re_ready,
    input logic         buf_re_kind,
    input logic         buf_re_set,
    input logic         che_eq_valid,
    input logic         eq_che_ready,
    input logic [127:0] che_eq_h,
    input logic [  1:0] che_eq_tags,
    input logic [ 10:0] che_eq_sc,
    input logic [ 47:0] che_eq_y,
    input logic [ 27:0] che_eq_scale,
    input logic [ 67:0] che_eq_cov,
    // Despreading writes
    input logic         ls_first_write,
    input logic         ls_second_write,
    // Internal queues
    input logic         group_push,
    input logic         group_ready,
    input logic         result_push,
    input logic         result_ready,
    input logic         fir_take,
    input logic         fir_loads_busy,
    input logic         cov_valid,
    input logic         cov_collect_full,
    input logic [  1:0] rb_credits,
    input logic [  1:0] group_credits,
    input logic         residual_in,
    input logic [  1:0] cov_left,
    input logic         cov_fire,
    // Tracking
    input logic         che_trk_valid,
    input logic         che_trk_dphase_valid,
    input logic         trk_busy,
    input logic         trk_pilot_in,
    input logic         trk_record_wait,
    input logic         ctl_wcoef_we,
    input logic         ctl_wcoef_re,
    input logic         che_wcoef_rvalid
);

  // Handshakes hold their payload until taken
  a_eq_stable :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      che_eq_valid && !eq_che_ready |=> che_eq_valid && $stable(
      che_eq_h
  ) && $stable(
      che_eq_tags
  ) && $stable(
      che_eq_sc
  ) && $stable(
      che_eq_y
  ) && $stable(
      che_eq_scale
  ) && $stable(
      che_eq_cov
  ));

  a_seq_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      che_seq_req_valid && !seq_req_ready |=> che_seq_req_valid && $stable(
      che_seq_req_cinit
  ) && $stable(
      che_seq_req_start
  ) && $stable(
      che_seq_req_words
  ));

  a_rb_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      che_rb_req && !buf_rb_gnt |=> che_rb_req && $stable(
      che_rb_slot
  ) && $stable(
      che_rb_ant
  ) && $stable(
      che_rb_sc
  ));

  // Every read word is expected two cycles after its grant
  a_read_return :
  assert property (@(posedge clk) disable iff (!rst_n || srst) buf_rb_rvalid == read_tag_valid);

  // One user per estimate set port and cycle
  a_es_write_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) (che_es_we & ~che_es_en) == 2'b00);

  a_es_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(ls_we && fir_es_en && fir_es_set == job_set));

  // No RE may read a set whose estimates are being formed
  a_re_set_ready :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      buf_re_valid && che_re_ready && buf_re_kind == 1'b0 |-> !(job_busy && buf_re_set == job_set));

  // Nothing is taken during a soft reset
  a_no_take_in_srst :
  assert property (@(posedge clk) disable iff (!rst_n) srst |-> !che_buf_ready && !che_re_ready);

  a_done_in_job :
  assert property (@(posedge clk) disable iff (!rst_n || srst) che_buf_done |-> $past(job_busy));

  a_job_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      buf_che_valid && che_buf_ready |-> !job_busy);

  // A pair's second pilot write never meets the next pair's first one
  a_ls_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n || srst) !(ls_first_write && ls_second_write));

  // An RB's covariance terms never arrive while the one before waits for
  // its bias multiply, and the credits stay within their limits
  a_cov_collect_room :
  assert property (@(posedge clk) disable iff (!rst_n || srst) cov_valid |-> !cov_collect_full);

  a_rb_credits :
  assert property (@(posedge clk) disable iff (!rst_n || srst) rb_credits <= 2'd2);

  a_group_credits :
  assert property (@(posedge clk) disable iff (!rst_n || srst) group_credits <= 2'd2);

  // New residuals never replace ones whose covariance is still pending
  a_residual_room :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      residual_in |-> (cov_left == 2'b00) || (cov_fire && cov_left != 2'b11));

  // One tracking pulse per measurement, after its despreading
  a_trk_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || srst) che_trk_valid |=> !che_trk_valid);

  // The DMRS-to-DMRS phase is a pulse that comes with its slope
  a_trk_dphase_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      che_trk_dphase_valid |-> che_trk_valid);

  a_trk_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n || srst) che_trk_valid |-> !trk_busy);

  // The symbol's timing record is in before its first pilot is rotated
  a_trk_record_first :
  assert property (@(posedge clk) disable iff (!rst_n || srst) trk_pilot_in |-> !trk_record_wait);

  // Internal queues never overflow
  a_group_room :
  assert property (@(posedge clk) disable iff (!rst_n || srst) group_push |-> group_ready);

  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n || srst) result_push |-> result_ready);

  // A new filter request never finds window loads in flight
  a_take_loads_idle :
  assert property (@(posedge clk) disable iff (!rst_n || srst) fir_take |-> !fir_loads_busy);

  // Coefficient reads are answered once, three cycles later
  a_coef_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_wcoef_re && !ctl_wcoef_we |-> ##3 che_wcoef_rvalid);

  a_coef_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) che_wcoef_rvalid |-> $past(
      ctl_wcoef_re && !ctl_wcoef_we, 3
  ));

endmodule
