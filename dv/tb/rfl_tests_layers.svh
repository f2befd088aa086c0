// Two-layer tests: ports and CDM groups, PRG sizes, interference, SINR target

// Shared steps of the two-layer tests
virtual class rfl_test_layers_base extends rfl_test;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  // Set the DMRS type, CDM groups and ports of a job, with the default sets
  function void set_ports(rfl_carrier c, rfl_job job, int dmrs_type, int cdm, int port0, int port1);
    job.dmrs_type = dmrs_type;
    job.cdm = cdm;
    job.port0 = port0;
    job.port1 = port1;
    job.layers = 2;
    set_wiener(c, job);
  endfunction

  // Default coefficient sets for the job's DMRS type and PRG
  function void set_wiener(rfl_carrier c, rfl_job job);
    bit type1 = (job.dmrs_type == 1);
    job.wset_interior = type1 ? RFL_WSET_T1_INTERIOR : RFL_WSET_T2_INTERIOR;
    job.wset_left = type1 ? RFL_WSET_T1_LEFT : RFL_WSET_T2_LEFT;
    if (job.prg == 0) job.wset_right = type1 ? RFL_WSET_T1_RIGHT_SHORT : RFL_WSET_T2_RIGHT_SHORT;
    else begin
      job.wset_right = type1 ? RFL_WSET_T1_RIGHT : RFL_WSET_T2_RIGHT;
      env.job_gen.fit_segments(c, job);
    end
  endfunction

  // A random two-layer job in a new slot, precoded per PRG at a given SNR
  function rfl_slot_plan layer_slot(rfl_carrier c, real snr_db);
    rfl_slot_plan p = env.add_plan(c);
    void'(env.random_job(p));
    if (p.job.layers != 2) env.job_gen.random_ports(p.job);
    p.ch.snr_db = snr_db;
    p.ch.prg_precoder = 1;
    p.ch.level_dbfs = -36.0;
    return p;
  endfunction

  function void expect_all_done(rfl_slot_plan p[$]);
    foreach (p[i]) if (p[i].job != null) expect_code(p[i], ST_DONE);
  endfunction
endclass

// Every pair of ports and CDM groups of both DMRS types
class rfl_test_layers_cdm extends rfl_test_layers_base;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 32, 5);
    rfl_slot_plan p[$];
    int cases[$][4] = '{
        '{1, 1, 0, 1}, '{1, 2, 0, 2}, '{1, 2, 3, 1}, '{1, 2, 2, 3}, '{2, 1, 1, 0},
        '{2, 2, 0, 3}, '{2, 2, 2, 1}, '{2, 3, 4, 5}, '{2, 3, 1, 4}};
    env.watchdog.limit = 64'(cases.size() + 6) * 64'(c.slot_len()) * 15;
    p.push_back(env.add_plan(c));
    foreach (cases[i]) begin
      rfl_slot_plan s = layer_slot(c, 25.0);
      set_ports(c, s.job, cases[i][0], cases[i][1], cases[i][2], cases[i][3]);
      rfl_log::info($sformatf("slot %0d: type %0d, CDM %0d, ports %0d and %0d", s.seq, cases[i][0],
                              cases[i][1], cases[i][2], cases[i][3]));
      p.push_back(s);
    end
    env.data_sink.set_backpressure(80, 4);
    env.bring_up(c);
    env.drain();
    expect_all_done(p);
    report_cover();
    env.finish();
  endtask
endclass

// PRG of 2 RB, 4 RB and wideband, each with its own precoder, on an
// allocation whose runs cross PRG boundaries
class rfl_test_layers_prg extends rfl_test_layers_base;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 51, 3);
    rfl_slot_plan p[$];
    env.watchdog.limit = 64'd12 * 64'(c.slot_len()) * 15;
    p.push_back(env.add_plan(c));
    for (int s = 0; s < 6; s++) begin
      rfl_slot_plan plan = layer_slot(c, 20.0 + 5.0 * (s % 3));
      plan.job.prg = s % 3;
      plan.job.dmrs_type = 1 + s / 3;
      plan.job.cdm = (plan.job.dmrs_type == 1) ? 2 : 3;
      plan.job.port0 = 0;
      plan.job.port1 = (s % 2 == 0) ? 1 : 2;
      plan.job.rbg = 2 + 2 * s;

      // Runs of 3 to 7 RBs from an odd RB, so PRG edges fall inside them
      plan.job.alloc = '0;
      for (int r = 1; r < c.nrb; r += 9) for (int i = 0; i < 3 + s % 5 && r + i < c.nrb; i++)
        plan.job.alloc[r+i] = 1;
      if (s == 0) for (int r = 0; r < c.nrb; r++) plan.job.alloc[r] = 1;
      set_wiener(c, plan.job);
      p.push_back(plan);
    end
    env.data_sink.set_backpressure(90, 2);
    env.bring_up(c);
    env.drain();
    expect_all_done(p);
    report_cover();
    env.finish();
  endtask
endclass

