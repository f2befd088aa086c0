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
    fft_drop_ctx,
    pss_cap_wr,
    pss_cap_wr_addr,
    fft_cap_rd_en,
    fft_cap_rd_addr,
    pss_cap_rd_data,
    ssb_fft_req_valid,
    fft_ssb_req_ready,
    ssb_fft_req_pos,
    ssb_fft_req_rot,
    ssb_fft_req_phase,
    fft_ssb_skip,
    fft_ssb_valid,
    fft_ssb_ant,
    fft_ssb_sc,
    fft_ssb_data,
    fft_ssb_exp,
    fft_ssb_last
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
  // SSB capture buffer
  input wire pss_cap_wr;
  input wire [RFL_CAP_AW-1:0] pss_cap_wr_addr;
  output wire fft_cap_rd_en;
  output wire [RFL_CAP_AW-1:0] fft_cap_rd_addr;
  input wire [2*RFL_SSB_CPLX_W-1:0] pss_cap_rd_data;
  // SSB requests and results
  input wire ssb_fft_req_valid;
  output wire fft_ssb_req_ready;
  input wire [RFL_CAP_AW-1:0] ssb_fft_req_pos;
  input wire [RFL_SSB_ROT_W-1:0] ssb_fft_req_rot;
  input wire [RFL_SSB_ROT_W-1:0] ssb_fft_req_phase;
  output wire fft_ssb_skip;
  output wire fft_ssb_valid;
  output wire fft_ssb_ant;
  output wire [RFL_SSB_SC_W-1:0] fft_ssb_sc;
  output wire [RFL_CPLX_W-1:0] fft_ssb_data;
  output wire [RFL_EXP_W-1:0] fft_ssb_exp;
  output wire fft_ssb_last;

  localparam integer FFT_MEMS = 4;
  localparam integer FFT_MEM_W = 2;
  localparam integer FFT_AW = RFL_FFT_AW;
  localparam integer FFT_PEAK_W = RFL_IQ_W - 1;
  localparam integer FFT_XEXP_W = 6;
  localparam integer FFT_SHIFT_W = 4;
  localparam integer FFT_LOG2_W = 4;
  localparam integer FFT_HALF_W = FFT_AW - 1;
  localparam [FFT_AW-1:0] FFT_UPPER_1024 = 11'd1024;
  localparam [FFT_AW-1:0] FFT_UPPER_256 = 11'd256;
  localparam [FFT_LOG2_W-1:0] FFT_LOG2_SSB = 4'd8;
  // A copy is one pass, as the last stage of a transform
  localparam [FFT_LOG2_W-1:0] FFT_LOG2_COPY = 4'd1;
  localparam integer FFT_SSB_NRB_I = RFL_SSB_NSC / 12;
  localparam [RFL_RB_W-1:0] FFT_SSB_NRB = FFT_SSB_NRB_I[RFL_RB_W-1:0];
  // SSB copy words are twice the sample, which the exponent takes back
  localparam [FFT_XEXP_W-1:0] FFT_SSB_EXP0 = -6'sd1;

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
  wire [   FFT_MEMS-1:0] mem_idle;
  wire                   main_xf_pending;
  wire                   coll_busy;
  wire                   coll_big;
  wire [   FFT_MEMS-1:0] ssb_mem_busy;
  wire                   seq_req_ready;
  wire                   seq_done;
  wire [ FFT_XEXP_W-1:0] seq_done_exp;

  rfl_fft_sched u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .srst           (srst),
      .win_start_s1   (win_valid_s1 && win_first_s1),
      .win_ctx_s1     (win_ctx_s1),
      .win_sym_s1     (win_sym_s1),
      .win_slot_s1    (win_slot_s1),
      .win_mu_s1      (win_mu_s1),
      .win_valid_s2   (win_valid_s2),
      .win_last_s2    (win_last_s2),
      .win_mag0_s2    (word_mag(win_a0_s2)),
      .win_mag1_s2    (word_mag(win_a1_s2)),
      .coll_wr_s2     (coll_wr_s2),
      .coll_mem0      (coll_mem0),
      .coll_mem1      (coll_mem1),
      .coll_packed    (coll_packed),
      .ctl_ctx_desc   (ctl_ctx_desc),
      .ctl_ctx_abort  (ctl_ctx_abort),
      .fft_slot_req   (fft_slot_req),
      .fft_slot_ctx   (fft_slot_ctx),
      .fft_slot_sym   (fft_slot_sym),
      .buf_slot_ready (buf_slot_ready),
      .buf_slot_id    (buf_slot_id),
      .fft_sym_done   (fft_sym_done),
      .fft_done_slot  (fft_done_slot),
      .fft_done_exp0  (fft_done_exp0),
      .fft_done_exp1  (fft_done_exp1),
      .fft_drop       (fft_drop),
      .fft_drop_ctx   (fft_drop_ctx),
      .xf_req         (xf_req),
      .xf_take        (xf_take),
      .xf_mem         (xf_mem),
      .xf_upper       (xf_upper),
      .xf_log2n       (xf_log2n),
      .xf_peak        (xf_peak),
      .xf_abort       (xf_abort),
      .seq_done       (seq_done),
      .seq_done_exp   (seq_done_exp),
      .ro_start       (ro_start),
      .ro_start_mem   (ro_start_mem),
      .ro_start_upper (ro_start_upper),
      .ro_start_log2n (ro_start_log2n),
      .ro_start_nrb   (ro_start_nrb),
      .ro_start_shift (ro_start_shift),
      .ro_start_slot  (ro_start_slot),
      .ro_start_ant   (ro_start_ant),
      .ro_busy        (ro_busy),
      .ro_done        (ro_done),
      .mem_ssb        (ssb_mem_busy),
      .mem_idle       (mem_idle),
      .main_xf_pending(main_xf_pending),
      .coll_busy      (coll_busy),
      .coll_big       (coll_big)
  );

  // Run SSB jobs in the engine's spare time

  wire                     ssb_seq_req;
  wire                     ssb_seq_take;
  wire                     ssb_seq_copy;
  wire [    FFT_MEM_W-1:0] ssb_seq_mem;
  wire                     ssb_seq_upper;
  wire [   FFT_PEAK_W-1:0] ssb_seq_peak;
  wire [   RFL_CAP_AW-1:0] ssb_seq_pos;
  wire [RFL_SSB_ROT_W-1:0] ssb_seq_rot;
  wire [RFL_SSB_ROT_W-1:0] ssb_seq_phase;
  wire [   FFT_PEAK_W-1:0] seq_copy_peak0;
  wire [   FFT_PEAK_W-1:0] seq_copy_peak1;
  wire [    FFT_MEM_W-1:0] ssb_mem;
  wire                     ssb_ro_start;
  wire                     ssb_ro_upper;
  wire [  FFT_SHIFT_W-1:0] ssb_ro_shift;
  wire                     ssb_ro_ant;
  wire                     ssb_ro_busy;
  wire                     ssb_ro_done;
  wire                     ssb_ro_rd_en;
  wire [    FFT_MEM_W-1:0] ssb_ro_rd_mem;
  wire [       FFT_AW-1:0] ssb_ro_rd_addr;
  wire [       FFT_AW-1:0] ssb_ro_rd_base;
  wire [   RFL_CPLX_W-1:0] ssb_ro_rdata;
  wire                     ssb_wr_valid;
  wire                     ssb_wr_ant;
  wire [   RFL_CPLX_W-1:0] ssb_wr_data;
  // The SSB readout has no slot and 240 subcarriers
  // verilator lint_off UNUSEDSIGNAL
  wire [     RFL_SC_W-1:0] ssb_wr_sc;
  wire [  RFL_BSLOT_W-1:0] ssb_wr_slot;
  // verilator lint_on UNUSEDSIGNAL

  rfl_fft_ssb u_ssb (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .pss_cap_wr       (pss_cap_wr),
      .pss_cap_wr_addr  (pss_cap_wr_addr),
      .ssb_fft_req_valid(ssb_fft_req_valid),
      .fft_ssb_req_ready(fft_ssb_req_ready),
      .ssb_fft_req_pos  (ssb_fft_req_pos),
      .ssb_fft_req_rot  (ssb_fft_req_rot),
      .ssb_fft_req_phase(ssb_fft_req_phase),
      .fft_ssb_skip     (fft_ssb_skip),
      .mem_idle         (mem_idle),
      .main_xf_pending  (main_xf_pending),
      .coll_busy        (coll_busy),
      .coll_big         (coll_big),
      .coll_wr_s2       (coll_wr_s2),
      .win_start_s1     (win_valid_s1 && win_first_s1),
      .ssb_seq_req      (ssb_seq_req),
      .ssb_seq_take     (ssb_seq_take),
      .ssb_seq_copy     (ssb_seq_copy),
      .ssb_seq_mem      (ssb_seq_mem),
      .ssb_seq_upper    (ssb_seq_upper),
      .ssb_seq_peak     (ssb_seq_peak),
      .ssb_seq_pos      (ssb_seq_pos),
      .ssb_seq_rot      (ssb_seq_rot),
      .ssb_seq_phase    (ssb_seq_phase),
      .seq_done         (seq_done),
      .seq_done_exp     (seq_done_exp),
      .seq_copy_peak0   (seq_copy_peak0),
      .seq_copy_peak1   (seq_copy_peak1),
      .ssb_mem          (ssb_mem),
      .ssb_mem_busy     (ssb_mem_busy),
      .ssb_ro_start     (ssb_ro_start),
      .ssb_ro_upper     (ssb_ro_upper),
      .ssb_ro_shift     (ssb_ro_shift),
      .ssb_ro_ant       (ssb_ro_ant),
      .ssb_ro_busy      (ssb_ro_busy),
      .ssb_ro_done      (ssb_ro_done),
      .ssb_wr_valid     (ssb_wr_valid),
      .ssb_wr_ant       (ssb_wr_ant),
      .ssb_wr_sc        (ssb_wr_sc[RFL_SSB_SC_W-1:0]),
      .ssb_wr_data      (ssb_wr_data),
      .fft_ssb_valid    (fft_ssb_valid),
      .fft_ssb_ant      (fft_ssb_ant),
      .fft_ssb_sc       (fft_ssb_sc),
      .fft_ssb_data     (fft_ssb_data),
      .fft_ssb_exp      (fft_ssb_exp),
      .fft_ssb_last     (fft_ssb_last)
  );

  // Give the engine to a running SSB job first, which starts only while no
  // main transform waits
  assign ssb_seq_take = ssb_seq_req && seq_req_ready;
  assign xf_take = xf_req && seq_req_ready && !ssb_seq_req;

  wire seq_pick_ssb = ssb_seq_req;
  wire [FFT_MEM_W-1:0] seq_req_mem = seq_pick_ssb ? ssb_seq_mem : xf_mem;
  wire [FFT_AW-1:0] seq_req_base = seq_pick_ssb ? (ssb_seq_upper ? FFT_UPPER_256 : {FFT_AW{1'b0}}) :
      (xf_upper ? FFT_UPPER_1024 : {FFT_AW{1'b0}});

  // Write antenna 1 of a packed window one cycle later, into the upper half
  reg coll_up_s3;
  reg [FFT_MEM_W-1:0] coll_up_mem_s3;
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
  wire [ FFT_PEAK_W-1:0] bf_mag_b;
  wire                   seq_copy;
  wire                   seq_copy_s2;
  wire                   seq_copy_ant_s2;
  wire                   seq_copy_neg_s2;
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
      .clk            (clk),
      .rst_n          (rst_n),
      .srst           (srst),
      .seq_req_valid  (ssb_seq_req || xf_req),
      .seq_req_ready  (seq_req_ready),
      .seq_req_mem    (seq_req_mem),
      .seq_req_log2n  (seq_pick_ssb ? (ssb_seq_copy ? FFT_LOG2_COPY : FFT_LOG2_SSB) : xf_log2n),
      .seq_req_base   (seq_req_base),
      .seq_req_peak   (seq_pick_ssb ? ssb_seq_peak : xf_peak),
      .seq_req_exp    (seq_pick_ssb ? FFT_SSB_EXP0 : {FFT_XEXP_W{1'b0}}),
      .seq_req_copy   (seq_pick_ssb && ssb_seq_copy),
      .seq_req_pos    (ssb_seq_pos),
      .seq_req_rot    (ssb_seq_rot),
      .seq_req_phase  (ssb_seq_phase),
      .seq_abort      (xf_abort),
      .seq_done       (seq_done),
      .seq_done_exp   (seq_done_exp),
      .seq_mem        (seq_mem),
      .seq_rd_en      (seq_rd_en),
      .seq_rd_addr_a  (seq_rd_addr_a),
      .seq_rd_addr_b  (seq_rd_addr_b),
      .seq_wr_en      (seq_wr_en),
      .seq_wr_addr_a  (seq_wr_addr_a),
      .seq_wr_addr_b  (seq_wr_addr_b),
      .seq_copy       (seq_copy),
      .seq_cap_rd_en  (fft_cap_rd_en),
      .seq_cap_rd_addr(fft_cap_rd_addr),
      .seq_copy_s2    (seq_copy_s2),
      .seq_copy_ant_s2(seq_copy_ant_s2),
      .seq_copy_neg_s2(seq_copy_neg_s2),
      .seq_copy_peak0 (seq_copy_peak0),
      .seq_copy_peak1 (seq_copy_peak1),
      .seq_tw_idx     (seq_tw_idx),
      .seq_shift      (seq_shift),
      .bf_out_mag     (bf_out_mag),
      .bf_mag_b       (bf_mag_b)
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
      .bf_out_mag(bf_out_mag),
      .bf_mag_b  (bf_mag_b)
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

  // Read SSB results through a readout of their own, 240 subcarriers
  rfl_fft_readout u_ssb_readout (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (srst),
      .ro_start      (ssb_ro_start),
      .ro_start_mem  (ssb_mem),
      .ro_start_log2n(FFT_LOG2_SSB),
      .ro_start_base (ssb_ro_upper ? FFT_UPPER_256 : {FFT_AW{1'b0}}),
      .ro_start_nrb  (FFT_SSB_NRB),
      .ro_start_shift(ssb_ro_shift),
      .ro_start_slot ({RFL_BSLOT_W{1'b0}}),
      .ro_start_ant  (ssb_ro_ant),
      .ro_busy       (ssb_ro_busy),
      .ro_done       (ssb_ro_done),
      .ro_rd_en      (ssb_ro_rd_en),
      .ro_rd_mem     (ssb_ro_rd_mem),
      .ro_rd_addr    (ssb_ro_rd_addr),
      .ro_rd_base    (ssb_ro_rd_base),
      .ro_rdata      (ssb_ro_rdata),
      .fft_wr_valid  (ssb_wr_valid),
      .fft_wr_slot   (ssb_wr_slot),
      .fft_wr_ant    (ssb_wr_ant),
      .fft_wr_sc     (ssb_wr_sc),
      .fft_wr_data   (ssb_wr_data)
  );

  // Feed a copy sample, sign-extended, as a or as -b for the upper half turn
  wire [RFL_SSB_CPLX_W-1:0] cap_word = seq_copy_ant_s2 ?
      pss_cap_rd_data[2*RFL_SSB_CPLX_W-1:RFL_SSB_CPLX_W] : pss_cap_rd_data[RFL_SSB_CPLX_W-1:0];
  wire [RFL_CPLX_W-1:0] cap_sample = {
    {(RFL_IQ_W - RFL_SSB_IQ_W) {cap_word[RFL_SSB_CPLX_W-1]}},
    cap_word[RFL_SSB_CPLX_W-1:RFL_SSB_IQ_W],
    {(RFL_IQ_W - RFL_SSB_IQ_W) {cap_word[RFL_SSB_IQ_W-1]}},
    cap_word[RFL_SSB_IQ_W-1:0]
  };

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
      wire ssb_ro = ssb_ro_rd_en && (ssb_ro_rd_mem == gm);

      assign mem_ro_on[gm] = (ro_rd_en && (ro_rd_mem == gm)) || ssb_ro;
      assign mem_l0_en[gm] = mem_coll_on[gm] || seq_rd || mem_ro_on[gm];
      assign mem_l0_we[gm] = mem_coll_on[gm];
      assign mem_l0_addr[gm*FFT_AW+:FFT_AW] = (coll_a0 || coll_a1) ? win_idx_s2 :
          coll_up ? {1'b1, coll_up_idx_s3} : seq_rd ? seq_rd_addr_a :
          ssb_ro ? (ssb_ro_rd_addr | ssb_ro_rd_base) : (ro_rd_addr | ro_rd_base);
      assign mem_l0_wdata[gm] = coll_a0 ? win_a0_s2 : coll_a1 ? win_a1_s2 : coll_up_data_s3;
      assign mem_l1_en[gm] = seq_rd;
      assign mem_l1_addr[gm*FFT_AW+:FFT_AW] = seq_rd_addr_b;
      assign mem_l2_en[gm] = seq_wr_en && seq_here && !seq_copy;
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

  assign bf_rd_a = !seq_copy_s2 ? mem_l0_rdata[seq_mem] :
      seq_copy_neg_s2 ? {RFL_CPLX_W{1'b0}} : cap_sample;
  assign bf_rd_b = !seq_copy_s2 ? mem_l1_rdata[seq_mem] :
      seq_copy_neg_s2 ? cap_sample : {RFL_CPLX_W{1'b0}};
  assign ro_rdata = mem_l0_rdata[ro_rd_mem];
  assign ssb_ro_rdata = mem_l0_rdata[ssb_ro_rd_mem];

endmodule
