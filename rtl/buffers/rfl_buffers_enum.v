// RE enumerator and RE stream output

module rfl_buffers_enum (
    clk,
    rst_n,
    srst,
    ctl_ctx_desc,
    buf_job_live,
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
    buf_enum_fin_slot,
    buf_enum_fin_set,
    buf_enum_fin_setlast,
    buf_enum_fin_joblast,
    che_rb_req,
    che_rb_slot,
    pdc_rb_req,
    pdc_rb_slot,
    buf_rd_en,
    buf_rd_slot,
    buf_rd_sc,
    buf_rd_slot_s1,
    buf_rd_y0_s1,
    buf_rd_y1_s1,
    buf_re_valid,
    che_re_ready,
    buf_re_kind,
    buf_re_abort,
    buf_re_last,
    buf_re_ctx,
    buf_re_sym,
    buf_re_sc,
    buf_re_set,
    buf_re_set_last,
    buf_re_y0,
    buf_re_y1,
    buf_re_exp0,
    buf_re_exp1
);

  `include "rfl_defs.vh"

  localparam integer NRECT = 5;
  localparam integer SC_PER_RB = 12;
  localparam integer SC_IDX_W = 4;
  localparam [RFL_SC_W-1:0] RB_STEP = 12;
  localparam [RFL_RB_W-1:0] RB_LAST = RFL_RB_MAX[RFL_RB_W-1:0] - 1'b1;
  localparam [0:0] KIND_RE = RFL_RE_KIND_RE[0];
  localparam [0:0] KIND_END = RFL_RE_KIND_END[0];
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_AW = 2;
  localparam [OUT_AW:0] OUT_FULL = OUT_DEPTH[OUT_AW:0];
  localparam integer ITEM_W = 3 + RFL_CTX_W + RFL_SYM_W + RFL_SC_W + RFL_ESET_W + 1 +
      2 * RFL_EXP_W + 2 * RFL_CPLX_W;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  input wire [RFL_NCTX-1:0] buf_job_live;
  input wire buf_cmd_valid;
  output wire buf_cmd_ready;
  input wire buf_cmd_marker;
  input wire buf_cmd_abort;
  input wire [RFL_CTX_W-1:0] buf_cmd_ctx;
  input wire [RFL_SYM_W-1:0] buf_cmd_sym;
  input wire [RFL_BSLOT_W-1:0] buf_cmd_slot;
  input wire [RFL_ESET_W-1:0] buf_cmd_set;
  input wire buf_cmd_setlast;
  input wire buf_cmd_joblast;
  input wire buf_cmd_dmrs;
  input wire [RFL_EXP_W-1:0] buf_cmd_exp0;
  input wire [RFL_EXP_W-1:0] buf_cmd_exp1;
  output wire buf_enum_fin;
  output wire [RFL_BSLOT_W-1:0] buf_enum_fin_slot;
  output wire [RFL_ESET_W-1:0] buf_enum_fin_set;
  output wire buf_enum_fin_setlast;
  output wire buf_enum_fin_joblast;
  input wire che_rb_req;
  input wire [RFL_BSLOT_W-1:0] che_rb_slot;
  input wire pdc_rb_req;
  input wire [RFL_BSLOT_W-1:0] pdc_rb_slot;
  output wire buf_rd_en;
  output wire [RFL_BSLOT_W-1:0] buf_rd_slot;
  output wire [RFL_SC_W-1:0] buf_rd_sc;
  output reg [RFL_BSLOT_W-1:0] buf_rd_slot_s1;
  input wire [RFL_CPLX_W-1:0] buf_rd_y0_s1;
  input wire [RFL_CPLX_W-1:0] buf_rd_y1_s1;
  output wire buf_re_valid;
  input wire che_re_ready;
  output wire buf_re_kind;
  output wire buf_re_abort;
  output wire buf_re_last;
  output wire [RFL_CTX_W-1:0] buf_re_ctx;
  output wire [RFL_SYM_W-1:0] buf_re_sym;
  output wire [RFL_SC_W-1:0] buf_re_sc;
  output wire [RFL_ESET_W-1:0] buf_re_set;
  output wire buf_re_set_last;
  output wire [RFL_CPLX_W-1:0] buf_re_y0;
  output wire [RFL_CPLX_W-1:0] buf_re_y1;
  output wire [RFL_EXP_W-1:0] buf_re_exp0;
  output wire [RFL_EXP_W-1:0] buf_re_exp1;

  // Symbol being walked
  reg act;
  reg [RFL_CTX_W-1:0] act_ctx;
  reg [RFL_SYM_W-1:0] act_sym;
  reg [RFL_BSLOT_W-1:0] act_slot;
  reg [RFL_ESET_W-1:0] act_set;
  reg act_setlast;
  reg act_joblast;
  reg act_dmrs;
  reg [RFL_EXP_W-1:0] act_exp0;
  reg [RFL_EXP_W-1:0] act_exp1;

  // RB scan and the two RB registers ahead of the candidate
  reg [RFL_RB_W-1:0] scan_rb;
  reg [RFL_SC_W-1:0] scan_base;
  reg scan_end;
  reg next_valid;
  reg [RFL_SC_W-1:0] next_base;
  reg [SC_PER_RB-1:0] next_mask;
  reg cur_valid;
  reg [RFL_SC_W-1:0] cur_base;
  reg [SC_PER_RB-1:0] cur_mask;

  // End marker waiting for the candidate register
  reg mark_valid;
  reg mark_abort;
  reg [RFL_CTX_W-1:0] mark_ctx;
  reg [RFL_ESET_W-1:0] mark_set;
  reg mark_setlast;

  // Candidate item
  reg cand_valid;
  reg cand_kind;
  reg cand_abort;
  reg cand_symend;
  reg [RFL_CTX_W-1:0] cand_ctx;
  reg [RFL_SYM_W-1:0] cand_sym;
  reg [RFL_SC_W-1:0] cand_sc;
  reg [RFL_BSLOT_W-1:0] cand_slot;
  reg [RFL_ESET_W-1:0] cand_set;
  reg cand_setlast;
  reg cand_joblast;
  reg [RFL_EXP_W-1:0] cand_exp0;
  reg [RFL_EXP_W-1:0] cand_exp1;

  // Read stage
  reg read_valid_s1;
  reg read_kind_s1;
  reg read_abort_s1;
  reg read_last_s1;
  reg [RFL_CTX_W-1:0] read_ctx_s1;
  reg [RFL_SYM_W-1:0] read_sym_s1;
  reg [RFL_SC_W-1:0] read_sc_s1;
  reg [RFL_ESET_W-1:0] read_set_s1;
  reg read_setlast_s1;
  reg [RFL_EXP_W-1:0] read_exp0_s1;
  reg [RFL_EXP_W-1:0] read_exp1_s1;

  wire [OUT_AW:0] out_level;
  wire out_ready;
  wire push_ready;

  // Classify the RB under scan
  wire [RFL_D_W-1:0] desc = ctl_ctx_desc[act_ctx*RFL_D_W+:RFL_D_W];
  wire rb_alloc;
  wire [NRECT-1:0] rb_hit;
  wire [NRECT*RFL_NSYM-1:0] rect_sym;
  wire [SC_PER_RB-1:0] dmrs_keep;

  rfl_buffers_rb u_rb (
      .rb_desc     (desc),
      .rb_idx      (scan_rb),
      .rb_alloc    (rb_alloc),
      .rb_hit      (rb_hit),
      .rb_rect_sym (rect_sym),
      .rb_dmrs_keep(dmrs_keep)
  );

  reg rb_cut;
  reg [RFL_NSYM-1:0] rect_mask;
  integer rect;
  always @(*) begin
    rb_cut = 1'b0;
    for (rect = 0; rect < NRECT; rect = rect + 1) begin
      rect_mask = rect_sym[rect*RFL_NSYM+:RFL_NSYM];
      if (rb_hit[rect] && rect_mask[act_sym]) begin
        rb_cut = 1'b1;
      end
    end
  end

  wire [SC_PER_RB-1:0] rb_mask = (rb_alloc && !rb_cut) ? (act_dmrs ? dmrs_keep : {SC_PER_RB{1'b1}}) :
      {SC_PER_RB{1'b0}};
  wire [RFL_RB_W-1:0] carrier_nrb = desc[RFL_D_NRB_LSB+:RFL_RB_W];
  wire scan_last = (scan_rb + 1'b1 >= carrier_nrb) || (scan_rb == RB_LAST);

  // Pick the lowest subcarrier left in the RB
  reg [SC_IDX_W-1:0] pick;
  integer sc;
  always @(*) begin
    pick = {SC_IDX_W{1'b0}};
    for (sc = SC_PER_RB - 1; sc >= 0; sc = sc - 1) begin
      if (cur_mask[sc]) begin
        pick = sc[SC_IDX_W-1:0];
      end
    end
  end
  wire [SC_PER_RB-1:0] pick_bit = {{(SC_PER_RB - 1) {1'b0}}, 1'b1} << pick;
  wire [SC_PER_RB-1:0] cur_rest = cur_mask & ~pick_bit;
  wire rb_done = (cur_rest == {SC_PER_RB{1'b0}});

  // Issue the candidate unless the chest or the PDCCH estimator reads its slot
  // or the queue is full
  wire act_live = buf_job_live[act_ctx];
  wire cand_kill = cand_valid && (cand_kind == KIND_RE) && !buf_job_live[cand_ctx];
  wire cand_clash = (cand_kind == KIND_RE) && ((che_rb_req && (che_rb_slot == cand_slot))
      || (pdc_rb_req && (pdc_rb_slot == cand_slot)));
  wire [OUT_AW:0] out_claim = out_level + {{OUT_AW{1'b0}}, read_valid_s1};
  wire credit = push_ready && (out_claim < OUT_FULL);
  wire cand_issue = cand_valid && !cand_kill && !cand_clash && credit;
  wire cand_free = !cand_valid || cand_issue || cand_kill;

  // Step the current RB into the candidate
  wire step_ok = !rb_done || next_valid || scan_end;
  wire cur_step = act && act_live && cur_valid && cand_free && step_ok;
  wire sym_end = rb_done && !next_valid && scan_end;
  wire next_take = next_valid && (!cur_valid || (cur_step && rb_done));
  wire scan_go = act && act_live && !scan_end && (!next_valid || next_take);
  wire sym_empty = act && act_live && scan_end && !next_valid && !cur_valid && !cand_valid;
  wire mark_go = mark_valid && cand_free && !act;

  assign buf_cmd_ready = !act && !mark_valid;
  wire cmd_take = buf_cmd_valid && buf_cmd_ready;

  assign buf_enum_fin = (cand_issue && cand_symend) || sym_empty;
  assign buf_enum_fin_slot = sym_empty ? act_slot : cand_slot;
  assign buf_enum_fin_set = sym_empty ? act_set : cand_set;
  assign buf_enum_fin_setlast = sym_empty ? act_setlast : cand_setlast;
  assign buf_enum_fin_joblast = sym_empty ? act_joblast : cand_joblast;

  assign buf_rd_en = cand_issue && (cand_kind == KIND_RE);
  assign buf_rd_slot = cand_slot;
  assign buf_rd_sc = cand_sc;


  // Sequence the walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act        <= 1'b0;
      scan_end   <= 1'b0;
      next_valid <= 1'b0;
      cur_valid  <= 1'b0;
      mark_valid <= 1'b0;
      cand_valid <= 1'b0;
    end else if (srst) begin
      act        <= 1'b0;
      scan_end   <= 1'b0;
      next_valid <= 1'b0;
      cur_valid  <= 1'b0;
      mark_valid <= 1'b0;
      cand_valid <= 1'b0;
    end else begin
      // Accept a command
      if (cmd_take && buf_cmd_marker) begin
        mark_valid <= 1'b1;
      end else if (cmd_take) begin
        act      <= 1'b1;
        scan_end <= 1'b0;
      end

      // Scan one RB
      if (scan_go) begin
        scan_end <= scan_last;
        if (rb_mask != {SC_PER_RB{1'b0}}) begin
          next_valid <= 1'b1;
        end else if (next_take) begin
          next_valid <= 1'b0;
        end
      end else if (next_take) begin
        next_valid <= 1'b0;
      end

      // Load or empty the current RB
      if (next_take) begin
        cur_valid <= 1'b1;
      end else if (cur_step && rb_done) begin
        cur_valid <= 1'b0;
      end

      // Fill or empty the candidate
      if (cur_step || mark_go) begin
        cand_valid <= 1'b1;
      end else if (cand_issue || cand_kill) begin
        cand_valid <= 1'b0;
      end
      if (mark_go) begin
        mark_valid <= 1'b0;
      end

      // End the symbol, or abandon it on abort
      if ((cur_step && sym_end) || sym_empty) begin
        act <= 1'b0;
      end
      if (act && !act_live) begin
        act        <= 1'b0;
        next_valid <= 1'b0;
        cur_valid  <= 1'b0;
      end
    end
  end

  // Carry the walk data
  always @(posedge clk) begin
    if (cmd_take && buf_cmd_marker) begin
      mark_abort   <= buf_cmd_abort;
      mark_ctx     <= buf_cmd_ctx;
      mark_set     <= buf_cmd_set;
      mark_setlast <= buf_cmd_setlast;
    end
    if (cmd_take && !buf_cmd_marker) begin
      act_ctx     <= buf_cmd_ctx;
      act_sym     <= buf_cmd_sym;
      act_slot    <= buf_cmd_slot;
      act_set     <= buf_cmd_set;
      act_setlast <= buf_cmd_setlast;
      act_joblast <= buf_cmd_joblast;
      act_dmrs    <= buf_cmd_dmrs;
      act_exp0    <= buf_cmd_exp0;
      act_exp1    <= buf_cmd_exp1;
      scan_rb     <= {RFL_RB_W{1'b0}};
      scan_base   <= {RFL_SC_W{1'b0}};
    end else if (scan_go) begin
      scan_rb   <= scan_rb + 1'b1;
      scan_base <= scan_base + RB_STEP;
    end
    if (scan_go && rb_mask != {SC_PER_RB{1'b0}}) begin
      next_base <= scan_base;
      next_mask <= rb_mask;
    end
    if (next_take) begin
      cur_base <= next_base;
      cur_mask <= next_mask;
    end else if (cur_step) begin
      cur_mask <= cur_rest;
    end
    if (cur_step) begin
      cand_kind    <= KIND_RE;
      cand_abort   <= 1'b0;
      cand_symend  <= sym_end;
      cand_ctx     <= act_ctx;
      cand_sym     <= act_sym;
      cand_sc      <= cur_base + {{(RFL_SC_W - SC_IDX_W) {1'b0}}, pick};
      cand_slot    <= act_slot;
      cand_set     <= act_set;
      cand_setlast <= sym_end && act_setlast;
      cand_joblast <= sym_end && act_joblast;
      cand_exp0    <= act_exp0;
      cand_exp1    <= act_exp1;
    end else if (mark_go) begin
      cand_kind    <= KIND_END;
      cand_abort   <= mark_abort;
      cand_symend  <= 1'b0;
      cand_ctx     <= mark_ctx;
      cand_sym     <= {RFL_SYM_W{1'b0}};
      cand_sc      <= {RFL_SC_W{1'b0}};
      cand_set     <= mark_set;
      cand_setlast <= mark_setlast;
      cand_joblast <= 1'b0;
      cand_exp0    <= {RFL_EXP_W{1'b0}};
      cand_exp1    <= {RFL_EXP_W{1'b0}};
    end
  end

  // Tag the read, whose word arrives one cycle after the issue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
    end else if (srst) begin
      read_valid_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= cand_issue;
    end
  end

  always @(posedge clk) begin
    if (cand_issue) begin
      read_kind_s1    <= cand_kind;
      read_abort_s1   <= cand_abort;
      read_last_s1    <= cand_joblast;
      read_ctx_s1     <= cand_ctx;
      read_sym_s1     <= cand_sym;
      read_sc_s1      <= cand_sc;
      read_set_s1     <= cand_set;
      read_setlast_s1 <= cand_setlast;
      read_exp0_s1    <= cand_exp0;
      read_exp1_s1    <= cand_exp1;
      buf_rd_slot_s1  <= cand_slot;
    end
  end

  wire is_re_s1 = (read_kind_s1 == KIND_RE);
  wire [ITEM_W-1:0] item_s1 = {
    read_kind_s1,
    read_abort_s1,
    read_last_s1,
    read_ctx_s1,
    read_sym_s1,
    read_sc_s1,
    read_set_s1,
    read_setlast_s1,
    read_exp0_s1,
    read_exp1_s1,
    is_re_s1 ? buf_rd_y0_s1 : {RFL_CPLX_W{1'b0}},
    is_re_s1 ? buf_rd_y1_s1 : {RFL_CPLX_W{1'b0}}
  };

  // Queue items and register the stream
  wire queue_valid;
  wire [ITEM_W-1:0] queue_item;
  wire [ITEM_W-1:0] out_item;

  rfl_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(OUT_DEPTH),
      .AW   (OUT_AW)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .srst      (srst),
      .in_valid  (read_valid_s1),
      .in_ready  (push_ready),
      .in_data   (item_s1),
      .out_valid (queue_valid),
      .out_ready (out_ready),
      .out_data  (queue_item),
      .fifo_level(out_level)
  );

  rfl_skid #(
      .WIDTH(ITEM_W)
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .srst     (srst),
      .in_valid (queue_valid),
      .in_ready (out_ready),
      .in_data  (queue_item),
      .out_valid(buf_re_valid),
      .out_ready(che_re_ready),
      .out_data (out_item)
  );

  assign {buf_re_kind, buf_re_abort, buf_re_last, buf_re_ctx, buf_re_sym, buf_re_sc, buf_re_set,
          buf_re_set_last, buf_re_exp0, buf_re_exp1, buf_re_y0, buf_re_y1} = out_item;

endmodule
