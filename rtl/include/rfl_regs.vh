// Rafaela-OFDM register map
//
// Byte addresses on the 12-bit APB address. The C header in sw/ carries the
// same values and a test compares the two.

localparam integer RFL_APB_AW = 12;
localparam [31:0] RFL_ID_VALUE = 32'h52464C31;

// General
localparam [11:0] RFL_REG_ID = 12'h000;
localparam [11:0] RFL_REG_CTRL = 12'h004;
localparam [11:0] RFL_REG_STATE = 12'h008;
localparam [11:0] RFL_REG_EVENTS = 12'h00C;
localparam [11:0] RFL_REG_IRQ_MASK = 12'h010;
localparam [11:0] RFL_REG_SAMPLE_TIME = 12'h014;
localparam [11:0] RFL_REG_SLOT_TIME = 12'h018;
localparam [11:0] RFL_REG_POSITION = 12'h01C;
localparam [11:0] RFL_REG_INPUT_DROPS = 12'h020;

// Programmed bank
localparam [11:0] RFL_REG_CARRIER = 12'h040;
localparam [11:0] RFL_REG_WINDOW = 12'h044;
localparam [11:0] RFL_REG_CARRIER_PHASE = 12'h048;

// Grid placement and slips
localparam [11:0] RFL_REG_GRID_TIME = 12'h050;
localparam [11:0] RFL_REG_GRID_POS = 12'h054;
localparam [11:0] RFL_REG_SLIP = 12'h058;

// Active bank, read only
localparam [11:0] RFL_REG_CARRIER_ACT = 12'h060;
localparam [11:0] RFL_REG_WINDOW_ACT = 12'h064;
localparam [11:0] RFL_REG_CARRIER_PHASE_ACT = 12'h068;

// Ingress, applied at once
localparam [11:0] RFL_REG_ING_CTRL = 12'h080;
localparam [11:0] RFL_REG_NCO_FREQ = 12'h084;
localparam [11:0] RFL_REG_DC_EST0 = 12'h088;
localparam [11:0] RFL_REG_DC_EST1 = 12'h08C;
localparam [11:0] RFL_REG_PWR0 = 12'h090;
localparam [11:0] RFL_REG_PWR1 = 12'h094;
localparam [11:0] RFL_REG_CLIP = 12'h098;

// Wiener coefficient port
localparam [11:0] RFL_REG_WCOEF_ADDR = 12'h0A0;
localparam [11:0] RFL_REG_WCOEF_DATA = 12'h0A4;

// Job FIFO, attach and status FIFO
localparam [11:0] RFL_REG_JOB_PUSH = 12'h0C0;
localparam [11:0] RFL_REG_ATTACH = 12'h0C4;
localparam [11:0] RFL_REG_STATUS = 12'h0C8;
localparam [11:0] RFL_REG_STATUS_BEATS = 12'h0CC;
localparam [11:0] RFL_REG_STATUS_POP = 12'h0D0;

// Job staging area
localparam [11:0] RFL_REG_JOB_TARGET = 12'h100;
localparam [11:0] RFL_REG_JOB_FLAGS = 12'h104;
localparam [11:0] RFL_REG_JOB_SSB = 12'h108;
localparam [11:0] RFL_REG_JOB_CORESET0 = 12'h10C;
localparam [11:0] RFL_REG_JOB_CORESET1 = 12'h110;
localparam [11:0] RFL_REG_JOB_CS0_PDCCH = 12'h114;
localparam [11:0] RFL_REG_JOB_CS1_PDCCH = 12'h118;

