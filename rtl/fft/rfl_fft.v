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

  localparam integer FFT_MEMS = 4;
  localparam integer FFT_MEM_W = 2;
  localparam integer FFT_AW = RFL_FFT_AW;
  localparam integer FFT_PEAK_W = RFL_IQ_W - 1;
  localparam integer FFT_XEXP_W = 6;
  localparam integer FFT_SHIFT_W = 4;
  localparam integer FFT_LOG2_W = 4;
  localparam integer FFT_HALF_W = FFT_AW - 1;
  localparam [FFT_AW-1:0] FFT_UPPER_1024 = 11'd1024;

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

  // Schedule symbols over the memories

  wire                   coll_wr_s2;
  wire [  FFT_MEM_W-1:0] coll_mem0;
  wire [  FFT_MEM_W-1:0] coll_mem1;
  wire                   coll_packed;
  wire                   xf_req;
  wire                   xf_take;
  wire [  FFT_MEM_W-1:0] xf_mem;
  wire                   xf_upper;
  wire [ FFT_LOG2_W-1:0] xf_log2n;
  wire [ FFT_PEAK_W-1:0] xf_peak;
  wire                   xf_abort;
  wire                   ro_start;
  wire [  FFT_MEM_W-1:0] ro_start_mem;
  wire                   ro_start_upper;
  wire [ FFT_LOG2_W-1:0] ro_start_log2n;
  wire [   RFL_RB_W-1:0] ro_start_nrb;
  wire [FFT_SHIFT_W-1:0] ro_start_shift;
  wire [RFL_BSLOT_W-1:0] ro_start_slot;
  wire                   ro_start_ant;
  wire                   ro_busy;
  wire                   ro_done;
  wire                   seq_req_ready;
  wire                   seq_done;
  wire [ FFT_XEXP_W-1:0] seq_done_exp;

  rfl_fft_sched u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (srst),
      .win_start_s1  (win_valid_s1 && win_first_s1),
      .win_ctx_s1    (win_ctx_s1),
      .win_sym_s1    (win_sym_s1),
      .win_slot_s1   (win_slot_s1),
      .win_mu_s1     (win_mu_s1),
      .win_valid_s2  (win_valid_s2),
      .win_last_s2   (win_last_s2),
      .win_mag0_s2   (word_mag(win_a0_s2)),
      .win_mag1_s2   (word_mag(win_a1_s2)),
      .coll_wr_s2    (coll_wr_s2),
      .coll_mem0     (coll_mem0),
      .coll_mem1     (coll_mem1),
      .coll_packed   (coll_packed),
      .ctl_ctx_desc  (ctl_ctx_desc),
      .ctl_ctx_abort (ctl_ctx_abort),
      .fft_slot_req  (fft_slot_req),
      .fft_slot_ctx  (fft_slot_ctx),
      .fft_slot_sym  (fft_slot_sym),
      .buf_slot_ready(buf_slot_ready),
      .buf_slot_id   (buf_slot_id),
      .fft_sym_done  (fft_sym_done),
      .fft_done_slot (fft_done_slot),
      .fft_done_exp0 (fft_done_exp0),
      .fft_done_exp1 (fft_done_exp1),
      .fft_drop      (fft_drop),
      .fft_drop_ctx  (fft_drop_ctx),
      .xf_req        (xf_req),
      .xf_take       (xf_take),
      .xf_mem        (xf_mem),
      .xf_upper      (xf_upper),
      .xf_log2n      (xf_log2n),
      .xf_peak       (xf_peak),
      .xf_abort      (xf_abort),
      .seq_done      (seq_done),
      .seq_done_exp  (seq_done_exp),
      .ro_start      (ro_start),
      .ro_start_mem  (ro_start_mem),
      .ro_start_upper(ro_start_upper),
      .ro_start_log2n(ro_start_log2n),
      .ro_start_nrb  (ro_start_nrb),
      .ro_start_shift(ro_start_shift),
      .ro_start_slot (ro_start_slot),
      .ro_start_ant  (ro_start_ant),
      .ro_busy       (ro_busy),
      .ro_done       (ro_done)
  );

  assign xf_take = xf_req && seq_req_ready;

  // Write antenna 1 of a packed window one cycle later, into the upper half
  reg                  coll_up_s3;
  reg [ FFT_MEM_W-1:0] coll_up_mem_s3;
  reg [FFT_HALF_W-1:0] coll_up_idx_s3;
  reg [RFL_CPLX_W-1:0] coll_up_data_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coll_up_s3 <= 1'b0;
    end else if (srst) begin
      coll_up_s3 <= 1'b0;
    end else begin
      coll_up_s3 <= coll_wr_s2 && coll_packed;
    end
  end

  always @(posedge clk) begin
    coll_up_mem_s3  <= coll_mem0;
    coll_up_idx_s3  <= win_idx_s2[FFT_HALF_W-1:0];
    coll_up_data_s3 <= win_a1_s2;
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
  wire [     FFT_AW-1:0] ro_rd_base;
  wire [ RFL_CPLX_W-1:0] ro_rdata;
  wire [  FFT_MEM_W-1:0] ro_rd_mem;
  wire [  FFT_MEM_W-1:0] seq_mem;

  rfl_fft_seq u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .seq_req_valid(xf_req),
      .seq_req_ready(seq_req_ready),
      .seq_req_mem  (xf_mem),
      .seq_req_log2n(xf_log2n),
      .seq_req_base (xf_upper ? FFT_UPPER_1024 : {FFT_AW{1'b0}}),
      .seq_req_peak (xf_peak),
      .seq_abort    (xf_abort),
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
      .ro_start_log2n(ro_start_log2n),
      .ro_start_base (ro_start_upper ? FFT_UPPER_1024 : {FFT_AW{1'b0}}),
      .ro_start_nrb  (ro_start_nrb),
      .ro_start_shift(ro_start_shift),
      .ro_start_slot (ro_start_slot),
      .ro_start_ant  (ro_start_ant),
      .ro_busy       (ro_busy),
      .ro_done       (ro_done),
      .ro_rd_en      (ro_rd_en),
      .ro_rd_mem     (ro_rd_mem),
      .ro_rd_addr    (ro_rd_addr),
      .ro_rd_base    (ro_rd_base),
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
  wire [RFL_CPLX_W-1:0] mem_l0_wdata[0:FFT_MEMS-1];
  wire [RFL_CPLX_W-1:0] mem_l0_rdata[0:FFT_MEMS-1];
  wire [RFL_CPLX_W-1:0] mem_l1_rdata[0:FFT_MEMS-1];

  genvar gm;
  generate
    for (gm = 0; gm < FFT_MEMS; gm = gm + 1) begin : g_mem
      wire seq_here = (seq_mem == gm);
      wire seq_rd = seq_rd_en && seq_here;
      wire coll_a0 = coll_wr_s2 && (coll_mem0 == gm);
      wire coll_a1 = coll_wr_s2 && !coll_packed && (coll_mem1 == gm);
      wire coll_up = coll_up_s3 && (coll_up_mem_s3 == gm);

      assign mem_coll_on[gm] = coll_a0 || coll_a1 || coll_up;
      assign mem_ro_on[gm] = ro_rd_en && (ro_rd_mem == gm);
      assign mem_l0_en[gm] = mem_coll_on[gm] || seq_rd || mem_ro_on[gm];
      assign mem_l0_we[gm] = mem_coll_on[gm];
      assign mem_l0_addr[gm*FFT_AW+:FFT_AW] = (coll_a0 || coll_a1) ? win_idx_s2 :
          coll_up ? {1'b1, coll_up_idx_s3} : seq_rd ? seq_rd_addr_a : (ro_rd_addr | ro_rd_base);
      assign mem_l0_wdata[gm] = coll_a0 ? win_a0_s2 : coll_a1 ? win_a1_s2 : coll_up_data_s3;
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
          .l0_wdata(mem_l0_wdata[gm]),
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
