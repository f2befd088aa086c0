// Per-job symbol analysis

module rfl_buffers_analyzer (
    clk,
    rst_n,
    srst,
    ctl_ctx_desc,
    buf_ana_need,
    buf_ana_clear,
    buf_ana_done,
    buf_ana_use,
    buf_ana_dm,
    buf_ana_user,
    buf_ana_setlast,
    buf_ana_map
);

  `include "rfl_defs.vh"

  localparam integer NRECT = 5;
  localparam integer SC_PER_RB = 12;
  localparam integer CNT_W = 3;
  localparam [CNT_W-1:0] WAIT_MAX = 3'd3;
  localparam integer SYM_SPAN = 1 << RFL_SYM_W;
  localparam [RFL_SYM_W-1:0] SYM_LAST = RFL_NSYM[RFL_SYM_W-1:0] - 1'b1;
  localparam [RFL_RB_W-1:0] RB_LAST = RFL_RB_MAX[RFL_RB_W-1:0] - 1'b1;

  localparam integer FSM_W = 2;
  localparam [FSM_W-1:0] FSM_IDLE = 2'd0;
  localparam [FSM_W-1:0] FSM_SCAN = 2'd1;
  localparam [FSM_W-1:0] FSM_SYM = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  input wire [RFL_NCTX-1:0] buf_ana_need;
  input wire [RFL_NCTX-1:0] buf_ana_clear;
  output reg [RFL_NCTX-1:0] buf_ana_done;
  output wire [RFL_NCTX*RFL_NSYM-1:0] buf_ana_use;
  output wire [RFL_NCTX*RFL_NSYM-1:0] buf_ana_dm;
  output wire [RFL_NCTX*RFL_NSYM-1:0] buf_ana_user;
  output wire [RFL_NCTX*RFL_NSYM-1:0] buf_ana_setlast;
  output wire [RFL_NCTX*RFL_NSYM*RFL_SYM_W-1:0] buf_ana_map;

  reg [FSM_W-1:0] fsm;
  reg [RFL_CTX_W-1:0] ana_ctx;
  reg [RFL_RB_W-1:0] ana_rb;
  reg [RFL_SYM_W-1:0] ana_sym;
  reg [RFL_NSYM-1:0] sym_has_rb;
  reg [CNT_W-1:0] wait_cnt;
  reg trail_valid;
  reg [RFL_SYM_W-1:0] trail_dmrs;

  // Select the descriptor under analysis
  wire [RFL_D_W-1:0] desc = ctl_ctx_desc[ana_ctx*RFL_D_W+:RFL_D_W];
  wire [RFL_NSYM-1:0] pd_syms = desc[RFL_D_PDSYM_LSB+:RFL_NSYM];
  wire [RFL_NSYM-1:0] dm_syms = desc[RFL_D_DMSYM_LSB+:RFL_NSYM];
  wire pd_valid = desc[RFL_D_PDSCH_BIT] && (dm_syms != {RFL_NSYM{1'b0}});

  // Classify the current RB
  wire rb_alloc;
  wire [NRECT-1:0] rb_hit;
  wire [NRECT*RFL_NSYM-1:0] rect_sym;
  wire [SC_PER_RB-1:0] dmrs_keep;

  rfl_buffers_rb u_rb (
      .rb_desc     (desc),
      .rb_idx      (ana_rb),
      .rb_alloc    (rb_alloc),
      .rb_hit      (rb_hit),
      .rb_rect_sym (rect_sym),
      .rb_dmrs_keep(dmrs_keep)
  );

  // Mark the symbols in which this RB carries data
  reg [RFL_NSYM-1:0] rb_data;
  always @(*) begin : rb_symbols
    integer sym;
    integer rect;
    for (sym = 0; sym < RFL_NSYM; sym = sym + 1) begin
      rb_data[sym] = rb_alloc;
      for (rect = 0; rect < NRECT; rect = rect + 1) begin
        if (rb_hit[rect] && rect_sym[rect*RFL_NSYM+sym]) begin
          rb_data[sym] = 1'b0;
        end
      end
    end
  end

  // Find the neighbouring DMRS symbols
  reg prev_ok;
  reg next_ok;
  reg [RFL_SYM_W-1:0] prev_dmrs;
  reg [RFL_SYM_W-1:0] next_dmrs;
  always @(*) begin : neighbours
    integer sym;
    prev_ok   = 1'b0;
    prev_dmrs = {RFL_SYM_W{1'b0}};
    next_ok   = 1'b0;
    next_dmrs = {RFL_SYM_W{1'b0}};
    for (sym = 0; sym < RFL_NSYM; sym = sym + 1) begin
      if (dm_syms[sym] && sym <= ana_sym) begin
        prev_ok   = 1'b1;
        prev_dmrs = sym[RFL_SYM_W-1:0];
      end
    end
    for (sym = RFL_NSYM - 1; sym >= 0; sym = sym - 1) begin
      if (dm_syms[sym] && sym > ana_sym) begin
        next_ok   = 1'b1;
        next_dmrs = sym[RFL_SYM_W-1:0];
      end
    end
  end

  // Choose the nearest DMRS
  wire [SYM_SPAN-1:0] pd_span = {{(SYM_SPAN - RFL_NSYM) {1'b0}}, pd_syms};
  wire [SYM_SPAN-1:0] dm_span = {{(SYM_SPAN - RFL_NSYM) {1'b0}}, dm_syms};
  wire [SYM_SPAN-1:0] rb_span = {{(SYM_SPAN - RFL_NSYM) {1'b0}}, sym_has_rb};
  wire is_pd = pd_span[ana_sym];
  wire is_dm = dm_span[ana_sym];
  wire [CNT_W-1:0] run_cnt = (wait_cnt == WAIT_MAX + 1'b1) ? wait_cnt : wait_cnt + {2'b00, is_pd};
  wire [RFL_SYM_W-1:0] gap_next = next_dmrs - ana_sym;
  wire [RFL_SYM_W-1:0] gap_prev = ana_sym - prev_dmrs;
  wire take_next = (gap_next < gap_prev) && (run_cnt <= WAIT_MAX);
  wire [RFL_SYM_W-1:0] pick = is_dm ? ana_sym : !prev_ok ? next_dmrs :
      !next_ok ? prev_dmrs : take_next ? next_dmrs : prev_dmrs;
  wire sym_used = pd_valid && is_pd && rb_span[ana_sym] &&
      (!is_dm || (dmrs_keep != {SC_PER_RB{1'b0}}));
  wire sym_setlast = !trail_valid || (trail_dmrs != pick);

  // Pick a context that waits for analysis
  wire [RFL_NCTX-1:0] waiting = buf_ana_need & ~buf_ana_done & ~buf_ana_clear;
  wire cancel = buf_ana_clear[ana_ctx] || !buf_ana_need[ana_ctx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsm          <= FSM_IDLE;
      ana_ctx      <= {RFL_CTX_W{1'b0}};
      ana_rb       <= {RFL_RB_W{1'b0}};
      ana_sym      <= {RFL_SYM_W{1'b0}};
      sym_has_rb   <= {RFL_NSYM{1'b0}};
      wait_cnt     <= {CNT_W{1'b0}};
      trail_valid  <= 1'b0;
      trail_dmrs   <= {RFL_SYM_W{1'b0}};
      buf_ana_done <= {RFL_NCTX{1'b0}};
    end else if (srst) begin
      fsm          <= FSM_IDLE;
      ana_ctx      <= {RFL_CTX_W{1'b0}};
      ana_rb       <= {RFL_RB_W{1'b0}};
      ana_sym      <= {RFL_SYM_W{1'b0}};
      sym_has_rb   <= {RFL_NSYM{1'b0}};
      wait_cnt     <= {CNT_W{1'b0}};
      trail_valid  <= 1'b0;
      trail_dmrs   <= {RFL_SYM_W{1'b0}};
      buf_ana_done <= {RFL_NCTX{1'b0}};
    end else begin
      buf_ana_done <= buf_ana_done & buf_ana_need & ~buf_ana_clear;
      case (fsm)
        FSM_IDLE: begin
          if (waiting != {RFL_NCTX{1'b0}}) begin
            fsm        <= FSM_SCAN;
            ana_ctx    <= !waiting[0];
            ana_rb     <= {RFL_RB_W{1'b0}};
            sym_has_rb <= {RFL_NSYM{1'b0}};
          end
        end
        FSM_SCAN: begin
          sym_has_rb <= sym_has_rb | rb_data;
          ana_rb     <= ana_rb + 1'b1;
          if (cancel) begin
            fsm <= FSM_IDLE;
          end else if (ana_rb == RB_LAST) begin
            fsm         <= FSM_SYM;
            ana_sym     <= SYM_LAST;
            wait_cnt    <= {CNT_W{1'b0}};
            trail_valid <= 1'b0;
          end
        end
        FSM_SYM: begin
          ana_sym <= ana_sym - 1'b1;
          if (is_dm) begin
            wait_cnt <= {2'b00, is_pd};
          end else begin
            wait_cnt <= run_cnt;
          end
          if (sym_used) begin
            trail_valid <= 1'b1;
            trail_dmrs  <= pick;
          end
          if (cancel) begin
            fsm <= FSM_IDLE;
          end else if (ana_sym == {RFL_SYM_W{1'b0}}) begin
            fsm                   <= FSM_IDLE;
            buf_ana_done[ana_ctx] <= 1'b1;
          end
        end
        default: fsm <= FSM_IDLE;
      endcase
    end
  end

  // Write results while the context's done flag is low
  reg [RFL_NSYM-1:0] res_use[0:RFL_NCTX-1];
  reg [RFL_NSYM-1:0] res_dm[0:RFL_NCTX-1];
  reg [RFL_NSYM-1:0] res_user[0:RFL_NCTX-1];
  reg [RFL_NSYM-1:0] res_setlast[0:RFL_NCTX-1];
  reg [RFL_SYM_W-1:0] res_map[0:RFL_NCTX*SYM_SPAN-1];

  always @(posedge clk or negedge rst_n) begin : results
    integer ctx;
    if (!rst_n) begin
      for (ctx = 0; ctx < RFL_NCTX; ctx = ctx + 1) begin
        res_use[ctx]     <= {RFL_NSYM{1'b0}};
        res_dm[ctx]      <= {RFL_NSYM{1'b0}};
        res_user[ctx]    <= {RFL_NSYM{1'b0}};
        res_setlast[ctx] <= {RFL_NSYM{1'b0}};
      end
    end else if (srst) begin
      for (ctx = 0; ctx < RFL_NCTX; ctx = ctx + 1) begin
        res_use[ctx]     <= {RFL_NSYM{1'b0}};
        res_dm[ctx]      <= {RFL_NSYM{1'b0}};
        res_user[ctx]    <= {RFL_NSYM{1'b0}};
        res_setlast[ctx] <= {RFL_NSYM{1'b0}};
      end
    end else begin
      if (fsm == FSM_SCAN && ana_rb == RB_LAST) begin
        res_user[ana_ctx] <= {RFL_NSYM{1'b0}};
        res_dm[ana_ctx]   <= pd_valid ? dm_syms : {RFL_NSYM{1'b0}};
      end
      if (fsm == FSM_SYM) begin
        res_use[ana_ctx][ana_sym]     <= sym_used;
        res_setlast[ana_ctx][ana_sym] <= sym_used && sym_setlast;
        if (sym_used) begin
          res_user[ana_ctx][pick] <= 1'b1;
        end
      end
    end
  end

  // Keep the map without reset, since it is read only where the use flag is set
  always @(posedge clk) begin
    if (fsm == FSM_SYM) begin
      res_map[{ana_ctx, ana_sym}] <= pick;
    end
  end

  // Flatten the results
  genvar entry;
  genvar place;
  generate
    for (entry = 0; entry < RFL_NCTX; entry = entry + 1) begin : g_ctx
      assign buf_ana_use[entry*RFL_NSYM+:RFL_NSYM] = res_use[entry];
      assign buf_ana_dm[entry*RFL_NSYM+:RFL_NSYM] = res_dm[entry];
      assign buf_ana_user[entry*RFL_NSYM+:RFL_NSYM] = res_user[entry];
      assign buf_ana_setlast[entry*RFL_NSYM+:RFL_NSYM] = res_setlast[entry];
      for (place = 0; place < RFL_NSYM; place = place + 1) begin : g_sym
        assign buf_ana_map[(entry*RFL_NSYM+place)*RFL_SYM_W+:RFL_SYM_W] = res_map[entry*SYM_SPAN+place];
      end
    end
  endgenerate

endmodule
