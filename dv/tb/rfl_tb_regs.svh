// Register map

localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_CTRL = 12'h004;
localparam bit [11:0] REG_STATE = 12'h008;
localparam bit [11:0] REG_EVENTS = 12'h00C;
localparam bit [11:0] REG_IRQ_MASK = 12'h010;
localparam bit [11:0] REG_SAMPLE_TIME = 12'h014;
localparam bit [11:0] REG_SLOT_TIME = 12'h018;
localparam bit [11:0] REG_POSITION = 12'h01C;
localparam bit [11:0] REG_INPUT_DROPS = 12'h020;
localparam bit [11:0] REG_CARRIER = 12'h040;
localparam bit [11:0] REG_WINDOW = 12'h044;
localparam bit [11:0] REG_CARRIER_PHASE = 12'h048;
localparam bit [11:0] REG_GRID_TIME = 12'h050;
localparam bit [11:0] REG_GRID_POS = 12'h054;
localparam bit [11:0] REG_SLIP = 12'h058;
localparam bit [11:0] REG_CARRIER_ACT = 12'h060;
localparam bit [11:0] REG_WINDOW_ACT = 12'h064;
localparam bit [11:0] REG_CARRIER_PHASE_ACT = 12'h068;
localparam bit [11:0] REG_ING_CTRL = 12'h080;
localparam bit [11:0] REG_NCO_FREQ = 12'h084;
localparam bit [11:0] REG_DC_EST0 = 12'h088;
localparam bit [11:0] REG_DC_EST1 = 12'h08C;
localparam bit [11:0] REG_PWR0 = 12'h090;
localparam bit [11:0] REG_PWR1 = 12'h094;
localparam bit [11:0] REG_CLIP = 12'h098;
localparam bit [11:0] REG_WCOEF_ADDR = 12'h0A0;
localparam bit [11:0] REG_WCOEF_DATA = 12'h0A4;
localparam bit [11:0] REG_JOB_PUSH = 12'h0C0;
localparam bit [11:0] REG_ATTACH = 12'h0C4;
localparam bit [11:0] REG_STATUS = 12'h0C8;
localparam bit [11:0] REG_STATUS_BEATS = 12'h0CC;
localparam bit [11:0] REG_STATUS_POP = 12'h0D0;
localparam bit [11:0] REG_JOB_TARGET = 12'h100;
localparam bit [11:0] REG_JOB_FLAGS = 12'h104;
localparam bit [11:0] REG_JOB_SSB = 12'h108;
localparam bit [11:0] REG_JOB_CORESET0 = 12'h10C;
localparam bit [11:0] REG_JOB_CORESET1 = 12'h110;
localparam bit [11:0] REG_JOB_CS0_PDCCH = 12'h114;
localparam bit [11:0] REG_JOB_CS1_PDCCH = 12'h118;
localparam bit [11:0] REG_PD_ALLOC0 = 12'h120;
localparam bit [11:0] REG_PD_SYMBOLS = 12'h130;
localparam bit [11:0] REG_PD_DMRS = 12'h134;
localparam bit [11:0] REG_PD_NID = 12'h138;
localparam bit [11:0] REG_PD_WIENER = 12'h13C;
localparam bit [11:0] REG_PD_RM0 = 12'h140;
localparam bit [11:0] REG_PD_RM1 = 12'h144;
localparam bit [11:0] REG_NBIAS0 = 12'h1C0;
localparam bit [11:0] REG_ATT_OFFSET = 12'h040;

// SSB path registers
localparam bit [11:0] REG_SSB_CFG = 12'h200;
localparam bit [11:0] REG_SEARCH = 12'h204;
localparam bit [11:0] REG_SEARCH_LEN = 12'h208;
localparam bit [11:0] REG_SEARCH_THRESH = 12'h20C;
localparam bit [11:0] REG_SEARCH_DET = 12'h210;
localparam bit [11:0] REG_SSB_SERV = 12'h214;
localparam bit [11:0] REG_SSB_SHARE = 12'h218;
localparam bit [11:0] REG_NBR_CELL0 = 12'h220;
localparam bit [11:0] REG_NBR_OFFSET0 = 12'h224;
localparam bit [11:0] REG_PEAK0 = 12'h240;
localparam bit [11:0] REG_MEAS0 = 12'h400;
localparam int PEAK_STRIDE = 'h20;
localparam int MEAS_STRIDE = 'h10;

// CTRL bits
localparam int CTRL_SOFT_RESET = 0;
localparam int CTRL_COMMIT = 1;
localparam int CTRL_GRID_START = 2;

// Event bits
localparam int EV_INPUT_OVERRUN = 0;
localparam int EV_REBUF_OVERRUN = 1;
localparam int EV_JOB_LATE = 2;
localparam int EV_PUSH_REFUSED = 3;
localparam int EV_NO_CONTEXT = 4;
localparam int EV_INVALID_DESC = 5;
localparam int EV_ATTACH_REFUSED = 6;
localparam int EV_ATTACH_MISSED = 7;
localparam int EV_STATUS_POSTED = 8;
localparam int EV_STATUS_LOST = 9;
localparam int EV_POWER_READY = 10;
localparam int EV_GRID_STARTED = 11;
localparam int EV_SEARCH_DONE = 12;
localparam int EV_SSB_MEAS = 13;
localparam int EV_SSB_SKIPPED = 14;
localparam int EV_PBCH_DROP = 15;
localparam int EV_TRACK_LOST = 16;
localparam int EV_TIMING_UNLOCK = 17;
localparam int EV_COUNT = 18;

// Status codes
localparam int ST_DONE = 0;
localparam int ST_LATE = 1;
localparam int ST_NO_CONTEXT = 2;
localparam int ST_ABORTED = 3;
localparam int ST_ATTACH_MISSED = 4;

localparam bit [31:0] RFL_ID_VALUE = 32'h52464C31;

function automatic string rfl_event_name(int bit_index);
  case (bit_index)
    EV_INPUT_OVERRUN: return "INPUT_OVERRUN";
    EV_REBUF_OVERRUN: return "REBUF_OVERRUN";
    EV_JOB_LATE: return "JOB_LATE";
    EV_PUSH_REFUSED: return "PUSH_REFUSED";
    EV_NO_CONTEXT: return "NO_CONTEXT";
    EV_INVALID_DESC: return "INVALID_DESC";
    EV_ATTACH_REFUSED: return "ATTACH_REFUSED";
    EV_ATTACH_MISSED: return "ATTACH_MISSED";
    EV_STATUS_POSTED: return "STATUS_POSTED";
    EV_STATUS_LOST: return "STATUS_LOST";
    EV_POWER_READY: return "POWER_READY";
    EV_GRID_STARTED: return "GRID_STARTED";
    EV_SEARCH_DONE: return "SEARCH_DONE";
    EV_SSB_MEAS: return "SSB_MEAS";
    EV_SSB_SKIPPED: return "SSB_SKIPPED";
    EV_PBCH_DROP: return "PBCH_DROP";
    EV_TRACK_LOST: return "TRACK_LOST";
    EV_TIMING_UNLOCK: return "TIMING_UNLOCK";
    default: return $sformatf("bit%0d", bit_index);
  endcase
endfunction

function automatic string rfl_status_name(int code);
  case (code)
    ST_DONE: return "DONE";
    ST_LATE: return "LATE";
    ST_NO_CONTEXT: return "NO_CONTEXT";
    ST_ABORTED: return "ABORTED";
    ST_ATTACH_MISSED: return "ATTACH_MISSED";
    default: return $sformatf("code%0d", code);
  endcase
endfunction
