// Traffic tests: end to end, overrun, latency, contexts, late jobs

// Random jobs in every slot on known timing
class rfl_test_e2e extends rfl_test;
  int mu;
  int slots;

  function new(rfl_env env, string name, int mu, int slots);
    super.new(env, name);
    this.mu = mu;
    this.slots = slots;
  endfunction

  virtual task run();
    int nrb = (mu == 1) ? 51 : 40;
    rfl_carrier c = carrier(mu, nrb, env.rng.range(0, 20));
    rfl_slot_plan p;
    rfl_log::info($sformatf("%s: %0d slots at %0d kHz, %0d RB, CRB0 %0d", name, slots,
                            mu ? 30 : 15, c.nrb, c.crb0));
    env.watchdog.limit = 64'(slots + 6) * 64'(c.slot_len()) * 15;
    void'(env.add_plan(c));
    for (int s = 1; s <= slots; s++) begin
      p = env.add_plan(c);
      void'(env.random_job(p));
      p.ch.snr_db = 20.0 + env.rng.range(0, 15);
      p.ch.prg_precoder = env.rng.chance(50);

      // Make sure the corner cases come up in every run
      case (s)
        1: begin
          for (int r = 0; r < c.nrb; r++) p.job.alloc[r] = 1;
          p.job.ssb.rb0 = c.nrb / 3;
          p.job.ssb.nrb = 20;
          if ((p.job.dmrs_sym & 14'h3C00) == 0) p.job.ssb.sym = 14'h3C00;
          else if ((p.job.dmrs_sym & 14'h00F0) == 0) p.job.ssb.sym = 14'h00F0;
          else p.job.ssb.sym = 14'h0000;
        end
        2: begin
          p.job.prg = 0;
          p.ch.prg_precoder = 1;
          p.job.wset_right = (p.job.dmrs_type == 1) ? RFL_WSET_T1_RIGHT_SHORT :
              RFL_WSET_T2_RIGHT_SHORT;
        end
        3: begin
          p.job.prg = 1;
          p.ch.prg_precoder = 1;
          p.job.wset_right = (p.job.dmrs_type == 1) ? RFL_WSET_T1_RIGHT : RFL_WSET_T2_RIGHT;
          env.job_gen.fit_segments(c, p.job);
        end
        default: ;
      endcase
      if (p.job.prg == 2) p.ch.prg_precoder = 0;
    end
    env.data_sink.set_backpressure(70, 6);
    env.drv.jitter = 1;
    env.bring_up(c);
    env.drain();
    report_cover();
    env.finish();
  endtask
endclass

// Long backpressure overruns the RE buffer, then the stream is released
class rfl_test_overrun extends rfl_test;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 51, 4);
    rfl_slot_plan p[$];
    int aborted;
    env.watchdog.limit = 64'd14 * 64'(c.slot_len()) * 15;
    env.allowed_events[EV_REBUF_OVERRUN] = 1;
    env.allowed_events[EV_NO_CONTEXT] = 1;
    void'(env.add_plan(c));
    for (int s = 1; s <= 6; s++) begin
      p.push_back(env.add_plan(c));
      void'(env.random_job(p[$]));
      p[$].job.pdsch_sym = 14'h3FFF;
      p[$].job.dmrs_sym = 14'h0004;
      for (int r = 0; r < c.nrb; r++) p[$].job.alloc[r] = 1;
      p[$].job.ssb.nrb = 0;
      if (s >= 2 && s <= 4) p[$].allow_abort = 1;
    end
    env.bring_up(c);

    // Hold TREADY low from symbol 12 of slot 2 for 1.2 slots
    env.wait_sym(2, 12);
    rfl_log::info("TREADY held low");
    env.data_sink.hold_low = 1;
    env.wait_sym(3, 0);
    env.wait_gen(env.slot_gen(3, 0.0) + longint'(1.2 * c.slot_len()) - c.sym_start(12));
    env.data_sink.hold_low = 0;
    rfl_log::info("TREADY released");
    env.drain();

    expect_event(EV_REBUF_OVERRUN);
    aborted = count_code(ST_ABORTED);
    if (aborted == 0) rfl_log::error("no job ended ABORTED after the RE buffer overran");
    else rfl_log::info($sformatf("%0d jobs ABORTED", aborted));
    for (int i = 4; i < p.size(); i++) expect_code(p[i], ST_DONE);
    env.finish();
  endtask
endclass

// Latency of the last equalized element after the slot's last sample
class rfl_test_latency extends rfl_test;
  int which;
  int layers;
  bit attach_late;

  function new(rfl_env env, string name, int which, int layers = 1, bit attach_late = 0);
    super.new(env, name);
    this.which = which;
    this.layers = layers;
    this.attach_late = attach_late;
  endfunction

  virtual task run();
    rfl_carrier c = carrier(0, 106, 0);
    rfl_slot_plan p;
    rfl_tb_job j;
    real symbol_cycles = real'((144 + 2048) * 15);
    real latency;
    string case_name;
    env.watchdog.limit = 64'd6 * 64'(c.slot_len()) * 15;
    void'(env.add_plan(c));
    p = env.add_plan(c);
    void'(env.random_job(p));
    p.job.alloc = '0;
    for (int r = 0; r < 106; r++) p.job.alloc[r] = 1;
    p.job.pdsch_sym = 14'h3FFF;
    p.job.dmrs_sym = (which == 0) ? 14'h0008 : 14'h0808;
    p.job.dmrs_type = 1;
    p.job.cdm = 1;
    p.job.port0 = 0;
    p.job.layers = layers;
    p.job.port1 = 1;
    p.job.prg = 2;
    p.job.wset_interior = RFL_WSET_T1_INTERIOR;
    p.job.wset_left = RFL_WSET_T1_LEFT;
    p.job.wset_right = RFL_WSET_T1_RIGHT;
    p.job.ssb.nrb = 0;
    p.job.coreset[0].nrb = 0;
    p.job.coreset[1].nrb = 0;
    p.job.rm[0].nrb = 0;
    p.job.rm[1].nrb = 0;
    p.job.qm = 4;
    p.ch.prg_precoder = (layers == 2);

    // Attach the PDSCH part 40 pairs before the end of symbol 4
    if (attach_late) begin
      p.job.pending = 1;
      p.attach_mode = ATTACH_AT;
      p.attach_before_end = 40;
    end
    void'(env.add_plan(c));
    env.data_sink.set_backpressure(100);
    env.bring_up(c);
    env.wait_slot(1, 0.5);
    env.drv.mark_gen = env.plans[2].gen_first - 1;
    env.drain();
    j = job_of(p);
    if (j == null || !j.packet_closed) begin
      rfl_log::error("latency: the job's packet never ended");
    end else begin
      latency = real'(longint'(j.end_cycle) - longint'(env.drv.mark_cycle)) / symbol_cycles;
      case_name = (which == 0) ? "PDSCH from symbol 0, DMRS at 3" : "DMRS at 3 and 11, nearest rule";
      if (attach_late) case_name = {case_name, ", attached at the deadline"};
      rfl_log::info($sformatf({"latency, %s, 106 RB, %0d layer(s): last element %0d cycles ",
                               "after the slot's last sample, %.2f symbol durations (requirement 2)"},
                              case_name, layers, j.end_cycle - env.drv.mark_cycle, latency));
      if (latency > 2.0)
        rfl_log::error($sformatf("latency %.2f symbol durations exceeds 2", latency));
    end
    env.finish();
  endtask
endclass

// Late and on-time jobs mixed in the FIFO
class rfl_test_late extends rfl_test;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 24, 0);
    rfl_slot_plan p[$];
    int n = 3;
    env.watchdog.limit = 64'd14 * 64'(c.slot_len()) * 15;
    env.allowed_events[EV_JOB_LATE] = 1;
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= 7; s++) begin
      p.push_back(env.add_plan(c));
      if (s != n + 2) void'(env.random_job(p[s]));
    end

    // Jobs for slots n-1 and n pushed in slot n, then n+1 and n+3
    p[n - 1].push_seq = n;
    p[n - 1].push_frac = 0.3;
    p[n].push_seq = n;
    p[n].push_frac = 0.35;
    p[n + 1].push_seq = n;
    p[n + 1].push_frac = 0.4;
    p[n + 3].push_seq = n;
    p[n + 3].push_frac = 0.45;
    env.bring_up(c);
    env.drain();
    expect_code(p[n - 1], ST_LATE);
    expect_code(p[n], ST_LATE);
    expect_code(p[n + 1], ST_DONE);
    expect_code(p[n + 3], ST_DONE);
    expect_event(EV_JOB_LATE);
    env.finish();
  endtask
endclass

// Backpressure across two slot boundaries leaves no context for a job
class rfl_test_no_context extends rfl_test;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 51, 0);
    rfl_slot_plan p[$];
    env.watchdog.limit = 64'd16 * 64'(c.slot_len()) * 15;
    env.allowed_events[EV_REBUF_OVERRUN] = 1;
    env.allowed_events[EV_NO_CONTEXT] = 1;
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= 6; s++) begin
      p.push_back(env.add_plan(c));
      void'(env.random_job(p[s]));
      if (s == 2 || s == 3) p[s].allow_abort = 1;
    end
    env.bring_up(c);

    // TREADY low from symbol 2 of slot 2 to symbol 6 of slot 4
    env.wait_sym(2, 2);
    rfl_log::info("TREADY held low");
    env.data_sink.hold_low = 1;
    env.wait_sym(4, 6);
    env.data_sink.hold_low = 0;
    rfl_log::info("TREADY released");
    env.drain();
    expect_code(p[4], ST_NO_CONTEXT);
    expect_event(EV_NO_CONTEXT);
    for (int s = 5; s <= 6; s++) expect_code(p[s], ST_DONE);
    env.finish();
  endtask