// PDSCH part, at the staging base and at the attach base
localparam [11:0] RFL_REG_PD_BASE = 12'h120;
localparam [11:0] RFL_REG_ATT_BASE = 12'h160;
localparam [11:0] RFL_PD_ALLOC0 = 12'h000;
localparam [11:0] RFL_PD_ALLOC1 = 12'h004;
localparam [11:0] RFL_PD_ALLOC2 = 12'h008;
localparam [11:0] RFL_PD_ALLOC3 = 12'h00C;
localparam [11:0] RFL_PD_SYMBOLS = 12'h010;
localparam [11:0] RFL_PD_DMRS = 12'h014;
localparam [11:0] RFL_PD_NID = 12'h018;
localparam [11:0] RFL_PD_WIENER = 12'h01C;
localparam [11:0] RFL_PD_RM0 = 12'h020;
localparam [11:0] RFL_PD_RM1 = 12'h024;
localparam integer RFL_PD_WORDS = 10;

// Noise bias per coefficient set
localparam [11:0] RFL_REG_NBIAS_BASE = 12'h1C0;
localparam [31:0] RFL_NBIAS_RESET = 32'h0000_1000;

// SSB path configuration
localparam [11:0] RFL_REG_SSB_CFG = 12'h200;
localparam [11:0] RFL_REG_SEARCH = 12'h204;
localparam [11:0] RFL_REG_SEARCH_LEN = 12'h208;
localparam [11:0] RFL_REG_SEARCH_THRESH = 12'h20C;
localparam [11:0] RFL_REG_SEARCH_DET = 12'h210;
localparam [11:0] RFL_REG_SSB_SERV = 12'h214;
localparam [11:0] RFL_REG_SSB_SHARE = 12'h218;
localparam [11:0] RFL_REG_NBR_BASE = 12'h220;
localparam [11:0] RFL_NBR_STRIDE = 12'h008;
localparam [11:0] RFL_NBR_CELL = 12'h000;
localparam [11:0] RFL_NBR_OFFSET = 12'h004;

// Search results, one block per peak
localparam [11:0] RFL_REG_PEAK_BASE = 12'h240;
localparam [11:0] RFL_PEAK_STRIDE = 12'h020;
localparam [11:0] RFL_PEAK_TIME = 12'h000;
localparam [11:0] RFL_PEAK_CELL = 12'h004;
localparam [11:0] RFL_PEAK_HF_TIME = 12'h008;
localparam [11:0] RFL_PEAK_FFO = 12'h00C;
localparam [11:0] RFL_PEAK_RSRP = 12'h010;
localparam [11:0] RFL_PEAK_SINR = 12'h014;
localparam [11:0] RFL_PEAK_METRIC = 12'h018;

// Tracking
localparam [11:0] RFL_REG_TRK_CTRL = 12'h300;
localparam [11:0] RFL_REG_TRK_HOLD = 12'h304;
localparam [11:0] RFL_REG_TRK_TLIMIT = 12'h308;
localparam [11:0] RFL_REG_TRK_FREQ = 12'h310;
localparam [11:0] RFL_REG_TRK_DRIFT = 12'h314;
localparam [11:0] RFL_REG_TRK_TIME = 12'h318;
localparam [11:0] RFL_REG_TRK_TDRIFT = 12'h31C;
localparam [11:0] RFL_REG_TRK_STATE = 12'h320;

// Connected-mode results, cell 0 serving, 1 to 4 neighbours
localparam [11:0] RFL_REG_MEAS_BASE = 12'h400;
localparam [11:0] RFL_MEAS_STRIDE = 12'h010;
localparam [11:0] RFL_MEAS_TIME = 12'h000;
localparam [11:0] RFL_MEAS_RSRP = 12'h004;
localparam [11:0] RFL_MEAS_SINR = 12'h008;
localparam [11:0] RFL_MEAS_STATUS = 12'h00C;

// CTRL bits
localparam integer RFL_CTRL_SOFT_RESET = 0;
localparam integer RFL_CTRL_COMMIT = 1;
localparam integer RFL_CTRL_GRID_START = 2;

