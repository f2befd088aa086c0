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
    ctl_act_carrier_phase,
    ctl_ssb_mu,
    ctl_ssb_shift,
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
    sym_win_valid,
    sym_win_first,
    sym_win_last,
    sym_win_mu,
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
  // The candidate's time is not needed: windows are placed from the capture
  // writes, which give the same time at the capture's resolution
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RFL_TIME_W-1:0] pss_cand_time;
  /* verilator lint_on UNUSEDSIGNAL */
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
  input wire [31:0] ctl_act_carrier_phase;
  input wire ctl_ssb_mu;
  // Only the shift modulo 512 matters here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [15:0] ctl_ssb_shift;
  /* verilator lint_on UNUSEDSIGNAL */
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
  input wire sym_win_valid;
  input wire sym_win_first;
  input wire sym_win_last;
  input wire sym_win_mu;
  output wire ssb_fft_req_valid;
  input wire fft_ssb_req_ready;
  output wire [RFL_CAP_AW-1:0] ssb_fft_req_pos;
  output wire [RFL_SSB_ROT_W-1:0] ssb_fft_req_rot;
  output wire [RFL_SSB_ROT_W-1:0] ssb_fft_req_phase;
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
  localparam integer STATS_SETS = 2;
  localparam integer ORDER_W = RFL_NCELL * CELL_W;
  localparam integer RAM_AW = 8;
  localparam integer COR_W = 32;
  localparam integer NOISE_W = 29;
  localparam integer SLOPE_W = 30;
  localparam integer SUM_W = 29;
  localparam [1:0] PASS_POWER = 2'd0;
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

  // Sequencer and its job
  wire job_conn;
  wire [CELL_W-1:0] job_cell;
  wire [1:0] job_sym;
  wire [RFL_NID_W-1:0] job_nid;
  wire [RFL_NID2_W-1:0] job_nid2;
  wire [6:0] job_m0;
  wire [6:0] job_m1;
  wire job_eref_set;
  wire [RFL_EXP_W-1:0] job_eref;
  wire job_detected;
  wire job_sym1_ok;
  wire job_sym3_ok;
  wire [RFL_TIME_W-1:0] job_t_win;
  wire [RFL_SSB_ROT_W-1:0] job_rot;
  wire [15:0] job_ramp;
  wire [RFL_TIME_W-1:0] job_pss_time;
  wire [1:0] job_v = job_nid[1:0];
  wire [6:0] job_pss_shift = (job_nid2 == 2'd1) ? 7'd43 : (job_nid2 == 2'd2) ? 7'd86 : 7'd0;
  wire rx_take;
  wire sss_start;
  wire sss_abort;
  wire sm_start;
  wire smooth_b;
  wire pass_active;
  wire [1:0] pass_kind;
  wire pass_ram_b;
  wire [7:0] pass_step;
  wire stats_clear;
  wire stats_clear_slope;
  wire stats_clear_nbr;
  wire dm_search;
  wire dm_load;
  wire [RFL_SEQ_CINIT_W-1:0] dm_load_cinit;
  wire fin_sss;
  wire fin_search;
  wire fin_meas;
  wire fin_coarse_take;
  wire det_finish;
  wire det_idle;
  wire meas_post;
  wire meas_skip;
  wire trk_post;
  wire pb_occ_start;
  wire pb_skip;
  wire pb_occ_end;
  wire occ_end;
  wire occ_share_measured;
  wire occ_lost;

  // Shared m-sequence lookup
  wire look_front;
  wire [6:0] look_front_n;
  wire [6:0] sss_look_n;
  wire [6:0] sss_look_m0;
  wire look_x0;
  wire look_x1;

  // Front stage
  wire front_eref_take;
  wire [RFL_EXP_W-1:0] front_eref;
  wire [RFL_EXP_W-1:0] front_pss_exp;
  wire front_busy;
  wire w_valid;
  wire w_ant;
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
  wire [5:0] w_m;
  wire [7:0] w_di;

  // The mixer's phase moves by SHIFT 274 R / 4096 turns from one SSB symbol
  // to the next, 137 SHIFT / 256 (15 kHz) or / 512 (30 kHz), which is taken
  // back per symbol so that SSB symbols compare as if the mixer restarted at
  // each one. In 2^-16 turns.
  wire [8:0] shift_137 = {ctl_ssb_shift[1:0], 7'd0} + {ctl_ssb_shift[5:0], 3'd0} + ctl_ssb_shift[8:0];
  wire [15:0] sym_step = ctl_ssb_mu ? {shift_137, 7'd0} : {shift_137[7:0], 8'd0};
  wire [15:0] sym_common = (job_sym[1] ? {sym_step[14:0], 1'b0} : 16'd0) +
      (job_sym[0] ? sym_step : 16'd0);

  // Window ramp removal of connected-mode symbols
  wire dr_valid;
  wire dr_ant;
  wire [RFL_SSB_SC_W-1:0] dr_sc;
  wire [RFL_CPLX_W-1:0] dr_data;
  wire [RFL_EXP_W-1:0] dr_exp;
  wire dr_half;
  wire dr_last;
  wire dr_busy;
  wire front_stage_busy;

  rfl_ssb_derot u_derot (
      .clk      (clk),
      .rst_n    (rst_n),
      .srst     (srst),
      .dr_ramp  (job_ramp),
      .dr_common(sym_common),
      .in_valid (rx_take),
      .in_ant   (fft_ssb_ant),
      .in_sc    (fft_ssb_sc),
      .in_data  (fft_ssb_data),
      .in_exp   (fft_ssb_exp),
      .in_last  (fft_ssb_last),
      .out_valid(dr_valid),
      .out_ant  (dr_ant),
      .out_sc   (dr_sc),
      .out_data (dr_data),
      .out_exp  (dr_exp),
      .out_half (dr_half),
      .out_last (dr_last),
      .dr_busy  (dr_busy)
  );

  assign front_busy = dr_busy || front_stage_busy;

  rfl_ssb_front u_front (
      .clk            (clk),
      .rst_n          (rst_n),
      .srst           (srst),
      .fft_ssb_valid  (dr_valid),
      .fft_ssb_ant    (dr_ant),
      .fft_ssb_sc     (dr_sc),
      .fft_ssb_data   (dr_data),
      .fft_ssb_exp    (dr_exp),
      .fft_ssb_half   (dr_half),
      .fft_ssb_last   (dr_last),
      .job_sym        (job_sym),
      .job_conn       (job_conn),
      .job_cell       (job_cell),
      .job_v          (job_v),
      .job_pss_shift  (job_pss_shift),
      .look_x0_bit    (look_x0),
      .look_x1_bit    (look_x1),
      .look_front     (look_front),
      .look_front_n   (look_front_n),
      .job_eref_set   (job_eref_set),
      .job_eref       (job_eref),
      .front_eref_take(front_eref_take),
      .front_eref     (front_eref),
      .front_pss_exp  (front_pss_exp),
      .front_busy     (front_stage_busy),
      .w_valid        (w_valid),
      .w_ant          (w_ant),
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

  // Working store
  wire [RFL_SSB_CPLX_W-1:0] ram_a_rdata;
  wire [RFL_SSB_CPLX_W-1:0] ram_b_rdata;
  wire [RFL_SSB_CPLX_W-1:0] ram_c_rdata;

  // SSS correlation
  wire sss_ren;
  wire [RAM_AW-1:0] sss_raddr;
  wire sss_done;
  wire [1:0] sss_best_q;
  wire [6:0] sss_best_m1;
  wire [SUM_W-1:0] sss_best_corr;
  wire [SUM_W-1:0] sss_norm;

  rfl_ssb_sss u_sss (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .sss_start    (sss_start),
      .sss_abort    (sss_abort),
      .sss_nid2     (job_nid2),
      .sss_ren      (sss_ren),
      .sss_raddr    (sss_raddr),
      .sss_look_n   (sss_look_n),
      .sss_look_m0  (sss_look_m0),
      .sss_x0_bit   (look_x0),
      .ram_a_rdata  (ram_a_rdata),
      .ram_b_rdata  (ram_b_rdata),
      .sss_done     (sss_done),
      .sss_best_q   (sss_best_q),
      .sss_best_m1  (sss_best_m1),
      .sss_best_corr(sss_best_corr),
      .sss_norm     (sss_norm)
  );

  // Search passes over the stored PSS and SSS channels
  wire [6:0] pass_n = pass_step[6:0];
  wire pass_x0 = look_x0;
  wire pass_x1 = look_x1;
  wire pass_ant = pass_step[7];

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

  // Connected mode streams the PSS and SSS channels of every cell. The noise
  // comes from the SSS alone, because a neighbour with the same N_ID2 adds a
  // PSS that looks like channel. The slope is kept for the serving cell only.
  wire conn_stat = job_conn && w_valid && w_band && ((w_sym == 2'd0) || (w_sym == 2'd2));
  wire conn_neg = (w_sym == 2'd0) ? w_pss_neg : w_sss_neg;
  wire [5:0] fine_lag = ctl_ssb_mu ? 6'd16 : 6'd32;
  wire s_valid = job_conn ? conn_stat : pass_rd_valid;
  wire s_first = job_conn ? (w_n == 7'd0) : pass_rd_first;
  wire [RFL_SSB_CPLX_W-1:0] s_h = job_conn ? (conn_neg ? neg_iq(w_y) : w_y) : pass_rd_h;
  wire s_pow = job_conn ? (w_sym == 2'd2) : (pass_kind == PASS_POWER);
  wire s_noise = job_conn ? (w_sym == 2'd2) : (pass_kind == PASS_POWER);
  wire s_slope = job_conn ? (job_cell == 3'd0) : (pass_kind != PASS_POWER);
  wire [5:0] s_lag = (job_conn || (pass_kind == PASS_FINE)) ? fine_lag : 6'd8;

  // A search candidate's SSS channel may sit on a finer scale than its PSS
  // channel, by the exponent difference d. Its slope terms are scaled down by
  // 2^-2d so that both channels weigh in at the PSS symbol's scale.
  wire s_down = !job_conn && pass_rd_ram_b;
  wire [RFL_EXP_W-1:0] slope_exp_diff = front_pss_exp - job_eref;
  wire [4:0] stats_slope_shift = {slope_exp_diff, 1'b0};

  // Band index of the stream's DC in quarter subcarriers, 4 (64 - SHIFT / 2)
  // for a 15 kHz SSB and 4 (64 - SHIFT / 4) for 30 kHz
  reg signed [17:0] dc_q;

  always @(posedge clk) begin
    dc_q <= 18'sd256 - (ctl_ssb_mu ? {{2{ctl_ssb_shift[15]}}, ctl_ssb_shift} :
        {ctl_ssb_shift[15], ctl_ssb_shift, 1'b0});
  end

  // Power and noise come from the SSS alone, and a neighbour's result is
  // taken right after its SSS, so the serving cell and the current
  // neighbour need a set each
  wire stats_set = job_conn && (job_cell != 3'd0);
  wire stats_busy;
  wire [STATS_SETS*COR_W-1:0] stats_cor_re;
  wire [STATS_SETS*COR_W-1:0] stats_cor_im;
  wire [STATS_SETS*NOISE_W-1:0] stats_noise;
  wire [SLOPE_W-1:0] stats_slope_re;
  wire [SLOPE_W-1:0] stats_slope_im;

  rfl_ssb_stats #(
      .NCELL (STATS_SETS),
      .CELL_W(1)
  ) u_stats (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .s_valid          (s_valid),
      .s_cell           (stats_set),
      .s_first          (s_first),
      .s_h              (s_h),
      .s_pow            (s_pow),
      .s_noise          (s_noise),
      .s_slope          (s_slope),
      .s_down           (s_down),
      .s_lag            (s_lag),
      .s_dc_q           (dc_q),
      .stats_clear      (stats_clear || stats_clear_nbr),
      .stats_clear_all  (job_conn && !stats_clear_nbr),
      .stats_clear_cell (stats_clear_nbr),
      .stats_clear_slope(stats_clear_slope),
      .stats_slope_shift(stats_slope_shift),
      .stats_busy       (stats_busy),
      .stats_cor_re     (stats_cor_re),
      .stats_cor_im     (stats_cor_im),
      .stats_noise      (stats_noise),
      .stats_slope_re   (stats_slope_re),
      .stats_slope_im   (stats_slope_im)
  );

  // Reference smoothing, PSS channel after symbol 0 and SSS channel after
  // the N_ID1 decision
  wire sm_busy;
  wire sm_ren;
  wire [RAM_AW-1:0] sm_raddr;
  wire sm_wen;
  wire [RAM_AW-1:0] sm_waddr;
  wire [RFL_SSB_CPLX_W-1:0] sm_wdata;
  wire [RFL_SSB_CPLX_W-1:0] sm_rdata = smooth_b ? ram_b_rdata : ram_a_rdata;

  rfl_ssb_smooth u_smooth (
      .clk      (clk),
      .rst_n    (rst_n),
      .srst     (srst),
      .sm_start (sm_start),
      .sm_sign  (smooth_b),
      .sm_x0_bit(look_x0),
      .sm_x1_bit(look_x1),
      .sm_busy  (sm_busy),
      .sm_ren   (sm_ren),
      .sm_raddr (sm_raddr),
      .sm_rdata (sm_rdata),
      .sm_wen   (sm_wen),
      .sm_waddr (sm_waddr),
      .sm_wdata (sm_wdata)
  );

  // One lookup of x0 and x1 serves the input stage, the smoothing, the
  // passes and the SSS correlation, which never run at the same time
  wire [6:0] look_n = look_front ? look_front_n : sm_ren ? sm_raddr[6:0] :
      pass_active ? pass_n : sss_look_n;
  wire [6:0] look_m0 = sss_ren ? sss_look_m0 : job_m0;

  rfl_ssb_mseq #(
      .KIND(1)
  ) u_look_x0 (
      .mseq_n    (look_n),
      .mseq_shift(look_m0),
      .mseq_bit  (look_x0)
  );

  rfl_ssb_mseq #(
      .KIND(2)
  ) u_look_x1 (
      .mseq_n    (look_n),
      .mseq_shift(job_m1),
      .mseq_bit  (look_x1)
  );

  // PBCH DMRS: hypotheses in search, the serving cell's sequence otherwise
  wire dm_done;
  wire dm_loaded;
  wire dm_idle;
  wire [RFL_SSB_IDX_W-1:0] dm_best_i;
  wire [SUM_W-1:0] dm_best_a1_re;
  wire [SUM_W-1:0] dm_best_a1_im;
  wire [SUM_W-1:0] dm_best_a3_re;
  wire [SUM_W-1:0] dm_best_a3_im;
  wire dm_ren;
  wire [RAM_AW-1:0] dm_raddr_a;
  wire [RAM_AW-1:0] dm_raddr_b;
  wire [RAM_AW-1:0] dm_raddr_c;
  wire [SUM_W-1:0] dm_slope_re;
  wire [SUM_W-1:0] dm_slope_im;
  wire [7:0] dm_look_q;
  wire [1:0] dm_look_bits;

  rfl_ssb_dmrs u_dmrs (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .dm_load          (dm_load),
      .dm_load_cinit    (dm_load_cinit),
      .dm_loaded        (dm_loaded),
      .dm_idle          (dm_idle),
      .dm_search        (dm_search),
      .dm_nid           (job_nid),
      .dm_v             (job_v),
      .dm_wide          (!ctl_ssb_mu),
      .dm_sym1_ok       (job_sym1_ok),
      .dm_sym3_ok       (job_sym3_ok),
      .dm_done          (dm_done),
      .dm_best_i        (dm_best_i),
      .dm_best_a1_re    (dm_best_a1_re),
      .dm_best_a1_im    (dm_best_a1_im),
      .dm_best_a3_re    (dm_best_a3_re),
      .dm_best_a3_im    (dm_best_a3_im),
      .dm_slope_re      (dm_slope_re),
      .dm_slope_im      (dm_slope_im),
      .dm_ren           (dm_ren),
      .dm_raddr_a       (dm_raddr_a),
      .dm_raddr_b       (dm_raddr_b),
      .dm_raddr_c       (dm_raddr_c),
      .ram_a_rdata      (ram_a_rdata),
      .ram_b_rdata      (ram_b_rdata),
      .ram_c_rdata      (ram_c_rdata),
      .dm_look_q        (dm_look_q),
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

  // Results: the statistics of the job's cell
  wire fin_done;
  wire fin_detected;
  wire [RFL_SSB_IDX_W-1:0] fin_index;
  wire fin_half;
  wire [RFL_TIME_W-1:0] fin_hf_time;
  wire [RFL_TIME_W-1:0] fin_ffo;
  wire [RFL_SSB_ROT_W-1:0] fin_rot_refined;
  wire fin_rot_moved;
  wire [RFL_RSRP_W-1:0] fin_rsrp;
  wire [RFL_SSINR_W-1:0] fin_sinr;

  rfl_ssb_final u_final (
      .clk            (clk),
      .rst_n          (rst_n),
      .srst           (srst),
      .fin_sss        (fin_sss),
      .fin_search     (fin_search),
      .fin_meas       (fin_meas),
      .fin_coarse_take(fin_coarse_take),
      .ctl_search_det (ctl_search_det),
      .ctl_carrier_phase(ctl_act_carrier_phase),
      .ssb_mu         (ctl_ssb_mu),
      .ssb_case       (ctl_ssb_case),
      .ssb_l8         (ctl_ssb_l8),
      .sss_best_corr  (sss_best_corr),
      .sss_norm       (sss_norm),
      .stats_cor_re   (stats_cor_re[stats_set*COR_W+:COR_W]),
      .stats_cor_im   (stats_cor_im[stats_set*COR_W+:COR_W]),
      .stats_noise    (stats_noise[stats_set*NOISE_W+:NOISE_W]),
      .stats_slope_re (stats_slope_re),
      .stats_slope_im (stats_slope_im),
      .dm_best_i      (dm_best_i),
      .dm_best_a1_re  (dm_best_a1_re),
      .dm_best_a1_im  (dm_best_a1_im),
      .dm_best_a3_re  (dm_best_a3_re),
      .dm_best_a3_im  (dm_best_a3_im),
      .dm_slope_re    (dm_slope_re),
      .dm_slope_im    (dm_slope_im),
      .fin_pair_ok    (job_sym1_ok && job_sym3_ok),
      .fin_eref       (job_eref),
      .fin_t_win      (job_t_win),
      .fin_rot        (job_rot),
      .fin_done       (fin_done),
      .fin_detected   (fin_detected),
      .fin_index      (fin_index),
      .fin_half       (fin_half),
      .fin_hf_time    (fin_hf_time),
      .fin_ffo        (fin_ffo),
      .fin_rot_refined(fin_rot_refined),
      .fin_rot_moved  (fin_rot_moved),
      .fin_rsrp       (fin_rsrp),
      .fin_sinr       (fin_sinr)
  );

  // Search candidates and peak results
  wire cand_start;
  wire cand_abort;
  wire cand_active;
  wire [RFL_NID2_W-1:0] cand_nid2;
  wire [RFL_SSB_ROT_W-1:0] cand_rot;
  wire [RFL_TIME_W-1:0] cand_t_win;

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

  // Connected-mode occasions
  wire occ_start;
  wire [RFL_TIME_W-1:0] occ_t_pss;
  wire [RFL_SSB_IDX_W-1:0] occ_ibar;
  wire [RFL_NCELL-1:0] occ_cells;
  wire [ORDER_W-1:0] occ_order;
  wire occ_pbch;
  wire [RFL_CTX_W-1:0] occ_pbch_ctx;
  wire [RFL_TAG_W-1:0] occ_pbch_tag;
  wire sched_none;
  wire [RFL_CTX_W-1:0] sched_none_ctx;
  wire main_busy;
  wire main_window;
  wire [RFL_FFT_AW:0] main_left;

  rfl_ssb_sched u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .srst              (srst),
      .sched_pause       (pss_search_busy || cand_active),
      .ctl_ssb_mu        (ctl_ssb_mu),
      .ctl_ssb_case      (ctl_ssb_case),
      .ctl_ssb_l8        (ctl_ssb_l8),
      .ctl_serv_en       (ctl_serv_en),
      .ctl_serv_index    (ctl_serv_index),
      .ctl_serv_hf       (ctl_serv_hf),
      .ctl_serv_period   (ctl_serv_period),
      .ctl_nbr_en        (ctl_nbr_en),
      .ctl_ssb_share     (ctl_ssb_share),
      .ctl_slot_job      (ctl_slot_job),
      .ctl_slot_ctx      (ctl_slot_ctx),
      .ctl_ctx_desc      (ctl_ctx_desc),
      .sym_slot_start    (sym_slot_start),
      .sym_frame         (sym_frame),
      .sym_slot          (sym_slot),
      .sym_slot_time     (sym_slot_time),
      .sym_mu            (sym_mu),
      .sym_win_valid     (sym_win_valid),
      .sym_win_first     (sym_win_first),
      .sym_win_last      (sym_win_last),
      .sym_win_mu        (sym_win_mu),
      .occ_start         (occ_start),
      .occ_t_pss         (occ_t_pss),
      .occ_ibar          (occ_ibar),
      .occ_cells         (occ_cells),
      .occ_order         (occ_order),
      .occ_pbch          (occ_pbch),
      .occ_pbch_ctx      (occ_pbch_ctx),
      .occ_pbch_tag      (occ_pbch_tag),
      .occ_end           (occ_end),
      .occ_share_measured(occ_share_measured),
      .ssb_pbch_none     (sched_none),
      .ssb_pbch_none_ctx (sched_none_ctx),
      .main_busy         (main_busy),
      .main_window       (main_window),
      .main_left         (main_left)
  );

  wire pb_busy;
  wire pb_release;
  wire pb_store_busy;
  wire [RFL_EXP_W-1:0] serv_eref;
  wire meas_serv_eref_valid;
  wire [RFL_EXP_W-1:0] meas_serv_eref;

  rfl_ssb_seq u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .srst              (srst),
      .ctl_ssb_mu        (ctl_ssb_mu),
      .ctl_serv_nid      (ctl_serv_nid),
      .ctl_nbr_nid       (ctl_nbr_nid),
      .ctl_nbr_offset    (ctl_nbr_offset),
      .pss_search_busy   (pss_search_busy),
      .cand_start        (cand_start),
      .cand_abort        (cand_abort),
      .cand_nid2         (cand_nid2),
      .cand_rot          (cand_rot),
      .cand_t_win        (cand_t_win),
      .occ_start         (occ_start),
      .occ_t_pss         (occ_t_pss),
      .occ_ibar          (occ_ibar),
      .occ_cells         (occ_cells),
      .occ_order         (occ_order),
      .occ_end           (occ_end),
      .occ_share_measured(occ_share_measured),
      .occ_lost          (occ_lost),
      .cap_last_addr     (cap_last_addr),
      .cap_last_time     (cap_last_time),
      .main_busy         (main_busy),
      .main_window       (main_window),
      .main_left         (main_left),
      .ssb_fft_req_valid (ssb_fft_req_valid),
      .fft_ssb_req_ready (fft_ssb_req_ready),
      .ssb_fft_req_pos   (ssb_fft_req_pos),
      .ssb_fft_req_rot   (ssb_fft_req_rot),
      .ssb_fft_req_phase (ssb_fft_req_phase),
      .fft_ssb_skip      (fft_ssb_skip),
      .fft_ssb_valid     (fft_ssb_valid),
      .fft_ssb_last      (fft_ssb_last),
      .rx_take           (rx_take),
      .front_eref_take   (front_eref_take),
      .front_eref        (front_eref),
      .front_busy        (front_busy),
      .job_conn          (job_conn),
      .job_cell          (job_cell),
      .job_sym           (job_sym),
      .job_nid           (job_nid),
      .job_nid2          (job_nid2),
      .job_m0            (job_m0),
      .job_m1            (job_m1),
      .job_eref_set      (job_eref_set),
      .job_eref          (job_eref),
      .job_detected      (job_detected),
      .job_sym1_ok       (job_sym1_ok),
      .job_sym3_ok       (job_sym3_ok),
      .job_t_win         (job_t_win),
      .job_rot           (job_rot),
      .job_ramp          (job_ramp),
      .job_pss_time      (job_pss_time),
      .sss_start         (sss_start),
      .sss_abort         (sss_abort),
      .sss_done          (sss_done),
      .sss_best_q        (sss_best_q),
      .sss_best_m1       (sss_best_m1),
      .sm_start          (sm_start),
      .smooth_b          (smooth_b),
      .sm_busy           (sm_busy),
      .pass_active       (pass_active),
      .pass_kind         (pass_kind),
      .pass_ram_b        (pass_ram_b),
      .pass_step         (pass_step),
      .pass_rd_busy      (pass_rd_valid),
      .stats_busy        (stats_busy),
      .stats_clear       (stats_clear),
      .stats_clear_slope (stats_clear_slope),
      .stats_clear_nbr   (stats_clear_nbr),
      .dm_search         (dm_search),
      .dm_load           (dm_load),
      .dm_load_cinit     (dm_load_cinit),
      .dm_done           (dm_done),
      .dm_loaded         (dm_loaded),
      .dm_idle           (dm_idle),
      .fin_sss           (fin_sss),
      .fin_search        (fin_search),
      .fin_meas          (fin_meas),
      .fin_coarse_take   (fin_coarse_take),
      .fin_done          (fin_done),
      .fin_detected      (fin_detected),
      .fin_rot_refined   (fin_rot_refined),
      .fin_rot_moved     (fin_rot_moved),
      .det_finish        (det_finish),
      .det_idle          (det_idle),
      .meas_post         (meas_post),
      .meas_skip         (meas_skip),
      .trk_post          (trk_post),
      .pb_occ_start      (pb_occ_start),
      .pb_skip           (pb_skip),
      .pb_occ_end        (pb_occ_end),
      .pb_release        (pb_release),
      .pb_store_busy     (pb_store_busy),
      .serv_eref         (serv_eref),
      .meas_serv_eref_valid(meas_serv_eref_valid),
      .meas_serv_eref    (meas_serv_eref),
      .pb_busy           (pb_busy)
  );

  // Serving-cell PBCH, its store and its output
  wire pb_a_wen;
  wire [RAM_AW-1:0] pb_a_waddr;
  wire pb_b_wen;
  wire [RAM_AW-1:0] pb_b_waddr;
  wire [RFL_SSB_CPLX_W-1:0] pb_wdata_a;
  wire [RFL_SSB_CPLX_W-1:0] pb_wdata_b;
  wire pb_ab_ren;
  wire [RAM_AW-1:0] pb_ab_raddr;
  wire pb_c_wen;
  wire [RAM_AW-1:0] pb_c_waddr;
  wire [RFL_SSB_CPLX_W-1:0] pb_c_wdata;
  wire pb_c_ren;
  wire [RAM_AW-1:0] pb_c_raddr;
  wire [31:0] pb_trk_re;
  wire [31:0] pb_trk_im;
  wire pb_none;
  wire [RFL_CTX_W-1:0] pb_none_ctx;

  rfl_ssb_pbch u_pbch (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .pb_occ_start (pb_occ_start),
      .pb_bound     (occ_pbch),
      .pb_ctx       (occ_pbch_ctx),
      .pb_tag       (occ_pbch_tag),
      .pb_eref      (serv_eref),
      .pb_active    (job_conn && (job_cell == 3'd0)),
      .pb_skip      (pb_skip),
      .pb_occ_end   (pb_occ_end),
      .w_valid      (w_valid),
      .w_ant        (w_ant),
      .w_sym        (w_sym),
      .w_y          (w_y),
      .w_dm         (w_dm),
      .w_data       (w_data),
      .w_rb         (w_rb),
      .w_m          (w_m),
      .w_di         (w_di),
      .w_last       (w_last),
      .w_first      (w_first),
      .dm_look_q    (dm_look_q),
      .dm_look_bits (dm_look_bits),
      .pb_v         (ctl_serv_nid[1:0]),
      .pb_release   (pb_release),
      .pb_store_busy(pb_store_busy),
      .pb_a_wen     (pb_a_wen),
      .pb_a_waddr   (pb_a_waddr),
      .pb_b_wen     (pb_b_wen),
      .pb_b_waddr   (pb_b_waddr),
      .pb_wdata_a   (pb_wdata_a),
      .pb_wdata_b   (pb_wdata_b),
      .pb_ab_ren    (pb_ab_ren),
      .pb_ab_raddr  (pb_ab_raddr),
      .ram_a_rdata  (ram_a_rdata),
      .ram_b_rdata  (ram_b_rdata),
      .pb_c_wen     (pb_c_wen),
      .pb_c_waddr   (pb_c_waddr),
      .pb_c_wdata   (pb_c_wdata),
      .pb_c_ren     (pb_c_ren),
      .pb_c_raddr   (pb_c_raddr),
      .ram_c_rdata  (ram_c_rdata),
      .pb_trk_re    (pb_trk_re),
      .pb_trk_im    (pb_trk_im),
      .pb_busy      (pb_busy),
      .ssb_pbch_drop(ssb_pbch_drop),
      .pb_none      (pb_none),
      .pb_none_ctx  (pb_none_ctx),
      .ssb_cs_valid (ssb_cs_valid),
      .cs_ssb_ready (cs_ssb_ready),
      .ssb_cs_kind  (ssb_cs_kind),
      .ssb_cs_tag   (ssb_cs_tag),
      .ssb_cs_ctx   (ssb_cs_ctx),
      .ssb_cs_exp   (ssb_cs_exp),
      .ssb_cs_sym   (ssb_cs_sym),
      .ssb_cs_sc    (ssb_cs_sc),
      .ssb_cs_y0    (ssb_cs_y0),
      .ssb_cs_y1    (ssb_cs_y1),
      .ssb_cs_h0    (ssb_cs_h0),
      .ssb_cs_h1    (ssb_cs_h1),
      .ssb_cs_nvar  (ssb_cs_nvar),
      .ssb_cs_last  (ssb_cs_last),
      .ssb_cs_abort (ssb_cs_abort),
      .ssb_cs_final (ssb_cs_final)
  );

  // PBCH jobs that end without a final packet: no occasion in the slot, an
  // occasion that could not be taken, or a dropped or incomplete one. The
  // first two never meet; a third report that meets them waits a cycle.
  reg none_out;
  reg [RFL_CTX_W-1:0] none_out_ctx;
  reg none_pend_pb;
  reg [RFL_CTX_W-1:0] none_pend_pb_ctx;
  reg none_pend_sl;
  reg [RFL_CTX_W-1:0] none_pend_sl_ctx;
  wire none_new_sl = sched_none || (occ_lost && occ_pbch);
  wire [RFL_CTX_W-1:0] none_new_sl_ctx = sched_none ? sched_none_ctx : occ_pbch_ctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      none_out <= 1'b0;
      none_out_ctx <= {RFL_CTX_W{1'b0}};
      none_pend_pb <= 1'b0;
      none_pend_pb_ctx <= {RFL_CTX_W{1'b0}};
      none_pend_sl <= 1'b0;
      none_pend_sl_ctx <= {RFL_CTX_W{1'b0}};
    end else if (srst) begin
      none_out <= 1'b0;
      none_out_ctx <= {RFL_CTX_W{1'b0}};
      none_pend_pb <= 1'b0;
      none_pend_pb_ctx <= {RFL_CTX_W{1'b0}};
      none_pend_sl <= 1'b0;
      none_pend_sl_ctx <= {RFL_CTX_W{1'b0}};
    end else begin
      none_out <= none_pend_pb || none_pend_sl || none_new_sl || pb_none;
      if (none_pend_pb) begin
        none_out_ctx <= none_pend_pb_ctx;
        none_pend_pb <= pb_none;
        none_pend_sl <= none_pend_sl || none_new_sl;
      end else if (none_pend_sl) begin
        none_out_ctx <= none_pend_sl_ctx;
        none_pend_pb <= pb_none;
        none_pend_sl <= none_new_sl;
      end else if (none_new_sl) begin
        none_out_ctx <= none_new_sl_ctx;
        none_pend_pb <= pb_none;
      end else begin
        none_out_ctx <= pb_none_ctx;
      end
      if (pb_none) begin
        none_pend_pb_ctx <= pb_none_ctx;
      end
      if (none_new_sl && (none_pend_pb || none_pend_sl)) begin
        none_pend_sl_ctx <= none_new_sl_ctx;
      end
    end
  end

  assign ssb_pbch_none = none_out;
  assign ssb_pbch_none_ctx = none_out_ctx;

  // MEAS results and tracking references
  rfl_ssb_meas #(
      .REF_IN_W(32)
  ) u_meas (
      .clk             (clk),
      .rst_n           (rst_n),
      .srst            (srst),
      .meas_post       (meas_post),
      .meas_cell       (job_cell),
      .meas_skip       (meas_skip),
      .meas_time       (job_pss_time),
      .meas_rsrp       (fin_rsrp),
      .meas_sinr       (fin_sinr),
      .trk_post        (trk_post),
      .trk_time        (job_pss_time),
      .trk_phase_re    (pb_trk_re),
      .trk_phase_im    (pb_trk_im),
      .trk_slope_re    ({{2{stats_slope_re[SLOPE_W-1]}}, stats_slope_re}),
      .trk_slope_im    ({{2{stats_slope_im[SLOPE_W-1]}}, stats_slope_im}),
      .ssb_meas_valid  (ssb_meas_valid),
      .ssb_meas_time   (ssb_meas_time),
      .ssb_meas_rsrp   (ssb_meas_rsrp),
      .ssb_meas_sinr   (ssb_meas_sinr),
      .ssb_meas_count  (ssb_meas_count),
      .ssb_meas_skipped(ssb_meas_skipped),
      .ssb_meas_post   (ssb_meas_post),
      .ssb_skipped     (ssb_skipped),
      .ssb_trk_valid   (ssb_trk_valid),
      .ssb_trk_phase   (ssb_trk_phase),
      .ssb_trk_slope   (ssb_trk_slope),
      .ssb_trk_time    (ssb_trk_time),
      .meas_serv_eref_valid(meas_serv_eref_valid),
      .meas_serv_eref  (meas_serv_eref)
  );

  // Working store and the users of its ports
  rfl_ssb_store u_store (
      .clk          (clk),
      .job_conn     (job_conn),
      .search_wide  (!ctl_ssb_mu),
      .pb_store_busy(pb_store_busy),
      .pb_a_wen     (pb_a_wen),
      .pb_a_waddr   (pb_a_waddr),
      .pb_wdata_a   (pb_wdata_a),
      .pb_b_wen     (pb_b_wen),
      .pb_b_waddr   (pb_b_waddr),
      .pb_wdata_b   (pb_wdata_b),
      .pb_ab_ren    (pb_ab_ren),
      .pb_ab_raddr  (pb_ab_raddr),
      .pb_c_wen     (pb_c_wen),
      .pb_c_waddr   (pb_c_waddr),
      .pb_c_wdata   (pb_c_wdata),
      .pb_c_ren     (pb_c_ren),
      .pb_c_raddr   (pb_c_raddr),
      .w_valid      (w_valid),
      .w_band       (w_band),
      .w_sym        (w_sym),
      .w_dm         (w_dm),
      .w_ant        (w_ant),
      .w_n          (w_n),
      .w_m          (w_m),
      .w_y          (w_y),
      .w_h0         (w_pss_neg ? neg_iq(w_y) : w_y),
      .smooth_b     (smooth_b),
      .sm_wen       (sm_wen),
      .sm_waddr     (sm_waddr),
      .sm_wdata     (sm_wdata),
      .sm_ren       (sm_ren),
      .sm_raddr     (sm_raddr),
      .sss_ren      (sss_ren),
      .sss_raddr    (sss_raddr),
      .pass_active  (pass_active),
      .pass_ram_b   (pass_ram_b),
      .pass_ant     (pass_ant),
      .pass_n       (pass_n),
      .dm_ren       (dm_ren),
      .dm_raddr_a   (dm_raddr_a),
      .dm_raddr_b   (dm_raddr_b),
      .dm_raddr_c   (dm_raddr_c),
      .ram_a_rdata  (ram_a_rdata),
      .ram_b_rdata  (ram_b_rdata),
      .ram_c_rdata  (ram_c_rdata)
  );

endmodule
