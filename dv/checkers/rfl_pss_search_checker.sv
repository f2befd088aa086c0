// PSS search assertions

module rfl_pss_search_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        srst,
    input logic        ctl_search_start,
    input logic        pss_cap_wr,
    input logic [ 9:0] pss_cap_wr_addr,
    input logic        pss_cand_valid,
    input logic [ 1:0] pss_cand_entry,
    input logic [ 3:0] pss_peak_valid,
    input logic [63:0] pss_peak_metric,
    input logic [ 3:0] pss_peak_new,
    input logic        pss_search_busy,
    input logic        pss_search_end,
    input logic        hb1_valid,
    input logic        eng_wq1_valid,
    input logic        eng_wq2_valid,
    input logic        eng_feed,
    input logic        eng_wr,
    input logic        eng_wr_from2,
    input logic        eng_wr_trigger,
    input logic [ 1:0] eng_wr_stage,
    input logic [ 2:0] eng_pending,
    input logic        eng_start,
    input logic [ 1:0] eng_next_stage,
    input logic        corr_busy,
    input logic [21:0] corr_count,
    input logic [21:0] corr_batch,
    input logic        corr_dump_valid,
    input logic        met_run,
    input logic        met_done,
    input logic        met_pipe,
    input logic [ 3:0] met_res_pending,
    input logic        pk_confirm,
    input logic [ 1:0] pk_g,
    input logic [ 2:0] pk_emit,
    input logic        srch_flush,
    input logic [ 2:0] pk_cand
);

  localparam int CAP_DEPTH = 768;
  localparam int LINE_DEPTH = 144;
  localparam int NPEAK = 4;

  // Chain: no word waits longer than the write port allows, no job is lost
  a_wq1_free : assert property (@(posedge clk) disable iff (!rst_n || srst)
      hb1_valid |-> !eng_wq1_valid || (eng_wr && !eng_wr_from2));
  a_wq2_free : assert property (@(posedge clk) disable iff (!rst_n || srst)
      eng_feed |-> !eng_wq2_valid || eng_wr_from2);
  a_job_kept : assert property (@(posedge clk) disable iff (!rst_n || srst)
      eng_wr_trigger |-> !eng_pending[eng_wr_stage] || (eng_start && (eng_next_stage == eng_wr_stage)));

  // Capture writes walk the buffer in order
  a_cap_range : assert property (@(posedge clk) disable iff (!rst_n)
      pss_cap_wr |-> pss_cap_wr_addr < CAP_DEPTH);

  // Correlator delay line: a batch's first sample is never overwritten while
  // the batch still reads it
  a_line_kept : assert property (@(posedge clk) disable iff (!rst_n || srst)
      corr_busy |-> (corr_count - corr_batch) <= LINE_DEPTH);

  // Segment powers: each dump finished before the next, which the metric
  // relies on because it reads the dump in place, results taken in time
  a_dump_done : assert property (@(posedge clk) disable iff (!rst_n || srst)
      corr_dump_valid |-> !met_run && !met_pipe && !met_done);
  a_result_free : assert property (@(posedge clk) disable iff (!rst_n || srst)
      met_done |-> met_res_pending == 4'd0);

  // Peaks: a confirmed peak never overwrites one that waits for the list
  a_emit_free : assert property (@(posedge clk) disable iff (!rst_n || srst)
      pk_confirm |-> !pk_emit[pk_g]);
  a_flush_free : assert property (@(posedge clk) disable iff (!rst_n || srst)
      srch_flush |-> (pk_emit & pk_cand) == 3'd0);

  // List: valid entries first, ranked by metric
  for (genvar e = 0; e < NPEAK - 1; e++) begin : g_rank
    a_valid_packed : assert property (@(posedge clk) disable iff (!rst_n)
        pss_peak_valid[e+1] |-> pss_peak_valid[e]);
    a_ranked : assert property (@(posedge clk) disable iff (!rst_n)
        pss_peak_valid[e+1] |-> pss_peak_metric[e*16+:16] >= pss_peak_metric[(e+1)*16+:16]);
  end

  // A candidate marks its own entry and every entry behind it that moved
  a_cand_new : assert property (@(posedge clk) disable iff (!rst_n)
      pss_cand_valid |-> pss_peak_new[pss_cand_entry] && ((pss_peak_new & ((4'd1 << pss_cand_entry) - 4'd1)) == 4'd0));
  a_new_cand : assert property (@(posedge clk) disable iff (!rst_n)
      (pss_peak_new != 4'd0) |-> pss_cand_valid);

  // Search window: the end pulse closes a busy search
  a_end_busy : assert property (@(posedge clk) disable iff (!rst_n)
      pss_search_end |-> !pss_search_busy && $past(pss_search_busy));
  a_start_busy : assert property (@(posedge clk) disable iff (!rst_n)
      ctl_search_start && !srst |=> pss_search_busy);

  // Soft reset leaves the unit quiet
  a_srst_quiet : assert property (@(posedge clk) disable iff (!rst_n)
      $past(srst) && !$past(ctl_search_start) |-> !pss_search_busy && !pss_cand_valid &&
      (pss_peak_valid == 4'd0) && !pss_cap_wr);

endmodule