endclass

// Attaches at several times, after the deadline, with a bad part and never
class rfl_test_attach extends rfl_test;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 32, 2);
    rfl_slot_plan p[$];
    rfl_job bad;
    env.watchdog.limit = 64'd16 * 64'(c.slot_len()) * 15;
    env.allowed_events[EV_ATTACH_REFUSED] = 1;
    env.allowed_events[EV_ATTACH_MISSED] = 1;
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= 6; s++) begin
      p.push_back(env.add_plan(c));
      void'(env.random_job(p[s]));
      p[s].job.pending = 1;
      p[s].attach_mode = ATTACH_AT;
    end
    p[1].attach_sym = 0;
    p[2].attach_sym = 4;
    p[2].attach_frac = 0.3;
    p[3].attach_before_end = 40;
    p[4].attach_sym = 6;
    p[5].attach_mode = ATTACH_NEVER;
    p[6].attach_mode = ATTACH_NONE;
    env.bring_up(c);

    // Refused attaches: a bad part, then an unknown tag, before the good one
    env.wait_sym(6, 1);
    bad = p[6].job.copy();
    bad.alloc = '0;
    env.attach_job(p[6], bad, 1);
    bad = p[6].job.copy();
    bad.dmrs_sym = 14'h0001;
    bad.pdsch_sym = 14'h0002;
    env.attach_job(p[6], bad, 1);
    begin
      bit err;
      env.apb.try_write(REG_ATTACH, 32'h0, err);
      if (!err) rfl_log::error("ATTACH of tag 0, no job in flight, accepted");
    end
    env.wait_sym(6, 3);
    env.attach_job(p[6], p[6].job, 0);
    env.drain();
    for (int s = 1; s <= 3; s++) expect_code(p[s], ST_DONE);
    expect_code(p[4], ST_ATTACH_MISSED);
    expect_code(p[5], ST_ATTACH_MISSED);
    expect_code(p[6], ST_DONE);
    expect_event(EV_ATTACH_REFUSED);
    expect_event(EV_ATTACH_MISSED);
    env.finish();
  endtask
endclass
