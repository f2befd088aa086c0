// Tracking tests: loops, records, hold-over, unlock and the carrier phase

virtual class rfl_test_trk extends rfl_test;
  localparam bit [11:0] RegTrkCtrl = 12'h300;
  localparam bit [11:0] RegTrkHold = 12'h304;
  localparam bit [11:0] RegTrkTlimit = 12'h308;
  localparam bit [11:0] RegTrkFreq = 12'h310;
  localparam bit [11:0] RegTrkDrift = 12'h314;
  localparam bit [11:0] RegTrkTime = 12'h318;
  localparam bit [11:0] RegTrkTdrift = 12'h31C;
  localparam bit [11:0] RegTrkState = 12'h320;

  // The tests' own distance of NCO_FREQ plus TRK_FREQ from the stimulus
  // offset once settled, where the specification's bound does not apply,
  // and the residual phase it makes between a symbol and its DMRS symbol
  localparam real FreqBoundHz = 50.0;

  // The specification's frequency error bound, a fraction of the subcarrier
  // spacing in every symbol that ends while TRK_STATE.LOCK reads 1. With
  // spec_bound set, check_freq and trace_slot apply it where its conditions
  // hold: LOCK read 1, 14 symbols since the last gain change, and the
  // test's jobs as the specification asks (spec_jobs).
  localparam real LockBoundSpacing = 0.008;
  localparam int LockThreshold = 6;
  bit spec_bound = 0;
  bit spec_jobs = 1;

  // A test too short for LOCK to be sure of reading 1 clears spec_needed, so
  // a run in which the bound applied to no read still passes
  bit spec_needed = 1;
  int bound_mu = 1;
  longint gains_gen = 0;
  int spec_checks = 0;

  // +LOCK runs the loop with the lock gear, KF_L from +KF_L and LOCK_TH
  // from +LOCK_TH, the specification's recommended 2 and 6 by default.
  // Without it KF_L stays 0, so LOCK only tells where the bound applies.
  bit lock_on = 0;
  int kf_l = 2;
  int lock_th = LockThreshold;
  bit last_lock = 0;
  bit state_lock = 0;
  int lock_expect = -1;
  int lock_expect_seq = -1;
  int lock_checks = 0;
  bit step_unlock_wait = 0;

  real true_hz = 0.0;

  // Input level, SNR and paths of the job slots, changed by +LEVEL_DBFS,
  // +SNR_DB and +PATHS. With GAIN 3 the ingress output of a -30 dBFS input
  // stays more than 5 sigma clear of saturation per component, because
  // clipping after the derotation would depend on the NCO phase that the
  // loop sets.
  real level_dbfs = -30.0;
  real snr_db = 25.0;
  int paths = 0;
  bit [31:0] trk_ctrl_word = 32'h0084_8400;
  int freq_errors = 0;
  real worst_freq_hz = 0.0;

  function new(rfl_env env, string name);
    super.new(env, name);
    void'($value$plusargs("LEVEL_DBFS=%f", level_dbfs));
    void'($value$plusargs("SNR_DB=%f", snr_db));
    void'($value$plusargs("PATHS=%d", paths));
    lock_on = $test$plusargs("LOCK");
    void'($value$plusargs("KF_L=%d", kf_l));
    void'($value$plusargs("LOCK_TH=%d", lock_th));
    if (lock_on) spec_bound = 1;
    env.gain = 3;
  endfunction

  static function bit [31:0] nco_word(real hz);
    return 32'(longint'($floor(hz / 30.72e6 * 4294967296.0 + 0.5)));
  endfunction

  static function real word_hz(bit [31:0] word);
    return real'($signed(word)) * 30.72e6 / 4294967296.0;
  endfunction

  // CARRIER_PHASE of a carrier frequency, turns per sample pair times 2^32
  static function bit [31:0] carrier_phase_word(real hz);
    real turns = hz / 30.72e6;
    turns -= $floor(turns);
    return 32'(longint'($floor(turns * 4294967296.0 + 0.5)));
  endfunction

  // A job on every RB and symbol with DMRS type 1 in the given symbols and
  // nothing else in the slot, so the checks see tracking alone
  function rfl_job plain_job(rfl_slot_plan p, bit [13:0] dmrs, int qm = 4);
    rfl_job job = env.random_job(p);
    p.ch.level_dbfs = level_dbfs;
    p.ch.snr_db = snr_db;
    if (paths > 0) p.ch.ntaps = paths;
    job.pending = 0;
    job.alloc = '0;
    for (int r = 0; r < p.c.nrb; r++) job.alloc[r] = 1'b1;
    job.pdsch_sym = 14'h3FFF;
    job.dmrs_sym = dmrs;
    job.dmrs_type = 1;
    job.cdm = 2;
    job.port0 = 0;
    job.port1 = 0;
    job.layers = 1;
    job.prg = 2;
    job.rbg = 4;
    job.qm = qm;
    job.wset_interior = RFL_WSET_T1_INTERIOR;
    job.wset_left = RFL_WSET_T1_LEFT;
    job.wset_right = RFL_WSET_T1_RIGHT;
    job.ssb.nrb = 0;
    foreach (job.coreset[i]) job.coreset[i].nrb = 0;
    foreach (job.rm[i]) job.rm[i].nrb = 0;
    return job;
  endfunction

  // Carrier of the tests with a CARRIER_PHASE word
  function rfl_carrier trk_carrier(int mu, int nrb, real carrier_hz = 0.0);
    rfl_carrier c = carrier(mu, nrb, 3);
    c.carrier_phase = (carrier_hz == 0.0) ? 32'h0 : carrier_phase_word(carrier_hz);
    return c;
  endfunction

  task set_loops(bit freq_en, bit time_en, bit phase_en, int kf_p = 3, int kf_i = 8, int kt_p = 4,
                 int kt_i = 8, int kf_lock = -1);
    bit [31:0] word = 0;
    word[0] = freq_en;
    word[1] = time_en;
    word[2] = phase_en;
    word[11:8] = kf_p[3:0];
    word[15:12] = kf_i[3:0];
    word[19:16] = kt_p[3:0];
    word[23:20] = kt_i[3:0];

    if (spec_bound) word[31:28] = 4'(lock_th);
    if (lock_on) word[27:24] = 4'((kf_lock < 0) ? kf_l : kf_lock);
    if ({word[27:24], word[15:8]} != {trk_ctrl_word[27:24], trk_ctrl_word[15:8]})
      gains_gen = env.drv.gen_next;
    env.apb.write(RegTrkCtrl, word);
    trk_ctrl_word = word;
    if (freq_en) env.nco_loop = 1;
    env.follow_ingress();
    env.apb.read_check(RegTrkCtrl, word, '1, "TRK_CTRL");
    rfl_log::info($sformatf("TRK_CTRL 0x%08h: FREQ_EN %0d TIME_EN %0d PHASE_EN %0d KF_P %0d KF_I %0d KF_L %0d LOCK_TH %0d",
                            word, freq_en, time_en, phase_en, word[11:8], word[15:12], word[27:24],
                            word[31:28]));
  endtask

  // Program the stimulus offset and the NCO word that search left
  function void set_offset(real stimulus_hz, real nco_hz);
    true_hz = stimulus_hz;
    env.nco_freq = nco_word(nco_hz);
    env.ideal_nco_offset = nco_word(stimulus_hz) - env.nco_freq;
    rfl_log::info($sformatf("stimulus offset %.1f Hz, NCO_FREQ 0x%08h (%.1f Hz)", stimulus_hz,
                            env.nco_freq, nco_hz));
  endfunction

  // Whether the specification's bound holds with the TRK_STATE just read,
  // and its value in Hz
  function void spec_applies(bit [31:0] state, output bit applies, output real bound_hz,
                             output string why);
    longint symbol = 64'(2192 >> bound_mu);
    bound_hz = LockBoundSpacing * 15.0e3 * real'(1 << bound_mu);
    applies = 0;
    if (!spec_jobs) why = "the jobs are not as the specification's bound asks";
    else if (!state[0]) why = "LOCK reads 0";
    else if (!gains_bounded()) why = "the gains are not among those the bound names";
    else if (env.drv.gen_next - gains_gen < 14 * symbol) why = "fewer than 14 symbols since the gain change";
    else if (step_unlock_wait) why = "the offset stepped and no DMRS phase has cleared LOCK yet";
    else applies = 1;
  endfunction

  // KF_P 2, KF_I 6 and KF_L 0, or KF_P 3, KF_I 8 and KF_L up to 3, with
  // LOCK_TH 6 or less
  function bit gains_bounded();
    int kf_p = int'(trk_ctrl_word[11:8]), kf_i = int'(trk_ctrl_word[15:12]);
    int kf_lock = int'(trk_ctrl_word[27:24]), threshold = int'(trk_ctrl_word[31:28]);
    if (threshold > 6) return 0;
    return (kf_p == 2 && kf_i == 6 && kf_lock == 0) || (kf_p == 3 && kf_i == 8 && kf_lock <= 3);
  endfunction

  // Lock threshold in Hz
  function real lock_hz();
    return real'(64'(1) << (lock_th + 8)) * RFL_FS_HZ / 4294967296.0;
  endfunction

  // NCO_FREQ plus TRK_FREQ against the stimulus offset
  task check_freq(string when, real bound_hz = FreqBoundHz);
    bit [31:0] trk, drift, state;
    real got, err;
    bit applies = 1;
    string why;
    if (spec_bound && bound_hz < 1.0e9) begin
      env.apb.read(RegTrkState, state);
      spec_applies(state, applies, bound_hz, why);
      if (applies) spec_checks++;
    end
    env.apb.read(RegTrkFreq, trk);
    env.apb.read(RegTrkDrift, drift);
    got = word_hz(env.nco_freq + trk);
    err = got - true_hz;
    if (rfl_tb_abs(err) > worst_freq_hz) worst_freq_hz = rfl_tb_abs(err);
    if (!applies)
      rfl_log::info($sformatf("%s: NCO_FREQ + TRK_FREQ at %.1f Hz, error %.1f Hz, not held to the specification's bound because %s",
                              when, got, err, why));
    else if (rfl_tb_abs(err) > bound_hz) begin
      freq_errors++;
      rfl_log::error($sformatf("%s: NCO_FREQ + TRK_FREQ at %.1f Hz, stimulus %.1f Hz, error %.1f Hz above %.1f",
                               when, got, true_hz, err, bound_hz));
    end else
      rfl_log::info($sformatf("%s: NCO_FREQ + TRK_FREQ at %.1f Hz, error %.1f Hz, within %.1f, TRK_DRIFT %0d",
                              when, got, err, bound_hz, $signed(drift)));
  endtask

  // Loose limits on the records' residual where the frequency loop runs: the
  // phase the frequency bound makes over one symbol, and a quarter of a
  // sample pair of timing
  function void fit_for_loops(rfl_carrier c);
    real symbol_s = real'(c.fft_size() + c.cp_len(1)) / 30.72e6;
    env.sb.fit_records = 1;
    env.sb.fit_phase_rad = 0.05;
    env.sb.fit_phase_per_symbol = 2.0 * RFL_PI * FreqBoundHz * symbol_s;
    env.sb.fit_time_pairs = 0.25;

    // With the lock gear the beats of a slot are compared only where LOCK
    // read 1 throughout it, which allows the phase of the specification's
    // bound
    if (lock_on)
      env.sb.fit_phase_per_symbol = 2.0 * RFL_PI * LockBoundSpacing * 15.0e3 *
          real'(1 << c.mu) * symbol_s;
  endfunction

  // Leave the beats of slot seq uncompared where LOCK did not read 1 in
  // every symbol, because no bound holds the frequency there
  bit slot_locked = 1;

  function void lock_values(int seq, int l, bit lock);
    if (l == 0) slot_locked = 1;
    if (!lock) slot_locked = 0;
    if (l == 13 && lock_on && !slot_locked && env.plans[seq].job != null &&
        !env.plans[seq].skip_values) begin
      env.plans[seq].skip_values = 1;
      rfl_log::info($sformatf("slot %0d: LOCK read 0 in some symbol, beats not compared for value", seq));
    end
  endfunction

  function void report_fit();
    if (env.sb.fit_records)
      if (env.sb.phase_predicted > 0)
        rfl_log::info($sformatf("records against their prediction: largest phase %.3f rad, ramp %.3f sample pairs",
                                env.sb.fit_phase_seen, env.sb.fit_time_seen));
      else
        rfl_log::info($sformatf("record residual fitted: largest phase %.3f rad, timing %.3f sample pairs",
                                env.sb.fit_phase_seen, env.sb.fit_time_seen));
    if (freq_errors == 0 && worst_freq_hz > 0.0)
      rfl_log::info($sformatf("largest frequency error read back %.1f Hz", worst_freq_hz));
    if (spec_bound) begin
      if (spec_checks == 0 && spec_needed)
        rfl_log::error("the specification's frequency bound applied to no read");
      else if (spec_checks == 0)
        rfl_log::info("the specification's frequency bound applied to no read in this short run");
      else
        rfl_log::info($sformatf("%0d reads held to the specification's bound of %.1f %% of the spacing",
                                spec_checks, 100.0 * LockBoundSpacing));
    end
    if (step_checks > 0)
      rfl_log::info($sformatf("TRK_FREQ steps against the model's CP correlation: %0d checked, largest difference %.2f Hz, at most %.2f of its bound, %0d outside",
                              step_checks, worst_step_hz, worst_step_ratio, step_errors));
    if (lock_on) begin
      rfl_log::info($sformatf("LOCK held to the threshold of %.1f Hz after %0d DMRS windows",
                              lock_hz(), lock_checks));
      if (lock_checks == 0) rfl_log::error("no DMRS window decided LOCK");
    end
  endfunction

  // Print the loop's frequency error in the middle of every symbol of a
  // slot, against the offset in force from step_sym of slot step_seq on.
  // Each TRK_FREQ read is also held to the loop rule applied to the last
  // one: the model forms the CP correlation of the symbol between the two
  // reads from its own samples, where the offset is removed, and adds the
  // residual that the block's TRK_FREQ left in that symbol. TRK_FREQ takes
  // the loop frequency before the symbol end's drift step, so the symbol's
  // own drift increment reaches it one symbol later. The bound is five
  // deviations of the rounding difference.
  int step_seq = -1;
  int step_sym = 0;
  real step_to_hz = 0.0;
  int step_checks = 0;
  int step_errors = 0;
  real worst_step_hz = 0.0;
  real worst_step_ratio = 0.0;
  int last_seq = -1;
  int last_sym = -1;
  bit [31:0] last_trk = 0;
  bit [31:0] last_drift = 0;
  real last_true_hz = 0.0;

  // Whether the step of TRK_FREQ after symbol l of slot seq can hold a DMRS
  // phase or an offset step, which the model does not predict
  function bit step_unpredicted(int seq, int l);
    rfl_job job = env.plans[seq].job;
    int dmrs_count = 0;
    if (job == null || !job.pdsch_sym[l]) return 1;
    for (int d = 0; d < 14; d++) dmrs_count += job.dmrs_sym[d];
    if (dmrs_count > 1 && l >= 11) return 1;
    if (seq == step_seq && l >= step_sym - 1 && l <= step_sym) return 1;
    return 0;
  endfunction

  task check_step(int seq, int l, bit [31:0] trk, bit [31:0] drift);
    int pseq = last_seq, pl = last_sym;
    int shift[14];
    int kf_p = int'(trk_ctrl_word[11:8]) + (last_lock ? int'(trk_ctrl_word[27:24]) : 0);
    real noise, noise_sd, residual, e, expected, seen, diff, bound;
    if (!trk_ctrl_word[0] || pseq < 0) return;
    if (!((pseq == seq && pl == l - 1) || (pseq == seq - 1 && pl == 13 && l == 0))) return;
    if (step_unpredicted(pseq, pl)) return;
    env.slot_shift(pseq, shift);
    noise = env.drv.ref_rx.cp_error_hz(env.plans[pseq].c, env.slot_ref(pseq) +
                                       env.plans[pseq].c.sym_start(pl) + shift[pl], pl,
                                       noise_sd);
    residual = last_true_hz - word_hz(env.nco_freq + last_trk);
    e = residual + noise;
    expected = word_hz(last_trk) + e / real'(1 << kf_p) + word_hz(last_drift);
    seen = word_hz(trk);
    diff = seen - expected;
    // Allow one LSB of the 2^-16 turn angle as well
    bound = (5.0 * noise_sd + RFL_FS_HZ / real'(env.plans[pseq].c.fft_size()) / 65536.0) /
        real'(1 << kf_p);
    step_checks++;
    if (rfl_tb_abs(diff) > worst_step_hz) worst_step_hz = rfl_tb_abs(diff);
    if (rfl_tb_abs(diff) / bound > worst_step_ratio) worst_step_ratio = rfl_tb_abs(diff) / bound;
    if (rfl_tb_abs(diff) > bound) begin
      step_errors++;
      rfl_log::error($sformatf("slot %0d symbol %0d: TRK_FREQ stepped %.1f Hz, the CP correlation of the model (%.1f Hz, %.1f Hz of it residual) gives %.1f, bound %.1f",
                               pseq, pl, seen - word_hz(last_trk), e, residual,
                               expected - word_hz(last_trk), bound));
    end
  endtask

  task trace_slot(int seq, bit check = 0);
    bit [31:0] trk, drift, state = 0;
    real err, bound_hz = FreqBoundHz;
    bit applies = 1, lock;
    string line = "", why;
    for (int l = 0; l < 14; l++) begin
      env.wait_sym(seq, l, 0.5);
      if (seq == step_seq && l == step_sym) begin
        true_hz = step_to_hz;
        step_unlock_wait = lock_on;
        rfl_log::info($sformatf("stimulus offset steps to %.1f Hz in symbol %0d of slot %0d",
                                true_hz, l, seq));
      end
      if (lock_on || (check && spec_bound)) env.apb.read(RegTrkState, state);
      lock = state[0];
      if (step_unlock_wait && !lock) begin
        step_unlock_wait = 0;
        rfl_log::info($sformatf("LOCK clears in symbol %0d of slot %0d after the step", l, seq));
      end
      check_lock(seq, l, lock);
      lock_values(seq, l, lock);
      if (check && spec_bound) spec_applies(state, applies, bound_hz, why);
      env.apb.read(RegTrkFreq, trk);
      env.apb.read(RegTrkDrift, drift);
      check_step(seq, l, trk, drift);
      last_seq = seq;
      last_sym = l;
      last_trk = trk;
      last_drift = drift;
      last_true_hz = true_hz;
      last_lock = lock;
      err = word_hz(env.nco_freq + trk) - true_hz;
      window_note(l, err, drift);
      line = {line, $sformatf(" %.0f", err)};
      line = {line, (check && !applies) ? "*" : ""};
      line = {line, (lock_on && lock) ? "L" : ""};
      if (check && applies && spec_bound) spec_checks++;
      if (check && applies && rfl_tb_abs(err) > worst_freq_hz) worst_freq_hz = rfl_tb_abs(err);
      if (check && applies && rfl_tb_abs(err) > bound_hz) begin
        freq_errors++;
        rfl_log::error($sformatf("slot %0d symbol %0d: NCO_FREQ + TRK_FREQ %.1f Hz from the offset, above %.1f",
                                 seq, l, err, bound_hz));
      end
    end
    rfl_log::info($sformatf("slot %0d frequency error by symbol (Hz%s):%s", seq,
                            lock_on ? ", L where LOCK reads 1" : "", line));

    window_decide(seq);
  endtask

  // The frequency error over a DMRS window and TRK_DRIFT around the DMRS
  // phase decide what it must do to LOCK: set it where both stayed within
  // half their limits, clear it where either stayed beyond twice its limit
  real window_err[2];
  real window_drift[2];

  function void window_note(int l, real err, bit [31:0] drift);
    real drift_abs = rfl_tb_abs(real'($signed(drift)));
    if (l == 2) begin
      window_err = '{1.0e9, 0.0};
      window_drift = '{1.0e9, 0.0};
    end
    if (l >= 2 && l <= 11) begin
      if (rfl_tb_abs(err) < window_err[0]) window_err[0] = rfl_tb_abs(err);
      if (rfl_tb_abs(err) > window_err[1]) window_err[1] = rfl_tb_abs(err);
    end
    if (l >= 11) begin
      if (drift_abs < window_drift[0]) window_drift[0] = drift_abs;
      if (drift_abs > window_drift[1]) window_drift[1] = drift_abs;
    end
  endfunction

  function void window_decide(int seq);
    rfl_job job = env.plans[seq].job;
    real drift_limit = real'(64'(1) << (lock_th + 3));
    lock_expect = -1;
    if (!lock_on || job == null || job.dmrs_sym != 14'h0804 || seq == step_seq) return;
    if (window_err[1] < 0.5 * lock_hz() && window_drift[1] < 0.5 * drift_limit) lock_expect = 1;
    else if (window_err[0] > 2.0 * lock_hz() || window_drift[0] > 2.0 * drift_limit) lock_expect = 0;
    lock_expect_seq = seq;
  endfunction

  // With the lock gear, hold the frequency read in symbol l of slot seq to
  // the bound where it applies and follow LOCK, for tests that poll the
  // symbols on their own
  task lock_read(int seq, int l, bit lock);
    bit [31:0] trk, drift;
    real err, bound_hz;
    bit applies;
    string why;
    if (!lock_on) return;
    env.apb.read(RegTrkFreq, trk);
    env.apb.read(RegTrkDrift, drift);
    err = word_hz(env.nco_freq + trk) - true_hz;
    check_lock(seq, l, lock);
    lock_values(seq, l, lock);
    spec_applies({31'b0, lock}, applies, bound_hz, why);
    window_note(l, err, drift);
    if (applies) begin
      spec_checks++;
      if (rfl_tb_abs(err) > worst_freq_hz) worst_freq_hz = rfl_tb_abs(err);
      if (rfl_tb_abs(err) > bound_hz) begin
        freq_errors++;
        rfl_log::error($sformatf("slot %0d symbol %0d: NCO_FREQ + TRK_FREQ %.1f Hz from the offset with LOCK set, above %.1f",
                                 seq, l, err, bound_hz));
      end
    end
    if (l == 13) window_decide(seq);
  endtask

  // LOCK in symbol 1 of the slot after a DMRS window that decides it
  function void check_lock(int seq, int l, bit lock);
    if (lock_expect < 0 || seq != lock_expect_seq + 1 || l != 1) return;
    lock_checks++;
    if (lock != lock_expect[0])
      rfl_log::error($sformatf("slot %0d: LOCK reads %0d after the DMRS window of slot %0d, expected %0d for a frequency error of %.1f to %.1f Hz and TRK_DRIFT of %.0f to %.0f in magnitude",
                               seq, lock, lock_expect_seq, lock_expect, window_err[0], window_err[1],
                               window_drift[0], window_drift[1]));
    lock_expect = -1;
  endfunction

  task read_state(output bit hold, output bit lost, output bit unlock, output int slips);
    bit [31:0] value;
    env.apb.read(RegTrkState, value);
    if ((value & 32'h0000_FFF0) != 0)
      rfl_log::error($sformatf("TRK_STATE 0x%08h has unlisted bits set", value));
    state_lock = value[0];
    hold = value[1];
    lost = value[2];
    unlock = value[3];
    slips = int'(value[31:16]);
  endtask

  task read_time(output int time_value);
    bit [31:0] value;
    env.apb.read(RegTrkTime, value);
    time_value = int'($signed(value));
  endtask

  // Tracking registers at the last read that counted slips
  int count_issued = 0;
  int count_pending = 0;
  int count_time = 0;
  bit [31:0] count_tdrift = 0;

  // Slips taken since the last read are those that tracking issued less the
  // growth of the pending count. A jump of TRK_TIME cannot count them,
  // because a timing measurement with a small KT_P moves it by up to a
  // sample pair too. Their direction is the pending count's where one was
  // seen. Otherwise it is the sign of TRK_TIME against its value without a
  // slip: the last read plus the TRK_TDRIFT step, plus the move of a timing
  // measurement where TRK_TDRIFT changed, which is its change times
  // 2^(KT_I - KT_P).
  function int slips_taken(int issued, int pending, int time_value, bit [31:0] tdrift);
    int taken = int'(16'(issued - count_issued)) -
        (((pending < 0) ? -pending : pending) - ((count_pending < 0) ? -count_pending : count_pending));
    if (pending < 0 || (pending == 0 && count_pending < 0)) taken = -taken;
    else if (pending == 0 && count_pending == 0 && taken != 0) begin
      real unslipped = real'(count_time) + real'($signed(count_tdrift)) / 256.0 +
          real'($signed(tdrift - count_tdrift)) / 256.0 *
          real'(1 << trk_ctrl_word[23:20]) / real'(1 << trk_ctrl_word[19:16]);
      if (real'(time_value) < unslipped) taken = -taken;
    end
    count_issued = issued;
    count_pending = pending;
    count_time = time_value;
    count_tdrift = tdrift;
    return taken;
  endfunction

  // Ramp in sample pairs that the block's output must show against the
  // model's on symbol l of a slot equalized on DMRS symbol d. The block
  // turns by the difference of the two window timings, the slips between
  // the CP ends plus the TRK_TDRIFT added at each symbol end between them.
  // The model turns by the slips less the signal's delay difference, so
  // the slips cancel. TRK_TDRIFT is read once per symbol, and where the
  // next read differs either value may have been added at that symbol end,
  // so the ramp takes the middle and spread half the difference.
  static function void window_ramp(int l, int d, bit [31:0] tdrift[14], real delay[14],
                                   output real ramp, output real spread);
    int lo = (l < d) ? l : d, hi = (l < d) ? d : l;
    real sum = 0.0;
    spread = 0.0;
    for (int m = lo; m < hi; m++) begin
      real a = real'($signed(tdrift[m])), b = real'($signed(tdrift[m + 1]));
      sum += 0.5 * (a + b) / 65536.0;
      spread += 0.5 * rfl_tb_abs(b - a) / 65536.0;
    end
    ramp = ((l > d) ? -sum : sum) - (delay[l] - delay[d]);
  endfunction
endclass

// A 3.5 GHz carrier with the loops off: every symbol turns by the carrier
// phase of its useful part, and firmware slips move the grid in mid-slot
class rfl_test_trk_carrier extends rfl_test_trk;
  int mu;

  function new(rfl_env env, string name, int mu);
    super.new(env, name);
    this.mu = mu;
  endfunction

  virtual task run();
    rfl_carrier c = trk_carrier(mu, (mu == 0) ? 52 : 24, 3.5e9);
    rfl_slot_plan p[$];
    int t;
    int last = (mu == 0) ? 2 : 3;
    env.watchdog.limit = 64'(last + 3) * 64'(c.slot_len()) * 15;
    rfl_log::info($sformatf("carrier 3.5 GHz, CARRIER_PHASE 0x%08h, %0d kHz", c.carrier_phase,
                            (mu == 0) ? 15 : 30));
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= last; s++) begin
      p.push_back(env.add_plan(c));
      void'(plain_job(p[s], (s < last) ? 14'h0004 : 14'h0804, 6));
    end
    env.bring_up(c);

    // LATE in symbol 5 of the slot before the last, so symbols 6 on differ
    // from their DMRS
    env.wait_sym(last - 1, 5, 0.5);
    env.apb.write(REG_SLIP, 32'h1);
    env.note_slip(last - 1, 6, 1);
    env.wait_sym(last - 1, 7, 0.5);
    read_time(t);
    if (t != 256) rfl_log::error($sformatf("TRK_TIME %0d after a LATE slip, expected 256", t));

    // Two EARLY in symbol 8 of the last slot, taken one per symbol
    env.wait_sym(last, 8, 0.5);
    env.apb.write(REG_SLIP, 32'h2);
    env.apb.write(REG_SLIP, 32'h2);
    env.note_slip(last, 9, -1);
    env.note_slip(last, 10, -1);
    env.wait_sym(last, 11, 0.5);
    read_time(t);
    if (t != -256) rfl_log::error($sformatf("TRK_TIME %0d after three slips, expected -256", t));
    else rfl_log::info("TRK_TIME follows the firmware slips");
    env.drain();
    for (int s = 1; s <= last; s++) expect_code(p[s], ST_DONE);
    env.finish();
  endtask
endclass

// The window at both ends of its range on a 3.5 GHz carrier with the loops
// off: WINDOW 0 in slots 1 and 2, WINDOW 64 from slot 3, a firmware slip at
// each, every beat against the same bounds
class rfl_test_trk_window extends rfl_test_trk;
  int mu;

  function new(rfl_env env, string name, int mu);
    super.new(env, name);
    this.mu = mu;
  endfunction

  virtual task run();
    int nrb = (mu == 0) ? 52 : 24;
    rfl_carrier c0 = carrier(mu, nrb, 3, 0);
    rfl_carrier c64 = carrier(mu, nrb, 3, 64);
    rfl_slot_plan p[$];
    c0.carrier_phase = carrier_phase_word(3.5e9);
    c64.carrier_phase = c0.carrier_phase;
    env.watchdog.limit = 64'd8 * 64'(c0.slot_len()) * 15;
    p.push_back(env.add_plan(c0));
    for (int s = 1; s <= 4; s++) begin
      p.push_back(env.add_plan((s <= 2) ? c0 : c64));
      void'(plain_job(p[s], 14'h0804, 6));

      // Keep the channel inside the 8 samples of CP that WINDOW 64 leaves at
      // 30 kHz, so the window change alone moves no beat
      p[s].ch.max_delay_samples = 4.0;
    end
    env.bring_up(c0);
    rfl_log::info($sformatf("WINDOW 0 then 64, %0d kHz, %0d RB, CARRIER_PHASE 0x%08h",
                            (mu == 0) ? 15 : 30, nrb, c0.carrier_phase));

    // LATE in symbol 6 of slot 1 at WINDOW 0
    env.wait_sym(1, 6, 0.5);
    env.apb.write(REG_SLIP, 32'h1);
    env.note_slip(1, 7, 1);

    // WINDOW 64 committed in slot 2, active from slot 3
    env.wait_slot(2, 0.5);
    env.apb.write(REG_WINDOW, c64.window_word());
    env.apb.write(REG_CTRL, 32'h2);
    env.apb.read_check(REG_WINDOW_ACT, c0.window_word(), '1, "WINDOW_ACT before the boundary");
    env.wait_slot(3, 0.5);
    env.apb.read_check(REG_WINDOW_ACT, c64.window_word(), '1, "WINDOW_ACT after the boundary");

    // EARLY in symbol 4 of slot 4 at WINDOW 64
    env.wait_sym(4, 4, 0.5);
    env.apb.write(REG_SLIP, 32'h2);
    env.note_slip(4, 5, -1);
    env.drain();
    for (int s = 1; s <= 4; s++) expect_code(p[s], ST_DONE);
    env.finish();
  endtask
endclass

// TIMING_UNLOCK from firmware slips beyond TRK_TLIMIT, then the timing loop
// takes the grid back one slip per symbol
class rfl_test_trk_unlock extends rfl_test_trk;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = trk_carrier(1, 24);
    rfl_slot_plan p[$];
    bit hold, lost, unlock;
    int slips, slips0, t;
    bit [31:0] value;
    env.watchdog.limit = 64'd7 * 64'(c.slot_len()) * 15;
    env.allowed_events[EV_TIMING_UNLOCK] = 1;
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= 4; s++) begin
      p.push_back(env.add_plan(c));
      if (s != 3) void'(plain_job(p[s], 14'h0804));
    end
    env.bring_up(c);
    env.apb.write(RegTrkTlimit, 32'd128);
    env.apb.read_check(RegTrkTlimit, 32'd128, '1, "TRK_TLIMIT");

    // One LATE slip puts TRK_TIME at one sample pair, beyond half a pair
    env.wait_sym(1, 4, 0.5);
    read_state(hold, lost, unlock, slips0);
    if (unlock) rfl_log::error("TRK_STATE.UNLOCK set before any slip");
    env.apb.write(REG_SLIP, 32'h1);
    env.note_slip(1, 5, 1);
    env.wait_sym(1, 6, 0.5);
    read_time(t);
    read_state(hold, lost, unlock, slips);
    if (t != 256 || !unlock)
      rfl_log::error($sformatf("after a LATE slip TRK_TIME %0d and UNLOCK %0d, expected 256 and 1", t,
                               unlock));
    env.wait_sym(1, 7, 0.5);
    if (!env.fw.seen_events[EV_TIMING_UNLOCK]) rfl_log::error("TIMING_UNLOCK not raised");
    else rfl_log::info("TIMING_UNLOCK raised and serviced through irq");

    // An EARLY slip brings it back, and UNLOCK clears
    env.wait_sym(2, 3, 0.5);
    env.apb.write(REG_SLIP, 32'h2);
    env.note_slip(2, 4, -1);
    env.wait_sym(2, 5, 0.5);
    read_time(t);
    read_state(hold, lost, unlock, slips);
    if (t != 0 || unlock)
      rfl_log::error($sformatf("after an EARLY slip TRK_TIME %0d and UNLOCK %0d, expected 0 and 0", t,
                               unlock));
    if (slips != slips0) rfl_log::error("firmware slips counted as tracking slips in TRK_STATE");

    // In slot 3, without jobs, two LATE slips with TIME_EN: the loop slips
    // back one per symbol once the pending count is empty
    env.wait_slot(3, 0.02);
    env.apb.write(RegTrkTlimit, 32'd1024);
    set_loops(0, 1, 0);
    env.wait_sym(3, 2, 0.5);
    env.apb.write(REG_SLIP, 32'h1);
    env.apb.write(REG_SLIP, 32'h1);
    for (int l = 3; l < 14; l++) begin
      env.wait_sym(3, l, 0.5);
      read_time(t);
      env.apb.read(REG_SLIP, value);
      read_state(hold, lost, unlock, slips);
      rfl_log::info($sformatf("slot 3 symbol %0d: TRK_TIME %0d, SLIP pending %0d, tracking slips %0d",
                              l, t, $signed(value[3:0]), slips - slips0));
      if (t > 512 || t < -256)
        rfl_log::error($sformatf("TRK_TIME %0d moved more than one sample pair per symbol", t));
    end
    read_time(t);
    if (slips - slips0 != 2 || t != 0)
      rfl_log::error($sformatf("tracking slips %0d and TRK_TIME %0d at the end of slot 3, expected 2 and 0",
                               slips - slips0, t));
    set_loops(0, 0, 0);
    env.drain();
    for (int s = 1; s <= 4; s++) if (s != 3) expect_code(p[s], ST_DONE);
    env.finish();
  endtask
endclass

// Slots without references: hold-over, then TRACK_LOST at TRK_HOLD + 1 slot
// starts, and a reference clears it
class rfl_test_trk_hold extends rfl_test_trk;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = trk_carrier(1, 24);
    rfl_slot_plan p[$];
    bit hold, lost, unlock;
    int slips;
    bit [31:0] freq_a, freq_b, drift_a, drift_b;
    longint gen_a, gen_b;
    real symbols, steps;
    env.watchdog.limit = 64'd10 * 64'(c.slot_len()) * 15;
    env.allowed_events[EV_TRACK_LOST] = 1;
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= 7; s++) begin
      p.push_back(env.add_plan(c));
      if (s <= 2 || s == 6) void'(plain_job(p[s], 14'h0804));
      if (s == 1) p[s].skip_values = 1;
    end
    // With the lock gear NCO_FREQ starts on the offset, so that TRK_DRIFT
    // stays within the lock's drift condition and LOCK is set before the
    // hold-over
    if (lock_on) set_offset(2200.0, 2200.0);
    else set_offset(2200.0, 2000.0);
    foreach (p[s]) p[s].ch.cfo_hz = true_hz;
    env.bring_up(c);
    env.apb.write(RegTrkHold, 32'd2);
    env.apb.read_check(RegTrkHold, 32'd2, '1, "TRK_HOLD");
    if (lock_on) set_loops(1, 0, 1, 3, 8);
    else set_loops(1, 0, 1, 2, 6);
    fit_for_loops(c);

    // The last reference is in slot 2, so slot starts 3 to 5 count 1 to 3.
    // With the lock gear the DMRS window of slot 2 decides LOCK, which holds
    // through slot 3, and the slot start that makes HOLD read 1 clears it.
    if (lock_on) begin
      trace_slot(1, 1);
      trace_slot(2, 1);
    end
    env.wait_slot(2, 0.9);
    check_freq("slot 2");
    spec_jobs = 0;
    for (int s = 3; s <= 5; s++) begin
      env.wait_slot(s, 0.5);
      read_state(hold, lost, unlock, slips);
      rfl_log::info($sformatf("slot %0d: HOLD %0d LOST %0d LOCK %0d, TRACK_LOST seen %0d", s, hold,
                              lost, state_lock, env.fw.seen_events[EV_TRACK_LOST]));
      if (lock_on && (s >= 4 || lock_expect >= 0)) begin
        lock_checks++;
        if (state_lock != ((s < 4) ? lock_expect[0] : 1'b0))
          rfl_log::error($sformatf("slot %0d: LOCK %0d with HOLD %0d, expected %0d", s, state_lock,
                                   hold, (s < 4) ? lock_expect : 0));
      end
      if (hold != (s >= 4)) rfl_log::error($sformatf("slot %0d: HOLD %0d, expected %0d", s, hold, s >= 4));
      if (lost != (s >= 5)) rfl_log::error($sformatf("slot %0d: LOST %0d, expected %0d", s, lost, s >= 5));
      if (env.fw.seen_events[EV_TRACK_LOST] != (s >= 5))
        rfl_log::error($sformatf("slot %0d: TRACK_LOST event seen %0d, expected %0d", s,
                                 env.fw.seen_events[EV_TRACK_LOST], s >= 5));
    end

    // During hold-over the frequency moves by exactly the drift per symbol
    env.wait_slot(5, 0.55);
    gen_a = env.drv.gen_next;
    env.apb.read(RegTrkFreq, freq_a);
    env.apb.read(RegTrkDrift, drift_a);
    env.wait_slot(5, 0.95);
    env.apb.read(RegTrkDrift, drift_b);
    env.apb.read(RegTrkFreq, freq_b);
    gen_b = env.drv.gen_next;
    symbols = real'(gen_b - gen_a) / real'(c.fft_size() + c.cp_len(1));
    steps = (drift_a == 0) ? 0.0 : real'($signed(freq_b - freq_a)) / real'($signed(drift_a));
    rfl_log::info($sformatf("hold-over: TRK_DRIFT %0d, TRK_FREQ moved %0d over %.2f symbols",
                            $signed(drift_a), $signed(freq_b - freq_a), symbols));
    if (drift_a != drift_b) rfl_log::error("TRK_DRIFT changed during hold-over");
    if (drift_a == 0 && freq_a != freq_b) rfl_log::error("TRK_FREQ moved with TRK_DRIFT zero");
    if (drift_a != 0 && (steps < symbols - 1.5 || steps > symbols + 1.5 ||
                         $signed(freq_b - freq_a) % $signed(drift_a) != 0))
      rfl_log::error($sformatf("TRK_FREQ moved %.2f drift steps over %.2f symbols", steps, symbols));
    if (env.fw.event_count[EV_TRACK_LOST] != 1)
      rfl_log::error($sformatf("TRACK_LOST raised %0d times", env.fw.event_count[EV_TRACK_LOST]));

    // The job of slot 6 brings a reference back, and its DMRS phase sets
    // LOCK again if the frequency held within half the lock threshold
    env.wait_slot(6, 0.6);
    read_state(hold, lost, unlock, slips);
    if (hold || lost) rfl_log::error($sformatf("after a reference HOLD %0d LOST %0d", hold, lost));
    else rfl_log::info("HOLD and LOST clear after the reference of slot 6");
    if (lock_on) begin
      bit [31:0] trk;
      real err;
      env.apb.read(RegTrkFreq, trk);
      err = word_hz(env.nco_freq + trk) - true_hz;
      env.wait_slot(7, 0.1);
      read_state(hold, lost, unlock, slips);
      rfl_log::info($sformatf("slot 7: LOCK %0d after the DMRS window of slot 6 at %.1f Hz",
                              state_lock, err));
      if (rfl_tb_abs(err) < 0.5 * lock_hz()) begin
        lock_checks++;
        if (!state_lock) rfl_log::error("LOCK reads 0 after a DMRS window within half the threshold");
      end
    end
    env.drain();
    for (int s = 1; s <= 2; s++) expect_code(p[s], ST_DONE);
    expect_code(p[6], ST_DONE);
    expect_event(EV_TRACK_LOST);
    report_fit();
    env.finish();
  endtask
endclass

// Frequency loop on a 3.5 GHz carrier: pull-in of an offset that search left,
// a step in mid-slot, or independent channels in consecutive slots
class rfl_test_trk_freq extends rfl_test_trk;
  int mode;

  function new(rfl_env env, string name, int mode);
    super.new(env, name);
    this.mode = mode;
  endfunction

  virtual task run();
    rfl_carrier c;
    rfl_slot_plan p[$];
    int slots, first_check, step_slot = -1;
    real step_hz = 0.0;

    // +EVERY_SYMBOL holds the frequency to its bound in every symbol of the
    // checked slots, not only at their ends
    bit every_symbol = $test$plusargs("EVERY_SYMBOL");
    spec_bound = mode != 1 || lock_on;
    case (mode)
      0: begin
        // 2 kHz left by search
        c = trk_carrier(1, 24, 3.5e9);
        slots = 5;
        first_check = 4;
        set_offset(-5300.0, -3300.0);
      end
      1: begin
        // A 1 kHz step in symbol 6 of slot 2
        c = trk_carrier(1, 24, 3.5e9);
        slots = 5;
        first_check = 1;
        step_slot = 2;
        step_hz = 1000.0;
        set_offset(6100.0, 6100.0);
      end
      default: begin
        // A new channel and job every slot, one or two DMRS symbols
        c = trk_carrier(1, 24, 3.5e9);
        slots = 6;
        first_check = 1;
        set_offset(-700.0, -700.0);
      end
    endcase
    // +SLOTS runs more slots, for the lock gear's slower pull-in
    void'($value$plusargs("SLOTS=%d", slots));
    env.watchdog.limit = 64'(slots + 3) * 64'(c.slot_len()) * 15;
    p.push_back(env.add_plan(c));
    p[0].ch.cfo_hz = true_hz;
    for (int s = 1; s <= slots; s++) begin
      bit [13:0] dmrs = (mode == 2 && s % 2 == 1) ? 14'h0004 : 14'h0804;
      p.push_back(env.add_plan(c));
      void'(plain_job(p[s], dmrs));
      p[s].ch.cfo_hz = (step_slot >= 0 && s > step_slot) ? true_hz + step_hz : true_hz;
      if (s < first_check) p[s].skip_values = 1;
      if (step_slot >= 0 && s >= step_slot && s <= step_slot + 1) p[s].skip_values = 1;
    end
    if (step_slot >= 0) begin
      p[step_slot].ch.cfo_step_at = c.sym_start(6) + 100;
      p[step_slot].ch.cfo_step_hz = true_hz + step_hz;
      step_seq = step_slot;
      step_sym = 6;
      step_to_hz = true_hz + step_hz;
    end
    env.bring_up(c);

    // Acquisition gains where the loop must pull in, the tracking gains of
    // the unit's own tests otherwise. With the lock gear every mode runs the
    // recommended settings throughout.
    if (mode == 2 || lock_on) set_loops(1, 0, 1, 3, 8);
    else set_loops(1, 0, 1, 2, 6);
    fit_for_loops(c);
    if (step_slot >= 0) begin
      while (!p[step_slot].generated) env.wait_cycles(1024);
      env.drv.ref_rx.nco_step_at = p[step_slot].gen_first + p[step_slot].ch.cfo_step_at -
          env.epoch_gen0;
      env.drv.ref_rx.nco_step_freq = nco_word(true_hz + step_hz);
    end

    for (int s = 1; s <= slots; s++) begin
      if (mode == 0 && s == first_check && !lock_on) set_loops(1, 0, 1, 3, 8);
      trace_slot(s, lock_on || (every_symbol && s >= first_check &&
                                (step_slot < 0 || s < step_slot || s > step_slot + 1)));
      env.wait_slot(s, 0.9);
      if (lock_on) check_freq($sformatf("slot %0d", s));
      else if (s >= first_check && (step_slot < 0 || s < step_slot || s > step_slot + 1))
        check_freq($sformatf("slot %0d", s));
      else check_freq($sformatf("slot %0d, settling", s), 1.0e9);
    end
    if (lock_on && step_slot >= 0 && step_unlock_wait)
      rfl_log::error("LOCK never read 0 after the step of the offset");
    env.drain();
    for (int s = 1; s <= slots; s++) expect_code(p[s], ST_DONE);
    report_fit();
    env.finish();
  endtask
endclass

// Sample-clock drift exaggerated to a slip every few symbols: the timing
// loop slips the grid in many slots, the window stays in the ISI-free part
class rfl_test_trk_drift extends rfl_test_trk;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = trk_carrier(1, 24, 3.5e9);
    rfl_slot_plan p[$];
    real ppm = 100.0, delay = 0.0, delay_slot[$];
    int grid_error = 0;
    int model_slips = 0, model_base, slips0, slips, last_slips, t;
    bit hold, lost, unlock;
    bit [31:0] slot_time, tdrift, gap_tdrift = 0;
    longint nominal;
    int slots = 6, gap = 0;

    // +GAP leaves that many slots from slot 4 on without a job, so the
    // timing holds its drift and slips on without references
    void'($value$plusargs("GAP=%d", gap));
    slots += gap;
    env.watchdog.limit = 64'(slots + 3) * 64'(c.slot_len()) * 15;
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= slots; s++) begin
      p.push_back(env.add_plan(c));
      if (s < 4 || s >= 4 + gap) void'(plain_job(p[s], 14'h0804));
      if (s <= 3) p[s].skip_values = 1;

      // One path, so the timing the loop follows is the drift's delay alone
      p[s].ch.ntaps = 1;
      p[s].ch.max_delay_samples = 0.0;
    end

    // The signal starts 8 samples late, so the fractional-delay filter of
    // the transmitter is never cut at its start, and the grid starts there,
    // or +GRID_ERROR samples later. +DRIFT_PPM changes the drift and +DELAY
    // the starting delay.
    delay = 8.0;
    void'($value$plusargs("DRIFT_PPM=%f", ppm));
    void'($value$plusargs("GRID_ERROR=%d", grid_error));
    void'($value$plusargs("DELAY=%f", delay));
    env.tx.drift_delay = delay;
    env.grid_offset = 8 + grid_error;
    model_base = int'($floor(delay + 0.5));

    // The ideal receiver follows the drift with its own slips, at the
    // symbols where the rounded delay steps
    for (int s = 0; s <= slots; s++) begin
      p[s].ch.drift_ppm = (s == 0) ? 0.0 : ppm;
      delay_slot.push_back(delay);
      for (int l = 0; l < 14; l++) begin
        int want = int'($floor(delay + 0.5));
        p[s].air_delay[l] = delay;
        while (model_slips < want) begin
          env.note_slip(s, l, 1);
          model_slips++;
        end
        while (model_slips > want) begin
          env.note_slip(s, l, -1);
          model_slips--;
        end
        delay += p[s].ch.drift_ppm * 1.0e-6 * real'(c.cp_len(l) + c.fft_size());
      end
    end
    rfl_log::info($sformatf("drift %.0f ppm: %.2f samples over %0d slots, %0d slips for the model",
                            ppm, delay - delay_slot[0], slots, model_slips - model_base));
    env.bring_up(c);
    set_loops(1, 1, 1, 3, 8, 1, 4);
    fit_for_loops(c);
    env.sb.fit_time_pairs = 0.5;
    read_state(hold, lost, unlock, slips0);
    last_slips = slips0;

    // Poll early in every symbol: at most one tracking slip per symbol end
    for (int s = 1; s <= slots; s++) begin
      for (int l = 0; l < 14; l++) begin
        env.wait_sym(s, l, 0.125);
        read_state(hold, lost, unlock, slips);
        lock_read(s, l, state_lock);
        if (16'(slips - last_slips) > 1)
          rfl_log::error($sformatf("slot %0d symbol %0d: %0d tracking slips since the last symbol",
                                   s, l, 16'(slips - last_slips)));
        last_slips = slips;
      end

      // The grid against the signal at the slot start: in the ISI-free part
      // of the CP and within a sample pair of the drift's delay
      env.apb.read(REG_SLOT_TIME, slot_time);
      nominal = env.sample_time_of(env.plans[s].gen_first);
      read_time(t);
      env.apb.read(RegTrkTdrift, tdrift);
      begin
        real error = real'(longint'(slot_time) - nominal) - delay_slot[s];
        rfl_log::info($sformatf("slot %0d start: grid %0d samples late, signal %.2f; at its end TRK_TIME %0d, TRK_TDRIFT %0d, tracking slips %0d",
                                s, longint'(slot_time) - nominal, delay_slot[s], t,
                                $signed(tdrift), 16'(slips - slips0)));
        if (error > 1.0 || error < -1.0)
          rfl_log::error($sformatf("slot %0d: grid %.2f samples from the signal", s, error));
        if (c.win - error > c.cp_len(1) - 8.0 - 8.0 || c.win - error < 0.0)
          rfl_log::error($sformatf("slot %0d: window outside the ISI-free part", s));
      end

      // On hold-over the drift stays, and HOLD is set from the second slot
      // start without a reference
      read_state(hold, lost, unlock, slips);
      if (gap > 0 && s >= 4 && s < 4 + gap) begin
        if (s > 4 && tdrift != gap_tdrift)
          rfl_log::error($sformatf("slot %0d: TRK_TDRIFT moved from %0d to %0d without a reference", s,
                                   $signed(gap_tdrift), $signed(tdrift)));
        if (hold != (s >= 5))
          rfl_log::error($sformatf("slot %0d: TRK_STATE.HOLD %0d on hold-over", s, hold));
      end
      gap_tdrift = tdrift;
    end
    model_slips = (model_slips < model_base) ? model_base - model_slips : model_slips - model_base;
    if (16'(slips - slips0) < model_slips - 2)
      rfl_log::error($sformatf("%0d tracking slips for %.2f samples of drift", 16'(slips - slips0),
                               delay - delay_slot[0]));
    env.drain();
    for (int s = 1; s <= slots; s++) if (s < 4 || s >= 4 + gap) expect_code(p[s], ST_DONE);
    report_fit();
    env.finish();
  endtask
endclass

// NCO continuity across an NCO_FREQ write in mid-slot, then a soft reset
// that clears the loops and takes TRK_FREQ out of the NCO increment
class rfl_test_trk_nco extends rfl_test_trk;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = trk_carrier(1, 24, 3.5e9);
    rfl_slot_plan p[$];
    bit [31:0] value, trk_before;
    bit [11:0] results[5] = '{RegTrkFreq, RegTrkDrift, RegTrkTime, RegTrkTdrift, RegTrkState};
    int polls;
    real new_hz = 1500.0, pull_hz = 2000.0;
    env.watchdog.limit = 64'd14 * 64'(c.slot_len()) * 15;
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= 10; s++) begin
      p.push_back(env.add_plan(c));
      if (s <= 5 || s >= 9) void'(plain_job(p[s], 14'h0004, 6));
      if (s == 4 || s == 5) p[s].skip_values = 1;
    end
    set_offset(300.0, 300.0);
    p[0].ch.cfo_hz = true_hz;
    p[1].ch.cfo_hz = true_hz;
    p[2].ch.cfo_hz = true_hz;
    p[2].ch.cfo_step_at = c.sym_start(5) + 500;
    p[2].ch.cfo_step_hz = new_hz;
    p[3].ch.cfo_hz = new_hz;
    for (int s = 4; s <= 10; s++) p[s].ch.cfo_hz = pull_hz;
    env.bring_up(c);

    // The offset and NCO_FREQ change together in symbol 5 of slot 2, after
    // the DMRS, so only a continuous NCO phase keeps the later symbols on it
    while (!p[2].generated) env.wait_cycles(1024);
    env.drv.ref_rx.nco_step_at = p[2].gen_first + p[2].ch.cfo_step_at - env.epoch_gen0;
    env.drv.ref_rx.nco_step_freq = nco_word(new_hz);
    env.wait_gen(p[2].gen_first + p[2].ch.cfo_step_at - 2);
    env.nco_freq = nco_word(new_hz);
    env.apb.write(REG_NCO_FREQ, env.nco_freq);
    true_hz = new_hz;
    rfl_log::info($sformatf("NCO_FREQ 0x%08h written with the offset step in slot 2", env.nco_freq));
    env.wait_slot(3, 0.3);
    env.apb.read_check(REG_NCO_FREQ, nco_word(new_hz), '1, "NCO_FREQ");

    // The offset moves 500 Hz away from NCO_FREQ in slot 4, and the loop
    // pulls TRK_FREQ over to it in slots 4 and 5
    env.wait_slot(4, 0.0);
    true_hz = pull_hz;
    set_loops(1, 0, 1, 2, 6);
    fit_for_loops(c);
    env.wait_slot(7, 0.1);
    env.fw.drain_status();
    for (int s = 1; s <= 5; s++) expect_code(p[s], ST_DONE);
    env.apb.read(RegTrkFreq, trk_before);
    rfl_log::info($sformatf("TRK_FREQ %0d (%.1f Hz) before the soft reset", $signed(trk_before),
                            word_hz(trk_before)));
    if (word_hz(trk_before) < 250.0)
      rfl_log::error($sformatf("TRK_FREQ at %.1f Hz did not pull toward the 500 Hz left by NCO_FREQ",
                               word_hz(trk_before)));

    // A soft reset clears the results and keeps TRK_CTRL
    env.soft_reset_start();
    env.soft_reset_wait(polls);
    foreach (results[i]) begin
      env.apb.read(results[i], value);
      if (value != 0)
        rfl_log::error($sformatf("tracking register 0x%03h reads 0x%08h after the soft reset",
                                 results[i], value));
    end
    env.apb.read_check(RegTrkCtrl, trk_ctrl_word, '1, "TRK_CTRL kept by the soft reset");
    rfl_log::info("tracking results clear after the soft reset, TRK_CTRL kept");

    // With the loops off and NCO_FREQ on the offset, the jobs of slots 9 and
    // 10 come out right only if the NCO increment lost the old TRK_FREQ
    set_loops(0, 0, 0);
    env.sb.fit_records = 0;
    env.ideal_nco_offset = 0;
    env.nco_freq = nco_word(pull_hz);
    env.apb.write(REG_NCO_FREQ, env.nco_freq);
    env.new_epoch();
    env.start_grid(8);
    env.drain();
    for (int s = 9; s <= 10; s++) expect_code(p[s], ST_DONE);
    env.finish();
  endtask
endclass

// The frequency loop across a numerology change at a subframe boundary under
// continuous jobs: TRK_FREQ stays on the offset
class rfl_test_trk_numerology extends rfl_test_trk;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c30 = trk_carrier(1, 24, 3.5e9);
    rfl_carrier c15 = trk_carrier(0, 24, 3.5e9);
    rfl_slot_plan p[$];
    bit [31:0] trk, drift;
    string line;
    env.watchdog.limit = 64'd5 * 64'(c30.slot_len()) * 15 + 64'd3 * 64'(c15.slot_len()) * 15;
    p.push_back(env.add_plan(c30));
    for (int s = 1; s <= 5; s++) begin
      p.push_back(env.add_plan((s <= 3) ? c30 : c15));
      if (s == 4) continue;
      void'(plain_job(p[s], 14'h0804));
      if (s == 1) p[s].skip_values = 1;
      if (s == 5) begin
        p[s].push_seq = 4;
        p[s].push_frac = 0.3;
      end
    end
    set_offset(-2600.0, -2300.0);
    foreach (p[s]) p[s].ch.cfo_hz = true_hz;

    // The input comes close to full scale, so the model saturates where the
    // block derotates, at NCO_FREQ plus the TRK_FREQ read in every symbol
    env.clip_at_block = 1;
    spec_bound = 1;
    env.bring_up(c30);
    set_loops(1, 0, 1, 2, 6);
    fit_for_loops(c30);

    for (int s = 0; s <= 5; s++) begin
      rfl_carrier c = env.plans[s].c;
      line = "";
      if (s == 2) begin
        env.wait_slot(2, 0.0);
        set_loops(1, 0, 1, 3, 8);
      end
      for (int l = 0; l < 14; l++) begin
        env.wait_sym(s, l, 0.5);
        env.apb.read(RegTrkFreq, trk);
        env.apb.read(RegTrkDrift, drift);
        env.drv.ref_rx.block_nco(env.slot_ref(s) + c.sym_start(l), trk);
        check_step(s, l, trk, drift);
        last_seq = s;
        last_sym = l;
        last_trk = trk;
        last_drift = drift;
        last_true_hz = true_hz;
        line = {line, $sformatf(" %.0f", word_hz(env.nco_freq + trk) - true_hz)};

        // MU 0 committed in slot 3, active from slot 4, a subframe boundary
        if (s == 3 && l == 5) begin
          env.wait_slot(3, 0.4);
          check_freq("slot 3 at 30 kHz");
          env.apb.write(REG_CARRIER, c15.carrier_word());
          env.apb.write(REG_CTRL, 32'h2);
        end
        // Slot 4 holds no job, so the specification's bound does not
        // apply from there on
        if (s == 4 && l == 6) begin
          spec_jobs = 0;
          bound_mu = 0;
          env.wait_slot(4, 0.5);
          env.apb.read_check(REG_CARRIER_ACT, c15.carrier_word(), '1, "CARRIER_ACT after the change");
          check_freq("slot 4, first at 15 kHz");
        end
        if (s == 5 && l == 12) begin
          env.wait_slot(5, 0.9);
          check_freq("slot 5 at 15 kHz");
        end
      end
      rfl_log::info($sformatf("slot %0d frequency error by symbol (Hz):%s", s, line));
    end
    env.drain();
    for (int s = 1; s <= 5; s++) if (s != 4) expect_code(p[s], ST_DONE);
    report_fit();
    env.finish();
  endtask
endclass

// Drift that slips the grid before, between and after the two DMRS symbols
// of a job, under a channel whose power differs from chunk to chunk. Every
// TRK_FREQ step is held to the loop rule, the DMRS phase included, every
// symbol's common phase to the records' Phi that the model follows, and
// every beat from slot CHECK_FROM on to its bounds.
class rfl_test_trk_drift_selective extends rfl_test_trk;
  localparam int DmrsFirst = 2;
  localparam int DmrsLast = 11;

  // Per symbol of the slot under way: TRK_FREQ, TRK_TIME read just after
  // the CP end, the slips the grid took in the slot up to that symbol, and
  // the grid's delay against the nominal slot start
  bit [31:0] sym_trk[14];
  bit [31:0] sym_tdrift[14];
  int sym_rec[14];
  int sym_slips[14];
  longint grid_late = 0;

  // The model's residual rho of the frequency loop in Hz: entering the slot,
  // after each symbol end's update, and the CP errors of the DMRS window,
  // whose updates wait until the DMRS phase is placed among them
  bit phase_en = 1;
  real rho_hz = 0.0;
  real rho_in = 0.0;
  real rho_after[14];
  real cp_e[14];

  // Steps of the DMRS window, from the read in symbol 11 to the read in
  // symbol 0 of the next slot, less the CP step, and their bounds
  real window_diff[3];
  real window_bound[3];
  int dmrs_checks = 0;
  int dmrs_errors = 0;
  real worst_dmrs_ratio = 0.0;
  int slip_slots = 0;
  int selective_slots = 0;
  int slips_before = 0;
  int slips_between = 0;
  int slips_after = 0;
  real min_spread_db = 3.0;

  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  // First pair of symbol l of slot seq on the block's grid, in the model's
  // buffer
  function longint block_first(int seq, int l);
    return env.plans[seq].gen_first - env.epoch_gen0 + grid_late + env.plans[seq].c.sym_start(l) +
        sym_slips[l];
  endfunction

  // Middle of symbol l's window from the slot start, in pairs
  static function longint window_middle(rfl_carrier c, int l);
    return c.sym_start(l) + c.cp_len(l) - c.win + c.fft_size() / 2;
  endfunction

  // Phase in turns that the residual of the slot's TRK_FREQ reads turns
  // from pair a to pair b of the slot
  function real residual_turns(rfl_carrier c, longint a, longint b);
    real turns = 0.0, sign = 1.0;
    if (b < a) begin
      longint t = a;
      a = b;
      b = t;
      sign = -1.0;
    end
    for (int l = 0; l < 14; l++) begin
      longint lo = c.sym_start(l), hi = c.sym_start(l) + c.cp_len(l) + c.fft_size();
      if (lo < a) lo = a;
      if (hi > b) hi = b;
      if (hi > lo)
        turns += (true_hz - word_hz(env.nco_freq + sym_trk[l])) * real'(hi - lo) / RFL_FS_HZ;
    end
    return sign * turns;
  endfunction

  // Move rho for an error e taken with the proportional shift kf: by 2^-kf
  // of the way toward e less the frequency step it makes
  static function real rho_step(real rho, real e, int kf);
    real g = 1.0 / real'(1 << kf);
    return rho + g * (e - g * e - rho);
  endfunction

  // Phi at the CP end of every symbol of the slot, in turns from symbol 0's
  function void slot_phi(rfl_carrier c, output real phi[14]);
    phi[0] = 0.0;
    for (int l = 0; l < 13; l++)
      phi[l + 1] = phi[l] + (real'(c.fft_size()) * ((l == 0) ? rho_in : rho_after[l - 1]) +
                             real'(c.cp_len(l + 1)) * rho_after[l]) / RFL_FS_HZ;
    if (!phase_en) foreach (phi[l]) phi[l] = 0.0;
  endfunction

  // Window timing of the second DMRS symbol against the first, in 1/256
  // sample pairs: the slips between their CP ends and the TRK_TDRIFT added
  // at each symbol end between them. TRK_TDRIFT is read just after each CP
  // end, so where it differs from the next symbol's read the timing
  // measurement that changed it may have come before or after the symbol
  // end, and both are candidates.
  function void dmrs_timing(output real timing[$]);
    real base = 256.0 * real'(sym_slips[DmrsLast] - sym_slips[DmrsFirst]);
    for (int l = DmrsFirst; l < DmrsLast; l++) base += real'($signed(sym_tdrift[l])) / 256.0;
    timing = '{base};
    for (int l = DmrsFirst; l < DmrsLast; l++)
      if (sym_tdrift[l + 1] != sym_tdrift[l])
        timing.push_back(base + real'($signed(sym_tdrift[l + 1]) - $signed(sym_tdrift[l])) / 256.0);
  endfunction

  // Frequency error the DMRS phase of slot seq gives by the specification's
  // formula for a window timing difference, before rho is added: the
  // model's angle on the block's windows, the residual that TRK_FREQ left
  // between the two windows, and the records' carrier phase and Phi
  function real dmrs_error_hz(int seq, real timing, output real sd_hz, output real pilot_hz,
                              output real spread_db);
    rfl_carrier c = env.plans[seq].c;
    rfl_job job = env.plans[seq].job;
    int n = c.fft_size();
    real interval = real'(DmrsLast - DmrsFirst) * real'((c.mu == 0) ? 2192 : 1096);
    real model_turns, sd_turns, pilot_turns, other_turns, carrier_turns, total;
    real phi[14];
    real power[];
    bit [31:0] theta;
    model_turns = env.drv.ref_rx.dmrs_phase_turns(
        c, job, DmrsFirst, DmrsLast, block_first(seq, DmrsFirst) + c.cp_len(DmrsFirst) - c.win,
        block_first(seq, DmrsLast) + c.cp_len(DmrsLast) - c.win, 0.0, timing, sd_turns,
        pilot_turns, power);

    // The phase records differ by the carrier phase between the CP ends,
    // less Phi
    theta = c.carrier_phase * 32'(c.sym_start(DmrsLast) + c.cp_len(DmrsLast) -
                                  c.sym_start(DmrsFirst) - c.cp_len(DmrsFirst));
    carrier_turns = real'(theta) / 4294967296.0;
    slot_phi(c, phi);
    other_turns = residual_turns(c, window_middle(c, DmrsFirst), window_middle(c, DmrsLast)) +
        carrier_turns - (phi[DmrsLast] - phi[DmrsFirst]);
    total = model_turns + other_turns;
    total -= $floor(total + 0.5);
    pilot_hz = pilot_turns + other_turns;
    pilot_hz -= $floor(pilot_hz + 0.5);
    pilot_hz *= RFL_FS_HZ / interval;
    sd_hz = sd_turns * RFL_FS_HZ / interval;
    spread_db = 0.0;
    foreach (power[i])
      foreach (power[m])
        if (power[m] > 0.0 && 10.0 * $log10(power[i] / power[m]) > spread_db)
          spread_db = 10.0 * $log10(power[i] / power[m]);
    rfl_log::info($sformatf("slot %0d DMRS phase: model %.4f, residual and records %.4f (Phi %.4f) turns, chunk powers up to %.1f dB apart, slips between the DMRS symbols %0d, window timing %.1f, records %0d and %0d",
                            seq, model_turns, other_turns, phi[DmrsLast] - phi[DmrsFirst],
                            spread_db, sym_slips[DmrsLast] - sym_slips[DmrsFirst], timing,
                            sym_rec[DmrsFirst], sym_rec[DmrsLast]));
    return total * RFL_FS_HZ / interval;
  endfunction

  // One TRK_FREQ step between the reads of symbol pl of slot pseq and the
  // next symbol. The CP correlation is formed on the block's grid, and its
  // error moves rho at once outside the DMRS window.
  function void check_interval(int pseq, int pl, bit [31:0] trk, longint cp_first);
    int kf_p = int'(trk_ctrl_word[11:8]);
    rfl_carrier c = env.plans[pseq].c;
    real noise, noise_sd, residual, e, expected, seen, diff, bound;
    bit window = pl >= DmrsLast;
    noise = env.drv.ref_rx.cp_error_hz(c, cp_first, pl, noise_sd);
    residual = last_true_hz - word_hz(env.nco_freq + last_trk);
    e = residual + noise;
    cp_e[pl] = e;
    if (!window) begin
      rho_after[pl] = rho_step(rho_hz, e, kf_p);
      rho_hz = rho_after[pl];
    end
    expected = word_hz(last_trk) + e / real'(1 << kf_p) + word_hz(last_drift);
    seen = word_hz(trk);
    diff = seen - expected;
    bound = (5.0 * noise_sd + RFL_FS_HZ / real'(c.fft_size()) / 65536.0) / real'(1 << kf_p);
    if (window) begin
      window_diff[pl - DmrsLast] = diff;
      window_bound[pl - DmrsLast] = bound;
    end

    // A step of the DMRS window may carry the DMRS phase, which is checked
    // over the whole window
    if (window && rfl_tb_abs(diff) > bound) return;
    step_checks++;
    if (rfl_tb_abs(diff) > worst_step_hz) worst_step_hz = rfl_tb_abs(diff);
    if (rfl_tb_abs(diff) / bound > worst_step_ratio) worst_step_ratio = rfl_tb_abs(diff) / bound;
    if (rfl_tb_abs(diff) > bound) begin
      step_errors++;
      rfl_log::error($sformatf("slot %0d symbol %0d: TRK_FREQ stepped %.2f Hz, the model's CP correlation (%.1f Hz, %.1f Hz of it residual) gives %.2f, bound %.2f",
                               pseq, pl, seen - word_hz(last_trk), e, residual,
                               expected - word_hz(last_trk), bound));
    end
  endfunction

  // The DMRS phase of slot seq against the steps of its window. It lands in
  // one of them, before or after that step's CP error, which sets the rho
  // it carries. The drift increment it makes may reach TRK_FREQ one symbol
  // earlier or later depending on when it arrives, so every step is allowed
  // that increment too. The placement that fits best then moves rho.
  function void check_dmrs(int seq);
    int kf_p = int'(trk_ctrl_word[11:8]), kf_i = int'(trk_ctrl_word[15:12]);
    real base[$], sd_hz[$], pilot_hz[$], timing[$];
    real e, best_e = 0.0, best_base = 0.0, best_pilot = 0.0, best_sd = 0.0, spread_db, expected;
    real increment, dmrs_bound, ratio, worst, r;
    real chain[4];
    int best = 0, best_after = 0;
    string line = "";
    dmrs_timing(timing);
    foreach (timing[i]) begin
      real sd, pilot;
      base.push_back(dmrs_error_hz(seq, timing[i], sd, pilot, spread_db));
      sd_hz.push_back(sd);
      pilot_hz.push_back(pilot);
    end

    // Rho before and after each CP error of the window
    chain[0] = rho_after[DmrsLast - 1];
    for (int k = 0; k < 3; k++) chain[k + 1] = rho_step(chain[k], cp_e[DmrsLast + k], kf_p);

    // Take the window timing and placement that fit best
    ratio = 1.0e9;
    foreach (timing[i])
    for (int k = 0; k < 3; k++)
      for (int after = 0; after < 2; after++) begin
        dmrs_bound = (5.0 * sd_hz[i] + RFL_FS_HZ / real'(env.plans[seq].c.fft_size()) / 65536.0) /
            real'(1 << kf_p);
        e = base[i] + (phase_en ? chain[k + after] : 0.0);
        expected = e / real'(1 << kf_p);
        increment = rfl_tb_abs(e) / real'(1 << kf_i);
        worst = rfl_tb_abs(window_diff[k] - expected) / (window_bound[k] + increment + dmrs_bound);
        for (int m = 0; m < 3; m++)
          if (m != k && rfl_tb_abs(window_diff[m]) / (window_bound[m] + increment) > worst)
            worst = rfl_tb_abs(window_diff[m]) / (window_bound[m] + increment);
        if (worst < ratio) begin
          ratio = worst;
          best = k;
          best_after = after;
          best_e = e;
          best_base = base[i];
          best_pilot = pilot_hz[i];
          best_sd = sd_hz[i];
        end
      end

    // Move rho through the window with the DMRS phase in its place
    r = chain[0];
    for (int k = 0; k < 3; k++) begin
      if (k == best && !best_after) r = rho_step(r, best_e, kf_p);
      r = rho_step(r, cp_e[DmrsLast + k], kf_p);
      if (k == best && best_after) r = rho_step(r, best_e, kf_p);
      rho_after[DmrsLast + k] = r;
    end
    rho_hz = r;

    foreach (window_diff[k])
      line = {line, $sformatf(" %.2f (bound %.2f)", window_diff[k], window_bound[k])};
    dmrs_checks++;
    if (ratio > worst_dmrs_ratio) worst_dmrs_ratio = ratio;
    if (sym_slips[DmrsLast] != sym_slips[DmrsFirst]) slip_slots++;
    if (spread_db >= min_spread_db) selective_slots++;
    if (ratio > 1.0) begin
      dmrs_errors++;
      rfl_log::error($sformatf("slot %0d: the DMRS phase of the model (%.1f Hz with rho, %.1f pilot by pilot) gives a step of %.2f Hz, which fits none of the window's steps beyond the CP step:%s",
                               seq, best_e, best_pilot, best_e / real'(1 << kf_p), line));
    end else
      rfl_log::info($sformatf("slot %0d: DMRS phase %.1f Hz with rho %.1f (%.1f pilot by pilot, deviation %.2f), step %.2f Hz in symbol %0d, window steps beyond the CP step:%s, %.2f of the bound",
                              seq, best_e, best_e - best_base, best_pilot, best_sd,
                              best_e / real'(1 << kf_p), DmrsLast + best, line, ratio));
  endfunction

  // Common phase of every symbol of slot seq's job against its DMRS symbol,
  // the residual between their windows less the difference of their Phi,
  // and the ramp that the error of their window timings leaves against the
  // signal's move between the two windows
  function void predict_phase(int seq);
    rfl_carrier c = env.plans[seq].c;
    rfl_job job = env.plans[seq].job;
    real phi[14], ramp, spread;
    slot_phi(c, phi);
    for (int l = 0; l < 14; l++) begin
      int d = rfl_ref_rx::choose_dmrs(job, l);
      env.sb.phase_expected[int'(job.tag)][l] =
          residual_turns(c, window_middle(c, d), window_middle(c, l)) - (phi[l] - phi[d]);
      window_ramp(l, d, sym_tdrift, env.plans[seq].air_delay, ramp, spread);
      env.sb.time_expected[int'(job.tag)][l] = ramp;
      env.sb.time_spread[int'(job.tag)][l] = spread;
    end
  endfunction

  // Timing of the channel of slot 0 as the DMRS slope measures it, in
  // samples, from the paths of transmit antenna 0 to both antennas
  function real channel_timing(rfl_carrier c);
    int n = c.fft_size();
    real acc_re = 0.0, acc_im = 0.0;
    real h_re[], h_im[];
    h_re = new[12 * c.nrb];
    h_im = new[12 * c.nrb];
    for (int a = 0; a < 2; a++) begin
      foreach (h_re[k]) begin
        h_re[k] = 0.0;
        h_im[k] = 0.0;
        foreach (env.tx.path_delay[a][0][m]) begin
          real angle = -2.0 * RFL_PI * real'(k - 6 * c.nrb) * env.tx.path_delay[a][0][m] / real'(n);
          h_re[k] += env.tx.path_re[a][0][m] * $cos(angle) - env.tx.path_im[a][0][m] * $sin(angle);
          h_im[k] += env.tx.path_re[a][0][m] * $sin(angle) + env.tx.path_im[a][0][m] * $cos(angle);
        end
      end
      for (int k = 0; k + 12 < 12 * c.nrb; k++) begin
        acc_re += h_re[k] * h_re[k + 12] + h_im[k] * h_im[k + 12];
        acc_im += h_im[k] * h_re[k + 12] - h_re[k] * h_im[k + 12];
      end
    end
    return $atan2(acc_im, acc_re) * real'(n) / (2.0 * RFL_PI * 12.0);
  endfunction

  virtual task run();
    rfl_carrier c = trk_carrier(1, 24, 3.5e9);
    rfl_slot_plan p[$];
    real ppm = 100.0, delay = 8.0, spread = 8.0, nco_error = 300.0, channel_delay, delay_slot[$];
    int slots = 8, check_from = 4, grid_error = 0, t, taken, slips;
    bit [31:0] pending_word;
    bit hold, lost, unlock;
    string records = "";
    bit [31:0] trk, drift, tdrift, slot_time;
    bit [31:0] prev_trk[14];
    bit [31:0] prev_tdrift[14];
    int prev_rec[14];
    int prev_slips[14];
    longint prev_grid = 0;
    bit have_last = 0;

    // +SLOTS job slots, +DRIFT_PPM, +SPREAD of the paths in samples,
    // +DELAY of the signal at the start, +GRID_ERROR samples by which the
    // grid starts later than the first path, +NCO_ERROR of NCO_FREQ from
    // the offset in Hz, +CHECK_FROM the first slot whose beats are compared,
    // +PHASE_OFF to leave PHASE_EN clear, +MIN_SPREAD_DB the chunk power
    // spread in dB that at least one slot must show
    void'($value$plusargs("SLOTS=%d", slots));
    void'($value$plusargs("DRIFT_PPM=%f", ppm));
    void'($value$plusargs("SPREAD=%f", spread));
    void'($value$plusargs("DELAY=%f", delay));
    void'($value$plusargs("GRID_ERROR=%d", grid_error));
    void'($value$plusargs("NCO_ERROR=%f", nco_error));
    void'($value$plusargs("CHECK_FROM=%d", check_from));
    void'($value$plusargs("MIN_SPREAD_DB=%f", min_spread_db));
    phase_en = !$test$plusargs("PHASE_OFF");
    if (paths == 0) paths = 2;

    // With the lock's drift condition LOCK may still read 0 after a few
    // slots of drift, so only the full-length run must reach the bound
    spec_needed = slots >= 8;
    if (delay + ppm * 1.0e-6 * real'(slots + 2) * real'(c.slot_len()) < 0.0)
      $fatal(1, "a delay of %.1f samples runs out under %.0f ppm in %0d slots", delay, ppm, slots);
    env.watchdog.limit = 64'(slots + 3) * 64'(c.slot_len()) * 15;
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= slots; s++) begin
      p.push_back(env.add_plan(c));
      void'(plain_job(p[s], 14'h0804));
      if (s < check_from) p[s].skip_values = 1;
    end

    // Paths up to SPREAD samples apart, so the power of the 8-RB chunks
    // differs. Every slot keeps the paths of slot 0, because a new draw
    // would move the timing that the slope measures from slot to slot.
    foreach (p[s]) begin
      p[s].ch.ntaps = paths;
      p[s].ch.max_delay_samples = spread;
      p[s].ch.keep_paths = s > 0;
    end
    set_offset(1300.0, 1300.0 - nco_error);
    foreach (p[s]) p[s].ch.cfo_hz = true_hz;

    // The grid starts on the first path, or GRID_ERROR samples later
    spec_bound = 1;
    env.tx.drift_delay = delay;
    env.grid_offset = int'($floor(delay + 0.5)) + grid_error;
    foreach (p[s]) p[s].ch.drift_ppm = (s == 0) ? 0.0 : ppm;

    // The loop settles up to 8 samples from the first path, beyond TRK_TLIMIT
    env.allowed_events[EV_TIMING_UNLOCK] = 1;
    env.bring_up(c);

    // The ideal receiver takes its windows where the block's are, starting
    // GRID_TIME's offset late and slipping where the block slips, and holds
    // the drift and the channel's timing in its timing records
    channel_delay = channel_timing(c);
    for (int s = 0; s <= slots; s++) begin
      delay_slot.push_back(delay);
      for (int l = 0; l < 14; l++) begin
        p[s].air_delay[l] = delay + channel_delay;
        delay += p[s].ch.drift_ppm * 1.0e-6 * real'(c.cp_len(l) + c.fft_size());
      end
    end
    env.note_slip(0, 0, env.grid_offset);
    rfl_log::info($sformatf("drift %.0f ppm: %.2f samples over %0d slots, %0d paths over %.0f samples, channel timing %.2f samples, grid %0d samples after the first path",
                            ppm, delay - delay_slot[0], slots, paths, spread, channel_delay,
                            grid_error));

    // The model follows rho from the CP errors and DMRS phases, so the DMRS
    // step and each symbol's common phase can be predicted with PHASE_EN
    set_loops(1, 1, phase_en, 3, 8, 1, 4);
    fit_for_loops(c);
    env.sb.fit_time_pairs = 0.5;
    env.sb.fit_phase_per_symbol = 0.0;
    read_state(hold, lost, unlock, count_issued);

    // Read in every symbol just after its CP end, where TRK_TIME holds the
    // symbol's timing record, and in symbol 0 of the slot after the last
    for (int s = 1; s <= slots + 1; s++) begin
      for (int l = 0; l < 14; l++) begin
        env.wait_sym(s, l, 0.2);
        env.apb.read(RegTrkFreq, trk);
        env.apb.read(RegTrkDrift, drift);
        read_time(t);
        env.apb.read(RegTrkTdrift, tdrift);
        if (l == 0) begin
          prev_trk = sym_trk;
          prev_tdrift = sym_tdrift;
          prev_rec = sym_rec;
          prev_slips = sym_slips;
          prev_grid = grid_late;
          env.apb.read(REG_SLOT_TIME, slot_time);
          grid_late = longint'(slot_time) - env.sample_time_of(env.plans[s].gen_first);
        end

        // Count the slips taken since the last read
        read_state(hold, lost, unlock, slips);
        env.apb.read(REG_SLIP, pending_word);
        taken = slips_taken(slips, int'($signed(pending_word[3:0])), t, tdrift);
        if (taken != 0) env.note_slip(s, l, taken);
        if (l == 0 && grid_late != env.slot_ref(s) - (env.plans[s].gen_first - env.epoch_gen0))
          rfl_log::error($sformatf("slot %0d: SLOT_TIME puts the grid %0d samples late, the slips counted %0d",
                                   s, grid_late,
                                   env.slot_ref(s) - (env.plans[s].gen_first - env.epoch_gen0)));
        sym_slips[l] = ((l == 0) ? 0 : sym_slips[l - 1]) + taken;
        sym_trk[l] = trk;
        sym_tdrift[l] = tdrift;
        sym_rec[l] = t;
        records = {records, $sformatf(" %0d", t)};

        // Check the step from the last read, on the grid of that symbol, and
        // at the slot's end its DMRS phase and common phases
        if (have_last) begin
          if (l == 0) begin
            longint keep_grid = grid_late;
            int keep_slips[14] = sym_slips;
            grid_late = prev_grid;
            sym_slips = prev_slips;
            check_interval(s - 1, 13, trk, block_first(s - 1, 13));
            sym_trk = prev_trk;
            sym_tdrift = prev_tdrift;
            sym_rec = prev_rec;
            check_dmrs(s - 1);
            predict_phase(s - 1);
            rho_in = rho_after[13];
            grid_late = keep_grid;
            sym_slips = keep_slips;
            sym_trk[0] = trk;
            sym_tdrift[0] = tdrift;
            sym_rec[0] = t;
          end else check_interval(s, l - 1, trk, block_first(s, l - 1));
        end
        last_trk = trk;
        last_drift = drift;
        last_true_hz = true_hz;
        have_last = 1;
        if (s > slots) break;
      end
      if (s > slots) break;

      // Where the grid slipped: at or before the first DMRS symbol, between
      // them, or after the second
      begin
        string taken_at = "";
        for (int l = 0; l < 14; l++) begin
          int step = sym_slips[l] - ((l == 0) ? 0 : sym_slips[l - 1]);
          if (step == 0) continue;
          taken_at = {taken_at, $sformatf(" %0d", l)};
          if (l <= DmrsFirst) slips_before++;
          else if (l <= DmrsLast) slips_between++;
          else slips_after++;
        end
        rfl_log::info($sformatf("slot %0d: grid %0d samples late, first path %.2f, TRK_TDRIFT %0d, slips taken at symbols%s, TRK_TIME by symbol%s",
                                s, grid_late, delay_slot[s], $signed(tdrift), taken_at, records));
        records = "";
      end

      // The window stays in the ISI-free part of the CP
      begin
        real error = real'(grid_late) - delay_slot[s];
        if (error - real'(c.win) > 0.0 || real'(c.cp_len(1) - c.win) + error < spread)
          rfl_log::error($sformatf("slot %0d: grid %.2f samples from the first path, window outside the ISI-free part",
                                   s, error));
      end
    end
    check_freq($sformatf("slot %0d", slots));
    env.drain();
    for (int s = 1; s <= slots; s++) expect_code(p[s], ST_DONE);
    rfl_log::info($sformatf("DMRS phase steps: %0d checked, at most %.2f of their bound, %0d outside; %0d slots with a slip between the DMRS symbols, %0d with chunk powers %.1f dB or more apart",
                            dmrs_checks, worst_dmrs_ratio, dmrs_errors, slip_slots, selective_slots,
                            min_spread_db));
    rfl_log::info($sformatf("slips taken at or before DMRS symbol %0d: %0d, between the DMRS symbols: %0d, after DMRS symbol %0d: %0d; common phases predicted for %0d symbols",
                            DmrsFirst, slips_before, slips_between, DmrsLast, slips_after,
                            env.sb.phase_predicted));
    if (dmrs_checks != slots) rfl_log::error($sformatf("%0d DMRS steps checked of %0d", dmrs_checks, slots));
    if (slip_slots == 0) rfl_log::error("no slot slipped between its DMRS symbols");
    if (min_spread_db > 0.0 && selective_slots == 0)
      rfl_log::error($sformatf("no slot had chunk powers %.1f dB apart", min_spread_db));
    report_fit();
    env.finish();
  endtask
endclass

// The timing loop on one path with the grid a sample off the signal. Each
// data symbol must be turned by the timing that moved between its window
// and its DMRS symbol's window, never by a timing measurement's correction
// of TRK_TIME. With the frequency loop off every beat is held to its bounds
// against the model on the block's own windows, with no fit. With +DRIFT_PPM
// the sample clock drifts and all three loops pull in, and the ramp is
// predicted from the slips and TRK_TDRIFT while the common phase is fitted.
class rfl_test_trk_ramp extends rfl_test_trk;
  // Smallest TRK_TIME step between a DMRS symbol's read and one of its data
  // symbols that makes a line without a slip sensitive, in 1/256 sample
  // pairs. An eighth of a pair turns the band edge of 33 RB by 0.15 rad,
  // which exceeds the x bound at 16QAM unless the slot's channel is weak.
  localparam int MinRecordStep = 32;

  // With KT_I 15 the timing error adds at most TRK_TLIMIT 2^-15 to
  // TRK_TDRIFT, which moves the windows by far less than this between a DMRS
  // symbol and its data symbols. The model leaves TRK_TDRIFT out of the
  // static lines, so a larger move fails them.
  localparam real MaxTdriftPairs = 1.0 / 64.0;

  int slots = 2;
  int nrb = 47;
  int layers = 1;
  int kt_p = 0;
  int grid_error = -1;
  bit expect_slip = 0;
  real ppm = 0.0;
  real cfo_hz = 0.0;
  int check_from = 1;

  // Per slot: TRK_TIME, TRK_TDRIFT and the slips taken at each symbol start
  int sym_time[int][14];
  bit [31:0] sym_tdrift[int][14];
  int sym_taken[int][14];

  // Premise counts over the job slots
  int slipped_symbols = 0;
  int moved_symbols = 0;
  int slips_net = 0;
  real worst_tdrift_pairs = 0.0;

  function new(rfl_env env, string name);
    super.new(env, name);
    if (!$test$plusargs("SNR_DB")) snr_db = 30.0;
    env.gain = 4;
    env.dc_freeze = 1;
    void'($value$plusargs("SLOTS=%d", slots));
    void'($value$plusargs("NRB=%d", nrb));
    void'($value$plusargs("LAYERS=%d", layers));
    void'($value$plusargs("KT_P=%d", kt_p));
    void'($value$plusargs("GRID_ERROR=%d", grid_error));
    void'($value$plusargs("DRIFT_PPM=%f", ppm));
    void'($value$plusargs("CFO_HZ=%f", cfo_hz));
    void'($value$plusargs("CHECK_FROM=%d", check_from));
    expect_slip = $test$plusargs("SLIP");
  endfunction

  // Count the premise and the TRK_TDRIFT moves of job slot seq, once its
  // symbol 13 has been read
  function void slot_premise(int seq);
    rfl_job job = env.plans[seq].job;
    string line = "", taken_at = "";
    for (int l = 0; l < 14; l++) begin
      line = {line, $sformatf(" %0d", sym_time[seq][l])};
      if (sym_taken[seq][l] != 0) taken_at = {taken_at, $sformatf(" %0d", l)};
    end
    if (taken_at == "") taken_at = " none";
    rfl_log::info($sformatf("slot %0d: TRK_TIME by symbol%s, slips taken at symbols%s, TRK_TDRIFT %0d",
                            seq, line, taken_at, $signed(sym_tdrift[seq][13])));
    if (job == null) return;
    for (int l = 0; l < 14; l++) begin
      int d, lo, hi, slipped = 0;
      real tdrift_pairs = 0.0;
      if (!job.pdsch_sym[l] || job.dmrs_sym[l]) continue;
      d = rfl_ref_rx::choose_dmrs(job, l);
      lo = (l < d) ? l : d;
      hi = (l < d) ? d : l;
      for (int m = lo + 1; m <= hi; m++) slipped += sym_taken[seq][m];
      if (slipped != 0) slipped_symbols++;
      if (sym_time[seq][l] - sym_time[seq][d] >= MinRecordStep ||
          sym_time[seq][d] - sym_time[seq][l] >= MinRecordStep)
        moved_symbols++;
      for (int m = lo; m < hi; m++) begin
        real a = rfl_tb_abs(real'($signed(sym_tdrift[seq][m])));
        real b = rfl_tb_abs(real'($signed(sym_tdrift[seq][m + 1])));
        tdrift_pairs += ((a > b) ? a : b) / 65536.0;
      end
      if (tdrift_pairs > worst_tdrift_pairs) worst_tdrift_pairs = tdrift_pairs;
    end
  endfunction

  // Predict the ramp of every symbol of slot seq's job against the model
  // from the window timings, for the drift line
  function void predict_ramp(int seq);
    rfl_job job = env.plans[seq].job;
    bit [31:0] tdrift[14];
    real ramp, spread;
    if (job == null) return;
    foreach (tdrift[l]) tdrift[l] = sym_tdrift[seq][l];
    for (int l = 0; l < 14; l++) begin
      int d = rfl_ref_rx::choose_dmrs(job, l);
      window_ramp(l, d, tdrift, env.plans[seq].air_delay, ramp, spread);
      env.sb.time_expected[int'(job.tag)][l] = ramp;
      env.sb.time_spread[int'(job.tag)][l] = spread;
    end
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, nrb, 0, 24);
    rfl_slot_plan p[$];
    bit drift = ppm != 0.0;
    bit hold, lost, unlock, pulled_in = 0;
    bit [31:0] pending_word, tdrift, slot_time;
    int issued, issued_first, t, taken;
    longint late, counted;
    real delay = 8.0;
    string loops;
    env.watchdog.limit = 64'(slots + 5) * 64'(c.slot_len()) * 15;

    // Put jobs on every RB with DMRS at 2 and 11 from slot 1, on one path
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= slots; s++) begin
      rfl_job job;
      p.push_back(env.add_plan(c));
      job = plain_job(p[s], 14'h0804);
      job.pdsch_sym = 14'h3FFC;
      if (layers == 2) begin
        job.layers = 2;
        job.port1 = 1;
      end
      if (s < check_from) p[s].skip_values = 1;
    end
    foreach (p[s]) begin
      p[s].ch.ntaps = 1;
      p[s].ch.max_delay_samples = 0.0;
      p[s].ch.drift_ppm = (s == 0) ? 0.0 : ppm;
      p[s].ch.cfo_hz = cfo_hz;
    end

    // The signal starts 8 samples late, so that the grid can start a sample
    // before it, and the grid starts GRID_ERROR samples from the signal.
    // The model takes its windows where the block's are and holds the
    // signal's delay in its timing records.
    env.tx.drift_delay = delay;
    env.grid_offset = 8 + grid_error;
    foreach (p[s])
      for (int l = 0; l < 14; l++) begin
        p[s].air_delay[l] = delay;
        delay += p[s].ch.drift_ppm * 1.0e-6 * real'(c.cp_len(l) + c.fft_size());
      end
    env.note_slip(0, 0, env.grid_offset);
    set_offset(cfo_hz, 0.0);

    // With the frequency loop on, GAIN 3 keeps the ingress output clear of
    // saturation, because the model cannot clip at the block's NCO phase
    if (drift) begin
      spec_bound = 1;
      lock_on = 1;
      env.gain = 3;
    end
    env.bring_up(c);

    // Run TIME_EN alone with KT_I 15, or the pull-in settings with the
    // timing loop at KT_P and KT_I 4 under drift
    if (drift) begin
      set_loops(1, 1, 1, 2, 6, kt_p, 4, 0);
      fit_for_loops(c);
      env.sb.fit_time_pairs = 0.0;
      loops = "all three loops at the pull-in settings";
    end else begin
      set_loops(0, 1, 0, 4, 8, kt_p, 15);
      loops = "the timing loop alone";
    end
    rfl_log::info($sformatf("%0d RB, layers %0d, grid %0d samples from the signal, %s, KT_P %0d, %.0f ppm, offset %.0f Hz, slip expected %0d",
                            nrb, layers, grid_error, loops, kt_p, ppm, cfo_hz, expect_slip));
    read_state(hold, lost, unlock, issued_first);
    count_issued = issued_first;

    // Read just after every CP end, and in symbol 0 of the slot after the last
    for (int s = 1; s <= slots + 1; s++) begin
      for (int l = 0; l < 14; l++) begin
        env.wait_sym(s, l, 0.2);
        read_time(t);
        env.apb.read(RegTrkTdrift, tdrift);
        read_state(hold, lost, unlock, issued);
        env.apb.read(REG_SLIP, pending_word);
        taken = slips_taken(issued, int'($signed(pending_word[3:0])), t, tdrift);
        if (taken != 0) begin
          env.note_slip(s, l, taken);
          slips_net += taken;
        end
        sym_time[s][l] = t;
        sym_tdrift[s][l] = tdrift;
        sym_taken[s][l] = taken;

        // Check the grid at the slot start against the slips counted
        if (l == 0) begin
          env.apb.read(REG_SLOT_TIME, slot_time);
          late = longint'(slot_time) - env.sample_time_of(env.plans[s].gen_first);
          counted = env.slot_ref(s) - (env.plans[s].gen_first - env.epoch_gen0);
          if (late != counted)
            rfl_log::error($sformatf("slot %0d: SLOT_TIME puts the grid %0d samples late, the slips counted %0d",
                                     s, late, counted));
          else
            rfl_log::info($sformatf("slot %0d: SLOT_TIME puts the grid %0d samples late, as the slips counted",
                                    s, late));
        end

        // Change to the tracking gains once LOCK reads 1
        if (drift && !pulled_in && state_lock) begin
          pulled_in = 1;
          rfl_log::info($sformatf("LOCK reads 1 in symbol %0d of slot %0d", l, s));
          set_loops(1, 1, 1, 3, 8, kt_p, 4, 2);
        end
        if (s > slots) break;
      end
      if (s > slots) break;
      slot_premise(s);
      if (drift) predict_ramp(s);
    end
    env.drain();
    for (int s = 1; s <= slots; s++) expect_code(p[s], ST_DONE);

    // Check the premise: a slip between a DMRS symbol and its data symbols,
    // or TRK_TIME moving between them without a slip
    rfl_log::info($sformatf("%0d data symbols on a window slipped from their DMRS symbol's, %0d whose TRK_TIME differs from it by %0d or more, %0d slips net, TRK_TDRIFT moved the windows by at most %.4f sample pairs",
                            slipped_symbols, moved_symbols, MinRecordStep, slips_net,
                            worst_tdrift_pairs));
    if (drift) begin
      if (!pulled_in) rfl_log::error("LOCK never read 1, the tracking gains were never set");
      rfl_log::info($sformatf("ramp against the window timings: largest deviation %.4f sample pairs, common phase fitted up to %.3f rad",
                              env.sb.fit_time_seen, env.sb.fit_phase_seen));
    end else begin
      if (expect_slip && slipped_symbols == 0)
        rfl_log::error("premise not met: no tracking slip fell between a DMRS symbol and its data symbols");
      if (!expect_slip && 16'(issued - issued_first) != 0)
        rfl_log::error($sformatf("premise not met: tracking issued %0d slips where none was expected",
                                 16'(issued - issued_first)));
      if (!expect_slip && moved_symbols == 0)
        rfl_log::error("premise not met: TRK_TIME did not move between a DMRS symbol and its data symbols");
      if (worst_tdrift_pairs > MaxTdriftPairs)
        rfl_log::error($sformatf("TRK_TDRIFT moved the windows by %.4f sample pairs, which the model leaves out",
                                 worst_tdrift_pairs));
    end
    env.finish();
  endtask
endclass
