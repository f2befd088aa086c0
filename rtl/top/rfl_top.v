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
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        m_ctrl_tready,
    /* verilator lint_on UNUSEDSIGNAL */
    // Interrupt
    output wire        irq
);

  `include "rfl_defs.vh"

  localparam integer SEQ_USERS = 2;

  // Reset release
  wire rst_n_sync;

  rfl_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // Control outputs
  wire                            ctl_srst;
  wire [                     3:0] ctl_ing_dc_shift;
  wire                            ctl_ing_dc_freeze;
  wire [                     2:0] ctl_ing_gain;
  wire [                     4:0] ctl_ing_pwr_log2;
  wire [                    31:0] ctl_ing_nco_freq;
  wire                            ctl_grid_start;
  wire [          RFL_TIME_W-1:0] ctl_grid_time;
  wire [         RFL_FRAME_W-1:0] ctl_grid_frame;
  wire [          RFL_SLOT_W-1:0] ctl_grid_slot;
  wire                            ctl_act_mu;
  wire [           RFL_WIN_W-1:0] ctl_act_win;
  wire [                    15:0] ctl_act_noise_bias;
  // Every coefficient set takes NOISE_BIAS until control has NBIAS0 to 7
  wire [       RFL_WSET_N*16-1:0] ctl_nbias = {RFL_WSET_N{ctl_act_noise_bias}};
  wire                            ctl_commit_req;
  wire [           RFL_WIN_W-1:0] ctl_prog_win;
  wire                            ctl_carrier_req;
  wire                            ctl_prog_mu;
  wire                            ctl_slip_req;
  wire                            ctl_slip_late;
  wire                            ctl_slot_job;
  wire [           RFL_CTX_W-1:0] ctl_slot_ctx;
  wire [            RFL_NSYM-1:0] ctl_slot_need;
  wire [    RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  wire [            RFL_NCTX-1:0] ctl_ctx_valid;
  wire [            RFL_NCTX-1:0] ctl_ctx_abort;
  wire                            ctl_job_start;
  wire [           RFL_CTX_W-1:0] ctl_job_ctx;
  wire                            ctl_attach;
  wire [           RFL_CTX_W-1:0] ctl_attach_ctx;
  wire                            ctl_attach_expire;
  wire [           RFL_CTX_W-1:0] ctl_attach_expire_ctx;
  wire                            ctl_wcoef_we;
  wire                            ctl_wcoef_re;
  wire [        RFL_WCOEF_AW-1:0] ctl_wcoef_addr;
  wire [         RFL_WCOEF_W-1:0] ctl_wcoef_wdata;

  // Ingress outputs
  wire                            ing_smp_valid;
  wire [          RFL_CPLX_W-1:0] ing_smp_a0;
  wire [          RFL_CPLX_W-1:0] ing_smp_a1;
  wire [          RFL_TIME_W-1:0] ing_smp_time;
  wire [          RFL_TIME_W-1:0] ing_time;
  wire                            ing_overrun;
  wire [                    31:0] ing_drops;
  wire [                    31:0] ing_dc_est0;
  wire [                    31:0] ing_dc_est1;
  wire [                    31:0] ing_pwr0;
  wire [                    31:0] ing_pwr1;
  wire [                    15:0] ing_clip0;
  wire [                    15:0] ing_clip1;
  wire                            ing_pwr_ready;

  // Symbol timing outputs
  wire                            sym_win_valid;
  wire [          RFL_CPLX_W-1:0] sym_win_a0;
  wire [          RFL_CPLX_W-1:0] sym_win_a1;
  wire [          RFL_FFT_AW-1:0] sym_win_idx;
  wire                            sym_win_first;
  wire                            sym_win_last;
  wire [           RFL_SYM_W-1:0] sym_win_sym;
  wire [          RFL_SLOT_W-1:0] sym_win_slot;
  wire [           RFL_CTX_W-1:0] sym_win_ctx;
  wire                            sym_win_mu;
  wire                            sym_slot_start;
  wire [         RFL_FRAME_W-1:0] sym_frame;
  wire [          RFL_SLOT_W-1:0] sym_slot;
  wire [           RFL_SYM_W-1:0] sym_sym;
  wire                            sym_sym_end;
  wire [           RFL_SYM_W-1:0] sym_end_sym;
  wire [          RFL_TIME_W-1:0] sym_slot_time;
  wire                            sym_grid_run;
  wire                            sym_grid_armed;
  wire                            sym_grid_started;
  wire                            sym_commit_take;
  wire                            sym_carrier_take;
  wire                            sym_mu;
  wire [                     3:0] sym_slip_pending;

  // FFT outputs
  wire                            fft_slot_req;
  wire [           RFL_CTX_W-1:0] fft_slot_ctx;
  wire [           RFL_SYM_W-1:0] fft_slot_sym;
  wire                            fft_wr_valid;
  wire [         RFL_BSLOT_W-1:0] fft_wr_slot;
  wire                            fft_wr_ant;
  wire [            RFL_SC_W-1:0] fft_wr_sc;
  wire [          RFL_CPLX_W-1:0] fft_wr_data;
  wire                            fft_sym_done;
  wire [         RFL_BSLOT_W-1:0] fft_done_slot;
  wire [           RFL_EXP_W-1:0] fft_done_exp0;
  wire [           RFL_EXP_W-1:0] fft_done_exp1;
  wire                            fft_drop;
  wire [           RFL_CTX_W-1:0] fft_drop_ctx;

  // Buffer outputs
  wire                            buf_slot_ready;
  wire [         RFL_BSLOT_W-1:0] buf_slot_id;
  wire                            buf_che_valid;
  wire [         RFL_BSLOT_W-1:0] buf_che_slot;
  wire [           RFL_CTX_W-1:0] buf_che_ctx;
  wire [           RFL_SYM_W-1:0] buf_che_sym;
  wire [          RFL_ESET_W-1:0] buf_che_set;
  wire [           RFL_EXP_W-1:0] buf_che_exp0;
  wire [           RFL_EXP_W-1:0] buf_che_exp1;
  wire                            buf_rb_gnt;
  wire                            buf_rb_rvalid;
  wire [          RFL_CPLX_W-1:0] buf_rb_rdata;
  wire [RFL_NESET*RFL_CPLX_W-1:0] buf_es_rdata;
  wire                            buf_re_valid;
  wire                            buf_re_kind;
  wire                            buf_re_abort;
  wire                            buf_re_last;
  wire [           RFL_CTX_W-1:0] buf_re_ctx;
  wire [           RFL_SYM_W-1:0] buf_re_sym;
  wire [            RFL_SC_W-1:0] buf_re_sc;
  wire [          RFL_ESET_W-1:0] buf_re_set;
  wire                            buf_re_set_last;
  wire [          RFL_CPLX_W-1:0] buf_re_y0;
  wire [          RFL_CPLX_W-1:0] buf_re_y1;
  wire [           RFL_EXP_W-1:0] buf_re_exp0;
  wire [           RFL_EXP_W-1:0] buf_re_exp1;

  // Channel estimation outputs
  wire                            che_buf_ready;
  wire                            che_buf_done;
  wire                            che_rb_req;
  wire [         RFL_BSLOT_W-1:0] che_rb_slot;
  wire                            che_rb_ant;
  wire [            RFL_SC_W-1:0] che_rb_sc;
  wire [           RFL_NESET-1:0] che_es_en;
  wire [           RFL_NESET-1:0] che_es_we;
  wire [RFL_NESET*RFL_EST_AW-1:0] che_es_addr;
  wire [RFL_NESET*RFL_CPLX_W-1:0] che_es_wdata;
  wire                            che_re_ready;
  wire                            che_set_free;
  wire [          RFL_ESET_W-1:0] che_set_free_id;
  wire                            che_wcoef_rvalid;
  wire [         RFL_WCOEF_W-1:0] che_wcoef_rdata;
  wire                            che_eq_valid;
  wire                            che_eq_kind;
  wire                            che_eq_abort;
  wire                            che_eq_last;
  wire [           RFL_CTX_W-1:0] che_eq_ctx;
  wire [           RFL_SYM_W-1:0] che_eq_sym;
  wire [            RFL_SC_W-1:0] che_eq_sc;
  wire [          RFL_CPLX_W-1:0] che_eq_y0;
  wire [          RFL_CPLX_W-1:0] che_eq_y1;
  wire [           RFL_EXP_W-1:0] che_eq_yexp0;
  wire [           RFL_EXP_W-1:0] che_eq_yexp1;
  wire [        2*RFL_HVAL_W-1:0] che_eq_h0;
  wire [        2*RFL_HVAL_W-1:0] che_eq_h1;
  wire [          RFL_HEXP_W-1:0] che_eq_hexp;
  wire [          RFL_NVAR_W-1:0] che_eq_nvar;
  wire [          RFL_NEXP_W-1:0] che_eq_nexp;
  // Two-layer estimates and covariance; the equalizer takes them once it
  // equalizes two layers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        2*RFL_HVAL_W-1:0] che_eq_h2;
  wire [        2*RFL_HVAL_W-1:0] che_eq_h3;
  wire [          RFL_NCOV_W-1:0] che_eq_r00;
  wire [          RFL_NCOV_W-1:0] che_eq_r11;
  wire [        2*RFL_NCOV_W-1:0] che_eq_r01;
  wire [           RFL_SYM_W-1:0] che_eq_dsym;
  /* verilator lint_on UNUSEDSIGNAL */
  // Tracking measurements, for the tracking unit
  /* verilator lint_off UNUSEDSIGNAL */
  wire                            che_trk_valid;
  wire [           RFL_CTX_W-1:0] che_trk_ctx;
  wire [           RFL_SYM_W-1:0] che_trk_sym;
  wire [        2*RFL_HVAL_W-1:0] che_trk_slope;
  wire                            che_trk_dphase_valid;
  wire [        2*RFL_HVAL_W-1:0] che_trk_dphase;
  wire [           RFL_SYM_W-1:0] che_trk_dsym_prev;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                            che_seq_req_valid;
  wire [                    30:0] che_seq_req_cinit;
  wire [                    16:0] che_seq_req_start;
  wire [                     6:0] che_seq_req_words;
  wire                            che_seq_out_ready;

  // Sequence generator outputs; user 1 has no requester yet
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           SEQ_USERS-1:0] seq_req_ready;
  wire [           SEQ_USERS-1:0] seq_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                    23:0] seq_out_data;
  wire                            seq_out_last;

  // Equalizer outputs
  wire                            eq_che_ready;
  wire                            eq_job_done;
  wire [           RFL_CTX_W-1:0] eq_job_ctx;
  wire                            eq_job_aborted;
  wire [      RFL_BEAT_CNT_W-1:0] eq_job_beats;
  wire                            eq_out_idle;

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
      .ctl_act_noise_bias   (ctl_act_noise_bias),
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
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .srst             (ctl_srst),
      .in_valid         (in_valid),
      .in_a0_i          (in_a0_i),
      .in_a0_q          (in_a0_q),
      .in_a1_i          (in_a1_i),
      .in_a1_q          (in_a1_q),
      .ctl_ing_dc_shift (ctl_ing_dc_shift),
      .ctl_ing_dc_freeze(ctl_ing_dc_freeze),
      .ctl_ing_gain     (ctl_ing_gain),
      .ctl_ing_pwr_log2 (ctl_ing_pwr_log2),
      .ctl_ing_nco_freq (ctl_ing_nco_freq),
      .ing_smp_valid    (ing_smp_valid),
      .ing_smp_a0       (ing_smp_a0),
      .ing_smp_a1       (ing_smp_a1),
      .ing_smp_time     (ing_smp_time),
      .ing_time         (ing_time),
      .ing_overrun      (ing_overrun),
      .ing_drops        (ing_drops),
      .ing_dc_est0      (ing_dc_est0),
      .ing_dc_est1      (ing_dc_est1),
      .ing_pwr0         (ing_pwr0),
      .ing_pwr1         (ing_pwr1),
      .ing_clip0        (ing_clip0),
      .ing_clip1        (ing_clip1),
      .ing_pwr_ready    (ing_pwr_ready)
  );

  // Symbol grid and FFT window
  rfl_symbol_timing u_symbol_timing (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .srst            (ctl_srst),
      .ing_smp_valid   (ing_smp_valid),
      .ing_smp_a0      (ing_smp_a0),
      .ing_smp_a1      (ing_smp_a1),
      .ing_smp_time    (ing_smp_time),
      .ctl_grid_start  (ctl_grid_start),
      .ctl_grid_time   (ctl_grid_time),
      .ctl_grid_frame  (ctl_grid_frame),
      .ctl_grid_slot   (ctl_grid_slot),
      .ctl_act_mu      (ctl_act_mu),
      .ctl_act_win     (ctl_act_win),
      .ctl_commit_req  (ctl_commit_req),
      .ctl_prog_win    (ctl_prog_win),
      .ctl_carrier_req (ctl_carrier_req),
      .ctl_prog_mu     (ctl_prog_mu),
      .ctl_slip_req    (ctl_slip_req),
      .ctl_slip_late   (ctl_slip_late),
      .ctl_slot_job    (ctl_slot_job),
      .ctl_slot_ctx    (ctl_slot_ctx),
      .ctl_slot_need   (ctl_slot_need),
      .sym_win_valid   (sym_win_valid),
      .sym_win_a0      (sym_win_a0),
      .sym_win_a1      (sym_win_a1),
      .sym_win_idx     (sym_win_idx),
      .sym_win_first   (sym_win_first),
      .sym_win_last    (sym_win_last),
      .sym_win_sym     (sym_win_sym),
      .sym_win_slot    (sym_win_slot),
      .sym_win_ctx     (sym_win_ctx),
      .sym_win_mu      (sym_win_mu),
      .sym_slot_start  (sym_slot_start),
      .sym_frame       (sym_frame),
      .sym_slot        (sym_slot),
      .sym_sym         (sym_sym),
      .sym_sym_end     (sym_sym_end),
      .sym_end_sym     (sym_end_sym),
      .sym_slot_time   (sym_slot_time),
      .sym_grid_run    (sym_grid_run),
      .sym_grid_armed  (sym_grid_armed),
      .sym_grid_started(sym_grid_started),
      .sym_commit_take (sym_commit_take),
      .sym_carrier_take(sym_carrier_take),
      .sym_mu          (sym_mu),
      .sym_slip_pending(sym_slip_pending)
  );

  // FFT
  rfl_fft u_fft (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .srst          (ctl_srst),
      .sym_win_valid (sym_win_valid),
      .sym_win_a0    (sym_win_a0),
      .sym_win_a1    (sym_win_a1),
      .sym_win_idx   (sym_win_idx),
      .sym_win_first (sym_win_first),
      .sym_win_last  (sym_win_last),
      .sym_win_sym   (sym_win_sym),
      .sym_win_slot  (sym_win_slot),
      .sym_win_ctx   (sym_win_ctx),
      .sym_win_mu    (sym_win_mu),
      .ctl_ctx_desc  (ctl_ctx_desc),
      .ctl_ctx_abort (ctl_ctx_abort),
      .fft_slot_req  (fft_slot_req),
      .fft_slot_ctx  (fft_slot_ctx),
      .fft_slot_sym  (fft_slot_sym),
      .buf_slot_ready(buf_slot_ready),
      .buf_slot_id   (buf_slot_id),
      .fft_wr_valid  (fft_wr_valid),
      .fft_wr_slot   (fft_wr_slot),
      .fft_wr_ant    (fft_wr_ant),
      .fft_wr_sc     (fft_wr_sc),
      .fft_wr_data   (fft_wr_data),
      .fft_sym_done  (fft_sym_done),
      .fft_done_slot (fft_done_slot),
      .fft_done_exp0 (fft_done_exp0),
      .fft_done_exp1 (fft_done_exp1),
      .fft_drop      (fft_drop),
      .fft_drop_ctx  (fft_drop_ctx)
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
      .che_set_free_id      (che_set_free_id)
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
      .che_trk_dsym_prev   (che_trk_dsym_prev)
  );

  // Gold sequence generator; user 1 is reserved for PBCH DMRS requests
  // from SSB detection and stays idle until that unit is built
  rfl_seqgen #(
      .NUSER(SEQ_USERS)
  ) u_seqgen (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .srst         (ctl_srst),
      .usr_req_valid({1'b0, che_seq_req_valid}),
      .seq_req_ready(seq_req_ready),
      .usr_req_cinit({31'd0, che_seq_req_cinit}),
      .usr_req_start({17'd0, che_seq_req_start}),
      .usr_req_words({7'd0, che_seq_req_words}),
      .seq_out_valid(seq_out_valid),
      .usr_out_ready({1'b1, che_seq_out_ready}),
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
      .che_eq_y0     (che_eq_y0),
      .che_eq_y1     (che_eq_y1),
      .che_eq_yexp0  (che_eq_yexp0),
      .che_eq_yexp1  (che_eq_yexp1),
      .che_eq_h0     (che_eq_h0),
      .che_eq_h1     (che_eq_h1),
      .che_eq_hexp   (che_eq_hexp),
      .che_eq_nvar   (che_eq_nvar),
      .che_eq_nexp   (che_eq_nexp),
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

  // The control stream carries PDCCH and PBCH packets, whose units are not
  // built yet, so it stays idle and its TREADY is not looked at
  assign m_ctrl_tvalid = 1'b0;
  assign m_ctrl_tdata  = 64'd0;
  assign m_ctrl_tlast  = 1'b0;
  assign m_ctrl_tuser  = 16'd0;

endmodule
