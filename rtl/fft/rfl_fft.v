// FFT unit

module rfl_fft (
    clk,
    rst_n,
    srst,
    sym_win_valid,
    sym_win_a0,
    sym_win_a1,
    sym_win_idx,
    sym_win_first,
    sym_win_last,
    sym_win_sym,
    sym_win_slot,
    sym_win_ctx,
    sym_win_mu,
    ctl_ctx_desc,
    ctl_ctx_abort,
    fft_slot_req,
    fft_slot_ctx,
    fft_slot_sym,
    buf_slot_ready,
    buf_slot_id,
    fft_wr_valid,
    fft_wr_slot,
    fft_wr_ant,
    fft_wr_sc,
    fft_wr_data,
    fft_sym_done,
    fft_done_slot,
    fft_done_exp0,
    fft_done_exp1,
    fft_drop,
    fft_drop_ctx
);

  `include "rfl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire srst;
  // Window samples
  input wire sym_win_valid;
  input wire [RFL_CPLX_W-1:0] sym_win_a0;
  input wire [RFL_CPLX_W-1:0] sym_win_a1;
  input wire [RFL_FFT_AW-1:0] sym_win_idx;
  input wire sym_win_first;
  input wire sym_win_last;
  input wire [RFL_SYM_W-1:0] sym_win_sym;
  input wire [RFL_SLOT_W-1:0] sym_win_slot;
  input wire [RFL_CTX_W-1:0] sym_win_ctx;
  input wire sym_win_mu;
  // Job contexts
  input wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  input wire [RFL_NCTX-1:0] ctl_ctx_abort;
  // RE buffer slot
  output reg fft_slot_req;
  output reg [RFL_CTX_W-1:0] fft_slot_ctx;
  output reg [RFL_SYM_W-1:0] fft_slot_sym;
  input wire buf_slot_ready;
  input wire [RFL_BSLOT_W-1:0] buf_slot_id;
  // RE buffer writes
  output wire fft_wr_valid;
  output wire [RFL_BSLOT_W-1:0] fft_wr_slot;
  output wire fft_wr_ant;
  output wire [RFL_SC_W-1:0] fft_wr_sc;
  output wire [RFL_CPLX_W-1:0] fft_wr_data;
  // Symbol done and drop
  output reg fft_sym_done;
  output reg [RFL_BSLOT_W-1:0] fft_done_slot;
  output reg [RFL_EXP_W-1:0] fft_done_exp0;
  output reg [RFL_EXP_W-1:0] fft_done_exp1;
  output reg fft_drop;
  output reg [RFL_CTX_W-1:0] fft_drop_ctx;

  localparam integer FFT_PAIRS = 2;
  localparam integer FFT_MEMS = 4;
  localparam integer FFT_MEM_W = 2;
  localparam integer FFT_AW = RFL_FFT_AW;
  localparam integer FFT_PEAK_W = RFL_IQ_W - 1;
  localparam integer FFT_XEXP_W = 6;
  localparam integer FFT_SHIFT_W = 4;
  localparam integer FFT_LOG2_W = 4;
  localparam [FFT_LOG2_W-1:0] FFT_LOG2_15K = 4'd11;
  localparam [FFT_LOG2_W-1:0] FFT_LOG2_30K = 4'd10;
  localparam [FFT_SHIFT_W-1:0] FFT_SHIFT_MAX = 4'd15;

  // Descriptor fields of a context
  function [RFL_SLOT_W-1:0] desc_slot;
    input [RFL_CTX_W-1:0] ctx;
    begin
      desc_slot = ctl_ctx_desc[ctx*RFL_D_W+RFL_D_SLOT_LSB+:RFL_SLOT_W];
    end
  endfunction

  function [RFL_RB_W-1:0] desc_nrb;
    input [RFL_CTX_W-1:0] ctx;
    begin
      desc_nrb = ctl_ctx_desc[ctx*RFL_D_W+RFL_D_NRB_LSB+:RFL_RB_W];
    end
  endfunction

  // Ones' complement magnitude of both parts
  function [FFT_PEAK_W-1:0] word_mag;
    input [RFL_CPLX_W-1:0] word;
    begin
      word_mag = (word[FFT_PEAK_W-1:0] ^ {FFT_PEAK_W{word[RFL_IQ_W-1]}}) |
          (word[RFL_IQ_W+FFT_PEAK_W-1:RFL_IQ_W] ^ {FFT_PEAK_W{word[RFL_CPLX_W-1]}});
    end
  endfunction

  // Register window samples

  reg                  win_valid_s1;
  reg                  win_first_s1;
  reg                  win_last_s1;
  reg [    FFT_AW-1:0] win_idx_s1;
  reg [RFL_CPLX_W-1:0] win_a0_s1;
  reg [RFL_CPLX_W-1:0] win_a1_s1;
  reg [ RFL_SYM_W-1:0] win_sym_s1;
  reg [RFL_SLOT_W-1:0] win_slot_s1;
  reg [ RFL_CTX_W-1:0] win_ctx_s1;
  reg                  win_mu_s1;
  reg                  win_valid_s2;
  reg                  win_last_s2;
  reg [    FFT_AW-1:0] win_idx_s2;
  reg [RFL_CPLX_W-1:0] win_a0_s2;
  reg [RFL_CPLX_W-1:0] win_a1_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_s1 <= 1'b0;
      win_valid_s2 <= 1'b0;
    end else if (srst) begin
      win_valid_s1 <= 1'b0;
      win_valid_s2 <= 1'b0;
    end else begin
      win_valid_s1 <= sym_win_valid;
      win_valid_s2 <= win_valid_s1;
    end
  end

  always @(posedge clk) begin
    win_first_s1 <= sym_win_first;
    win_last_s1  <= sym_win_last;
    win_idx_s1   <= sym_win_idx;
    win_a0_s1    <= sym_win_a0;
    win_a1_s1    <= sym_win_a1;
    win_sym_s1   <= sym_win_sym;
    win_slot_s1  <= sym_win_slot;
    win_ctx_s1   <= sym_win_ctx;
    win_mu_s1    <= sym_win_mu;
    win_last_s2  <= win_last_s1;
    win_idx_s2   <= win_idx_s1;
    win_a0_s2    <= win_a0_s1;
    win_a1_s2    <= win_a1_s1;
  end

  // Keep one symbol record per memory pair

  wire [FFT_PAIRS-1:0] rec_busy;
  wire [FFT_PAIRS-1:0] rec_coll;
  wire [FFT_PAIRS-1:0] rec_xf0;
  wire [FFT_PAIRS-1:0] rec_xf1;
  wire [FFT_PAIRS-1:0] rec_slot;
  wire [FFT_PAIRS-1:0] rec_ro0;
  reg last_pair;

  reg [RFL_CTX_W-1:0] rec_ctx[0:FFT_PAIRS-1];
  reg [RFL_SYM_W-1:0] rec_sym[0:FFT_PAIRS-1];
  reg [RFL_SLOT_W-1:0] rec_wslot[0:FFT_PAIRS-1];
  reg rec_mu[0:FFT_PAIRS-1];
  reg [RFL_RB_W-1:0] rec_nrb[0:FFT_PAIRS-1];
  reg [RFL_BSLOT_W-1:0] rec_slot_id[0:FFT_PAIRS-1];
  reg [FFT_XEXP_W-1:0] rec_exp[0:FFT_MEMS-1];
  reg [FFT_PEAK_W-1:0] coll_peak[0:FFT_MEMS-1];

  reg slot_req_pair;

  // Transform sequencer and readout status
  wire seq_req_ready;
  wire seq_done;
  wire [FFT_XEXP_W-1:0] seq_done_exp;
  wire [FFT_MEM_W-1:0] seq_mem;
  wire ro_busy;
  wire ro_done;
  wire [FFT_MEM_W-1:0] ro_rd_mem;
  wire seq_pair = seq_mem[1];
  wire ro_pair = ro_rd_mem[1];
  wire ro_ant = ro_rd_mem[0];

  // Take the pair not collected last as the older one
  wire old_pair = rec_busy[~last_pair] ? ~last_pair : last_pair;
  wire young_pair = ~old_pair;

  // Take the slot
  wire grant_any = fft_slot_req && buf_slot_ready;
  wire [FFT_PAIRS-1:0] grant = {grant_any && slot_req_pair, grant_any && !slot_req_pair};

  // Discard an aborted or stale symbol that holds no slot
  wire [FFT_PAIRS-1:0] rec_stale;
  wire [FFT_PAIRS-1:0] rec_kill;

  genvar gp;
  generate
    for (gp = 0; gp < FFT_PAIRS; gp = gp + 1) begin : g_kill
      wire [RFL_SLOT_W-1:0] owner_slot = desc_slot(rec_ctx[gp]);

      assign rec_stale[gp] = ctl_ctx_abort[rec_ctx[gp]] || (owner_slot != rec_wslot[gp]);
      assign rec_kill[gp]  = rec_busy[gp] && !rec_slot[gp] && !grant[gp] && rec_stale[gp];
    end
  endgenerate

  // Free the pair when antenna 1 is read out
  wire [FFT_PAIRS-1:0] rec_finish = {ro_done && ro_ant && ro_pair, ro_done && ro_ant && !ro_pair};

  // Window start: pick the memory pair, discard, or drop
  //
  // A free pair is taken first, so a pair freed by a discard is reused
  // before a held symbol is dropped. A held symbol that already has its slot
  // keeps its memories, and the new window is dropped instead.
  wire win_start = win_valid_s1 && win_first_s1;
  wire win_ok = !ctl_ctx_abort[win_ctx_s1] && (desc_slot(win_ctx_s1) == win_slot_s1);
  wire coll_tgt = (rec_busy[~last_pair] && !rec_busy[last_pair]) ? last_pair : ~last_pair;
  wire tgt_locked = rec_busy[coll_tgt] && (rec_slot[coll_tgt] || grant[coll_tgt]) &&
      !rec_finish[coll_tgt];
  wire coll_start = win_start && win_ok && !tgt_locked;
  wire drop_new = win_start && win_ok && tgt_locked;
  wire drop_old = coll_start && rec_busy[coll_tgt] && !rec_kill[coll_tgt] && !rec_finish[coll_tgt];
  wire [FFT_PAIRS-1:0] rec_replace = {coll_start && coll_tgt, coll_start && !coll_tgt};

  // Collect into the pair started last
  wire coll_wr = win_valid_s2 && rec_coll[last_pair];
  wire coll_end = coll_wr && win_last_s2;

  // Request transforms, older symbol first
  wire [FFT_PAIRS-1:0] xf_cand;

  generate
    for (gp = 0; gp < FFT_PAIRS; gp = gp + 1) begin : g_cand
      assign xf_cand[gp] = rec_busy[gp] && !rec_coll[gp] && !(rec_xf0[gp] && rec_xf1[gp]) &&
          !rec_kill[gp] && !rec_replace[gp];
    end
  endgenerate

  wire xf_pair = xf_cand[old_pair] ? old_pair : young_pair;
  wire xf_req = xf_cand[xf_pair];
  wire [FFT_MEM_W-1:0] xf_mem = {xf_pair, rec_xf0[xf_pair]};
  wire [FFT_LOG2_W-1:0] xf_log2n = rec_mu[xf_pair] ? FFT_LOG2_30K : FFT_LOG2_15K;
  wire seq_running = !seq_req_ready && !seq_done;
  wire seq_abort = seq_running && (rec_kill[seq_pair] || rec_replace[seq_pair]);

  // Request a slot for the oldest symbol without one, once antenna 0 is done
  wire req_pair = (rec_busy[old_pair] && !rec_slot[old_pair]) ? old_pair : young_pair;
  wire req_want = rec_busy[req_pair] && !rec_slot[req_pair] && rec_xf0[req_pair] &&
      !rec_kill[req_pair] && !rec_replace[req_pair] && !grant_any;

  // Read out the oldest symbol, antenna 0 then 1
  wire ro_can0 = rec_busy[old_pair] && rec_slot[old_pair] && !rec_ro0[old_pair];
  wire ro_can1 = rec_busy[old_pair] && rec_slot[old_pair] && rec_ro0[old_pair] && rec_xf1[old_pair];
  wire ro_start = !ro_busy && (ro_can0 || ro_can1);
  wire [FFT_MEM_W-1:0] ro_start_mem = {old_pair, rec_ro0[old_pair]};
  wire [FFT_XEXP_W-1:0] ro_exp = rec_exp[ro_start_mem];
  wire [FFT_XEXP_W-1:0] ro_exp_neg = ~ro_exp + 1'b1;
  wire [FFT_SHIFT_W-1:0] ro_shift = !ro_exp[FFT_XEXP_W-1] ? {FFT_SHIFT_W{1'b0}} :
      (ro_exp_neg[FFT_XEXP_W-1:FFT_SHIFT_W] != 0) ? FFT_SHIFT_MAX : ro_exp_neg[FFT_SHIFT_W-1:0];

  // Report the exponent, never below zero since the readout folds it in
  function [RFL_EXP_W-1:0] out_exp;
    input [FFT_XEXP_W-1:0] value;
    begin
      out_exp = value[FFT_XEXP_W-1] ? {RFL_EXP_W{1'b0}} : value[RFL_EXP_W-1:0];
    end
  endfunction

  // Update the record state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pair <= 1'b0;
    end else if (srst) begin
      last_pair <= 1'b0;
    end else if (coll_start) begin
      last_pair <= coll_tgt;
    end
  end

  generate
    for (gp = 0; gp < FFT_PAIRS; gp = gp + 1) begin : g_rec
      reg  busy_q;
      reg  coll_q;
      reg  xf0_q;
      reg  xf1_q;
      reg  slot_q;
      reg  ro0_q;
      wire here_coll_end = coll_end && (last_pair == gp);
      wire here_xf_done = seq_done && (seq_pair == gp);
      wire here_ro_done = ro_done && (ro_pair == gp) && !ro_ant;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_q <= 1'b0;
          coll_q <= 1'b0;
          xf0_q  <= 1'b0;
          xf1_q  <= 1'b0;
          slot_q <= 1'b0;
          ro0_q  <= 1'b0;
        end else if (srst) begin
          busy_q <= 1'b0;
          coll_q <= 1'b0;
          xf0_q  <= 1'b0;
          xf1_q  <= 1'b0;
          slot_q <= 1'b0;
          ro0_q  <= 1'b0;
        end else if (rec_replace[gp]) begin
          busy_q <= 1'b1;
          coll_q <= 1'b1;
          xf0_q  <= 1'b0;
          xf1_q  <= 1'b0;
          slot_q <= 1'b0;
          ro0_q  <= 1'b0;
        end else if (rec_kill[gp] || rec_finish[gp]) begin
          busy_q <= 1'b0;
          coll_q <= 1'b0;
        end else begin
          if (here_coll_end) begin
            coll_q <= 1'b0;
          end
          if (here_xf_done && !seq_mem[0]) begin
            xf0_q <= 1'b1;
          end
          if (here_xf_done && seq_mem[0]) begin
            xf1_q <= 1'b1;
          end
          if (grant[gp]) begin
            slot_q <= 1'b1;
          end
          if (here_ro_done) begin
            ro0_q <= 1'b1;
          end
        end
      end

      assign rec_busy[gp] = busy_q;
      assign rec_coll[gp] = coll_q;
      assign rec_xf0[gp]  = xf0_q;
      assign rec_xf1[gp]  = xf1_q;
      assign rec_slot[gp] = slot_q;
      assign rec_ro0[gp]  = ro0_q;
    end
  endgenerate

  // Store the record contents
  always @(posedge clk) begin
    if (coll_start) begin
      rec_ctx[coll_tgt]   <= win_ctx_s1;
      rec_sym[coll_tgt]   <= win_sym_s1;
      rec_wslot[coll_tgt] <= win_slot_s1;
      rec_mu[coll_tgt]    <= win_mu_s1;
      rec_nrb[coll_tgt]   <= desc_nrb(win_ctx_s1);
      coll_peak[{coll_tgt, 1'b0}] <= {FFT_PEAK_W{1'b0}};
      coll_peak[{coll_tgt, 1'b1}] <= {FFT_PEAK_W{1'b0}};
    end
    if (coll_wr) begin
      coll_peak[{last_pair, 1'b0}] <= coll_peak[{last_pair, 1'b0}] | word_mag(win_a0_s2);
      coll_peak[{last_pair, 1'b1}] <= coll_peak[{last_pair, 1'b1}] | word_mag(win_a1_s2);
    end
    if (seq_done) begin
      rec_exp[seq_mem] <= seq_done_exp;
    end
    if (grant_any) begin
      rec_slot_id[slot_req_pair] <= buf_slot_id;
    end
  end

  // Drive the slot request, drop and done pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_slot_req  <= 1'b0;
      slot_req_pair <= 1'b0;
      fft_drop      <= 1'b0;
      fft_sym_done  <= 1'b0;
    end else if (srst) begin
      fft_slot_req  <= 1'b0;
      slot_req_pair <= 1'b0;
      fft_drop      <= 1'b0;
      fft_sym_done  <= 1'b0;
    end else begin
      fft_slot_req  <= req_want;
      slot_req_pair <= req_pair;
      fft_drop      <= drop_new || drop_old;
      fft_sym_done  <= |rec_finish;
    end
  end

  always @(posedge clk) begin
    fft_slot_ctx  <= rec_ctx[req_pair];
    fft_slot_sym  <= rec_sym[req_pair];
    fft_drop_ctx  <= drop_new ? win_ctx_s1 : rec_ctx[coll_tgt];
    fft_done_slot <= rec_slot_id[ro_pair];
    fft_done_exp0 <= out_exp(rec_exp[{ro_pair, 1'b0}]);
    fft_done_exp1 <= out_exp(rec_exp[{ro_pair, 1'b1}]);
  end

  // Connect engine, readout and memories

  wire                   seq_rd_en;
  wire [     FFT_AW-1:0] seq_rd_addr_a;
  wire [     FFT_AW-1:0] seq_rd_addr_b;
  wire                   seq_wr_en;
  wire [     FFT_AW-1:0] seq_wr_addr_a;
  wire [     FFT_AW-1:0] seq_wr_addr_b;
  wire [            9:0] seq_tw_idx;
  wire [FFT_SHIFT_W-1:0] seq_shift;
  wire [ FFT_PEAK_W-1:0] bf_out_mag;
  wire [           12:0] tw_cos;
  wire [           12:0] tw_sin;
  wire [ RFL_CPLX_W-1:0] bf_rd_a;
  wire [ RFL_CPLX_W-1:0] bf_rd_b;
  wire [ RFL_CPLX_W-1:0] bf_wr_a;
  wire [ RFL_CPLX_W-1:0] bf_wr_b;
  wire                   ro_rd_en;
  wire [     FFT_AW-1:0] ro_rd_addr;
  wire [ RFL_CPLX_W-1:0] ro_rdata;

  rfl_fft_seq u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .seq_req_valid(xf_req),
      .seq_req_ready(seq_req_ready),
      .seq_req_mem  (xf_mem),
      .seq_req_log2n(xf_log2n),
      .seq_req_peak (coll_peak[xf_mem]),
      .seq_abort    (seq_abort),
      .seq_done     (seq_done),
      .seq_done_exp (seq_done_exp),
      .seq_mem      (seq_mem),
      .seq_rd_en    (seq_rd_en),
      .seq_rd_addr_a(seq_rd_addr_a),
      .seq_rd_addr_b(seq_rd_addr_b),
      .seq_wr_en    (seq_wr_en),
      .seq_wr_addr_a(seq_wr_addr_a),
      .seq_wr_addr_b(seq_wr_addr_b),
      .seq_tw_idx   (seq_tw_idx),
      .seq_shift    (seq_shift),
      .bf_out_mag   (bf_out_mag)
  );

  rfl_fft_twiddle u_twiddle (
      .clk   (clk),
      .tw_idx(seq_tw_idx),
      .tw_cos(tw_cos),
      .tw_sin(tw_sin)
  );

  rfl_fft_bfly u_bfly (
      .clk       (clk),
      .bf_rd_a   (bf_rd_a),
      .bf_rd_b   (bf_rd_b),
      .tw_cos    (tw_cos),
      .tw_sin    (tw_sin),
      .bf_shift  (seq_shift),
      .bf_wr_a   (bf_wr_a),
      .bf_wr_b   (bf_wr_b),
      .bf_out_mag(bf_out_mag)
  );

  rfl_fft_readout u_readout (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (srst),
      .ro_start      (ro_start),
      .ro_start_mem  (ro_start_mem),
      .ro_start_log2n(rec_mu[old_pair] ? FFT_LOG2_30K : FFT_LOG2_15K),
      .ro_start_nrb  (rec_nrb[old_pair]),
      .ro_start_shift(ro_shift),
      .ro_start_slot (rec_slot_id[old_pair]),
      .ro_start_ant  (rec_ro0[old_pair]),
      .ro_busy       (ro_busy),
      .ro_done       (ro_done),
      .ro_rd_en      (ro_rd_en),
      .ro_rd_mem     (ro_rd_mem),
      .ro_rd_addr    (ro_rd_addr),
      .ro_rdata      (ro_rdata),
      .fft_wr_valid  (fft_wr_valid),
      .fft_wr_slot   (fft_wr_slot),
      .fft_wr_ant    (fft_wr_ant),
      .fft_wr_sc     (fft_wr_sc),
      .fft_wr_data   (fft_wr_data)
  );

  // Steer collection, engine and readout lanes, never two on one memory
  wire [FFT_MEMS-1:0] mem_l0_en;
  wire [FFT_MEMS-1:0] mem_l0_we;
  wire [FFT_MEMS*FFT_AW-1:0] mem_l0_addr;
  wire [FFT_MEMS-1:0] mem_l1_en;
  wire [FFT_MEMS*FFT_AW-1:0] mem_l1_addr;
  wire [FFT_MEMS-1:0] mem_l2_en;
  wire [FFT_MEMS*FFT_AW-1:0] mem_l2_addr;
  wire [FFT_MEMS-1:0] mem_l3_en;
  wire [FFT_MEMS*FFT_AW-1:0] mem_l3_addr;
  wire [FFT_MEMS-1:0] mem_coll_on;
  wire [FFT_MEMS-1:0] mem_ro_on;
  wire [RFL_CPLX_W-1:0] mem_l0_rdata[0:FFT_MEMS-1];
  wire [RFL_CPLX_W-1:0] mem_l1_rdata[0:FFT_MEMS-1];

  genvar gm;
  generate
    for (gm = 0; gm < FFT_MEMS; gm = gm + 1) begin : g_mem
      wire seq_here = (seq_mem == gm);
      wire seq_rd = seq_rd_en && seq_here;

      assign mem_coll_on[gm] = coll_wr && (last_pair == gm[1]);
      assign mem_ro_on[gm] = ro_rd_en && (ro_rd_mem == gm);
      assign mem_l0_en[gm] = mem_coll_on[gm] || seq_rd || mem_ro_on[gm];
      assign mem_l0_we[gm] = mem_coll_on[gm];
      assign mem_l0_addr[gm*FFT_AW+:FFT_AW] = mem_coll_on[gm] ? win_idx_s2 :
          seq_rd ? seq_rd_addr_a : ro_rd_addr;
      assign mem_l1_en[gm] = seq_rd;
      assign mem_l1_addr[gm*FFT_AW+:FFT_AW] = seq_rd_addr_b;
      assign mem_l2_en[gm] = seq_wr_en && seq_here;
      assign mem_l2_addr[gm*FFT_AW+:FFT_AW] = seq_wr_addr_a;
      assign mem_l3_en[gm] = seq_wr_en && seq_here;
      assign mem_l3_addr[gm*FFT_AW+:FFT_AW] = seq_wr_addr_b;

      rfl_fft_mem u_mem (
          .clk     (clk),
          .l0_en   (mem_l0_en[gm]),
          .l0_we   (mem_l0_we[gm]),
          .l0_addr (mem_l0_addr[gm*FFT_AW+:FFT_AW]),
          .l0_wdata(gm[0] ? win_a1_s2 : win_a0_s2),
          .l0_rdata(mem_l0_rdata[gm]),
          .l1_en   (mem_l1_en[gm]),
          .l1_addr (mem_l1_addr[gm*FFT_AW+:FFT_AW]),
          .l1_rdata(mem_l1_rdata[gm]),
          .l2_en   (mem_l2_en[gm]),
          .l2_addr (mem_l2_addr[gm*FFT_AW+:FFT_AW]),
          .l2_wdata(bf_wr_a),
          .l3_en   (mem_l3_en[gm]),
          .l3_addr (mem_l3_addr[gm*FFT_AW+:FFT_AW]),
          .l3_wdata(bf_wr_b)
      );
    end
  endgenerate

  assign bf_rd_a  = mem_l0_rdata[seq_mem];
  assign bf_rd_b  = mem_l1_rdata[seq_mem];
  assign ro_rdata = mem_l0_rdata[ro_rd_mem];

endmodule
