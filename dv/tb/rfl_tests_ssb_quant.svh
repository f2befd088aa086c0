// SSB capture rounding and reference-scale tests

// A weak serving SSB in connected mode with nothing else on the carrier,
// every PBCH y and h and MEAS0 against the result bounds
class rfl_test_ssb_weak extends rfl_test_connected;
  localparam real Amplitude = 2.0;

  function new(rfl_env env, string name, int mu);
    super.new(env, name, -1);
    snr_db = 40.0;
    occasions = 3;
    index = 1;
    if (mu == 0) begin
      c = carrier(0, 52, 0);
      cfg = new(0, RFL_SSB_CASE_A, 0, 2 * (12 * 10 + 120 - 6 * 52));
    end else begin
      c = carrier(1, 51, 0);
      cfg = new(1, RFL_SSB_CASE_C, 0, 4 * (12 * 10 + 120 - 6 * 51));
    end
  endfunction

  // Input level that puts Amplitude ingress units on every SSB subcarrier:
  // the transmitter scales a subcarrier to 1 / sqrt(N) per sample
  function real weak_level_dbfs();
    real snr = $pow(10.0, snr_db / 10.0);
    real per_scale = $sqrt(real'(12 * c.nrb) / real'(c.fft_size()) + 1.0 / snr);
    return 20.0 * $log10(Amplitude * $sqrt(real'(c.fft_size())) * per_scale /
                         (32768.0 * gain_lin()));
  endfunction

  // The serving cell alone through one path of unit gain on each antenna,
  // so that every RE sits at the same level
  function void build_flat_air();
    build_air(env.seed * 16 + 5);
    for (int a = 0; a < 2; a++) begin
      real phase = 2.0 * RFL_PI * env.rng.uniform();
      serving.chan.path_delay[a][0] = '{0.0};
      serving.chan.path_re[a][0] = '{$cos(phase)};
      serving.chan.path_im[a][0] = '{$sin(phase)};
      serving.chan.channel_fir(a, 0, serving.fir_len, serving.fir_re[a], serving.fir_im[a]);
    end
    serving.cache.delete();
  endfunction

  // A job without a PDSCH part and with PBCH in the slot of every occasion
  function void plan_pbch_slots();
    int last = slot_of(pss_gen(occasions)) + 1;
    env.job_gen.pct_pending = 0;
    env.job_gen.pct_ssb = 0;
    env.job_gen.pct_coreset = 0;
    env.job_gen.pct_rm = 0;
    env.job_gen.pct_type_b = 0;
    for (int s = 0; s <= last; s++) begin
      rfl_slot_plan p;
      rfl_chan_cfg ch = new();
      ch.snr_db = snr_db;
      ch.ntaps = 1;
      ch.max_delay_samples = 0.0;
      ch.level_dbfs = level_dbfs;
      ch.seed = env.rng.next32();
      p = env.add_plan(c, null, ch);
      for (int o = 1; o <= occasions; o++) begin
        if (slot_of(pss_gen(o)) != s) continue;
        void'(env.random_job(p));
        p.job.pdsch = 0;
        p.job.pending = 0;
        p.job.alloc = 0;
        p.job.ssb.nrb = 0;
        p.job.coreset[0].nrb = 0;
        p.job.coreset[1].nrb = 0;
        p.job.rm[0].nrb = 0;
        p.job.rm[1].nrb = 0;
        p.job.pdcch = '{0, 0};
        p.job.pbch = 1;
        tag_of[o] = int'(p.job.tag);
      end
    end
    planned = last + 1;
  endfunction

  virtual task run();
    env.allowed_events[EV_SSB_MEAS] = 1;
    level_dbfs = weak_level_dbfs();
    build_flat_air();
    plan_pbch_slots();
    env.watchdog.limit = 64'(occasions + 3) * RFL_HALF_FRAME * 15;
    rfl_log::info($sformatf("%s: carrier %0d kHz %0d RB without content, %s, serving N_ID %0d index %0d, %.1f ingress units per subcarrier (%.1f dBFS) at %.0f dB SNR, %0d occasions",
                            name, c.mu ? 30 : 15, c.nrb, cfg.sprint(), serving.cell_id, index,
                            Amplitude, level_dbfs, snr_db, occasions));
    bring_up_connected();
    for (int o = 0; o <= occasions; o++) occasion(o);
    env.drain();
    env.finish();
  endtask
endclass

// Two cells in one search, the stronger one's PBCH symbol over the weaker
// one's PSS: the weaker cell detected and measured within the bounds
class rfl_test_ssb_pss_overlap extends rfl_test_ssb;
  localparam int Window = 61440;
  localparam int FirstSymbol = 4000;
  localparam int Spacing = 6845;
  bit flat;

  function new(rfl_env env, string name, bit flat);
    super.new(env, name);
    this.flat = flat;
  endfunction

  // The detected peak of one cell, judged as judge() does for the best one
  function rfl_search_result judge_cell(rfl_ssb_truth t, longint t0);
    rfl_search_result r = new();
    real truth_time = real'(t0) + t.hf_time_exact;
    longint whole = longint'($floor(truth_time));
    r.hit = 0;
    r.timing_error = 0.0;
    foreach (peaks[n])
      if (peaks[n].valid() && peaks[n].detected() && peaks[n].nid() == t.cell_id) begin
        r.best = peaks[n];
        break;
      end
    if (r.best == null) begin
      r.cause = $sformatf("no detected peak with N_ID %0d", t.cell_id);
      return r;
    end
    r.timing_error = real'(int'(r.best.hf_time - 32'(whole))) - (truth_time - real'(whole));
    if (rfl_tb_abs(r.timing_error) > 2.0)
      r.cause = $sformatf("timing error %.1f samples", r.timing_error);
    else r.hit = 1;
    return r;
  endfunction

  virtual task run();
    rfl_ssb_cfg cfg = new(0, RFL_SSB_CASE_A, 0, 0);
    rfl_ssb_air air = new(cfg);
    rfl_ssb_cell cell_a, cell_b;
    rfl_ssb_truth t_a, t_b;
    rfl_search_result r;
    rfl_chan_cfg ch = short_channel();
    longint t0;
    real scale, noise_var, cfo = 1500.0, interference;
    bit ended;
    env.watchdog.limit = 64'd6_000_000;
    start_bare();
    env.hardware_reset();

    // Cell A's SSB symbol 3 over cell B's PSS, B's SSS clear of A, each
    // through four paths or one
    if (flat) begin
      ch.ntaps = 1;
      ch.max_delay_samples = 0.0;
    end
    cell_a = burst_cell(cfg, 400, 811, FirstSymbol + cfg.useful_start(0, 0) - cfg.ssb_start(0),
                        0, 8'h01, ch);
    cell_b = burst_cell(cfg, 710, 812,
                        FirstSymbol + Spacing + cfg.useful_start(0, 0) - cfg.ssb_start(0), 0,
                        8'h01, ch);
    cell_a.gain_db = 4.3;
    air.cells.push_back(cell_a);
    air.cells.push_back(cell_b);
    rfl_ssb_capture::make(air, 20.0, cfo, -40.0, Window + 30720, 813, env.tx.samples, scale,
                          noise_var);
    interference = air.sss_interference(cell_b, cell_b.hf_first + cfg.useful_start(0, 2));
    t_b = cell_b.truth(cfg, 0, 0, scale, 1.0, noise_var, interference);
    t_a = cell_a.truth(cfg, 0, 0, scale, 1.0, noise_var,
                       air.sss_interference(cell_a, cell_a.hf_first + cfg.useful_start(0, 2)));
    rfl_log::info($sformatf("cell A %s", t_a.sprint()));
    rfl_log::info($sformatf("cell B %s, A's power on B's SSS REs %.3g", t_b.sprint(),
                            interference));

    // Search over both SSBs
    program_search(cfg, Window);
    search(Window, t0, ended);
    read_peaks();
    foreach (peaks[n]) rfl_log::info(peaks[n].sprint());
    check_peak_rules(cfg, t0, Window, 16'h1800);

    // Cell B in full, cell A without its FFO, which B's PSS over A's
    // symbol 3 takes outside what the bound assumes
    r = judge_cell(t_b, t0);
    if (!r.hit) rfl_log::error($sformatf("cell B (N_ID %0d): %s", t_b.cell_id, r.cause));
    else begin
      rfl_log::info($sformatf("cell B: PEAK%0d TIME %0d, %0d samples from its PSS's first useful sample",
                              r.best.n, r.best.time_word,
                              longint'(r.best.time_word) - (t0 + t_b.pss_gen)));
      check_detected("cell B", cfg, t_b, r, cfo);
    end
    r = judge_cell(t_a, t0);
    if (!r.hit) rfl_log::error($sformatf("cell A (N_ID %0d): %s", t_a.cell_id, r.cause));
    else check_detected("cell A", cfg, t_a, r, cfo, 0);
    env.finish();
  endtask
endclass