// STATE fields
localparam integer RFL_STATE_GRID_RUN = 0;
localparam integer RFL_STATE_GRID_ARMED = 1;
localparam integer RFL_STATE_JOB_LEVEL_LSB = 2;
localparam integer RFL_STATE_STAT_LEVEL_LSB = 5;
localparam integer RFL_STATE_CTX_BUSY_LSB = 8;
localparam integer RFL_STATE_CARRIER_PEND = 10;

// EVENTS bits, sticky, write 1 to clear
localparam integer RFL_EV_INPUT_OVERRUN = 0;
localparam integer RFL_EV_REBUF_OVERRUN = 1;
localparam integer RFL_EV_JOB_LATE = 2;
localparam integer RFL_EV_PUSH_REFUSED = 3;
localparam integer RFL_EV_NO_CONTEXT = 4;
localparam integer RFL_EV_INVALID_DESC = 5;
localparam integer RFL_EV_ATTACH_REFUSED = 6;
localparam integer RFL_EV_ATTACH_MISSED = 7;
localparam integer RFL_EV_STATUS_POSTED = 8;
localparam integer RFL_EV_STATUS_LOST = 9;
localparam integer RFL_EV_POWER_READY = 10;
localparam integer RFL_EV_GRID_STARTED = 11;
localparam integer RFL_EV_SEARCH_DONE = 12;
localparam integer RFL_EV_SSB_MEAS = 13;
localparam integer RFL_EV_SSB_SKIPPED = 14;
localparam integer RFL_EV_PBCH_DROP = 15;
localparam integer RFL_EV_TRACK_LOST = 16;
localparam integer RFL_EV_TIMING_UNLOCK = 17;
localparam integer RFL_EV_N = 18;

// CARRIER fields
localparam integer RFL_CARRIER_MU = 0;
localparam integer RFL_CARRIER_NRB_LSB = 8;
localparam integer RFL_CARRIER_CRB0_LSB = 16;

// GRID_POS and POSITION fields
localparam integer RFL_POS_SLOT_LSB = 0;
localparam integer RFL_POS_SYM_LSB = 8;
localparam integer RFL_POS_FRAME_LSB = 16;

// SLIP bits
localparam integer RFL_SLIP_LATE = 0;
localparam integer RFL_SLIP_EARLY = 1;

// ING_CTRL fields
localparam integer RFL_ING_DC_SHIFT_LSB = 0;
localparam integer RFL_ING_DC_FREEZE = 4;
localparam integer RFL_ING_GAIN_LSB = 8;
localparam integer RFL_ING_PWR_LOG2_LSB = 16;

// JOB_TARGET fields
localparam integer RFL_JT_TAG_LSB = 0;
localparam integer RFL_JT_SLOT_LSB = 8;
localparam integer RFL_JT_FRAME_LSB = 16;

// JOB_FLAGS bits
localparam integer RFL_JF_PDSCH = 0;
localparam integer RFL_JF_PENDING = 1;
localparam integer RFL_JF_PBCH = 2;
localparam integer RFL_JF_PDCCH0 = 3;
localparam integer RFL_JF_PDCCH1 = 4;

// JOB_CSn_PDCCH fields
localparam integer RFL_JCP_NID_LSB = 0;
localparam integer RFL_JCP_BUNDLE_LSB = 16;
localparam integer RFL_JCP_GRAN = 20;

// Rectangle words (SSB, CORESET, rate-matching pattern)
localparam integer RFL_RECT_RB0_LSB = 0;
localparam integer RFL_RECT_NRB_LSB = 8;
localparam integer RFL_RECT_SYM_LSB = 16;

// PD_SYMBOLS fields
localparam integer RFL_PDS_PDSCH_LSB = 0;
localparam integer RFL_PDS_DMRS_LSB = 16;

