// Buffers handshake and ownership checker

module rfl_buffers_checker (
    input wire clk,
    input wire rst_n,
    input wire srst,
    input wire [1:0] ctl_ctx_valid,
    input wire [1:0] ctl_ctx_abort,
    input wire ctl_job_start,
    input wire ctl_job_ctx,
    input wire fft_slot_req,
    input wire buf_slot_ready,
    input wire [1:0] buf_slot_id,
    input wire fft_wr_valid,
    input wire [1:0] fft_wr_slot,
    input wire fft_sym_done,
    input wire [1:0] fft_done_slot,
    input wire buf_che_valid,
    input wire che_buf_ready,
    input wire [1:0] buf_che_slot,
    input wire buf_che_ctx,
    input wire [3:0] buf_che_sym,
    input wire buf_che_set,
    input wire [3:0] buf_che_exp0,
    input wire [3:0] buf_che_exp1,
    input wire che_buf_done,
    input wire che_rb_req,
    input wire [1:0] che_rb_slot,
    input wire buf_rb_gnt,
    input wire [1:0] che_es_we,
    input wire buf_re_valid,
    input wire che_re_ready,
    input wire [76:0] buf_re_item,
    input wire che_set_free,
    input wire che_set_free_id,
    input wire [7:0] slot_state,
    input wire [3:0] slot_ctx,
    input wire [15:0] slot_sym,
    input wire [3:0] slot_che_busy,
    input wire [1:0] job_act,
    input wire [1:0] job_count,
    input wire [1:0] set_state0,
    input wire [1:0] set_state1,
    input wire set_ctx0,
    input wire set_ctx1,
    input wire [1:0] set_open,
    input wire [3:0] set_sym0,
    input wire [3:0] set_sym1,
    input wire [1:0] pend_cnt,
    input wire rd_en,
    input wire [1:0] rd_slot,
    input wire buf_pdc_valid,
    input wire pdc_buf_ready,
    input wire [14:0] buf_pdc_item,
    input wire [1:0] buf_pdc_slot,
    input wire pdc_buf_done,
    input wire pdc_rb_req,
    input wire [1:0] pdc_rb_slot,
    input wire buf_pdc_rb_gnt,
    input wire [3:0] slot_pdc_busy,
    input wire pdc_busy,
    input wire [1:0] pdc_live,
    input wire [27:0] pdc_need
);

  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_WRITE = 2'd1;
  localparam [1:0] SLOT_STORED = 2'd2;
  localparam [1:0] SET_FREE = 2'd0;
  localparam [1:0] SET_WRITE = 2'd1;
  localparam [1:0] SET_READY = 2'd2;
  localparam [1:0] SET_DRAIN = 2'd3;
  localparam integer RELEASE_LIMIT = 3;

  wire in_reset = !rst_n || srst;

  function automatic [1:0] state_of(input [7:0] states, input [1:0] slot);
    state_of = states[slot*2+:2];
  endfunction

  // Handshakes held stable
  a_che_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      buf_che_valid && !che_buf_ready |=> buf_che_valid &&
      $stable({buf_che_slot, buf_che_ctx, buf_che_sym, buf_che_set, buf_che_exp0, buf_che_exp1}))
  else $error("DMRS job changed before it was taken");

  a_re_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      buf_re_valid && !che_re_ready |=> buf_re_valid && $stable(buf_re_item))
  else $error("RE item changed before it was taken");

  // Slot access follows the slot state
  a_take_free :
  assert property (@(posedge clk) disable iff (in_reset)
      fft_slot_req && buf_slot_ready |-> state_of(slot_state, buf_slot_id) == SLOT_FREE)
  else $error("slot %0d given while in use", buf_slot_id);

  a_write_taken :
  assert property (@(posedge clk) disable iff (in_reset)
      fft_wr_valid |-> state_of(slot_state, fft_wr_slot) == SLOT_WRITE)
  else $error("write to slot %0d that was not taken", fft_wr_slot);

  a_done_taken :
  assert property (@(posedge clk) disable iff (in_reset)
      fft_sym_done |-> state_of(slot_state, fft_done_slot) == SLOT_WRITE)
  else $error("symbol done for slot %0d that was not taken", fft_done_slot);

  a_chest_read_stored :
  assert property (@(posedge clk) disable iff (in_reset)
      che_rb_req && buf_rb_gnt |-> state_of(slot_state, che_rb_slot) == SLOT_STORED)
  else $error("chest read of slot %0d that is not stored", che_rb_slot);

  a_enum_read_stored :
  assert property (@(posedge clk) disable iff (in_reset)
      rd_en |-> state_of(slot_state, rd_slot) == SLOT_STORED)
  else $error("enumerator read of slot %0d that is not stored", rd_slot);

  // PDCCH jobs and reads
  a_pdc_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      buf_pdc_valid && !pdc_buf_ready |=> buf_pdc_valid && $stable(buf_pdc_item))
  else $error("PDCCH job changed before it was taken");

  a_pdc_slot_held :
  assert property (@(posedge clk) disable iff (in_reset)
      buf_pdc_valid |-> state_of(slot_state, buf_pdc_slot) == SLOT_STORED && slot_pdc_busy[buf_pdc_slot])
  else $error("PDCCH job names slot %0d that is not held for it", buf_pdc_slot);

  a_pdc_one_slot :
  assert property (@(posedge clk) disable iff (in_reset)
      $onehot0(slot_pdc_busy) && (pdc_busy == (slot_pdc_busy != 4'd0)))
  else $error("more than one slot held for the PDCCH estimator");

  a_pdc_read_stored :
  assert property (@(posedge clk) disable iff (in_reset)
      pdc_rb_req && buf_pdc_rb_gnt |-> state_of(slot_state, pdc_rb_slot) == SLOT_STORED)
  else $error("PDCCH read of slot %0d that is not stored", pdc_rb_slot);

  a_pdc_grant :
  assert property (@(posedge clk) disable iff (in_reset)
      buf_pdc_rb_gnt == !((fft_wr_valid && fft_wr_slot == pdc_rb_slot)
                          || (che_rb_req && che_rb_slot == pdc_rb_slot)))
  else $error("PDCCH read grant does not follow the priority of the FFT and the chest");

  a_pdc_priority :
  assert property (@(posedge clk) disable iff (in_reset)
      rd_en && pdc_rb_req |-> rd_slot != pdc_rb_slot)
  else $error("enumerator read clashed with a PDCCH read");

  a_pdc_done_busy :
  assert property (@(posedge clk) disable iff (in_reset)
      pdc_buf_done |-> pdc_busy)
  else $error("PDCCH done without a PDCCH job");

  a_chest_priority :
  assert property (@(posedge clk) disable iff (in_reset)
      rd_en && che_rb_req |-> rd_slot != che_rb_slot)
  else $error("enumerator read clashed with a chest read");

  a_che_slot_stored :
  assert property (@(posedge clk) disable iff (in_reset)
      buf_che_valid |-> state_of(slot_state, buf_che_slot) == SLOT_STORED)
  else $error("DMRS job names a slot that is not stored");

  // No symbol stored twice
  genvar first;
  genvar second;
  generate
    for (first = 0; first < 4; first = first + 1) begin : g_first
      for (second = first + 1; second < 4; second = second + 1) begin : g_second
        a_unique_symbol :
        assert property (@(posedge clk) disable iff (in_reset)
            !(slot_state[first*2+:2] != SLOT_FREE && slot_state[second*2+:2] != SLOT_FREE &&
              slot_ctx[first] == slot_ctx[second] && slot_sym[first*4+:4] == slot_sym[second*4+:4] &&
              job_act[slot_ctx[first]]))
        else $error("slots %0d and %0d hold the same symbol", first, second);
      end
    end
  endgenerate

  // Estimate sets: one owner each, written only by their DMRS job
  a_set_exclusive :
  assert property (@(posedge clk) disable iff (in_reset)
      !(set_state0 != SET_FREE && set_state1 != SET_FREE && set_ctx0 == set_ctx1 && set_sym0 == set_sym1 &&
        job_act[set_ctx0]))
  else $error("both estimate sets belong to one DMRS symbol");

  a_set_write0 :
  assert property (@(posedge clk) disable iff (in_reset) che_es_we[0] |-> set_state0 == SET_WRITE)
  else $error("estimate set 0 written while not owned by a DMRS job");

  a_set_write1 :
  assert property (@(posedge clk) disable iff (in_reset) che_es_we[1] |-> set_state1 == SET_WRITE)
  else $error("estimate set 1 written while not owned by a DMRS job");

  a_set_free_drain :
  assert property (@(posedge clk) disable iff (in_reset)
      che_set_free |-> (che_set_free_id ? set_state1 : set_state0) == SET_DRAIN)
  else $error("set %0d freed by the chest while not draining", che_set_free_id);

  a_done_outstanding :
  assert property (@(posedge clk) disable iff (in_reset) che_buf_done |-> pend_cnt != 2'd0)
  else $error("chest done without an outstanding DMRS job");

  a_pend_bound :
  assert property (@(posedge clk) disable iff (in_reset) pend_cnt <= 2'd2)
  else $error("more DMRS jobs outstanding than sets");

  a_set_ready_live0 :
  assert property (@(posedge clk) disable iff (in_reset)
      set_state0 == SET_READY && (!job_act[set_ctx0] || ctl_ctx_abort[set_ctx0]) && !set_open[0]
      |=> set_state0 != SET_READY)
  else $error("estimate set 0 kept for a job that ended");

  a_set_ready_live1 :
  assert property (@(posedge clk) disable iff (in_reset)
      set_state1 == SET_READY && (!job_act[set_ctx1] || ctl_ctx_abort[set_ctx1]) && !set_open[1]
      |=> set_state1 != SET_READY)
  else $error("estimate set 1 kept for a job that ended");

  // Jobs
  a_queue_bound :
  assert property (@(posedge clk) disable iff (in_reset) job_count <= 2'd2)
  else $error("job queue overflow");

  a_start_free_ctx :
  assert property (@(posedge clk) disable iff (in_reset) ctl_job_start |-> !job_act[ctl_job_ctx])
  else $error("job started in context %0d that still has a job", ctl_job_ctx);

  // A stored slot of an ended or aborted job is released within a few cycles
  genvar slot;
  generate
    for (slot = 0; slot < 4; slot = slot + 1) begin : g_slot
      reg [3:0] orphan_age;
      wire pdsch_gone = !job_act[slot_ctx[slot]] || ctl_ctx_abort[slot_ctx[slot]]
          || !ctl_ctx_valid[slot_ctx[slot]];
      wire pdcch_gone = !pdc_live[slot_ctx[slot]]
          || !pdc_need[slot_ctx[slot]*14+slot_sym[slot*4+:4]];
      wire orphan = slot_state[slot*2+:2] == SLOT_STORED && !slot_che_busy[slot]
          && !slot_pdc_busy[slot] && pdsch_gone && pdcch_gone;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          orphan_age <= 4'd0;
        end else if (srst || !orphan) begin
          orphan_age <= 4'd0;
        end else if (orphan_age != 4'hf) begin
          orphan_age <= orphan_age + 4'd1;
        end
      end

      a_orphan_release :
      assert property (@(posedge clk) disable iff (in_reset) orphan_age <= RELEASE_LIMIT)
      else $error("slot %0d of an ended or aborted job not released", slot);

      a_srst_clear :
      assert property (@(posedge clk) disable iff (!rst_n) srst |=> slot_state[slot*2+:2] == SLOT_FREE)
      else $error("slot %0d not cleared by the soft reset", slot);
    end
  endgenerate

  // Nothing kept once no job is left
  a_idle_sets :
  assert property (@(posedge clk) disable iff (in_reset)
      job_act == 2'b00 && pend_cnt == 2'd0 |=> set_state0 != SET_READY && set_state0 != SET_WRITE &&
      set_state1 != SET_READY && set_state1 != SET_WRITE)
  else $error("estimate set held with no job in flight");

  // Coverage of the cases the unit test must reach
  c_slots_full :
  cover property (@(posedge clk) disable iff (in_reset) fft_slot_req && !buf_slot_ready);
  c_both_sets :
  cover property (@(posedge clk) disable iff (in_reset) set_state0 != SET_FREE && set_state1 != SET_FREE);
  c_two_pending :
  cover property (@(posedge clk) disable iff (in_reset) pend_cnt == 2'd2);
  c_abort_chest :
  cover property (@(posedge clk) disable iff (in_reset) |(slot_che_busy) && |(ctl_ctx_abort));

endmodule
