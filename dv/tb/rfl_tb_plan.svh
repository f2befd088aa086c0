// Slot plans and job records

typedef enum int {
  ATTACH_NONE,
  ATTACH_AT,
  ATTACH_NEVER
} rfl_attach_mode_e;

// What the testbench transmits and schedules in one slot of the sample stream
class rfl_slot_plan;
  int seq;
  int frame;
  int slot;
  rfl_carrier c;
  rfl_chan_cfg ch;
  rfl_job job;

  // Push of the job: during slot push_seq at a fraction of it, or at setup
  bit push = 1;
  int push_seq = -1;
  real push_frac = 0.5;
  bit push_at_setup = 0;

  // Attach of a pending PDSCH: at a fraction of symbol attach_sym
  rfl_attach_mode_e attach_mode = ATTACH_NONE;
  int attach_sym = 2;
  real attach_frac = 0.5;
  int attach_before_end = -1;

  // Outcome a test insists on, -1 when the scoreboard's model decides
  int force_code = -1;
  bit allow_abort = 0;

  // Values left uncompared while the tracking loops pull in; order, tags and
  // status are still checked
  bit skip_values = 0;

  // Delay of the signal at each symbol under sample-clock drift, in samples
  real air_delay[14] = '{default: 0.0};

  // Filled by the environment
  longint gen_first = -1;
  bit generated = 0;
  real scale = 0.0;
endclass

// SINR figures of one job: reported SINR in dB, and the error against the
// sent symbols, for the block and the model
class rfl_job_sinr;
  longint unsigned count = 0;
  real reported_dut_db = 0.0;
  real reported_model_db = 0.0;
  real signal = 0.0;
  real error_dut = 0.0;
  real error_model = 0.0;

  // Reported SINR in dB, floored at one LSB of the beat format
  static function real sinr_db(real sinr);
    real floor_value = 1.0 / 16.0;
    return 10.0 * $log10((sinr > floor_value) ? sinr : floor_value);
  endfunction

  function void add(real dut_sinr, real model_sinr, real tx_re, real tx_im, real dut_re,
                    real dut_im, real model_re, real model_im);
    count++;
    reported_dut_db += sinr_db(dut_sinr);
    reported_model_db += sinr_db(model_sinr);
    signal += tx_re * tx_re + tx_im * tx_im;
    error_dut += (dut_re - tx_re) ** 2 + (dut_im - tx_im) ** 2;
    error_model += (model_re - tx_re) ** 2 + (model_im - tx_im) ** 2;
  endfunction
endclass

typedef enum int {
  JOB_QUEUED,
  JOB_STARTED,
  JOB_FINISHED,
  JOB_FLUSHED
} rfl_job_state_e;

class rfl_tb_job;
  rfl_slot_plan plan;
  rfl_job job;
  rfl_job rx_job;
  int push_index;
  int epoch;
  longint first_ref = -1;
  rfl_carrier c;
  rfl_job_state_e state = JOB_QUEUED;

  // Outcome the scoreboard accepts
  bit allowed[5];
  bit decided = 0;
  bit expect_none = 0;
  bit attached = 0;
  bit attach_refused = 0;

  // Status as read by the firmware
  bit status_seen = 0;
  int code = -1;
  int status_beats = -1;
  int status_ctrl_beats = -1;
  longint unsigned status_cycle = 0;

  // Packet as seen on the data stream
  rfl_beat beats[$];
  bit packet_open = 0;
  bit packet_closed = 0;
  bit abort_seen = 0;
  longint unsigned end_cycle = 0;
  longint unsigned start_cycle = 0;
  rfl_re_exp order[$];
  bit checked = 0;
  rfl_job_sinr sinr = new();

  function string name();
    return $sformatf("job tag %0d (frame %0d slot %0d)", job.tag, job.frame, job.slot);
  endfunction

  function void allow_only(int code);
    foreach (allowed[i]) allowed[i] = 0;
    allowed[code] = 1;
  endfunction

  function string allowed_names();
    string s = "";
    foreach (allowed[i]) if (allowed[i]) s = {s, (s == "") ? "" : "/", rfl_status_name(i)};
    if (expect_none) s = {s, (s == "") ? "" : "/", "none"};
    return s;
  endfunction

  int data_count = 0;

  function int data_beats();
    return data_count;
  endfunction
endclass
