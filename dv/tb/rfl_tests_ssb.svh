// SSB path tests: cell search, connected mode, PBCH output and resets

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
      if (p.metric[15:0] <= thresh)
        protocol($sformatf("PEAK%0d METRIC 0x%04h not above THRESH 0x%04h", n, p.metric[15:0],
                           thresh));
      if (p.metric_value() > last_metric)
        protocol($sformatf("PEAK%0d METRIC %.4f above the peak before it", n, p.metric_value()));
      last_metric = p.metric_value();
      if (longint'(p.time_word) < window_first || longint'(p.time_word) >= window_first + window_len)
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
      r.timing_error = real'(longint'(r.best.hf_time)) - truth_time;
      if (rfl_tb_abs(r.timing_error) > 2.0)
        r.cause = $sformatf("timing error %.1f samples", r.timing_error);
      else r.hit = 1;
    end
    return r;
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

  task start_bare();
    env.sys.rst_n = 1'b1;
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
    start_bare();
    env.hardware_reset();
    for (int n = first; n < first + count; n++) capture(n);
    rfl_log::info($sformatf("cell search captures %0d to %0d: %0d correct, %0d missed", first,
                            first + count - 1, hits, misses));
    rfl_log::info({"this line passes when every capture ran with the protocol intact; ",
                   "the figure over all 100 captures decides the target"});
    env.finish();
  endtask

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

    line = $sformatf("CAPTURE %0d %s seed %0d: N_ID %0d, %s, CFO %.0f Hz, HF at %.1f, %0d SSBs in the window",
                     n, r.hit ? "HIT" : "MISS", seed, cell_id, cfg.sprint(), cfo,
                     real'(t0) + t.hf_time_exact, in_window);
    if (r.best != null)
      line = {line, $sformatf("; best detected %s, HF_TIME error %.1f, FFO error %.0f Hz, RSRP %.1f dB, SINR %.1f dB (truth %.1f dB)",
                              r.best.sprint(), r.timing_error, r.best.ffo_hz() - cfo,
                              10.0 * $log10((real'(r.best.rsrp) / 256.0 + 1.0e-9) / t.rsrp),
                              10.0 * $log10(real'(r.best.sinr[15:0]) / 64.0 + 1.0e-9),
                              10.0 * $log10(t.sinr))};
    else line = {line, $sformatf("; %s", peaks[0].sprint())};
    if (!r.hit) line = {line, $sformatf("; cause: %s", r.cause)};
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
    env.watchdog.limit = 64'd12_000_000;
    start_bare();
    env.hardware_reset();
    if (which == 0) weak_early();
    else begin
      half_subcarrier(7.4e3, 1);
      half_subcarrier(-7.6e3, 2);
    end
    env.finish();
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

  // Offsets near half a subcarrier of a 15 kHz SSB, measured and detected
  task half_subcarrier(real cfo, int seed);
    rfl_ssb_cfg cfg = new(0, RFL_SSB_CASE_A, 0, 0);
    rfl_ssb_air air = new(cfg);
    rfl_ssb_cell c = burst_cell(cfg, 17 + 300 * seed, 600 + seed, 21000, 1, 8'h0F);
    rfl_ssb_truth t;
    rfl_search_result r;
    longint t0;
    real scale, noise_var, ffo_error;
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
    if (rfl_tb_abs(ffo_error) > 1000.0)
      rfl_log::error($sformatf("offset %.0f Hz: FFO error %.0f Hz beyond 1 kHz", cfo,
                               ffo_error));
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
    env.watchdog.limit = 64'd16_000_000;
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
