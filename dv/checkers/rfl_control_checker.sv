// Control assertions

module rfl_control_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic        apb_done,
    input logic        irq,
    input logic [17:0] events,
    input logic [17:0] irq_mask,
    input logic        ctl_srst,
    input logic        eq_out_idle,
    input logic        cs_out_idle,
    input logic        job_push,
    input logic        job_full,
    input logic [ 2:0] job_level,
    input logic [ 2:0] st_level,
    input logic [ 1:0] st_end_req,
    input logic [ 2:0] st_hold_valid,
    input logic [ 1:0] ctl_ctx_valid,
    input logic [ 1:0] ctl_ctx_abort,
    input logic        ctl_slot_job,
    input logic        ctl_slot_ctx,
    input logic        ctl_job_start,
    input logic        ctl_job_ctx,
    input logic        ctl_attach,
    input logic        ctl_attach_ctx,
    input logic        ctl_attach_expire,
    input logic        ctl_wcoef_we,
    input logic        ctl_wcoef_re,
    input logic [ 9:0] ctl_wcoef_addr,
    input logic [ 1:0] ctx_pbch,
    input logic [ 1:0] data_fin,
    input logic [ 1:0] pbch_fin,
    input logic [ 1:0] ctx_pdcch,
    input logic [ 1:0] pdcch_fin,
    input logic [ 1:0] pdcch_seen,
    input logic [ 1:0] pbch_seen,
    input logic        search_run,
    input logic        ctl_search_start,
    input logic        pss_search_busy,
    input logic        ssb_search_done
);

  localparam int FIFO_DEPTH = 4;
  localparam int SRST_MIN = 8;
  localparam logic [11:0] WCOEF_DATA = 12'h0A4;
  localparam int WCOEF_LAST = 767;

  int unsigned chk_srst_cycles;
  logic [1:0] chk_valid_q;

  always_ff @(posedge clk) chk_valid_q <= ctl_ctx_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_srst_cycles <= 0;
    end else if (ctl_srst) begin
      chk_srst_cycles <= chk_srst_cycles + 1;
    end else begin
      chk_srst_cycles <= 0;
    end
  end

  // APB protocol seen at the port
  a_penable_in_psel : assert property (@(posedge clk) disable iff (!rst_n)
      apb_penable |-> apb_psel);
  a_setup_then_access : assert property (@(posedge clk) disable iff (!rst_n)
      (apb_psel && !apb_penable) |=> (apb_psel && apb_penable));
  a_stable_in_wait : assert property (@(posedge clk) disable iff (!rst_n)
      (apb_psel && apb_penable && !apb_pready) |=>
      (apb_psel && apb_penable && $stable(apb_paddr) && $stable(apb_pwrite)
       && $stable(apb_pwdata) && $stable(apb_pstrb)));
  a_stable_from_setup : assert property (@(posedge clk) disable iff (!rst_n)
      (apb_psel && !apb_penable) |=>
      ($stable(apb_paddr) && $stable(apb_pwrite) && $stable(apb_pwdata) && $stable(apb_pstrb)));
  a_zero_wait : assert property (@(posedge clk) disable iff (!rst_n)
      ($past(apb_psel && !apb_penable) && apb_psel && apb_penable
       && !(!apb_pwrite && apb_paddr == WCOEF_DATA)) |-> apb_pready);
  a_ready_completes : assert property (@(posedge clk) disable iff (!rst_n)
      (apb_psel && apb_penable) |-> (apb_pready == apb_done));
  a_slverr_on_completion : assert property (@(posedge clk) disable iff (!rst_n)
      apb_pslverr |-> (apb_psel && apb_penable && apb_pready));

  // FIFO levels
  a_job_level : assert property (@(posedge clk) disable iff (!rst_n) job_level <= FIFO_DEPTH);
  a_status_level : assert property (@(posedge clk) disable iff (!rst_n) st_level <= FIFO_DEPTH);
  a_push_not_full : assert property (@(posedge clk) disable iff (!rst_n)
      job_push |-> !job_full && !ctl_srst);
  a_full_level : assert property (@(posedge clk) disable iff (!rst_n)
      job_full == (job_level == FIFO_DEPTH));
  a_end_not_waiting : assert property (@(posedge clk) disable iff (!rst_n)
      (st_end_req & st_hold_valid[1:0]) == 2'b00);

  // Contexts
  a_abort_on_valid : assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_ctx_abort & ~ctl_ctx_valid) == 2'b00);
  a_slot_ctx_valid : assert property (@(posedge clk) disable iff (!rst_n)
      ctl_slot_job |-> ctl_ctx_valid[ctl_slot_ctx]);
  a_start_on_free : assert property (@(posedge clk) disable iff (!rst_n)
      ctl_job_start |-> ctl_ctx_valid[ctl_job_ctx] && !chk_valid_q[ctl_job_ctx]);
  a_start_owns_slot : assert property (@(posedge clk) disable iff (!rst_n)
      ctl_job_start |-> ctl_slot_job && (ctl_slot_ctx == ctl_job_ctx));
  a_attach_on_valid : assert property (@(posedge clk) disable iff (!rst_n)
      ctl_attach |-> ctl_ctx_valid[ctl_attach_ctx]);
  a_quiet_after_srst : assert property (@(posedge clk) disable iff (!rst_n)
      $past(ctl_srst) |-> (!ctl_job_start && !ctl_attach && !ctl_attach_expire
                           && ctl_ctx_valid == 2'b00 && !ctl_slot_job));

  // Soft reset length and release
  a_srst_min : assert property (@(posedge clk) disable iff (!rst_n)
      $fell(ctl_srst) |-> chk_srst_cycles >= SRST_MIN);
  a_srst_idle : assert property (@(posedge clk) disable iff (!rst_n)
      $fell(ctl_srst) |-> $past(eq_out_idle && cs_out_idle));

  // Job end with PBCH and PDCCH output
  for (genvar c = 0; c < 2; c++) begin : g_pbch
    a_fin_on_valid : assert property (@(posedge clk) disable iff (!rst_n)
        (data_fin[c] || pbch_fin[c] || pdcch_fin[c]) |-> ctl_ctx_valid[c]);
    a_no_wait_without_output : assert property (@(posedge clk) disable iff (!rst_n)
        data_fin[c] |-> (ctx_pbch[c] && !pbch_fin[c]) || (ctx_pdcch[c] && !pdcch_fin[c]));
    a_freed_after_pbch : assert property (@(posedge clk) disable iff (!rst_n)
        ($fell(ctl_ctx_valid[c]) && !$past(ctl_srst) && $past(ctx_pbch[c]))
        |-> $past(pbch_fin[c] || pbch_seen[c]));
    a_freed_after_pdcch : assert property (@(posedge clk) disable iff (!rst_n)
        ($fell(ctl_ctx_valid[c]) && !$past(ctl_srst) && $past(ctx_pdcch[c]))
        |-> $past(pdcch_fin[c] || pdcch_seen[c]));
  end

  // Search start and running flag
  a_search_start_once : assert property (@(posedge clk) disable iff (!rst_n)
      ctl_search_start |-> search_run && !$past(search_run));
  a_search_pulse : assert property (@(posedge clk) disable iff (!rst_n)
      ctl_search_start |=> !ctl_search_start);
  a_search_busy : assert property (@(posedge clk) disable iff (!rst_n)
      pss_search_busy |-> search_run || ctl_srst);
  a_search_end : assert property (@(posedge clk) disable iff (!rst_n)
      (search_run && ssb_search_done && !ctl_srst) |=> !search_run);

  // Coefficient port
  a_wcoef_one : assert property (@(posedge clk) disable iff (!rst_n)
      !(ctl_wcoef_we && ctl_wcoef_re));
  a_wcoef_range : assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_wcoef_we || ctl_wcoef_re) |-> ctl_wcoef_addr <= WCOEF_LAST);

  // Interrupt
  a_irq : assert property (@(posedge clk) disable iff (!rst_n)
      irq == |(events & irq_mask));

endmodule
