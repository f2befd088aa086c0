// Rafaela-OFDM inner receiver

module rfl_top (
    input  wire        clk,
    input  wire        rst_n,
    // Sample input, both antennas
    input  wire        in_valid,
    input  wire [15:0] in_a0_i,
    input  wire [15:0] in_a0_q,
    input  wire [15:0] in_a1_i,
    input  wire [15:0] in_a1_q,
    // APB4 configuration
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    input  wire [ 2:0] apb_pprot,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,
    // Data stream
    output wire        m_data_tvalid,
    input  wire        m_data_tready,
    output wire [63:0] m_data_tdata,
    output wire        m_data_tlast,
    output wire [15:0] m_data_tuser,
    // Control stream
    output wire        m_ctrl_tvalid,
    output wire [63:0] m_ctrl_tdata,
    output wire        m_ctrl_tlast,
    output wire [15:0] m_ctrl_tuser,
    input  wire        m_ctrl_tready,
    // Interrupt
    output wire        irq
);

  `include "rfl_defs.vh"
  `include "rfl_regs.vh"

  localparam integer SEQ_USERS = 3;

  // Reset release
  wire rst_n_sync;

  rfl_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // Control outputs
  wire                                ctl_srst;
  wire [                         3:0] ctl_ing_dc_shift;
  wire                                ctl_ing_dc_freeze;
  wire [                         2:0] ctl_ing_gain;
  wire [                         4:0] ctl_ing_pwr_log2;
  wire [                        31:0] ctl_ing_nco_freq;
  wire                                ctl_grid_start;
  wire [              RFL_TIME_W-1:0] ctl_grid_time;
  wire [             RFL_FRAME_W-1:0] ctl_grid_frame;
  wire [              RFL_SLOT_W-1:0] ctl_grid_slot;
  wire                                ctl_act_mu;
  wire [               RFL_WIN_W-1:0] ctl_act_win;
  wire [           RFL_WSET_N*16-1:0] ctl_nbias;
  wire                                ctl_commit_req;
  wire [               RFL_WIN_W-1:0] ctl_prog_win;
  wire                                ctl_carrier_req;
  wire                                ctl_prog_mu;
  wire                                ctl_slip_req;
  wire                                ctl_slip_late;
  wire                                ctl_slot_job;
  wire [               RFL_CTX_W-1:0] ctl_slot_ctx;
  wire [                RFL_NSYM-1:0] ctl_slot_need;
  wire [        RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  wire [                RFL_NCTX-1:0] ctl_ctx_valid;
  wire [                RFL_NCTX-1:0] ctl_ctx_abort;
  wire                                ctl_job_start;
  wire [               RFL_CTX_W-1:0] ctl_job_ctx;
  wire                                ctl_attach;
  wire [               RFL_CTX_W-1:0] ctl_attach_ctx;
  wire                                ctl_attach_expire;
  wire [               RFL_CTX_W-1:0] ctl_attach_expire_ctx;
  wire                                ctl_wcoef_we;
  wire                                ctl_wcoef_re;
  wire [            RFL_WCOEF_AW-1:0] ctl_wcoef_addr;
  wire [             RFL_WCOEF_W-1:0] ctl_wcoef_wdata;  // Control to tracking
  wire [                        31:0] ctl_act_carrier_phase;
  wire                                ctl_trk_freq_en;
  wire                                ctl_trk_time_en;
  wire                                ctl_trk_phase_en;
  wire [                         3:0] ctl_trk_kf_p;
  wire [                         3:0] ctl_trk_kf_i;
  wire [                         3:0] ctl_trk_kt_p;
  wire [                         3:0] ctl_trk_kt_i;
  wire [                         3:0] ctl_trk_kf_l;
  wire [                         3:0] ctl_trk_lock_th;
  wire [                        15:0] ctl_trk_hold;
  wire [                        15:0] ctl_trk_tlimit;

  // Control to the SSB path
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                ctl_ssb_mu;
  wire [                         1:0] ctl_ssb_case;
  wire                                ctl_ssb_l8;
  wire [                        15:0] ctl_ssb_shift;
  wire                                ctl_search_start;
  wire [                        23:0] ctl_search_len;
  wire [                        15:0] ctl_search_thresh;
  wire [                         7:0] ctl_search_spacing;
  wire [                        15:0] ctl_search_det;
  wire                                ctl_serv_en;
  wire [               RFL_NID_W-1:0] ctl_serv_nid;
  wire [           RFL_SSB_IDX_W-1:0] ctl_serv_index;
  wire                                ctl_serv_hf;
  wire [                         2:0] ctl_serv_period;
  wire [                         3:0] ctl_ssb_share;
  wire [                RFL_NNBR-1:0] ctl_nbr_en;
  wire [      RFL_NNBR*RFL_NID_W-1:0] ctl_nbr_nid;
  wire [             RFL_NNBR*16-1:0] ctl_nbr_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  // Tracking outputs
  wire [                        31:0] trk_freq;
  wire [                        31:0] trk_drift;
  wire [                        31:0] trk_time;
  wire [                        31:0] trk_tdrift;
  wire                                trk_hold;
  wire                                trk_lost;
  wire                                trk_unlock;
  wire                                trk_locked;
  wire [                        15:0] trk_slips;
  wire                                trk_lost_ev;
  wire                                trk_unlock_ev;
  wire                                trk_freq_update;
  wire                                trk_slip_req;
  wire                                trk_slip_late;
  wire [         RFL_TRK_PHASE_W-1:0] trk_rec_phase;
  wire [          RFL_TRK_TIME_W-1:0] trk_rec_window;

  // PSS search outputs
  wire                                pss_cap_wr;
  wire [              RFL_CAP_AW-1:0] pss_cap_wr_addr;
  wire [              RFL_TIME_W-1:0] pss_cap_wr_time;
  wire [        2*RFL_SSB_CPLX_W-1:0] pss_cap_rd_data;
  wire                                pss_cand_valid;
  wire [              RFL_PEAK_W-1:0] pss_cand_entry;
  wire [              RFL_TIME_W-1:0] pss_cand_time;
  wire [              RFL_CAP_AW-1:0] pss_cand_pos;
  wire [              RFL_NID2_W-1:0] pss_cand_nid2;
  wire [           RFL_SSB_ROT_W-1:0] pss_cand_rot;
  wire [            RFL_METRIC_W-1:0] pss_cand_metric;
  wire [               RFL_NPEAK-1:0] pss_peak_valid;
  wire [    RFL_NPEAK*RFL_TIME_W-1:0] pss_peak_time;
  wire [    RFL_NPEAK*RFL_NID2_W-1:0] pss_peak_nid2;
  wire [    RFL_NPEAK*RFL_TIME_W-1:0] pss_peak_ffo;
  wire [  RFL_NPEAK*RFL_METRIC_W-1:0] pss_peak_metric;
  wire [               RFL_NPEAK-1:0] pss_peak_new;
  wire                                pss_search_busy;
  wire                                pss_search_end;

  // SSB detection outputs
  wire                                ssb_fft_req_valid;
  wire [              RFL_CAP_AW-1:0] ssb_fft_req_pos;
  wire [           RFL_SSB_ROT_W-1:0] ssb_fft_req_rot;
  wire [           RFL_SSB_ROT_W-1:0] ssb_fft_req_phase;
  wire                                ssb_seq_req_valid;
  wire [         RFL_SEQ_CINIT_W-1:0] ssb_seq_req_cinit;
  wire [         RFL_SEQ_START_W-1:0] ssb_seq_req_start;
  wire [         RFL_SEQ_WORDS_W-1:0] ssb_seq_req_words;
  wire                                ssb_seq_out_ready;
  wire [               RFL_NPEAK-1:0] ssb_res_detected;
  wire [     RFL_NPEAK*RFL_NID_W-1:0] ssb_res_nid;
  wire [ RFL_NPEAK*RFL_SSB_IDX_W-1:0] ssb_res_index;
  wire [               RFL_NPEAK-1:0] ssb_res_half;
  wire [    RFL_NPEAK*RFL_TIME_W-1:0] ssb_res_hf_time;
  wire [    RFL_NPEAK*RFL_RSRP_W-1:0] ssb_res_rsrp;
  wire [   RFL_NPEAK*RFL_SSINR_W-1:0] ssb_res_sinr;
  wire [    RFL_NPEAK*RFL_TIME_W-1:0] ssb_res_ffo;
  wire                                ssb_search_done;
  wire [               RFL_NCELL-1:0] ssb_meas_valid;
  wire [    RFL_NCELL*RFL_TIME_W-1:0] ssb_meas_time;
  wire [    RFL_NCELL*RFL_RSRP_W-1:0] ssb_meas_rsrp;
  wire [   RFL_NCELL*RFL_SSINR_W-1:0] ssb_meas_sinr;
  wire [RFL_NCELL*RFL_MEAS_CNT_W-1:0] ssb_meas_count;
  wire [               RFL_NCELL-1:0] ssb_meas_skipped;
  wire                                ssb_meas_post;
  wire                                ssb_skipped;
  wire                                ssb_trk_valid;
  wire [           RFL_TRK_REF_W-1:0] ssb_trk_phase;
  wire [           RFL_TRK_REF_W-1:0] ssb_trk_slope;
  wire [              RFL_TIME_W-1:0] ssb_trk_time;
  wire                                ssb_pbch_drop;
  wire                                ssb_pbch_none;
  wire [               RFL_CTX_W-1:0] ssb_pbch_none_ctx;
  wire                                ssb_cs_valid;
  wire [        RFL_TUSER_KIND_W-1:0] ssb_cs_kind;
  wire [               RFL_TAG_W-1:0] ssb_cs_tag;
  wire [               RFL_CTX_W-1:0] ssb_cs_ctx;
  wire [         RFL_TUSER_EXP_W-1:0] ssb_cs_exp;
  wire [               RFL_SYM_W-1:0] ssb_cs_sym;
  wire [                RFL_SC_W-1:0] ssb_cs_sc;
  wire [              RFL_CPLX_W-1:0] ssb_cs_y0;
  wire [              RFL_CPLX_W-1:0] ssb_cs_y1;
  wire [              RFL_CPLX_W-1:0] ssb_cs_h0;
  wire [              RFL_CPLX_W-1:0] ssb_cs_h1;
  wire [           RFL_CS_NVAR_W-1:0] ssb_cs_nvar;
  wire                                ssb_cs_last;
  wire                                ssb_cs_abort;
  wire                                ssb_cs_final;

  // PDCCH estimation
  wire                                buf_pdc_valid;
  wire                                pdc_buf_ready;
  wire [             RFL_BSLOT_W-1:0] buf_pdc_slot;
  wire [               RFL_CTX_W-1:0] buf_pdc_ctx;
  wire [               RFL_SYM_W-1:0] buf_pdc_sym;
  wire                                buf_pdc_cs;
  wire [               RFL_EXP_W-1:0] buf_pdc_exp0;
  wire [               RFL_EXP_W-1:0] buf_pdc_exp1;
  wire                                buf_pdc_final;
  wire                                pdc_buf_done;
  wire                                pdc_rb_req;
  wire [             RFL_BSLOT_W-1:0] pdc_rb_slot;
  wire [                RFL_SC_W-1:0] pdc_rb_sc;
  wire                                buf_pdc_rb_gnt;
  wire                                buf_pdc_rb_rvalid;
  wire [              RFL_CPLX_W-1:0] buf_pdc_rb_y0;
  wire [              RFL_CPLX_W-1:0] buf_pdc_rb_y1;
  wire                                pdc_seq_req_valid;
  wire [         RFL_SEQ_CINIT_W-1:0] pdc_seq_req_cinit;
  wire [         RFL_SEQ_START_W-1:0] pdc_seq_req_start;
  wire [         RFL_SEQ_WORDS_W-1:0] pdc_seq_req_words;
  wire                                pdc_seq_out_ready;
  wire                                che_cs_valid;
  wire [        RFL_TUSER_KIND_W-1:0] che_cs_kind;
  wire [               RFL_TAG_W-1:0] che_cs_tag;
  wire [               RFL_CTX_W-1:0] che_cs_ctx;
  wire [         RFL_TUSER_EXP_W-1:0] che_cs_exp;
  wire [               RFL_SYM_W-1:0] che_cs_sym;
  wire [                RFL_SC_W-1:0] che_cs_sc;
  wire [              RFL_CPLX_W-1:0] che_cs_y0;
  wire [              RFL_CPLX_W-1:0] che_cs_y1;
  wire [              RFL_CPLX_W-1:0] che_cs_h0;
  wire [              RFL_CPLX_W-1:0] che_cs_h1;
  wire [           RFL_CS_NVAR_W-1:0] che_cs_nvar;
  wire                                che_cs_last;
  wire                                che_cs_abort;
  wire                                che_cs_final;
  wire                                pdc_none;
  wire [               RFL_CTX_W-1:0] pdc_none_ctx;
  wire [ RFL_NCTX*RFL_BEAT_CNT_W-1:0] pdc_cs_beats;

  // Control-stream output stage
  wire                                cs_ssb_ready;
  wire                                cs_che_ready;
  wire                                cs_final_done;
  wire [               RFL_CTX_W-1:0] cs_final_ctx;
  wire [        RFL_TUSER_KIND_W-1:0] cs_final_kind;
  wire                                cs_out_idle;

  // Ingress outputs
  wire                                ing_smp_valid;
  wire [              RFL_CPLX_W-1:0] ing_smp_a0;
  wire [              RFL_CPLX_W-1:0] ing_smp_a1;
  wire [              RFL_TIME_W-1:0] ing_smp_time;
  wire [              RFL_TIME_W-1:0] ing_time;
  wire                                ing_overrun;
  wire [                        31:0] ing_drops;
  wire [                        31:0] ing_dc_est0;
  wire [                        31:0] ing_dc_est1;
  wire [                        31:0] ing_pwr0;
  wire [                        31:0] ing_pwr1;
  wire [                        15:0] ing_clip0;
  wire [                        15:0] ing_clip1;
  wire                                ing_pwr_ready;

  // Symbol timing outputs
  wire                                sym_win_valid;
  wire [              RFL_CPLX_W-1:0] sym_win_a0;
  wire [              RFL_CPLX_W-1:0] sym_win_a1;
  wire [              RFL_FFT_AW-1:0] sym_win_idx;
  wire                                sym_win_first;
  wire                                sym_win_last;
  wire [               RFL_SYM_W-1:0] sym_win_sym;
  wire [              RFL_SLOT_W-1:0] sym_win_slot;
  wire [               RFL_CTX_W-1:0] sym_win_ctx;
  wire                                sym_win_mu;
  wire                                sym_slot_start;
  wire [             RFL_FRAME_W-1:0] sym_frame;
  wire [              RFL_SLOT_W-1:0] sym_slot;
  wire [               RFL_SYM_W-1:0] sym_sym;
  wire                                sym_sym_end;
  wire [               RFL_SYM_W-1:0] sym_end_sym;
  wire [              RFL_TIME_W-1:0] sym_slot_time;
  wire                                sym_grid_run;
  wire                                sym_grid_armed;
  wire                                sym_grid_started;
  wire                                sym_commit_take;
  wire                                sym_carrier_take;
  wire                                sym_mu;
  wire [                         3:0] sym_slip_pending;

  // Ingress and symbol timing to tracking
  wire [                        15:0] ing_smp_carrier;
  wire                                sym_slip_take;
  wire                                sym_slip_take_late;
  wire                                sym_cp_end;
  wire [               RFL_SYM_W-1:0] sym_cp_end_sym;
  wire [               RFL_CTX_W-1:0] sym_cp_end_ctx;
  wire                                sym_cp_end_job;
  wire [                        15:0] sym_cp_end_carrier;
  wire                                sym_cpc_valid;
  wire                                sym_cpc_mu;
  wire [                        31:0] sym_cpc_value;
  // Time stamps that only the checkers and tests look at
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              RFL_TIME_W-1:0] sym_cp_end_time;
  wire [               RFL_SYM_W-1:0] sym_cpc_sym;
  /* verilator lint_on UNUSEDSIGNAL */

  // FFT outputs
  wire                                fft_slot_req;
  wire [               RFL_CTX_W-1:0] fft_slot_ctx;
  wire [               RFL_SYM_W-1:0] fft_slot_sym;
  wire                                fft_wr_valid;
  wire [             RFL_BSLOT_W-1:0] fft_wr_slot;
  wire                                fft_wr_ant;
  wire [                RFL_SC_W-1:0] fft_wr_sc;
  wire [              RFL_CPLX_W-1:0] fft_wr_data;
  wire                                fft_sym_done;
  wire [             RFL_BSLOT_W-1:0] fft_done_slot;
  wire [               RFL_EXP_W-1:0] fft_done_exp0;
  wire [               RFL_EXP_W-1:0] fft_done_exp1;
  wire                                fft_drop;
  wire [               RFL_CTX_W-1:0] fft_drop_ctx;
  // SSB jobs of the FFT
  wire                                fft_cap_rd_en;
  wire [              RFL_CAP_AW-1:0] fft_cap_rd_addr;
  wire                                fft_ssb_req_ready;
  wire                                fft_ssb_skip;
  wire                                fft_ssb_valid;
  wire                                fft_ssb_ant;
  wire [            RFL_SSB_SC_W-1:0] fft_ssb_sc;
  wire [              RFL_CPLX_W-1:0] fft_ssb_data;
  wire [               RFL_EXP_W-1:0] fft_ssb_exp;
  wire                                fft_ssb_last;

  // Buffer outputs
  wire                                buf_slot_ready;
  wire [             RFL_BSLOT_W-1:0] buf_slot_id;
  wire                                buf_che_valid;
  wire [             RFL_BSLOT_W-1:0] buf_che_slot;
  wire [               RFL_CTX_W-1:0] buf_che_ctx;
  wire [               RFL_SYM_W-1:0] buf_che_sym;
  wire [              RFL_ESET_W-1:0] buf_che_set;
  wire [               RFL_EXP_W-1:0] buf_che_exp0;
  wire [               RFL_EXP_W-1:0] buf_che_exp1;
  wire                                buf_rb_gnt;
  wire                                buf_rb_rvalid;
  wire [              RFL_CPLX_W-1:0] buf_rb_rdata;
  wire [    RFL_NESET*RFL_CPLX_W-1:0] buf_es_rdata;
  wire                                buf_re_valid;
  wire                                buf_re_kind;
  wire                                buf_re_abort;
  wire                                buf_re_last;
  wire [               RFL_CTX_W-1:0] buf_re_ctx;
  wire [               RFL_SYM_W-1:0] buf_re_sym;
  wire [                RFL_SC_W-1:0] buf_re_sc;
  wire [              RFL_ESET_W-1:0] buf_re_set;
  wire                                buf_re_set_last;
  wire [              RFL_CPLX_W-1:0] buf_re_y0;
  wire [              RFL_CPLX_W-1:0] buf_re_y1;
  wire [               RFL_EXP_W-1:0] buf_re_exp0;
  wire [               RFL_EXP_W-1:0] buf_re_exp1;

  // Channel estimation outputs
  wire                                che_buf_ready;
  wire                                che_buf_done;
  wire                                che_rb_req;
  wire [             RFL_BSLOT_W-1:0] che_rb_slot;
  wire                                che_rb_ant;
  wire [                RFL_SC_W-1:0] che_rb_sc;
  wire [               RFL_NESET-1:0] che_es_en;
  wire [               RFL_NESET-1:0] che_es_we;
  wire [    RFL_NESET*RFL_EST_AW-1:0] che_es_addr;
  wire [    RFL_NESET*RFL_CPLX_W-1:0] che_es_wdata;
  wire                                che_re_ready;
  wire                                che_set_free;
  wire [              RFL_ESET_W-1:0] che_set_free_id;
  wire                                che_wcoef_rvalid;
  wire [             RFL_WCOEF_W-1:0] che_wcoef_rdata;
  wire                                che_eq_valid;
  wire                                che_eq_kind;
  wire                                che_eq_abort;
  wire                                che_eq_last;
  wire [               RFL_CTX_W-1:0] che_eq_ctx;
  wire [               RFL_SYM_W-1:0] che_eq_sym;
  wire [                RFL_SC_W-1:0] che_eq_sc;
  wire [              RFL_CPLX_W-1:0] che_eq_y0;
  wire [              RFL_CPLX_W-1:0] che_eq_y1;
  wire [               RFL_EXP_W-1:0] che_eq_yexp0;
  wire [               RFL_EXP_W-1:0] che_eq_yexp1;
  wire [            2*RFL_HVAL_W-1:0] che_eq_h0;
  wire [            2*RFL_HVAL_W-1:0] che_eq_h1;
  wire [              RFL_HEXP_W-1:0] che_eq_hexp;
  wire [              RFL_NVAR_W-1:0] che_eq_nvar;
  wire [              RFL_NEXP_W-1:0] che_eq_nexp;
  wire [            2*RFL_HVAL_W-1:0] che_eq_h2;
  wire [            2*RFL_HVAL_W-1:0] che_eq_h3;
  wire [              RFL_NCOV_W-1:0] che_eq_r00;
  wire [              RFL_NCOV_W-1:0] che_eq_r11;
  wire [            2*RFL_NCOV_W-1:0] che_eq_r01;
  wire [               RFL_SYM_W-1:0] che_eq_dsym;  // Tracking measurements
  wire                                che_trk_valid;
  wire [               RFL_CTX_W-1:0] che_trk_ctx;
  wire [               RFL_SYM_W-1:0] che_trk_sym;
  wire [            2*RFL_HVAL_W-1:0] che_trk_slope;
  wire                                che_trk_dphase_valid;
  wire [            2*RFL_HVAL_W-1:0] che_trk_dphase;
  wire [               RFL_SYM_W-1:0] che_trk_dsym_prev;
  wire                                che_trk_rec_req;
  wire [               RFL_CTX_W-1:0] che_trk_rec_ctx;
  wire [               RFL_SYM_W-1:0] che_trk_rec_sym;
  wire                                trk_che_rec_gnt;
  wire [          RFL_TRK_TIME_W-1:0] trk_che_rec_window;
  wire                                che_seq_req_valid;
  wire [                        30:0] che_seq_req_cinit;
  wire [                        16:0] che_seq_req_start;
  wire [                         6:0] che_seq_req_words;
  wire                                che_seq_out_ready;

  // Sequence generator outputs
  wire [               SEQ_USERS-1:0] seq_req_ready;
  wire [               SEQ_USERS-1:0] seq_out_valid;
  wire [                        23:0] seq_out_data;
  wire                                seq_out_last;

  // Equalizer outputs
  wire                                eq_che_ready;
  wire                                eq_job_done;
  wire [               RFL_CTX_W-1:0] eq_job_ctx;
  wire                                eq_job_aborted;
  wire [          RFL_BEAT_CNT_W-1:0] eq_job_beats;
  wire                                eq_out_idle;
  wire                                eq_trk_rd_en;
  wire [               RFL_CTX_W-1:0] eq_trk_rd_ctx;
  wire [               RFL_SYM_W-1:0] eq_trk_rd_sym;

  // Control, registers and jobs
  rfl_control u_control (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_pprot            (apb_pprot),
      .apb_prdata           (apb_prdata),
      .apb_pready           (apb_pready),
      .apb_pslverr          (apb_pslverr),
      .irq                  (irq),
      .ctl_srst             (ctl_srst),
      .ctl_ing_dc_shift     (ctl_ing_dc_shift),
      .ctl_ing_dc_freeze    (ctl_ing_dc_freeze),
      .ctl_ing_gain         (ctl_ing_gain),
      .ctl_ing_pwr_log2     (ctl_ing_pwr_log2),
      .ctl_ing_nco_freq     (ctl_ing_nco_freq),
      .ctl_grid_start       (ctl_grid_start),
      .ctl_grid_time        (ctl_grid_time),
      .ctl_grid_frame       (ctl_grid_frame),
      .ctl_grid_slot        (ctl_grid_slot),
      .ctl_act_mu           (ctl_act_mu),
      .ctl_act_win          (ctl_act_win),
      .ctl_act_carrier_phase(ctl_act_carrier_phase),
      .ctl_nbias            (ctl_nbias),
      .ctl_trk_freq_en      (ctl_trk_freq_en),
      .ctl_trk_time_en      (ctl_trk_time_en),
      .ctl_trk_phase_en     (ctl_trk_phase_en),
      .ctl_trk_kf_p         (ctl_trk_kf_p),
      .ctl_trk_kf_i         (ctl_trk_kf_i),
      .ctl_trk_kt_p         (ctl_trk_kt_p),
      .ctl_trk_kt_i         (ctl_trk_kt_i),
      .ctl_trk_kf_l         (ctl_trk_kf_l),
      .ctl_trk_lock_th      (ctl_trk_lock_th),
      .ctl_trk_hold         (ctl_trk_hold),
      .ctl_trk_tlimit       (ctl_trk_tlimit),
      .trk_freq             (trk_freq),
      .trk_drift            (trk_drift),
      .trk_time             (trk_time),
      .trk_tdrift           (trk_tdrift),
      .trk_hold             (trk_hold),
      .trk_lost             (trk_lost),
      .trk_unlock           (trk_unlock),
      .trk_locked           (trk_locked),
      .trk_slips            (trk_slips),
      .trk_lost_ev          (trk_lost_ev),
      .trk_unlock_ev        (trk_unlock_ev),
      .ctl_ssb_mu           (ctl_ssb_mu),
      .ctl_ssb_case         (ctl_ssb_case),
      .ctl_ssb_l8           (ctl_ssb_l8),
      .ctl_ssb_shift        (ctl_ssb_shift),
      .ctl_search_start     (ctl_search_start),
      .ctl_search_len       (ctl_search_len),
      .ctl_search_thresh    (ctl_search_thresh),
      .ctl_search_spacing   (ctl_search_spacing),
      .ctl_search_det       (ctl_search_det),
      .ctl_serv_en          (ctl_serv_en),
      .ctl_serv_nid         (ctl_serv_nid),
      .ctl_serv_index       (ctl_serv_index),
      .ctl_serv_hf          (ctl_serv_hf),
      .ctl_serv_period      (ctl_serv_period),
      .ctl_ssb_share        (ctl_ssb_share),
      .ctl_nbr_en           (ctl_nbr_en),
      .ctl_nbr_nid          (ctl_nbr_nid),
      .ctl_nbr_offset       (ctl_nbr_offset),
      .pss_peak_valid       (pss_peak_valid),
      .pss_peak_time        (pss_peak_time),
      .pss_peak_nid2        (pss_peak_nid2),
      .pss_peak_ffo         (pss_peak_ffo),
      .ssb_res_ffo          (ssb_res_ffo),
      .pss_peak_metric      (pss_peak_metric),
      .pss_search_busy      (pss_search_busy),
      .ssb_res_detected     (ssb_res_detected),
      .ssb_res_nid          (ssb_res_nid),
      .ssb_res_index        (ssb_res_index),
      .ssb_res_half         (ssb_res_half),
      .ssb_res_hf_time      (ssb_res_hf_time),
      .ssb_res_rsrp         (ssb_res_rsrp),
      .ssb_res_sinr         (ssb_res_sinr),
      .ssb_search_done      (ssb_search_done),
      .ssb_meas_valid       (ssb_meas_valid),
      .ssb_meas_time        (ssb_meas_time),
      .ssb_meas_rsrp        (ssb_meas_rsrp),
      .ssb_meas_sinr        (ssb_meas_sinr),
      .ssb_meas_count       (ssb_meas_count),
      .ssb_meas_skipped     (ssb_meas_skipped),
      .ssb_meas_post        (ssb_meas_post),
      .ssb_skipped          (ssb_skipped),
      .ssb_pbch_drop        (ssb_pbch_drop),
      .ssb_pbch_none        (ssb_pbch_none),
      .ssb_pbch_none_ctx    (ssb_pbch_none_ctx),
      .cs_final_done        (cs_final_done),
      .cs_final_ctx         (cs_final_ctx),
      .cs_final_kind        (cs_final_kind),
      .cs_out_idle          (cs_out_idle),
      .pdc_none             (pdc_none),
      .pdc_none_ctx         (pdc_none_ctx),
      .pdc_cs_beats         (pdc_cs_beats),
      .ctl_commit_req       (ctl_commit_req),
      .ctl_prog_win         (ctl_prog_win),
      .ctl_carrier_req      (ctl_carrier_req),
      .ctl_prog_mu          (ctl_prog_mu),
      .ctl_slip_req         (ctl_slip_req),
      .ctl_slip_late        (ctl_slip_late),
      .ctl_slot_job         (ctl_slot_job),
      .ctl_slot_ctx         (ctl_slot_ctx),
      .ctl_slot_need        (ctl_slot_need),
      .ctl_ctx_desc         (ctl_ctx_desc),
      .ctl_ctx_valid        (ctl_ctx_valid),
      .ctl_ctx_abort        (ctl_ctx_abort),
      .ctl_job_start        (ctl_job_start),
      .ctl_job_ctx          (ctl_job_ctx),
      .ctl_attach           (ctl_attach),
      .ctl_attach_ctx       (ctl_attach_ctx),
      .ctl_attach_expire    (ctl_attach_expire),
      .ctl_attach_expire_ctx(ctl_attach_expire_ctx),
      .ctl_wcoef_we         (ctl_wcoef_we),
      .ctl_wcoef_re         (ctl_wcoef_re),
      .ctl_wcoef_addr       (ctl_wcoef_addr),
      .ctl_wcoef_wdata      (ctl_wcoef_wdata),
      .che_wcoef_rvalid     (che_wcoef_rvalid),
      .che_wcoef_rdata      (che_wcoef_rdata),
      .ing_time             (ing_time),
      .ing_overrun          (ing_overrun),
      .ing_drops            (ing_drops),
      .ing_dc_est0          (ing_dc_est0),
      .ing_dc_est1          (ing_dc_est1),
      .ing_pwr0             (ing_pwr0),
      .ing_pwr1             (ing_pwr1),
      .ing_clip0            (ing_clip0),
      .ing_clip1            (ing_clip1),
      .ing_pwr_ready        (ing_pwr_ready),
      .sym_slot_start       (sym_slot_start),
      .sym_frame            (sym_frame),
      .sym_slot             (sym_slot),
      .sym_sym              (sym_sym),
      .sym_sym_end          (sym_sym_end),
      .sym_end_sym          (sym_end_sym),
      .sym_slot_time        (sym_slot_time),
      .sym_grid_run         (sym_grid_run),
      .sym_grid_armed       (sym_grid_armed),
      .sym_grid_started     (sym_grid_started),
      .sym_commit_take      (sym_commit_take),
      .sym_carrier_take     (sym_carrier_take),
      .sym_mu               (sym_mu),
      .sym_slip_pending     (sym_slip_pending),
      .fft_drop             (fft_drop),
      .fft_drop_ctx         (fft_drop_ctx),
      .eq_job_done          (eq_job_done),
      .eq_job_ctx           (eq_job_ctx),
      .eq_job_aborted       (eq_job_aborted),
      .eq_job_beats         (eq_job_beats),
      .eq_out_idle          (eq_out_idle)
  );

  // Ingress
  rfl_ingress u_ingress (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .srst                 (ctl_srst),
      .in_valid             (in_valid),
      .in_a0_i              (in_a0_i),
      .in_a0_q              (in_a0_q),
      .in_a1_i              (in_a1_i),
      .in_a1_q              (in_a1_q),
      .ctl_ing_dc_shift     (ctl_ing_dc_shift),
      .ctl_ing_dc_freeze    (ctl_ing_dc_freeze),
      .ctl_ing_gain         (ctl_ing_gain),
      .ctl_ing_pwr_log2     (ctl_ing_pwr_log2),
      .ctl_ing_nco_freq     (ctl_ing_nco_freq),
      .ctl_act_carrier_phase(ctl_act_carrier_phase),
      .trk_freq             (trk_freq),
      .trk_freq_update      (trk_freq_update),
      .ing_smp_valid        (ing_smp_valid),
      .ing_smp_a0           (ing_smp_a0),
      .ing_smp_a1           (ing_smp_a1),
      .ing_smp_time         (ing_smp_time),
      .ing_smp_carrier      (ing_smp_carrier),
      .ing_time             (ing_time),
      .ing_overrun          (ing_overrun),
      .ing_drops            (ing_drops),
      .ing_dc_est0          (ing_dc_est0),
      .ing_dc_est1          (ing_dc_est1),
      .ing_pwr0             (ing_pwr0),
      .ing_pwr1             (ing_pwr1),
      .ing_clip0            (ing_clip0),
      .ing_clip1            (ing_clip1),
      .ing_pwr_ready        (ing_pwr_ready)
  );

  // Symbol grid and FFT window
  rfl_symbol_timing u_symbol_timing (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .srst              (ctl_srst),
      .ing_smp_valid     (ing_smp_valid),
      .ing_smp_a0        (ing_smp_a0),
      .ing_smp_a1        (ing_smp_a1),
      .ing_smp_time      (ing_smp_time),
      .ing_smp_carrier   (ing_smp_carrier),
      .ctl_grid_start    (ctl_grid_start),
      .ctl_grid_time     (ctl_grid_time),
      .ctl_grid_frame    (ctl_grid_frame),
      .ctl_grid_slot     (ctl_grid_slot),
      .ctl_act_mu        (ctl_act_mu),
      .ctl_act_win       (ctl_act_win),
      .ctl_commit_req    (ctl_commit_req),
      .ctl_prog_win      (ctl_prog_win),
      .ctl_carrier_req   (ctl_carrier_req),
      .ctl_prog_mu       (ctl_prog_mu),
      .ctl_slip_req      (ctl_slip_req),
      .ctl_slip_late     (ctl_slip_late),
      .trk_slip_req      (trk_slip_req),
      .trk_slip_late     (trk_slip_late),
      .ctl_slot_job      (ctl_slot_job),
      .ctl_slot_ctx      (ctl_slot_ctx),
      .ctl_slot_need     (ctl_slot_need),
      .sym_win_valid     (sym_win_valid),
      .sym_win_a0        (sym_win_a0),
      .sym_win_a1        (sym_win_a1),
      .sym_win_idx       (sym_win_idx),
      .sym_win_first     (sym_win_first),
      .sym_win_last      (sym_win_last),
      .sym_win_sym       (sym_win_sym),
      .sym_win_slot      (sym_win_slot),
      .sym_win_ctx       (sym_win_ctx),
      .sym_win_mu        (sym_win_mu),
      .sym_slot_start    (sym_slot_start),
      .sym_frame         (sym_frame),
      .sym_slot          (sym_slot),
      .sym_sym           (sym_sym),
      .sym_sym_end       (sym_sym_end),
      .sym_end_sym       (sym_end_sym),
      .sym_slot_time     (sym_slot_time),
      .sym_grid_run      (sym_grid_run),
      .sym_grid_armed    (sym_grid_armed),
      .sym_grid_started  (sym_grid_started),
      .sym_commit_take   (sym_commit_take),
      .sym_carrier_take  (sym_carrier_take),
      .sym_mu            (sym_mu),
      .sym_slip_pending  (sym_slip_pending),
      .sym_slip_take     (sym_slip_take),
      .sym_slip_take_late(sym_slip_take_late),
      .sym_cp_end        (sym_cp_end),
      .sym_cp_end_time   (sym_cp_end_time),
      .sym_cp_end_sym    (sym_cp_end_sym),
      .sym_cp_end_ctx    (sym_cp_end_ctx),
      .sym_cp_end_job    (sym_cp_end_job),
      .sym_cp_end_carrier(sym_cp_end_carrier),
      .sym_cpc_valid     (sym_cpc_valid),
      .sym_cpc_sym       (sym_cpc_sym),
      .sym_cpc_mu        (sym_cpc_mu),
      .sym_cpc_value     (sym_cpc_value)
  );

  // FFT
  rfl_fft u_fft (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .srst             (ctl_srst),
      .sym_win_valid    (sym_win_valid),
      .sym_win_a0       (sym_win_a0),
      .sym_win_a1       (sym_win_a1),
      .sym_win_idx      (sym_win_idx),
      .sym_win_first    (sym_win_first),
      .sym_win_last     (sym_win_last),
      .sym_win_sym      (sym_win_sym),
      .sym_win_slot     (sym_win_slot),
      .sym_win_ctx      (sym_win_ctx),
      .sym_win_mu       (sym_win_mu),
      .ctl_ctx_desc     (ctl_ctx_desc),
      .ctl_ctx_abort    (ctl_ctx_abort),
      .fft_slot_req     (fft_slot_req),
      .fft_slot_ctx     (fft_slot_ctx),
      .fft_slot_sym     (fft_slot_sym),
      .buf_slot_ready   (buf_slot_ready),
      .buf_slot_id      (buf_slot_id),
      .fft_wr_valid     (fft_wr_valid),
      .fft_wr_slot      (fft_wr_slot),
      .fft_wr_ant       (fft_wr_ant),
      .fft_wr_sc        (fft_wr_sc),
      .fft_wr_data      (fft_wr_data),
      .fft_sym_done     (fft_sym_done),
      .fft_done_slot    (fft_done_slot),
      .fft_done_exp0    (fft_done_exp0),
      .fft_done_exp1    (fft_done_exp1),
      .fft_drop         (fft_drop),
      .fft_drop_ctx     (fft_drop_ctx),
      .pss_cap_wr       (pss_cap_wr),
      .pss_cap_wr_addr  (pss_cap_wr_addr),
      .fft_cap_rd_en    (fft_cap_rd_en),
      .fft_cap_rd_addr  (fft_cap_rd_addr),
      .pss_cap_rd_data  (pss_cap_rd_data),
      .ssb_fft_req_valid(ssb_fft_req_valid),
      .fft_ssb_req_ready(fft_ssb_req_ready),
      .ssb_fft_req_pos  (ssb_fft_req_pos),
      .ssb_fft_req_rot  (ssb_fft_req_rot),
      .ssb_fft_req_phase(ssb_fft_req_phase),
      .fft_ssb_skip     (fft_ssb_skip),
      .fft_ssb_valid    (fft_ssb_valid),
      .fft_ssb_ant      (fft_ssb_ant),
      .fft_ssb_sc       (fft_ssb_sc),
      .fft_ssb_data     (fft_ssb_data),
      .fft_ssb_exp      (fft_ssb_exp),
      .fft_ssb_last     (fft_ssb_last)
  );

  // RE buffer, estimate sets and RE enumeration
  rfl_buffers u_buffers (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .srst                 (ctl_srst),
      .ctl_ctx_desc         (ctl_ctx_desc),
      .ctl_ctx_valid        (ctl_ctx_valid),
      .ctl_ctx_abort        (ctl_ctx_abort),
      .ctl_job_start        (ctl_job_start),
      .ctl_job_ctx          (ctl_job_ctx),
      .ctl_attach           (ctl_attach),
      .ctl_attach_ctx       (ctl_attach_ctx),
      .ctl_attach_expire    (ctl_attach_expire),
      .ctl_attach_expire_ctx(ctl_attach_expire_ctx),
      .fft_slot_req         (fft_slot_req),
      .fft_slot_ctx         (fft_slot_ctx),
      .fft_slot_sym         (fft_slot_sym),
      .buf_slot_ready       (buf_slot_ready),
      .buf_slot_id          (buf_slot_id),
      .fft_wr_valid         (fft_wr_valid),
      .fft_wr_slot          (fft_wr_slot),
      .fft_wr_ant           (fft_wr_ant),
      .fft_wr_sc            (fft_wr_sc),
      .fft_wr_data          (fft_wr_data),
      .fft_sym_done         (fft_sym_done),
      .fft_done_slot        (fft_done_slot),
      .fft_done_exp0        (fft_done_exp0),
      .fft_done_exp1        (fft_done_exp1),
      .buf_che_valid        (buf_che_valid),
      .che_buf_ready        (che_buf_ready),
      .buf_che_slot         (buf_che_slot),
      .buf_che_ctx          (buf_che_ctx),
      .buf_che_sym          (buf_che_sym),
      .buf_che_set          (buf_che_set),
      .buf_che_exp0         (buf_che_exp0),
      .buf_che_exp1         (buf_che_exp1),
      .che_buf_done         (che_buf_done),
      .che_rb_req           (che_rb_req),
      .che_rb_slot          (che_rb_slot),
      .che_rb_ant           (che_rb_ant),
      .che_rb_sc            (che_rb_sc),
      .buf_rb_gnt           (buf_rb_gnt),
      .buf_rb_rvalid        (buf_rb_rvalid),
      .buf_rb_rdata         (buf_rb_rdata),
      .che_es_en            (che_es_en),
      .che_es_we            (che_es_we),
      .che_es_addr          (che_es_addr),
      .che_es_wdata         (che_es_wdata),
      .buf_es_rdata         (buf_es_rdata),
      .buf_re_valid         (buf_re_valid),
      .che_re_ready         (che_re_ready),
      .buf_re_kind          (buf_re_kind),
      .buf_re_abort         (buf_re_abort),
      .buf_re_last          (buf_re_last),
      .buf_re_ctx           (buf_re_ctx),
      .buf_re_sym           (buf_re_sym),
      .buf_re_sc            (buf_re_sc),
      .buf_re_set           (buf_re_set),
      .buf_re_set_last      (buf_re_set_last),
      .buf_re_y0            (buf_re_y0),
      .buf_re_y1            (buf_re_y1),
      .buf_re_exp0          (buf_re_exp0),
      .buf_re_exp1          (buf_re_exp1),
      .che_set_free         (che_set_free),
      .che_set_free_id      (che_set_free_id),
      .buf_pdc_valid        (buf_pdc_valid),
      .pdc_buf_ready        (pdc_buf_ready),
      .buf_pdc_slot         (buf_pdc_slot),
      .buf_pdc_ctx          (buf_pdc_ctx),
      .buf_pdc_sym          (buf_pdc_sym),
      .buf_pdc_cs           (buf_pdc_cs),
      .buf_pdc_exp0         (buf_pdc_exp0),
      .buf_pdc_exp1         (buf_pdc_exp1),
      .buf_pdc_final        (buf_pdc_final),
      .pdc_buf_done         (pdc_buf_done),
      .pdc_rb_req           (pdc_rb_req),
      .pdc_rb_slot          (pdc_rb_slot),
      .pdc_rb_sc            (pdc_rb_sc),
      .buf_pdc_rb_gnt       (buf_pdc_rb_gnt),
      .buf_pdc_rb_rvalid    (buf_pdc_rb_rvalid),
      .buf_pdc_rb_y0        (buf_pdc_rb_y0),
      .buf_pdc_rb_y1        (buf_pdc_rb_y1)
  );

  // PDCCH estimation from the CORESET symbols
  rfl_chest_pdcch u_chest_pdcch (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .srst             (ctl_srst),
      .ctl_ctx_desc     (ctl_ctx_desc),
      .ctl_ctx_valid    (ctl_ctx_valid),
      .ctl_ctx_abort    (ctl_ctx_abort),
      .ctl_job_start    (ctl_job_start),
      .ctl_job_ctx      (ctl_job_ctx),
      .buf_pdc_valid    (buf_pdc_valid),
      .pdc_buf_ready    (pdc_buf_ready),
      .buf_pdc_slot     (buf_pdc_slot),
      .buf_pdc_ctx      (buf_pdc_ctx),
      .buf_pdc_sym      (buf_pdc_sym),
      .buf_pdc_cs       (buf_pdc_cs),
      .buf_pdc_exp0     (buf_pdc_exp0),
      .buf_pdc_exp1     (buf_pdc_exp1),
      .buf_pdc_final    (buf_pdc_final),
      .pdc_buf_done     (pdc_buf_done),
      .pdc_rb_req       (pdc_rb_req),
      .pdc_rb_slot      (pdc_rb_slot),
      .pdc_rb_sc        (pdc_rb_sc),
      .buf_pdc_rb_gnt   (buf_pdc_rb_gnt),
      .buf_pdc_rb_rvalid(buf_pdc_rb_rvalid),
      .buf_pdc_rb_y0    (buf_pdc_rb_y0),
      .buf_pdc_rb_y1    (buf_pdc_rb_y1),
      .pdc_seq_req_valid(pdc_seq_req_valid),
      .seq_req_ready    (seq_req_ready[2]),
      .pdc_seq_req_cinit(pdc_seq_req_cinit),
      .pdc_seq_req_start(pdc_seq_req_start),
      .pdc_seq_req_words(pdc_seq_req_words),
      .seq_out_valid    (seq_out_valid[2]),
      .pdc_seq_out_ready(pdc_seq_out_ready),
      .seq_out_data     (seq_out_data),
      .seq_out_last     (seq_out_last),
      .che_cs_valid     (che_cs_valid),
      .cs_che_ready     (cs_che_ready),
      .che_cs_kind      (che_cs_kind),
      .che_cs_tag       (che_cs_tag),
      .che_cs_ctx       (che_cs_ctx),
      .che_cs_exp       (che_cs_exp),
      .che_cs_sym       (che_cs_sym),
      .che_cs_sc        (che_cs_sc),
      .che_cs_y0        (che_cs_y0),
      .che_cs_y1        (che_cs_y1),
      .che_cs_h0        (che_cs_h0),
      .che_cs_h1        (che_cs_h1),
      .che_cs_nvar      (che_cs_nvar),
      .che_cs_last      (che_cs_last),
      .che_cs_abort     (che_cs_abort),
      .che_cs_final     (che_cs_final),
      .pdc_none         (pdc_none),
      .pdc_none_ctx     (pdc_none_ctx),
      .pdc_cs_beats     (pdc_cs_beats)
  );

  // Channel estimation and interpolation
  rfl_chest u_chest (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .srst                (ctl_srst),
      .ctl_ctx_desc        (ctl_ctx_desc),
      .ctl_ctx_abort       (ctl_ctx_abort),
      .ctl_nbias           (ctl_nbias),
      .ctl_wcoef_we        (ctl_wcoef_we),
      .ctl_wcoef_re        (ctl_wcoef_re),
      .ctl_wcoef_addr      (ctl_wcoef_addr),
      .ctl_wcoef_wdata     (ctl_wcoef_wdata),
      .che_wcoef_rvalid    (che_wcoef_rvalid),
      .che_wcoef_rdata     (che_wcoef_rdata),
      .buf_che_valid       (buf_che_valid),
      .che_buf_ready       (che_buf_ready),
      .buf_che_slot        (buf_che_slot),
      .buf_che_ctx         (buf_che_ctx),
      .buf_che_sym         (buf_che_sym),
      .buf_che_set         (buf_che_set),
      .buf_che_exp0        (buf_che_exp0),
      .buf_che_exp1        (buf_che_exp1),
      .che_buf_done        (che_buf_done),
      .che_rb_req          (che_rb_req),
      .che_rb_slot         (che_rb_slot),
      .che_rb_ant          (che_rb_ant),
      .che_rb_sc           (che_rb_sc),
      .buf_rb_gnt          (buf_rb_gnt),
      .buf_rb_rvalid       (buf_rb_rvalid),
      .buf_rb_rdata        (buf_rb_rdata),
      .che_es_en           (che_es_en),
      .che_es_we           (che_es_we),
      .che_es_addr         (che_es_addr),
      .che_es_wdata        (che_es_wdata),
      .buf_es_rdata        (buf_es_rdata),
      .buf_re_valid        (buf_re_valid),
      .che_re_ready        (che_re_ready),
      .buf_re_kind         (buf_re_kind),
      .buf_re_abort        (buf_re_abort),
      .buf_re_last         (buf_re_last),
      .buf_re_ctx          (buf_re_ctx),
      .buf_re_sym          (buf_re_sym),
      .buf_re_sc           (buf_re_sc),
      .buf_re_set          (buf_re_set),
      .buf_re_set_last     (buf_re_set_last),
      .buf_re_y0           (buf_re_y0),
      .buf_re_y1           (buf_re_y1),
      .buf_re_exp0         (buf_re_exp0),
      .buf_re_exp1         (buf_re_exp1),
      .che_set_free        (che_set_free),
      .che_set_free_id     (che_set_free_id),
      .che_seq_req_valid   (che_seq_req_valid),
      .seq_req_ready       (seq_req_ready[0]),
      .che_seq_req_cinit   (che_seq_req_cinit),
      .che_seq_req_start   (che_seq_req_start),
      .che_seq_req_words   (che_seq_req_words),
      .seq_out_valid       (seq_out_valid[0]),
      .che_seq_out_ready   (che_seq_out_ready),
      .seq_out_data        (seq_out_data),
      .seq_out_last        (seq_out_last),
      .che_eq_valid        (che_eq_valid),
      .eq_che_ready        (eq_che_ready),
      .che_eq_kind         (che_eq_kind),
      .che_eq_abort        (che_eq_abort),
      .che_eq_last         (che_eq_last),
      .che_eq_ctx          (che_eq_ctx),
      .che_eq_sym          (che_eq_sym),
      .che_eq_sc           (che_eq_sc),
      .che_eq_y0           (che_eq_y0),
      .che_eq_y1           (che_eq_y1),
      .che_eq_yexp0        (che_eq_yexp0),
      .che_eq_yexp1        (che_eq_yexp1),
      .che_eq_h0           (che_eq_h0),
      .che_eq_h1           (che_eq_h1),
      .che_eq_h2           (che_eq_h2),
      .che_eq_h3           (che_eq_h3),
      .che_eq_hexp         (che_eq_hexp),
      .che_eq_nvar         (che_eq_nvar),
      .che_eq_r00          (che_eq_r00),
      .che_eq_r11          (che_eq_r11),
      .che_eq_r01          (che_eq_r01),
      .che_eq_nexp         (che_eq_nexp),
      .che_eq_dsym         (che_eq_dsym),
      .che_trk_valid       (che_trk_valid),
      .che_trk_ctx         (che_trk_ctx),
      .che_trk_sym         (che_trk_sym),
      .che_trk_slope       (che_trk_slope),
      .che_trk_dphase_valid(che_trk_dphase_valid),
      .che_trk_dphase      (che_trk_dphase),
      .che_trk_dsym_prev   (che_trk_dsym_prev),
      .che_trk_rec_req     (che_trk_rec_req),
      .che_trk_rec_ctx     (che_trk_rec_ctx),
      .che_trk_rec_sym     (che_trk_rec_sym),
      .trk_che_rec_gnt     (trk_che_rec_gnt),
      .trk_che_rec_window    (trk_che_rec_window)
  );

  // Gold sequence generator, user 0 the chest and user 1 SSB detection
  rfl_seqgen #(
      .NUSER(SEQ_USERS)
  ) u_seqgen (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .srst         (ctl_srst),
      .usr_req_valid({pdc_seq_req_valid, ssb_seq_req_valid, che_seq_req_valid}),
      .seq_req_ready(seq_req_ready),
      .usr_req_cinit({pdc_seq_req_cinit, ssb_seq_req_cinit, che_seq_req_cinit}),
      .usr_req_start({pdc_seq_req_start, ssb_seq_req_start, che_seq_req_start}),
      .usr_req_words({pdc_seq_req_words, ssb_seq_req_words, che_seq_req_words}),
      .seq_out_valid(seq_out_valid),
      .usr_out_ready({pdc_seq_out_ready, ssb_seq_out_ready, che_seq_out_ready}),
      .seq_out_data (seq_out_data),
      .seq_out_last (seq_out_last)
  );

  // Equalizer and data stream
  rfl_equalizer u_equalizer (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .srst          (ctl_srst),
      .ctl_ctx_desc  (ctl_ctx_desc),
      .che_eq_valid  (che_eq_valid),
      .eq_che_ready  (eq_che_ready),
      .che_eq_kind   (che_eq_kind),
      .che_eq_abort  (che_eq_abort),
      .che_eq_last   (che_eq_last),
      .che_eq_ctx    (che_eq_ctx),
      .che_eq_sym    (che_eq_sym),
      .che_eq_sc     (che_eq_sc),
      .che_eq_dsym   (che_eq_dsym),
      .che_eq_y0     (che_eq_y0),
      .che_eq_y1     (che_eq_y1),
      .che_eq_yexp0  (che_eq_yexp0),
      .che_eq_yexp1  (che_eq_yexp1),
      .che_eq_h0     (che_eq_h0),
      .che_eq_h1     (che_eq_h1),
      .che_eq_h2     (che_eq_h2),
      .che_eq_h3     (che_eq_h3),
      .che_eq_hexp   (che_eq_hexp),
      .che_eq_nvar   (che_eq_nvar),
      .che_eq_r00    (che_eq_r00),
      .che_eq_r11    (che_eq_r11),
      .che_eq_r01    (che_eq_r01),
      .che_eq_nexp   (che_eq_nexp),
      .eq_trk_rd_en  (eq_trk_rd_en),
      .eq_trk_rd_ctx (eq_trk_rd_ctx),
      .eq_trk_rd_sym (eq_trk_rd_sym),
      .trk_rec_phase (trk_rec_phase),
      .trk_rec_window  (trk_rec_window),
      .m_data_tvalid (m_data_tvalid),
      .m_data_tready (m_data_tready),
      .m_data_tdata  (m_data_tdata),
      .m_data_tlast  (m_data_tlast),
      .m_data_tuser  (m_data_tuser),
      .eq_job_done   (eq_job_done),
      .eq_job_ctx    (eq_job_ctx),
      .eq_job_aborted(eq_job_aborted),
      .eq_job_beats  (eq_job_beats),
      .eq_out_idle   (eq_out_idle)
  );

  // PSS search and SSB capture
  rfl_pss_search u_pss_search (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .srst              (ctl_srst),
      .ing_smp_valid     (ing_smp_valid),
      .ing_smp_a0        (ing_smp_a0),
      .ing_smp_a1        (ing_smp_a1),
      .ing_smp_time      (ing_smp_time),
      .ctl_ssb_mu        (ctl_ssb_mu),
      .ctl_ssb_shift     (ctl_ssb_shift),
      .ctl_search_start  (ctl_search_start),
      .ctl_search_len    (ctl_search_len),
      .ctl_search_thresh (ctl_search_thresh),
      .ctl_search_spacing(ctl_search_spacing),
      .pss_cap_wr        (pss_cap_wr),
      .pss_cap_wr_addr   (pss_cap_wr_addr),
      .pss_cap_wr_time   (pss_cap_wr_time),
      .fft_cap_rd_en     (fft_cap_rd_en),
      .fft_cap_rd_addr   (fft_cap_rd_addr),
      .pss_cap_rd_data   (pss_cap_rd_data),
      .pss_cand_valid    (pss_cand_valid),
      .pss_cand_entry    (pss_cand_entry),
      .pss_cand_time     (pss_cand_time),
      .pss_cand_pos      (pss_cand_pos),
      .pss_cand_nid2     (pss_cand_nid2),
      .pss_cand_rot      (pss_cand_rot),
      .pss_cand_metric   (pss_cand_metric),
      .pss_peak_valid    (pss_peak_valid),
      .pss_peak_time     (pss_peak_time),
      .pss_peak_nid2     (pss_peak_nid2),
      .pss_peak_ffo      (pss_peak_ffo),
      .pss_peak_metric   (pss_peak_metric),
      .pss_peak_new      (pss_peak_new),
      .pss_search_busy   (pss_search_busy),
      .pss_search_end    (pss_search_end)
  );

  // SSB detection and measurement
  rfl_ssb_detect u_ssb_detect (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .srst             (ctl_srst),
      .pss_cand_valid   (pss_cand_valid),
      .pss_cand_entry   (pss_cand_entry),
      .pss_cand_time    (pss_cand_time),
      .pss_cand_pos     (pss_cand_pos),
      .pss_cand_nid2    (pss_cand_nid2),
      .pss_cand_rot     (pss_cand_rot),
      .pss_cand_metric  (pss_cand_metric),
      .pss_peak_new     (pss_peak_new),
      .pss_cap_wr       (pss_cap_wr),
      .pss_cap_wr_addr  (pss_cap_wr_addr),
      .pss_cap_wr_time  (pss_cap_wr_time),
      .pss_search_busy  (pss_search_busy),
      .pss_search_end   (pss_search_end),
      .ctl_search_det   (ctl_search_det),
      .ctl_act_carrier_phase(ctl_act_carrier_phase),
      .ctl_ssb_mu       (ctl_ssb_mu),
      .ctl_ssb_shift    (ctl_ssb_shift),
      .ctl_ssb_case     (ctl_ssb_case),
      .ctl_ssb_l8       (ctl_ssb_l8),
      .ctl_serv_en      (ctl_serv_en),
      .ctl_serv_nid     (ctl_serv_nid),
      .ctl_serv_index   (ctl_serv_index),
      .ctl_serv_hf      (ctl_serv_hf),
      .ctl_serv_period  (ctl_serv_period),
      .ctl_nbr_en       (ctl_nbr_en),
      .ctl_nbr_nid      (ctl_nbr_nid),
      .ctl_nbr_offset   (ctl_nbr_offset),
      .ctl_ssb_share    (ctl_ssb_share),
      .ctl_slot_job     (ctl_slot_job),
      .ctl_slot_ctx     (ctl_slot_ctx),
      .ctl_ctx_desc     (ctl_ctx_desc),
      .sym_slot_start   (sym_slot_start),
      .sym_frame        (sym_frame),
      .sym_slot         (sym_slot),
      .sym_slot_time    (sym_slot_time),
      .sym_mu           (sym_mu),
      .sym_win_valid    (sym_win_valid),
      .sym_win_first    (sym_win_first),
      .sym_win_last     (sym_win_last),
      .sym_win_mu       (sym_win_mu),
      .ssb_fft_req_valid(ssb_fft_req_valid),
      .fft_ssb_req_ready(fft_ssb_req_ready),
      .ssb_fft_req_pos  (ssb_fft_req_pos),
      .ssb_fft_req_rot  (ssb_fft_req_rot),
      .ssb_fft_req_phase(ssb_fft_req_phase),
      .fft_ssb_skip     (fft_ssb_skip),
      .fft_ssb_valid    (fft_ssb_valid),
      .fft_ssb_ant      (fft_ssb_ant),
      .fft_ssb_sc       (fft_ssb_sc),
      .fft_ssb_data     (fft_ssb_data),
      .fft_ssb_exp      (fft_ssb_exp),
      .fft_ssb_last     (fft_ssb_last),
      .ssb_seq_req_valid(ssb_seq_req_valid),
      .seq_req_ready    (seq_req_ready[1]),
      .ssb_seq_req_cinit(ssb_seq_req_cinit),
      .ssb_seq_req_start(ssb_seq_req_start),
      .ssb_seq_req_words(ssb_seq_req_words),
      .seq_out_valid    (seq_out_valid[1]),
      .ssb_seq_out_ready(ssb_seq_out_ready),
      .seq_out_data     (seq_out_data),
      .seq_out_last     (seq_out_last),
      .ssb_res_detected (ssb_res_detected),
      .ssb_res_nid      (ssb_res_nid),
      .ssb_res_index    (ssb_res_index),
      .ssb_res_half     (ssb_res_half),
      .ssb_res_hf_time  (ssb_res_hf_time),
      .ssb_res_rsrp     (ssb_res_rsrp),
      .ssb_res_sinr     (ssb_res_sinr),
      .ssb_res_ffo      (ssb_res_ffo),
      .ssb_search_done  (ssb_search_done),
      .ssb_meas_valid   (ssb_meas_valid),
      .ssb_meas_time    (ssb_meas_time),
      .ssb_meas_rsrp    (ssb_meas_rsrp),
      .ssb_meas_sinr    (ssb_meas_sinr),
      .ssb_meas_count   (ssb_meas_count),
      .ssb_meas_skipped (ssb_meas_skipped),
      .ssb_meas_post    (ssb_meas_post),
      .ssb_skipped      (ssb_skipped),
      .ssb_trk_valid    (ssb_trk_valid),
      .ssb_trk_phase    (ssb_trk_phase),
      .ssb_trk_slope    (ssb_trk_slope),
      .ssb_trk_time     (ssb_trk_time),
      .ssb_pbch_drop    (ssb_pbch_drop),
      .ssb_pbch_none    (ssb_pbch_none),
      .ssb_pbch_none_ctx(ssb_pbch_none_ctx),
      .ssb_cs_valid     (ssb_cs_valid),
      .cs_ssb_ready     (cs_ssb_ready),
      .ssb_cs_kind      (ssb_cs_kind),
      .ssb_cs_tag       (ssb_cs_tag),
      .ssb_cs_ctx       (ssb_cs_ctx),
      .ssb_cs_exp       (ssb_cs_exp),
      .ssb_cs_sym       (ssb_cs_sym),
      .ssb_cs_sc        (ssb_cs_sc),
      .ssb_cs_y0        (ssb_cs_y0),
      .ssb_cs_y1        (ssb_cs_y1),
      .ssb_cs_h0        (ssb_cs_h0),
      .ssb_cs_h1        (ssb_cs_h1),
      .ssb_cs_nvar      (ssb_cs_nvar),
      .ssb_cs_last      (ssb_cs_last),
      .ssb_cs_abort     (ssb_cs_abort),
      .ssb_cs_final     (ssb_cs_final)
  );

  // Control stream
  rfl_buffers_cstream u_cstream (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .srst         (ctl_srst),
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
      .ssb_cs_final (ssb_cs_final),
      .che_cs_valid (che_cs_valid),
      .cs_che_ready (cs_che_ready),
      .che_cs_kind  (che_cs_kind),
      .che_cs_tag   (che_cs_tag),
      .che_cs_ctx   (che_cs_ctx),
      .che_cs_exp   (che_cs_exp),
      .che_cs_sym   (che_cs_sym),
      .che_cs_sc    (che_cs_sc),
      .che_cs_y0    (che_cs_y0),
      .che_cs_y1    (che_cs_y1),
      .che_cs_h0    (che_cs_h0),
      .che_cs_h1    (che_cs_h1),
      .che_cs_nvar  (che_cs_nvar),
      .che_cs_last  (che_cs_last),
      .che_cs_abort (che_cs_abort),
      .che_cs_final (che_cs_final),
      .m_ctrl_tvalid(m_ctrl_tvalid),
      .m_ctrl_tready(m_ctrl_tready),
      .m_ctrl_tdata (m_ctrl_tdata),
      .m_ctrl_tlast (m_ctrl_tlast),
      .m_ctrl_tuser (m_ctrl_tuser),
      .cs_final_done(cs_final_done),
      .cs_final_ctx (cs_final_ctx),
      .cs_final_kind(cs_final_kind),
      .cs_out_idle  (cs_out_idle)
  );

  // Frequency and timing tracking, per-symbol records
  rfl_tracking u_tracking (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .srst                 (ctl_srst),
      .ctl_trk_freq_en      (ctl_trk_freq_en),
      .ctl_trk_time_en      (ctl_trk_time_en),
      .ctl_trk_phase_en     (ctl_trk_phase_en),
      .ctl_trk_kf_p         (ctl_trk_kf_p),
      .ctl_trk_kf_i         (ctl_trk_kf_i),
      .ctl_trk_kt_p         (ctl_trk_kt_p),
      .ctl_trk_kt_i         (ctl_trk_kt_i),
      .ctl_trk_kf_l         (ctl_trk_kf_l),
      .ctl_trk_lock_th      (ctl_trk_lock_th),
      .ctl_trk_hold         (ctl_trk_hold),
      .ctl_trk_tlimit       (ctl_trk_tlimit),
      .ctl_act_carrier_phase(ctl_act_carrier_phase),
      .ctl_ssb_mu           (ctl_ssb_mu),
      .ing_smp_valid        (ing_smp_valid),
      .sym_grid_run         (sym_grid_run),
      .sym_grid_started     (sym_grid_started),
      .sym_mu               (sym_mu),
      .sym_slot_start       (sym_slot_start),
      .sym_slot_time        (sym_slot_time),
      .sym_sym_end          (sym_sym_end),
      .sym_slip_pending     (sym_slip_pending),
      .sym_slip_take        (sym_slip_take),
      .sym_slip_take_late   (sym_slip_take_late),
      .sym_cp_end           (sym_cp_end),
      .sym_cp_end_sym       (sym_cp_end_sym),
      .sym_cp_end_ctx       (sym_cp_end_ctx),
      .sym_cp_end_job       (sym_cp_end_job),
      .sym_cp_end_carrier   (sym_cp_end_carrier),
      .sym_cpc_valid        (sym_cpc_valid),
      .sym_cpc_mu           (sym_cpc_mu),
      .sym_cpc_value        (sym_cpc_value),
      .che_trk_valid        (che_trk_valid),
      .che_trk_slope        (che_trk_slope),
      .che_trk_dphase_valid (che_trk_dphase_valid),
      .che_trk_dphase       (che_trk_dphase),
      .che_trk_ctx          (che_trk_ctx),
      .che_trk_sym          (che_trk_sym),
      .che_trk_dsym_prev    (che_trk_dsym_prev),
      .ssb_trk_valid        (ssb_trk_valid),
      .ssb_trk_phase        (ssb_trk_phase),
      .ssb_trk_slope        (ssb_trk_slope),
      .ssb_trk_time         (ssb_trk_time),
      .eq_trk_rd_en         (eq_trk_rd_en),
      .eq_trk_rd_ctx        (eq_trk_rd_ctx),
      .eq_trk_rd_sym        (eq_trk_rd_sym),
      .che_trk_rec_req      (che_trk_rec_req),
      .che_trk_rec_ctx      (che_trk_rec_ctx),
      .che_trk_rec_sym      (che_trk_rec_sym),
      .trk_che_rec_gnt      (trk_che_rec_gnt),
      .trk_che_rec_window     (trk_che_rec_window),
      .trk_rec_phase        (trk_rec_phase),
      .trk_rec_window         (trk_rec_window),
      .trk_freq             (trk_freq),
      .trk_freq_update      (trk_freq_update),
      .trk_slip_req         (trk_slip_req),
      .trk_slip_late        (trk_slip_late),
      .trk_drift            (trk_drift),
      .trk_time             (trk_time),
      .trk_tdrift           (trk_tdrift),
      .trk_hold             (trk_hold),
      .trk_lost             (trk_lost),
      .trk_unlock           (trk_unlock),
      .trk_locked           (trk_locked),
      .trk_slips            (trk_slips),
      .trk_lost_ev          (trk_lost_ev),
      .trk_unlock_ev        (trk_unlock_ev)
  );

endmodule
