// SSB path tests

// One PEAKn register set
class rfl_peak;
  int n;
  bit [31:0] time_word;
  bit [31:0] cell_word;
  bit [31:0] hf_time;
  bit [31:0] ffo;
  bit [31:0] rsrp;
  bit [31:0] sinr;
  bit [31:0] metric;

  function bit valid();
    return cell_word[30];
  endfunction

  function bit detected();
    return cell_word[31];
  endfunction

  function int nid2();
    return int'(cell_word[1:0]);
  endfunction

  function int nid();
    return int'(cell_word[25:16]);
  endfunction

  function int index();
    return int'(cell_word[6:4]);
  endfunction

  function int hf();
    return int'(cell_word[7]);
  endfunction

  function real metric_value();
    return real'(metric[15:0]) / 65536.0;
  endfunction

  function real ffo_hz();
    return real'($signed(ffo)) * RFL_FS_HZ / 4294967296.0;
  endfunction

  function string sprint();
    if (!valid()) return $sformatf("peak %0d empty", n);
    if (!detected())
      return $sformatf("peak %0d N_ID2 %0d at %0d, M %.3f, not detected", n, nid2(), time_word,
                       metric_value());
    return $sformatf("peak %0d N_ID %0d index %0d hf %0d at %0d, HF_TIME %0d, M %.3f", n, nid(),
                     index(), hf(), time_word, hf_time, metric_value());
  endfunction
endclass

// Result of one search against the truth of its strongest cell
class rfl_search_result;
  bit hit;
  string cause;
  real timing_error;
  rfl_peak best;
endclass

