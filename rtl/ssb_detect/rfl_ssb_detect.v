// SSB detection

module rfl_ssb_detect (
    clk,
    rst_n,
    srst,
    pss_cand_valid,
    pss_cand_entry,
    pss_cand_time,
    pss_cand_pos,
    pss_cand_nid2,
    pss_cand_rot,
    pss_cand_metric,
    pss_peak_new,
    pss_cap_wr,
    pss_cap_wr_addr,
    pss_cap_wr_time,
    pss_search_busy,
    pss_search_end,
    ctl_search_det,
    ctl_ssb_mu,
    ctl_ssb_case,
    ctl_ssb_l8,
    ctl_serv_en,
    ctl_serv_nid,
    ctl_serv_index,
    ctl_serv_hf,
    ctl_serv_period,
    ctl_nbr_en,
    ctl_nbr_nid,
    ctl_nbr_offset,
    ctl_ssb_share,
    ctl_slot_job,
    ctl_slot_ctx,
    ctl_ctx_desc,
    sym_slot_start,
    sym_frame,
    sym_slot,
    sym_slot_time,
    sym_mu,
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
    fft_ssb_last,
    ssb_seq_req_valid,
    seq_req_ready,
    ssb_seq_req_cinit,
    ssb_seq_req_start,
    ssb_seq_req_words,
    seq_out_valid,
    ssb_seq_out_ready,
    seq_out_data,
    seq_out_last,
    ssb_res_detected,
    ssb_res_nid,
    ssb_res_index,
    ssb_res_half,
    ssb_res_hf_time,
    ssb_res_rsrp,
    ssb_res_sinr,
    ssb_res_ffo,
    ssb_search_done,
    ssb_meas_valid,
    ssb_meas_time,
    ssb_meas_rsrp,
    ssb_meas_sinr,
    ssb_meas_count,
    ssb_meas_skipped,
    ssb_meas_post,
    ssb_skipped,
    ssb_trk_valid,
    ssb_trk_phase,
    ssb_trk_slope,
    ssb_trk_time,
    ssb_pbch_drop,
    ssb_pbch_none,
    ssb_pbch_none_ctx,
    ssb_cs_valid,
    cs_ssb_ready,
    ssb_cs_kind,
    ssb_cs_tag,
    ssb_cs_ctx,
    ssb_cs_exp,
    ssb_cs_sym,
    ssb_cs_sc,
    ssb_cs_y0,
    ssb_cs_y1,
    ssb_cs_h0,
    ssb_cs_h1,
    ssb_cs_nvar,
    ssb_cs_last,
    ssb_cs_abort,
    ssb_cs_final
);

  `include "rfl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire pss_cand_valid;
  input wire [RFL_PEAK_W-1:0] pss_cand_entry;
  input wire [RFL_TIME_W-1:0] pss_cand_time;
  input wire [RFL_CAP_AW-1:0] pss_cand_pos;
  input wire [RFL_NID2_W-1:0] pss_cand_nid2;
  input wire [RFL_SSB_ROT_W-1:0] pss_cand_rot;
  input wire [RFL_METRIC_W-1:0] pss_cand_metric;
  input wire [RFL_NPEAK-1:0] pss_peak_new;
  input wire pss_cap_wr;
  input wire [RFL_CAP_AW-1:0] pss_cap_wr_addr;
  input wire [RFL_TIME_W-1:0] pss_cap_wr_time;
  input wire pss_search_busy;
  input wire pss_search_end;
  input wire [RFL_SSB_THRESH_W-1:0] ctl_search_det;
  input wire ctl_ssb_mu;
  input wire [1:0] ctl_ssb_case;
  input wire ctl_ssb_l8;
  input wire ctl_serv_en;
  input wire [RFL_NID_W-1:0] ctl_serv_nid;
  input wire [RFL_SSB_IDX_W-1:0] ctl_serv_index;
  input wire ctl_serv_hf;
  input wire [RFL_SSB_PERIOD_W-1:0] ctl_serv_period;
  input wire [RFL_NNBR-1:0] ctl_nbr_en;
  input wire [RFL_NNBR*RFL_NID_W-1:0] ctl_nbr_nid;
  input wire [RFL_NNBR*RFL_NBR_OFF_W-1:0] ctl_nbr_offset;
  input wire [RFL_SSB_SHARE_W-1:0] ctl_ssb_share;
  input wire ctl_slot_job;
  input wire [RFL_CTX_W-1:0] ctl_slot_ctx;
  input wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  input wire sym_slot_start;
  input wire [RFL_FRAME_W-1:0] sym_frame;
  input wire [RFL_SLOT_W-1:0] sym_slot;
  input wire [RFL_TIME_W-1:0] sym_slot_time;
  input wire sym_mu;
  output reg ssb_fft_req_valid;
  input wire fft_ssb_req_ready;
  output reg [RFL_CAP_AW-1:0] ssb_fft_req_pos;
  output reg [RFL_SSB_ROT_W-1:0] ssb_fft_req_rot;
  output reg [RFL_SSB_ROT_W-1:0] ssb_fft_req_phase;
  input wire fft_ssb_skip;
  input wire fft_ssb_valid;
  input wire fft_ssb_ant;
  input wire [RFL_SSB_SC_W-1:0] fft_ssb_sc;
  input wire [RFL_CPLX_W-1:0] fft_ssb_data;
  input wire [RFL_EXP_W-1:0] fft_ssb_exp;
  input wire fft_ssb_last;
  output wire ssb_seq_req_valid;
  input wire seq_req_ready;
  output wire [RFL_SEQ_CINIT_W-1:0] ssb_seq_req_cinit;
  output wire [RFL_SEQ_START_W-1:0] ssb_seq_req_start;
  output wire [RFL_SEQ_WORDS_W-1:0] ssb_seq_req_words;
  input wire seq_out_valid;
  output wire ssb_seq_out_ready;
  input wire [RFL_SEQ_WORD_W-1:0] seq_out_data;
  input wire seq_out_last;
  output wire [RFL_NPEAK-1:0] ssb_res_detected;
  output wire [RFL_NPEAK*RFL_NID_W-1:0] ssb_res_nid;
  output wire [RFL_NPEAK*RFL_SSB_IDX_W-1:0] ssb_res_index;
  output wire [RFL_NPEAK-1:0] ssb_res_half;
  output wire [RFL_NPEAK*RFL_TIME_W-1:0] ssb_res_hf_time;
  output wire [RFL_NPEAK*RFL_RSRP_W-1:0] ssb_res_rsrp;
  output wire [RFL_NPEAK*RFL_SSINR_W-1:0] ssb_res_sinr;
  output wire [RFL_NPEAK*RFL_TIME_W-1:0] ssb_res_ffo;
  output wire ssb_search_done;
  output wire [RFL_NCELL-1:0] ssb_meas_valid;
  output wire [RFL_NCELL*RFL_TIME_W-1:0] ssb_meas_time;
  output wire [RFL_NCELL*RFL_RSRP_W-1:0] ssb_meas_rsrp;
  output wire [RFL_NCELL*RFL_SSINR_W-1:0] ssb_meas_sinr;
  output wire [RFL_NCELL*RFL_MEAS_CNT_W-1:0] ssb_meas_count;
  output wire [RFL_NCELL-1:0] ssb_meas_skipped;
  output wire ssb_meas_post;
  output wire ssb_skipped;
  output wire ssb_trk_valid;
  output wire [RFL_TRK_REF_W-1:0] ssb_trk_phase;
  output wire [RFL_TRK_REF_W-1:0] ssb_trk_slope;
  output wire [RFL_TIME_W-1:0] ssb_trk_time;
  output wire ssb_pbch_drop;
  output wire ssb_pbch_none;
  output wire [RFL_CTX_W-1:0] ssb_pbch_none_ctx;
  output wire ssb_cs_valid;
  input wire cs_ssb_ready;
  output wire [RFL_TUSER_KIND_W-1:0] ssb_cs_kind;
  output wire [RFL_TAG_W-1:0] ssb_cs_tag;
  output wire [RFL_CTX_W-1:0] ssb_cs_ctx;
  output wire [RFL_TUSER_EXP_W-1:0] ssb_cs_exp;
  output wire [RFL_SYM_W-1:0] ssb_cs_sym;
  output wire [RFL_SC_W-1:0] ssb_cs_sc;
  output wire [RFL_CPLX_W-1:0] ssb_cs_y0;
  output wire [RFL_CPLX_W-1:0] ssb_cs_y1;
  output wire [RFL_CPLX_W-1:0] ssb_cs_h0;
  output wire [RFL_CPLX_W-1:0] ssb_cs_h1;
  output wire [RFL_CS_NVAR_W-1:0] ssb_cs_nvar;
  output wire ssb_cs_last;
  output wire ssb_cs_abort;
  output wire ssb_cs_final;

  localparam integer CELL_W = 3;
  localparam integer RAM_DEPTH = 256;
  localparam integer RAM_AW = 8;
  localparam integer CNT_W = 12;
  localparam [CNT_W-1:0] SYM_STEP = 12'd274;
  localparam [CNT_W-1:0] SYM_TAIL = 12'd255;
  localparam [CNT_W-1:0] CAP_DEPTH = 12'd768;

  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_WAIT = 4'd1;
  localparam [STATE_W-1:0] ST_REQ = 4'd2;
  localparam [STATE_W-1:0] ST_RX = 4'd3;
  localparam [STATE_W-1:0] ST_SETTLE = 4'd4;
  localparam [STATE_W-1:0] ST_SSS = 4'd5;
  localparam [STATE_W-1:0] ST_SSS_TEST = 4'd6;
  localparam [STATE_W-1:0] ST_PASS = 4'd7;
  localparam [STATE_W-1:0] ST_PASS_END = 4'd8;
  localparam [STATE_W-1:0] ST_DMRS = 4'd9;
  localparam [STATE_W-1:0] ST_RESULT = 4'd10;
  localparam [STATE_W-1:0] ST_FINISH = 4'd11;
  localparam [STATE_W-1:0] ST_SMOOTH = 4'd12;

  // Passes over the stored references
  localparam [1:0] PASS_POWER = 2'd0;
  localparam [1:0] PASS_COARSE = 2'd1;
  localparam [1:0] PASS_FINE = 2'd2;

  // Capture buffer writes, the reference for every window
  reg [RFL_CAP_AW-1:0] cap_last_addr;
  reg [RFL_TIME_W-1:0] cap_last_time;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_last_addr <= {RFL_CAP_AW{1'b0}};
      cap_last_time <= {RFL_TIME_W{1'b0}};
    end else if (srst) begin
      cap_last_addr <= {RFL_CAP_AW{1'b0}};
      cap_last_time <= {RFL_TIME_W{1'b0}};
    end else if (pss_cap_wr) begin
      cap_last_addr <= pss_cap_wr_addr;
      cap_last_time <= pss_cap_wr_time;
    end
  end

  // Sequencer state
  reg [STATE_W-1:0] seq_state;
  reg [1:0] job_sym;
  reg job_pending;
  reg job_replace;
  reg [RFL_TIME_W-1:0] job_t_win;
  reg [RFL_SSB_ROT_W-1:0] job_rot;
  reg [RFL_SSB_ROT_W-1:0] job_phase;
  reg [RFL_NID2_W-1:0] job_nid2;
  reg job_eref_set;
  reg [RFL_EXP_W-1:0] job_eref;
  reg job_lost;
  reg job_sym3_ok;
  reg job_detected;
  reg [1:0] job_q;
  reg [6:0] job_m1;
  reg [1:0] pass_kind;
  reg pass_ram_b;
  reg smooth_b;
  reg [7:0] pass_step;

  wire cand_start;
  wire cand_abort;
  wire cand_active;
  wire [RFL_NID2_W-1:0] cand_nid2;
  wire [RFL_SSB_ROT_W-1:0] cand_rot;
  wire [RFL_TIME_W-1:0] cand_t_win;
  wire det_finish = (seq_state == ST_FINISH);
  wire det_idle = (seq_state == ST_IDLE) && !job_pending;

  // Front stage
  wire [6:0] job_pss_shift = (job_nid2 == 2'd1) ? 7'd43 : (job_nid2 == 2'd2) ? 7'd86 : 7'd0;
  wire [6:0] job_m0 = {job_q, 4'b0} - {5'b0, job_q} + {job_nid2, 2'b0} + {5'b0, job_nid2};
  wire [RFL_NID_W-1:0] job_nid1 = {1'b0, job_q, 7'b0} - {3'b0, job_q, 4'b0} + {3'b0, job_m1};
  wire [RFL_NID_W-1:0] job_nid = {job_nid1[8:0], 1'b0} + job_nid1 + {8'b0, job_nid2};
  wire [1:0] job_v = job_nid[1:0];

  wire front_eref_take;
  wire [RFL_EXP_W-1:0] front_eref;
  wire front_busy;
  wire w_valid;
  wire w_ant;
  wire [RFL_SSB_SC_W-1:0] w_k;
  wire w_first;
  wire w_last;
  wire [1:0] w_sym;
  wire [RFL_SSB_CPLX_W-1:0] w_y;
  wire w_band;
  wire [6:0] w_n;
  wire w_pss_neg;
  wire w_sss_neg;
  wire w_dm;
  wire w_data;
  wire [4:0] w_rb;
  wire [3:0] w_kin;
  wire [5:0] w_m;
  wire [7:0] w_di;

  // Words of a dropped or replaced request are not for the current job
  wire rx_take = fft_ssb_valid && (seq_state == ST_RX) && !job_replace;

  rfl_ssb_front u_front (
      .clk            (clk),
      .rst_n          (rst_n),
      .srst           (srst),
      .fft_ssb_valid  (rx_take),
      .fft_ssb_ant    (fft_ssb_ant),
      .fft_ssb_sc     (fft_ssb_sc),
      .fft_ssb_data   (fft_ssb_data),
      .fft_ssb_exp    (fft_ssb_exp),
      .fft_ssb_last   (fft_ssb_last),
      .job_sym        (job_sym),
      .job_v          (job_v),
      .job_pss_shift  (job_pss_shift),
      .job_m0         (job_m0),
      .job_m1         (job_m1),
      .job_eref_set   (job_eref_set),
      .job_eref       (job_eref),
      .front_eref_take(front_eref_take),
      .front_eref     (front_eref),
      .front_busy     (front_busy),
      .w_valid        (w_valid),
      .w_ant          (w_ant),
      .w_k            (w_k),
      .w_first        (w_first),
      .w_last         (w_last),
      .w_sym          (w_sym),
      .w_y            (w_y),
      .w_band         (w_band),
      .w_n            (w_n),
      .w_pss_neg      (w_pss_neg),
      .w_sss_neg      (w_sss_neg),
      .w_dm           (w_dm),
      .w_data         (w_data),
      .w_rb           (w_rb),
      .w_kin          (w_kin),
      .w_m            (w_m),
      .w_di           (w_di)
  );

  // Saturating negation of a 10-bit I/Q word
  function [RFL_SSB_CPLX_W-1:0] neg_iq;
    input [RFL_SSB_CPLX_W-1:0] value;
    reg [RFL_SSB_IQ_W-1:0] re;
    reg [RFL_SSB_IQ_W-1:0] im;
    begin
      re = (value[RFL_SSB_IQ_W-1:0] == 10'h200) ? 10'h1FF : -value[RFL_SSB_IQ_W-1:0];
      im = (value[RFL_SSB_CPLX_W-1:RFL_SSB_IQ_W] == 10'h200) ? 10'h1FF :
          -value[RFL_SSB_CPLX_W-1:RFL_SSB_IQ_W];
      neg_iq = {im, re};
    end
  endfunction

  // Working store: three 256-word RAMs of 10-bit I/Q
  //   A: PSS channel H0 per (antenna, n), later symbol 3 centre DMRS REs
  //   B: SSS symbol Y2 per (antenna, n)
  //   C: symbol 1 centre band Y1 per (antenna, n)
  reg ram_a_wen;
  reg [RAM_AW-1:0] ram_a_waddr;
  reg [RFL_SSB_CPLX_W-1:0] ram_a_wdata;
  reg ram_a_ren;
  reg [RAM_AW-1:0] ram_a_raddr;
  wire [RFL_SSB_CPLX_W-1:0] ram_a_rdata;
  reg ram_b_wen;
  reg [RAM_AW-1:0] ram_b_waddr;
  reg [RFL_SSB_CPLX_W-1:0] ram_b_wdata;
  reg ram_b_ren;
  reg [RAM_AW-1:0] ram_b_raddr;
  wire [RFL_SSB_CPLX_W-1:0] ram_b_rdata;
  reg ram_c_wen;
  reg [RAM_AW-1:0] ram_c_waddr;
  reg [RFL_SSB_CPLX_W-1:0] ram_c_wdata;
  reg ram_c_ren;
  reg [RAM_AW-1:0] ram_c_raddr;
  wire [RFL_SSB_CPLX_W-1:0] ram_c_rdata;

  rfl_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RFL_SSB_CPLX_W),
      .AW   (RAM_AW)
  ) u_ram_a (
      .clk      (clk),
      .ram_wen  (ram_a_wen),
      .ram_waddr(ram_a_waddr),
      .ram_wdata(ram_a_wdata),
      .ram_ren  (ram_a_ren),
      .ram_raddr(ram_a_raddr),
      .ram_rdata(ram_a_rdata)
  );

  rfl_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RFL_SSB_CPLX_W),
      .AW   (RAM_AW)
  ) u_ram_b (
      .clk      (clk),
      .ram_wen  (ram_b_wen),
      .ram_waddr(ram_b_waddr),
      .ram_wdata(ram_b_wdata),
      .ram_ren  (ram_b_ren),
      .ram_raddr(ram_b_raddr),
      .ram_rdata(ram_b_rdata)
  );

  rfl_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RFL_SSB_CPLX_W),
      .AW   (RAM_AW)
  ) u_ram_c (
      .clk      (clk),
      .ram_wen  (ram_c_wen),
      .ram_waddr(ram_c_waddr),
      .ram_wdata(ram_c_wdata),
      .ram_ren  (ram_c_ren),
      .ram_raddr(ram_c_raddr),
      .ram_rdata(ram_c_rdata)
  );

  // SSS correlation
  reg sss_start;
  wire sss_abort;
  wire sss_ren;
  wire [RAM_AW-1:0] sss_raddr;
  wire sss_done;
  wire [1:0] sss_best_q;
  wire [6:0] sss_best_m1;
  wire signed [28:0] sss_best_corr;
  wire [28:0] sss_norm;

  rfl_ssb_sss u_sss (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .sss_start    (sss_start),
      .sss_abort    (sss_abort),
      .sss_nid2     (job_nid2),
      .sss_ren      (sss_ren),
      .sss_raddr    (sss_raddr),
      .ram_a_rdata  (ram_a_rdata),
      .ram_b_rdata  (ram_b_rdata),
      .sss_done     (sss_done),
      .sss_best_q   (sss_best_q),
      .sss_best_m1  (sss_best_m1),
      .sss_best_corr(sss_best_corr),
      .sss_norm     (sss_norm)
  );

  // Statistics passes over the stored PSS and SSS channels
  wire pass_active = (seq_state == ST_PASS);
  wire [6:0] pass_n = pass_step[6:0];
  wire pass_ant = pass_step[7];
  wire pass_x0;
  wire pass_x1;

  rfl_ssb_mseq #(
      .KIND(1)
  ) u_pass_x0 (
      .mseq_n    (pass_n),
      .mseq_shift(job_m0),
      .mseq_bit  (pass_x0)
  );

  rfl_ssb_mseq #(
      .KIND(2)
  ) u_pass_x1 (
      .mseq_n    (pass_n),
      .mseq_shift(job_m1),
      .mseq_bit  (pass_x1)
  );

  reg pass_rd_valid;
  reg pass_rd_first;
  reg pass_rd_neg;
  reg pass_rd_ram_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_rd_valid <= 1'b0;
    end else if (srst) begin
      pass_rd_valid <= 1'b0;
    end else begin
      pass_rd_valid <= pass_active && (pass_n != 7'd127);
    end
  end

  always @(posedge clk) begin
    pass_rd_first <= (pass_n == 7'd0);
    pass_rd_neg   <= (pass_kind == PASS_POWER) && (pass_x0 ^ pass_x1);
    pass_rd_ram_b <= pass_ram_b;
  end

  wire [RFL_SSB_CPLX_W-1:0] pass_rd_word = pass_rd_ram_b ? ram_b_rdata : ram_a_rdata;
  wire [RFL_SSB_CPLX_W-1:0] pass_rd_h = pass_rd_neg ? neg_iq(pass_rd_word) : pass_rd_word;

  reg stats_clear;
  reg stats_clear_slope;
  wire stats_busy;
  wire [RFL_NCELL*28-1:0] stats_pow;
  wire [RFL_NCELL*29-1:0] stats_noise;
  wire signed [29:0] stats_slope_re;
  wire signed [29:0] stats_slope_im;

  rfl_ssb_stats #(
      .NCELL (RFL_NCELL),
      .CELL_W(CELL_W)
  ) u_stats (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .s_valid          (pass_rd_valid),
      .s_cell           ({CELL_W{1'b0}}),
      .s_first          (pass_rd_first),
      .s_h              (pass_rd_h),
      .s_pow            (pass_kind == PASS_POWER),
      .s_noise          (pass_kind == PASS_POWER),
      .s_slope          (pass_kind != PASS_POWER),
      .s_lag_fine       (pass_kind == PASS_FINE),
      .stats_clear      (stats_clear),
      .stats_clear_cell ({CELL_W{1'b0}}),
      .stats_clear_slope(stats_clear_slope),
      .stats_busy       (stats_busy),
      .stats_pow        (stats_pow),
      .stats_noise      (stats_noise),
      .stats_slope_re   (stats_slope_re),
      .stats_slope_im   (stats_slope_im)
  );

  // Reference smoothing, PSS channel after symbol 0 and SSS channel after
  // the N_ID1 decision
  reg sm_start;
  wire sm_busy;
  wire sm_ren;
  wire [RAM_AW-1:0] sm_raddr;
  wire sm_wen;
  wire [RAM_AW-1:0] sm_waddr;
  wire [RFL_SSB_CPLX_W-1:0] sm_wdata;
  wire [RFL_SSB_CPLX_W-1:0] sm_rdata = smooth_b ? ram_b_rdata : ram_a_rdata;

  rfl_ssb_smooth u_smooth (
      .clk     (clk),
      .rst_n   (rst_n),
      .srst    (srst),
      .sm_start(sm_start),
      .sm_sign (smooth_b),
      .sm_m0   (job_m0),
      .sm_m1   (job_m1),
      .sm_busy (sm_busy),
      .sm_ren  (sm_ren),
      .sm_raddr(sm_raddr),
      .sm_rdata(sm_rdata),
      .sm_wen  (sm_wen),
      .sm_waddr(sm_waddr),
      .sm_wdata(sm_wdata)
  );

  // PBCH DMRS hypotheses
  reg dm_search;
  wire dm_done;
  wire dm_loaded;
  wire [RFL_SSB_IDX_W-1:0] dm_best_i;
  wire signed [28:0] dm_best_a1_re;
  wire signed [28:0] dm_best_a1_im;
  wire signed [28:0] dm_best_a3_re;
  wire signed [28:0] dm_best_a3_im;
  wire dm_ren;
  wire [RAM_AW-1:0] dm_raddr_a;
  wire [RAM_AW-1:0] dm_raddr_bc;
  wire [1:0] dm_look_bits;

  rfl_ssb_dmrs u_dmrs (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .dm_load          (1'b0),
      .dm_load_cinit    ({RFL_SEQ_CINIT_W{1'b0}}),
      .dm_loaded        (dm_loaded),
      .dm_search        (dm_search),
      .dm_nid           (job_nid),
      .dm_v             (job_v),
      .dm_done          (dm_done),
      .dm_best_i        (dm_best_i),
      .dm_best_a1_re    (dm_best_a1_re),
      .dm_best_a1_im    (dm_best_a1_im),
      .dm_best_a3_re    (dm_best_a3_re),
      .dm_best_a3_im    (dm_best_a3_im),
      .dm_ren           (dm_ren),
      .dm_raddr_a       (dm_raddr_a),
      .dm_raddr_bc      (dm_raddr_bc),
      .ram_a_rdata      (ram_a_rdata),
      .ram_b_rdata      (ram_b_rdata),
      .ram_c_rdata      (ram_c_rdata),
      .dm_look_q        (8'd0),
      .dm_look_bits     (dm_look_bits),
      .ssb_seq_req_valid(ssb_seq_req_valid),
      .seq_req_ready    (seq_req_ready),
      .ssb_seq_req_cinit(ssb_seq_req_cinit),
      .ssb_seq_req_start(ssb_seq_req_start),
      .ssb_seq_req_words(ssb_seq_req_words),
      .seq_out_valid    (seq_out_valid),
      .ssb_seq_out_ready(ssb_seq_out_ready),
      .seq_out_data     (seq_out_data),
      .seq_out_last     (seq_out_last)
  );

  // Results
  reg fin_sss;
  reg fin_search;
  reg fin_coarse_take;
  wire fin_done;
  wire fin_detected;
  wire [RFL_SSB_IDX_W-1:0] fin_index;
  wire fin_half;
  wire [RFL_TIME_W-1:0] fin_hf_time;
  wire [RFL_TIME_W-1:0] fin_ffo;
  wire [RFL_RSRP_W-1:0] fin_rsrp;
  wire [RFL_SSINR_W-1:0] fin_sinr;

  rfl_ssb_final u_final (
      .clk            (clk),
      .rst_n          (rst_n),
      .srst           (srst),
      .fin_sss        (fin_sss),
      .fin_search     (fin_search),
      .fin_meas       (1'b0),
      .fin_coarse_take(fin_coarse_take),
      .ctl_search_det (ctl_search_det),
      .ssb_mu         (ctl_ssb_mu),
      .ssb_case       (ctl_ssb_case),
      .ssb_l8         (ctl_ssb_l8),
      .sss_best_corr  (sss_best_corr),
      .sss_norm       (sss_norm),
      .stats_pow      (stats_pow[27:0]),
      .stats_noise    (stats_noise[28:0]),
      .stats_slope_re (stats_slope_re),
      .stats_slope_im (stats_slope_im),
      .dm_best_i      (dm_best_i),
      .dm_best_a1_re  (dm_best_a1_re),
      .dm_best_a1_im  (dm_best_a1_im),
      .dm_best_a3_re  (dm_best_a3_re),
      .dm_best_a3_im  (dm_best_a3_im),
      .fin_sym3_ok    (job_sym3_ok),
      .fin_eref       (job_eref),
      .fin_t_win      (job_t_win),
      .fin_rot        (job_rot),
      .fin_done       (fin_done),
      .fin_detected   (fin_detected),
      .fin_index      (fin_index),
      .fin_half       (fin_half),
      .fin_hf_time    (fin_hf_time),
      .fin_ffo        (fin_ffo),
      .fin_rsrp       (fin_rsrp),
      .fin_sinr       (fin_sinr)
  );

  rfl_ssb_cand u_cand (
      .clk             (clk),
      .rst_n           (rst_n),
      .srst            (srst),
      .ctl_ssb_mu      (ctl_ssb_mu),
      .pss_cand_valid  (pss_cand_valid),
      .pss_cand_entry  (pss_cand_entry),
      .pss_cand_pos    (pss_cand_pos),
      .pss_cand_nid2   (pss_cand_nid2),
      .pss_cand_rot    (pss_cand_rot),
      .pss_cand_metric (pss_cand_metric),
      .pss_peak_new    (pss_peak_new),
      .pss_search_busy (pss_search_busy),
      .pss_search_end  (pss_search_end),
      .cap_last_addr   (cap_last_addr),
      .cap_last_time   (cap_last_time),
      .det_idle        (det_idle),
      .det_finish      (det_finish),
      .det_detected    (job_detected),
      .det_nid         (job_nid),
      .det_index       (fin_index),
      .det_half        (fin_half),
      .det_hf_time     (fin_hf_time),
      .det_rsrp        (fin_rsrp),
      .det_sinr        (fin_sinr),
      .det_ffo         (fin_ffo),
      .cand_start      (cand_start),
      .cand_abort      (cand_abort),
      .cand_active     (cand_active),
      .cand_nid2       (cand_nid2),
      .cand_rot        (cand_rot),
      .cand_t_win      (cand_t_win),
      .ssb_res_detected(ssb_res_detected),
      .ssb_res_nid     (ssb_res_nid),
      .ssb_res_index   (ssb_res_index),
      .ssb_res_half    (ssb_res_half),
      .ssb_res_hf_time (ssb_res_hf_time),
      .ssb_res_rsrp    (ssb_res_rsrp),
      .ssb_res_sinr    (ssb_res_sinr),
      .ssb_res_ffo     (ssb_res_ffo),
      .ssb_search_done (ssb_search_done)
  );

  // Window of the requested symbol in the capture buffer
  wire [RFL_TIME_W-1:0] cap_since = cap_last_time - job_t_win;
  wire [RFL_TIME_W-1:0] cap_entries = ctl_ssb_mu ? {2'b0, cap_since[RFL_TIME_W-1:2]} :
      {3'b0, cap_since[RFL_TIME_W-1:3]};
  wire cap_behind = cap_since[RFL_TIME_W-1];
  wire [CNT_W-1:0] sym_first = (job_sym == 2'd0) ? 12'd0 : (job_sym == 2'd1) ? SYM_STEP :
      (job_sym == 2'd2) ? 12'd548 : 12'd822;
  wire [RFL_TIME_W-1:0] sym_ahead = cap_entries - {20'd0, sym_first};
  wire sym_ready = !cap_behind && !sym_ahead[RFL_TIME_W-1] && (sym_ahead >= {20'd0, SYM_TAIL});
  wire sym_gone = sym_ready && (sym_ahead >= {20'd0, CAP_DEPTH});
  wire [RFL_CAP_AW:0] pos_diff = {1'b0, cap_last_addr} - {1'b0, sym_ahead[RFL_CAP_AW-1:0]};
  wire [RFL_CAP_AW-1:0] sym_pos = pos_diff[RFL_CAP_AW] ? pos_diff[RFL_CAP_AW-1:0] + CAP_DEPTH[RFL_CAP_AW-1:0] :
      pos_diff[RFL_CAP_AW-1:0];
  wire [RFL_SSB_ROT_W-1:0] rot_step = {job_rot[7:0], 8'b0} + {job_rot[11:0], 4'b0} +
      {job_rot[14:0], 1'b0};

  // A replaced job drains its request, then the new candidate starts
  wire drain_safe = (seq_state != ST_RX) && !((seq_state == ST_SETTLE) && front_busy) &&
      !((seq_state == ST_REQ) && fft_ssb_req_ready) && (seq_state != ST_DMRS) &&
      (seq_state != ST_SSS_TEST) && (seq_state != ST_RESULT) && !stats_busy;
  assign sss_abort = job_replace && drain_safe && !cand_start && (seq_state == ST_SSS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state <= ST_IDLE;
      job_sym <= 2'd0;
      job_pending <= 1'b0;
      job_replace <= 1'b0;
      job_t_win <= {RFL_TIME_W{1'b0}};
      job_rot <= {RFL_SSB_ROT_W{1'b0}};
      job_phase <= {RFL_SSB_ROT_W{1'b0}};
      job_nid2 <= {RFL_NID2_W{1'b0}};
      job_eref_set <= 1'b0;
      job_eref <= {RFL_EXP_W{1'b0}};
      job_lost <= 1'b0;
      job_sym3_ok <= 1'b0;
      job_detected <= 1'b0;
      job_q <= 2'd0;
      job_m1 <= 7'd0;
      pass_kind <= PASS_POWER;
      pass_ram_b <= 1'b0;
      smooth_b <= 1'b0;
      stats_clear_slope <= 1'b0;
      sm_start <= 1'b0;
      pass_step <= 8'd0;
      ssb_fft_req_valid <= 1'b0;
      ssb_fft_req_pos <= {RFL_CAP_AW{1'b0}};
      ssb_fft_req_rot <= {RFL_SSB_ROT_W{1'b0}};
      ssb_fft_req_phase <= {RFL_SSB_ROT_W{1'b0}};
      sss_start <= 1'b0;
      dm_search <= 1'b0;
      fin_sss <= 1'b0;
      fin_search <= 1'b0;
      fin_coarse_take <= 1'b0;
      stats_clear <= 1'b0;
    end else if (srst) begin
      seq_state <= ST_IDLE;
      job_sym <= 2'd0;
      job_pending <= 1'b0;
      job_replace <= 1'b0;
      job_t_win <= {RFL_TIME_W{1'b0}};
      job_rot <= {RFL_SSB_ROT_W{1'b0}};
      job_phase <= {RFL_SSB_ROT_W{1'b0}};
      job_nid2 <= {RFL_NID2_W{1'b0}};
      job_eref_set <= 1'b0;
      job_eref <= {RFL_EXP_W{1'b0}};
      job_lost <= 1'b0;
      job_sym3_ok <= 1'b0;
      job_detected <= 1'b0;
      job_q <= 2'd0;
      job_m1 <= 7'd0;
      pass_kind <= PASS_POWER;
      pass_ram_b <= 1'b0;
      smooth_b <= 1'b0;
      stats_clear_slope <= 1'b0;
      sm_start <= 1'b0;
      pass_step <= 8'd0;
      ssb_fft_req_valid <= 1'b0;
      ssb_fft_req_pos <= {RFL_CAP_AW{1'b0}};
      ssb_fft_req_rot <= {RFL_SSB_ROT_W{1'b0}};
      ssb_fft_req_phase <= {RFL_SSB_ROT_W{1'b0}};
      sss_start <= 1'b0;
      dm_search <= 1'b0;
      fin_sss <= 1'b0;
      fin_search <= 1'b0;
      fin_coarse_take <= 1'b0;
      stats_clear <= 1'b0;
    end else begin
      sss_start <= 1'b0;
      dm_search <= 1'b0;
      fin_sss <= 1'b0;
      fin_search <= 1'b0;
      fin_coarse_take <= 1'b0;
      stats_clear <= 1'b0;
      stats_clear_slope <= 1'b0;
      sm_start <= 1'b0;

      if (front_eref_take) begin
        job_eref_set <= 1'b1;
        job_eref <= front_eref;
      end

      // A new or replacing candidate waits for a safe point
      if (cand_start) begin
        job_pending <= 1'b1;
        job_replace <= (seq_state != ST_IDLE);
      end else if (cand_abort) begin
        job_pending <= 1'b0;
        job_replace <= (seq_state != ST_IDLE);
      end

      if (job_replace && drain_safe && !cand_start) begin
        seq_state <= ST_IDLE;
        job_replace <= 1'b0;
        ssb_fft_req_valid <= 1'b0;
      end else begin
        case (seq_state)
          ST_IDLE: begin
            if (job_pending && !cand_start) begin
              job_pending <= 1'b0;
              seq_state <= ST_WAIT;
              job_sym <= 2'd0;
              job_t_win <= cand_t_win;
              job_rot <= cand_rot;
              job_phase <= {RFL_SSB_ROT_W{1'b0}};
              job_nid2 <= cand_nid2;
              job_eref_set <= 1'b0;
              job_lost <= 1'b0;
              job_sym3_ok <= 1'b0;
              job_detected <= 1'b0;
              job_q <= 2'd0;
              job_m1 <= 7'd0;
            end
          end
          ST_WAIT: begin
            if (sym_gone) begin
              if (job_sym == 2'd3) begin
                seq_state <= ST_DMRS;
                dm_search <= 1'b1;
              end else begin
                seq_state <= ST_RESULT;
              end
            end else if (sym_ready) begin
              seq_state <= ST_REQ;
              ssb_fft_req_valid <= 1'b1;
              ssb_fft_req_pos <= sym_pos;
              ssb_fft_req_rot <= job_rot;
              ssb_fft_req_phase <= job_phase;
            end
          end
          ST_REQ: begin
            if (fft_ssb_req_ready) begin
              ssb_fft_req_valid <= 1'b0;
              seq_state <= ST_RX;
            end
          end
          ST_RX: begin
            if (fft_ssb_skip) begin
              job_lost  <= 1'b1;
              seq_state <= ST_SETTLE;
            end else if (fft_ssb_valid && fft_ssb_last) begin
              seq_state <= ST_SETTLE;
            end
          end
          ST_SETTLE: begin
            // Let the front and the RAM writes drain
            if (!front_busy) begin
              job_phase <= job_phase + rot_step;
              if (job_lost && (job_sym != 2'd3)) begin
                seq_state <= ST_RESULT;
              end else if (job_sym == 2'd0) begin
                seq_state <= ST_SMOOTH;
                smooth_b  <= 1'b0;
                sm_start  <= 1'b1;
              end else if (job_sym == 2'd2) begin
                seq_state <= ST_SSS;
                sss_start <= 1'b1;
              end else if (job_sym == 2'd3) begin
                job_sym3_ok <= !job_lost;
                seq_state   <= ST_DMRS;
                dm_search   <= 1'b1;
              end else begin
                job_sym   <= job_sym + 1'b1;
                seq_state <= ST_WAIT;
              end
            end
          end
          ST_SSS: begin
            if (sss_done) begin
              job_q <= sss_best_q;
              job_m1 <= sss_best_m1;
              fin_sss <= 1'b1;
              seq_state <= ST_SSS_TEST;
            end
          end
          ST_SSS_TEST: begin
            if (fin_done) begin
              job_detected <= fin_detected;
              if (fin_detected) begin
                seq_state <= ST_PASS;
                pass_kind <= PASS_POWER;
                pass_ram_b <= 1'b1;
                pass_step <= 8'd0;
                stats_clear <= 1'b1;
                stats_clear_slope <= 1'b1;
              end else begin
                seq_state <= ST_FINISH;
              end
            end
          end
          ST_PASS: begin
            pass_step <= pass_step + 1'b1;
            if (pass_step == 8'hFF) begin
              if (pass_ram_b) begin
                seq_state <= ST_PASS_END;
              end else begin
                pass_ram_b <= 1'b1;
              end
            end
          end
          ST_PASS_END: begin
            if (!pass_rd_valid && !stats_busy) begin
              case (pass_kind)
                PASS_POWER: begin
                  seq_state <= ST_SMOOTH;
                  smooth_b  <= 1'b1;
                  sm_start  <= 1'b1;
                end
                PASS_COARSE: begin
                  fin_coarse_take <= 1'b1;
                  stats_clear_slope <= 1'b1;
                  pass_kind <= PASS_FINE;
                  pass_ram_b <= 1'b0;
                  pass_step <= 8'd0;
                  seq_state <= ST_PASS;
                end
                default: begin
                  job_sym   <= 2'd3;
                  seq_state <= ST_WAIT;
                end
              endcase
            end
          end
          ST_SMOOTH: begin
            if (!sm_start && !sm_busy) begin
              if (smooth_b) begin
                pass_kind  <= PASS_COARSE;
                pass_ram_b <= 1'b0;
                pass_step  <= 8'd0;
                seq_state  <= ST_PASS;
              end else begin
                job_sym   <= 2'd1;
                seq_state <= ST_WAIT;
              end
            end
          end
          ST_DMRS: begin
            if (dm_done) begin
              fin_search <= 1'b1;
              seq_state  <= ST_RESULT;
            end
          end
          ST_RESULT: begin
            if (!job_detected || fin_done) begin
              seq_state <= ST_FINISH;
            end
          end
          ST_FINISH: begin
            seq_state <= ST_IDLE;
          end
          default: seq_state <= ST_IDLE;
        endcase
      end
    end
  end

  // RAM ports by phase
  always @(*) begin
    ram_a_wen   = 1'b0;
    ram_a_waddr = {RAM_AW{1'b0}};
    ram_a_wdata = w_y;
    ram_b_wen   = 1'b0;
    ram_b_waddr = {w_ant, w_n};
    ram_b_wdata = w_y;
    ram_c_wen   = 1'b0;
    ram_c_waddr = {w_ant, w_n};
    ram_c_wdata = w_y;
    ram_a_ren   = 1'b0;
    ram_a_raddr = {RAM_AW{1'b0}};
    ram_b_ren   = 1'b0;
    ram_b_raddr = {RAM_AW{1'b0}};
    ram_c_ren   = 1'b0;
    ram_c_raddr = {RAM_AW{1'b0}};

    // Stream writes
    if (w_valid && w_band) begin
      case (w_sym)
        2'd0: begin
          ram_a_wen   = 1'b1;
          ram_a_waddr = {w_ant, w_n};
          ram_a_wdata = w_pss_neg ? neg_iq(w_y) : w_y;
        end
        2'd1: ram_c_wen = 1'b1;
        2'd2: ram_b_wen = 1'b1;
        default: begin
          ram_a_wen   = w_dm;
          ram_a_waddr = {w_ant, 2'b00, w_n[6:2]};
        end
      endcase
    end

    // In-place smoothing
    if (sm_wen) begin
      if (smooth_b) begin
        ram_b_wen   = 1'b1;
        ram_b_waddr = sm_waddr;
        ram_b_wdata = sm_wdata;
      end else begin
        ram_a_wen   = 1'b1;
        ram_a_waddr = sm_waddr;
        ram_a_wdata = sm_wdata;
      end
    end

    // Reads of the SSS search, the passes, the smoothing and the DMRS search
    if (sm_ren) begin
      ram_a_ren   = !smooth_b;
      ram_a_raddr = sm_raddr;
      ram_b_ren   = smooth_b;
      ram_b_raddr = sm_raddr;
    end else if (sss_ren) begin
      ram_a_ren   = 1'b1;
      ram_a_raddr = sss_raddr;
      ram_b_ren   = 1'b1;
      ram_b_raddr = sss_raddr;
    end else if (pass_active) begin
      ram_a_ren   = !pass_ram_b;
      ram_a_raddr = {pass_ant, pass_n};
      ram_b_ren   = pass_ram_b;
      ram_b_raddr = {pass_ant, pass_n};
    end else if (dm_ren) begin
      ram_a_ren   = 1'b1;
      ram_a_raddr = dm_raddr_a;
      ram_b_ren   = 1'b1;
      ram_b_raddr = dm_raddr_bc;
      ram_c_ren   = 1'b1;
      ram_c_raddr = dm_raddr_bc;
    end
  end

  // Connected mode is not yet built: no occasion is measured
  assign ssb_meas_valid = {RFL_NCELL{1'b0}};
  assign ssb_meas_time = {(RFL_NCELL * RFL_TIME_W) {1'b0}};
  assign ssb_meas_rsrp = {(RFL_NCELL * RFL_RSRP_W) {1'b0}};
  assign ssb_meas_sinr = {(RFL_NCELL * RFL_SSINR_W) {1'b0}};
  assign ssb_meas_count = {(RFL_NCELL * RFL_MEAS_CNT_W) {1'b0}};
  assign ssb_meas_skipped = {RFL_NCELL{1'b0}};
  assign ssb_meas_post = 1'b0;
  assign ssb_skipped = 1'b0;
  assign ssb_trk_valid = 1'b0;
  assign ssb_trk_phase = {RFL_TRK_REF_W{1'b0}};
  assign ssb_trk_slope = {RFL_TRK_REF_W{1'b0}};
  assign ssb_trk_time = {RFL_TIME_W{1'b0}};
  assign ssb_pbch_drop = 1'b0;
  assign ssb_pbch_none = 1'b0;
  assign ssb_pbch_none_ctx = {RFL_CTX_W{1'b0}};
  assign ssb_cs_valid = 1'b0;
  assign ssb_cs_kind = RFL_CS_KIND_PBCH;
  assign ssb_cs_tag = {RFL_TAG_W{1'b0}};
  assign ssb_cs_ctx = {RFL_CTX_W{1'b0}};
  assign ssb_cs_exp = {RFL_TUSER_EXP_W{1'b0}};
  assign ssb_cs_sym = {RFL_SYM_W{1'b0}};
  assign ssb_cs_sc = {RFL_SC_W{1'b0}};
  assign ssb_cs_y0 = {RFL_CPLX_W{1'b0}};
  assign ssb_cs_y1 = {RFL_CPLX_W{1'b0}};
  assign ssb_cs_h0 = {RFL_CPLX_W{1'b0}};
  assign ssb_cs_h1 = {RFL_CPLX_W{1'b0}};
  assign ssb_cs_nvar = {RFL_CS_NVAR_W{1'b0}};
  assign ssb_cs_last = 1'b0;
  assign ssb_cs_abort = 1'b0;
  assign ssb_cs_final = 1'b0;

endmodule
