// Job FIFO, contexts and job progress proof

module rfl_control_jobs_formal #(
    parameter integer SLOT_CYCLES = 32,
    parameter integer OUTPUT_CYCLES = 6
) (
    clk,
    rst_n,
    srst,
    jb_push,
    jb_push_data,
    jb_act_carrier,
    jb_att_req,
    jb_att_tag,
    jb_att_pd,
    sym_slot_start,
    sym_frame,
    sym_slot,
    sym_sym_end,
    sym_end_sym,
    fft_drop,
    fft_drop_ctx,
    eq_job_done,
    eq_job_ctx,
    eq_job_aborted,
    eq_job_beats,
    cs_final_done,
    cs_final_ctx,
    cs_final_kind,
    ssb_pbch_none,
    ssb_pbch_none_ctx,
    pdc_none,
    pdc_none_ctx,
    pdc_cs_beats,
    st_pop
);

  `include "rfl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire jb_push;
  input wire [RFL_D_MU_BIT+RFL_D_PD_W-1:0] jb_push_data;
  input wire [RFL_D_PD_LSB-RFL_D_MU_BIT-1:0] jb_act_carrier;
  input wire jb_att_req;
  input wire [RFL_TAG_W-1:0] jb_att_tag;
  input wire [RFL_D_PD_W-1:0] jb_att_pd;
  input wire sym_slot_start;
  input wire [RFL_FRAME_W-1:0] sym_frame;
  input wire [RFL_SLOT_W-1:0] sym_slot;
  input wire sym_sym_end;
  input wire [RFL_SYM_W-1:0] sym_end_sym;
  input wire fft_drop;
  input wire fft_drop_ctx;
  input wire eq_job_done;
  input wire eq_job_ctx;
  input wire eq_job_aborted;
  input wire [RFL_BEAT_CNT_W-1:0] eq_job_beats;
  input wire cs_final_done;
  input wire cs_final_ctx;
  input wire [1:0] cs_final_kind;
  input wire ssb_pbch_none;
  input wire ssb_pbch_none_ctx;
  input wire pdc_none;
  input wire pdc_none_ctx;
  input wire [RFL_NCTX*RFL_BEAT_CNT_W-1:0] pdc_cs_beats;
  input wire st_pop;

  localparam integer ENTRY_W = RFL_TAG_W + RFL_STAT_W + 2 * RFL_BEAT_CNT_W;
  localparam integer AGE_W = 6;
  localparam integer BND_LIMIT = 17;
  localparam integer JOB_LIMIT = SLOT_CYCLES + OUTPUT_CYCLES;

  wire [2:0] jb_level;
  wire jb_full;
  wire jb_att_ok;
  wire [RFL_NCTX-1:0] st_end_req;
  wire [RFL_NCTX*ENTRY_W-1:0] st_end_entry;
  wire st_bnd_req;
  wire [ENTRY_W-1:0] st_bnd_entry;
  wire st_bnd_ready;
  wire ctl_slot_job;
  wire ctl_slot_ctx;
  wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  wire [RFL_NCTX-1:0] ctl_ctx_valid;
  wire [RFL_NCTX-1:0] ctl_ctx_abort;
  wire ctl_job_start;
  wire ctl_job_ctx;
  wire st_head_valid;
  wire [2:0] st_level;
  wire st_posted;
  wire st_lost;

  // Number the pushed jobs by their tag
  reg [RFL_TAG_W-1:0] push_seq;
  reg [RFL_TAG_W-1:0] pop_seq;
  wire [RFL_D_MU_BIT+RFL_D_PD_W-1:0] push_data = {
    jb_push_data[RFL_D_MU_BIT+RFL_D_PD_W-1:RFL_TAG_W], push_seq
  };

  rfl_control_jobs dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .srst                 (srst),
      .jb_push              (jb_push),
      .jb_push_data         (push_data),
      .jb_level             (jb_level),
      .jb_full              (jb_full),
      .jb_act_carrier       (jb_act_carrier),
      .jb_att_req           (jb_att_req),
      .jb_att_tag           (jb_att_tag),
      .jb_att_pd            (jb_att_pd),
      .jb_att_ok            (jb_att_ok),
      .sym_slot_start       (sym_slot_start),
      .sym_frame            (sym_frame),
      .sym_slot             (sym_slot),
      .sym_sym_end          (sym_sym_end),
      .sym_end_sym          (sym_end_sym),
      .fft_drop             (fft_drop),
      .fft_drop_ctx         (fft_drop_ctx),
      .eq_job_done          (eq_job_done),
      .eq_job_ctx           (eq_job_ctx),
      .eq_job_aborted       (eq_job_aborted),
      .eq_job_beats         (eq_job_beats),
      .cs_final_done        (cs_final_done),
      .cs_final_ctx         (cs_final_ctx),
      .cs_final_kind        (cs_final_kind),
      .ssb_pbch_none        (ssb_pbch_none),
      .ssb_pbch_none_ctx    (ssb_pbch_none_ctx),
      .pdc_none             (pdc_none),
      .pdc_none_ctx         (pdc_none_ctx),
      .pdc_cs_beats         (pdc_cs_beats),
      .st_end_req           (st_end_req),
      .st_end_entry         (st_end_entry),
      .st_bnd_req           (st_bnd_req),
      .st_bnd_entry         (st_bnd_entry),
      .st_bnd_ready         (st_bnd_ready),
      .jb_ev_late           (),
      .jb_ev_no_ctx         (),
      .jb_ev_missed         (),
      .jb_ev_rebuf          (),
      .ctl_slot_job         (ctl_slot_job),
      .ctl_slot_ctx         (ctl_slot_ctx),
      .ctl_slot_need        (),
      .ctl_ctx_desc         (ctl_ctx_desc),
      .ctl_ctx_valid        (ctl_ctx_valid),
      .ctl_ctx_abort        (ctl_ctx_abort),
      .ctl_job_start        (ctl_job_start),
      .ctl_job_ctx          (ctl_job_ctx),
      .ctl_attach           (),
      .ctl_attach_ctx       (),
      .ctl_attach_expire    (),
      .ctl_attach_expire_ctx()
  );

  rfl_control_status u_status (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .st_end_req   (st_end_req),
      .st_end_entry (st_end_entry),
      .st_bnd_req   (st_bnd_req),
      .st_bnd_entry (st_bnd_entry),
      .st_bnd_ready (st_bnd_ready),
      .st_pop       (st_pop),
      .st_head_valid(st_head_valid),
      .st_head      (),
      .st_level     (st_level),
      .st_posted    (st_posted),
      .st_lost      (st_lost)
  );

  wire live = rst_n && !srst;
  wire push = jb_push && !jb_full;
  wire pop = dut.fifo_pop;
  wire [RFL_TAG_W-1:0] head_tag = dut.head_tag;

  // Start in reset
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @(*) if (first) assume (!rst_n);

  // Register block: pushes and attaches only as the register block allows them
  always @(*) begin
    assume (!jb_push || (!jb_full && !srst));
    assume (!jb_att_req || (jb_att_ok && !srst));
    assume (!jb_push_data[RFL_D_PENDING_BIT] || jb_push_data[RFL_D_PDSCH_BIT]);
  end

  // Symbol timing: a slot at most SLOT_CYCLES long, symbol 4 ends inside it
  // after the boundary sequence, as it does thousands of cycles into a slot
  reg [AGE_W-1:0] slot_age;
  reg sym4_seen;
  reg grid_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_age  <= {AGE_W{1'b0}};
      sym4_seen <= 1'b0;
      grid_seen <= 1'b0;
    end else if (srst) begin
      slot_age  <= {AGE_W{1'b0}};
      sym4_seen <= 1'b0;
      grid_seen <= 1'b0;
    end else if (sym_slot_start) begin
      slot_age  <= {AGE_W{1'b0}};
      sym4_seen <= 1'b0;
      grid_seen <= 1'b1;
    end else begin
      slot_age  <= slot_age + 1'b1;
      sym4_seen <= sym4_seen || (sym_sym_end && sym_end_sym == 4'd4);
    end
  end

  always @(*) begin
    if (live) begin
      assume (!grid_seen || slot_age < SLOT_CYCLES);
      assume (!sym_slot_start || !grid_seen || sym4_seen);
      assume (!(sym_sym_end && sym_end_sym == 4'd4)
          || (grid_seen && !sym4_seen && !sym_slot_start && slot_age > BND_LIMIT));
      assume (!sym_slot_start || slot_age >= 2);
    end
  end

  // Data path and output stages: every output of a job whose slot has ended
  // finishes within OUTPUT_CYCLES
  reg [RFL_NCTX-1:0] slot_over;
  reg [AGE_W-1:0] over_age[0:RFL_NCTX-1];
  reg [AGE_W-1:0] job_age[0:RFL_NCTX-1];
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_over <= {RFL_NCTX{1'b0}};
      for (c = 0; c < RFL_NCTX; c = c + 1) begin
        over_age[c] <= {AGE_W{1'b0}};
        job_age[c]  <= {AGE_W{1'b0}};
      end
    end else if (srst) begin
      slot_over <= {RFL_NCTX{1'b0}};
      for (c = 0; c < RFL_NCTX; c = c + 1) begin
        over_age[c] <= {AGE_W{1'b0}};
        job_age[c]  <= {AGE_W{1'b0}};
      end
    end else begin
      for (c = 0; c < RFL_NCTX; c = c + 1) begin
        if (!ctl_ctx_valid[c]) begin
          slot_over[c] <= 1'b0;
          over_age[c]  <= {AGE_W{1'b0}};
          job_age[c]   <= {AGE_W{1'b0}};
        end else begin
          job_age[c] <= job_age[c] + (job_age[c] != {AGE_W{1'b1}});
          if (sym_slot_start) begin
            slot_over[c] <= 1'b1;
          end
          if (slot_over[c] && over_age[c] != {AGE_W{1'b1}}) begin
            over_age[c] <= over_age[c] + 1'b1;
          end
        end
      end
    end
  end

  always @(*) begin
    for (c = 0; c < RFL_NCTX; c = c + 1) begin
      if (live && ctl_ctx_valid[c] && over_age[c] >= OUTPUT_CYCLES) begin
        assume (dut.data_fin[c] || dut.data_end[c]);
        assume (!dut.pbch_wait[c] && !dut.pdcch_wait[c]);
      end
    end
  end

  // Sequence counters
  reg [RFL_TAG_W-1:0] start_count;
  reg [RFL_TAG_W-1:0] end_count;
  reg [RFL_TAG_W-1:0] start_tag;
  reg start_ctx;
  reg started;
  reg [AGE_W-1:0] bnd_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_seq    <= {RFL_TAG_W{1'b0}};
      pop_seq     <= {RFL_TAG_W{1'b0}};
      start_count <= {RFL_TAG_W{1'b0}};
      end_count   <= {RFL_TAG_W{1'b0}};
      started     <= 1'b0;
      start_tag   <= {RFL_TAG_W{1'b0}};
      start_ctx   <= 1'b0;
      bnd_age     <= {AGE_W{1'b0}};
    end else if (srst) begin
      push_seq    <= {RFL_TAG_W{1'b0}};
      pop_seq     <= {RFL_TAG_W{1'b0}};
      start_count <= {RFL_TAG_W{1'b0}};
      end_count   <= {RFL_TAG_W{1'b0}};
      started     <= 1'b0;
      bnd_age     <= {AGE_W{1'b0}};
    end else begin
      push_seq    <= push_seq + push;
      pop_seq     <= pop_seq + pop;
      start_count <= start_count + dut.act_start;
      end_count   <= end_count + st_end_req[0] + st_end_req[1];
      started     <= dut.act_start;
      start_tag   <= head_tag;
      start_ctx   <= dut.ctx_free_pick;
      if (sym_slot_start) begin
        bnd_age <= {AGE_W{1'b0}};
      end else if (dut.bnd_state != 2'd0 && bnd_age != {AGE_W{1'b1}}) begin
        bnd_age <= bnd_age + 1'b1;
      end
    end
  end

  // Order, loss and duplication in the job FIFO
  wire [RFL_TAG_W-1:0] held = push_seq - pop_seq;
  always @(*) begin
    if (live && !first) begin
      a_pop_order : assert (!pop || head_tag == pop_seq);
      a_pop_held : assert (!pop || jb_level != 3'd0);
      a_level : assert ({5'd0, jb_level} == held);
      a_full_exact : assert (jb_full == (jb_level == 3'd4));
      a_one_outcome : assert (!pop || (dut.act_late + dut.act_start + dut.act_no_ctx == 2'd1));
      a_bnd_avail : assert (dut.bnd_state == 2'd0 || dut.bnd_avail <= jb_level);
    end
  end

  // Strengthen the induction: pointers and tags of the held jobs
  integer entry;
  reg [1:0] slot;
  always @(*) begin
    if (live && !first) begin
      a_wptr : assert (dut.u_job_fifo.fifo_rptr + jb_level[1:0] == dut.u_job_fifo.fifo_wptr);
      for (entry = 0; entry < RFL_JOB_FIFO_DEPTH; entry = entry + 1) begin
        slot = dut.u_job_fifo.fifo_rptr + entry[1:0];
        if (entry < jb_level) begin
          assert (dut.u_job_fifo.fifo_mem[slot][RFL_TAG_W-1:0] == pop_seq + entry[RFL_TAG_W-1:0]);
        end
      end
    end
  end

  // Contexts: a start takes a free context and the head's tag, every job ends once
  wire [1:0] valid_count = ctl_ctx_valid[0] + ctl_ctx_valid[1];
  always @(*) begin
    if (live && !first) begin
      a_start_free : assert (!dut.act_start || !ctl_ctx_valid[dut.ctx_free_pick]);
      a_start_tag : assert (!started || (ctl_ctx_valid[start_ctx] && ctl_job_start
          && ctl_ctx_desc[start_ctx*RFL_D_W+RFL_D_TAG_LSB+:RFL_TAG_W] == start_tag));
      a_end_valid0 : assert (!st_end_req[0] || ctl_ctx_valid[0]);
      a_end_valid1 : assert (!st_end_req[1] || ctl_ctx_valid[1]);
      a_in_flight : assert (start_count - end_count == {6'd0, valid_count});
      a_bnd_post : assert (!st_bnd_req || st_bnd_ready);
    end
  end

  // Progress: the boundary sequence ends, no context waits on nothing, and
  // every job ends within its slot, the next, and the output time
  always @(*) begin
    if (live && !first) begin
      a_bnd_bound : assert (bnd_age <= BND_LIMIT);
      for (c = 0; c < RFL_NCTX; c = c + 1) begin
        assert (!(ctl_ctx_valid[c] && dut.data_fin[c]
            && !(ctl_ctx_desc[c*RFL_D_W+RFL_D_PBCH_BIT] && !dut.pbch_fin[c])
            && !(dut.ctx_pdcch[c] && !dut.pdcch_fin[c])));
        assert (!ctl_ctx_valid[c] || job_age[c] <= JOB_LIMIT);
        assert (!ctl_ctx_valid[c] || slot_over[c] || job_age[c] <= slot_age);
        assert (!ctl_ctx_valid[c] || !slot_over[c] || job_age[c] <= SLOT_CYCLES + over_age[c]);
        assert (!ctl_ctx_valid[c] || over_age[c] <= OUTPUT_CYCLES);
        assert (!ctl_ctx_valid[c] || grid_seen);

        // A job without PDSCH is the slot's own job until its data output
        // ends, and a pending job is attached or ends by symbol 4 of its slot
        assert (!(ctl_ctx_valid[c] && !dut.data_fin[c] && !ctl_ctx_desc[c*RFL_D_W+RFL_D_PDSCH_BIT])
            || (ctl_slot_job && ctl_slot_ctx == c));
        assert (!(ctl_ctx_valid[c] && !dut.data_fin[c] && ctl_ctx_desc[c*RFL_D_W+RFL_D_PENDING_BIT]
            && !ctl_ctx_abort[c]) || (ctl_slot_job && ctl_slot_ctx == c && !sym4_seen));
      end
    end
  end

endmodule
