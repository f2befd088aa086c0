// Rafaela-OFDM shared widths and fields
//
// Included inside module bodies, so every name is a localparam.

// Sample and RE formats
localparam integer RFL_IN_W = 16;
localparam integer RFL_IQ_W = 12;
localparam integer RFL_CPLX_W = 24;
localparam integer RFL_TIME_W = 32;
localparam integer RFL_EXP_W = 4;

// Numerology
localparam integer RFL_MU_15K = 0;
localparam integer RFL_MU_30K = 1;
localparam integer RFL_FFT_AW = 11;
localparam integer RFL_FFT_N15 = 2048;
localparam integer RFL_FFT_N30 = 1024;
localparam integer RFL_CP15 = 144;
localparam integer RFL_CP15_LONG = 160;
localparam integer RFL_CP30 = 72;
localparam integer RFL_CP30_LONG = 88;
localparam integer RFL_WIN_W = 7;
localparam integer RFL_WIN_MAX = 64;

// Carrier grid
localparam integer RFL_SC_W = 11;
localparam integer RFL_SC_MAX = 1272;
localparam integer RFL_RB_W = 7;
localparam integer RFL_RB_MAX = 106;
localparam integer RFL_RB_MAX30 = 51;
localparam integer RFL_CRB_W = 12;
localparam integer RFL_SYM_W = 4;
localparam integer RFL_NSYM = 14;
localparam integer RFL_SLOT_W = 5;
localparam integer RFL_FRAME_W = 10;

// Jobs, contexts and buffer slots
localparam integer RFL_TAG_W = 8;
localparam integer RFL_NCTX = 2;
localparam integer RFL_CTX_W = 1;
localparam integer RFL_NBSLOT = 4;
localparam integer RFL_BSLOT_W = 2;
localparam integer RFL_NESET = 2;
localparam integer RFL_ESET_W = 1;
localparam integer RFL_JOB_FIFO_DEPTH = 4;
localparam integer RFL_STAT_FIFO_DEPTH = 4;
localparam integer RFL_BEAT_CNT_W = 16;

// Estimates and Wiener sets
localparam integer RFL_PILOT_MAX = 318;
localparam integer RFL_EST_DEPTH = 1272;
localparam integer RFL_EST_AW = 11;
localparam integer RFL_WSET_N = 8;
localparam integer RFL_WSET_W = 3;
localparam integer RFL_WTAP_N = 8;
localparam integer RFL_WPOS_N = 12;
localparam integer RFL_WCOEF_W = 12;
localparam integer RFL_WCOEF_DEPTH = 768;
localparam integer RFL_WCOEF_AW = 10;

// Equalizer to data stream
localparam integer RFL_AXIS_W = 64;
localparam integer RFL_TUSER_W = 16;
localparam integer RFL_HVAL_W = 16;
localparam integer RFL_HEXP_W = 6;
localparam integer RFL_NVAR_W = 16;
localparam integer RFL_NEXP_W = 6;
localparam integer RFL_SINR_W = 16;

// Data beat fields
localparam integer RFL_BEAT_I_LSB = 0;
localparam integer RFL_BEAT_Q_LSB = 16;
localparam integer RFL_BEAT_SINR_LSB = 32;
localparam integer RFL_BEAT_SYM_LSB = 48;
localparam integer RFL_BEAT_SC_LSB = 52;
localparam integer RFL_BEAT_LAYER_LSB = 63;

// TUSER fields, both streams
localparam integer RFL_TUSER_TAG_LSB = 0;
localparam integer RFL_TUSER_ABORT_BIT = 8;
localparam integer RFL_TUSER_KIND_LSB = 9;
localparam integer RFL_TUSER_KIND_W = 2;
localparam integer RFL_TUSER_EXP_LSB = 11;
localparam integer RFL_TUSER_EXP_W = 5;

// Control stream beats and packet kinds
localparam integer RFL_CS_Y0_LSB = 0;
localparam integer RFL_CS_Y1_LSB = 24;
localparam integer RFL_CS_SYM_LSB = 48;
localparam integer RFL_CS_SC_LSB = 52;
localparam integer RFL_CS_NVAR_LSB = 48;
localparam integer RFL_CS_NVAR_W = 15;
localparam integer RFL_CS_SECOND_BIT = 63;
localparam [1:0] RFL_CS_KIND_PDCCH0 = 2'd0;
localparam [1:0] RFL_CS_KIND_PDCCH1 = 2'd1;
localparam [1:0] RFL_CS_KIND_PBCH = 2'd2;

// Two-layer channel and noise covariance to the equalizer
localparam integer RFL_NLAYER = 2;
localparam integer RFL_NCOV_W = 16;