virtual class rfl_test_ssb extends rfl_test;
  rfl_peak peaks[4];
  int protocol_errors = 0;

  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  function void protocol(string msg);
    protocol_errors++;
    rfl_log::error(msg);
  endfunction

  task read_peaks();
    bit [11:0] base;
    for (int n = 0; n < 4; n++) begin
      peaks[n] = new();
      peaks[n].n = n;
      base = REG_PEAK0 + 12'(PEAK_STRIDE * n);
      env.apb.read(base + 12'h00, peaks[n].time_word);
      env.apb.read(base + 12'h04, peaks[n].cell_word);
      env.apb.read(base + 12'h08, peaks[n].hf_time);
      env.apb.read(base + 12'h0C, peaks[n].ffo);
      env.apb.read(base + 12'h10, peaks[n].rsrp);
      env.apb.read(base + 12'h14, peaks[n].sinr);
      env.apb.read(base + 12'h18, peaks[n].metric);
    end
  endtask

  // Field rules of the PEAK registers that hold whatever the channel does
  function void check_peak_rules(rfl_ssb_cfg cfg, longint window_first, longint window_len,
                                 bit [15:0] thresh);
    bit seen_empty = 0;
    real last_metric = 2.0;
    foreach (peaks[n]) begin
      rfl_peak p = peaks[n];
      if ((p.cell_word & 32'h3C00_FF08) != 0)
        protocol($sformatf("PEAK%0d_CELL 0x%08h: unlisted bits set", n, p.cell_word));
      if (p.sinr[31:16] != 0 || p.metric[31:16] != 0)
        protocol($sformatf("PEAK%0d SINR 0x%08h METRIC 0x%08h: unlisted bits set", n, p.sinr,
                           p.metric));
      if (!p.valid()) begin
        seen_empty = 1;
        if (p.detected()) protocol($sformatf("PEAK%0d DETECTED without VALID", n));
        continue;
      end
      if (seen_empty) protocol($sformatf("PEAK%0d valid after an empty peak", n));
      if (p.nid2() > 2) protocol($sformatf("PEAK%0d N_ID2 %0d", n, p.nid2()));
      if (p.metric[15:0] < thresh)
        protocol($sformatf("PEAK%0d METRIC 0x%04h below THRESH 0x%04h", n, p.metric[15:0],
                           thresh));
      if (p.metric_value() > last_metric)
        protocol($sformatf("PEAK%0d METRIC %.4f above the peak before it", n, p.metric_value()));
      last_metric = p.metric_value();
      // Allow one PSS-rate sample of a 15 kHz SSB at either end
      if (longint'(p.time_word) < window_first - 16 ||
          longint'(p.time_word) >= window_first + window_len + 16)
        protocol($sformatf("PEAK%0d TIME %0d outside the window %0d to %0d", n, p.time_word,
                           window_first, window_first + window_len - 1));
      if (p.detected()) begin
        if (p.nid() > 1007 || p.nid() % 3 != p.nid2())
          protocol($sformatf("PEAK%0d N_ID %0d with N_ID2 %0d", n, p.nid(), p.nid2()));
        if (!cfg.l8 && p.index() > 3)
          protocol($sformatf("PEAK%0d SSB index %0d with L 4", n, p.index()));
      end
    end
  endfunction

  // The best detected peak against a cell's truth
  function rfl_search_result judge(rfl_ssb_truth t, longint t0);
    rfl_search_result r = new();
    real truth_time = real'(t0) + t.hf_time_exact;
    r.hit = 0;
    r.timing_error = 0.0;
    foreach (peaks[n])
      if (peaks[n].valid() && peaks[n].detected()) begin
        r.best = peaks[n];
        break;
      end
    if (!peaks[0].valid()) r.cause = "no peak";
    else if (r.best == null)
      r.cause = (peaks[0].nid2() != t.cell_id % 3) ? "wrong N_ID2" : "not detected";
    else if (r.best.nid2() != t.cell_id % 3) r.cause = "wrong N_ID2";
    else if (r.best.nid() != t.cell_id) r.cause = "wrong N_ID1";
    else begin
      // Sample times wrap at 2^32, so a half frame that began before sample
      // time 0 reads as a large value
      longint whole = longint'($floor(truth_time));
      r.timing_error = real'(int'(r.best.hf_time - 32'(whole))) - (truth_time - real'(whole));
      if (rfl_tb_abs(r.timing_error) > 2.0)
        r.cause = $sformatf("timing error %.1f samples", r.timing_error);
      else r.hit = 1;
    end
    return r;
  endfunction

  // Rounding noise of the capture buffer per SSB RE, in Y units squared:
  // 256 samples of an integer stream rounded to a multiple of 4, whose error
  // has a mean square of 3/2 in each part
  localparam real CaptureNoise = 768.0;

  // SS-SINR of the result bounds: the model's S over its N plus the capture's noise
  static function real bound_sinr(rfl_ssb_truth t);
    return t.rsrp / (t.rsrp / t.sinr + CaptureNoise / 256.0);
  endfunction

  // RSRP and SINR against the specification's four-deviation bounds, around
  // the model's S and N
  function void check_rsrp_sinr(string what, rfl_ssb_truth t, real rsrp, real sinr);
    real s = t.rsrp, rho = bound_sinr(t), n = t.rsrp / bound_sinr(t), sigma, lo, hi;
    sigma = s * $sqrt(2.0 / (254.0 * rho) + 1.0 / (4064.0 * rho * rho));
    lo = 0.89 * s - 4.0 * sigma - 1.0 / 256.0;
    hi = 1.01 * (s + 4.0 * sigma) + 1.0 / 256.0;
    if (rsrp < lo || rsrp > hi)
      rfl_log::error($sformatf("%s RSRP %.1f outside %.1f to %.1f (model %.1f)", what, rsrp, lo,
                               hi, s));
    lo = (0.89 * s - 4.0 * sigma) / (1.36 * n) - 1.0 / 64.0;
    hi = 1.01 * (s + 4.0 * sigma) / (0.64 * n) + 1.0 / 64.0;
    if (lo < 0.0) lo = 0.0;
    if (hi > 65535.0 / 64.0) hi = 65535.0 / 64.0;
    if (lo > 65535.0 / 64.0) lo = 65535.0 / 64.0;
    if (sinr < lo || sinr > hi)
      rfl_log::error($sformatf("%s SINR %.2f outside %.2f to %.2f (model %.2f, %.1f dB, with the capture's noise %.2f)",
                               what, sinr, lo, hi, t.sinr, 10.0 * $log10(t.sinr), rho));
  endfunction

  task program_search(rfl_ssb_cfg cfg, int len = 61440, bit [31:0] thresh = 32'h0010_1800,
                      bit [31:0] det = 32'h0000_4000);
    env.apb.write(REG_SSB_CFG, cfg.word());
    env.apb.read_check(REG_SSB_CFG, cfg.word(), 32'hFFFF_000F, "SSB_CFG");
    env.apb.write(REG_SEARCH_LEN, 32'(len));
    env.apb.write(REG_SEARCH_THRESH, thresh);
    env.apb.write(REG_SEARCH_DET, det);
  endtask

  // Start a search on the pairs queued in the transmitter and wait for its
  // end; returns the sample time of the first pair
  task search(int len, output longint t0, output bit ended);
    bit [31:0] value;
    longint g0;
    env.apb.read(REG_EVENTS, value);
    if (value[EV_SEARCH_DONE]) protocol("SEARCH_DONE set before the search started");
    env.apb.write(REG_SEARCH, 32'h1);
    env.apb.read(REG_SEARCH, value);
    if (value != 32'h1) protocol($sformatf("SEARCH reads 0x%08h after START", value));
    t0 = env.drv.sample_time;
    g0 = env.drv.gen_next;
    env.drv.enabled = 1;
    ended = 0;
    while (env.tx.samples.size() > 64) begin
      rfl_clock::cycles(4096);
      env.apb.read(REG_SEARCH, value);
      if (value[0]) continue;
      ended = 1;
      break;
    end
    env.drv.enabled = 0;
    rfl_clock::cycles(32);
    if (!ended) begin
      protocol($sformatf("SEARCH.START still 1 after %0d pairs", env.drv.gen_next - g0));
      env.tx.samples.delete();
      return;
    end
    if (env.drv.gen_next - g0 < len)
      protocol($sformatf("search ended after %0d pairs of a %0d-pair window",
                         env.drv.gen_next - g0, len));
    env.apb.read(REG_EVENTS, value);
    if (!value[EV_SEARCH_DONE]) protocol("SEARCH_DONE not set at the end of the search");
    env.apb.write(REG_EVENTS, 32'(1 << EV_SEARCH_DONE));
    rfl_log::info($sformatf("search ended %0d pairs after it started", env.drv.gen_next - g0));
    env.tx.samples.delete();
  endtask

  // Hardware reset, or a soft reset waited out by polling CTRL
  task reset_block(bit hardware);
    bit [31:0] value;
    int polls;
    if (hardware) env.hardware_reset();
    else begin
      env.apb.write(REG_CTRL, 32'h1);
      env.soft_reset_wait(polls);
    end
    env.apb.read_check(REG_SEARCH, 32'h0, '1, "SEARCH after a reset");
    for (int n = 0; n < 4; n++)
      env.apb.read_check(REG_PEAK0 + 12'(PEAK_STRIDE * n) + 12'h04, 32'h0, '1,
                         "PEAKn_CELL after a reset");
    env.apb.read(REG_EVENTS, value);
    if (value != 0) env.apb.write(REG_EVENTS, value);
  endtask

  function rfl_chan_cfg short_channel();
    rfl_chan_cfg ch = new();
    ch.ntaps = 4;
    ch.max_delay_samples = 8.0;
    return ch;
  endfunction

  // A cell with one burst whose SSB first_ssb has its PSS at pss_gen
  function rfl_ssb_cell burst_cell(rfl_ssb_cfg cfg, int cell_id, int unsigned seed,
                                   longint pss_gen, int first_ssb, bit [7:0] mask,
                                   rfl_chan_cfg ch = null);
    rfl_ssb_cell c = new(cell_id, seed, (ch == null) ? short_channel() : ch);
    c.hf_first = pss_gen - cfg.useful_start(first_ssb, 0);
    c.hf_bit = 0;
    c.period_hf = 4;
    c.ssb_mask = mask;
    return c;
  endfunction

  // CARRIER_PHASE of a carrier frequency, turns per sample pair times 2^32
  static function bit [31:0] phase_word(real hz);
    real turns = hz / RFL_FS_HZ;
    turns -= $floor(turns);
    return 32'(longint'($floor(turns * 4294967296.0 + 0.5)));
  endfunction

  // RBs of a carrier whose subcarrier centres lie inside the SSB's band
  function rfl_rect ssb_band_rbs(rfl_carrier c, rfl_ssb_cfg cfg);
    rfl_rect rect = new();
    real lo = cfg.sc_hz(0) - cfg.scs_hz() / 2.0, hi = cfg.sc_hz(239) + cfg.scs_hz() / 2.0;
    int first = -1, last = -1;
    for (int k = 0; k < 12 * c.nrb; k++) begin
      real f = real'(k - 6 * c.nrb) * c.scs_hz();
      if (f <= lo || f >= hi) continue;
      if (first < 0) first = k / 12;
      last = k / 12;
    end
    rect.rb0 = (first < 0) ? 0 : first;
    rect.nrb = (first < 0) ? 0 : last - first + 1;
    return rect;
  endfunction

  // Symbols of a slot starting at gen time slot_first that an SSB starting at
  // ssb_first with span ssb_len touches
  function bit [13:0] ssb_symbols(rfl_carrier c, longint slot_first, longint ssb_first,
                                  int ssb_len);
    bit [13:0] mask = 0;
    for (int l = 0; l < 14; l++)
      if (slot_first + c.sym_start(l) < ssb_first + ssb_len &&
          slot_first + c.sym_start(l + 1) > ssb_first)
        mask[l] = 1'b1;
    return mask;
  endfunction

  // A detected peak's FFO, RSRP and SINR against the specification's bounds
  function void check_detected(string what, rfl_ssb_cfg cfg, rfl_ssb_truth t,
                               rfl_search_result r, real cfo, bit ffo_bounded = 1);
    real ffo_error = r.best.ffo_hz() - cfo;
    real bound = 4.0 / (2.0 * RFL_PI * 548.0 * real'(cfg.decim()) / RFL_FS_HZ *
                        $sqrt(64.0 * bound_sinr(t))) + RFL_FS_HZ / 4294967296.0;
    rfl_log::info($sformatf("%s: N_ID %0d index %0d, HF_TIME error %.2f, FFO %.0f Hz (error %.0f, bound %.0f), RSRP %.1f SINR %.2f against %s",
                            what, r.best.nid(), r.best.index(), r.timing_error, r.best.ffo_hz(),
                            ffo_error, bound, real'(r.best.rsrp) / 256.0,
                            real'(r.best.sinr[15:0]) / 64.0, t.sprint()));
    if (rfl_tb_abs(ffo_error) > bound) begin
      if (ffo_bounded)
        rfl_log::error($sformatf("%s: FFO error %.0f Hz beyond %.0f Hz", what, ffo_error, bound));
      else
        rfl_log::info($sformatf("%s: FFO error %.0f Hz beyond the refined bound, allowed when symbol 1 or 3 is lost",
                                what, ffo_error));
    end
    check_rsrp_sinr(what, t, real'(r.best.rsrp) / 256.0, real'(r.best.sinr[15:0]) / 64.0);
  endfunction

  task start_bare();
    env.apb.idle();
    env.drv.idle();
    env.start();
    env.fw.active = 0;
  endtask
endclass

// Cell search captures of the requirement's target, FIRST to FIRST + COUNT - 1
class rfl_test_cellsearch extends rfl_test_ssb;
  int first = 0;
  int count = 13;
  int hits = 0;
  int misses = 0;
  localparam int Window = 61440;
  localparam int Extra = 30720;
  localparam real SnrDb = -3.0;

  function new(rfl_env env, string name);
    super.new(env, name);
    void'($value$plusargs("FIRST=%d", first));
    void'($value$plusargs("COUNT=%d", count));
  endfunction

  virtual task run();
    rfl_log::info($sformatf("cell search captures %0d to %0d at %.0f dB per-antenna SNR", first,
                            first + count - 1, SnrDb));
    env.watchdog.limit = 64'(count) * 64'(Window + Extra + 4000) * 15 + 2_000_000;

    // Run every capture to the end even when the protocol checks fail, so
    // that the line still reports its part of the figure
    rfl_log::max_errors = 1000;
    start_bare();
    env.hardware_reset();
    for (int n = first; n < first + count; n++) capture(n);
    rfl_log::info($sformatf("cell search captures %0d to %0d: %0d correct, %0d missed", first,
                            first + count - 1, hits, misses));
    rfl_log::info({"this line passes when every capture ran with the protocol intact; ",
                   "the figure over all 100 captures decides the target"});
    env.finish();
  endtask

  // Every valid peak against the stimulus: TIME against the nearest SSB's
  // first useful PSS sample through the mean delay, FFO against the offset
  function string peak_detail(rfl_ssb_cfg cfg, longint hf_time, rfl_ssb_truth t, real cfo);
    string text = "";
    foreach (peaks[n]) begin
      real best = 1.0e9, error;
      int nearest = 0;
      if (!peaks[n].valid()) continue;
      for (int i = 0; i < cfg.max_ssb(); i++) begin
        real pss = real'(hf_time + cfg.useful_start(i, 0)) + t.mean_delay;
        longint whole = longint'($floor(pss));
        error = real'(int'(peaks[n].time_word - 32'(whole))) - (pss - real'(whole));
        if (rfl_tb_abs(error) < rfl_tb_abs(best)) begin
          best = error;
          nearest = i;
        end
      end
      text = {text, $sformatf(" peak %0d N_ID2 %0d (truth %0d)%s, TIME error %.1f to SSB %0d, FFO error %.0f Hz, M %.3f;",
                              n, peaks[n].nid2(), t.cell_id % 3,
                              peaks[n].detected() ? $sformatf(" N_ID %0d", peaks[n].nid()) : " not detected",
                              best, nearest, peaks[n].ffo_hz() - cfo, peaks[n].metric_value())};
    end
    return (text == "") ? " no valid peak" : text;
  endfunction

  task capture(int n);
    int unsigned seed = 32'd7000 + 32'(n);
    rfl_rng rng = new(seed);
    int mu = n % 2;
    int ssb_case = (mu == 0) ? RFL_SSB_CASE_A : ((n / 2) % 2 == 0) ? RFL_SSB_CASE_B : RFL_SSB_CASE_C;
    rfl_ssb_cfg cfg = new(mu, ssb_case, rng.chance(50), 0);
    rfl_ssb_air air = new(cfg);
    rfl_ssb_cell serving;
    rfl_ssb_truth t;
    rfl_search_result r;
    int cell_id = rng.range(0, 1007);
    real cfo = (rng.uniform() * 2.0 - 1.0) * 20.0e3;
    longint hf, t0;
    real scale, noise_var;
    bit ended;
    int in_window = 0, errors_before = protocol_errors;
    string line;

    // Draw the burst so that at least one PSS lies whole in the window
    do begin
      hf = longint'(rng.range(-cfg.ssb_start(cfg.max_ssb() - 1), Window - 4096));
      in_window = 0;
      for (int i = 0; i < cfg.max_ssb(); i++)
        if (hf + cfg.ssb_start(i) >= 0 && hf + cfg.useful_start(i, 1) <= Window) in_window++;
    end while (in_window == 0);
    serving = new(cell_id, seed, short_channel());
    serving.hf_first = hf;
    serving.period_hf = 4;
    serving.ssb_mask = cfg.l8 ? 8'hFF : 8'h0F;
    air.cells.push_back(serving);
    rfl_ssb_capture::make(air, SnrDb, cfo, -40.0, Window + Extra, seed, env.tx.samples, scale,
                          noise_var);
    t = serving.truth(cfg, 0, 0, scale, 1.0, noise_var);

    reset_block(n % 2 == 0);
    program_search(cfg, Window);
    search(Window, t0, ended);
    read_peaks();
    check_peak_rules(cfg, t0, Window, 16'h1800);
    r = judge(t, t0);
    if (r.hit) hits++;
    else misses++;

    line = $sformatf("CAPTURE %0d %s seed %0d: N_ID %0d, %s, CFO %.0f Hz, HF at %.1f, %0d SSBs in the window, SS-SINR %.1f dB",
                     n, r.hit ? "HIT" : "MISS", seed, cell_id, cfg.sprint(), cfo,
                     real'(t0) + t.hf_time_exact, in_window, 10.0 * $log10(t.sinr));
    if (r.best != null)
      line = {line, $sformatf("; best detected %s, HF_TIME error %s, FFO error %.0f Hz, RSRP %.1f dB, SINR %.1f dB (truth %.1f dB)",
                              r.best.sprint(), (r.best.nid() == cell_id) ?
                              $sformatf("%.1f", r.timing_error) : "not judged",
                              r.best.ffo_hz() - cfo,
                              10.0 * $log10((real'(r.best.rsrp) / 256.0 + 1.0e-9) / t.rsrp),
                              10.0 * $log10(real'(r.best.sinr[15:0]) / 64.0 + 1.0e-9),
                              10.0 * $log10(t.sinr))};
    else line = {line, $sformatf("; %s", peaks[0].sprint())};
    if (!r.hit) line = {line, $sformatf("; cause: %s, model SS-SINR %.1f dB;%s", r.cause,
                                        10.0 * $log10(t.sinr), peak_detail(cfg, t0 + hf, t, cfo))};
    if (protocol_errors != errors_before) line = {line, "; protocol error"};
    rfl_log::info(line);
    if (!ended) rfl_log::info("the search did not end, so its capture counts as a miss");
  endtask
endclass

// Directed searches: a weak early cell, half-subcarrier offsets
class rfl_test_search_directed extends rfl_test_ssb;
  int which;

  function new(rfl_env env, string name, int which);
    super.new(env, name);
    this.which = which;
  endfunction

  virtual task run();
    env.watchdog.limit = 64'd6_000_000;
    start_bare();
    env.hardware_reset();
    if (which == 0) weak_early();
    else if (which == 1) begin
      half_subcarrier(7.4e3, 1);
      half_subcarrier(-7.6e3, 2);
    end else if (which == 2) begin
      half_subcarrier(14.8e3, 3, 1);
      half_subcarrier(-15.2e3, 4, 1);
    end else if (which <= 4) carrier_search(which - 3);
    else adjacent_search(which - 5);
    env.finish();
  endtask

  // A 3.5 GHz carrier phase on every SSB symbol: the PBCH-DMRS phase that
  // refines the FFO must come after the carrier-phase rotation
  task carrier_search(int mu);
    rfl_ssb_cfg cfg = new(mu, (mu == 0) ? RFL_SSB_CASE_A : RFL_SSB_CASE_C, 0, 0);
    rfl_ssb_air air = new(cfg);
    rfl_ssb_cell c = burst_cell(cfg, 211 + 400 * mu, 720 + mu, 21000, 1, 8'h0F);
    bit [31:0] word = phase_word(3.5e9);
    rfl_ssb_truth t;
    rfl_search_result r;
    longint t0;
    real scale, noise_var, cfo = (mu == 0) ? 2300.0 : -4100.0;
    bit ended;
    string what = $sformatf("carrier phase 0x%08h, %0d kHz SSB", word, mu ? 30 : 15);

    // Commit the word with the grid stopped
    env.apb.write(REG_CARRIER_PHASE, word);
    env.commit_now();
    env.apb.read_check(REG_CARRIER_PHASE_ACT, word, '1, "CARRIER_PHASE_ACT");
    program_search(cfg);

    // Each SSB symbol turned by the word times the sample time of its useful part
    c.carrier_phase = word;
    c.time_base = env.drv.sample_time;
    air.cells.push_back(c);
    rfl_ssb_capture::make(air, 6.0, cfo, -40.0, 61440 + 30720, 730 + mu, env.tx.samples, scale,
                          noise_var);
    t = c.truth(cfg, 0, 1, scale, 1.0, noise_var);
    rfl_log::info($sformatf("%s, offset %.0f Hz: %s", what, cfo, t.sprint()));
    search(61440, t0, ended);
    if (t0 != c.time_base) rfl_log::error("testbench: search started at another sample time");
    read_peaks();
    foreach (peaks[n]) rfl_log::info(peaks[n].sprint());
    check_peak_rules(cfg, t0, 61440, 16'h1800);
    r = judge(t, t0);
    if (!r.hit) rfl_log::error($sformatf("%s: cell not found: %s", what, r.cause));
    else check_detected(what, cfg, t, r, cfo);
  endtask

  // PDSCH 10 dB above the SSB per RE in the RBs on both sides of the SSB, in
  // the other numerology, through the whole capture
  task adjacent_search(int mu);
    rfl_carrier c = carrier(1 - mu, (mu == 0) ? 51 : 106, 0);
    rfl_ssb_cfg cfg = new(mu, (mu == 0) ? RFL_SSB_CASE_A : RFL_SSB_CASE_C, 0,
                          (mu == 0) ? 600 : -600);
    rfl_ssb_air air = new(cfg);
    rfl_ssb_cell ssb_cell;
    rfl_ssb_truth t;
    rfl_search_result r;
    rfl_rect band = ssb_band_rbs(c, cfg);
    rfl_chan_cfg ch = new();
    longint t0, base = env.tx.sample_count, pss = 20000;
    real cfo = 1500.0;
    int slots = (61440 + 30720) / c.slot_len();
    bit ended;
    string what = $sformatf("%0d kHz SSB beside %0d kHz PDSCH 10 dB above it", mu ? 30 : 15,
                            mu ? 15 : 30);

    // The SSB's ssb_cell, 10 dB below the PDSCH
    ssb_cell = burst_cell(cfg, 388 + mu, 740 + mu, base + pss, 0, 8'h01);
    ssb_cell.gain_db = -10.0;
    air.cells.push_back(ssb_cell);
    env.tx.air = air;
    env.tx.grid_ssb = 0;

    // PDSCH on every RB, the SSB's rectangle rate-matched out where it lies
    ch.snr_db = 20.0;
    ch.ntaps = 2;
    ch.max_delay_samples = 3.0;
    ch.level_dbfs = -30.0;
    ch.cfo_hz = cfo;
    env.job_gen.pct_pending = 0;
    env.job_gen.pct_ssb = 0;
    env.job_gen.pct_coreset = 0;
    env.job_gen.pct_rm = 0;
    env.job_gen.pct_type_b = 0;
    for (int s = 0; s < slots; s++) begin
      rfl_job job = env.job_gen.random_job(c, 0, s, 8'(s + 1));
      for (int rb = 0; rb < c.nrb; rb++) job.alloc[rb] = 1'b1;
      env.job_gen.fit_segments(c, job);
      job.pdsch_sym = 14'h3FFF;
      job.dmrs_sym = 14'h0004;
      job.ssb = new(band.rb0, band.nrb, ssb_symbols(c, base + longint'(s) * c.slot_len(),
                                                    ssb_cell.hf_first + cfg.ssb_start(0),
                                                    cfg.ssb_span(0)));
      if (job.ssb.sym == 0) job.ssb.nrb = 0;
      ch.seed = 750 + 16 * mu + s;
      ch.keep_paths = (s > 0);
      env.tx.gen_slot(c, 0, s, job, ch);
    end
    t = ssb_cell.truth(cfg, 0, 0, env.tx.last_scale, 1.0, $pow(10.0, -ch.snr_db / 10.0));
    rfl_log::info($sformatf("%s, SSB RBs %0d to %0d of %0d: %s", what, band.rb0,
                            band.rb0 + band.nrb - 1, c.nrb, t.sprint()));
    program_search(cfg);
    search(61440, t0, ended);
    read_peaks();
    foreach (peaks[n]) rfl_log::info(peaks[n].sprint());
    check_peak_rules(cfg, t0, 61440, 16'h1800);
    r = judge(t, t0 - base);
    if (!r.hit) rfl_log::error($sformatf("%s: ssb_cell not found: %s", what, r.cause));
    else check_detected(what, cfg, t, r, cfo);
    env.tx.air = null;
  endtask

  // A weak cell whose PSS ends 40 us before the strongest cell's
  task weak_early();
    rfl_ssb_cfg cfg = new(0, RFL_SSB_CASE_A, 0, 0);
    rfl_ssb_air air = new(cfg);
    rfl_ssb_cell weak_cell, strong_cell;
    rfl_ssb_truth t_weak, t_strong;
    rfl_search_result r;
    longint pss = 20000, t0;
    real scale, noise_var;
    bit ended;
    weak_cell = burst_cell(cfg, 121, 501, pss, 0, 8'h01);
    strong_cell = burst_cell(cfg, 860, 502, pss + 1229, 0, 8'h01);
    weak_cell.gain_db = -8.0;
    air.cells.push_back(weak_cell);
    air.cells.push_back(strong_cell);
    rfl_ssb_capture::make(air, 10.0, 1500.0, -40.0, 61440 + 30720, 503, env.tx.samples, scale,
                          noise_var);
    t_weak = weak_cell.truth(cfg, 0, 0, scale, 1.0, noise_var);
    t_strong = strong_cell.truth(cfg, 0, 0, scale, 1.0, noise_var);
    rfl_log::info($sformatf("weak cell %s", t_weak.sprint()));
    rfl_log::info($sformatf("strong cell %s", t_strong.sprint()));
    program_search(cfg);
    search(61440, t0, ended);
    read_peaks();
    foreach (peaks[n]) rfl_log::info(peaks[n].sprint());
    check_peak_rules(cfg, t0, 61440, 16'h1800);
    r = judge(t_strong, t0);
    if (!r.hit) rfl_log::error($sformatf("strongest cell not found: %s", r.cause));
    else rfl_log::info($sformatf("strongest cell detected, HF_TIME error %.1f", r.timing_error));
    if (r.best != null && r.best.n != 0)
      rfl_log::error($sformatf("the best-ranked peak is not the strongest cell's (%s)",
                               peaks[0].sprint()));
  endtask

  // Offsets near half a subcarrier of a 15 kHz (case A) or 30 kHz (case C) SSB,
  // measured and detected
  task half_subcarrier(real cfo, int seed, int mu = 0);
    rfl_ssb_cfg cfg = new(mu, (mu == 0) ? RFL_SSB_CASE_A : RFL_SSB_CASE_C, 0, 0);
    rfl_ssb_air air = new(cfg);
    rfl_ssb_cell c = burst_cell(cfg, (17 + 300 * seed) % 1008, 600 + seed, 21000, 1, 8'h0F);
    rfl_ssb_truth t;
    rfl_search_result r;
    longint t0;
    real scale, noise_var, ffo_error, bound;
    bit ended;
    reset_block(seed % 2 == 0);
    air.cells.push_back(c);
    rfl_ssb_capture::make(air, 6.0, cfo, -40.0, 61440 + 30720, 610 + seed, env.tx.samples,
                          scale, noise_var);
    t = c.truth(cfg, 0, 1, scale, 1.0, noise_var);
    rfl_log::info($sformatf("offset %.0f Hz: %s", cfo, t.sprint()));
    program_search(cfg);
    search(61440, t0, ended);
    read_peaks();
    check_peak_rules(cfg, t0, 61440, 16'h1800);
    r = judge(t, t0);
    if (!r.hit) begin
      rfl_log::error($sformatf("offset %.0f Hz: cell not found: %s", cfo, r.cause));
      return;
    end
    ffo_error = r.best.ffo_hz() - cfo;
    rfl_log::info($sformatf("offset %.0f Hz: FFO %.0f Hz, error %.0f Hz, HF_TIME error %.1f",
                            cfo, r.best.ffo_hz(), ffo_error, r.timing_error));
    bound = 4.0 / (2.0 * RFL_PI * 548.0 * real'(cfg.decim()) / RFL_FS_HZ *
                   $sqrt(64.0 * bound_sinr(t))) + RFL_FS_HZ / 4294967296.0;
    if (rfl_tb_abs(ffo_error) > bound)
      rfl_log::error($sformatf("offset %.0f Hz: FFO error %.0f Hz beyond %.0f Hz", cfo, ffo_error,
                               bound));
  endtask
endclass

// Resets alone and in mid-search, with an APB access and a pair in the first
// cycle after each
class rfl_test_ssb_reset extends rfl_test_ssb;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  // A capture with a strong cell for the search after each reset
  function rfl_ssb_truth queue_capture(rfl_ssb_cfg cfg, int seed, output real scale);
    rfl_ssb_air air = new(cfg);
    rfl_ssb_cell c = burst_cell(cfg, 3 * seed + 1, 900 + seed, 15000 + 1000 * seed, 0, 8'h03);
    real noise_var;
    air.cells.push_back(c);
    env.tx.samples.delete();
    rfl_ssb_capture::make(air, 10.0, -3000.0, -40.0, 61440 + 30720, 910 + seed, env.tx.samples,
                          scale, noise_var);
    return c.truth(cfg, 0, 0, scale, 1.0, noise_var);
  endfunction

  task expect_found(rfl_ssb_cfg cfg, rfl_ssb_truth t, string what);
    longint t0;
    bit ended;
    rfl_search_result r;
    program_search(cfg);
    search(61440, t0, ended);
    read_peaks();
    check_peak_rules(cfg, t0, 61440, 16'h1800);
    r = judge(t, t0);
    if (!r.hit) rfl_log::error($sformatf("search after %s: %s", what, r.cause));
    else rfl_log::info($sformatf("search after %s finds N_ID %0d, HF_TIME error %.1f", what,
                                 t.cell_id, r.timing_error));
  endtask

  // Release rst_n, then an APB read and a pair in the first cycle after the second edge
  task hardware_reset_first_cycle();
    bit [31:0] value;
    rfl_clock::to_fall();
    env.sys.rst_n = 1'b0;
    env.apb.idle();
    env.drv.idle();
    rfl_clock::cycles(20);
    env.sys.rst_n = 1'b1;
    env.drv.sample_time = 0;
    rfl_clock::cycles(2);
    env.apb.lock.get();
    env.apb.vif.psel = 1'b1;
    env.apb.vif.penable = 1'b0;
    env.apb.vif.pwrite = 1'b0;
    env.apb.vif.paddr = REG_ID;
    env.in_vif.valid = 1'b1;
    {env.in_vif.a1_q, env.in_vif.a1_i, env.in_vif.a0_q, env.in_vif.a0_i} = {48'h0, 16'd16384};
    env.drv.sample_time++;
    rfl_clock::to_fall();
    env.in_vif.valid = 1'b0;
    env.apb.vif.penable = 1'b1;
    rfl_clock::to_sample();
    if (env.apb.vif.pready !== 1'b1 || env.apb.vif.prdata !== RFL_ID_VALUE)
      rfl_log::error($sformatf("ID read right after the hardware reset: PREADY %b, PRDATA 0x%08h",
                               env.apb.vif.pready, env.apb.vif.prdata));
    rfl_clock::to_fall();
    env.apb.vif.psel = 1'b0;
    env.apb.vif.penable = 1'b0;
    env.apb.lock.put();
    rfl_clock::cycles(40);
    env.apb.read(REG_DC_EST0, value);
    if (value[15:0] == 0) rfl_log::error("the pair of the first cycle after rst_n did not reach the DC estimate");
    env.apb.read_check(REG_SAMPLE_TIME, 32'h1, '1, "SAMPLE_TIME after the first pair");
  endtask

  // Soft reset with CTRL polled and a pair in every read cycle
  task soft_reset_first_cycle();
    bit [31:0] value;
    int polls;
    env.apb.write(REG_CTRL, 32'h1);
    env.soft_reset_poll_with_pairs({48'h0, 16'd16384}, polls);
    rfl_clock::cycles(40);
    env.apb.read(REG_DC_EST0, value);
    if (value[15:0] == 0) rfl_log::error("the pair of the first cycle after the soft reset did not reach the DC estimate");
    rfl_log::info($sformatf("soft reset ended after %0d polls", polls));
  endtask

  task expect_cleared(string what);
    bit [31:0] value;
    env.apb.read_check(REG_SEARCH, 32'h0, '1, {"SEARCH after ", what});
    env.apb.read(REG_EVENTS, value);
    if (value[EV_SEARCH_DONE]) rfl_log::error({"SEARCH_DONE set by a search that ", what, " ended"});
    if (value != 0) env.apb.write(REG_EVENTS, value);
    for (int n = 0; n < 4; n++)
      for (int r = 0; r < 7; r++)
        env.apb.read_check(REG_PEAK0 + 12'(PEAK_STRIDE * n + 4 * r), 32'h0, '1,
                           {"PEAK register after ", what});
  endtask

  virtual task run();
    rfl_ssb_cfg cfg15 = new(0, RFL_SSB_CASE_A, 0, 0);
    rfl_ssb_cfg cfg30 = new(1, RFL_SSB_CASE_C, 0, 0);
    rfl_ssb_truth t;
    real scale;
    longint t0;
    bit [31:0] value;
    env.watchdog.limit = 64'd10_000_000;
    start_bare();

    rfl_log::info("hardware reset alone");
    hardware_reset_first_cycle();
    expect_cleared("the hardware reset");
    t = queue_capture(cfg15, 1, scale);
    expect_found(cfg15, t, "the hardware reset");

    rfl_log::info("soft reset alone");
    soft_reset_first_cycle();
    expect_cleared("the soft reset");
    t = queue_capture(cfg30, 2, scale);
    expect_found(cfg30, t, "the soft reset");

    rfl_log::info("soft reset in mid-search");
    t = queue_capture(cfg15, 3, scale);
    program_search(cfg15);
    env.apb.write(REG_SEARCH, 32'h1);
    env.drv.enabled = 1;
    rfl_clock::cycles(30000 * 15);
    env.drv.enabled = 0;
    env.tx.samples.delete();
    soft_reset_first_cycle();
    expect_cleared("a soft reset");
    t = queue_capture(cfg15, 4, scale);
    expect_found(cfg15, t, "a soft reset in mid-search");

    rfl_log::info("hardware reset in mid-search");
    t = queue_capture(cfg30, 5, scale);
    program_search(cfg30);
    env.apb.write(REG_SEARCH, 32'h1);
    env.drv.enabled = 1;
    rfl_clock::cycles(40000 * 15);
    env.drv.enabled = 0;
    env.tx.samples.delete();
    hardware_reset_first_cycle();
    expect_cleared("a hardware reset");
    env.apb.read_check(REG_SSB_CFG, 32'h0, '1, "SSB_CFG after the hardware reset");
    t = queue_capture(cfg30, 6, scale);
    expect_found(cfg30, t, "a hardware reset in mid-search");
    env.finish();
  endtask
endclass

// Connected mode: serving cell, neighbours, PBCH output and measurements.
// Occasion 0 follows the grid start and is not checked.
class rfl_test_connected extends rfl_test_ssb;
  localparam int Mixed30On15 = 0;
  localparam int Mixed15On30 = 1;
  localparam int Overlap = 2;
  localparam int Neighbours = 3;
  localparam int CtrlHold = 4;
  localparam int CpGap = 5;
  localparam int PbchReset = 6;
  localparam int Adjacent30On15 = 7;
  localparam int Adjacent15On30 = 8;
  localparam int StrongNeighbour = 9;

  int mode;
  rfl_carrier c;
  rfl_ssb_cfg cfg;
  rfl_ssb_air air;
  rfl_ssb_cell serving;
  rfl_ssb_cell nbr[$];
  int nbr_offset[2][4];
  bit [3:0] nbr_enabled = 0;
  int index = 1;
  int occasions = 3;
  int share = 0;
  real snr_db = 20.0;
  real level_dbfs = -30.0;
  real serving_gain_db = 0.0;
  real nbr_gain_db[4] = '{-2.0, -4.0, -6.0, -8.0};
  longint time_offset;
  int tag_of[int];
  int meas_count[5];
  int measured_at[5][$];
  bit [105:0] alloc;
  rfl_rect job_ssb;
  int pbch_dropped_at = 0;
  int planned;
  bit [31:0] rsrp_before[int];
  bit valid_before[int];
  bit serving_skipped[int];

  function new(rfl_env env, string name, int mode);
    super.new(env, name);
    this.mode = mode;
    job_ssb = new();
  endfunction

  function real gain_lin();
    return $pow(2.0, real'(env.gain)) / 16.0;
  endfunction

  // Scenario of each test
  function void scenario();
    int sc_lo, sc_hi;
    case (mode)
      Mixed30On15: begin
        c = carrier(0, 106, 4);
        cfg = new(1, RFL_SSB_CASE_C, 0, -600);
        ssb_rectangle();
      end
      Mixed15On30: begin
        c = carrier(1, 51, 4);
        cfg = new(0, RFL_SSB_CASE_A, 0, 600);
      end
      Overlap: begin
        c = carrier(0, 52, 0);
        cfg = new(0, RFL_SSB_CASE_A, 0, 2 * (12 * 10 + 120 - 6 * 52));
        job_ssb.rb0 = 10;
        job_ssb.nrb = 20;
        job_ssb.sym = 14'h0F00;
        occasions = 2;
      end
      Neighbours: begin
        c = carrier(1, 51, 0);
        cfg = new(1, RFL_SSB_CASE_C, 0, 0);
        index = 0;
        occasions = 6;
        share = 1;
        nbr_enabled = 4'hF;
        nbr_offset[0] = '{0, 2, -3, 5};
        nbr_offset[1] = '{0, 2, -3, 5};
      end
      Adjacent30On15, Adjacent15On30: begin
        // PDSCH 10 dB above the SSB per RE in the RBs next to its rectangle
        c = (mode == Adjacent30On15) ? carrier(0, 106, 4) : carrier(1, 51, 4);
        if (mode == Adjacent30On15) cfg = new(1, RFL_SSB_CASE_C, 0, -600);
        else cfg = new(0, RFL_SSB_CASE_A, 0, 600);
        ssb_rectangle();
        occasions = 1;
        serving_gain_db = -10.0;
        snr_db = 30.0;
      end
      StrongNeighbour: begin
        c = carrier(1, 51, 0);
        cfg = new(1, RFL_SSB_CASE_C, 0, 0);
        index = 0;
        occasions = 1;
        nbr_enabled = 4'h1;
        nbr_offset[0] = '{0, 0, 0, 0};
        nbr_offset[1] = '{0, 0, 0, 0};
        nbr_gain_db[0] = 10.0;

        // Keep the input 16 dB lower, so that the stronger cell's SSB clips
        // neither the ingress output nor the capture buffer while the rule
        // still sets the exponent above its floor of 3
        level_dbfs = -46.0;
      end
      CtrlHold, PbchReset: begin
        c = carrier(1, 51, 0);
        cfg = new(1, RFL_SSB_CASE_C, 0, 0);
        if (mode == PbchReset) occasions = 2;
      end
      default: begin
        // A neighbour takes priority on every occasion, because the serving
        // cell alone would take every SSB job at 30 kHz
        c = carrier(1, 51, 0);
        cfg = new(1, RFL_SSB_CASE_C, 0, 0);
        index = 0;
        occasions = 4;
        share = 1;
        nbr_enabled = 4'hF;
        nbr_offset[0] = '{-300, -120, -40, -10};
        nbr_offset[1] = '{0, 15, 50, 160};
      end
    endcase

    // PDSCH on every RB at least 2 MHz clear of the SSB, or on all with rate
    // matching. The half-band chain's stopband is not specified, so a closer
    // PDSCH would leak into the SSB's edge subcarriers by an unknown amount.
    alloc = 0;
    for (int r = 0; r < c.nrb; r++) begin
      real lo_hz = real'(12 * r - 6 * c.nrb) * c.scs_hz() - 2.0e6;
      real hi_hz = real'(12 * r + 12 - 6 * c.nrb) * c.scs_hz() + 2.0e6;
      if (job_ssb.nrb > 0 || hi_hz < cfg.sc_hz(0) - cfg.scs_hz() || lo_hz > cfg.sc_hz(239) + cfg.scs_hz())
        alloc[r] = 1;
    end

    // Keep the PDSCH off the carrier's centre RBs, whose symbol 0 after a
    // slot without a job fails the data bounds for a reason outside the SSB path
    for (int r = c.nrb / 2 - 1; r <= c.nrb / 2 + 1; r++) alloc[r] = 0;
  endfunction

  // SSB rectangle in the carrier's RBs and symbols, from the RB of SSB
  // subcarrier 0 over the SSB's width and the symbols its four span
  function void ssb_rectangle();
    longint first = cfg.ssb_start(index);
    job_ssb = ssb_band_rbs(c, cfg);
    job_ssb.sym = ssb_symbols(c, longint'(slot_of(first)) * c.slot_len(), first,
                              cfg.ssb_span(index));
  endfunction

  function int slot_of(longint gen);
    return int'(gen / c.slot_len());
  endfunction

  function longint pss_gen(int o);
    return longint'(o) * RFL_HALF_FRAME + cfg.useful_start(index, 0);
  endfunction

  // Cells on the air: serving, and neighbours whose offsets change per half frame
  function void build_air(int unsigned seed);
    rfl_chan_cfg ch = short_channel();
    air = new(cfg);
    serving = new(env.rng.range(0, 1007), seed, ch);
    serving.hf_first = 0;
    serving.period_hf = 1;
    serving.ssb_mask = 8'(1 << index);
    serving.gain_db = serving_gain_db;
    air.cells.push_back(serving);
    for (int j = 0; j < 4; j++) begin
      if (!nbr_enabled[j]) continue;
      for (int parity = 0; parity < 2; parity++) begin
        rfl_ssb_cell n = new(env.rng.range(0, 1007), seed + 10 * j + parity + 1, ch);
        if (parity == 1) n.cell_id = nbr[$].cell_id;
        n.hf_first = longint'(parity) * RFL_HALF_FRAME + nbr_offset[parity][j];
        n.period_hf = 2;
        n.hf_bit = parity;
        n.ssb_mask = serving.ssb_mask;
        n.gain_db = nbr_gain_db[j];
        nbr.push_back(n);
        air.cells.push_back(n);
      end
    end
    env.tx.air = air;
    env.tx.grid_ssb = 0;
  endfunction

  virtual task program_connected(int parity);
    bit [31:0] serv = 0;
    serv[9:0] = serving.cell_id[9:0];
    serv[18:16] = index[2:0];
    serv[19] = 1'b0;
    serv[22:20] = 3'd0;
    serv[31] = 1'b1;
    env.apb.write(REG_SSB_CFG, cfg.word());
    env.apb.write(REG_SSB_SHARE, 32'(share));
    for (int j = 0; j < 4; j++) begin
      bit [31:0] cell_reg = 0;
      if (nbr_enabled[j]) begin
        cell_reg[9:0] = nbr[2 * j].cell_id[9:0];
        cell_reg[31] = 1'b1;
      end
      env.apb.write(REG_NBR_CELL0 + 12'(8 * j), cell_reg);
    end
    program_offsets(parity);
    env.apb.write(REG_SSB_SERV, serv);
  endtask

  task program_offsets(int parity);
    for (int j = 0; j < 4; j++)
      env.apb.write(REG_NBR_OFFSET0 + 12'(8 * j), {16'h0, 16'(nbr_offset[parity][j])});
  endtask

  // Plans with a job in the slot of every occasion's serving PSS
  function void plan_slots();
    int last = slot_of(pss_gen(occasions)) + 1;
    rfl_chan_cfg ch;
    env.job_gen.pct_pending = 0;
    env.job_gen.pct_ssb = 0;
    env.job_gen.pct_coreset = 0;
    env.job_gen.pct_rm = 0;
    env.job_gen.pct_type_b = 0;
    for (int s = 0; s <= last; s++) begin
      rfl_slot_plan p;
      ch = new();
      ch.snr_db = snr_db;
      ch.ntaps = 2;
      ch.max_delay_samples = 3.0;
      ch.level_dbfs = level_dbfs;
      ch.seed = env.rng.next32();
      p = env.add_plan(c, null, ch);
      for (int o = 1; o <= occasions; o++) begin
        if (slot_of(pss_gen(o)) != s) continue;
        void'(env.random_job(p));
        p.job.alloc = alloc;
        env.job_gen.fit_segments(c, p.job);
        p.job.pdsch_sym = 14'h3FFF;
        p.job.dmrs_sym = 14'h0004;
        p.job.ssb = job_ssb.copy();
        p.job.pbch = 1;
        tag_of[o] = int'(p.job.tag);
      end
    end
    planned = last + 1;
  endfunction

  // Bring-up of the environment with the SSB registers set before the grid starts
  task bring_up_connected();
    env.apb.idle();
    env.drv.idle();
    env.planned = planned;
    env.start();
    env.hardware_reset();
    env.configure(c);
    program_connected(0);
    while (env.gen_seq < env.lookahead + 1) rfl_clock::cycles(64);
    env.new_epoch();
    env.start_grid(0);
    env.drv.enabled = 1;
    time_offset = env.sample_time_of(0);
  endtask

  virtual task run();
    env.allowed_events[EV_SSB_MEAS] = 1;
    if (mode == CtrlHold || mode == PbchReset) env.allowed_events[EV_PBCH_DROP] = 1;
    if (mode == CpGap || mode == Neighbours || mode == StrongNeighbour) begin
      env.allowed_events[EV_SSB_SKIPPED] = 1;
      env.allowed_events[EV_PBCH_DROP] = 1;
    end
    scenario();
    build_air(env.seed * 16 + 5);
    plan_slots();
    env.watchdog.limit = 64'(occasions + 3) * RFL_HALF_FRAME * 15;
    rfl_log::info($sformatf("%s: carrier %0d kHz %0d RB, %s, serving N_ID %0d index %0d, %0d occasions",
                            name, c.mu ? 30 : 15, c.nrb, cfg.sprint(), serving.cell_id, index,
                            occasions));
    foreach (nbr[i])
      rfl_log::info($sformatf("neighbour %0d: N_ID %0d, %.0f dB, PSS offset %0d in %s half frames",
                              i / 2, nbr[i].cell_id, nbr[i].gain_db, nbr_offset[i % 2][i / 2],
                              (i % 2) ? "odd" : "even"));
    bring_up_connected();
    if (mode == CtrlHold) fork hold_through(1); join_none
    for (int o = 0; o <= occasions; o++)
      if (mode == PbchReset && o == 1) reset_in_pbch(o);
      else occasion(o);
    env.drain();
    if (mode == CtrlHold) begin
      expect_event(EV_PBCH_DROP);
      if (pbch_dropped_at == 0) rfl_log::error("the hold did not cut a PBCH packet");
    end
    if (mode == Neighbours || mode == CpGap) check_share_bound();
    if (mode == CtrlHold) meas_after_soft_reset();
    env.finish();
  endtask

  // Every MEAS word reads 0 after a soft reset
  task meas_after_soft_reset();
    int polls;
    env.soft_reset_start();
    env.soft_reset_wait(polls);
    expect_meas_cleared();
  endtask

  task expect_meas_cleared();
    for (int m = 0; m < 5; m++)
      for (int r = 0; r < 4; r++)
        env.apb.read_check(REG_MEAS0 + 12'(MEAS_STRIDE * m + 4 * r), 32'h0, '1,
                           $sformatf("MEAS%0d word %0d after a soft reset", m, r));
    rfl_log::info("MEAS registers read 0 after the soft reset");
  endtask

  // Soft reset with TREADY held inside a PBCH packet of occasion o, then
  // SEARCH.START during the reset, a CTRL read and a pair in the first cycle
  // after it, and the grid started again before the next occasion
  task reset_in_pbch(int o);
    rfl_cs_packet open = null;
    bit [63:0] held;
    bit [31:0] value;
    int beats_before = 0, polls;

    // Hold the control stream inside a PBCH packet
    env.wait_gen(longint'(o) * RFL_HALF_FRAME);
    for (int i = 0; i < 200000; i++) begin
      if (env.ctrl_sink.open != null && env.ctrl_sink.open.kind == CS_KIND_PBCH &&
          env.ctrl_sink.open.beats.size() >= 20)
        break;
      rfl_clock::cycles(8);
    end
    env.ctrl_sink.hold_low = 1;
    rfl_clock::cycles(4);
    rfl_clock::to_sample();
    for (int i = 0; i < 4096 && env.ctrl_vif.tvalid !== 1'b1; i++) rfl_clock::cycles(1);
    if (env.ctrl_sink.open == null || env.ctrl_sink.open.kind != CS_KIND_PBCH ||
        env.ctrl_vif.tvalid !== 1'b1) begin
      rfl_log::error($sformatf("occasion %0d: no PBCH packet open with a beat presented", o));
    end else begin
      open = env.ctrl_sink.open;
      held = env.ctrl_vif.tdata;
      beats_before = open.beats.size();
      rfl_log::info($sformatf("control stream held in %s after %0d beats", open.name(),
                              beats_before));
    end

    // Soft reset while the beat is held
    env.pause_driver();
    env.soft_reset_start();
    env.wait_cycles(300);
    env.apb.read(REG_CTRL, value);
    if (!value[CTRL_SOFT_RESET]) rfl_log::error("soft reset ended while a PBCH beat was held");
    if (open != null && (env.ctrl_vif.tvalid !== 1'b1 || env.ctrl_vif.tdata !== held))
      rfl_log::error("held PBCH beat withdrawn or changed during the soft reset");

    // Start a search during the soft reset, which has no effect
    env.apb.write(REG_SEARCH, 32'h1);
    env.apb.read_check(REG_SEARCH, 32'h0, '1, "SEARCH after SEARCH.START during the soft reset");

    // Release: the held beat, one abort beat, then the reset ends
    env.ctrl_sink.hold_low = 0;
    env.soft_reset_poll_with_pairs(64'h0, polls);
    rfl_log::info($sformatf("soft reset ended after %0d polls", polls));
    if (open != null) begin
      if (open.beats.size() != beats_before + 2 || !open.closed || !open.aborted)
        rfl_log::error($sformatf("%s: %0d beats after the release, closed %0d, aborted %0d; expected the held beat and one abort beat",
                                 open.name(), open.beats.size() - beats_before, open.closed,
                                 open.aborted));
      else if (open.beats[beats_before].tdata != held)
        rfl_log::error("the first beat after the release is not the held one");
      else if (open.beats[$].tuser[10:9] != open.kind[1:0] || open.beats[$].tag() != open.tag)
        rfl_log::error("abort beat without the PBCH packet's kind and tag");
      else rfl_log::info($sformatf("%s closed by the held beat and one abort beat", open.name()));
    end
    if (!env.ctrl_sink.idle()) rfl_log::error("control packet open after the soft reset");

    // Results cleared, no search run
    expect_meas_cleared();
    foreach (meas_count[m]) meas_count[m] = 0;
    env.apb.read_check(REG_SEARCH, 32'h0, '1, "SEARCH after the soft reset");
    env.apb.read(REG_EVENTS, value);
    if (value[EV_SEARCH_DONE]) rfl_log::error("SEARCH_DONE set after SEARCH.START during the soft reset");

    // Start the grid again two slots before the next occasion
    env.drv.paused = 0;
    env.new_epoch();
    env.start_grid(slot_of(pss_gen(o + 1)) - 2);
    time_offset = env.sample_time_of(0);
  endtask

  // Wait for an occasion's results and check them
  task occasion(int o);
    int seq = slot_of(pss_gen(o));
    env.wait_slot(seq + 1, 0.6);
    if (mode == CpGap) program_offsets((o + 1) % 2);
    check_meas(o);
    if (o >= 1 && tag_of.exists(o)) check_pbch(o, 8'(tag_of[o]));
  endtask

  // A job without JOB_FLAGS.PBCH, or whose slot holds no occasion, sends no
  // PBCH packet
  task expect_no_pbch(int o, bit [7:0] tag, string why = "without JOB_FLAGS.PBCH");
    rfl_cs_packet list[$];
    env.ctrl_sink.find(CS_KIND_PBCH, tag, list);
    if (list.size() != 0)
      rfl_log::error($sformatf("occasion %0d: %0d PBCH packets of tag %0d %s", o, list.size(),
                               tag, why));
    else rfl_log::info($sformatf("occasion %0d: no PBCH packet of tag %0d, as the job asks", o,
                                 tag));
  endtask

  // Other cells' power on a cell's SSS REs in its own SSS window, the
  // interference of SS-SINR, from the model's transform of their signals
  function real interference(rfl_ssb_cell own, int o, int m);
    longint sss = pss_gen(o) + cfg.useful_start(index, 2) - cfg.useful_start(index, 0);
    if (m > 0) sss += nbr_offset[o % 2][m - 1];
    return air.sss_interference(own, sss);
  endfunction

  // Share of the PBCH REs' power that comes from other cells whose symbols
  // end inside the window or less than D samples before the useful part
  virtual function real misaligned_share(int o);
    real own = serving.sss_power(cfg), other = 0.0, misaligned = 0.0;
    int cp = cfg.cp_len(cfg.first_symbol(index) + 1);
    foreach (air.cells[i]) begin
      rfl_ssb_cell other_cell = air.cells[i];
      longint offset;
      if (other_cell == serving) continue;
      if (other_cell.period_hf == 2 && (o % 2) != other_cell.hf_bit) continue;
      offset = ((other_cell.hf_first % RFL_HALF_FRAME) + RFL_HALF_FRAME) % RFL_HALF_FRAME;
      if (offset > RFL_HALF_FRAME / 2) offset -= RFL_HALF_FRAME;
      other += other_cell.sss_power(cfg);
      if (offset < 0 || offset > cp - cfg.decim()) misaligned += other_cell.sss_power(cfg);
    end
    return misaligned / (own + other + $pow(10.0, -snr_db / 10.0));
  endfunction

  // MEAS registers of the serving cell and the neighbours after occasion o
  task check_meas(int o);
    bit [31:0] t_word, rsrp, sinr, status;
    rfl_ssb_cell cell_of[5];
    int count, posted;
    cell_of[0] = serving;
    for (int j = 0; j < 4; j++) cell_of[j+1] = nbr_enabled[j] ? nbr[2 * j + (o % 2)] : null;
    for (int m = 0; m < 5; m++) begin
      bit [11:0] base = REG_MEAS0 + 12'(MEAS_STRIDE * m);
      rfl_ssb_truth t;
      real noise_var, rsrp_db, sinr_db, truth_time;
      if (cell_of[m] == null) continue;
      env.apb.read(base + 12'h0, t_word);
      env.apb.read(base + 12'h4, rsrp);
      env.apb.read(base + 12'h8, sinr);
      env.apb.read(base + 12'hC, status);
      count = int'(status[15:0]);
      posted = (count - meas_count[m] + 65536) % 65536;
      if (m == 0) begin
        rsrp_before[o + 1] = rsrp;
        valid_before[o + 1] = status[31];
      end
      meas_count[m] = count;
      if (o == 0) continue;
      // With SSB_SHARE set a neighbour may go first and push the serving cell out
      if (m == 0 && posted == 0 && status[16] && share > 0) begin
        serving_skipped[o] = 1;
        rfl_log::info($sformatf("occasion %0d: serving cell skipped after a neighbour's priority",
                                o));
      end else if (m == 0 && (posted != 1 || status[16]))
        rfl_log::error($sformatf("occasion %0d: serving cell posted %0d results, SKIPPED %0d", o,
                                 posted, status[16]));
      if (posted > 1)
        rfl_log::error($sformatf("occasion %0d: cell %0d posted %0d results in one occasion", o, m,
                                 posted));
      if (posted == 0) begin
        rfl_log::info($sformatf("occasion %0d: cell %0d not measured (SKIPPED %0d)", o, m,
                                status[16]));
        continue;
      end
      measured_at[m].push_back(o);
      if (!status[31]) rfl_log::error($sformatf("occasion %0d: MEAS%0d_STATUS not VALID", o, m));
      noise_var = $pow(10.0, -snr_db / 10.0);
      t = cell_of[m].truth(cfg, (m == 0) ? o : o / 2, index, env.plans[slot_of(pss_gen(o))].scale, gain_lin(),
                           noise_var, interference(cell_of[m], o, m));
      rsrp_db = 10.0 * $log10((real'(rsrp) / 256.0 + 1.0e-9) / t.rsrp);
      sinr_db = 10.0 * $log10(real'(sinr[15:0]) / 64.0 + 1.0e-9);
      truth_time = real'(time_offset) + real'(o) * RFL_HALF_FRAME + cfg.useful_start(index, 0) +
          ((m == 0) ? 0.0 : real'(nbr_offset[o % 2][m-1]));
      rfl_log::info($sformatf("occasion %0d: cell %0d (N_ID %0d) TIME %0d (nominal %.0f), RSRP %.2f dB and SINR %.1f dB against truth %s",
                              o, m, t.cell_id, t_word, truth_time, rsrp_db, sinr_db, t.sprint()));
      check_rsrp_sinr($sformatf("occasion %0d: cell %0d", o, m), t, real'(rsrp) / 256.0,
                      real'(sinr[15:0]) / 64.0);
      if (real'(longint'(t_word)) != truth_time)
        rfl_log::error($sformatf("occasion %0d: cell %0d TIME %0d, nominal PSS at %.0f", o, m,
                                 t_word, truth_time));
    end
  endtask

  // Every enabled neighbour measured in any 4 SHARE occasions
  function void check_share_bound();
    int window = 4 * share;
    for (int m = 1; m < 5; m++) begin
      if (!nbr_enabled[m-1]) continue;
      for (int first = 1; first + window - 1 <= occasions; first++) begin
        bit found = 0;
        foreach (measured_at[m][i])
          if (measured_at[m][i] >= first && measured_at[m][i] < first + window) found = 1;
        if (!found)
          rfl_log::error($sformatf("neighbour %0d not measured in occasions %0d to %0d (SSB_SHARE %0d)",
                                   m - 1, first, first + window - 1, share));
      end
      rfl_log::info($sformatf("neighbour %0d measured in %0d of %0d occasions", m - 1,
                              measured_at[m].size(), occasions));
    end
  endfunction

  // Hold TREADY low from inside a PBCH packet of occasion o past its last symbol
  task hold_through(int o);
    longint release_gen = longint'(o) * RFL_HALF_FRAME +
        cfg.sym_start(cfg.first_symbol(index) + 4) + 2000;
    env.wait_gen(longint'(o) * RFL_HALF_FRAME);
    while (!(env.ctrl_sink.open != null && env.ctrl_sink.open.kind == CS_KIND_PBCH &&
             env.ctrl_sink.open.beats.size() >= 20))
      rfl_clock::cycles(8);
    env.ctrl_sink.hold_low = 1;
    pbch_dropped_at = env.ctrl_sink.open.sym;
    rfl_log::info($sformatf("control stream held in PBCH symbol %0d", pbch_dropped_at));
    env.wait_gen(release_gen);
    env.ctrl_sink.hold_low = 0;
    rfl_log::info("control stream released");
  endtask

  // PBCH packets of occasion o against the model, RE by RE
  task check_pbch(int o, bit [7:0] tag);
    rfl_cs_packet list[$];
    rfl_pbch_exp e;
    rfl_ssb_occasion occ = serving.occasion(cfg, o, index);
    longint useful[4];
    int expect_packets = (mode == CtrlHold && o == 1) ? pbch_dropped_at : 3;
    bit may_drop = serving_skipped.exists(o);
    for (int s = 0; s < 4; s++)
      useful[s] = longint'(o) * RFL_HALF_FRAME + cfg.useful_start(index, s) - env.epoch_gen0;
    rfl_pbch_expect(env.drv.ref_rx, cfg, useful, serving.cell_id, occ.issb_bar, 0.0, occ, e);
    check_expectation(o, e);
    env.ctrl_sink.find(CS_KIND_PBCH, tag, list);

    // The job ends only once its PBCH output has finished
    if (!env.sb.jobs.exists(int'(tag)) || !env.sb.jobs[int'(tag)].status_seen)
      rfl_log::error($sformatf("occasion %0d: job tag %0d has posted no status", o, tag));
    else if (list.size() > 0 && env.sb.jobs[int'(tag)].status_cycle < list[$].last_cycle)
      rfl_log::error($sformatf("occasion %0d: status of tag %0d read at cycle %0d, before its last PBCH beat at %0d",
                               o, tag, env.sb.jobs[int'(tag)].status_cycle, list[$].last_cycle));
    if (may_drop && list.size() <= 3) begin
      expect_packets = list.size();
      rfl_log::info($sformatf("occasion %0d: serving cell skipped, %0d PBCH packets sent", o,
                              list.size()));
    end
    if (list.size() != expect_packets) begin
      rfl_log::error($sformatf("occasion %0d: %0d PBCH packets of tag %0d, expected %0d", o,
                               list.size(), tag, expect_packets));
      return;
    end
    check_exponent(o, list);
    foreach (list[i]) begin
      bit last_cut = (mode == CtrlHold && o == 1 && i == list.size() - 1) ||
          (may_drop && i == list.size() - 1 && list[i].aborted);
      if (list[i].sym != i + 1)
        rfl_log::error($sformatf("occasion %0d: PBCH packet %0d has symbol %0d", o, i, list[i].sym));
      else if (list[i].aborted != last_cut)
        rfl_log::error($sformatf("occasion %0d: %s abort %0d, expected %0d", o, list[i].name(),
                                 list[i].aborted, last_cut));
      else compare_pbch(o, list[i], e.res[i], e.noise[i], e.noise_inner[i] * e.inner_share[i], last_cut);
    end
  endtask

  // The PBCH exponent from MEAS0_RSRP before the occasion: E = floor(p / 2) - 6
  // from its highest set bit p, limited to 3 to 15
  function void check_exponent(int o, rfl_cs_packet list[$]);
    bit [31:0] r;
    int p = -1, expected;
    if (!rsrp_before.exists(o) || !valid_before[o] || rsrp_before[o] == 0) begin
      rfl_log::info($sformatf("occasion %0d: no valid MEAS0_RSRP before it, PBCH exponent free", o));
      return;
    end
    r = rsrp_before[o];
    for (int b = 0; b < 32; b++) if (r[b]) p = b;
    expected = p / 2 - 6;
    if (expected < 3) expected = 3;
    if (expected > 15) expected = 15;
    foreach (list[i])
      if (list[i].exponent != expected)
        rfl_log::error($sformatf("occasion %0d: %s exponent %0d, the rule gives %0d from MEAS0_RSRP %0d",
                                 o, list[i].name(), list[i].exponent, expected, r));
    rfl_log::info($sformatf("occasion %0d: PBCH exponent rule gives %0d from MEAS0_RSRP %0d", o,
                            expected, r));
  endfunction

  // Check the testbench's own alignment: without neighbours on the same REs
  // the model's PBCH expectation must equalize to the transmitted QPSK
  function void check_expectation(int o, rfl_pbch_exp e);
    int wrong = 0, total = 0;
    real z_re, z_im, pw;
    for (int s = 0; s < 3; s++)
      foreach (e.res[s][i]) begin
        rfl_pbch_mrc(e.res[s][i].y_re, e.res[s][i].y_im, e.res[s][i].h_re, e.res[s][i].h_im, z_re,
                     z_im, pw);
        if ((z_re > 0.0) != (e.res[s][i].tx_re > 0.0) || (z_im > 0.0) != (e.res[s][i].tx_im > 0.0))
          wrong++;
        total++;
      end
    if (wrong * 20 > total && nbr_enabled == 0)
      rfl_log::error($sformatf("testbench: occasion %0d model PBCH decides %0d of %0d REs wrongly",
                               o, wrong, total));
    else rfl_log::info($sformatf("occasion %0d: model PBCH decides %0d of %0d REs wrongly", o, wrong,
                                 total));
  endfunction

  // Fit one antenna's y error over a packet with a single wrong sample of
  // the decimated window, e(k) = a exp(-j 2 pi (k - 120) n / 256), and test
  // what that sample could be: the window one sample late or early, sample n
  // of the next or previous symbol, or any nearby sample of the stream. The
  // stream is the model's band-limited decimated input at the useful part,
  // while the block's window may start up to a decimation factor earlier.
  function void impulse_fit(int o, rfl_cs_packet p, int ant, rfl_pbch_re exp[$], int sc[$],
                            int index_of[$], real e_re[$], real e_im[$], real floor_term);
    localparam int Around = 300;
    int count = sc.size(), best_n = 0, best_shift = 0, stride_next, stride_prev;
    real energy = 0.0, best = -1.0, a_re = 0.0, a_im = 0.0, x_rms = 0.0, y_rms = 0.0;
    real x_re[], x_im[], w_re[], w_im[], mismatch = 0.0, mismatch_ref = 0.0;
    real share_late, share_early, share_next, share_prev, share_stream, share_zero;
    longint useful = longint'(o) * RFL_HALF_FRAME + cfg.useful_start(index, p.sym) -
        env.epoch_gen0;
    real low_edge = 0.0, high_edge = 0.0, o_re[], o_im[], share_other, share_scaled_own;
    real share_scaled_other;
    int other_shift = 0;
    string hint, early_text = "";
    if (count < 8) return;

    // Best sample index and amplitude
    foreach (e_re[i]) energy += e_re[i] ** 2 + e_im[i] ** 2;
    for (int n = 0; n < 256; n++) begin
      real c_re = 0.0, c_im = 0.0;
      for (int i = 0; i < count; i++) begin
        real angle = 2.0 * RFL_PI * real'((sc[i] - 120) * n) / 256.0;
        c_re += e_re[i] * $cos(angle) - e_im[i] * $sin(angle);
        c_im += e_re[i] * $sin(angle) + e_im[i] * $cos(angle);
      end
      if (c_re ** 2 + c_im ** 2 > best) begin
        best = c_re ** 2 + c_im ** 2;
        best_n = n;
        a_re = c_re / real'(count);
        a_im = c_im / real'(count);
      end
    end

    // Model stream around the window, checked against the model's own Y
    rfl_ssb_decimated(env.drv.ref_rx, cfg, useful, ant, Around, 256 + 2 * Around, x_re, x_im);
    foreach (x_re[m]) x_rms += x_re[m] ** 2 + x_im[m] ** 2;
    x_rms = $sqrt(x_rms / real'(x_re.size()));
    if (x_rms == 0.0) begin
      rfl_log::info($sformatf("occasion %0d: %s antenna %0d: the model's stream around the window is no longer kept",
                              o, p.name(), ant));
      return;
    end
    w_re = new[256];
    w_im = new[256];
    for (int m = 0; m < 256; m++) begin
      w_re[m] = x_re[Around + m];
      w_im[m] = x_im[Around + m];
    end
    rfl_fft::run(w_re, w_im, 0);
    for (int i = 0; i < count; i++) begin
      int bin = (sc[i] - 120 + 256) % 256;
      mismatch += (w_re[bin] - exp[index_of[i]].y_re[ant]) ** 2 +
          (w_im[bin] - exp[index_of[i]].y_im[ant]) ** 2;
      mismatch_ref += exp[index_of[i]].y_re[ant] ** 2 + exp[index_of[i]].y_im[ant] ** 2;
    end
    y_rms = $sqrt(mismatch_ref / real'(count));

    // Hypotheses, each as the share of the error energy it removes
    stride_next = (cfg.useful_start(index, p.sym + 1) - cfg.useful_start(index, p.sym)) / cfg.decim();
    stride_prev = (cfg.useful_start(index, p.sym) - cfg.useful_start(index, p.sym - 1)) / cfg.decim();
    share_late = window_shift_share(x_re, x_im, Around, 1, sc, e_re, e_im, energy);
    share_early = window_shift_share(x_re, x_im, Around, -1, sc, e_re, e_im, energy);
    share_next = sample_share(x_re, x_im, Around, best_n, stride_next, sc, e_re, e_im, energy);
    share_prev = sample_share(x_re, x_im, Around, best_n, -stride_prev, sc, e_re, e_im, energy);
    share_zero = sample_share(x_re, x_im, Around, best_n, 0, sc, e_re, e_im, energy);
    share_stream = -1.0e9;
    for (int shift = -Around - best_n; shift < Around + 256 - best_n; shift++) begin
      real share;
      if (shift == 0) continue;
      share = sample_share(x_re, x_im, Around, best_n, shift, sc, e_re, e_im, energy);
      if (share > share_stream) begin
        share_stream = share;
        best_shift = shift;
      end
    end
    // Window starting d input pairs early, the ramp of d/decim samples taken out
    for (int d = 1; d < cfg.decim(); d++) begin
      real share = early_share(useful, ant, d, sc, e_re, e_im, energy, x_re, x_im, Around);
      early_text = {early_text, $sformatf(" %0d: %.1f %%", d, 100.0 * share)};
    end

    // Other antenna's stream in this one: a sample, or its Y scaled
    rfl_ssb_decimated(env.drv.ref_rx, cfg, useful, 1 - ant, Around, 256 + 2 * Around, o_re, o_im);
    share_other = -1.0e9;
    for (int shift = -Around - best_n; shift < Around + 256 - best_n; shift++) begin
      real share = other_sample_share(x_re, x_im, o_re, o_im, Around, best_n, shift, sc, e_re, e_im,
                                      energy);
      if (share > share_other) begin
        share_other = share;
        other_shift = shift;
      end
    end
    share_scaled_own = scaled_share(exp, index_of, ant, e_re, e_im, energy);
    share_scaled_other = scaled_share(exp, index_of, 1 - ant, e_re, e_im, energy);

    // Error energy by distance from the SSB edges
    foreach (sc[i]) begin
      real term = e_re[i] ** 2 + e_im[i] ** 2;
      if (sc[i] < 40) low_edge += term;
      else if (sc[i] >= 200) high_edge += term;
    end
    hint = (best / (real'(count) * energy + 1.0e-30) > 0.8) ? "one sample" : "not one sample";
    rfl_log::info($sformatf("occasion %0d: %s antenna %0d: error RMS %.3f of y RMS, best single sample n %0d a (%.1f, %.1f) = %.2f sample RMS explains %.1f %% (%s); window late by 1 %.1f %%, early by 1 %.1f %%, sample n of the next symbol (+%0d) %.1f %%, of the previous (-%0d) %.1f %%, sample zeroed %.1f %%, best stream sample n + (%0d) %.1f %%; window early by d pairs, ramp removed,%s; sample n replaced by the other antenna's n + (%0d) %.1f %%, best complex multiple of this antenna's Y %.1f %%, of the other antenna's Y %.1f %%; error energy at subcarriers 8 to 39 %.0f %%, 200 to 231 %.0f %%; model stream against model Y %.2f %%",
                            o, p.name(), ant, $sqrt(energy / real'(count)) / (y_rms + 1.0e-12),
                            best_n, a_re, a_im, $sqrt(a_re ** 2 + a_im ** 2) / x_rms,
                            100.0 * best / (real'(count) * energy + 1.0e-30), hint,
                            100.0 * share_late, 100.0 * share_early, stride_next,
                            100.0 * share_next, stride_prev, 100.0 * share_prev,
                            100.0 * share_zero, best_shift, 100.0 * share_stream, early_text,
                            other_shift, 100.0 * share_other, 100.0 * share_scaled_own,
                            100.0 * share_scaled_other,
                            100.0 * low_edge / (energy + 1.0e-30),
                            100.0 * high_edge / (energy + 1.0e-30),
                            100.0 * $sqrt(mismatch / (mismatch_ref + 1.0e-30))));
  endfunction

  // Share of the error removed by window sample n holding the other
  // antenna's sample n + shift instead of its own
  function real other_sample_share(real x_re[], real x_im[], real o_re[], real o_im[], int around,
                                   int n, int shift, int sc[$], real e_re[$], real e_im[$],
                                   real energy);
    real d_re = o_re[around + n + shift] - x_re[around + n];
    real d_im = o_im[around + n + shift] - x_im[around + n];
    real rest = 0.0;
    foreach (sc[i]) begin
      real angle = -2.0 * RFL_PI * real'(((sc[i] - 120) * n) % 256) / 256.0;
      real u_re = d_re * $cos(angle) - d_im * $sin(angle);
      real u_im = d_re * $sin(angle) + d_im * $cos(angle);
      rest += (e_re[i] - u_re) ** 2 + (e_im[i] - u_im) ** 2;
    end
    return 1.0 - rest / (energy + 1.0e-30);
  endfunction

  // Share of the error explained by the best complex multiple of one
  // antenna's model Y
  function real scaled_share(rfl_pbch_re exp[$], int index_of[$], int ant, real e_re[$],
                             real e_im[$], real energy);
    real c_re = 0.0, c_im = 0.0, power = 0.0;
    foreach (index_of[i]) begin
      real y_re = exp[index_of[i]].y_re[ant], y_im = exp[index_of[i]].y_im[ant];
      c_re += e_re[i] * y_re + e_im[i] * y_im;
      c_im += e_im[i] * y_re - e_re[i] * y_im;
      power += y_re ** 2 + y_im ** 2;
    end
    return (c_re ** 2 + c_im ** 2) / (power * energy + 1.0e-30);
  endfunction

  // Share of the error removed by the block's window starting d input pairs
  // before the useful part, with the ramp of that advance taken out
  function real early_share(longint useful, int ant, int d, int sc[$], real e_re[$],
                            real e_im[$], real energy, real x_re[], real x_im[], int around);
    real w_re[], w_im[], y0_re[], y0_im[], rest = 0.0, turn, c, s;
    rfl_ssb_decimated(env.drv.ref_rx, cfg, useful - d, ant, 0, 256, w_re, w_im);
    y0_re = new[256];
    y0_im = new[256];
    turn = 2.0 * RFL_PI * cfg.shift_hz() * real'(d) / RFL_FS_HZ;
    c = $cos(turn);
    s = $sin(turn);
    for (int m = 0; m < 256; m++) begin
      real re = w_re[m] * c - w_im[m] * s, im = w_re[m] * s + w_im[m] * c;
      w_re[m] = re;
      w_im[m] = im;
      y0_re[m] = x_re[around + m];
      y0_im[m] = x_im[around + m];
    end
    rfl_fft::run(w_re, w_im, 0);
    rfl_fft::run(y0_re, y0_im, 0);
    foreach (sc[i]) begin
      int bin = (sc[i] - 120 + 256) % 256;
      real angle = 2.0 * RFL_PI * real'(sc[i] - 120) * real'(d) / (256.0 * real'(cfg.decim()));
      real u_re = w_re[bin] * $cos(angle) - w_im[bin] * $sin(angle) - y0_re[bin];
      real u_im = w_re[bin] * $sin(angle) + w_im[bin] * $cos(angle) - y0_im[bin];
      rest += (e_re[i] - u_re) ** 2 + (e_im[i] - u_im) ** 2;
    end
    return 1.0 - rest / (energy + 1.0e-30);
  endfunction

  // Share of the error removed by the block's window starting shift samples
  // away, with that shift's phase ramp taken out as the block does
  function real window_shift_share(real x_re[], real x_im[], int around, int shift, int sc[$],
                                   real e_re[$], real e_im[$], real energy);
    real w_re[], w_im[], y0_re[], y0_im[], rest = 0.0;
    w_re = new[256];
    w_im = new[256];
    y0_re = new[256];
    y0_im = new[256];
    for (int m = 0; m < 256; m++) begin
      w_re[m] = x_re[around + shift + m];
      w_im[m] = x_im[around + shift + m];
      y0_re[m] = x_re[around + m];
      y0_im[m] = x_im[around + m];
    end
    rfl_fft::run(w_re, w_im, 0);
    rfl_fft::run(y0_re, y0_im, 0);
    foreach (sc[i]) begin
      int bin = (sc[i] - 120 + 256) % 256;
      real angle = -2.0 * RFL_PI * real'((sc[i] - 120) * shift) / 256.0;
      real u_re = w_re[bin] * $cos(angle) - w_im[bin] * $sin(angle) - y0_re[bin];
      real u_im = w_re[bin] * $sin(angle) + w_im[bin] * $cos(angle) - y0_im[bin];
      rest += (e_re[i] - u_re) ** 2 + (e_im[i] - u_im) ** 2;
    end
    return 1.0 - rest / (energy + 1.0e-30);
  endfunction

  // Share of the error removed by window sample n holding the stream's
  // sample n + shift instead of its own
  function real sample_share(real x_re[], real x_im[], int around, int n, int shift, int sc[$],
                             real e_re[$], real e_im[$], real energy);
    real d_re, d_im, rest = 0.0;
    if (shift == 0) begin
      d_re = -x_re[around + n];
      d_im = -x_im[around + n];
    end else begin
      d_re = x_re[around + n + shift] - x_re[around + n];
      d_im = x_im[around + n + shift] - x_im[around + n];
    end
    foreach (sc[i]) begin
      real angle = -2.0 * RFL_PI * real'(((sc[i] - 120) * n) % 256) / 256.0;
      real u_re = d_re * $cos(angle) - d_im * $sin(angle);
      real u_im = d_re * $sin(angle) + d_im * $cos(angle);
      rest += (e_re[i] - u_re) ** 2 + (e_im[i] - u_im) ** 2;
    end
    return 1.0 - rest / (energy + 1.0e-30);
  endfunction

  // Values within the bounds after removing the common phase and the phase
  // ramp of the window position, which the specification leaves open
  function void compare_pbch(int o, rfl_cs_packet p, rfl_pbch_re exp[$], real v_model,
                             real v_floor, bit cut);
    int n = p.res(), errors_here = 0, v = serving.cell_id % 4;
    real acc_re = 0.0, acc_im = 0.0, best, phi0, phi1, delta;
    real c_re[$], c_im[$], rms_y = 0.0, rms_h = 0.0, unit = $pow(2.0, real'(p.exponent));
    real worst_y = 0.0, worst_h = 0.0, v_db, v_block, v_lsb, v_low, misaligned_term;
    real capture_term = 4.0 * $sqrt(CaptureNoise);
    real err_re[2][$], err_im[2][$];
    int err_sc[$], err_index[$];
    int flips = 0;
    if (n > exp.size() || (!cut && n != exp.size())) begin
      rfl_log::error($sformatf("occasion %0d: %s has %0d REs, model %0d", o, p.name(), n,
                               exp.size()));
      if (n > exp.size()) n = exp.size();
    end
    for (int i = 0; i < n; i++)
      if (p.sc[i] != exp[i].sc) begin
        rfl_log::error($sformatf("occasion %0d: %s RE %0d at subcarrier %0d, model %0d", o,
                                 p.name(), i, p.sc[i], exp[i].sc));
        return;
      end
    if (n < 2) return;

    // Fit the phase and its slope across subcarriers by the largest
    // coherent sum over window offsets of -16 to +16 samples
    for (int i = 0; i < n; i++) begin
      real cr, ci;
      cr = 0.0;
      ci = 0.0;
      for (int a = 0; a < 2; a++) begin
        cr += p.y_re[a][i] * exp[i].y_re[a] + p.y_im[a][i] * exp[i].y_im[a];
        ci += p.y_im[a][i] * exp[i].y_re[a] - p.y_re[a][i] * exp[i].y_im[a];
        rms_y += exp[i].y_re[a] ** 2 + exp[i].y_im[a] ** 2;
        rms_h += exp[i].h_re[a] ** 2 + exp[i].h_im[a] ** 2;
      end
      c_re.push_back(cr);
      c_im.push_back(ci);
    end
    rms_y = $sqrt(rms_y / (2.0 * n));
    rms_h = $sqrt(rms_h / (2.0 * n));
    misaligned_term = 4.0 * rms_y * $sqrt(2.0 * cfg.decim() * misaligned_share(o) / real'(cfg.fft_size()));
    best = -1.0;
    phi1 = 0.0;
    for (int step = -320; step <= 320; step++) begin
      real trial = -2.0 * RFL_PI * (0.05 * step) / real'(cfg.fft_size());
      real sum_re = 0.0, sum_im = 0.0;
      for (int i = 0; i < n; i++) begin
        real a = -trial * p.sc[i];
        if (p.sc[i] < 8 || p.sc[i] > 231) continue;
        sum_re += c_re[i] * $cos(a) - c_im[i] * $sin(a);
        sum_im += c_re[i] * $sin(a) + c_im[i] * $cos(a);
      end
      if (sum_re * sum_re + sum_im * sum_im > best) begin
        best = sum_re * sum_re + sum_im * sum_im;
        phi1 = trial;
        acc_re = sum_re;
        acc_im = sum_im;
      end
    end
    phi0 = $atan2(acc_im, acc_re);
    delta = -phi1 * real'(cfg.fft_size()) / (2.0 * RFL_PI);

    // Connected-mode values stand for a window at the useful part, within
    // a sample of the chain's alignment and a quarter of the fit's step
    if (rfl_tb_abs(delta) > 1.25)
      rfl_log::error($sformatf("occasion %0d: %s window advance %.2f samples, bound 1", o,
                               p.name(), delta));

    // Each RE's y and h, and the hard decisions of their MRC, in the
    // passband of the half-band chain (SSB subcarriers 8 to 231) only
    for (int i = 0; i < n; i++) begin
      real ay = phi0 + phi1 * p.sc[i];
      real ah = phi0 + phi1 * (12 * (p.sc[i] / 12) + v + 4);
      real yb_re[2], yb_im[2], hb_re[2], hb_im[2], ey, eh, z_re, z_im, zm_re, zm_im, pw;
      real bound_y, bound_h;
      bit inner = p.sc[i] / 12 >= 1 && p.sc[i] / 12 <= 18;
      if (p.sc[i] < 8 || p.sc[i] > 231) continue;
      for (int a = 0; a < 2; a++) begin
        yb_re[a] = p.y_re[a][i] * $cos(ay) + p.y_im[a][i] * $sin(ay);
        yb_im[a] = p.y_im[a][i] * $cos(ay) - p.y_re[a][i] * $sin(ay);
        hb_re[a] = p.h_re[a][i] * $cos(ah) + p.h_im[a][i] * $sin(ah);
        hb_im[a] = p.h_im[a][i] * $cos(ah) - p.h_re[a][i] * $sin(ah);
        err_re[a].push_back(yb_re[a] - exp[i].y_re[a]);
        err_im[a].push_back(yb_im[a] - exp[i].y_im[a]);
        ey = $sqrt((yb_re[a] - exp[i].y_re[a]) ** 2 + (yb_im[a] - exp[i].y_im[a]) ** 2);
        eh = $sqrt((hb_re[a] - exp[i].h_re[a]) ** 2 + (hb_im[a] - exp[i].h_im[a]) ** 2);
        if (!inner) eh = 0.0;
        if (ey / (rms_y + 1.0e-12) > worst_y) worst_y = ey / (rms_y + 1.0e-12);
        if (eh / (rms_h + 1.0e-12) > worst_h) worst_h = eh / (rms_h + 1.0e-12);
        bound_y = 0.1 * $sqrt(exp[i].y_re[a] ** 2 + exp[i].y_im[a] ** 2) + 0.03 * rms_y +
            2.0 * unit + capture_term + misaligned_term;
        bound_h = 0.1 * $sqrt(exp[i].h_re[a] ** 2 + exp[i].h_im[a] ** 2) + 0.03 * rms_h +
            2.0 * unit + capture_term + misaligned_term;
        if (ey > bound_y || eh > bound_h) begin
          errors_here++;
          if (errors_here <= 5)
            rfl_log::error($sformatf("occasion %0d: %s subcarrier %0d antenna %0d: y (%.1f, %.1f) model (%.1f, %.1f), h (%.1f, %.1f) model (%.1f, %.1f), errors %.1f and %.1f against bounds %.1f and %.1f",
                                     o, p.name(), p.sc[i], a, yb_re[a], yb_im[a], exp[i].y_re[a],
                                     exp[i].y_im[a], hb_re[a], hb_im[a], exp[i].h_re[a],
                                     exp[i].h_im[a], ey, eh, bound_y, bound_h));
        end
      end
      err_sc.push_back(p.sc[i]);
      err_index.push_back(i);
      rfl_pbch_mrc(yb_re, yb_im, hb_re, hb_im, z_re, z_im, pw);
      rfl_pbch_mrc(exp[i].y_re, exp[i].y_im, exp[i].h_re, exp[i].h_im, zm_re, zm_im, pw);
      if (inner && ((rfl_tb_abs(zm_re) > 0.25 && (z_re > 0.0) != (zm_re > 0.0)) ||
                    (rfl_tb_abs(zm_im) > 0.25 && (z_im > 0.0) != (zm_im > 0.0))))
        flips++;
      if (p.noise[i] != p.noise[0])
        rfl_log::error($sformatf("occasion %0d: %s noise variance changes inside the packet", o,
                                 p.name()));
    end
    if (flips > 0)
      rfl_log::error($sformatf("occasion %0d: %s: %0d REs equalize to another QPSK point than the model's",
                               o, p.name(), flips));

    // Noise variance at least 0.7 of the model's over RBs 1 to 18, scaled
    // by their share of the DMRS REs, or the saturated field. The misaligned_term RBs'
    // response is not specified, so there is no upper bound. The control
    // stream's decode takes the PDCCH scale, and a PBCH word stands for
    // 1024 times as much.
    v_block = p.noise[0] * 1024.0;
    v_lsb = unit * unit * 16.0;
    v_low = 0.7 * v_floor - v_lsb;
    if (v_low > 32767.0 * v_lsb) v_low = 32767.0 * v_lsb;
    v_db = 10.0 * $log10((v_block + 1.0e-12) / (v_model + 1.0e-12));
    if (v_block < v_low)
      rfl_log::error($sformatf("occasion %0d: %s noise variance %.2f (word %0d), below 0.7 of the model's %.2f over RBs 1 to 18",
                               o, p.name(), v_block, int'(v_block / v_lsb), v_floor));
    // Show the residual phase across the packet when REs fail
    if (errors_here > 0) begin
      string trace = "";
      for (int i = 0; i < n; i += 6)
        trace = {trace, $sformatf(" %0d:%.0f", p.sc[i],
                                  180.0 / RFL_PI * $atan2(c_im[i] * $cos(phi0 + phi1 * p.sc[i]) -
                                                          c_re[i] * $sin(phi0 + phi1 * p.sc[i]),
                                                          c_re[i] * $cos(phi0 + phi1 * p.sc[i]) +
                                                          c_im[i] * $sin(phi0 + phi1 * p.sc[i])))};
      rfl_log::info($sformatf("occasion %0d: %s residual phase in degrees by subcarrier:%s", o,
                              p.name(), trace));
      for (int a = 0; a < 2; a++) impulse_fit(o, p, a, exp, err_sc, err_index, err_re[a], err_im[a],
                                              0.03 * rms_y + 2.0 * unit + capture_term + misaligned_term);
    end
    rfl_log::info($sformatf("occasion %0d: %s, E %0d, %0d REs, window advance %.2f samples, worst y %.3f and h %.3f of RMS, misaligned-cell term %.3f of RMS, noise %.1f dB from the model, %0d outside the bounds",
                            o, p.name(), p.exponent, n, delta, worst_y, worst_h, misaligned_term / (rms_y + 1.0e-12), v_db, errors_here));
  endfunction
endclass

// A search with the grid running and every symbol of a 15 kHz carrier
// demodulated, so the FFT takes SSB symbols only beside full data symbols and
// the second request of symbol 1 may find it overwritten
class rfl_test_search_loaded extends rfl_test_connected;
  localparam int Slots = 7;
  localparam int BurstSlot = 2;
  localparam int Window = 61440;

  function new(rfl_env env, string name);
    super.new(env, name, -1);
  endfunction

  virtual task run();
    rfl_ssb_truth t;
    rfl_search_result r;
    rfl_rect band;
    rfl_chan_cfg ch;
    bit [31:0] value;
    longint t0, start_gen;
    int polls = 0;
    env.allowed_events[EV_SEARCH_DONE] = 1;

    // A 15 kHz SSB on RBs 20 to 39 of a 15 kHz 106 RB carrier, one burst of
    // four SSBs from slot 2 on
    c = carrier(0, 106, 0);
    cfg = new(0, RFL_SSB_CASE_A, 0, 2 * (12 * 20 + 120 - 6 * 106));
    band = ssb_band_rbs(c, cfg);
    air = new(cfg);
    serving = new(env.rng.range(0, 1007), env.seed * 16 + 5, short_channel());
    serving.hf_first = BurstSlot * c.slot_len();
    serving.period_hf = 4;
    serving.ssb_mask = 8'h0F;
    air.cells.push_back(serving);
    env.tx.air = air;
    env.tx.grid_ssb = 0;

    // PDSCH in every symbol of every slot after the first, on every RB but
    // the SSB's and the carrier's centre
    env.job_gen.pct_pending = 0;
    env.job_gen.pct_ssb = 0;
    env.job_gen.pct_coreset = 0;
    env.job_gen.pct_rm = 0;
    env.job_gen.pct_type_b = 0;
    for (int s = 0; s < Slots; s++) begin
      rfl_slot_plan p;
      ch = new();
      ch.snr_db = snr_db;
      ch.ntaps = 2;
      ch.max_delay_samples = 3.0;
      ch.level_dbfs = -30.0;
      ch.seed = env.rng.next32();
      p = env.add_plan(c, null, ch);
      // The grid starts at slot 0, which a job pushed ahead of it would miss
      if (s == 0) continue;
      void'(env.random_job(p));
      p.job.alloc = 0;
      for (int rb = 0; rb < c.nrb; rb++)
        if ((rb < band.rb0 || rb >= band.rb0 + band.nrb) && (rb < 52 || rb > 54))
          p.job.alloc[rb] = 1'b1;
      env.job_gen.fit_segments(c, p.job);
      p.job.pdsch_sym = 14'h3FFF;
      p.job.dmrs_sym = 14'h0004;
    end
    planned = Slots;
    env.watchdog.limit = 64'(Slots + 4) * 64'(c.slot_len()) * 15;
    rfl_log::info($sformatf("%s: carrier 15 kHz 106 RB with PDSCH in every symbol, %s on RBs %0d to %0d, N_ID %0d",
                            name, cfg.sprint(), band.rb0, band.rb0 + band.nrb - 1,
                            serving.cell_id));

    // Grid and jobs first, the SSB path left off
    env.apb.idle();
    env.drv.idle();
    env.planned = planned;
    env.start();
    env.hardware_reset();
    env.configure(c);
    while (env.gen_seq < env.lookahead + 1) rfl_clock::cycles(64);
    env.new_epoch();
    env.start_grid(0);
    env.drv.enabled = 1;
    time_offset = env.sample_time_of(0);

    // Search from shortly before the burst
    start_gen = serving.hf_first - 3000;
    env.wait_gen(start_gen - 2000);
    program_search(cfg, Window);
    env.wait_gen(start_gen);
    env.apb.write(REG_SEARCH, 32'h1);
    t0 = env.drv.sample_time;
    do begin
      rfl_clock::cycles(4096);
      env.apb.read(REG_SEARCH, value);
      polls++;
    end while (value[0] && polls < 2000);
    if (value[0]) protocol("SEARCH.START still 1 long after the window");
    rfl_log::info($sformatf("search ended %0d pairs after it started",
                            env.drv.sample_time - t0));
    rfl_clock::cycles(2000);
    if (!env.fw.seen_events[EV_SEARCH_DONE])
      protocol("SEARCH_DONE not raised at the end of the search");

    // The cell found and measured; the FFO is bounded only if both PBCH
    // symbols were taken, which the ports do not show
    t = serving.truth(cfg, 0, 0, env.plans[BurstSlot].scale, gain_lin(),
                      $pow(10.0, -snr_db / 10.0));
    read_peaks();
    foreach (peaks[n]) rfl_log::info(peaks[n].sprint());
    check_peak_rules(cfg, t0, Window, 16'h1800);
    r = judge(t, time_offset);
    if (!r.hit) rfl_log::error($sformatf("cell not found under full FFT load: %s", r.cause));
    else check_detected("search under full FFT load", cfg, t, r, 0.0, 0);
    env.drain();
    env.finish();
  endtask
endclass