// PD_DMRS fields
localparam integer RFL_PDD_TYPE = 0;
localparam integer RFL_PDD_LAYERS = 1;
localparam integer RFL_PDD_PORT0_LSB = 4;
localparam integer RFL_PDD_PORT1_LSB = 8;
localparam integer RFL_PDD_CDM_LSB = 12;
localparam integer RFL_PDD_NSCID = 16;
localparam integer RFL_PDD_PRG_LSB = 20;
localparam integer RFL_PDD_RBG_LSB = 24;

// PD_WIENER fields
localparam integer RFL_PDW_INTERIOR_LSB = 0;
localparam integer RFL_PDW_LEFT_LSB = 4;
localparam integer RFL_PDW_RIGHT_LSB = 8;

// STATUS fields
localparam integer RFL_STATUS_TAG_LSB = 0;
localparam integer RFL_STATUS_CODE_LSB = 8;
localparam integer RFL_STATUS_VALID = 31;

// STATUS_BEATS fields
localparam integer RFL_SB_DATA_LSB = 0;
localparam integer RFL_SB_CTRL_LSB = 16;

// SSB_CFG fields
localparam integer RFL_SSBC_MU = 0;
localparam integer RFL_SSBC_CASE_LSB = 1;
localparam integer RFL_SSBC_L8 = 3;
localparam integer RFL_SSBC_SHIFT_LSB = 16;

// SEARCH bits and threshold fields
localparam integer RFL_SEARCH_START = 0;
localparam integer RFL_SRT_THRESH_LSB = 0;
localparam integer RFL_SRT_SPACING_LSB = 16;
localparam [31:0] RFL_SEARCH_LEN_RESET = 32'd61440;
localparam [31:0] RFL_SEARCH_THRESH_RESET = 32'h0010_1800;
localparam [31:0] RFL_SEARCH_DET_RESET = 32'h0000_4000;

// SSB_SERV and NBRn_CELL fields
localparam integer RFL_SERV_NID_LSB = 0;
localparam integer RFL_SERV_INDEX_LSB = 16;
localparam integer RFL_SERV_HF = 19;
localparam integer RFL_SERV_PERIOD_LSB = 20;
localparam integer RFL_SERV_EN = 31;
localparam integer RFL_NBR_NID_LSB = 0;
localparam integer RFL_NBR_EN = 31;

// PEAKn_CELL fields
localparam integer RFL_PKC_NID2_LSB = 0;
localparam integer RFL_PKC_INDEX_LSB = 4;
localparam integer RFL_PKC_HALF = 7;
localparam integer RFL_PKC_NID_LSB = 16;
localparam integer RFL_PKC_VALID = 30;
localparam integer RFL_PKC_DETECTED = 31;

// MEASc_STATUS fields
localparam integer RFL_MST_COUNT_LSB = 0;
localparam integer RFL_MST_SKIPPED = 16;
localparam integer RFL_MST_VALID = 31;

// TRK_CTRL fields and TRK_STATE bits
localparam integer RFL_TRC_FREQ_EN = 0;
localparam integer RFL_TRC_TIME_EN = 1;
localparam integer RFL_TRC_PHASE_EN = 2;
localparam integer RFL_TRC_KF_P_LSB = 8;
localparam integer RFL_TRC_KF_I_LSB = 12;
localparam integer RFL_TRC_KT_P_LSB = 16;
localparam integer RFL_TRC_KT_I_LSB = 20;
localparam integer RFL_TRC_KF_L_LSB = 24;
localparam integer RFL_TRC_LOCK_TH_LSB = 28;
localparam [31:0] RFL_TRK_CTRL_RESET = 32'h0084_8400;
localparam [31:0] RFL_TRK_HOLD_RESET = 32'd20;
localparam [31:0] RFL_TRK_TLIMIT_RESET = 32'd1024;
localparam integer RFL_TRS_LOCK = 0;
localparam integer RFL_TRS_HOLD = 1;
localparam integer RFL_TRS_LOST = 2;
localparam integer RFL_TRS_UNLOCK = 3;
localparam integer RFL_TRS_SLIPS_LSB = 16;