// SSB path
localparam integer RFL_SSB_IQ_W = 10;
localparam integer RFL_SSB_CPLX_W = 20;
localparam integer RFL_CAP_DEPTH = 768;
localparam integer RFL_CAP_AW = 10;
localparam integer RFL_SSB_N = 256;
localparam integer RFL_SSB_NSC = 240;
localparam integer RFL_SSB_SC_W = 8;
localparam integer RFL_SSB_ROT_W = 16;
localparam integer RFL_NID_W = 10;
localparam integer RFL_NID2_W = 2;
localparam integer RFL_SSB_IDX_W = 3;
localparam integer RFL_METRIC_W = 16;
localparam integer RFL_RSRP_W = 32;
localparam integer RFL_SSINR_W = 16;

// PSS search
localparam integer RFL_PSS_NPEAK = 4;
localparam integer RFL_PSS_ENTRY_W = 2;
localparam integer RFL_PSS_SHIFT_W = 16;
localparam integer RFL_PSS_LEN_W = 24;
localparam integer RFL_PSS_THRESH_W = 16;
localparam integer RFL_PSS_SPACING_W = 8;
localparam integer RFL_PSS_FFO_W = 32;
localparam integer RFL_PSS_CAP_W = 2 * RFL_SSB_CPLX_W;

// SSB detection
localparam integer RFL_NPEAK = 4;
localparam integer RFL_PEAK_W = 2;
localparam integer RFL_NNBR = 4;
localparam integer RFL_NCELL = RFL_NNBR + 1;
localparam integer RFL_NMEAS = RFL_NCELL;
localparam integer RFL_NBR_OFF_W = 16;
localparam integer RFL_SSB_PERIOD_W = 3;
localparam integer RFL_SSB_SHARE_W = 4;
localparam integer RFL_SSB_THRESH_W = 16;
localparam integer RFL_MEAS_CNT_W = 16;
localparam integer RFL_TRK_REF_W = 32;
localparam integer RFL_SEQ_CINIT_W = 31;
localparam integer RFL_SEQ_START_W = 17;
localparam integer RFL_SEQ_WORDS_W = 7;
localparam integer RFL_SEQ_WORD_W = 24;

// Tracking records
localparam integer RFL_TRK_PHASE_W = 16;
localparam integer RFL_TRK_TIME_W = 16;

// Job status codes
localparam integer RFL_STAT_W = 4;
localparam [3:0] RFL_STAT_DONE = 4'd0;
localparam [3:0] RFL_STAT_LATE = 4'd1;
localparam [3:0] RFL_STAT_NO_CTX = 4'd2;
localparam [3:0] RFL_STAT_ABORTED = 4'd3;
localparam [3:0] RFL_STAT_ATTACH_MISSED = 4'd4;

// PDCCH DMRS identity and REG bundle codes (1, 2, 3 and 6 RBs)
localparam integer RFL_PDC_NID_W = 16;
localparam integer RFL_PDC_BUNDLE_W = 2;
localparam [1:0] RFL_PDC_BUNDLE_1RB = 2'd0;
localparam [1:0] RFL_PDC_BUNDLE_2RB = 2'd1;
localparam [1:0] RFL_PDC_BUNDLE_3RB = 2'd2;
localparam [1:0] RFL_PDC_BUNDLE_6RB = 2'd3;
localparam integer RFL_PDC_GRAN_BUNDLE = 0;
localparam integer RFL_PDC_GRAN_ALL = 1;

