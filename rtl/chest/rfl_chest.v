// Channel estimation and Wiener interpolation

module rfl_chest (
    clk,
    rst_n,
    srst,
    ctl_ctx_desc,
    ctl_ctx_abort,
    ctl_nbias,
    ctl_wcoef_we,
    ctl_wcoef_re,
    ctl_wcoef_addr,
    ctl_wcoef_wdata,
    che_wcoef_rvalid,
    che_wcoef_rdata,
    buf_che_valid,
    che_buf_ready,
    buf_che_slot,
    buf_che_ctx,
    buf_che_sym,
    buf_che_set,
    buf_che_exp0,
    buf_che_exp1,
    che_buf_done,
    che_rb_req,
    che_rb_slot,
    che_rb_ant,
    che_rb_sc,
    buf_rb_gnt,
    buf_rb_rvalid,
    buf_rb_rdata,
    che_es_en,
    che_es_we,
    che_es_addr,
    che_es_wdata,
    buf_es_rdata,
    buf_re_valid,
    che_re_ready,
    buf_re_kind,
    buf_re_abort,
    buf_re_last,
    buf_re_ctx,
    buf_re_sym,
    buf_re_sc,
    buf_re_set,
    buf_re_set_last,
    buf_re_y0,
    buf_re_y1,
    buf_re_exp0,
    buf_re_exp1,
    che_set_free,
    che_set_free_id,
    che_seq_req_valid,
    seq_req_ready,
    che_seq_req_cinit,
    che_seq_req_start,
    che_seq_req_words,
    seq_out_valid,
    che_seq_out_ready,
    seq_out_data,
    seq_out_last,
    che_eq_valid,
    eq_che_ready,
    che_eq_kind,
    che_eq_abort,
    che_eq_last,
    che_eq_ctx,
    che_eq_sym,
    che_eq_sc,
    che_eq_y0,
    che_eq_y1,
    che_eq_yexp0,
    che_eq_yexp1,
    che_eq_h0,
    che_eq_h1,
    che_eq_h2,
    che_eq_h3,
    che_eq_hexp,
    che_eq_nvar,
    che_eq_r00,
    che_eq_r11,
    che_eq_r01,
    che_eq_nexp,
    che_eq_dsym,
    che_trk_valid,
    che_trk_ctx,
    che_trk_sym,
    che_trk_slope,
    che_trk_dphase_valid,
    che_trk_dphase,
    che_trk_dsym_prev,
    che_trk_rec_req,
    che_trk_rec_ctx,
    che_trk_rec_sym,
    trk_che_rec_gnt,
    trk_che_rec_window
);

  `include "rfl_defs.vh"

  localparam integer PIL_W = 9;
  localparam integer TAPS_W = 4;
  localparam integer TAP_W = 3;
  localparam integer SHIFT_W = 4;
  localparam integer GRP_W = 6;
  localparam integer PEXP_W = 5;
  localparam integer PEXP_SET_W = 2 * PEXP_W;
  localparam integer CLASS_W = 2;
  localparam integer BIAS_W = 16;
  localparam integer DIAG_W = 32;
  localparam integer CROSS_W = 33;
  localparam integer NZ_W = 64;
  localparam integer NZ_AW = 7;

  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_LS = 2'd1;
  localparam [STATE_W-1:0] ST_SMOOTH = 2'd2;
  localparam [1:0] CDM_ONE = 2'd1;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  input wire [RFL_NCTX-1:0] ctl_ctx_abort;
  input wire [RFL_WSET_N*BIAS_W-1:0] ctl_nbias;
  input wire ctl_wcoef_we;
  input wire ctl_wcoef_re;
  input wire [RFL_WCOEF_AW-1:0] ctl_wcoef_addr;
  input wire [RFL_WCOEF_W-1:0] ctl_wcoef_wdata;
  output wire che_wcoef_rvalid;
  output wire [RFL_WCOEF_W-1:0] che_wcoef_rdata;
  input wire buf_che_valid;
  output wire che_buf_ready;
  input wire [RFL_BSLOT_W-1:0] buf_che_slot;
  input wire [RFL_CTX_W-1:0] buf_che_ctx;
  input wire [RFL_SYM_W-1:0] buf_che_sym;
  input wire [RFL_ESET_W-1:0] buf_che_set;
  input wire [RFL_EXP_W-1:0] buf_che_exp0;
  input wire [RFL_EXP_W-1:0] buf_che_exp1;
  output reg che_buf_done;
  output wire che_rb_req;
  output wire [RFL_BSLOT_W-1:0] che_rb_slot;
  output wire che_rb_ant;
  output wire [RFL_SC_W-1:0] che_rb_sc;
  input wire buf_rb_gnt;
  input wire buf_rb_rvalid;
  input wire [RFL_CPLX_W-1:0] buf_rb_rdata;
  output reg [RFL_NESET-1:0] che_es_en;
  output reg [RFL_NESET-1:0] che_es_we;
  output reg [RFL_NESET*RFL_EST_AW-1:0] che_es_addr;
  output reg [RFL_NESET*RFL_CPLX_W-1:0] che_es_wdata;
  input wire [RFL_NESET*RFL_CPLX_W-1:0] buf_es_rdata;
  input wire buf_re_valid;
  output wire che_re_ready;
  input wire buf_re_kind;
  input wire buf_re_abort;
  input wire buf_re_last;
  input wire [RFL_CTX_W-1:0] buf_re_ctx;
  input wire [RFL_SYM_W-1:0] buf_re_sym;
  input wire [RFL_SC_W-1:0] buf_re_sc;
  input wire [RFL_ESET_W-1:0] buf_re_set;
  input wire buf_re_set_last;
  input wire [RFL_CPLX_W-1:0] buf_re_y0;
  input wire [RFL_CPLX_W-1:0] buf_re_y1;
  input wire [RFL_EXP_W-1:0] buf_re_exp0;
  input wire [RFL_EXP_W-1:0] buf_re_exp1;
  output wire che_set_free;
  output wire [RFL_ESET_W-1:0] che_set_free_id;
  output wire che_seq_req_valid;
  input wire seq_req_ready;
  output wire [30:0] che_seq_req_cinit;
  output wire [16:0] che_seq_req_start;
  output wire [6:0] che_seq_req_words;
  input wire seq_out_valid;
  output wire che_seq_out_ready;
  input wire [23:0] seq_out_data;
  input wire seq_out_last;
  output wire che_eq_valid;
  input wire eq_che_ready;
  output wire che_eq_kind;
  output wire che_eq_abort;
  output wire che_eq_last;
  output wire [RFL_CTX_W-1:0] che_eq_ctx;
  output wire [RFL_SYM_W-1:0] che_eq_sym;
  output wire [RFL_SC_W-1:0] che_eq_sc;
  output wire [RFL_CPLX_W-1:0] che_eq_y0;
  output wire [RFL_CPLX_W-1:0] che_eq_y1;
  output wire [RFL_EXP_W-1:0] che_eq_yexp0;
  output wire [RFL_EXP_W-1:0] che_eq_yexp1;
  output wire [2*RFL_HVAL_W-1:0] che_eq_h0;
  output wire [2*RFL_HVAL_W-1:0] che_eq_h1;
  output wire [2*RFL_HVAL_W-1:0] che_eq_h2;
  output wire [2*RFL_HVAL_W-1:0] che_eq_h3;
  output wire [RFL_HEXP_W-1:0] che_eq_hexp;
  output wire [RFL_NVAR_W-1:0] che_eq_nvar;
  output wire [RFL_NCOV_W-1:0] che_eq_r00;
  output wire [RFL_NCOV_W-1:0] che_eq_r11;
  output wire [2*RFL_NCOV_W-1:0] che_eq_r01;
  output wire [RFL_NEXP_W-1:0] che_eq_nexp;
  output wire [RFL_SYM_W-1:0] che_eq_dsym;
  output wire che_trk_valid;
  output wire [RFL_CTX_W-1:0] che_trk_ctx;
  output wire [RFL_SYM_W-1:0] che_trk_sym;
  output wire [2*RFL_HVAL_W-1:0] che_trk_slope;
  output wire che_trk_dphase_valid;
  output wire [2*RFL_HVAL_W-1:0] che_trk_dphase;
  output wire [RFL_SYM_W-1:0] che_trk_dsym_prev;
  output wire che_trk_rec_req;
  output wire [RFL_CTX_W-1:0] che_trk_rec_ctx;
  output wire [RFL_SYM_W-1:0] che_trk_rec_sym;
  input wire trk_che_rec_gnt;
  input wire [RFL_TRK_TIME_W-1:0] trk_che_rec_window;

  // Track the DMRS job
  reg [STATE_W-1:0] job_state;
  reg job_start;
  reg [RFL_CTX_W-1:0] job_ctx;
  reg [RFL_BSLOT_W-1:0] job_bslot;
  reg [RFL_SYM_W-1:0] job_sym;
  reg [RFL_ESET_W-1:0] job_set;
  reg [3*BIAS_W-1:0] job_bias;
  reg [PEXP_W-1:0] job_pexp0;
  reg [PEXP_W-1:0] job_pexp1;

  // Keep block exponents per set and antenna. Both ports of a job come from
  // the same symbol and power offset, so one entry serves both.
  reg [RFL_NESET*PEXP_SET_W-1:0] set_pexp;
  reg [RFL_NESET*RFL_SYM_W-1:0] set_dsym;

  wire job_take = buf_che_valid && che_buf_ready;
  wire job_abort = ctl_ctx_abort[job_ctx];

  assign che_buf_ready = (job_state == ST_IDLE) && !job_start && !srst;

  // Decode the job's descriptor
  wire [RFL_D_W-1:0] desc = ctl_ctx_desc[job_ctx*RFL_D_W+:RFL_D_W];
  wire [RFL_RB_MAX-1:0] job_alloc = desc[RFL_D_ALLOC_LSB+:RFL_RB_MAX];
  wire [RFL_RB_W-1:0] job_nrb = desc[RFL_D_NRB_LSB+:RFL_RB_W];
  wire [RFL_CRB_W-1:0] job_crb0 = desc[RFL_D_CRB0_LSB+:RFL_CRB_W];
  wire job_type = desc[RFL_D_DMTYPE_BIT];
  wire job_mu = desc[RFL_D_MU_BIT];
  wire [2:0] job_port0 = desc[RFL_D_PORT0_LSB+:3];
  wire [2:0] job_port1 = desc[RFL_D_PORT1_LSB+:3];
  wire job_layers = desc[RFL_D_LAYERS_BIT];
  wire [RFL_FRAME_W-1:0] job_frame = desc[RFL_D_FRAME_LSB+:RFL_FRAME_W];
  wire [RFL_NSYM-1:0] job_dmrs = desc[RFL_D_DMSYM_LSB+:RFL_NSYM];
  wire [1:0] job_cdm = desc[RFL_D_CDM_LSB+:2];
  wire job_nscid = desc[RFL_D_NSCID_BIT];
  wire [15:0] job_nid = desc[RFL_D_NID_LSB+:16];
  wire [RFL_SLOT_W-1:0] job_slot = desc[RFL_D_SLOT_LSB+:RFL_SLOT_W];
  wire [1:0] job_prg = desc[RFL_D_PRG_LSB+:2];
  wire [RFL_D_RBG_W-1:0] job_rbg = desc[RFL_D_RBG_LSB+:RFL_D_RBG_W];
  wire [RFL_WSET_W-1:0] job_wint = desc[RFL_D_WIN_LSB+:RFL_WSET_W];
  wire [RFL_WSET_W-1:0] job_wleft = desc[RFL_D_WLEFT_LSB+:RFL_WSET_W];
  wire [RFL_WSET_W-1:0] job_wright = desc[RFL_D_WRIGHT_LSB+:RFL_WSET_W];

  // Set the pilot exponent: m * 2^(exp + 1) is H / sqrt(n) for one CDM
  // group without data, m * 2^exp for two or three
  wire [RFL_CTX_W-1:0] take_ctx = buf_che_ctx;
  wire [1:0] take_cdm = ctl_ctx_desc[take_ctx*RFL_D_W+RFL_D_CDM_LSB+:2];
  wire take_one = (take_cdm == CDM_ONE);
  wire [RFL_WSET_W-1:0] take_wint = ctl_ctx_desc[take_ctx*RFL_D_W+RFL_D_WIN_LSB+:RFL_WSET_W];
  wire [RFL_WSET_W-1:0] take_wleft = ctl_ctx_desc[take_ctx*RFL_D_W+RFL_D_WLEFT_LSB+:RFL_WSET_W];
  wire [RFL_WSET_W-1:0] take_wright = ctl_ctx_desc[take_ctx*RFL_D_W+RFL_D_WRIGHT_LSB+:RFL_WSET_W];
  wire [PEXP_W-1:0] take_pexp0 = {1'b0, buf_che_exp0} + {4'b0000, take_one};
  wire [PEXP_W-1:0] take_pexp1 = {1'b0, buf_che_exp1} + {4'b0000, take_one};
  wire [PEXP_W-1:0] job_pexp_max = (job_pexp0 > job_pexp1) ? job_pexp0 : job_pexp1;
  wire [SHIFT_W-1:0] job_shift0 = job_pexp_max[SHIFT_W-1:0] - job_pexp0[SHIFT_W-1:0];
  wire [SHIFT_W-1:0] job_shift1 = job_pexp_max[SHIFT_W-1:0] - job_pexp1[SHIFT_W-1:0];

  wire ls_done;
  wire ls_any;
  wire [RFL_RB_W-1:0] ls_last;
  wire sm_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state <= ST_IDLE;
      job_start <= 1'b0;
      job_ctx <= {RFL_CTX_W{1'b0}};
      job_set <= {RFL_ESET_W{1'b0}};
      che_buf_done <= 1'b0;
      set_pexp <= {(RFL_NESET * PEXP_SET_W) {1'b0}};
      set_dsym <= {(RFL_NESET * RFL_SYM_W) {1'b0}};
    end else if (srst) begin
      job_state <= ST_IDLE;
      job_start <= 1'b0;
      job_ctx <= {RFL_CTX_W{1'b0}};
      job_set <= {RFL_ESET_W{1'b0}};
      che_buf_done <= 1'b0;
      set_pexp <= {(RFL_NESET * PEXP_SET_W) {1'b0}};
      set_dsym <= {(RFL_NESET * RFL_SYM_W) {1'b0}};
    end else begin
      job_start <= job_take;
      che_buf_done <= 1'b0;
      if (job_take) begin
        job_ctx <= buf_che_ctx;
        job_set <= buf_che_set;
        set_pexp[buf_che_set*PEXP_SET_W+:PEXP_SET_W] <= {take_pexp1, take_pexp0};
        set_dsym[buf_che_set*RFL_SYM_W+:RFL_SYM_W] <= buf_che_sym;
      end
      case (job_state)
        ST_IDLE: begin
          if (job_start) begin
            job_state <= ST_LS;
          end
        end
        ST_LS: begin
          if (ls_done) begin
            if (ls_any && !job_abort) begin
              job_state <= ST_SMOOTH;
            end else begin
              job_state <= ST_IDLE;
              che_buf_done <= 1'b1;
            end
          end
        end
        ST_SMOOTH: begin
          if (sm_done) begin
            job_state <= ST_IDLE;
            che_buf_done <= 1'b1;
          end
        end
        default: job_state <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (job_take) begin
      job_bslot <= buf_che_slot;
      job_sym <= buf_che_sym;
      job_bias <= {
        ctl_nbias[take_wright*BIAS_W+:BIAS_W],
        ctl_nbias[take_wleft*BIAS_W+:BIAS_W],
        ctl_nbias[take_wint*BIAS_W+:BIAS_W]
      };
      job_pexp0 <= take_pexp0;
      job_pexp1 <= take_pexp1;
    end
  end

  wire sm_start = (job_state == ST_LS) && ls_done && ls_any && !job_abort;

  // Despread the DMRS
  wire ls_we;
  wire [RFL_EST_AW-1:0] ls_addr;
  wire [RFL_CPLX_W-1:0] ls_wdata;
  wire [1:0] ls_trk_value;
  wire ls_trk_segf;
  wire [RFL_RB_W+1:0] ls_trk_place;

  rfl_chest_ls u_ls (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .che_ls_start     (job_start),
      .che_job_alloc    (job_alloc),
      .che_job_nrb      (job_nrb),
      .che_job_crb0     (job_crb0),
      .che_job_type     (job_type),
      .che_job_port0    (job_port0),
      .che_job_port1    (job_port1),
      .che_job_layers   (job_layers),
      .che_job_cdm      (job_cdm),
      .che_job_prg      (job_prg),
      .che_job_nscid    (job_nscid),
      .che_job_nid      (job_nid),
      .che_job_slot     (job_slot),
      .che_job_sym      (job_sym),
      .che_job_bslot    (job_bslot),
      .che_job_abort    (job_abort),
      .che_ls_done      (ls_done),
      .che_ls_any       (ls_any),
      .che_ls_last      (ls_last),
      .che_seq_req_valid(che_seq_req_valid),
      .seq_req_ready    (seq_req_ready),
      .che_seq_req_cinit(che_seq_req_cinit),
      .che_seq_req_start(che_seq_req_start),
      .che_seq_req_words(che_seq_req_words),
      .seq_out_valid    (seq_out_valid),
      .che_seq_out_ready(che_seq_out_ready),
      .seq_out_data     (seq_out_data),
      .seq_out_last     (seq_out_last),
      .che_rb_req       (che_rb_req),
      .che_rb_slot      (che_rb_slot),
      .che_rb_ant       (che_rb_ant),
      .che_rb_sc        (che_rb_sc),
      .buf_rb_gnt       (buf_rb_gnt),
      .buf_rb_rvalid    (buf_rb_rvalid),
      .buf_rb_rdata     (buf_rb_rdata),
      .che_ls_we        (ls_we),
      .che_ls_addr      (ls_addr),
      .che_ls_wdata     (ls_wdata),
      .che_ls_trk_value (ls_trk_value),
      .che_ls_trk_segf  (ls_trk_segf),
      .che_ls_trk_place (ls_trk_place)
  );

  // Measure the phase slope and the phase against the previous DMRS symbol
  rfl_chest_track u_track (
      .clk                 (clk),
      .rst_n               (rst_n),
      .srst                (srst),
      .che_trk_start       (job_start),
      .che_trk_end         (ls_done),
      .che_trk_abort       (job_abort),
      .che_job_ctx         (job_ctx),
      .che_job_frame       (job_frame),
      .che_job_slot        (job_slot),
      .che_job_dmrs        (job_dmrs),
      .che_job_sym         (job_sym),
      .che_job_ports       ({job_layers, job_port1, job_port0}),
      .che_job_type        (job_type),
      .che_job_nrb         (job_nrb),
      .che_job_mu          (job_mu),
      .che_job_pexp0       (job_pexp0),
      .che_job_pexp1       (job_pexp1),
      .che_ls_we           (ls_we),
      .che_ls_wdata        (ls_wdata),
      .che_ls_trk_value    (ls_trk_value),
      .che_ls_trk_segf     (ls_trk_segf),
      .che_ls_trk_place    (ls_trk_place),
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

  // Smooth the pilots
  wire sm_req_valid;
  wire fir_sm_ready;
  wire sm_req_set;
  wire [PIL_W-1:0] sm_req_start;
  wire [TAPS_W-1:0] sm_req_taps;
  wire [RFL_WCOEF_AW-1:0] sm_req_coef;
  wire [TAP_W-1:0] sm_req_self;
  wire [1:0] sm_req_mask;
  wire [GRP_W-1:0] sm_req_group;
  wire sm_req_rbend;
  wire [CLASS_W-1:0] sm_req_class;
  wire sm_close;
  wire fir_cov_valid;
  wire [DIAG_W-1:0] fir_cov_r00;
  wire [DIAG_W-1:0] fir_cov_r11;
  wire [CROSS_W-1:0] fir_cov_re;
  wire [CROSS_W-1:0] fir_cov_im;
  wire [GRP_W-1:0] fir_cov_group;
  wire fir_cov_rbend;
  wire [CLASS_W-1:0] fir_cov_class;
  wire nz_rb_done;
  wire nz_done;

  rfl_chest_smooth u_smooth (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .che_sm_start     (sm_start),
      .che_job_alloc    (job_alloc),
      .che_job_crb_lsb  (job_crb0[1:0]),
      .che_job_prg      (job_prg),
      .che_job_type     (job_type),
      .che_job_layers   (job_layers),
      .che_job_lambda0  (job_port0[2:1]),
      .che_job_lambda1  (job_port1[2:1]),
      .che_job_rbg      (job_rbg),
      .che_job_wint     (job_wint),
      .che_job_wleft    (job_wleft),
      .che_job_wright   (job_wright),
      .che_job_set      (job_set),
      .che_job_abort    (job_abort),
      .che_ls_last      (ls_last),
      .che_sm_req_valid (sm_req_valid),
      .che_fir_sm_ready (fir_sm_ready),
      .che_sm_req_set   (sm_req_set),
      .che_sm_req_start (sm_req_start),
      .che_sm_req_taps  (sm_req_taps),
      .che_sm_req_coef  (sm_req_coef),
      .che_sm_req_self  (sm_req_self),
      .che_sm_req_mask  (sm_req_mask),
      .che_sm_req_group (sm_req_group),
      .che_sm_req_rbend (sm_req_rbend),
      .che_sm_req_class (sm_req_class),
      .che_fir_cov_valid(fir_cov_valid),
      .che_nz_rb_done   (nz_rb_done),
      .che_nz_done      (nz_done),
      .che_sm_close     (sm_close),
      .che_sm_done      (sm_done)
  );

  // Form the noise covariance per RB group
  wire ip_nz_ren;
  wire [NZ_AW-1:0] ip_nz_addr;
  wire [NZ_W-1:0] nz_rdata;

  rfl_chest_noise u_noise (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .che_fir_cov_valid(fir_cov_valid),
      .che_fir_cov_r00  (fir_cov_r00),
      .che_fir_cov_r11  (fir_cov_r11),
      .che_fir_cov_re   (fir_cov_re),
      .che_fir_cov_im   (fir_cov_im),
      .che_fir_cov_group(fir_cov_group),
      .che_fir_cov_rbend(fir_cov_rbend),
      .che_fir_cov_class(fir_cov_class),
      .che_sm_close     (sm_close),
      .che_job_set      (job_set),
      .che_job_type     (job_type),
      .che_job_cdm      (job_cdm),
      .che_job_layers   (job_layers),
      .che_job_bias     (job_bias),
      .che_job_pexp     (job_pexp_max),
      .che_nz_rb_done   (nz_rb_done),
      .che_nz_done      (nz_done),
      .che_ip_nz_ren    (ip_nz_ren),
      .che_ip_nz_addr   (ip_nz_addr),
      .che_nz_rdata     (nz_rdata)
  );

  // Share the filter bank. The pilot window forgets a set when it is
  // released and when a DMRS job takes it, because the buffers can also
  // release a set that never passed through the RE stream.
  wire ip_req_valid;
  wire fir_ip_ready;
  wire ip_req_set;
  wire ip_req_layers;
  wire [PIL_W-1:0] ip_req_start;
  wire [TAPS_W-1:0] ip_req_taps;
  wire [RFL_WCOEF_AW-1:0] ip_req_coef;
  wire [SHIFT_W-1:0] ip_req_shift0;
  wire [SHIFT_W-1:0] ip_req_shift1;
  wire fir_ip_busy;
  wire fir_ip_done;
  wire fir_es_en;
  wire fir_es_set;
  wire [RFL_EST_AW-1:0] fir_es_addr;
  wire fir_res_valid;
  wire [8*RFL_HVAL_W-1:0] fir_res_h;
  reg [RFL_NESET-1:0] win_flush;
  integer flush_index;

  always @(*) begin
    for (flush_index = 0; flush_index < RFL_NESET; flush_index = flush_index + 1) begin
      win_flush[flush_index] = (che_set_free && (che_set_free_id == flush_index[RFL_ESET_W-1:0])) ||
          (job_take && (buf_che_set == flush_index[RFL_ESET_W-1:0]));
    end
  end

  rfl_chest_fir u_fir (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .che_sm_req_valid (sm_req_valid),
      .che_fir_sm_ready (fir_sm_ready),
      .che_sm_req_set   (sm_req_set),
      .che_sm_req_start (sm_req_start),
      .che_sm_req_taps  (sm_req_taps),
      .che_sm_req_coef  (sm_req_coef),
      .che_sm_req_self  (sm_req_self),
      .che_sm_req_mask  (sm_req_mask),
      .che_sm_req_group (sm_req_group),
      .che_sm_req_rbend (sm_req_rbend),
      .che_sm_req_class (sm_req_class),
      .che_sm_layers    (job_layers),
      .che_sm_shift0    (job_shift0),
      .che_sm_shift1    (job_shift1),
      .che_ip_req_valid (ip_req_valid),
      .che_fir_ip_ready (fir_ip_ready),
      .che_ip_req_set   (ip_req_set),
      .che_ip_req_layers(ip_req_layers),
      .che_ip_req_start (ip_req_start),
      .che_ip_req_taps  (ip_req_taps),
      .che_ip_req_coef  (ip_req_coef),
      .che_ip_req_shift0(ip_req_shift0),
      .che_ip_req_shift1(ip_req_shift1),
      .che_fir_ip_busy  (fir_ip_busy),
      .che_fir_ip_done  (fir_ip_done),
      .che_flush        (win_flush),
      .che_fir_es_en    (fir_es_en),
      .che_fir_es_set   (fir_es_set),
      .che_fir_es_addr  (fir_es_addr),
      .buf_es_rdata     (buf_es_rdata),
      .ctl_wcoef_we     (ctl_wcoef_we),
      .ctl_wcoef_re     (ctl_wcoef_re),
      .ctl_wcoef_addr   (ctl_wcoef_addr),
      .ctl_wcoef_wdata  (ctl_wcoef_wdata),
      .che_wcoef_rvalid (che_wcoef_rvalid),
      .che_wcoef_rdata  (che_wcoef_rdata),
      .che_fir_res_valid(fir_res_valid),
      .che_fir_res_h    (fir_res_h),
      .che_fir_cov_valid(fir_cov_valid),
      .che_fir_cov_r00  (fir_cov_r00),
      .che_fir_cov_r11  (fir_cov_r11),
      .che_fir_cov_re   (fir_cov_re),
      .che_fir_cov_im   (fir_cov_im),
      .che_fir_cov_group(fir_cov_group),
      .che_fir_cov_rbend(fir_cov_rbend),
      .che_fir_cov_class(fir_cov_class)
  );

  // Serve the RE stream
  rfl_chest_interp u_interp (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .ctl_ctx_desc     (ctl_ctx_desc),
      .che_pexp         (set_pexp),
      .che_set_dsym     (set_dsym),
      .buf_re_valid     (buf_re_valid),
      .che_re_ready     (che_re_ready),
      .buf_re_kind      (buf_re_kind),
      .buf_re_abort     (buf_re_abort),
      .buf_re_last      (buf_re_last),
      .buf_re_ctx       (buf_re_ctx),
      .buf_re_sym       (buf_re_sym),
      .buf_re_sc        (buf_re_sc),
      .buf_re_set       (buf_re_set),
      .buf_re_set_last  (buf_re_set_last),
      .buf_re_y0        (buf_re_y0),
      .buf_re_y1        (buf_re_y1),
      .buf_re_exp0      (buf_re_exp0),
      .buf_re_exp1      (buf_re_exp1),
      .che_ip_req_valid (ip_req_valid),
      .che_fir_ip_ready (fir_ip_ready),
      .che_ip_req_set   (ip_req_set),
      .che_ip_req_layers(ip_req_layers),
      .che_ip_req_start (ip_req_start),
      .che_ip_req_taps  (ip_req_taps),
      .che_ip_req_coef  (ip_req_coef),
      .che_ip_req_shift0(ip_req_shift0),
      .che_ip_req_shift1(ip_req_shift1),
      .che_fir_ip_busy  (fir_ip_busy),
      .che_fir_ip_done  (fir_ip_done),
      .che_fir_res_valid(fir_res_valid),
      .che_fir_res_h    (fir_res_h),
      .che_ip_nz_ren    (ip_nz_ren),
      .che_ip_nz_addr   (ip_nz_addr),
      .che_nz_rdata     (nz_rdata),
      .che_set_free     (che_set_free),
      .che_set_free_id  (che_set_free_id),
      .che_eq_valid     (che_eq_valid),
      .eq_che_ready     (eq_che_ready),
      .che_eq_kind      (che_eq_kind),
      .che_eq_abort     (che_eq_abort),
      .che_eq_last      (che_eq_last),
      .che_eq_ctx       (che_eq_ctx),
      .che_eq_sym       (che_eq_sym),
      .che_eq_sc        (che_eq_sc),
      .che_eq_y0        (che_eq_y0),
      .che_eq_y1        (che_eq_y1),
      .che_eq_yexp0     (che_eq_yexp0),
      .che_eq_yexp1     (che_eq_yexp1),
      .che_eq_h0        (che_eq_h0),
      .che_eq_h1        (che_eq_h1),
      .che_eq_h2        (che_eq_h2),
      .che_eq_h3        (che_eq_h3),
      .che_eq_hexp      (che_eq_hexp),
      .che_eq_nvar      (che_eq_nvar),
      .che_eq_r00       (che_eq_r00),
      .che_eq_r11       (che_eq_r11),
      .che_eq_r01       (che_eq_r01),
      .che_eq_nexp      (che_eq_nexp),
      .che_eq_dsym      (che_eq_dsym)
  );

  // Route the estimate set ports
  integer set_index;

  always @(*) begin
    for (set_index = 0; set_index < RFL_NESET; set_index = set_index + 1) begin
      if (ls_we && (job_set == set_index[RFL_ESET_W-1:0])) begin
        che_es_en[set_index] = 1'b1;
        che_es_we[set_index] = 1'b1;
        che_es_addr[set_index*RFL_EST_AW+:RFL_EST_AW] = ls_addr;
      end else begin
        che_es_en[set_index] = fir_es_en && (fir_es_set == set_index[RFL_ESET_W-1:0]);
        che_es_we[set_index] = 1'b0;
        che_es_addr[set_index*RFL_EST_AW+:RFL_EST_AW] = fir_es_addr;
      end
      che_es_wdata[set_index*RFL_CPLX_W+:RFL_CPLX_W] = ls_wdata;
    end
  end

endmodule