// Interference on the second antenna: the noise covariance decides the
// IRC weights and the SINR of every beat
class rfl_test_layers_irc extends rfl_test_layers_base;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 51, 0);
    rfl_slot_plan p[$];
    env.watchdog.limit = 64'd12 * 64'(c.slot_len()) * 15;
    p.push_back(env.add_plan(c));
    for (int s = 0; s < 6; s++) begin
      rfl_slot_plan plan = layer_slot(c, 20.0);
      plan.ch.interference = 1;
      plan.ch.inr_db = 6.0 + 3.0 * s;
      plan.ch.coupling = (s % 2 == 1) ? 0.5 : 0.0;

      // One-layer jobs see the same interferer through sigma^2 = (R00 + R11) / 2
      if (s == 5) plan.job.layers = 1;
      if (s == 0) begin
        plan.job.alloc = '0;
        for (int r = 0; r < c.nrb; r++) plan.job.alloc[r] = 1;
        plan.job.prg = 2;
        plan.job.rbg = 16;
        set_wiener(c, plan.job);
      end
      rfl_log::info($sformatf("slot %0d: %0d layer(s), interferer %.0f dB over the noise, coupling %.1f",
                              plan.seq, plan.job.layers, plan.ch.inr_db, plan.ch.coupling));
      p.push_back(plan);
    end
    env.bring_up(c);
    env.drain();
    expect_all_done(p);
    report_cover();
    env.finish();
  endtask
endclass

// Post-equalization SINR of 200 fixed-seed two-layer slots at 20 dB SNR,
// COUNT of them from slot FIRST in one run
class rfl_test_sinr extends rfl_test_layers_base;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 51, 3);
    rfl_slot_plan p[$];
    int first = 0, count = 25, fd, short_slots = 0;
    string outdir = ".";
    real target_db = 0.5;
    void'($value$plusargs("FIRST=%d", first));
    void'($value$plusargs("COUNT=%d", count));
    void'($value$plusargs("OUTDIR=%s", outdir));
    env.watchdog.limit = 64'(count + 6) * 64'(c.slot_len()) * 15;

    // Keep running past beats outside the bounds, so the figures of every
    // slot are written. The scoreboard reports at most six lines per job.
    rfl_log::max_errors = 1000;
    rfl_log::info($sformatf("SINR slots %0d to %0d at 30 kHz, 51 RB, 20 dB SNR, two layers", first,
                            first + count - 1));
    p.push_back(env.add_plan(c));

    // Each slot's job and channel come from seeds of its own index
    for (int s = first; s < first + count; s++) begin
      rfl_job_gen gen = new(32'd9000 + s);
      rfl_chan_cfg ch = new();
      rfl_job job;
      gen.pct_two_layers = 100;
      job = gen.random_job(c, 0, 0, env.take_tag());
      ch.snr_db = 20.0;
      ch.ntaps = 6;
      ch.max_delay_samples = 10.0;
      ch.prg_precoder = 1;
      ch.level_dbfs = -36.0;
      ch.seed = 32'd7000 + s;
      p.push_back(env.add_plan(c, job, ch));
    end
    env.bring_up(c);
    env.drain();

    // Per-slot figures, written for the aggregation over all runs
    fd = $fopen($sformatf("%s/sinr_%0d.txt", outdir, first), "w");
    if (fd == 0) rfl_log::error($sformatf("cannot write %s/sinr_%0d.txt", outdir, first));
    for (int i = 1; i < p.size(); i++) begin
      rfl_tb_job j = job_of(p[i]);
      rfl_job_sinr f;
      real reported, measured;
      expect_code(p[i], ST_DONE);
      if (j == null || j.sinr.count == 0) begin
        rfl_log::error($sformatf("SINR slot %0d: no compared beats", first + i - 1));
        continue;
      end
      f = j.sinr;
      reported = (f.reported_dut_db - f.reported_model_db) / f.count;
      measured = 10.0 * $log10(f.error_model / f.error_dut);
      rfl_log::info($sformatf({"SINR slot %0d: %0d beats, reported block %.2f dB model %.2f dB ",
                               "(difference %.2f dB), measured block %.2f dB model %.2f dB ",
                               "(difference %.2f dB)%s"}, first + i - 1, f.count,
                              f.reported_dut_db / f.count, f.reported_model_db / f.count, reported,
                              10.0 * $log10(f.signal / f.error_dut),
                              10.0 * $log10(f.signal / f.error_model), measured,
                              (rfl_tb_abs(reported) > target_db || rfl_tb_abs(measured) > target_db) ?
                              ", short of 0.5 dB" : ""));
      if (rfl_tb_abs(reported) > target_db || rfl_tb_abs(measured) > target_db) short_slots++;
      if (fd != 0)
        $fdisplay(fd, "slot %0d %0d %.9e %.9e %.9e %.9e %.9e", first + i - 1, f.count,
                  f.reported_dut_db, f.reported_model_db, f.signal, f.error_dut, f.error_model);
    end
    if (fd != 0) $fclose(fd);
    rfl_log::info($sformatf("SINR slots %0d to %0d: %0d of %0d short of 0.5 dB on their own", first,
                            first + count - 1, short_slots, count));
    env.finish();
  endtask
endclass
