// Job order, estimate sets and DMRS jobs

module rfl_buffers_jobs (
    clk,
    rst_n,
    srst,
    ctl_ctx_desc,
    ctl_ctx_valid,
    ctl_ctx_abort,
    ctl_job_start,
    ctl_job_ctx,
    ctl_attach,
    ctl_attach_ctx,
    ctl_attach_expire,
    ctl_attach_expire_ctx,
    buf_ana_need,
    buf_ana_clear,
    buf_ana_done,
    buf_ana_use,
    buf_ana_dm,
    buf_ana_user,
    buf_ana_setlast,
    buf_ana_map,
    buf_slot_state,
    buf_slot_ctx,
    buf_slot_sym,
    buf_slot_exp0,
    buf_slot_exp1,
    buf_job_act,
    buf_job_hold,
    buf_job_live,
    buf_che_take,
    buf_che_take_slot,
    buf_che_fin,
    buf_che_fin_slot,
    buf_che_valid,
    che_buf_ready,
    buf_che_slot,
    buf_che_ctx,
    buf_che_sym,
    buf_che_set,
    buf_che_exp0,
    buf_che_exp1,
    che_buf_done,
    che_set_free,
    che_set_free_id,
    buf_cmd_valid,
    buf_cmd_ready,
    buf_cmd_marker,
    buf_cmd_abort,
    buf_cmd_ctx,
    buf_cmd_sym,
    buf_cmd_slot,
    buf_cmd_set,
    buf_cmd_setlast,
    buf_cmd_joblast,
    buf_cmd_dmrs,
    buf_cmd_exp0,
    buf_cmd_exp1,
    buf_enum_fin,
    buf_enum_fin_set,
    buf_enum_fin_setlast,
    buf_enum_fin_joblast
);

  `include "rfl_defs.vh"

  localparam integer SLOT_STATE_W = 2;
  localparam [SLOT_STATE_W-1:0] SLOT_STORED = 2'd2;

  localparam integer SET_STATE_W = 2;
  localparam [SET_STATE_W-1:0] SET_FREE = 2'd0;
  localparam [SET_STATE_W-1:0] SET_WRITE = 2'd1;
  localparam [SET_STATE_W-1:0] SET_READY = 2'd2;
  localparam [SET_STATE_W-1:0] SET_DRAIN = 2'd3;

  localparam integer QCNT_W = 2;
  localparam integer SYM_SPAN = 1 << RFL_SYM_W;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  input wire [RFL_NCTX-1:0] ctl_ctx_valid;
  input wire [RFL_NCTX-1:0] ctl_ctx_abort;
  input wire ctl_job_start;
  input wire [RFL_CTX_W-1:0] ctl_job_ctx;
  input wire ctl_attach;
  input wire [RFL_CTX_W-1:0] ctl_attach_ctx;
  input wire ctl_attach_expire;
  input wire [RFL_CTX_W-1:0] ctl_attach_expire_ctx;
  output wire [RFL_NCTX-1:0] buf_ana_need;
  output wire [RFL_NCTX-1:0] buf_ana_clear;
  input wire [RFL_NCTX-1:0] buf_ana_done;
  input wire [RFL_NCTX*RFL_NSYM-1:0] buf_ana_use;
  input wire [RFL_NCTX*RFL_NSYM-1:0] buf_ana_dm;
  input wire [RFL_NCTX*RFL_NSYM-1:0] buf_ana_user;
  input wire [RFL_NCTX*RFL_NSYM-1:0] buf_ana_setlast;
  input wire [RFL_NCTX*RFL_NSYM*RFL_SYM_W-1:0] buf_ana_map;
  input wire [RFL_NBSLOT*SLOT_STATE_W-1:0] buf_slot_state;
  input wire [RFL_NBSLOT*RFL_CTX_W-1:0] buf_slot_ctx;
  input wire [RFL_NBSLOT*RFL_SYM_W-1:0] buf_slot_sym;
  input wire [RFL_NBSLOT*RFL_EXP_W-1:0] buf_slot_exp0;
  input wire [RFL_NBSLOT*RFL_EXP_W-1:0] buf_slot_exp1;
  output reg [RFL_NCTX-1:0] buf_job_act;
  output wire [RFL_NCTX-1:0] buf_job_hold;
  output wire [RFL_NCTX-1:0] buf_job_live;
  output wire buf_che_take;
  output wire [RFL_BSLOT_W-1:0] buf_che_take_slot;
  output wire buf_che_fin;
  output wire [RFL_BSLOT_W-1:0] buf_che_fin_slot;
  output reg buf_che_valid;
  input wire che_buf_ready;
  output reg [RFL_BSLOT_W-1:0] buf_che_slot;
  output reg [RFL_CTX_W-1:0] buf_che_ctx;
  output reg [RFL_SYM_W-1:0] buf_che_sym;
  output reg [RFL_ESET_W-1:0] buf_che_set;
  output reg [RFL_EXP_W-1:0] buf_che_exp0;
  output reg [RFL_EXP_W-1:0] buf_che_exp1;
  input wire che_buf_done;
  input wire che_set_free;
  input wire [RFL_ESET_W-1:0] che_set_free_id;
  output wire buf_cmd_valid;
  input wire buf_cmd_ready;
  output wire buf_cmd_marker;
  output wire buf_cmd_abort;
  output wire [RFL_CTX_W-1:0] buf_cmd_ctx;
  output wire [RFL_SYM_W-1:0] buf_cmd_sym;
  output wire [RFL_BSLOT_W-1:0] buf_cmd_slot;
  output wire [RFL_ESET_W-1:0] buf_cmd_set;
  output wire buf_cmd_setlast;
  output wire buf_cmd_joblast;
  output wire buf_cmd_dmrs;
  output wire [RFL_EXP_W-1:0] buf_cmd_exp0;
  output wire [RFL_EXP_W-1:0] buf_cmd_exp1;
  input wire buf_enum_fin;
  input wire [RFL_ESET_W-1:0] buf_enum_fin_set;
  input wire buf_enum_fin_setlast;
  input wire buf_enum_fin_joblast;


  // Extract descriptor flags per context
  reg [RFL_NCTX-1:0] desc_pdsch;
  reg [RFL_NCTX-1:0] desc_pending;
  always @(*) begin : desc_flags
    integer ctx;
    for (ctx = 0; ctx < RFL_NCTX; ctx = ctx + 1) begin
      desc_pdsch[ctx]   = ctl_ctx_desc[ctx*RFL_D_W+RFL_D_PDSCH_BIT];
      desc_pending[ctx] = ctl_ctx_desc[ctx*RFL_D_W+RFL_D_PENDING_BIT];
    end
  end

  // Decode job events per context
  reg [RFL_NCTX-1:0] job_start;
  reg [RFL_NCTX-1:0] job_attach;
  reg [RFL_NCTX-1:0] job_expire;
  reg [RFL_NCTX-1:0] job_drop;
  always @(*) begin : job_events
    integer ctx;
    for (ctx = 0; ctx < RFL_NCTX; ctx = ctx + 1) begin
      job_start[ctx] = ctl_job_start && (ctl_job_ctx == ctx[RFL_CTX_W-1:0]);
      job_attach[ctx] = ctl_attach && (ctl_attach_ctx == ctx[RFL_CTX_W-1:0]);
      job_expire[ctx] = buf_job_act[ctx] && !ctl_ctx_abort[ctx] &&
          ((ctl_attach_expire && ctl_attach_expire_ctx == ctx[RFL_CTX_W-1:0]) ||
           (!desc_pdsch[ctx] && !desc_pending[ctx]));
      job_drop[ctx] = job_expire[ctx] || (buf_job_act[ctx] && !ctl_ctx_valid[ctx]);
    end
  end

  assign buf_ana_need  = buf_job_act & ~desc_pending & ~ctl_ctx_abort;
  assign buf_ana_clear = job_start | job_attach | job_expire;
  assign buf_job_hold  = ~buf_ana_done;
  assign buf_job_live  = buf_job_act & ~ctl_ctx_abort;

  // Job queue in start order
  reg [RFL_CTX_W-1:0] queue_ctx[0:RFL_NCTX-1];
  reg [QCNT_W-1:0] queue_cnt;

  wire head_valid = (queue_cnt != {QCNT_W{1'b0}});
  wire [RFL_CTX_W-1:0] head = queue_ctx[0];
  wire second_valid = (queue_cnt == 2'd2);
  wire [RFL_CTX_W-1:0] second = queue_ctx[1];

  // Per-job views of the analysis
  wire [RFL_NSYM-1:0] head_use = buf_ana_use[head*RFL_NSYM+:RFL_NSYM];
  wire [RFL_NSYM-1:0] head_setlast = buf_ana_setlast[head*RFL_NSYM+:RFL_NSYM];
  wire [RFL_NSYM-1:0] head_dm = buf_ana_dm[head*RFL_NSYM+:RFL_NSYM];
  wire head_abort = ctl_ctx_abort[head];
  wire head_ready = buf_ana_done[head] && !head_abort;

  // Find the head job's next data symbol
  reg [RFL_NSYM-1:0] head_done;
  wire [RFL_NSYM-1:0] head_left = head_use & ~head_done;
  reg [RFL_SYM_W-1:0] next_sym;
  always @(*) begin : next_data
    integer sym;
    next_sym = {RFL_SYM_W{1'b0}};
    for (sym = RFL_NSYM - 1; sym >= 0; sym = sym - 1) begin
      if (head_left[sym]) begin
        next_sym = sym[RFL_SYM_W-1:0];
      end
    end
  end
  wire [RFL_NSYM*RFL_SYM_W-1:0] head_map = buf_ana_map[head*RFL_NSYM*RFL_SYM_W+:RFL_NSYM*RFL_SYM_W];
  reg [RFL_SYM_W-1:0] next_dmrs;
  always @(*) begin : next_map
    integer sym;
    next_dmrs = {RFL_SYM_W{1'b0}};
    for (sym = 0; sym < RFL_NSYM; sym = sym + 1) begin
      if (next_sym == sym[RFL_SYM_W-1:0]) begin
        next_dmrs = head_map[sym*RFL_SYM_W+:RFL_SYM_W];
      end
    end
  end
  wire [RFL_NSYM-1:0] next_bit = {{(RFL_NSYM - 1) {1'b0}}, 1'b1} << next_sym;

  // Find the stored slot of a symbol
  function automatic [RFL_BSLOT_W:0] find_slot;
    input [RFL_CTX_W-1:0] want_ctx;
    input [RFL_SYM_W-1:0] want_sym;
    input [RFL_NBSLOT*SLOT_STATE_W-1:0] state;
    input [RFL_NBSLOT*RFL_CTX_W-1:0] owner;
    input [RFL_NBSLOT*RFL_SYM_W-1:0] owner_sym;
    integer entry;
    begin
      find_slot = {(RFL_BSLOT_W + 1) {1'b0}};
      for (entry = 0; entry < RFL_NBSLOT; entry = entry + 1) begin
        if (state[entry*SLOT_STATE_W+:SLOT_STATE_W] == SLOT_STORED &&
            owner[entry*RFL_CTX_W+:RFL_CTX_W] == want_ctx &&
            owner_sym[entry*RFL_SYM_W+:RFL_SYM_W] == want_sym) begin
          find_slot = {1'b1, entry[RFL_BSLOT_W-1:0]};
        end
      end
    end
  endfunction

  wire [RFL_BSLOT_W:0] data_slot = find_slot(
      head, next_sym, buf_slot_state, buf_slot_ctx, buf_slot_sym
  );

  // Estimate set table
  reg [SET_STATE_W-1:0] set_state[0:RFL_NESET-1];
  reg [RFL_CTX_W-1:0] set_ctx[0:RFL_NESET-1];
  reg [RFL_SYM_W-1:0] set_sym[0:RFL_NESET-1];
  reg [RFL_NESET-1:0] set_user;
  reg [RFL_NESET-1:0] set_open;

  reg data_set_ok;
  reg [RFL_ESET_W-1:0] data_set;
  reg free_set_ok;
  reg [RFL_ESET_W-1:0] free_set;
  always @(*) begin : set_lookup
    integer set;
    data_set_ok = 1'b0;
    data_set    = {RFL_ESET_W{1'b0}};
    free_set_ok = 1'b0;
    free_set    = {RFL_ESET_W{1'b0}};
    for (set = RFL_NESET - 1; set >= 0; set = set - 1) begin
      if (set_state[set] == SET_READY && set_ctx[set] == head && set_sym[set] == next_dmrs) begin
        data_set_ok = 1'b1;
        data_set    = set[RFL_ESET_W-1:0];
      end
      if (set_state[set] == SET_FREE) begin
        free_set_ok = 1'b1;
        free_set    = set[RFL_ESET_W-1:0];
      end
    end
  end

  // Find the set that the head job's REs in flight still read
  reg open_set_ok;
  reg [RFL_ESET_W-1:0] open_set;
  always @(*) begin : open_lookup
    integer set;
    open_set_ok = 1'b0;
    open_set    = {RFL_ESET_W{1'b0}};
    for (set = RFL_NESET - 1; set >= 0; set = set - 1) begin
      if (set_state[set] == SET_READY && set_ctx[set] == head && set_open[set]) begin
        open_set_ok = 1'b1;
        open_set    = set[RFL_ESET_W-1:0];
      end
    end
  end

  // Command the enumerator
  wire run_marker = head_valid && (head_abort || (buf_ana_done[head] && head_use == {RFL_NSYM{1'b0}}));
  wire run_symbol = head_valid && head_ready && (head_left != {RFL_NSYM{1'b0}}) && data_slot[RFL_BSLOT_W] &&
      data_set_ok;

  assign buf_cmd_valid = run_marker || run_symbol;
  assign buf_cmd_marker = run_marker;
  assign buf_cmd_abort = head_abort;
  assign buf_cmd_ctx = head;
  assign buf_cmd_sym = next_sym;
  assign buf_cmd_slot = data_slot[RFL_BSLOT_W-1:0];
  // Send the open set with an abort marker, so that the chest frees it behind
  // the REs that were read before the abort
  assign buf_cmd_set = run_marker ? open_set : data_set;
  assign buf_cmd_setlast = run_marker ? (head_abort && open_set_ok) : head_setlast[next_sym];
  assign buf_cmd_joblast = (head_left == next_bit);
  assign buf_cmd_dmrs = head_dm[next_sym];
  assign buf_cmd_exp0 = buf_slot_exp0[data_slot[RFL_BSLOT_W-1:0]*RFL_EXP_W+:RFL_EXP_W];
  assign buf_cmd_exp1 = buf_slot_exp1[data_slot[RFL_BSLOT_W-1:0]*RFL_EXP_W+:RFL_EXP_W];

  wire cmd_take = buf_cmd_valid && buf_cmd_ready;
  wire head_retire = (cmd_take && run_marker) || (buf_enum_fin && buf_enum_fin_joblast);

  // Pick the next DMRS job, in job order and symbol order
  reg [RFL_NSYM-1:0] dm_sent[0:RFL_NCTX-1];
  wire [RFL_NSYM-1:0] head_dm_left = head_dm & ~dm_sent[head];
  wire [RFL_NSYM-1:0] second_dm = buf_ana_dm[second*RFL_NSYM+:RFL_NSYM];
  wire [RFL_NSYM-1:0] second_dm_left = second_dm & ~dm_sent[second];
  wire head_dm_pass = head_abort || (head_ready && head_dm_left == {RFL_NSYM{1'b0}});
  wire second_ready = buf_ana_done[second] && !ctl_ctx_abort[second];
  wire head_dm_go = head_valid && head_ready && (head_dm_left != {RFL_NSYM{1'b0}});
  wire second_dm_go = second_valid && head_dm_pass && second_ready &&
      (second_dm_left != {RFL_NSYM{1'b0}});

  wire [RFL_CTX_W-1:0] dm_ctx = head_dm_go ? head : second;
  wire [RFL_NSYM-1:0] dm_left = head_dm_go ? head_dm_left : second_dm_left;
  reg [RFL_SYM_W-1:0] dm_sym;
  always @(*) begin : next_dmrs_job
    integer sym;
    dm_sym = {RFL_SYM_W{1'b0}};
    for (sym = RFL_NSYM - 1; sym >= 0; sym = sym - 1) begin
      if (dm_left[sym]) begin
        dm_sym = sym[RFL_SYM_W-1:0];
      end
    end
  end
  wire [RFL_BSLOT_W:0] dm_slot = find_slot(
      dm_ctx, dm_sym, buf_slot_state, buf_slot_ctx, buf_slot_sym
  );
  wire [SYM_SPAN-1:0] dm_user = {
    {(SYM_SPAN - RFL_NSYM) {1'b0}}, buf_ana_user[dm_ctx*RFL_NSYM+:RFL_NSYM]
  };

  wire dm_load = (head_dm_go || second_dm_go) && dm_slot[RFL_BSLOT_W] && free_set_ok &&
      (!buf_che_valid || che_buf_ready);

  // Track outstanding DMRS jobs, which finish in order
  reg [RFL_BSLOT_W-1:0] pend_slot[0:RFL_NESET-1];
  reg [RFL_ESET_W-1:0] pend_set[0:RFL_NESET-1];
  reg [1:0] pend_cnt;

  wire [RFL_ESET_W-1:0] fin_set = pend_set[0];
  wire [RFL_CTX_W-1:0] fin_ctx = set_ctx[fin_set];

  assign buf_che_take = dm_load;
  assign buf_che_take_slot = dm_slot[RFL_BSLOT_W-1:0];
  assign buf_che_fin = che_buf_done;
  assign buf_che_fin_slot = pend_slot[0];

  // Remove ended jobs and append started ones
  reg [RFL_NCTX-1:0] keep;
  reg [RFL_CTX_W-1:0] next_queue[0:RFL_NCTX-1];
  reg [QCNT_W-1:0] next_cnt;
  always @(*) begin
    keep[0] = head_valid && !job_drop[head] && !head_retire;
    keep[1] = second_valid && !job_drop[second];
    next_queue[0] = queue_ctx[0];
    next_queue[1] = queue_ctx[1];
    next_cnt = {QCNT_W{1'b0}};
    if (keep[0]) begin
      next_queue[0] = queue_ctx[0];
      next_cnt = 2'd1;
    end
    if (keep[1]) begin
      next_queue[next_cnt[0]] = queue_ctx[1];
      next_cnt = next_cnt + 1'b1;
    end
    if ((job_start[0] || job_start[1]) &&
        (desc_pdsch[ctl_job_ctx] || desc_pending[ctl_job_ctx]) && next_cnt != 2'd2) begin
      next_queue[next_cnt[0]] = ctl_job_ctx;
      next_cnt = next_cnt + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin : job_records
    integer ctx;
    if (!rst_n) begin
      buf_job_act <= {RFL_NCTX{1'b0}};
      queue_cnt   <= {QCNT_W{1'b0}};
      for (ctx = 0; ctx < RFL_NCTX; ctx = ctx + 1) begin
        queue_ctx[ctx] <= {RFL_CTX_W{1'b0}};
        dm_sent[ctx]   <= {RFL_NSYM{1'b0}};
      end
      head_done <= {RFL_NSYM{1'b0}};
    end else if (srst) begin
      buf_job_act <= {RFL_NCTX{1'b0}};
      queue_cnt   <= {QCNT_W{1'b0}};
      for (ctx = 0; ctx < RFL_NCTX; ctx = ctx + 1) begin
        queue_ctx[ctx] <= {RFL_CTX_W{1'b0}};
        dm_sent[ctx]   <= {RFL_NSYM{1'b0}};
      end
      head_done <= {RFL_NSYM{1'b0}};
    end else begin
      for (ctx = 0; ctx < RFL_NCTX; ctx = ctx + 1) begin
        if (job_drop[ctx] || (head_retire && head == ctx[RFL_CTX_W-1:0])) begin
          buf_job_act[ctx] <= 1'b0;
        end
        if (job_start[ctx]) begin
          buf_job_act[ctx] <= desc_pdsch[ctx] || desc_pending[ctx];
          dm_sent[ctx] <= {RFL_NSYM{1'b0}};
        end
      end
      if (dm_load) begin
        dm_sent[dm_ctx][dm_sym] <= 1'b1;
      end
      queue_ctx[0] <= next_queue[0];
      queue_ctx[1] <= next_queue[1];
      queue_cnt <= next_cnt;
      if (!keep[0]) begin
        head_done <= {RFL_NSYM{1'b0}};
      end else if (cmd_take && run_symbol) begin
        head_done <= head_done | next_bit;
      end
    end
  end

  // Drive DMRS jobs and the outstanding list
  always @(posedge clk or negedge rst_n) begin : dmrs_out
    integer set;
    if (!rst_n) begin
      buf_che_valid <= 1'b0;
      buf_che_slot  <= {RFL_BSLOT_W{1'b0}};
      buf_che_ctx   <= {RFL_CTX_W{1'b0}};
      buf_che_sym   <= {RFL_SYM_W{1'b0}};
      buf_che_set   <= {RFL_ESET_W{1'b0}};
      buf_che_exp0  <= {RFL_EXP_W{1'b0}};
      buf_che_exp1  <= {RFL_EXP_W{1'b0}};
      pend_cnt      <= 2'd0;
      for (set = 0; set < RFL_NESET; set = set + 1) begin
        pend_slot[set] <= {RFL_BSLOT_W{1'b0}};
        pend_set[set]  <= {RFL_ESET_W{1'b0}};
      end
    end else if (srst) begin
      buf_che_valid <= 1'b0;
      buf_che_slot  <= {RFL_BSLOT_W{1'b0}};
      buf_che_ctx   <= {RFL_CTX_W{1'b0}};
      buf_che_sym   <= {RFL_SYM_W{1'b0}};
      buf_che_set   <= {RFL_ESET_W{1'b0}};
      buf_che_exp0  <= {RFL_EXP_W{1'b0}};
      buf_che_exp1  <= {RFL_EXP_W{1'b0}};
      pend_cnt      <= 2'd0;
      for (set = 0; set < RFL_NESET; set = set + 1) begin
        pend_slot[set] <= {RFL_BSLOT_W{1'b0}};
        pend_set[set]  <= {RFL_ESET_W{1'b0}};
      end
    end else begin
      if (dm_load) begin
        buf_che_valid <= 1'b1;
        buf_che_slot  <= dm_slot[RFL_BSLOT_W-1:0];
        buf_che_ctx   <= dm_ctx;
        buf_che_sym   <= dm_sym;
        buf_che_set   <= free_set;
        buf_che_exp0  <= buf_slot_exp0[dm_slot[RFL_BSLOT_W-1:0]*RFL_EXP_W+:RFL_EXP_W];
        buf_che_exp1  <= buf_slot_exp1[dm_slot[RFL_BSLOT_W-1:0]*RFL_EXP_W+:RFL_EXP_W];
      end else if (che_buf_ready) begin
        buf_che_valid <= 1'b0;
      end

      // Shift out the finished job, then append the new one
      if (che_buf_done) begin
        pend_slot[0] <= pend_slot[1];
        pend_set[0]  <= pend_set[1];
      end
      if (dm_load) begin
        pend_slot[pend_cnt[0]^che_buf_done] <= dm_slot[RFL_BSLOT_W-1:0];
        pend_set[pend_cnt[0]^che_buf_done]  <= free_set;
      end
      pend_cnt <= pend_cnt + {1'b0, dm_load} - {1'b0, che_buf_done};
    end
  end

  // Track estimate set ownership
  always @(posedge clk or negedge rst_n) begin : set_owner
    integer set;
    if (!rst_n) begin
      for (set = 0; set < RFL_NESET; set = set + 1) begin
        set_state[set] <= SET_FREE;
        set_ctx[set]   <= {RFL_CTX_W{1'b0}};
        set_sym[set]   <= {RFL_SYM_W{1'b0}};
      end
      set_user <= {RFL_NESET{1'b0}};
      set_open <= {RFL_NESET{1'b0}};
    end else if (srst) begin
      for (set = 0; set < RFL_NESET; set = set + 1) begin
        set_state[set] <= SET_FREE;
        set_ctx[set]   <= {RFL_CTX_W{1'b0}};
        set_sym[set]   <= {RFL_SYM_W{1'b0}};
      end
      set_user <= {RFL_NESET{1'b0}};
      set_open <= {RFL_NESET{1'b0}};
    end else begin
      for (set = 0; set < RFL_NESET; set = set + 1) begin
        // Drop an estimate that no live job and no RE in flight will read
        if (set_state[set] == SET_READY && !buf_job_live[set_ctx[set]] && !set_open[set]) begin
          set_state[set] <= SET_FREE;
        end
        if (cmd_take && run_symbol && data_set == set[RFL_ESET_W-1:0]) begin
          set_open[set] <= 1'b1;
        end

        // Drain the open set behind the abort marker
        if (cmd_take && buf_cmd_marker && buf_cmd_setlast && open_set == set[RFL_ESET_W-1:0]) begin
          set_state[set] <= SET_DRAIN;
        end
        if (che_buf_done && fin_set == set[RFL_ESET_W-1:0]) begin
          set_state[set] <= (set_user[set] && buf_job_live[fin_ctx]) ? SET_READY : SET_FREE;
        end
        if (buf_enum_fin && buf_enum_fin_setlast && buf_enum_fin_set == set[RFL_ESET_W-1:0]) begin
          set_state[set] <= SET_DRAIN;
        end
        if (che_set_free && che_set_free_id == set[RFL_ESET_W-1:0]) begin
          set_state[set] <= SET_FREE;
        end
        if (dm_load && free_set == set[RFL_ESET_W-1:0]) begin
          set_state[set] <= SET_WRITE;
          set_ctx[set]   <= dm_ctx;
          set_sym[set]   <= dm_sym;
          set_user[set]  <= dm_user[dm_sym];
          set_open[set]  <= 1'b0;
        end
      end
    end
  end

endmodule
