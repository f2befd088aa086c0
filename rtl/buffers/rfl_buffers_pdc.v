// PDCCH jobs from stored CORESET symbols

module rfl_buffers_pdc (
    clk,
    rst_n,
    srst,
    ctl_ctx_desc,
    ctl_ctx_valid,
    ctl_ctx_abort,
    ctl_job_start,
    ctl_job_ctx,
    buf_slot_state,
    buf_slot_ctx,
    buf_slot_sym,
    buf_slot_exp0,
    buf_slot_exp1,
    buf_pdc_live,
    buf_pdc_need,
    buf_pdc_take,
    buf_pdc_take_slot,
    buf_pdc_fin,
    buf_pdc_fin_slot,
    buf_pdc_valid,
    pdc_buf_ready,
    buf_pdc_slot,
    buf_pdc_ctx,
    buf_pdc_sym,
    buf_pdc_cs,
    buf_pdc_exp0,
    buf_pdc_exp1,
    buf_pdc_final,
    pdc_buf_done
);

  `include "rfl_defs.vh"

  localparam integer SLOT_STATE_W = 2;
  localparam [SLOT_STATE_W-1:0] SLOT_STORED = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  input wire [RFL_NCTX-1:0] ctl_ctx_valid;
  input wire [RFL_NCTX-1:0] ctl_ctx_abort;
  input wire ctl_job_start;
  input wire [RFL_CTX_W-1:0] ctl_job_ctx;
  input wire [RFL_NBSLOT*SLOT_STATE_W-1:0] buf_slot_state;
  input wire [RFL_NBSLOT*RFL_CTX_W-1:0] buf_slot_ctx;
  input wire [RFL_NBSLOT*RFL_SYM_W-1:0] buf_slot_sym;
  input wire [RFL_NBSLOT*RFL_EXP_W-1:0] buf_slot_exp0;
  input wire [RFL_NBSLOT*RFL_EXP_W-1:0] buf_slot_exp1;
  output wire [RFL_NCTX-1:0] buf_pdc_live;
  output wire [RFL_NCTX*RFL_NSYM-1:0] buf_pdc_need;
  output wire buf_pdc_take;
  output wire [RFL_BSLOT_W-1:0] buf_pdc_take_slot;
  output wire buf_pdc_fin;
  output wire [RFL_BSLOT_W-1:0] buf_pdc_fin_slot;
  output reg buf_pdc_valid;
  input wire pdc_buf_ready;
  output reg [RFL_BSLOT_W-1:0] buf_pdc_slot;
  output reg [RFL_CTX_W-1:0] buf_pdc_ctx;
  output reg [RFL_SYM_W-1:0] buf_pdc_sym;
  output reg buf_pdc_cs;
  output reg [RFL_EXP_W-1:0] buf_pdc_exp0;
  output reg [RFL_EXP_W-1:0] buf_pdc_exp1;
  output reg buf_pdc_final;
  input wire pdc_buf_done;

  // CORESET symbols still to be read, per context and CORESET
  reg [RFL_NSYM-1:0] pend0[0:RFL_NCTX-1];
  reg [RFL_NSYM-1:0] pend1[0:RFL_NCTX-1];
  reg [RFL_NSYM-1:0] sent0[0:RFL_NCTX-1];
  reg [RFL_NSYM-1:0] sent1[0:RFL_NCTX-1];
  reg [RFL_NCTX-1:0] act;
  reg first;

  // Outstanding job
  reg busy;
  reg [RFL_CTX_W-1:0] busy_ctx;
  reg [RFL_SYM_W-1:0] busy_sym;
  reg busy_cs;
  reg [RFL_BSLOT_W-1:0] busy_slot;

  // Decode the flags of a starting job
  wire [RFL_D_W-1:0] start_desc = ctl_ctx_desc[ctl_job_ctx*RFL_D_W+:RFL_D_W];
  wire [RFL_NSYM-1:0] start_cs0 = {RFL_NSYM{start_desc[RFL_D_PDCCH0_BIT]}}
      & start_desc[RFL_D_CS0_SYM_LSB+:RFL_NSYM];
  wire [RFL_NSYM-1:0] start_cs1 = {RFL_NSYM{start_desc[RFL_D_PDCCH1_BIT]}}
      & start_desc[RFL_D_CS1_SYM_LSB+:RFL_NSYM];

  genvar gc;
  generate
    for (gc = 0; gc < RFL_NCTX; gc = gc + 1) begin : g_ctx
      assign buf_pdc_live[gc] = act[gc] && ctl_ctx_valid[gc] && !ctl_ctx_abort[gc];
      assign buf_pdc_need[gc*RFL_NSYM+:RFL_NSYM] = pend0[gc] | pend1[gc];
    end
  endgenerate

  // Serve the older context while it has symbols left to send
  wire [RFL_NSYM-1:0] left0_first = pend0[first] & ~sent0[first];
  wire [RFL_NSYM-1:0] left1_first = pend1[first] & ~sent1[first];
  wire first_left = buf_pdc_live[first] && ((left0_first | left1_first) != {RFL_NSYM{1'b0}});
  wire [RFL_CTX_W-1:0] head = first_left ? first : ~first;
  wire head_live = buf_pdc_live[head];
  wire [RFL_NSYM-1:0] left0 = pend0[head] & ~sent0[head];
  wire [RFL_NSYM-1:0] left1 = pend1[head] & ~sent1[head];
  wire [RFL_NSYM-1:0] left = left0 | left1;

  // Pick the lowest symbol left, CORESET 0 first
  reg [RFL_SYM_W-1:0] next_sym;
  always @(*) begin : pick_symbol
    integer sym;
    next_sym = {RFL_SYM_W{1'b0}};
    for (sym = RFL_NSYM - 1; sym >= 0; sym = sym - 1) begin
      if (left[sym]) begin
        next_sym = sym[RFL_SYM_W-1:0];
      end
    end
  end
  wire [RFL_NSYM-1:0] next_bit = {{(RFL_NSYM - 1) {1'b0}}, 1'b1} << next_sym;
  wire next_cs = !(|(left0 & next_bit));
  wire [RFL_NSYM-1:0] rest = (left0 & ~(next_cs ? {RFL_NSYM{1'b0}} : next_bit))
      | (left1 & ~(next_cs ? next_bit : {RFL_NSYM{1'b0}}));

  // Find the stored slot of that symbol
  reg slot_ok;
  reg [RFL_BSLOT_W-1:0] slot_pick;
  always @(*) begin : find_slot
    integer entry;
    slot_ok   = 1'b0;
    slot_pick = {RFL_BSLOT_W{1'b0}};
    for (entry = 0; entry < RFL_NBSLOT; entry = entry + 1) begin
      if (buf_slot_state[entry*SLOT_STATE_W+:SLOT_STATE_W] == SLOT_STORED &&
          buf_slot_ctx[entry*RFL_CTX_W+:RFL_CTX_W] == head &&
          buf_slot_sym[entry*RFL_SYM_W+:RFL_SYM_W] == next_sym) begin
        slot_ok   = 1'b1;
        slot_pick = entry[RFL_BSLOT_W-1:0];
      end
    end
  end

  wire issue = head_live && (left != {RFL_NSYM{1'b0}}) && slot_ok && !busy && !buf_pdc_valid;

  assign buf_pdc_take = issue;
  assign buf_pdc_take_slot = slot_pick;
  assign buf_pdc_fin = pdc_buf_done && busy;
  assign buf_pdc_fin_slot = busy_slot;

  // Track the contexts
  always @(posedge clk or negedge rst_n) begin : track
    integer ctx;
    if (!rst_n) begin
      for (ctx = 0; ctx < RFL_NCTX; ctx = ctx + 1) begin
        pend0[ctx] <= {RFL_NSYM{1'b0}};
        pend1[ctx] <= {RFL_NSYM{1'b0}};
        sent0[ctx] <= {RFL_NSYM{1'b0}};
        sent1[ctx] <= {RFL_NSYM{1'b0}};
      end
      act   <= {RFL_NCTX{1'b0}};
      first <= 1'b0;
    end else if (srst) begin
      for (ctx = 0; ctx < RFL_NCTX; ctx = ctx + 1) begin
        pend0[ctx] <= {RFL_NSYM{1'b0}};
        pend1[ctx] <= {RFL_NSYM{1'b0}};
        sent0[ctx] <= {RFL_NSYM{1'b0}};
        sent1[ctx] <= {RFL_NSYM{1'b0}};
      end
      act   <= {RFL_NCTX{1'b0}};
      first <= 1'b0;
    end else begin
      for (ctx = 0; ctx < RFL_NCTX; ctx = ctx + 1) begin
        if (!ctl_ctx_valid[ctx]) begin
          act[ctx] <= 1'b0;
        end
        if (issue && head == ctx[RFL_CTX_W-1:0]) begin
          if (next_cs) begin
            sent1[ctx][next_sym] <= 1'b1;
          end else begin
            sent0[ctx][next_sym] <= 1'b1;
          end
        end
        if (pdc_buf_done && busy && busy_ctx == ctx[RFL_CTX_W-1:0]) begin
          if (busy_cs) begin
            pend1[ctx][busy_sym] <= 1'b0;
          end else begin
            pend0[ctx][busy_sym] <= 1'b0;
          end
        end
        if (ctl_job_start && ctl_job_ctx == ctx[RFL_CTX_W-1:0]) begin
          act[ctx]   <= (start_cs0 | start_cs1) != {RFL_NSYM{1'b0}};
          pend0[ctx] <= start_cs0;
          pend1[ctx] <= start_cs1;
          sent0[ctx] <= {RFL_NSYM{1'b0}};
          sent1[ctx] <= {RFL_NSYM{1'b0}};
        end
      end

      // The context that started last goes behind one with symbols left
      if (ctl_job_start) begin
        first <= first_left && (first != ctl_job_ctx) ? first : ctl_job_ctx;
      end else if (!first_left) begin
        first <= ~first;
      end
    end
  end

  // Offer one job at a time
  always @(posedge clk or negedge rst_n) begin : offer
    if (!rst_n) begin
      buf_pdc_valid <= 1'b0;
      buf_pdc_slot  <= {RFL_BSLOT_W{1'b0}};
      buf_pdc_ctx   <= {RFL_CTX_W{1'b0}};
      buf_pdc_sym   <= {RFL_SYM_W{1'b0}};
      buf_pdc_cs    <= 1'b0;
      buf_pdc_exp0  <= {RFL_EXP_W{1'b0}};
      buf_pdc_exp1  <= {RFL_EXP_W{1'b0}};
      buf_pdc_final <= 1'b0;
      busy          <= 1'b0;
      busy_ctx      <= {RFL_CTX_W{1'b0}};
      busy_sym      <= {RFL_SYM_W{1'b0}};
      busy_cs       <= 1'b0;
      busy_slot     <= {RFL_BSLOT_W{1'b0}};
    end else if (srst) begin
      buf_pdc_valid <= 1'b0;
      buf_pdc_final <= 1'b0;
      busy          <= 1'b0;
    end else begin
      if (issue) begin
        buf_pdc_valid <= 1'b1;
        buf_pdc_slot  <= slot_pick;
        buf_pdc_ctx   <= head;
        buf_pdc_sym   <= next_sym;
        buf_pdc_cs    <= next_cs;
        buf_pdc_exp0  <= buf_slot_exp0[slot_pick*RFL_EXP_W+:RFL_EXP_W];
        buf_pdc_exp1  <= buf_slot_exp1[slot_pick*RFL_EXP_W+:RFL_EXP_W];
        buf_pdc_final <= (rest == {RFL_NSYM{1'b0}});
        busy          <= 1'b1;
        busy_ctx      <= head;
        busy_sym      <= next_sym;
        busy_cs       <= next_cs;
        busy_slot     <= slot_pick;
      end else begin
        if (pdc_buf_ready) begin
          buf_pdc_valid <= 1'b0;
        end
        if (pdc_buf_done) begin
          busy <= 1'b0;
        end
      end
    end
  end

endmodule
