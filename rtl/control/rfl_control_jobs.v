// Job FIFO, slot boundary, in-flight contexts and attach

module rfl_control_jobs (
    clk,
    rst_n,
    srst,
    jb_push,
    jb_push_data,
    jb_level,
    jb_full,
    jb_act_carrier,
    jb_att_req,
    jb_att_tag,
    jb_att_pd,
    jb_att_ok,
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
    st_end_req,
    st_end_entry,
    st_bnd_req,
    st_bnd_entry,
    st_bnd_ready,
    jb_ev_late,
    jb_ev_no_ctx,
    jb_ev_missed,
    jb_ev_rebuf,
    ctl_slot_job,
    ctl_slot_ctx,
    ctl_slot_need,
    ctl_ctx_desc,
    ctl_ctx_valid,
    ctl_ctx_abort,
    ctl_job_start,
    ctl_job_ctx,
    ctl_attach,
    ctl_attach_ctx,
    ctl_attach_expire,
    ctl_attach_expire_ctx
);

  `include "rfl_defs.vh"

  localparam integer JOB_PART_W = RFL_D_MU_BIT;
  localparam integer CARRIER_W = RFL_D_PD_LSB - RFL_D_MU_BIT;
  localparam integer FIFO_W = JOB_PART_W + RFL_D_PD_W;
  localparam integer FIFO_AW = 2;
  localparam integer LEVEL_W = 3;
  localparam integer ENTRY_W = RFL_TAG_W + RFL_STAT_W + 2 * RFL_BEAT_CNT_W;
  localparam integer DS_W = RFL_SLOT_W + 1;

  localparam [RFL_SLOT_W-1:0] SLOTS_15K = 5'd10;
  localparam [RFL_SLOT_W-1:0] SLOTS_30K = 5'd20;
  localparam [RFL_FRAME_W-1:0] HALF_FRAMES = 10'd512;
  localparam [RFL_SYM_W-1:0] ATTACH_LAST_SYM = 4'd4;

  localparam integer BND_W = 2;
  localparam [BND_W-1:0] BND_IDLE = 2'd0;
  localparam [BND_W-1:0] BND_EVAL = 2'd1;
  localparam [BND_W-1:0] BND_ACT = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire jb_push;
  input wire [FIFO_W-1:0] jb_push_data;
  output wire [LEVEL_W-1:0] jb_level;
  output wire jb_full;
  input wire [CARRIER_W-1:0] jb_act_carrier;
  input wire jb_att_req;
  input wire [RFL_TAG_W-1:0] jb_att_tag;
  input wire [RFL_D_PD_W-1:0] jb_att_pd;
  output wire jb_att_ok;
  input wire sym_slot_start;
  input wire [RFL_FRAME_W-1:0] sym_frame;
  input wire [RFL_SLOT_W-1:0] sym_slot;
  input wire sym_sym_end;
  input wire [RFL_SYM_W-1:0] sym_end_sym;
  input wire fft_drop;
  input wire [RFL_CTX_W-1:0] fft_drop_ctx;
  input wire eq_job_done;
  input wire [RFL_CTX_W-1:0] eq_job_ctx;
  input wire eq_job_aborted;
  input wire [RFL_BEAT_CNT_W-1:0] eq_job_beats;
  input wire cs_final_done;
  input wire [RFL_CTX_W-1:0] cs_final_ctx;
  input wire [1:0] cs_final_kind;
  input wire ssb_pbch_none;
  input wire [RFL_CTX_W-1:0] ssb_pbch_none_ctx;
  input wire pdc_none;
  input wire [RFL_CTX_W-1:0] pdc_none_ctx;
  input wire [RFL_NCTX*RFL_BEAT_CNT_W-1:0] pdc_cs_beats;
  output wire [RFL_NCTX-1:0] st_end_req;
  output wire [RFL_NCTX*ENTRY_W-1:0] st_end_entry;
  output wire st_bnd_req;
  output wire [ENTRY_W-1:0] st_bnd_entry;
  input wire st_bnd_ready;
  output wire jb_ev_late;
  output wire jb_ev_no_ctx;
  output wire jb_ev_missed;
  output wire jb_ev_rebuf;
  output reg ctl_slot_job;
  output reg [RFL_CTX_W-1:0] ctl_slot_ctx;
  output reg [RFL_NSYM-1:0] ctl_slot_need;
  output wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  output reg [RFL_NCTX-1:0] ctl_ctx_valid;
  output reg [RFL_NCTX-1:0] ctl_ctx_abort;
  output reg ctl_job_start;
  output reg [RFL_CTX_W-1:0] ctl_job_ctx;
  output reg ctl_attach;
  output reg [RFL_CTX_W-1:0] ctl_attach_ctx;
  output reg ctl_attach_expire;
  output reg [RFL_CTX_W-1:0] ctl_attach_expire_ctx;

  localparam integer RESULT_W = RFL_STAT_W + RFL_BEAT_CNT_W;

  reg [RFL_D_W-1:0] ctx_desc[0:RFL_NCTX-1];
  reg [RFL_NCTX-1:0] ctx_abort_end;
  reg [RFL_NCTX-1:0] data_fin;
  reg [RFL_NCTX-1:0] pbch_fin;
  reg [RFL_NCTX-1:0] pdcch_fin;
  reg [RESULT_W-1:0] fin_result[0:RFL_NCTX-1];

  genvar gc;
  generate
    for (gc = 0; gc < RFL_NCTX; gc = gc + 1) begin : g_desc_out
      assign ctl_ctx_desc[gc*RFL_D_W+:RFL_D_W] = ctx_desc[gc];
    end
  endgenerate

  // Job FIFO
  wire fifo_pop;
  wire fifo_in_ready;
  // The boundary counts the entries it may take, so the valid flag is unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FIFO_W-1:0] fifo_head;

  rfl_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(RFL_JOB_FIFO_DEPTH),
      .AW   (FIFO_AW)
  ) u_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .srst      (srst),
      .in_valid  (jb_push),
      .in_ready  (fifo_in_ready),
      .in_data   (jb_push_data),
      .out_valid (fifo_out_valid),
      .out_ready (fifo_pop),
      .out_data  (fifo_head),
      .fifo_level(jb_level)
  );

  assign jb_full = !fifo_in_ready;

  wire [RFL_TAG_W-1:0] head_tag = fifo_head[RFL_D_TAG_LSB+:RFL_TAG_W];
  wire [RFL_SLOT_W-1:0] head_slot = fifo_head[RFL_D_SLOT_LSB+:RFL_SLOT_W];
  wire [RFL_FRAME_W-1:0] head_frame = fifo_head[RFL_D_FRAME_LSB+:RFL_FRAME_W];
  wire [RFL_D_W-1:0] head_desc = {
    fifo_head[JOB_PART_W+:RFL_D_PD_W], jb_act_carrier, fifo_head[0+:JOB_PART_W]
  };

  // Per-context conditions
  reg [RFL_NCTX-1:0] ctx_pending;
  reg [RFL_NCTX-1:0] ctx_pdsch;
  reg [RFL_NCTX-1:0] end_eq;
  reg [RFL_NCTX-1:0] end_abort;
  reg [RFL_NCTX-1:0] end_expire;
  reg [RFL_NCTX-1:0] end_slot;
  reg [RFL_NCTX-1:0] data_end;
  reg [RFL_NCTX-1:0] pbch_seen;
  reg [RFL_NCTX-1:0] pbch_wait;
  reg [RFL_NCTX-1:0] ctx_pdcch;
  reg [RFL_NCTX-1:0] pdcch_seen;
  reg [RFL_NCTX-1:0] pdcch_wait;
  reg [RFL_NCTX-1:0] abort_now;
  reg [RFL_NCTX-1:0] end_any;
  reg [RFL_NCTX-1:0] drop_now;
  reg [RFL_NCTX-1:0] attach_match;
  reg [RFL_NCTX*ENTRY_W-1:0] end_entry;
  reg [RFL_STAT_W-1:0] end_code;
  reg [RFL_BEAT_CNT_W-1:0] end_beats;
  reg [RFL_BEAT_CNT_W-1:0] end_cs_beats;
  integer c;

  wire attach_deadline = sym_sym_end && (sym_end_sym == ATTACH_LAST_SYM);

  always @(*) begin
    for (c = 0; c < RFL_NCTX; c = c + 1) begin
      ctx_pending[c] = ctx_desc[c][RFL_D_PENDING_BIT];
      ctx_pdsch[c] = ctx_desc[c][RFL_D_PDSCH_BIT];
      end_eq[c] = eq_job_done && (eq_job_ctx == c[RFL_CTX_W-1:0]) && ctl_ctx_valid[c];
      end_abort[c] = ctx_abort_end[c] && ctl_ctx_valid[c];
      end_expire[c] = attach_deadline && ctl_slot_job && (ctl_slot_ctx == c[RFL_CTX_W-1:0])
          && ctl_ctx_valid[c] && ctx_pending[c];
      end_slot[c] = sym_slot_start && ctl_slot_job && (ctl_slot_ctx == c[RFL_CTX_W-1:0])
          && ctl_ctx_valid[c] && !ctx_pdsch[c];

      // A job with PBCH ends once its data output and its PBCH output have
      // both finished, in either order.
      data_end[c] = !srst && !data_fin[c]
          && (end_eq[c] || end_abort[c] || end_expire[c] || end_slot[c]);
      pbch_seen[c] = ctl_ctx_valid[c]
          && ((cs_final_done && (cs_final_ctx == c[RFL_CTX_W-1:0])
               && (cs_final_kind == RFL_CS_KIND_PBCH))
              || (ssb_pbch_none && (ssb_pbch_none_ctx == c[RFL_CTX_W-1:0])));
      pbch_wait[c] = ctx_desc[c][RFL_D_PBCH_BIT] && !pbch_fin[c] && !pbch_seen[c];

      // PDCCH output ends with the final packet of kind 0 or 1, or without
      // one after an abort
      ctx_pdcch[c] = ctx_desc[c][RFL_D_PDCCH0_BIT] || ctx_desc[c][RFL_D_PDCCH1_BIT];
      pdcch_seen[c] = ctl_ctx_valid[c]
          && ((cs_final_done && (cs_final_ctx == c[RFL_CTX_W-1:0])
               && (cs_final_kind != RFL_CS_KIND_PBCH))
              || (pdc_none && (pdc_none_ctx == c[RFL_CTX_W-1:0])));
      pdcch_wait[c] = ctx_pdcch[c] && !pdcch_fin[c] && !pdcch_seen[c];
      end_any[c] = !srst && !pbch_wait[c] && !pdcch_wait[c]
          && (data_end[c] || (data_fin[c] && (pbch_seen[c] || pdcch_seen[c])));

      // A drop still aborts a job whose PDCCH output is outstanding
      drop_now[c] = fft_drop && (fft_drop_ctx == c[RFL_CTX_W-1:0]) && ctl_ctx_valid[c]
          && (!data_fin[c] || pdcch_wait[c]);
      abort_now[c] = drop_now[c] && (!data_end[c] || pdcch_wait[c]);
      attach_match[c] = ctl_ctx_valid[c] && ctx_pending[c] && !ctl_ctx_abort[c]
          && (ctx_desc[c][RFL_D_TAG_LSB+:RFL_TAG_W] == jb_att_tag)
          && !end_expire[c] && !drop_now[c];

      // Status of an ending job. The kept result goes first, because an
      // expiry clears PDSCH and the job then also meets the slot end below.
      if (data_fin[c]) begin
        {end_beats, end_code} = fin_result[c];
      end else if (end_eq[c]) begin
        end_code  = (eq_job_aborted || ctl_ctx_abort[c]) ? RFL_STAT_ABORTED : RFL_STAT_DONE;
        end_beats = eq_job_beats;
      end else if (end_abort[c]) begin
        end_code  = RFL_STAT_ABORTED;
        end_beats = {RFL_BEAT_CNT_W{1'b0}};
      end else if (end_expire[c]) begin
        end_code  = RFL_STAT_ATTACH_MISSED;
        end_beats = {RFL_BEAT_CNT_W{1'b0}};
      end else begin
        // Slot end of a job without PDSCH
        end_code  = ctl_ctx_abort[c] ? RFL_STAT_ABORTED : RFL_STAT_DONE;
        end_beats = {RFL_BEAT_CNT_W{1'b0}};
      end
      end_cs_beats = ctx_pdcch[c] ? pdc_cs_beats[c*RFL_BEAT_CNT_W+:RFL_BEAT_CNT_W] :
          {RFL_BEAT_CNT_W{1'b0}};
      end_entry[c*ENTRY_W+:ENTRY_W] = {
        end_cs_beats, end_beats, end_code, ctx_desc[c][RFL_D_TAG_LSB+:RFL_TAG_W]
      };
    end
  end

  assign st_end_req = end_any;
  assign st_end_entry = end_entry;

  assign jb_att_ok = |attach_match;
  wire [RFL_CTX_W-1:0] attach_ctx = attach_match[0] ? 1'b0 : 1'b1;
  wire attach_now = jb_att_req && jb_att_ok && !srst;

  assign jb_ev_missed = |(data_end & end_expire);
  assign jb_ev_rebuf  = !srst && |drop_now;

  // Slot boundary sequence
  reg [BND_W-1:0] bnd_state;
  reg [RFL_FRAME_W-1:0] bnd_frame;
  reg [RFL_SLOT_W-1:0] bnd_slot;
  reg [LEVEL_W-1:0] bnd_avail;
  reg [RFL_FRAME_W-1:0] bnd_df;
  reg signed [DS_W-1:0] bnd_ds;

  // Targets past the end of the frame after a numerology change wrap into
  // the next frame, so normalize the head before comparing.
  wire [RFL_SLOT_W-1:0] slots_per_frame = jb_act_carrier[0] ? SLOTS_30K : SLOTS_15K;
  wire head_wrap = (head_slot >= slots_per_frame);
  wire [RFL_FRAME_W-1:0] head_frame_n = head_wrap ? head_frame + 1'b1 : head_frame;
  wire [RFL_SLOT_W-1:0] head_slot_n = head_wrap ? head_slot - slots_per_frame : head_slot;

  wire head_late = ((bnd_df == {RFL_FRAME_W{1'b0}}) && (bnd_ds > 0))
      || ((bnd_df != {RFL_FRAME_W{1'b0}}) && (bnd_df < HALF_FRAMES))
      || ((bnd_df == HALF_FRAMES) && (bnd_ds < 0));
  wire head_current = (bnd_df == {RFL_FRAME_W{1'b0}}) && (bnd_ds == 0);

  wire ctx_free_any = !(&ctl_ctx_valid);
  wire [RFL_CTX_W-1:0] ctx_free_pick = ctl_ctx_valid[0] ? 1'b1 : 1'b0;

  wire bnd_act = (bnd_state == BND_ACT) && !sym_slot_start && !srst;
  wire act_late = bnd_act && head_late && st_bnd_ready;
  wire act_start = bnd_act && !head_late && head_current && ctx_free_any;
  wire act_no_ctx = bnd_act && !head_late && head_current && !ctx_free_any && st_bnd_ready;

  assign fifo_pop = act_late || act_start || act_no_ctx;
  assign st_bnd_req = act_late || act_no_ctx;
  assign st_bnd_entry = {
    {(2 * RFL_BEAT_CNT_W) {1'b0}}, act_late ? RFL_STAT_LATE : RFL_STAT_NO_CTX, head_tag
  };
  assign jb_ev_late = act_late;
  assign jb_ev_no_ctx = act_no_ctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bnd_state <= BND_IDLE;
      bnd_frame <= {RFL_FRAME_W{1'b0}};
      bnd_slot  <= {RFL_SLOT_W{1'b0}};
      bnd_avail <= {LEVEL_W{1'b0}};
      bnd_df    <= {RFL_FRAME_W{1'b0}};
      bnd_ds    <= {DS_W{1'b0}};
    end else if (srst) begin
      bnd_state <= BND_IDLE;
      bnd_avail <= {LEVEL_W{1'b0}};
    end else if (sym_slot_start) begin
      // Jobs pushed in this cycle wait for the next boundary
      bnd_state <= BND_EVAL;
      bnd_frame <= sym_frame;
      bnd_slot  <= sym_slot;
      bnd_avail <= jb_level;
    end else begin
      case (bnd_state)
        BND_EVAL: begin
          if (bnd_avail == {LEVEL_W{1'b0}}) begin
            bnd_state <= BND_IDLE;
          end else begin
            bnd_df    <= bnd_frame - head_frame_n;
            bnd_ds    <= $signed({1'b0, bnd_slot}) - $signed({1'b0, head_slot_n});
            bnd_state <= BND_ACT;
          end
        end
        BND_ACT: begin
          if (act_late) begin
            bnd_avail <= bnd_avail - 1'b1;
            bnd_state <= BND_EVAL;
          end else if (act_start || act_no_ctx || !(head_late || head_current)) begin
            bnd_state <= BND_IDLE;
          end
        end
        default: bnd_state <= BND_IDLE;
      endcase
    end
  end

  // Contexts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_ctx_valid <= {RFL_NCTX{1'b0}};
      ctl_ctx_abort <= {RFL_NCTX{1'b0}};
      ctx_abort_end <= {RFL_NCTX{1'b0}};
      data_fin      <= {RFL_NCTX{1'b0}};
      pbch_fin      <= {RFL_NCTX{1'b0}};
      pdcch_fin     <= {RFL_NCTX{1'b0}};
      for (c = 0; c < RFL_NCTX; c = c + 1) begin
        ctx_desc[c]   <= {RFL_D_W{1'b0}};
        fin_result[c] <= {RESULT_W{1'b0}};
      end
    end else if (srst) begin
      ctl_ctx_valid <= {RFL_NCTX{1'b0}};
      ctl_ctx_abort <= {RFL_NCTX{1'b0}};
      ctx_abort_end <= {RFL_NCTX{1'b0}};
      data_fin      <= {RFL_NCTX{1'b0}};
      pbch_fin      <= {RFL_NCTX{1'b0}};
      pdcch_fin     <= {RFL_NCTX{1'b0}};
    end else begin
      for (c = 0; c < RFL_NCTX; c = c + 1) begin
        if (data_end[c] && end_expire[c]) begin
          ctx_desc[c][RFL_D_PDSCH_BIT]   <= 1'b0;
          ctx_desc[c][RFL_D_PENDING_BIT] <= 1'b0;
        end
        if (end_any[c]) begin
          ctl_ctx_valid[c] <= 1'b0;
          ctl_ctx_abort[c] <= 1'b0;
          ctx_abort_end[c] <= 1'b0;
          data_fin[c]      <= 1'b0;
          pbch_fin[c]      <= 1'b0;
          pdcch_fin[c]     <= 1'b0;
        end else if (act_start && (ctx_free_pick == c[RFL_CTX_W-1:0])) begin
          ctl_ctx_valid[c] <= 1'b1;
          ctl_ctx_abort[c] <= 1'b0;
          ctx_abort_end[c] <= 1'b0;
          data_fin[c]      <= 1'b0;
          pbch_fin[c]      <= 1'b0;
          pdcch_fin[c]     <= 1'b0;
          ctx_desc[c]      <= head_desc;
        end else begin
          // Keep the data result while the control-stream output is outstanding
          if (data_end[c]) begin
            data_fin[c]      <= 1'b1;
            ctx_abort_end[c] <= 1'b0;
            fin_result[c]    <= end_entry[c*ENTRY_W+RFL_TAG_W+:RESULT_W];
          end
          if (pbch_seen[c]) begin
            pbch_fin[c] <= 1'b1;
          end
          if (pdcch_seen[c]) begin
            pdcch_fin[c] <= 1'b1;
          end
          if (abort_now[c]) begin
            ctl_ctx_abort[c] <= 1'b1;
            ctx_abort_end[c] <= ctx_pending[c] && !data_end[c];
            if (data_fin[c] || data_end[c]) begin
              fin_result[c][0+:RFL_STAT_W] <= RFL_STAT_ABORTED;
            end
          end
          if (attach_now && (attach_ctx == c[RFL_CTX_W-1:0])) begin
            ctx_desc[c][RFL_D_PD_LSB+:RFL_D_PD_W] <= jb_att_pd;
            ctx_desc[c][RFL_D_PENDING_BIT] <= 1'b0;
          end
        end
      end
    end
  end

  // Owner of the current slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_slot_job <= 1'b0;
      ctl_slot_ctx <= {RFL_CTX_W{1'b0}};
    end else if (srst) begin
      ctl_slot_job <= 1'b0;
      ctl_slot_ctx <= {RFL_CTX_W{1'b0}};
    end else if (sym_slot_start || (ctl_slot_job && end_any[ctl_slot_ctx])) begin
      ctl_slot_job <= 1'b0;
    end else if (act_start) begin
      ctl_slot_job <= 1'b1;
      ctl_slot_ctx <= ctx_free_pick;
    end
  end

  // Symbols the slot's job needs
  wire [RFL_D_W-1:0] slot_desc = ctx_desc[ctl_slot_ctx];

  wire [RFL_NSYM-1:0] slot_pdcch_sym =
      ({RFL_NSYM{slot_desc[RFL_D_PDCCH0_BIT]}} & slot_desc[RFL_D_CS0_SYM_LSB+:RFL_NSYM])
      | ({RFL_NSYM{slot_desc[RFL_D_PDCCH1_BIT]}} & slot_desc[RFL_D_CS1_SYM_LSB+:RFL_NSYM]);
  reg [RFL_NSYM-1:0] slot_data_need;

  always @(*) begin
    if (data_fin[ctl_slot_ctx]) begin
      slot_data_need = {RFL_NSYM{1'b0}};
    end else if (slot_desc[RFL_D_PENDING_BIT]) begin
      slot_data_need = {RFL_NSYM{1'b1}};
    end else if (slot_desc[RFL_D_PDSCH_BIT]) begin
      slot_data_need = slot_desc[RFL_D_PDSYM_LSB+:RFL_NSYM] | slot_desc[RFL_D_DMSYM_LSB+:RFL_NSYM];
    end else begin
      slot_data_need = {RFL_NSYM{1'b0}};
    end
    if (!ctl_slot_job || ctl_ctx_abort[ctl_slot_ctx]) begin
      ctl_slot_need = {RFL_NSYM{1'b0}};
    end else if (pdcch_fin[ctl_slot_ctx]) begin
      ctl_slot_need = slot_data_need;
    end else begin
      ctl_slot_need = slot_data_need | slot_pdcch_sym;
    end
  end

  // Event pulses to other units
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_job_start         <= 1'b0;
      ctl_job_ctx           <= {RFL_CTX_W{1'b0}};
      ctl_attach            <= 1'b0;
      ctl_attach_ctx        <= {RFL_CTX_W{1'b0}};
      ctl_attach_expire     <= 1'b0;
      ctl_attach_expire_ctx <= {RFL_CTX_W{1'b0}};
    end else if (srst) begin
      ctl_job_start     <= 1'b0;
      ctl_attach        <= 1'b0;
      ctl_attach_expire <= 1'b0;
    end else begin
      ctl_job_start     <= act_start;
      ctl_attach        <= attach_now;
      ctl_attach_expire <= |(data_end & end_expire);
      if (act_start) ctl_job_ctx <= ctx_free_pick;
      if (attach_now) ctl_attach_ctx <= attach_ctx;
      if (|(data_end & end_expire)) begin
        ctl_attach_expire_ctx <= (data_end[0] && end_expire[0]) ? 1'b0 : 1'b1;
      end
    end
  end

endmodule