// In-flight job descriptor, packed
//
// Job part
localparam integer RFL_D_TAG_LSB = 0;
localparam integer RFL_D_SLOT_LSB = RFL_D_TAG_LSB + RFL_TAG_W;
localparam integer RFL_D_FRAME_LSB = RFL_D_SLOT_LSB + RFL_SLOT_W;
localparam integer RFL_D_PDSCH_BIT = RFL_D_FRAME_LSB + RFL_FRAME_W;
localparam integer RFL_D_PENDING_BIT = RFL_D_PDSCH_BIT + 1;
localparam integer RFL_D_PBCH_BIT = RFL_D_PENDING_BIT + 1;
localparam integer RFL_D_SSB_RB0_LSB = RFL_D_PBCH_BIT + 1;
localparam integer RFL_D_SSB_NRB_LSB = RFL_D_SSB_RB0_LSB + RFL_RB_W;
localparam integer RFL_D_SSB_SYM_LSB = RFL_D_SSB_NRB_LSB + RFL_RB_W;
localparam integer RFL_D_CS0_RB0_LSB = RFL_D_SSB_SYM_LSB + RFL_NSYM;
localparam integer RFL_D_CS0_NRB_LSB = RFL_D_CS0_RB0_LSB + RFL_RB_W;
localparam integer RFL_D_CS0_SYM_LSB = RFL_D_CS0_NRB_LSB + RFL_RB_W;
localparam integer RFL_D_CS1_RB0_LSB = RFL_D_CS0_SYM_LSB + RFL_NSYM;
localparam integer RFL_D_CS1_NRB_LSB = RFL_D_CS1_RB0_LSB + RFL_RB_W;
localparam integer RFL_D_CS1_SYM_LSB = RFL_D_CS1_NRB_LSB + RFL_RB_W;
// PDCCH output of the two CORESETs
localparam integer RFL_D_PDCCH0_BIT = RFL_D_CS1_SYM_LSB + RFL_NSYM;
localparam integer RFL_D_PDCCH1_BIT = RFL_D_PDCCH0_BIT + 1;
localparam integer RFL_D_CS0_NID_LSB = RFL_D_PDCCH1_BIT + 1;
localparam integer RFL_D_CS0_BUNDLE_LSB = RFL_D_CS0_NID_LSB + RFL_PDC_NID_W;
localparam integer RFL_D_CS0_GRAN_BIT = RFL_D_CS0_BUNDLE_LSB + RFL_PDC_BUNDLE_W;
localparam integer RFL_D_CS1_NID_LSB = RFL_D_CS0_GRAN_BIT + 1;
localparam integer RFL_D_CS1_BUNDLE_LSB = RFL_D_CS1_NID_LSB + RFL_PDC_NID_W;
localparam integer RFL_D_CS1_GRAN_BIT = RFL_D_CS1_BUNDLE_LSB + RFL_PDC_BUNDLE_W;
// Carrier copied at job start
localparam integer RFL_D_MU_BIT = RFL_D_CS1_GRAN_BIT + 1;
localparam integer RFL_D_NRB_LSB = RFL_D_MU_BIT + 1;
localparam integer RFL_D_CRB0_LSB = RFL_D_NRB_LSB + RFL_RB_W;
// PDSCH part, also the attach window
localparam integer RFL_D_PD_LSB = RFL_D_CRB0_LSB + RFL_CRB_W;
localparam integer RFL_D_ALLOC_LSB = RFL_D_PD_LSB;
localparam integer RFL_D_PDSYM_LSB = RFL_D_ALLOC_LSB + RFL_RB_MAX;
localparam integer RFL_D_DMSYM_LSB = RFL_D_PDSYM_LSB + RFL_NSYM;
localparam integer RFL_D_DMTYPE_BIT = RFL_D_DMSYM_LSB + RFL_NSYM;
localparam integer RFL_D_LAYERS_BIT = RFL_D_DMTYPE_BIT + 1;
localparam integer RFL_D_PORT0_LSB = RFL_D_LAYERS_BIT + 1;
localparam integer RFL_D_PORT1_LSB = RFL_D_PORT0_LSB + 3;
localparam integer RFL_D_CDM_LSB = RFL_D_PORT1_LSB + 3;
localparam integer RFL_D_NSCID_BIT = RFL_D_CDM_LSB + 2;
localparam integer RFL_D_NID_LSB = RFL_D_NSCID_BIT + 1;
localparam integer RFL_D_PRG_LSB = RFL_D_NID_LSB + 16;
localparam integer RFL_D_RBG_LSB = RFL_D_PRG_LSB + 2;
localparam integer RFL_D_RBG_W = 5;
localparam integer RFL_D_WIN_LSB = RFL_D_RBG_LSB + RFL_D_RBG_W;
localparam integer RFL_D_WLEFT_LSB = RFL_D_WIN_LSB + RFL_WSET_W;
localparam integer RFL_D_WRIGHT_LSB = RFL_D_WLEFT_LSB + RFL_WSET_W;
localparam integer RFL_D_RM0_RB0_LSB = RFL_D_WRIGHT_LSB + RFL_WSET_W;
localparam integer RFL_D_RM0_NRB_LSB = RFL_D_RM0_RB0_LSB + RFL_RB_W;
localparam integer RFL_D_RM0_SYM_LSB = RFL_D_RM0_NRB_LSB + RFL_RB_W;
localparam integer RFL_D_RM1_RB0_LSB = RFL_D_RM0_SYM_LSB + RFL_NSYM;
localparam integer RFL_D_RM1_NRB_LSB = RFL_D_RM1_RB0_LSB + RFL_RB_W;
localparam integer RFL_D_RM1_SYM_LSB = RFL_D_RM1_NRB_LSB + RFL_RB_W;
localparam integer RFL_D_W = RFL_D_RM1_SYM_LSB + RFL_NSYM;
localparam integer RFL_D_PD_W = RFL_D_W - RFL_D_PD_LSB;

// PRG sizes
localparam [1:0] RFL_PRG_2RB = 2'd0;
localparam [1:0] RFL_PRG_4RB = 2'd1;
localparam [1:0] RFL_PRG_WIDE = 2'd2;

// RE stream item kinds
localparam integer RFL_RE_KIND_RE = 0;
localparam integer RFL_RE_KIND_END = 1;
