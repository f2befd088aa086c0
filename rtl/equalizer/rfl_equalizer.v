// Equalizer, MRC for one layer and MMSE-IRC for two

module rfl_equalizer (
    clk,
    rst_n,
    srst,
    ctl_ctx_desc,
    che_eq_valid,
    eq_che_ready,
    che_eq_kind,
    che_eq_abort,
    che_eq_last,
    che_eq_ctx,
    che_eq_sym,
    che_eq_sc,
    che_eq_dsym,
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
    eq_trk_rd_en,
    eq_trk_rd_ctx,
    eq_trk_rd_sym,
    trk_rec_phase,
    trk_rec_window,
    m_data_tvalid,
    m_data_tready,
    m_data_tdata,
    m_data_tlast,
    m_data_tuser,
    eq_job_done,
    eq_job_ctx,
    eq_job_aborted,
    eq_job_beats,
    eq_out_idle
);

  `include "rfl_defs.vh"

  // Item period and datapath widths
  localparam integer PERIOD = 13;
  localparam integer SLOT_W = 4;
  localparam integer OP_W = 16;
  localparam integer WIDE_W = 17;
  localparam integer ACC_W = 36;
  localparam integer AA_W = 40;
  localparam integer SH_W = 11;
  localparam integer LEAD_W = 6;
  localparam integer ANGLE_W = 19;
  localparam integer KK_W = 12;
  localparam integer X_W = 16;
  localparam integer SLOT_LAST_INT = PERIOD - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_INT[SLOT_W-1:0];

  // Output queue: an item is admitted only with room for two beats of
  // every item in flight and of itself
  localparam integer OUT_DEPTH = 10;
  localparam integer OUT_AW = 4;
  localparam integer FLIGHT_W = OUT_AW + 2;
  localparam integer AGES = 4;

  // Steps by slot, with the cycle after acceptance
  localparam [SLOT_W-1:0] SLOT_READ_SYM = 4'd0;  // c0
  localparam [SLOT_W-1:0] SLOT_READ_DMRS = 4'd1;  // c1
  localparam [SLOT_W-1:0] SLOT_REC_DIFF = 4'd2;  // c2
  localparam [SLOT_W-1:0] SLOT_ANGLE = 4'd7;  // c7
  localparam [SLOT_W-1:0] SLOT_ROTATE = 4'd8;  // c8
  localparam [SLOT_W-1:0] SLOT_PUSH0 = 4'd1;  // c53
  localparam [SLOT_W-1:0] SLOT_PUSH1 = 4'd2;  // c54

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  input wire che_eq_valid;
  output wire eq_che_ready;
  input wire che_eq_kind;
  input wire che_eq_abort;
  input wire che_eq_last;
  input wire [RFL_CTX_W-1:0] che_eq_ctx;
  input wire [RFL_SYM_W-1:0] che_eq_sym;
  input wire [RFL_SC_W-1:0] che_eq_sc;
  input wire [RFL_SYM_W-1:0] che_eq_dsym;
  input wire [RFL_CPLX_W-1:0] che_eq_y0;
  input wire [RFL_CPLX_W-1:0] che_eq_y1;
  input wire [RFL_EXP_W-1:0] che_eq_yexp0;
  input wire [RFL_EXP_W-1:0] che_eq_yexp1;
  input wire [2*RFL_HVAL_W-1:0] che_eq_h0;
  input wire [2*RFL_HVAL_W-1:0] che_eq_h1;
  input wire [2*RFL_HVAL_W-1:0] che_eq_h2;
  input wire [2*RFL_HVAL_W-1:0] che_eq_h3;
  input wire [RFL_HEXP_W-1:0] che_eq_hexp;
  input wire [RFL_NVAR_W-1:0] che_eq_nvar;
  input wire [RFL_NCOV_W-1:0] che_eq_r00;
  input wire [RFL_NCOV_W-1:0] che_eq_r11;
  input wire [2*RFL_NCOV_W-1:0] che_eq_r01;
  input wire [RFL_NEXP_W-1:0] che_eq_nexp;
  output reg eq_trk_rd_en;
  output reg [RFL_CTX_W-1:0] eq_trk_rd_ctx;
  output reg [RFL_SYM_W-1:0] eq_trk_rd_sym;
  input wire [RFL_TRK_PHASE_W-1:0] trk_rec_phase;
  input wire [RFL_TRK_TIME_W-1:0] trk_rec_window;
  output wire m_data_tvalid;
  input wire m_data_tready;
  output wire [RFL_AXIS_W-1:0] m_data_tdata;
  output wire m_data_tlast;
  output wire [RFL_TUSER_W-1:0] m_data_tuser;
  output wire eq_job_done;
  output wire [RFL_CTX_W-1:0] eq_job_ctx;
  output wire eq_job_aborted;
  output wire [RFL_BEAT_CNT_W-1:0] eq_job_beats;
  output wire eq_out_idle;

  // Slot counter and item valids, one per period of age
  reg [SLOT_W-1:0] eq_slot;
  reg eq_valid_p1;
  reg eq_valid_p2;
  reg eq_valid_p3;
  reg eq_valid_p4;
  reg eq_valid_p5;

  wire [OUT_AW:0] eq_out_level;
  wire eq_period_end = (eq_slot == SLOT_LAST);
  wire [2:0] eq_in_flight = {2'b00, eq_valid_p1} + {2'b00, eq_valid_p2} +
      {2'b00, eq_valid_p3} + {2'b00, eq_valid_p4};
  wire [FLIGHT_W-1:0] eq_flight = {1'b0, eq_out_level} + {{(FLIGHT_W - 4) {1'b0}}, eq_in_flight, 1'b0} +
      {{(FLIGHT_W - 2) {1'b0}}, 2'd2};
  wire eq_room = (eq_flight <= OUT_DEPTH[FLIGHT_W-1:0]);
  wire eq_accept = che_eq_valid && eq_che_ready;
  wire eq_accept_re = eq_accept && (che_eq_kind == RFL_RE_KIND_RE[0]);

  // Hold the ready low through the hardware reset and its first cycle with
  // a flag, so that the asynchronous reset never reaches the port as data.
  // The soft reset is a register of the control unit and gates the ready
  // directly, because the slot counter still shows the last slot in its
  // first cycle.
  reg eq_live;

  assign eq_che_ready = eq_live && !srst && eq_period_end && eq_room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_live <= 1'b0;
    end else begin
      eq_live <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_slot <= SLOT_LAST;
      eq_valid_p1 <= 1'b0;
      eq_valid_p2 <= 1'b0;
      eq_valid_p3 <= 1'b0;
      eq_valid_p4 <= 1'b0;
      eq_valid_p5 <= 1'b0;
    end else if (srst) begin
      eq_slot <= SLOT_LAST;
      eq_valid_p1 <= 1'b0;
      eq_valid_p2 <= 1'b0;
      eq_valid_p3 <= 1'b0;
      eq_valid_p4 <= 1'b0;
      eq_valid_p5 <= 1'b0;
    end else begin
      // Wait at the last slot until the ready may rise
      if (!eq_live) begin
        eq_slot <= SLOT_LAST;
      end else if (eq_period_end) begin
        eq_slot <= {SLOT_W{1'b0}};
      end else begin
        eq_slot <= eq_slot + 1'b1;
      end
      if (eq_period_end) begin
        eq_valid_p1 <= eq_accept;
        eq_valid_p2 <= eq_valid_p1;
        eq_valid_p3 <= eq_valid_p2;
        eq_valid_p4 <= eq_valid_p3;
        eq_valid_p5 <= eq_valid_p4;
      end
    end
  end

  // Fields of the item's context
  reg [RFL_TAG_W-1:0] eq_ctx_tag;
  reg eq_ctx_irc;
  reg eq_ctx_mu;
  reg [RFL_RB_W-1:0] eq_ctx_nrb;
  integer ctx_index;

  always @(*) begin
    eq_ctx_tag = {RFL_TAG_W{1'b0}};
    eq_ctx_irc = 1'b0;
    eq_ctx_mu  = 1'b0;
    eq_ctx_nrb = {RFL_RB_W{1'b0}};
    for (ctx_index = 0; ctx_index < RFL_NCTX; ctx_index = ctx_index + 1) begin
      if (che_eq_ctx == ctx_index[RFL_CTX_W-1:0]) begin
        eq_ctx_tag = ctl_ctx_desc[ctx_index*RFL_D_W+RFL_D_TAG_LSB+:RFL_TAG_W];
        eq_ctx_irc = ctl_ctx_desc[ctx_index*RFL_D_W+RFL_D_LAYERS_BIT];
        eq_ctx_mu  = ctl_ctx_desc[ctx_index*RFL_D_W+RFL_D_MU_BIT];
        eq_ctx_nrb = ctl_ctx_desc[ctx_index*RFL_D_W+RFL_D_NRB_LSB+:RFL_RB_W];
      end
    end
  end

  // Subcarrier from the carrier centre, k - 6 NRB
  wire [KK_W-1:0] eq_half_span = {{(KK_W - RFL_RB_W - 3) {1'b0}}, eq_ctx_nrb, 3'b000} -
      {{(KK_W - RFL_RB_W - 1) {1'b0}}, eq_ctx_nrb, 1'b0};
  wire [KK_W-1:0] eq_kk_in = {{(KK_W - RFL_SC_W) {1'b0}}, che_eq_sc} - eq_half_span;

  // Item registers, one set per period of age
  reg [RFL_CPLX_W-1:0] eq_y0_p1;
  reg [RFL_CPLX_W-1:0] eq_y1_p1;
  reg [2*RFL_HVAL_W-1:0] eq_h0_p1;
  reg [2*RFL_HVAL_W-1:0] eq_h1_p1;
  reg [2*RFL_HVAL_W-1:0] eq_h2_p1;
  reg [2*RFL_HVAL_W-1:0] eq_h3_p1;
  reg [RFL_NCOV_W-1:0] eq_r00_p1;
  reg [RFL_NCOV_W-1:0] eq_r11_p1;
  reg [2*RFL_NCOV_W-1:0] eq_r01_p1;
  reg [KK_W-1:0] eq_kk_p1;
  reg eq_mu_p1;
  reg [RFL_SYM_W-1:0] eq_dsym_p1;
  reg eq_reread_p1;
  reg [RFL_EXP_W-1:0] eq_yexp0_p1;
  reg [RFL_EXP_W-1:0] eq_yexp1_p1;
  reg [RFL_HEXP_W-1:0] eq_hexp_p1;
  reg [RFL_NEXP_W-1:0] eq_nexp_p1;
  reg [RFL_NVAR_W-1:0] eq_nvar_p1;
  reg [RFL_EXP_W-1:0] eq_yexp0_p2;
  reg [RFL_EXP_W-1:0] eq_yexp1_p2;
  reg [RFL_HEXP_W-1:0] eq_hexp_p2;
  reg [RFL_NEXP_W-1:0] eq_nexp_p2;
  reg [RFL_NVAR_W-1:0] eq_nvar_p2;
  reg [RFL_EXP_W-1:0] eq_yexp0_p3;
  reg [RFL_EXP_W-1:0] eq_yexp1_p3;
  reg [RFL_HEXP_W-1:0] eq_hexp_p3;
  reg [RFL_NEXP_W-1:0] eq_nexp_p3;
  reg [RFL_NVAR_W-1:0] eq_nvar_p3;

  // Item tags travel with the item
  localparam integer META_W = 4 + RFL_CTX_W + RFL_TAG_W + RFL_SYM_W + RFL_SC_W;
  reg [META_W-1:0] eq_meta_p1;
  reg [META_W-1:0] eq_meta_p2;
  reg [META_W-1:0] eq_meta_p3;
  reg [META_W-1:0] eq_meta_p4;
  reg [META_W-1:0] eq_meta_p5;
  wire [META_W-1:0] eq_meta_in = {
    eq_ctx_irc,
    che_eq_kind,
    che_eq_abort,
    che_eq_last,
    che_eq_ctx,
    eq_ctx_tag,
    che_eq_sym,
    che_eq_sc
  };

  always @(posedge clk) begin
    if (eq_accept) begin
      eq_y0_p1 <= che_eq_y0;
      eq_y1_p1 <= che_eq_y1;
      eq_h0_p1 <= che_eq_h0;
      eq_h1_p1 <= che_eq_h1;
      eq_h2_p1 <= che_eq_h2;
      eq_h3_p1 <= che_eq_h3;
      eq_r00_p1 <= che_eq_r00;
      eq_r11_p1 <= che_eq_r11;
      eq_r01_p1 <= che_eq_r01;
      eq_kk_p1 <= eq_kk_in;
      eq_mu_p1 <= eq_ctx_mu;
      eq_dsym_p1 <= che_eq_dsym;
      eq_yexp0_p1 <= che_eq_yexp0;
      eq_yexp1_p1 <= che_eq_yexp1;
      eq_hexp_p1 <= che_eq_hexp;
      eq_nexp_p1 <= che_eq_nexp;
      eq_nvar_p1 <= che_eq_nvar;
      eq_meta_p1 <= eq_meta_in;
    end
    if (eq_period_end) begin
      eq_yexp0_p2 <= eq_yexp0_p1;
      eq_yexp1_p2 <= eq_yexp1_p1;
      eq_hexp_p2  <= eq_hexp_p1;
      eq_nexp_p2  <= eq_nexp_p1;
      eq_nvar_p2  <= eq_nvar_p1;
      eq_yexp0_p3 <= eq_yexp0_p2;
      eq_yexp1_p3 <= eq_yexp1_p2;
      eq_hexp_p3  <= eq_hexp_p2;
      eq_nexp_p3  <= eq_nexp_p2;
      eq_nvar_p3  <= eq_nvar_p2;
      eq_meta_p2  <= eq_meta_p1;
      eq_meta_p3  <= eq_meta_p2;
      eq_meta_p4  <= eq_meta_p3;
      eq_meta_p5  <= eq_meta_p4;
    end
  end

  localparam integer META_SC_LSB = 0;
  localparam integer META_SYM_LSB = META_SC_LSB + RFL_SC_W;
  localparam integer META_TAG_LSB = META_SYM_LSB + RFL_SYM_W;
  localparam integer META_CTX_LSB = META_TAG_LSB + RFL_TAG_W;
  localparam integer META_LAST_BIT = META_CTX_LSB + RFL_CTX_W;
  localparam integer META_ABORT_BIT = META_LAST_BIT + 1;
  localparam integer META_KIND_BIT = META_ABORT_BIT + 1;
  localparam integer META_IRC_BIT = META_KIND_BIT + 1;

  wire eq_irc_p2 = eq_meta_p2[META_IRC_BIT];
  wire eq_irc_p3 = eq_meta_p3[META_IRC_BIT];

  // Tracking records: read both when the symbol or its DMRS symbol changes,
  // the symbol's record in c0 and the DMRS record in c1, each valid one
  // cycle later. A job boundary forces a new read.
  reg eq_key_valid;
  reg [RFL_CTX_W-1:0] eq_key_ctx;
  reg [RFL_SYM_W-1:0] eq_key_sym;
  reg [RFL_SYM_W-1:0] eq_key_dsym;
  reg [RFL_TRK_PHASE_W-1:0] eq_phase_sym;
  reg [RFL_TRK_TIME_W-1:0] eq_window_sym;
  reg [RFL_TRK_PHASE_W-1:0] eq_dphi;
  reg [OP_W-1:0] eq_dtau;

  wire eq_key_same = eq_key_valid && (eq_key_ctx == che_eq_ctx) && (eq_key_sym == che_eq_sym) &&
      (eq_key_dsym == che_eq_dsym);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_key_valid <= 1'b0;
      eq_key_ctx <= {RFL_CTX_W{1'b0}};
      eq_key_sym <= {RFL_SYM_W{1'b0}};
      eq_key_dsym <= {RFL_SYM_W{1'b0}};
      eq_reread_p1 <= 1'b0;
      eq_trk_rd_en <= 1'b0;
      eq_trk_rd_ctx <= {RFL_CTX_W{1'b0}};
      eq_trk_rd_sym <= {RFL_SYM_W{1'b0}};
    end else if (srst) begin
      eq_key_valid <= 1'b0;
      eq_reread_p1 <= 1'b0;
      eq_trk_rd_en <= 1'b0;
    end else begin
      if (eq_accept) begin
        eq_key_valid <= eq_accept_re && !che_eq_last;
        eq_key_ctx <= che_eq_ctx;
        eq_key_sym <= che_eq_sym;
        eq_key_dsym <= che_eq_dsym;
        eq_trk_rd_ctx <= che_eq_ctx;
        eq_trk_rd_sym <= che_eq_sym;
      end
      // A period without an item reads nothing and keeps the differences
      if (eq_period_end) begin
        eq_reread_p1 <= eq_accept_re && !eq_key_same;
        eq_trk_rd_en <= eq_accept_re && !eq_key_same;
      end else if (eq_slot == SLOT_READ_SYM) begin
        eq_trk_rd_sym <= eq_dsym_p1;
      end else if (eq_slot == SLOT_READ_DMRS) begin
        eq_trk_rd_en <= 1'b0;
      end
    end
  end

  // Phase and window timing differences. The window timing wraps, so its
  // difference is taken modulo 2^16 and read as a signed ramp.
  wire [RFL_TRK_TIME_W-1:0] eq_window_diff = eq_window_sym - trk_rec_window;

  always @(posedge clk) begin
    if ((eq_slot == SLOT_READ_DMRS) && eq_reread_p1) begin
      eq_phase_sym  <= trk_rec_phase;
      eq_window_sym <= trk_rec_window;
    end
    if ((eq_slot == SLOT_REC_DIFF) && eq_reread_p1) begin
      eq_dphi <= eq_phase_sym - trk_rec_phase;
      eq_dtau <= eq_window_diff;
    end
  end

  // Channel terms and weights
  wire [ACC_W-1:0] eq_det_re;
  wire [ACC_W-1:0] eq_det_im;
  wire [4*ACC_W-1:0] eq_u0;
  wire [4*ACC_W-1:0] eq_u1;
  wire [ACC_W-1:0] eq_dm_pow;
  wire [ACC_W-1:0] eq_det_r;
  // The ramp counts in turns, so only its bits below one turn are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W-1:0] eq_ramp;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*OP_W-1:0] eq_dm;
  wire [4*OP_W-1:0] eq_wm0;
  wire [4*OP_W-1:0] eq_wm1;
  wire [SH_W-1:0] eq_wexp0;
  wire [SH_W-1:0] eq_wexp1;
  wire [AA_W-1:0] eq_nu0;
  wire [AA_W-1:0] eq_nu1;
  wire [AA_W-1:0] eq_den0;
  wire [AA_W-1:0] eq_den1;
  wire [SH_W-1:0] eq_nuexp0;
  wire [SH_W-1:0] eq_nuexp1;
  wire [SH_W-1:0] eq_denexp0;
  wire [SH_W-1:0] eq_denexp1;

  rfl_eq_terms #(
      .EQ_SLOT_W(SLOT_W),
      .EQ_OP_W  (OP_W),
      .EQ_WIDE_W(WIDE_W),
      .EQ_ACC_W (ACC_W)
  ) u_terms (
      .clk      (clk),
      .eq_slot  (eq_slot),
      .eq_h0    (eq_h0_p1),
      .eq_h1    (eq_h1_p1),
      .eq_h2    (eq_h2_p1),
      .eq_h3    (eq_h3_p1),
      .eq_r00   (eq_r00_p1),
      .eq_r11   (eq_r11_p1),
      .eq_r01   (eq_r01_p1),
      .eq_dtau  (eq_dtau),
      .eq_kk    ({{(OP_W - KK_W) {eq_kk_p1[KK_W-1]}}, eq_kk_p1}),
      .eq_dm    (eq_dm),
      .eq_det_re(eq_det_re),
      .eq_det_im(eq_det_im),
      .eq_u0    (eq_u0),
      .eq_u1    (eq_u1),
      .eq_dm_pow(eq_dm_pow),
      .eq_det_r (eq_det_r),
      .eq_ramp  (eq_ramp)
  );

  rfl_eq_weights #(
      .EQ_SLOT_W(SLOT_W),
      .EQ_OP_W  (OP_W),
      .EQ_ACC_W (ACC_W),
      .EQ_AA_W  (AA_W),
      .EQ_SH_W  (SH_W)
  ) u_weights (
      .clk       (clk),
      .eq_slot   (eq_slot),
      .eq_irc_p2 (eq_irc_p2),
      .eq_irc_p3 (eq_irc_p3),
      .eq_h0     (eq_h0_p1),
      .eq_h1     (eq_h1_p1),
      .eq_h2     (eq_h2_p1),
      .eq_h3     (eq_h3_p1),
      .eq_hexp_p2(eq_hexp_p2),
      .eq_nexp_p2(eq_nexp_p2),
      .eq_hexp_p3(eq_hexp_p3),
      .eq_nexp_p3(eq_nexp_p3),
      .eq_nvar_p3(eq_nvar_p3),
      .eq_det_re (eq_det_re),
      .eq_det_im (eq_det_im),
      .eq_u0     (eq_u0),
      .eq_u1     (eq_u1),
      .eq_dm_pow (eq_dm_pow),
      .eq_det_r  (eq_det_r),
      .eq_dm     (eq_dm),
      .eq_wm0    (eq_wm0),
      .eq_wm1    (eq_wm1),
      .eq_wexp0  (eq_wexp0),
      .eq_wexp1  (eq_wexp1),
      .eq_nu0    (eq_nu0),
      .eq_nu1    (eq_nu1),
      .eq_den0   (eq_den0),
      .eq_den1   (eq_den1),
      .eq_nuexp0 (eq_nuexp0),
      .eq_nuexp1 (eq_nuexp1),
      .eq_denexp0(eq_denexp0),
      .eq_denexp1(eq_denexp1)
  );

  // Rotation angle in 2^-19 turns, dphi + dtau (k - 6 NRB) / N
  reg [ANGLE_W-1:0] eq_angle;
  wire [ANGLE_W-1:0] eq_ramp_turns = eq_mu_p1 ? {eq_ramp[ANGLE_W-2:0], 1'b0} : eq_ramp[ANGLE_W-1:0];

  always @(posedge clk) begin
    if (eq_slot == SLOT_ANGLE) begin
      eq_angle <= {eq_dphi, 3'b000} + eq_ramp_turns;
    end
  end

  wire [2*OP_W-1:0] eq_yrot0;
  wire [2*OP_W-1:0] eq_yrot1;

  rfl_eq_rotate u_rotate (
      .clk         (clk),
      .rst_n       (rst_n),
      .srst        (srst),
      .eq_rot_load (eq_slot == SLOT_ROTATE),
      .eq_rot_angle(eq_angle),
      .eq_rot_y0   (eq_y0_p1),
      .eq_rot_y1   (eq_y1_p1),
      .eq_rot_out0 (eq_yrot0),
      .eq_rot_out1 (eq_yrot1)
  );

  // Combining and the shared reciprocal
  wire [AA_W-1:0] eq_recip_arg;
  wire [OP_W-2:0] eq_recip_mant;
  wire [LEAD_W-1:0] eq_recip_lead;
  wire [OP_W-1:0] eq_recip_value;
  wire [2*X_W-1:0] eq_x0;
  wire [2*X_W-1:0] eq_x1;
  wire [RFL_SINR_W-1:0] eq_sinr0;
  wire [RFL_SINR_W-1:0] eq_sinr1;

  rfl_eq_combine #(
      .EQ_SLOT_W(SLOT_W),
      .EQ_OP_W  (OP_W),
      .EQ_ACC_W (ACC_W),
      .EQ_AA_W  (AA_W),
      .EQ_SH_W  (SH_W)
  ) u_combine (
      .clk           (clk),
      .eq_slot       (eq_slot),
      .eq_y0         (eq_yrot0),
      .eq_y1         (eq_yrot1),
      .eq_yexp0_p3   (eq_yexp0_p3),
      .eq_yexp1_p3   (eq_yexp1_p3),
      .eq_wm0        (eq_wm0),
      .eq_wm1        (eq_wm1),
      .eq_wexp0      (eq_wexp0),
      .eq_wexp1      (eq_wexp1),
      .eq_nu0        (eq_nu0),
      .eq_nu1        (eq_nu1),
      .eq_den0       (eq_den0),
      .eq_den1       (eq_den1),
      .eq_nuexp0     (eq_nuexp0),
      .eq_nuexp1     (eq_nuexp1),
      .eq_denexp0    (eq_denexp0),
      .eq_denexp1    (eq_denexp1),
      .eq_recip_arg  (eq_recip_arg),
      .eq_recip_mant (eq_recip_mant),
      .eq_recip_lead (eq_recip_lead),
      .eq_recip_value(eq_recip_value),
      .eq_x0         (eq_x0),
      .eq_x1         (eq_x1),
      .eq_sinr0      (eq_sinr0),
      .eq_sinr1      (eq_sinr1)
  );

  // The zero flag is not needed: a non-positive argument is flagged before
  /* verilator lint_off UNUSEDSIGNAL */
  wire eq_recip_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  rfl_eq_recip #(
      .ARG_W  (AA_W),
      .LEAD_W (LEAD_W),
      .MANT_W (OP_W),
      .VALUE_W(OP_W)
  ) u_recip (
      .clk           (clk),
      .eq_recip_arg  (eq_recip_arg),
      .eq_recip_mant (eq_recip_mant),
      .eq_recip_lead (eq_recip_lead),
      .eq_recip_zero (eq_recip_zero),
      .eq_recip_value(eq_recip_value)
  );

  // Beats into the output queue, layer 0 in c53 and layer 1 in c54
  wire eq_re_p5 = (eq_meta_p5[META_KIND_BIT] == RFL_RE_KIND_RE[0]);
  wire eq_irc_p5 = eq_meta_p5[META_IRC_BIT];
  wire eq_abort_p5 = eq_meta_p5[META_ABORT_BIT];
  wire eq_last_p5 = eq_meta_p5[META_LAST_BIT];
  wire eq_push0 = eq_valid_p5 && (eq_slot == SLOT_PUSH0);
  wire eq_push1 = eq_valid_p5 && eq_re_p5 && eq_irc_p5 && (eq_slot == SLOT_PUSH1);
  wire eq_push = eq_push0 || eq_push1;
  wire [RFL_SC_W+RFL_SYM_W-1:0] eq_place_p5 = {
    eq_meta_p5[META_SC_LSB+:RFL_SC_W], eq_meta_p5[META_SYM_LSB+:RFL_SYM_W]
  };
  wire [RFL_AXIS_W-1:0] eq_push_data = !eq_re_p5 ? {RFL_AXIS_W{1'b0}} :
      (eq_push1 ? {1'b1, eq_place_p5, eq_sinr1, eq_x1} : {1'b0, eq_place_p5, eq_sinr0, eq_x0});
  wire eq_push_last = !eq_re_p5 || (eq_last_p5 && (eq_push1 || !eq_irc_p5));

  rfl_eq_out #(
      .DEPTH(OUT_DEPTH),
      .AW   (OUT_AW)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (srst),
      .eq_push       (eq_push),
      .eq_push_beat  (eq_re_p5 || eq_abort_p5),
      .eq_push_data  (eq_push_data),
      .eq_push_last  (eq_push_last),
      .eq_push_abort (!eq_re_p5 && eq_abort_p5),
      .eq_push_tag   (eq_meta_p5[META_TAG_LSB+:RFL_TAG_W]),
      .eq_push_ctx   (eq_meta_p5[META_CTX_LSB+:RFL_CTX_W]),
      .eq_out_level  (eq_out_level),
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

endmodule
