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

  // Filled by the environment
  longint gen_first = -1;
  bit generated = 0;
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
