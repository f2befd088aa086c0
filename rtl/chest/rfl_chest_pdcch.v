// PDCCH channel estimation

module rfl_chest_pdcch (
    clk,
    rst_n,
    srst,
    ctl_ctx_desc,
    ctl_ctx_valid,
    ctl_ctx_abort,
    ctl_job_start,
    ctl_job_ctx,
    buf_pdc_valid,
    pdc_buf_ready,
    buf_pdc_slot,
    buf_pdc_ctx,
    buf_pdc_sym,
    buf_pdc_cs,
    buf_pdc_exp0,
    buf_pdc_exp1,
    buf_pdc_final,
    pdc_buf_done,
    pdc_rb_req,
    pdc_rb_slot,
    pdc_rb_sc,
    buf_pdc_rb_gnt,
    buf_pdc_rb_rvalid,
    buf_pdc_rb_y0,
    buf_pdc_rb_y1,
    pdc_seq_req_valid,
    seq_req_ready,
    pdc_seq_req_cinit,
    pdc_seq_req_start,
    pdc_seq_req_words,
    seq_out_valid,
    pdc_seq_out_ready,
    seq_out_data,
    seq_out_last,
    che_cs_valid,
    cs_che_ready,
    che_cs_kind,
    che_cs_tag,
    che_cs_ctx,
    che_cs_exp,
    che_cs_sym,
    che_cs_sc,
    che_cs_y0,
    che_cs_y1,
    che_cs_h0,
    che_cs_h1,
    che_cs_nvar,
    che_cs_last,
    che_cs_abort,
    che_cs_final,
    pdc_none,
    pdc_none_ctx,
    pdc_cs_beats
);

  `include "rfl_defs.vh"

  localparam integer LS_CPLX_W = 26;
  localparam integer J_W = 4;
  localparam integer WORD_W = 5;
  localparam integer POS_W = 4;
  localparam integer SEQ_DEPTH = 27;
  localparam integer MULT_W = 9;
  localparam integer PROD_LOW_W = 14;
  localparam integer OUT_DEPTH = 8;
  localparam integer OUT_AW = 3;
  localparam integer Y_ITEM_W = 2 * RFL_CPLX_W + 1;
  localparam integer H_ITEM_W = 2 * RFL_CPLX_W;
  localparam integer RD_CNT_W = 3;
  localparam integer ST_W = 4;

  localparam [ST_W-1:0] ST_IDLE = 4'd0;
  localparam [ST_W-1:0] ST_CINIT = 4'd1;
  localparam [ST_W-1:0] ST_SEQ_REQ = 4'd2;
  localparam [ST_W-1:0] ST_SEQ_RX = 4'd3;
  localparam [ST_W-1:0] ST_PASS1 = 4'd4;
  localparam [ST_W-1:0] ST_NOISE = 4'd5;
  localparam [ST_W-1:0] ST_PASS2 = 4'd6;
  localparam [ST_W-1:0] ST_DRAIN = 4'd7;
  localparam [ST_W-1:0] ST_ABORT = 4'd8;
  localparam [ST_W-1:0] ST_CLOSE = 4'd9;
  localparam [ST_W-1:0] ST_END = 4'd10;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  input wire [RFL_NCTX-1:0] ctl_ctx_valid;
  input wire [RFL_NCTX-1:0] ctl_ctx_abort;
  input wire ctl_job_start;
  input wire [RFL_CTX_W-1:0] ctl_job_ctx;
  input wire buf_pdc_valid;
  output wire pdc_buf_ready;
  input wire [RFL_BSLOT_W-1:0] buf_pdc_slot;
  input wire [RFL_CTX_W-1:0] buf_pdc_ctx;
  input wire [RFL_SYM_W-1:0] buf_pdc_sym;
  input wire buf_pdc_cs;
  input wire [RFL_EXP_W-1:0] buf_pdc_exp0;
  input wire [RFL_EXP_W-1:0] buf_pdc_exp1;
  input wire buf_pdc_final;
  output reg pdc_buf_done;
  output wire pdc_rb_req;
  output wire [RFL_BSLOT_W-1:0] pdc_rb_slot;
  output wire [RFL_SC_W-1:0] pdc_rb_sc;
  input wire buf_pdc_rb_gnt;
  input wire buf_pdc_rb_rvalid;
  input wire [RFL_CPLX_W-1:0] buf_pdc_rb_y0;
  input wire [RFL_CPLX_W-1:0] buf_pdc_rb_y1;
  output wire pdc_seq_req_valid;
  input wire seq_req_ready;
  output wire [RFL_SEQ_CINIT_W-1:0] pdc_seq_req_cinit;
  output wire [RFL_SEQ_START_W-1:0] pdc_seq_req_start;
  output wire [RFL_SEQ_WORDS_W-1:0] pdc_seq_req_words;
  input wire seq_out_valid;
  output wire pdc_seq_out_ready;
  input wire [RFL_SEQ_WORD_W-1:0] seq_out_data;
  input wire seq_out_last;
  output wire che_cs_valid;
  input wire cs_che_ready;
  output wire [RFL_TUSER_KIND_W-1:0] che_cs_kind;
  output wire [RFL_TAG_W-1:0] che_cs_tag;
  output wire [RFL_CTX_W-1:0] che_cs_ctx;
  output wire [RFL_TUSER_EXP_W-1:0] che_cs_exp;
  output wire [RFL_SYM_W-1:0] che_cs_sym;
  output wire [RFL_SC_W-1:0] che_cs_sc;
  output wire [RFL_CPLX_W-1:0] che_cs_y0;
  output wire [RFL_CPLX_W-1:0] che_cs_y1;
  output wire [RFL_CPLX_W-1:0] che_cs_h0;
  output wire [RFL_CPLX_W-1:0] che_cs_h1;
  output wire [RFL_CS_NVAR_W-1:0] che_cs_nvar;
  output wire che_cs_last;
  output wire che_cs_abort;
  output wire che_cs_final;
  output reg pdc_none;
  output reg [RFL_CTX_W-1:0] pdc_none_ctx;
  output wire [RFL_NCTX*RFL_BEAT_CNT_W-1:0] pdc_cs_beats;

  reg [ST_W-1:0] state;

  // Job
  reg [RFL_BSLOT_W-1:0] job_slot;
  reg [RFL_CTX_W-1:0] job_ctx;
  reg [RFL_SYM_W-1:0] job_sym;
  reg job_cs;
  reg [RFL_EXP_W-1:0] job_bexp0;
  reg [RFL_EXP_W-1:0] job_bexp1;
  reg job_final;
  reg [RFL_TAG_W-1:0] job_tag;
  reg [RFL_RB_W-1:0] job_rb0;
  reg [RFL_RB_W-1:0] job_nrb;
  reg [RFL_PDC_BUNDLE_W-1:0] job_bundle;
  reg job_gran;
  reg [RFL_TUSER_EXP_W-1:0] job_exp0;

  // Accept a job when idle, from the second cycle after the hardware reset
  reg live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  assign pdc_buf_ready = live && (state == ST_IDLE) && !srst;
  wire job_take = buf_pdc_valid && pdc_buf_ready;

  wire [RFL_D_W-1:0] take_desc = ctl_ctx_desc[buf_pdc_ctx*RFL_D_W+:RFL_D_W];
  wire [RFL_EXP_W-1:0] take_bexp = (buf_pdc_exp0 > buf_pdc_exp1) ? buf_pdc_exp0 : buf_pdc_exp1;
  wire [RFL_PDC_NID_W-1:0] take_nid = buf_pdc_cs ? take_desc[RFL_D_CS1_NID_LSB+:RFL_PDC_NID_W] :
      take_desc[RFL_D_CS0_NID_LSB+:RFL_PDC_NID_W];
  wire [RFL_RB_W-1:0] take_rb0 = buf_pdc_cs ? take_desc[RFL_D_CS1_RB0_LSB+:RFL_RB_W] :
      take_desc[RFL_D_CS0_RB0_LSB+:RFL_RB_W];
  wire [RFL_SLOT_W-1:0] take_ns = take_desc[RFL_D_SLOT_LSB+:RFL_SLOT_W];
  wire [RFL_CRB_W:0] take_crb = {1'b0, take_desc[RFL_D_CRB0_LSB+:RFL_CRB_W]}
      + {{(RFL_CRB_W - RFL_RB_W + 1) {1'b0}}, take_rb0};
  wire [RFL_RB_W-1:0] take_nrb = buf_pdc_cs ? take_desc[RFL_D_CS1_NRB_LSB+:RFL_RB_W] :
      take_desc[RFL_D_CS0_NRB_LSB+:RFL_RB_W];
  wire [RFL_SEQ_WORDS_W-1:0] take_words = {2'b00, take_nrb[RFL_RB_W-1:2]}
      + {{(RFL_SEQ_WORDS_W - 1) {1'b0}}, |take_nrb[1:0]};

  // The job stops at an abort of its context
  wire job_abort = ctl_ctx_abort[job_ctx] || !ctl_ctx_valid[job_ctx];

  // c_init: the product (14 n_s + l + 1)(2 N_ID + 1) matters modulo 2^14
  // only, so it is formed by shift and add over the 9 bits of the first factor
  reg [MULT_W-1:0] mult_a;
  reg [PROD_LOW_W-1:0] mult_b;
  reg [PROD_LOW_W-1:0] mult_acc;
  reg [RFL_PDC_NID_W-1:0] seq_nid;
  reg [RFL_SEQ_START_W-1:0] seq_start;
  reg [RFL_SEQ_WORDS_W-1:0] seq_words;

  assign pdc_seq_req_valid = (state == ST_SEQ_REQ);
  assign pdc_seq_req_cinit = {mult_acc, seq_nid, 1'b0};
  assign pdc_seq_req_start = seq_start;
  assign pdc_seq_req_words = seq_words;
  assign pdc_seq_out_ready = (state == ST_SEQ_RX);

  // Sequence of the CORESET, two bits per pilot
  reg [RFL_SEQ_WORD_W-1:0] seq_mem[0:SEQ_DEPTH-1];
  reg [WORD_W-1:0] seq_widx;
  wire seq_take = seq_out_valid && pdc_seq_out_ready;

  always @(posedge clk) begin
    if (seq_take) begin
      seq_mem[seq_widx] <= seq_out_data;
    end
  end

  // Issue and return walks over the same read order
  reg walk_full;
  wire walk_load;
  wire iss_step;
  wire iss_valid;
  wire [RFL_SC_W-1:0] iss_sc;
  wire iss_pilot;
  wire ret_valid;
  wire ret_pilot;
  wire [J_W-1:0] ret_j;
  wire [1:0] ret_kp;
  wire ret_rb_first;
  wire ret_prev_ok;
  wire ret_next_ok;
  wire ret_last;
  wire [WORD_W-1:0] ret_word;
  wire [POS_W-1:0] ret_pos;

  /* verilator lint_off PINCONNECTEMPTY */
  rfl_chest_pdcch_walk u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .pdc_walk_load    (walk_load),
      .pdc_walk_full    (state == ST_NOISE),
      .pdc_walk_rb0     (job_rb0),
      .pdc_walk_nrb     (job_nrb),
      .pdc_walk_bundle  (job_bundle),
      .pdc_walk_gran    (job_gran),
      .pdc_walk_step    (iss_step),
      .pdc_walk_valid   (iss_valid),
      .pdc_walk_sc      (iss_sc),
      .pdc_walk_pilot   (iss_pilot),
      .pdc_walk_j       (),
      .pdc_walk_kp      (),
      .pdc_walk_rb_first(),
      .pdc_walk_prev_ok (),
      .pdc_walk_next_ok (),
      .pdc_walk_last    (),
      .pdc_walk_word    (),
      .pdc_walk_pos     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  rfl_chest_pdcch_walk u_return (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .pdc_walk_load    (walk_load),
      .pdc_walk_full    (state == ST_NOISE),
      .pdc_walk_rb0     (job_rb0),
      .pdc_walk_nrb     (job_nrb),
      .pdc_walk_bundle  (job_bundle),
      .pdc_walk_gran    (job_gran),
      .pdc_walk_step    (buf_pdc_rb_rvalid),
      .pdc_walk_valid   (ret_valid),
      .pdc_walk_sc      (),
      .pdc_walk_pilot   (ret_pilot),
      .pdc_walk_j       (ret_j),
      .pdc_walk_kp      (ret_kp),
      .pdc_walk_rb_first(ret_rb_first),
      .pdc_walk_prev_ok (ret_prev_ok),
      .pdc_walk_next_ok (ret_next_ok),
      .pdc_walk_last    (ret_last),
      .pdc_walk_word    (ret_word),
      .pdc_walk_pos     (ret_pos)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Reads of the slot. Pass 1 reads one pilot every second cycle for the
  // squarers. Pass 2 reads a data RE only with room for its item and never
  // in the cycle after another, because the interpolation takes each data
  // RE in two halves.
  wire reading = (state == ST_PASS1) || (state == ST_PASS2);
  reg rd_gap;
  reg [RD_CNT_W-1:0] rd_out;
  reg [OUT_AW:0] item_pend;
  wire [OUT_AW:0] out_level;
  wire [OUT_AW+1:0] item_room = {1'b0, item_pend} + {1'b0, out_level};
  wire credit = (item_room < OUT_DEPTH[OUT_AW+1:0]);

  assign pdc_rb_req = reading && iss_valid && !job_abort
      && (walk_full ? (iss_pilot || (credit && !rd_gap)) : !rd_gap);
  assign pdc_rb_slot = job_slot;
  assign pdc_rb_sc = iss_sc;
  assign iss_step = pdc_rb_req && buf_pdc_rb_gnt;

  wire [1:0] ret_seq = seq_mem[ret_word][{ret_pos, 1'b0}+:2];

  // Noise variance and the packet exponent
  wire [LS_CPLX_W-1:0] ls_l0;
  wire [LS_CPLX_W-1:0] ls_l1;
  wire ls_valid;
  wire ls_res_ok;
  wire nz_busy;
  wire nz_done;
  wire [RFL_TUSER_EXP_W-1:0] nz_exp;
  wire [RFL_EXP_W-1:0] nz_sexp;
  wire [RFL_CS_NVAR_W-1:0] nz_var;

  rfl_chest_pdcch_noise u_noise (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .pdc_nz_clear (job_take),
      .pdc_ls_valid (ls_valid),
      .pdc_ls_res_ok(ls_res_ok),
      .pdc_ls_l0    (ls_l0),
      .pdc_ls_l1    (ls_l1),
      .pdc_nz_go    (state == ST_NOISE && !nz_done),
      .pdc_nz_exp0  (job_exp0),
      .pdc_nz_busy  (nz_busy),
      .pdc_nz_done  (nz_done),
      .pdc_nz_exp   (nz_exp),
      .pdc_nz_sexp  (nz_sexp),
      .pdc_nz_var   (nz_var)
  );

  // Least squares and interpolation
  wire dp_flush = (state == ST_ABORT);
  wire y_valid;
  wire [RFL_CPLX_W-1:0] y_y0;
  wire [RFL_CPLX_W-1:0] y_y1;
  wire y_last;
  wire item_valid;
  wire [RFL_CPLX_W-1:0] item_h0;
  wire [RFL_CPLX_W-1:0] item_h1;
  wire dp_busy;

  rfl_chest_pdcch_dp u_dp (
      .clk               (clk),
      .rst_n             (rst_n),
      .srst              (srst),
      .pdc_dp_full       (walk_full),
      .pdc_dp_bexp0      (job_bexp0),
      .pdc_dp_bexp1      (job_bexp1),
      .pdc_dp_exp0       (job_exp0),
      .pdc_dp_exp        (nz_exp),
      .pdc_dp_sexp       (nz_sexp),
      .pdc_dp_flush      (dp_flush),
      .pdc_dp_in_valid   (buf_pdc_rb_rvalid && ret_valid && !dp_flush),
      .pdc_dp_in_y0      (buf_pdc_rb_y0),
      .pdc_dp_in_y1      (buf_pdc_rb_y1),
      .pdc_dp_in_pilot   (ret_pilot),
      .pdc_dp_in_j       (ret_j),
      .pdc_dp_in_kp      (ret_kp),
      .pdc_dp_in_rb_first(ret_rb_first),
      .pdc_dp_in_prev_ok (ret_prev_ok),
      .pdc_dp_in_next_ok (ret_next_ok),
      .pdc_dp_in_last    (ret_last),
      .pdc_dp_in_seq     (ret_seq),
      .pdc_ls_valid      (ls_valid),
      .pdc_ls_res_ok     (ls_res_ok),
      .pdc_ls_l0         (ls_l0),
      .pdc_ls_l1         (ls_l1),
      .pdc_y_valid       (y_valid),
      .pdc_y_y0          (y_y0),
      .pdc_y_y1          (y_y1),
      .pdc_y_last        (y_last),
      .pdc_item_valid    (item_valid),
      .pdc_item_h0       (item_h0),
      .pdc_item_h1       (item_h1),
      .pdc_dp_busy       (dp_busy)
  );

  // Items wait here for the control-stream stage, the rounded values of
  // each data RE in one queue from the moment they are read and its
  // estimate in another once it is formed. The credit of the reads keeps
  // both from filling, which the bound checker asserts.
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_y_in_ready;
  wire out_h_in_ready;
  wire out_y_valid;
  wire [OUT_AW:0] out_y_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire out_valid;
  wire [Y_ITEM_W-1:0] out_y;
  wire [H_ITEM_W-1:0] out_h;
  reg cs_pending;
  wire closing = (state == ST_CLOSE);
  wire dropping = (state == ST_ABORT) && !cs_pending;
  wire out_pop = out_valid && (dropping || (che_cs_valid && cs_che_ready && !closing));

  // An abort leaves values in the first queue whose estimates were never
  // formed, so that queue is cleared once the abort has gone quiet
  wire out_y_clear;

  rfl_fifo #(
      .WIDTH(Y_ITEM_W),
      .DEPTH(OUT_DEPTH),
      .AW   (OUT_AW)
  ) u_out_y (
      .clk       (clk),
      .rst_n     (rst_n),
      .srst      (srst || out_y_clear),
      .in_valid  (y_valid && !dp_flush),
      .in_ready  (out_y_in_ready),
      .in_data   ({y_last, y_y1, y_y0}),
      .out_valid (out_y_valid),
      .out_ready (out_pop),
      .out_data  (out_y),
      .fifo_level(out_y_level)
  );

  rfl_fifo #(
      .WIDTH(H_ITEM_W),
      .DEPTH(OUT_DEPTH),
      .AW   (OUT_AW)
  ) u_out_h (
      .clk       (clk),
      .rst_n     (rst_n),
      .srst      (srst),
      .in_valid  (item_valid && !dp_flush),
      .in_ready  (out_h_in_ready),
      .in_data   ({item_h1, item_h0}),
      .out_valid (out_valid),
      .out_ready (out_pop),
      .out_data  (out_h),
      .fifo_level(out_level)
  );

  // Subcarrier of the item at the head of the queue. Items leave in
  // subcarrier order, so the subcarrier is counted here rather than queued.
  reg [RFL_SC_W-1:0] out_sc;
  reg [J_W-1:0] out_j;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sc <= {RFL_SC_W{1'b0}};
      out_j  <= {J_W{1'b0}};
    end else if (srst) begin
      out_sc <= {RFL_SC_W{1'b0}};
      out_j  <= {J_W{1'b0}};
    end else if (job_take) begin
      out_sc <= {take_rb0, 3'b000} + {1'b0, take_rb0, 2'b00};
      out_j  <= {J_W{1'b0}};
    end else if (out_pop) begin
      // Step over the DMRS at 1, 5 and 9 of every RB
      if (out_j == 4'd11) begin
        out_sc <= out_sc + 1'b1;
        out_j  <= {J_W{1'b0}};
      end else if (out_j[1:0] == 2'b00) begin
        out_sc <= out_sc + 11'd2;
        out_j  <= out_j + 4'd2;
      end else begin
        out_sc <= out_sc + 1'b1;
        out_j  <= out_j + 1'b1;
      end
    end
  end

  // Control-stream item
  reg [RFL_NCTX-1:0] fin_pend;
  assign che_cs_valid = closing || (out_valid && ((state != ST_ABORT) || cs_pending));
  assign che_cs_kind = {1'b0, job_cs};
  assign che_cs_tag = job_tag;
  assign che_cs_ctx = job_ctx;
  assign che_cs_exp = closing ? {RFL_TUSER_EXP_W{1'b0}} : nz_exp;
  assign che_cs_sym = job_sym;
  assign che_cs_sc = closing ? {RFL_SC_W{1'b0}} : out_sc;
  assign che_cs_y0 = closing ? {RFL_CPLX_W{1'b0}} : out_y[0+:RFL_CPLX_W];
  assign che_cs_y1 = closing ? {RFL_CPLX_W{1'b0}} : out_y[RFL_CPLX_W+:RFL_CPLX_W];
  assign che_cs_h0 = closing ? {RFL_CPLX_W{1'b0}} : out_h[0+:RFL_CPLX_W];
  assign che_cs_h1 = closing ? {RFL_CPLX_W{1'b0}} : out_h[RFL_CPLX_W+:RFL_CPLX_W];
  assign che_cs_nvar = closing ? {RFL_CS_NVAR_W{1'b0}} : nz_var;
  assign che_cs_last = !closing && out_y[Y_ITEM_W-1];
  assign che_cs_abort = closing;
  assign che_cs_final = closing ? fin_pend[job_ctx] : job_final;

  wire cs_take = che_cs_valid && cs_che_ready;
  wire cs_take_re = cs_take && !closing;
  wire cs_closed = cs_take && (closing || che_cs_last);
  reg  pkt_open;
  reg  slot_done;

  // Sequence the job
  wire seq_done = seq_take && seq_out_last;
  wire reads_done = !iss_valid && (rd_out == {RD_CNT_W{1'b0}});
  wire abort_idle = (rd_out == {RD_CNT_W{1'b0}}) && !out_valid && !cs_pending;
  assign out_y_clear = (state == ST_ABORT) && abort_idle;
  assign walk_load = ((state == ST_SEQ_RX) && seq_done && !job_abort)
      || ((state == ST_NOISE) && nz_done && !job_abort);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      walk_full <= 1'b0;
      job_slot <= {RFL_BSLOT_W{1'b0}};
      job_ctx <= {RFL_CTX_W{1'b0}};
      job_sym <= {RFL_SYM_W{1'b0}};
      job_cs <= 1'b0;
      job_bexp0 <= {RFL_EXP_W{1'b0}};
      job_bexp1 <= {RFL_EXP_W{1'b0}};
      job_final <= 1'b0;
      job_tag <= {RFL_TAG_W{1'b0}};
      job_rb0 <= {RFL_RB_W{1'b0}};
      job_nrb <= {RFL_RB_W{1'b0}};
      job_bundle <= {RFL_PDC_BUNDLE_W{1'b0}};
      job_gran <= 1'b0;
      job_exp0 <= {RFL_TUSER_EXP_W{1'b0}};
      mult_a <= {MULT_W{1'b0}};
      mult_b <= {PROD_LOW_W{1'b0}};
      mult_acc <= {PROD_LOW_W{1'b0}};
      seq_nid <= {RFL_PDC_NID_W{1'b0}};
      seq_start <= {RFL_SEQ_START_W{1'b0}};
      seq_words <= {RFL_SEQ_WORDS_W{1'b0}};
      seq_widx <= {WORD_W{1'b0}};
      pdc_buf_done <= 1'b0;
      slot_done <= 1'b0;
    end else if (srst) begin
      state <= ST_IDLE;
      walk_full <= 1'b0;
      seq_widx <= {WORD_W{1'b0}};
      pdc_buf_done <= 1'b0;
      slot_done <= 1'b0;
    end else begin
      pdc_buf_done <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (job_take) begin
            job_slot <= buf_pdc_slot;
            job_ctx <= buf_pdc_ctx;
            job_sym <= buf_pdc_sym;
            job_cs <= buf_pdc_cs;
            job_bexp0 <= buf_pdc_exp0;
            job_bexp1 <= buf_pdc_exp1;
            job_final <= buf_pdc_final;
            job_tag <= take_desc[RFL_D_TAG_LSB+:RFL_TAG_W];
            job_rb0 <= take_rb0;
            job_nrb <= take_nrb;
            job_bundle <= buf_pdc_cs ? take_desc[RFL_D_CS1_BUNDLE_LSB+:RFL_PDC_BUNDLE_W] :
                take_desc[RFL_D_CS0_BUNDLE_LSB+:RFL_PDC_BUNDLE_W];
            job_gran <= buf_pdc_cs ? take_desc[RFL_D_CS1_GRAN_BIT] : take_desc[RFL_D_CS0_GRAN_BIT];
            job_exp0 <= {1'b0, take_bexp} + 1'b1;
            mult_a <= {take_ns, 4'b0000} - {2'b00, take_ns, 1'b0}
                + {{(MULT_W - RFL_SYM_W) {1'b0}}, buf_pdc_sym} + 1'b1;
            mult_b <= {take_nid[PROD_LOW_W-2:0], 1'b1};
            mult_acc <= {PROD_LOW_W{1'b0}};
            seq_nid <= take_nid;
            seq_start <= {2'b00, take_crb, 2'b00} + {3'b000, take_crb, 1'b0};
            seq_words <= take_words;
            seq_widx <= {WORD_W{1'b0}};
            walk_full <= 1'b0;
            slot_done <= 1'b0;
            state <= ST_CINIT;
          end
        end
        ST_CINIT: begin
          if (job_abort) begin
            state <= ST_ABORT;
          end else if (mult_a == {MULT_W{1'b0}}) begin
            state <= ST_SEQ_REQ;
          end else begin
            if (mult_a[0]) begin
              mult_acc <= mult_acc + mult_b;
            end
            mult_a <= mult_a >> 1;
            mult_b <= mult_b << 1;
          end
        end
        ST_SEQ_REQ: begin
          if (seq_req_ready) begin
            state <= ST_SEQ_RX;
          end
        end
        ST_SEQ_RX: begin
          if (seq_take) begin
            seq_widx <= seq_widx + 1'b1;
          end
          if (seq_done) begin
            state <= job_abort ? ST_ABORT : ST_PASS1;
          end
        end
        ST_PASS1: begin
          if (job_abort) begin
            state <= ST_ABORT;
          end else if (reads_done && !dp_busy && !nz_busy) begin
            state <= ST_NOISE;
          end
        end
        ST_NOISE: begin
          if (job_abort) begin
            state <= ST_ABORT;
          end else if (nz_done) begin
            walk_full <= 1'b1;
            state <= ST_PASS2;
          end
        end
        ST_PASS2: begin
          if (job_abort) begin
            state <= ST_ABORT;
          end else if (reads_done) begin
            pdc_buf_done <= 1'b1;
            slot_done <= 1'b1;
            state <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (job_abort) begin
            state <= ST_ABORT;
          end else if (!dp_busy && !out_valid && item_pend == {(OUT_AW + 1) {1'b0}}) begin
            state <= ST_END;
          end
        end
        ST_ABORT: begin
          if (abort_idle) begin
            state <= pkt_open ? ST_CLOSE : ST_END;
          end
        end
        ST_CLOSE: begin
          if (cs_take) begin
            state <= ST_END;
          end
        end
        default: begin
          if (!slot_done) begin
            pdc_buf_done <= 1'b1;
          end
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // Reads in flight and items on their way to the queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_gap <= 1'b0;
      rd_out <= {RD_CNT_W{1'b0}};
      item_pend <= {(OUT_AW + 1) {1'b0}};
      cs_pending <= 1'b0;
    end else if (srst) begin
      rd_gap <= 1'b0;
      rd_out <= {RD_CNT_W{1'b0}};
      item_pend <= {(OUT_AW + 1) {1'b0}};
      cs_pending <= 1'b0;
    end else begin
      rd_gap <= iss_step && !(walk_full && iss_pilot);
      rd_out <= rd_out + {{(RD_CNT_W - 1) {1'b0}}, iss_step}
          - {{(RD_CNT_W - 1) {1'b0}}, buf_pdc_rb_rvalid};
      if (state == ST_ABORT) begin
        item_pend <= {(OUT_AW + 1) {1'b0}};
      end else begin
        item_pend <= item_pend + {{OUT_AW{1'b0}}, iss_step && walk_full && !iss_pilot}
            - {{OUT_AW{1'b0}}, item_valid};
      end
      cs_pending <= che_cs_valid && !cs_che_ready;
    end
  end

  // Open packet, final packets, beat counts and ends without a final packet
  reg [RFL_BEAT_CNT_W-1:0] beats[0:RFL_NCTX-1];
  reg none_fire;
  reg [RFL_CTX_W-1:0] none_ctx;
  wire busy = (state != ST_IDLE);

  always @(*) begin : pick_none
    integer ctx;
    none_fire = 1'b0;
    none_ctx  = {RFL_CTX_W{1'b0}};
    for (ctx = RFL_NCTX - 1; ctx >= 0; ctx = ctx - 1) begin
      if (fin_pend[ctx] && ctl_ctx_abort[ctx] && !(busy && job_ctx == ctx[RFL_CTX_W-1:0])) begin
        none_fire = 1'b1;
        none_ctx  = ctx[RFL_CTX_W-1:0];
      end
    end
  end

  wire [RFL_D_W-1:0] start_desc = ctl_ctx_desc[ctl_job_ctx*RFL_D_W+:RFL_D_W];
  wire start_pdcch = start_desc[RFL_D_PDCCH0_BIT] || start_desc[RFL_D_PDCCH1_BIT];

  always @(posedge clk or negedge rst_n) begin : track_ctx
    integer ctx;
    if (!rst_n) begin
      fin_pend <= {RFL_NCTX{1'b0}};
      pkt_open <= 1'b0;
      pdc_none <= 1'b0;
      pdc_none_ctx <= {RFL_CTX_W{1'b0}};
      for (ctx = 0; ctx < RFL_NCTX; ctx = ctx + 1) begin
        beats[ctx] <= {RFL_BEAT_CNT_W{1'b0}};
      end
    end else if (srst) begin
      fin_pend <= {RFL_NCTX{1'b0}};
      pkt_open <= 1'b0;
      pdc_none <= 1'b0;
      for (ctx = 0; ctx < RFL_NCTX; ctx = ctx + 1) begin
        beats[ctx] <= {RFL_BEAT_CNT_W{1'b0}};
      end
    end else begin
      pdc_none <= none_fire;
      if (none_fire) begin
        pdc_none_ctx <= none_ctx;
      end
      if (job_take) begin
        pkt_open <= 1'b0;
      end else if (cs_take) begin
        pkt_open <= !cs_closed;
      end
      for (ctx = 0; ctx < RFL_NCTX; ctx = ctx + 1) begin
        if (cs_take && job_ctx == ctx[RFL_CTX_W-1:0]) begin
          beats[ctx] <= beats[ctx] + (cs_take_re ? 16'd2 : 16'd1);
          if (che_cs_final && cs_closed) begin
            fin_pend[ctx] <= 1'b0;
          end
        end
        if ((none_fire && none_ctx == ctx[RFL_CTX_W-1:0]) || !ctl_ctx_valid[ctx]) begin
          fin_pend[ctx] <= 1'b0;
        end
        if (ctl_job_start && ctl_job_ctx == ctx[RFL_CTX_W-1:0]) begin
          fin_pend[ctx] <= start_pdcch;
          beats[ctx] <= {RFL_BEAT_CNT_W{1'b0}};
        end
      end
    end
  end

  genvar gc;
  generate
    for (gc = 0; gc < RFL_NCTX; gc = gc + 1) begin : g_beats
      assign pdc_cs_beats[gc*RFL_BEAT_CNT_W+:RFL_BEAT_CNT_W] = beats[gc];
    end
  endgenerate

endmodule
