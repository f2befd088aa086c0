// PSS search unit testbench

module tb_pss_search;

  import tb_pss_ref_pkg::*;

  localparam int CAP_DEPTH = 768;
  localparam int NPEAK = 4;
  localparam int SSB_N = 256;
  localparam real INGRESS_MAX = 2047.0;
  localparam real INGRESS_MIN = -2048.0;
  localparam int CAP_SCALE = 4;
  localparam int PSS_CUTOFF_HALF = 1024;

  // Test tolerances, see the unit's page for their reasons
  localparam real SSB_PASS_DB = 0.5;
  localparam real PSS_PASS_DB = 1.0;
  localparam real PSS_EDGE_DB = 6.1;
  localparam real STOP_DB = -40.0;
  localparam real CAP_EVM_DB = -30.0;
  localparam real METRIC_ABS = 0.03;
  localparam real METRIC_REL = 0.10;
  localparam real METRIC_SIGNAL = 0.2;
  localparam real METRIC_MEAN_REL = 0.1;
  localparam real FFO_REF_SCS = 0.03;
  localparam real FFO_TRUTH_SCS = 0.03;
  localparam real FFO_TRUTH_BIAS = 0.035;
  localparam real NOISE_ONLY_SIGMA = 250.0;
  localparam int NOISE_THRESH = 16'h2800;

  // Clock, reset and DUT
  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         srst = 1'b0;
  logic         ing_smp_valid = 1'b0;
  logic [ 23:0] ing_smp_a0 = '0;
  logic [ 23:0] ing_smp_a1 = '0;
  logic [ 31:0] ing_smp_time = '0;
  logic         ctl_ssb_mu = 1'b0;
  logic [ 15:0] ctl_ssb_shift = '0;
  logic         ctl_search_start = 1'b0;
  logic [ 23:0] ctl_search_len = 24'd61440;
  logic [ 15:0] ctl_search_thresh = 16'h1800;
  logic [  7:0] ctl_search_spacing = 8'd16;
  logic         fft_cap_rd_en = 1'b0;
  logic [  9:0] fft_cap_rd_addr = '0;

  wire          pss_cap_wr;
  wire  [  9:0] pss_cap_wr_addr;
  wire  [ 31:0] pss_cap_wr_time;
  wire  [ 39:0] pss_cap_rd_data;
  wire          pss_cand_valid;
  wire  [  1:0] pss_cand_entry;
  wire  [ 31:0] pss_cand_time;
  wire  [  9:0] pss_cand_pos;
  wire  [  1:0] pss_cand_nid2;
  wire  [ 15:0] pss_cand_rot;
  wire  [ 15:0] pss_cand_metric;
  wire  [  3:0] pss_peak_valid;
  wire  [127:0] pss_peak_time;
  wire  [  7:0] pss_peak_nid2;
  wire  [127:0] pss_peak_ffo;
  wire  [ 63:0] pss_peak_metric;
  wire  [  3:0] pss_peak_new;
  wire          pss_search_busy;
  wire          pss_search_end;

  always #1 clk = ~clk;

  rfl_pss_search dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .srst              (srst),
      .ing_smp_valid     (ing_smp_valid),
      .ing_smp_a0        (ing_smp_a0),
      .ing_smp_a1        (ing_smp_a1),
      .ing_smp_time      (ing_smp_time),
      .ctl_ssb_mu        (ctl_ssb_mu),
      .ctl_ssb_shift     (ctl_ssb_shift),
      .ctl_search_start  (ctl_search_start),
      .ctl_search_len    (ctl_search_len),
      .ctl_search_thresh (ctl_search_thresh),
      .ctl_search_spacing(ctl_search_spacing),
      .pss_cap_wr        (pss_cap_wr),
      .pss_cap_wr_addr   (pss_cap_wr_addr),
      .pss_cap_wr_time   (pss_cap_wr_time),
      .fft_cap_rd_en     (fft_cap_rd_en),
      .fft_cap_rd_addr   (fft_cap_rd_addr),
      .pss_cap_rd_data   (pss_cap_rd_data),
      .pss_cand_valid    (pss_cand_valid),
      .pss_cand_entry    (pss_cand_entry),
      .pss_cand_time     (pss_cand_time),
      .pss_cand_pos      (pss_cand_pos),
      .pss_cand_nid2     (pss_cand_nid2),
      .pss_cand_rot      (pss_cand_rot),
      .pss_cand_metric   (pss_cand_metric),
      .pss_peak_valid    (pss_peak_valid),
      .pss_peak_time     (pss_peak_time),
      .pss_peak_nid2     (pss_peak_nid2),
      .pss_peak_ffo      (pss_peak_ffo),
      .pss_peak_metric   (pss_peak_metric),
      .pss_peak_new      (pss_peak_new),
      .pss_search_busy   (pss_search_busy),
      .pss_search_end    (pss_search_end)
  );

  // Run state
  string test_name;
  int seed;
  tb_rng rng;
  longint cycle;
  longint run_limit;
  int errors;
  longint checks;

  task automatic fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 20) $fatal(1, "TEST FAILED: too many errors");
  endtask

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endtask

  function automatic int sext10(logic [9:0] value);
    return int'($signed(value));
  endfunction

  // Stimulus: the signal is fed pair by pair with gaps of 8 to 22 cycles
  tb_signal sig;
  int feed_next;
  int feed_end;
  int start_at = -1;
  int restart_at = -1;
  bit restart_hard;
  int restart_time = -1;
  bit restart_short;
  longint quiet_until;
  bit steady_gap;
  bit feeding;

  function automatic logic [11:0] quant12(real value);
    real v = value;
    int q;
    if (v > INGRESS_MAX) v = INGRESS_MAX;
    if (v < INGRESS_MIN) v = INGRESS_MIN;
    q = $rtoi((v >= 0.0) ? v + 0.5 : v - 0.5);
    return q[11:0];
  endfunction

  task automatic feed();
    feeding = 1'b1;
    while (feed_next < feed_end) begin
      int gap = steady_gap ? 15 : rng.range(8, 22);
      for (int g = 1; g < gap; g++) begin
        @(negedge clk);
        if (restart_short && feed_next >= restart_at && restart_time < 0 && engine_ssb_end()) begin
          $display("tb_pss: two-edge hardware reset before sample %0d", feed_next);
          short_reset();
          clear_monitors();
          ctl_search_start = 1'b1;
          @(negedge clk);
          ctl_search_start = 1'b0;
          restart_time = feed_next;
        end
      end
      if (restart_at == feed_next && !restart_short) begin
        // Reset in mid-search, then start again in the first cycle after it
        $display("tb_pss: %s reset before sample %0d", restart_hard ? "hardware" : "soft", feed_next);
        if (restart_hard) rst_n = 1'b0;
        else srst = 1'b1;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        srst = 1'b0;
        clear_monitors();
        ctl_search_start = 1'b1;
        @(negedge clk);
        ctl_search_start = 1'b0;
        restart_time = feed_next;
      end else if (start_at == feed_next) begin
        ctl_search_start = 1'b1;
        @(negedge clk);
        ctl_search_start = 1'b0;
      end else begin
        @(negedge clk);
      end
      ing_smp_valid = 1'b1;
      ing_smp_time = feed_next;
      ing_smp_a0 = {quant12(sig.im[0][feed_next]), quant12(sig.re[0][feed_next])};
      ing_smp_a1 = {quant12(sig.im[1][feed_next]), quant12(sig.re[1][feed_next])};
      @(negedge clk);
      ing_smp_valid = 1'b0;
      feed_next++;
    end
    feeding = 1'b0;
  endtask

  // Hardware reset over two clock edges, the shortest that the block's
  // reset synchronizer passes on. It is asserted just after the half-band
  // engine has read the last pair of an SSB-rate output, so that pair's
  // flags are still in the engine's pipeline when the reset ends.
  function automatic bit engine_ssb_end();
    return dut.u_engine.eng_valid_r && dut.u_engine.eng_last_r &&
        (dut.u_engine.eng_stage_r == (ctl_ssb_mu ? 2'd0 : 2'd1));
  endfunction

  task automatic short_reset();
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    quiet_until = cycle + 64;
  endtask

  // Check the chain quiet after a reset, because no output can form from
  // the few pairs fed in the first 64 cycles
  always @(posedge clk) begin
    if (rst_n && cycle < quiet_until && (pss_cap_wr || dut.ssb_valid || dut.chain_pss_valid)) begin
      fail($sformatf("chain output %0d cycles after the reset (capture %0b, SSB rate %0b, PSS rate %0b)",
                     cycle + 64 - quiet_until, pss_cap_wr, dut.ssb_valid, dut.chain_pss_valid));
    end
  end

  // Capture announcements
  int cap_time[CAP_DEPTH];
  bit cap_seen[CAP_DEPTH];
  int cap_writes;
  int cap_last_time;

  always @(posedge clk) begin
    if (rst_n && pss_cap_wr) begin
      cap_time[pss_cap_wr_addr] <= pss_cap_wr_time;
      cap_seen[pss_cap_wr_addr] <= 1'b1;
      cap_writes <= cap_writes + 1;
      cap_last_time <= pss_cap_wr_time;
    end
  end

  // Read one capture entry through the FFT port
  task automatic cap_read(int addr, output int v[4]);
    @(negedge clk);
    fft_cap_rd_en = 1'b1;
    fft_cap_rd_addr = addr[9:0];
    @(negedge clk);
    fft_cap_rd_en = 1'b0;
    for (int k = 0; k < 4; k++) v[k] = sext10(pss_cap_rd_data[k*10+:10]);
  endtask

  // Metric stream of the DUT, for the rule check and the reference
  typedef struct {
    int index;
    int metric;
  } metric_t;
  metric_t met_seen[3][$];

  always @(posedge clk) begin
    if (rst_n && !srst && dut.div_valid) begin
      metric_t m;
      m.index = dut.div_index;
      m.metric = dut.div_metric;
      met_seen[dut.div_nid2].push_back(m);
    end
    if (rst_n && $test$plusargs("DEBUG") && dut.met_valid && dut.met_ready && dut.met_index < 12) begin
      $display("tb_pss: debug window %0d N_ID2 %0d num %0d energy %0d", dut.met_index, dut.met_nid2,
               dut.met_num, dut.met_energy);
    end
  end

  // SSB-rate and PSS-rate samples of the chain (14-bit parts), for the
  // response and full-scale measurements
  real ssb_re[2][$];
  real ssb_im[2][$];
  int ssb_times[$];
  real pss_re[2][$];
  real pss_im[2][$];
  int pss_times[$];

  always @(posedge clk) begin
    if (rst_n && dut.ssb_valid) begin
      for (int a = 0; a < 2; a++) begin
        ssb_re[a].push_back(real'($signed(dut.ssb_word[a*28+:14])));
        ssb_im[a].push_back(real'($signed(dut.ssb_word[a*28+14+:14])));
      end
      ssb_times.push_back(dut.ssb_time);
    end
  end

  always @(posedge clk) begin
    if (rst_n && dut.chain_pss_valid) begin
      for (int a = 0; a < 2; a++) begin
        pss_re[a].push_back(real'($signed(dut.chain_pss_word[a*28+:14])));
        pss_im[a].push_back(real'($signed(dut.chain_pss_word[a*28+14+:14])));
      end
      pss_times.push_back(dut.chain_pss_time);
    end
  end

  // Candidates and the list
  typedef struct {
    int entry;
    int time_v;
    int pos;
    int nid2;
    int rot;
    int metric;
    logic [3:0] new_mask;
    int pos_time;
  } cand_t;
  cand_t cands[$];
  int search_ends;
  bit end_seen;

  always @(posedge clk) begin
    if (rst_n && !srst) begin
      if (pss_cand_valid) begin
        cand_t c;
        c.entry = pss_cand_entry;
        c.time_v = pss_cand_time;
        c.pos = pss_cand_pos;
        c.nid2 = pss_cand_nid2;
        c.rot = $signed(pss_cand_rot);
        c.metric = pss_cand_metric;
        c.new_mask = pss_peak_new;
        c.pos_time = cap_time[pss_cand_pos];
        cands.push_back(c);
      end else if (pss_peak_new != 4'd0) begin
        fail("pss_peak_new without a candidate");
      end
      if (pss_search_end) begin
        search_ends <= search_ends + 1;
        end_seen <= 1'b1;
      end
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (run_limit != 0 && cycle > run_limit) begin
      $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
    end
  end

  // Reset the unit and the monitors
  task automatic hw_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic clear_monitors();
    for (int m = 0; m < 3; m++) met_seen[m].delete();
    cands.delete();
    end_seen = 1'b0;
    for (int a = 0; a < 2; a++) begin
      pss_re[a].delete();
      pss_im[a].delete();
      ssb_re[a].delete();
      ssb_im[a].delete();
    end
    pss_times.delete();
    ssb_times.delete();
  endtask

  // Time from the first pair after a reset to the first PSS-rate sample time:
  // the chain's last stage fills 47 inputs behind the others, less its delay
  function automatic int refill_of(bit mu);
    return mu ? (7 + 2 * 46 + 4 * 46) - (3 + 46 + 92) : (7 + 2 * 46 + 4 * 46 + 8 * 46) - (3 + 46 + 92 + 184);
  endfunction

  function automatic int step_of(bit mu);
    return mu ? 8 : 16;
  endfunction

  // ---------------------------------------------------------------------
  // Capture contents against the transmitted SSB
  // ---------------------------------------------------------------------

  // Gain of every SSB subcarrier in one captured symbol
  task automatic measure_symbol(bit mu, int t_useful, real sc_re[SSB_NSC], real sc_im[SSB_NSC],
                                real gain_re, real gain_im, output real gain_db[SSB_NSC],
                                output real evm_db, output int offset);
    int step = mu ? 4 : 8;
    int n_fft = mu ? 1024 : 2048;
    int best = -1;
    int best_time = 0;
    real y_re[];
    real y_im[];
    real g_re[SSB_NSC];
    real g_im[SSB_NSC];
    real common_re = 0.0;
    real common_im = 0.0;
    real err = 0.0;
    real ref_power = 0.0;
    int start_entry;
    // Entry at or just before the useful part, within the CP
    for (int e = 0; e < CAP_DEPTH; e++) begin
      if (!cap_seen[e]) continue;
      if (cap_time[e] <= t_useful && cap_time[e] > t_useful - step) begin
        best = e;
        best_time = cap_time[e];
      end
    end
    offset = t_useful - best_time;
    if (best < 0) begin
      fail($sformatf("no capture entry for the symbol at %0d", t_useful));
      evm_db = 0.0;
      return;
    end
    start_entry = best;
    y_re = new[2 * SSB_N];
    y_im = new[2 * SSB_N];
    for (int n = 0; n < SSB_N; n++) begin
      int v[4];
      int addr = (start_entry + n) % CAP_DEPTH;
      cap_read(addr, v);
      check(cap_time[addr] == best_time + n * step,
            $sformatf("entry %0d time %0d, expected %0d", addr, cap_time[addr], best_time + n * step));
      y_re[n] = real'(v[0] * CAP_SCALE);
      y_im[n] = real'(v[1] * CAP_SCALE);
    end
    for (int k = 0; k < SSB_NSC; k++) begin
      real b_re;
      real b_im;
      real x_re;
      real x_im;
      real rot = TWO_PI * real'(k - SSB_CENTRE) * real'(best_time - t_useful) / real'(n_fft);
      dft_bin(y_re, y_im, 0, SSB_N, real'(k - SSB_CENTRE), b_re, b_im);
      // Transmitted value with the window's delay and the channel gain
      x_re = (sc_re[k] * gain_re - sc_im[k] * gain_im) * real'(SSB_N);
      x_im = (sc_re[k] * gain_im + sc_im[k] * gain_re) * real'(SSB_N);
      begin
        real r_re = x_re * $cos(rot) - x_im * $sin(rot);
        real r_im = x_re * $sin(rot) + x_im * $cos(rot);
        real den = r_re * r_re + r_im * r_im;
        g_re[k] = (b_re * r_re + b_im * r_im) / den;
        g_im[k] = (b_im * r_re - b_re * r_im) / den;
      end
      gain_db[k] = db20($sqrt(g_re[k] * g_re[k] + g_im[k] * g_im[k]));
      if (k >= 8 && k < 232) begin
        common_re += g_re[k];
        common_im += g_im[k];
      end
    end
    // Error after the mixer's common phase, over subcarriers 8 to 231
    begin
      real mag = $sqrt(common_re * common_re + common_im * common_im);
      common_re /= mag;
      common_im /= mag;
    end
    for (int k = 8; k < 232; k++) begin
      real d_re = g_re[k] - common_re;
      real d_im = g_im[k] - common_im;
      err += d_re * d_re + d_im * d_im;
      ref_power += 1.0;
    end
    evm_db = 10.0 * $log10(err / ref_power + 1.0e-30);
  endtask

  task automatic test_capture(bit mu);
    int n_fft = mu ? 1024 : 2048;
    int cp = mu ? 72 : 144;
    int shift = rng.range(-40, 40);
    int t_pss = 4000 + rng.range(0, 500);
    int length = t_pss + 4 * (n_fft + cp) + 1000;
    real gain_re[2];
    real gain_im[2];
    real worst_inner = 0.0;
    real worst_evm = -200.0;
    real edge_low[8];
    real edge_high[8];
    real gain_sum[SSB_NSC];
    tb_rng content = new(seed + 17);
    real amp = 20.0;
    ctl_ssb_mu = mu;
    ctl_ssb_shift = 16'(shift);
    for (int a = 0; a < 2; a++) begin
      real ph = rng.uniform_range(0.0, TWO_PI);
      gain_re[a] = amp * $cos(ph);
      gain_im[a] = amp * $sin(ph);
    end
    sig = new(length);
    $display("tb_pss: capture, %0d kHz SSB, shift %0d, PSS useful part at %0d", mu ? 30 : 15, shift,
             t_pss);
    foreach (gain_sum[k]) gain_sum[k] = 0.0;
    for (int l = 0; l < 4; l++) begin
      real sc_re[SSB_NSC];
      real sc_im[SSB_NSC];
      real g_db[SSB_NSC];
      real evm;
      int offset;
      for (int k = 0; k < SSB_NSC; k++) begin
        sc_re[k] = (content.next() & 1) ? 0.7071 : -0.7071;
        sc_im[k] = (content.next() & 1) ? 0.7071 : -0.7071;
      end
      sig.add_symbol(t_pss + l * (n_fft + cp), cp, mu, shift, 0.0, sc_re, sc_im, gain_re, gain_im);
    end
    // Measure each symbol while it is in the buffer, 768 entries back
    hw_reset();
    feed_next = 0;
    content = new(seed + 17);
    for (int l = 0; l < 4; l++) begin
      real sc_re[SSB_NSC];
      real sc_im[SSB_NSC];
      real g_db[SSB_NSC];
      real evm;
      int offset;
      for (int k = 0; k < SSB_NSC; k++) begin
        sc_re[k] = (content.next() & 1) ? 0.7071 : -0.7071;
        sc_im[k] = (content.next() & 1) ? 0.7071 : -0.7071;
      end
      feed_end = t_pss + l * (n_fft + cp) + n_fft + 600;
      feed();
      repeat (50) @(negedge clk);
      measure_symbol(mu, t_pss + l * (n_fft + cp), sc_re, sc_im, gain_re[0], gain_im[0], g_db, evm,
                     offset);
      for (int k = 0; k < SSB_NSC; k++) gain_sum[k] += g_db[k] / 4.0;
      if (evm > worst_evm) worst_evm = evm;
      $display("tb_pss: symbol %0d window %0d samples early, EVM %.1f dB", l, offset, evm);
    end
    for (int k = 8; k < 232; k++) begin
      real dev = (gain_sum[k] < 0.0) ? -gain_sum[k] : gain_sum[k];
      if (dev > worst_inner) worst_inner = dev;
    end
    for (int k = 0; k < 8; k++) begin
      edge_low[k] = gain_sum[k];
      edge_high[k] = gain_sum[232+k];
    end
    $display("tb_pss: mean gain of subcarriers 8 to 231 within %.3f dB, with the chain's own ISI",
             worst_inner);
    $display("tb_pss: subcarriers 0 to 7 (dB): %.2f %.2f %.2f %.2f %.2f %.2f %.2f %.2f", edge_low[0],
             edge_low[1], edge_low[2], edge_low[3], edge_low[4], edge_low[5], edge_low[6],
             edge_low[7]);
    $display("tb_pss: subcarriers 232 to 239 (dB): %.2f %.2f %.2f %.2f %.2f %.2f %.2f %.2f",
             edge_high[0], edge_high[1], edge_high[2], edge_high[3], edge_high[4], edge_high[5],
             edge_high[6], edge_high[7]);
    check(worst_evm <= CAP_EVM_DB, $sformatf("capture EVM %.1f dB", worst_evm));
  endtask

  // ---------------------------------------------------------------------
  // Filter responses with tones
  // ---------------------------------------------------------------------

  // Gain of the SSB stream and of the PSS stream at one set of tones, over
  // the last 256 samples of each
  task automatic tone_run(bit mu, int shift, real freqs[$], real amp, output real ssb_gain[$],
                          output real pss_gain[$]);
    int length = mu ? 2400 : 4800;
    sig = new(length);
    foreach (freqs[i]) begin
      sig.add_tone(freqs[i] + real'(shift) * 7500.0, amp, rng.uniform_range(0.0, TWO_PI),
                   rng.uniform_range(0.0, TWO_PI));
    end
    hw_reset();
    clear_monitors();
    feed_next = 0;
    feed_end = length;
    feed();
    repeat (50) @(negedge clk);
    ssb_gain.delete();
    pss_gain.delete();
    // Gains of antenna 0 for every tone, then those of antenna 1
    for (int a = 0; a < 2; a++) begin
      foreach (freqs[i]) begin
        real acc_re = 0.0;
        real acc_im = 0.0;
        for (int n = ssb_times.size() - SSB_N; n < ssb_times.size(); n++) begin
          real angle = -TWO_PI * freqs[i] * real'(ssb_times[n]) / FS;
          acc_re += ssb_re[a][n] * $cos(angle) - ssb_im[a][n] * $sin(angle);
          acc_im += ssb_re[a][n] * $sin(angle) + ssb_im[a][n] * $cos(angle);
        end
        ssb_gain.push_back($sqrt(acc_re * acc_re + acc_im * acc_im) / real'(SSB_N) / amp);
        acc_re = 0.0;
        acc_im = 0.0;
        for (int n = pss_times.size() - SSB_N; n < pss_times.size(); n++) begin
          real angle = -TWO_PI * freqs[i] * real'(pss_times[n]) / FS;
          acc_re += pss_re[a][n] * $cos(angle) - pss_im[a][n] * $sin(angle);
          acc_im += pss_re[a][n] * $sin(angle) + pss_im[a][n] * $cos(angle);
        end
        pss_gain.push_back($sqrt(acc_re * acc_re + acc_im * acc_im) / real'(SSB_N) / amp);
      end
    end
    check(ssb_times.size() >= SSB_N && pss_times.size() >= SSB_N, "too few stream samples");
  endtask

  task automatic test_response(bit mu);
    real scs = mu ? 30000.0 : 15000.0;
    real fs_ssb = mu ? 7.68e6 : 3.84e6;
    real fs_pss = fs_ssb / 2.0;
    int shift = rng.range(-20, 20);
    real worst_ssb = 0.0;
    real worst_pss = 0.0;
    real worst_edge = 0.0;
    real edge_64 = 0.0;
    real worst_stop_ssb = -200.0;
    real worst_stop_pss = -200.0;
    real worst_stop_ssb_f = 0.0;
    real worst_stop_pss_f = 0.0;
    real freqs[$];
    real g_ssb[$];
    real g_pss[$];
    ctl_ssb_mu = mu;
    ctl_ssb_shift = 16'(shift);
    $display("tb_pss: responses, %0d kHz SSB, shift %0d", mu ? 30 : 15, shift);

    // Passband at subcarrier centres, eight tones at a time on distinct bins
    for (int first = 0; first < SSB_NSC; first += 8) begin
      freqs.delete();
      for (int k = first; k < first + 8; k++) freqs.push_back(real'(k - SSB_CENTRE) * scs);
      tone_run(mu, shift, freqs, 25.0, g_ssb, g_pss);
      for (int j = 0; j < 16; j++) begin
        int i = j % 8;
        int k = first + i;
        real ssb_db = db20(g_ssb[j]);
        real pss_db = db20(g_pss[j]);
        int rel = k - SSB_CENTRE;
        if (k >= 8 && k < 232) begin
          if ((ssb_db < 0.0 ? -ssb_db : ssb_db) > worst_ssb) worst_ssb = (ssb_db < 0.0) ? -ssb_db : ssb_db;
        end
        if (rel >= -60 && rel <= 58) begin
          if ((pss_db < 0.0 ? -pss_db : pss_db) > worst_pss) worst_pss = (pss_db < 0.0) ? -pss_db : pss_db;
        end else if (rel >= -63 && rel <= 62) begin
          if (-pss_db > worst_edge) worst_edge = -pss_db;
        end else if (rel == -64) begin
          edge_64 = -pss_db;
        end
        if (k < 8 || k >= 232 || rel < -58 || rel > 56) begin
          $display("tb_pss:   subcarrier %0d, antenna %0d: SSB stream %.3f dB, PSS stream %.3f dB", k,
                   j / 8, ssb_db, pss_db);
        end
      end
    end

    // Stopband: tones whose alias lands on SSB subcarriers 8 to 231, first
    // next to the response's worst points, then anywhere below the input
    // rate's Nyquist frequency
    for (int group = 0; group < 26; group++) begin
      freqs.delete();
      if (group == 0) begin
        freqs.push_back(real'(14 - SSB_CENTRE) * scs + fs_ssb);
        freqs.push_back(real'(226 - SSB_CENTRE) * scs - fs_ssb);
      end else if (group == 1) begin
        int low_sc = mu ? 120 : 112;
        int high_sc = mu ? 121 : 128;
        real wraps = mu ? 2.0 : 4.0;
        freqs.push_back(real'(low_sc - SSB_CENTRE) * scs + wraps * fs_ssb);
        freqs.push_back(real'(high_sc - SSB_CENTRE) * scs - wraps * fs_ssb);
      end else begin
        while (freqs.size() < 2) begin
          real alias_f = real'(rng.range(8 - SSB_CENTRE, 231 - SSB_CENTRE)) * scs;
          int wrap = rng.range(1, mu ? 2 : 4);
          real f = alias_f + real'((rng.next() & 1) ? wrap : -wrap) * fs_ssb;
          if (f >= -15.36e6 && f < 15.36e6) freqs.push_back(f);
        end
      end
      tone_run(mu, shift, freqs, 900.0, g_ssb, g_pss);
      foreach (g_ssb[j]) begin
        real ssb_db = db20(g_ssb[j]);
        if ($test$plusargs("VERBOSE"))
          $display("tb_pss:   tone %.0f Hz, antenna %0d: SSB stream %.1f dB", freqs[j % 2], j / 2, ssb_db);
        if (ssb_db > worst_stop_ssb) begin
          worst_stop_ssb = ssb_db;
          worst_stop_ssb_f = freqs[j % 2];
        end
      end
      freqs.delete();
      for (int i = 0; i < 2; i++) begin
        real alias_f = real'(rng.range(-55, 55)) * scs;
        int wrap = rng.range(1, mu ? 3 : 7);
        real f = alias_f + real'((rng.next() & 1) ? wrap : -wrap) * fs_pss;
        freqs.push_back(f);
      end
      tone_run(mu, shift, freqs, 900.0, g_ssb, g_pss);
      foreach (g_pss[j]) begin
        real pss_db = db20(g_pss[j]);
        if (pss_db > worst_stop_pss) begin
          worst_stop_pss = pss_db;
          worst_stop_pss_f = freqs[j % 2];
        end
      end
    end
    $display("tb_pss: SSB stream, subcarriers 8 to 231 within %.3f dB (specification %.1f dB)",
             worst_ssb, SSB_PASS_DB);
    $display("tb_pss: PSS stream, subcarriers -60 to 58 within %.3f dB (specification %.1f dB)",
             worst_pss, PSS_PASS_DB);
    $display("tb_pss: PSS stream, subcarriers -63 to -61 and 59 to 62 down %.3f dB at most, -64 down %.3f dB (specification %.1f dB)",
             worst_edge, edge_64, PSS_EDGE_DB);
    $display("tb_pss: largest alias into SSB subcarriers 8 to 231 %.1f dB (tone at %.0f Hz, specification %.1f dB)",
             worst_stop_ssb, worst_stop_ssb_f, STOP_DB);
    $display("tb_pss: largest alias into the PSS band %.1f dB (tone at %.0f Hz)", worst_stop_pss,
             worst_stop_pss_f);
    check(worst_ssb <= SSB_PASS_DB, "SSB stream passband");
    check(worst_pss <= PSS_PASS_DB, "PSS stream passband");
    check(worst_edge <= PSS_EDGE_DB, "PSS stream edge subcarriers");
    check(worst_stop_ssb <= STOP_DB, "SSB stream stopband");
    check(worst_stop_pss <= STOP_DB, "PSS stream stopband");
    if ($test$plusargs("EDGE64")) begin
      check(edge_64 <= PSS_EDGE_DB, $sformatf("PSS subcarrier -64 down %.3f dB", edge_64));
    end
  endtask

  // ---------------------------------------------------------------------
  // Searches
  // ---------------------------------------------------------------------

  typedef struct {
    int nid2;
    int t_useful;
    real cfo_hz;
    real amp;
  } cell_t;
  cell_t cells[$];

  // Expected peaks from the rule of the specification on the DUT metric stream
  typedef struct {
    int nid2;
    int index;
    int metric;
    longint order;
  } peak_t;

  function automatic void model_peaks(int nwin, int thresh, int spacing, output peak_t peaks[$]);
    peaks.delete();
    for (int m = 0; m < 3; m++) begin
      for (int t = 0; t < nwin; t++) begin
        int v = met_seen[m][t].metric;
        bit ok = (v > thresh);
        for (int u = t - spacing; ok && u <= t + spacing; u++) begin
          if (u < 0 || u >= nwin || u == t) continue;
          if (u < t && met_seen[m][u].metric >= v) ok = 0;
          if (u > t && met_seen[m][u].metric > v) ok = 0;
        end
        if (ok) begin
          peak_t p;
          int at = t + spacing;
          p.nid2 = m;
          p.index = t;
          p.metric = v;
          // Confirmed when window t + SPACING is processed, in the unit's
          // order of batches of four, or at the end in hypothesis order
          if (at < nwin) p.order = longint'(at / 4) * 12 + m * 4 + (at % 4);
          else p.order = 64'd1 << 40 + m;
          peaks.push_back(p);
        end
      end
    end
    peaks.sort() with (item.order);
  endfunction

  // Reference metric per window from the ideal chain
  real ref_metric[3][];
  real ref_ph_re[3][];
  real ref_ph_im[3][];

  task automatic reference_metrics(bit mu, int shift, int time0, int nwin);
    int step = step_of(mu);
    real cutoff = mu ? 1.92e6 : 0.96e6;
    real r_re[2][];
    real r_im[2][];
    real p_re[PSS_N];
    real p_im[PSS_N];
    int nsmp = nwin + PSS_N;
    for (int a = 0; a < 2; a++) begin
      r_re[a] = new[nsmp];
      r_im[a] = new[nsmp];
    end
    for (int k = 0; k < nsmp; k++) begin
      real o_re[2];
      real o_im[2];
      ideal_sample(sig, shift, time0 + k * step, cutoff, PSS_CUTOFF_HALF, o_re, o_im);
      for (int a = 0; a < 2; a++) begin
        r_re[a][k] = o_re[a];
        r_im[a][k] = o_im[a];
      end
    end
    for (int m = 0; m < 3; m++) begin
      pss_time(m, p_re, p_im);
      ref_metric[m] = new[nwin];
      ref_ph_re[m] = new[nwin];
      ref_ph_im[m] = new[nwin];
      for (int t = 0; t < nwin; t++) begin
        real mv;
        real pr;
        real pi;
        window_metric(r_re, r_im, t, p_re, p_im, mv, pr, pi);
        ref_metric[m][t] = mv;
        ref_ph_re[m][t] = pr;
        ref_ph_im[m][t] = pi;
      end
    end
  endtask

  // Run one search over the signal and check everything against the models
  task automatic run_search(bit mu, int shift, int t_start, int len, int thresh, int spacing,
                            bit use_reference, real ffo_tol_hz, bit expect_all);
    int step = step_of(mu);
    int time0;
    int nwin;
    peak_t peaks[$];
    peak_t list[$];
    int cand_i = 0;
    real worst_metric_err = 0.0;
    ctl_ssb_mu = mu;
    ctl_ssb_shift = 16'(shift);
    ctl_search_len = 24'(len);
    ctl_search_thresh = 16'(thresh);
    ctl_search_spacing = 8'(spacing);
    start_at = t_start;
    search_ends = 0;
    clear_monitors();
    feed_next = 0;
    feed_end = sig.length;
    hw_reset();
    feeding = 1'b1;
    fork
      feed();
    join_none
    wait (end_seen || !feeding);
    if (!end_seen) begin
      fail("the search did not end before the signal ran out");
      return;
    end
    disable fork;
    feeding = 1'b0;
    ing_smp_valid = 1'b0;
    if (restart_at >= 0) begin
      check(restart_time >= 0, "no restart");
      check(search_ends == 1, $sformatf("%0d search ends, only the restarted search may end", search_ends));
      t_start = restart_time;
    end

    // Window count and order of the metric stream
    // After a reset the chain must refill before its first PSS-rate sample
    time0 = dut.u_corr.corr_time0;
    check(time0 >= t_start && time0 < t_start + step + ((restart_at >= 0) ? refill_of(mu) : 0),
          $sformatf("first window at %0d, search from %0d", time0, t_start));
    nwin = 0;
    while (time0 + nwin * step < t_start + len) nwin++;
    $display("tb_pss: search from %0d for %0d pairs, %0d windows from %0d", t_start, len, nwin,
             time0);
    for (int m = 0; m < 3; m++) begin
      check(met_seen[m].size() == nwin,
            $sformatf("hypothesis %0d: %0d metrics for %0d windows", m, met_seen[m].size(), nwin));
      foreach (met_seen[m][t]) begin
        if (met_seen[m][t].index != t) begin
          fail($sformatf("hypothesis %0d: metric %0d has index %0d", m, t, met_seen[m][t].index));
          break;
        end
      end
    end
    if (errors != 0) return;

    // Metric against the reference chain: window by window where the signal
    // dominates, and on average over the window
    if (use_reference) begin
      int worst_t = 0;
      int worst_m = 0;
      real sum_unit = 0.0;
      real sum_ref = 0.0;
      reference_metrics(mu, shift, time0, nwin);
      for (int m = 0; m < 3; m++) begin
        for (int t = 0; t < nwin; t++) begin
          real got = real'(met_seen[m][t].metric) / 65536.0;
          real want = ref_metric[m][t];
          real err = (got > want) ? got - want : want - got;
          sum_unit += got;
          sum_ref += want;
          if (want < METRIC_SIGNAL) continue;
          if (want > 0.99) want = 0.99;
          checks++;
          if (err - METRIC_REL * want > worst_metric_err) begin
            worst_metric_err = err - METRIC_REL * want;
            worst_t = t;
            worst_m = m;
          end
        end
      end
      $display("tb_pss: mean metric %.4f, reference %.4f", sum_unit / (3 * nwin), sum_ref / (3 * nwin));
      check(sum_unit <= sum_ref * (1.0 + METRIC_MEAN_REL) && sum_unit >= sum_ref * (1.0 - METRIC_MEAN_REL),
            "mean metric against the reference chain");
      $display("tb_pss: worst metric error beyond %.0f%% of the reference where it exceeds %.2f: %.4f (window %0d, N_ID2 %0d, unit %.4f, reference %.4f)",
               METRIC_REL * 100.0, METRIC_SIGNAL, worst_metric_err, worst_t, worst_m,
               real'(met_seen[worst_m][worst_t].metric) / 65536.0, ref_metric[worst_m][worst_t]);
      check(worst_metric_err <= METRIC_ABS, "metric against the reference chain");
    end

    // Peaks, candidates and list against the rule
    model_peaks(nwin, thresh, spacing, peaks);
    foreach (peaks[i]) begin
      int rank = 0;
      logic [3:0] mask = 4'd0;
      foreach (list[e]) if (list[e].metric >= peaks[i].metric) rank++;
      if (rank >= NPEAK) continue;
      for (int e = rank; e < NPEAK && e <= list.size(); e++) mask[e] = 1'b1;
      list.insert(rank, peaks[i]);
      if (list.size() > NPEAK) list.pop_back();
      if (cand_i >= cands.size()) begin
        fail($sformatf("missing candidate for the peak at window %0d, N_ID2 %0d, metric %0d",
                       peaks[i].index, peaks[i].nid2, peaks[i].metric));
        continue;
      end
      begin
        cand_t c = cands[cand_i];
        check(c.entry == rank && c.nid2 == peaks[i].nid2 && c.metric == peaks[i].metric &&
              c.time_v == time0 + peaks[i].index * step && c.new_mask == mask,
              $sformatf("candidate %0d: entry %0d N_ID2 %0d metric %0d time %0d new %b, expected %0d %0d %0d %0d %b",
                        cand_i, c.entry, c.nid2, c.metric, c.time_v, c.new_mask, rank,
                        peaks[i].nid2, peaks[i].metric, time0 + peaks[i].index * step, mask));
        // Capture position of the same sample
        check(c.pos_time == c.time_v,
              $sformatf("candidate %0d: position %0d holds time %0d, not %0d", cand_i, c.pos,
                        c.pos_time, c.time_v));
      end
      cand_i++;
    end
    check(cand_i == cands.size(), $sformatf("%0d candidates, expected %0d", cands.size(), cand_i));
    $display("tb_pss: %0d peaks above the threshold, %0d kept", peaks.size(), list.size());
    for (int e = 0; e < NPEAK; e++) begin
      bit valid = (e < list.size());
      check(pss_peak_valid[e] == valid, $sformatf("entry %0d valid %0b", e, pss_peak_valid[e]));
      if (valid) begin
        int got_time = pss_peak_time[e*32+:32];
        int got_ffo = $signed(pss_peak_ffo[e*32+:32]);
        real ffo_hz = real'(got_ffo) * FS / 4294967296.0;
        check(pss_peak_nid2[e*2+:2] == list[e].nid2 && pss_peak_metric[e*16+:16] == list[e].metric &&
              got_time == time0 + list[e].index * step,
              $sformatf("entry %0d differs from the model", e));
        // Frequency offset against the reference's phase product, at peaks
        // that sit on a PSS
        if (use_reference && ref_metric[list[e].nid2][list[e].index] >= METRIC_SIGNAL &&
            on_cell(list[e].nid2, got_time, step)) begin
          real ref_hz = $atan2(ref_ph_im[list[e].nid2][list[e].index],
                               ref_ph_re[list[e].nid2][list[e].index]) / TWO_PI / (32.0 * real'(step) / FS);
          real err = ffo_hz - ref_hz;
          $display("tb_pss: entry %0d: N_ID2 %0d, window %0d, time %0d, M %.4f, FFO %.0f Hz, reference %.0f Hz",
                   e, list[e].nid2, list[e].index, got_time, real'(list[e].metric) / 65536.0, ffo_hz,
                   ref_hz);
          if (err < 0.0) err = -err;
          check(err <= FFO_REF_SCS * (mu ? 30000.0 : 15000.0),
                $sformatf("entry %0d: FFO %.0f Hz, reference %.0f Hz", e, ffo_hz, ref_hz));
        end else begin
          $display("tb_pss: entry %0d: N_ID2 %0d, window %0d, time %0d, M %.4f, FFO %.0f Hz",
                   e, list[e].nid2, list[e].index, got_time, real'(list[e].metric) / 65536.0, ffo_hz);
        end
        // Candidate rotation agrees with the frequency offset
        foreach (cands[i]) begin
          if (cands[i].time_v == got_time && cands[i].nid2 == list[e].nid2) begin
            real rot_hz = real'(cands[i].rot) / 65536.0 * FS / real'(step / 2);
            real err = rot_hz - ffo_hz;
            if (err < 0.0) err = -err;
            check(err <= FS / real'(step / 2) / 65536.0,
                  $sformatf("entry %0d: rotation %.0f Hz, FFO %.0f Hz", e, rot_hz, ffo_hz));
          end
        end
      end
    end

    // Every cell inside the window found with its timing and offset
    foreach (cells[c]) begin
      bit in_window = (cells[c].t_useful >= t_start) && (cells[c].t_useful < t_start + len);
      bit found = 1'b0;
      for (int e = 0; e < list.size(); e++) begin
        int got_time = pss_peak_time[e*32+:32];
        int got_ffo = $signed(pss_peak_ffo[e*32+:32]);
        real ffo_hz = real'(got_ffo) * FS / 4294967296.0;
        int dt = got_time - cells[c].t_useful;
        if (list[e].nid2 != cells[c].nid2 || dt < -step || dt > step) continue;
        found = 1'b1;
        begin
          real err = ffo_hz - cells[c].cfo_hz;
          real tol = ffo_tol_hz + FFO_TRUTH_BIAS * ((cells[c].cfo_hz < 0.0) ? -cells[c].cfo_hz : cells[c].cfo_hz);
          if (err < 0.0) err = -err;
          $display("tb_pss: cell %0d (N_ID2 %0d at %0d, %.0f Hz) in entry %0d, timing %0d, FFO error %.0f Hz",
                   c, cells[c].nid2, cells[c].t_useful, cells[c].cfo_hz, e, dt, ffo_hz - cells[c].cfo_hz);
          check(err <= tol, $sformatf("cell %0d: FFO error %.0f Hz, tolerance %.0f Hz", c, err, tol));
        end
      end
      if (in_window && expect_all) check(found, $sformatf("cell %0d not in the list", c));
      if (!in_window) check(!found, $sformatf("cell %0d outside the window reported", c));
    end
  endtask

  function automatic bit on_cell(int nid2, int time_v, int step);
    foreach (cells[c]) begin
      if (cells[c].nid2 == nid2 && time_v - cells[c].t_useful >= -step &&
          time_v - cells[c].t_useful <= step)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Build a signal with the cells and noise
  task automatic build_search_signal(bit mu, int shift, int length, real snr_db);
    real sigma;
    sig = new(length);
    foreach (cells[c]) begin
      real g_re[2];
      real g_im[2];
      for (int a = 0; a < 2; a++) begin
        real ph = rng.uniform_range(0.0, TWO_PI);
        g_re[a] = cells[c].amp * $cos(ph);
        g_im[a] = cells[c].amp * $sin(ph);
      end
      add_ssb(sig, rng, cells[c].t_useful, mu, shift, cells[c].nid2, cells[c].cfo_hz, g_re, g_im);
    end
    // Per-RE SNR of the first cell in an N-point transform: sigma per
    // component is amp sqrt(N / 2) / SNR
    if (cells.size() == 0) begin
      sig.add_noise(rng, NOISE_ONLY_SIGMA);
    end else if (snr_db < 90.0) begin
      real n_fft = mu ? 1024.0 : 2048.0;
      sigma = cells[0].amp * $sqrt(n_fft / 2.0) / $pow(10.0, snr_db / 20.0);
      sig.add_noise(rng, sigma);
    end
  endtask


  // ---------------------------------------------------------------------
  // Full-scale pairs through the mixer and the chain
  // ---------------------------------------------------------------------

  // Half-band taps of the Interface specification, section SSB transform
  function automatic real hb1_tap(int p);
    case (p < 0 ? -p : p)
      0: return 0.5;
      1: return 75.0 / 256.0;
      3: return -12.0 / 256.0;
      default: return 0.0;
    endcase
  endfunction

  function automatic real hb_tap(int p);
    int q = (p < 0) ? -p : p;
    int c[12] = '{5200, -1696, 988, -664, 483, -356, 267, -202, 150, -108, 76, -87};
    if (q == 0) return 0.5;
    if (q % 2 == 0 || q > 23) return 0.0;
    return real'(c[(q-1)/2]) / 16384.0;
  endfunction

  // Cascade of HB1 and the given number of 47-tap stages, centred at
  // index half
  function automatic void cascade(int stages, output real g[], output int half);
    real cur[];
    cur = new[7];
    for (int i = 0; i < 7; i++) cur[i] = hb1_tap(i - 3);
    half = 3;
    for (int s = 0; s < stages; s++) begin
      int up = 2 << s;
      int new_half = half + 23 * up;
      real next[] = new[2 * new_half + 1];
      foreach (next[i]) next[i] = 0.0;
      for (int j = -23; j <= 23; j++) begin
        real w = hb_tap(j);
        if (w == 0.0) continue;
        for (int i = 0; i < cur.size(); i++) next[i + (j + 23) * up] += w * cur[i];
      end
      cur = next;
      half = new_half;
    end
    g = cur;
  endfunction

  // Mixer output of one pair in real arithmetic, with the phase rounded to
  // 2^-9 turns as the specification states
  function automatic void mixed(int shift, int t, real x_re, real x_im, output real m_re,
                                output real m_im);
    int phase = (shift * t) & 4095;
    int index = ((phase + 4) >> 3) & 511;
    real angle = -TWO_PI * real'(index) / 512.0;
    m_re = x_re * $cos(angle) - x_im * $sin(angle);
    m_im = x_re * $sin(angle) + x_im * $cos(angle);
  endfunction

  function automatic real mag(real v);
    return (v < 0.0) ? -v : v;
  endfunction

  function automatic real larger(real a, real b);
    return (a > b) ? a : b;
  endfunction

  // Full-scale pairs: diagonal values of 2047 (2048 for negative parts)
  // with signs chosen at a few targets so that one part of the SSB stream
  // reaches its largest value, random signs elsewhere. The SSB and PSS
  // streams and the capture words are compared with the real-arithmetic
  // chain; none of them may be saturated except the capture words.
  task automatic test_fullscale(bit mu);
    localparam real TOL_SSB = 16.0;
    localparam real TOL_PSS = 20.0;
    int length = mu ? 2400 : 4800;
    int shift = rng.range(-600, 600);
    int step = mu ? 4 : 8;
    int first_ssb = mu ? 49 : 141;
    int first_pss = mu ? 141 : 325;
    real g_ssb[];
    real g_pss[];
    int half_ssb;
    int half_pss;
    real m_re[2][];
    real m_im[2][];
    real worst_ssb = 0.0;
    real worst_pss = 0.0;
    real largest_ssb = 0.0;
    real largest_pss = 0.0;
    int saturated = 0;
    int targets = 0;

    cascade(mu ? 1 : 2, g_ssb, half_ssb);
    cascade(mu ? 2 : 3, g_pss, half_pss);
    ctl_ssb_mu = mu;
    ctl_ssb_shift = shift[15:0];
    sig = new(length);
    for (int a = 0; a < 2; a++) begin
      for (int t = 0; t < length; t++) begin
        sig.re[a][t] = (rng.range(0, 1) != 0) ? INGRESS_MAX : INGRESS_MIN;
        sig.im[a][t] = (rng.range(0, 1) != 0) ? INGRESS_MAX : INGRESS_MIN;
      end
    end

    // Targets on the SSB grid: antenna 0 drives I up, antenna 1 drives Q down
    for (int target = first_ssb + 2 * half_ssb; target + half_ssb < length - 8 * half_ssb;
         target += 2 * half_ssb + 8 * step) begin
      for (int q = -half_ssb; q <= half_ssb; q++) begin
        int t = target - q;
        real w = g_ssb[q + half_ssb];
        for (int a = 0; a < 2; a++) begin
          real best = -1.0e30;
          for (int c = 0; c < 4; c++) begin
            real x_re = c[0] ? INGRESS_MAX : INGRESS_MIN;
            real x_im = c[1] ? INGRESS_MAX : INGRESS_MIN;
            real y_re;
            real y_im;
            real score;
            mixed(shift, t, x_re, x_im, y_re, y_im);
            score = (a == 0) ? w * y_re : -w * y_im;
            if (score > best) begin
              best = score;
              sig.re[a][t] = x_re;
              sig.im[a][t] = x_im;
            end
          end
        end
      end
      targets++;
    end

    // Mixer output of the whole signal
    for (int a = 0; a < 2; a++) begin
      m_re[a] = new[length];
      m_im[a] = new[length];
      for (int t = 0; t < length; t++) mixed(shift, t, sig.re[a][t], sig.im[a][t], m_re[a][t], m_im[a][t]);
    end

    $display("tb_pss: full scale, %0d kHz SSB, shift %0d, %0d targets", mu ? 30 : 15, shift,
             targets);
    hw_reset();
    repeat (4) @(negedge clk);
    clear_monitors();
    feed_next = 0;
    feed_end = length;
    steady_gap = 1'b0;
    feed();
    repeat (400) @(negedge clk);

    // SSB stream: grid and values
    check(ssb_times.size() > 100, $sformatf("only %0d SSB samples", ssb_times.size()));
    foreach (ssb_times[n]) begin
      int t = ssb_times[n];
      check(t == first_ssb + n * step, $sformatf("SSB sample %0d at time %0d, expected %0d", n, t,
                                                 first_ssb + n * step));
      if (t - half_ssb < 0 || t + half_ssb >= length) continue;
      for (int a = 0; a < 2; a++) begin
        real s_re = 0.0;
        real s_im = 0.0;
        for (int q = -half_ssb; q <= half_ssb; q++) begin
          s_re += g_ssb[q + half_ssb] * m_re[a][t - q];
          s_im += g_ssb[q + half_ssb] * m_im[a][t - q];
        end
        worst_ssb = larger(worst_ssb, larger(mag(ssb_re[a][n] - s_re), mag(ssb_im[a][n] - s_im)));
        largest_ssb = larger(largest_ssb, larger(mag(ssb_re[a][n]), mag(ssb_im[a][n])));
        check(mag(ssb_re[a][n] - s_re) <= TOL_SSB && mag(ssb_im[a][n] - s_im) <= TOL_SSB,
              $sformatf("SSB sample at %0d antenna %0d: %.0f, %.0f, chain %.1f, %.1f", t, a,
                        ssb_re[a][n], ssb_im[a][n], s_re, s_im));
      end
    end

    // PSS stream
    check(pss_times.size() > 50, $sformatf("only %0d PSS samples", pss_times.size()));
    foreach (pss_times[n]) begin
      int t = pss_times[n];
      check(t == first_pss + n * 2 * step, $sformatf("PSS sample %0d at time %0d, expected %0d", n,
                                                     t, first_pss + n * 2 * step));
      if (t - half_pss < 0 || t + half_pss >= length) continue;
      for (int a = 0; a < 2; a++) begin
        real s_re = 0.0;
        real s_im = 0.0;
        for (int q = -half_pss; q <= half_pss; q++) begin
          s_re += g_pss[q + half_pss] * m_re[a][t - q];
          s_im += g_pss[q + half_pss] * m_im[a][t - q];
        end
        worst_pss = larger(worst_pss, larger(mag(pss_re[a][n] - s_re), mag(pss_im[a][n] - s_im)));
        largest_pss = larger(largest_pss, larger(mag(pss_re[a][n]), mag(pss_im[a][n])));
        check(mag(pss_re[a][n] - s_re) <= TOL_PSS && mag(pss_im[a][n] - s_im) <= TOL_PSS,
              $sformatf("PSS sample at %0d antenna %0d: %.0f, %.0f, chain %.1f, %.1f", t, a,
                        pss_re[a][n], pss_im[a][n], s_re, s_im));
      end
    end
    check(largest_ssb > 4096.0, $sformatf("largest SSB part %.0f, the targets did not reach 4096",
                                          largest_ssb));

    // Capture words: a quarter of the chain, saturated at 10 bits
    for (int e = 0; e < CAP_DEPTH; e++) begin
      int v[4];
      int t;
      if (!cap_seen[e]) continue;
      t = cap_time[e];
      if (t - half_ssb < 0 || t + half_ssb >= length) continue;
      cap_read(e, v);
      for (int a = 0; a < 2; a++) begin
        real s[2] = '{0.0, 0.0};
        for (int q = -half_ssb; q <= half_ssb; q++) begin
          s[0] += g_ssb[q + half_ssb] * m_re[a][t - q];
          s[1] += g_ssb[q + half_ssb] * m_im[a][t - q];
        end
        for (int part = 0; part < 2; part++) begin
          real quarter = s[part] / real'(CAP_SCALE);
          int word = v[2 * a + part];
          if (quarter > 511.5 + TOL_SSB / 4.0) begin
            check(word == 511, $sformatf("capture entry %0d: %0d for %.1f", e, word, quarter));
            saturated++;
          end else if (quarter < -512.5 - TOL_SSB / 4.0) begin
            check(word == -512, $sformatf("capture entry %0d: %0d for %.1f", e, word, quarter));
            saturated++;
          end else if (quarter < 511.5 - TOL_SSB / 4.0 && quarter > -512.5 + TOL_SSB / 4.0) begin
            check(mag(real'(word) - quarter) <= TOL_SSB / 4.0 + 0.5,
                  $sformatf("capture entry %0d: %0d for %.1f", e, word, quarter));
          end
        end
      end
    end
    $display("tb_pss: largest part SSB %.0f, PSS %.0f; worst error SSB %.2f, PSS %.2f; %0d capture parts saturated",
             largest_ssb, largest_pss, worst_ssb, worst_pss, saturated);
  endtask


  // Weak white noise without DC. Every capture word must be the SSB stream
  // sample over 4 rounded half to even, and the mean error of the capture
  // words and of the SSB stream against the real-arithmetic chain must stay
  // far below the 1/8 LSB that rounding half up leaves.
  task automatic test_bias(bit mu);
    localparam real NOISE_RMS = 6.0;
    localparam real CAP_MEAN_TOL = 0.03;
    localparam real SSB_MEAN_TOL = 0.12;
    int length = mu ? 8000 : 16000;
    int shift = rng.range(-600, 600);
    int step = mu ? 4 : 8;
    int first_ssb = mu ? 49 : 141;
    real g_ssb[];
    int half_ssb;
    real m_re[2][];
    real m_im[2][];
    real cap_err_sum = 0.0;
    int cap_count = 0;
    real ssb_err_sum = 0.0;
    int ssb_count = 0;
    real cap_mean;
    real ssb_mean;

    cascade(mu ? 1 : 2, g_ssb, half_ssb);
    ctl_ssb_mu = mu;
    ctl_ssb_shift = shift[15:0];
    sig = new(length);
    for (int a = 0; a < 2; a++) begin
      for (int t = 0; t < length; t++) begin
        sig.re[a][t] = real'($signed(quant12(NOISE_RMS * rng.normal())));
        sig.im[a][t] = real'($signed(quant12(NOISE_RMS * rng.normal())));
      end
    end
    for (int a = 0; a < 2; a++) begin
      m_re[a] = new[length];
      m_im[a] = new[length];
      for (int t = 0; t < length; t++) mixed(shift, t, sig.re[a][t], sig.im[a][t], m_re[a][t], m_im[a][t]);
    end

    $display("tb_pss: bias, %0d kHz SSB, shift %0d, noise %.1f rms per part", mu ? 30 : 15, shift,
             NOISE_RMS);
    hw_reset();
    repeat (4) @(negedge clk);
    clear_monitors();
    for (int e = 0; e < CAP_DEPTH; e++) cap_seen[e] = 1'b0;
    feed_next = 0;
    feed_end = length;
    steady_gap = 1'b0;
    feed();
    repeat (400) @(negedge clk);

    // SSB stream against the chain
    check(ssb_times.size() > 500, $sformatf("only %0d SSB samples", ssb_times.size()));
    foreach (ssb_times[n]) begin
      int t = ssb_times[n];
      if (t - half_ssb < 0 || t + half_ssb >= length) continue;
      for (int a = 0; a < 2; a++) begin
        real s_re = 0.0;
        real s_im = 0.0;
        for (int q = -half_ssb; q <= half_ssb; q++) begin
          s_re += g_ssb[q + half_ssb] * m_re[a][t - q];
          s_im += g_ssb[q + half_ssb] * m_im[a][t - q];
        end
        ssb_err_sum += (ssb_re[a][n] - s_re) + (ssb_im[a][n] - s_im);
        ssb_count += 2;
      end
    end

    // Capture words against the SSB stream and the chain
    for (int e = 0; e < CAP_DEPTH; e++) begin
      int v[4];
      int t;
      int n;
      if (!cap_seen[e]) continue;
      t = cap_time[e];
      n = (t - first_ssb) / step;
      if (t - half_ssb < 0 || t + half_ssb >= length) continue;
      if (n < 0 || n >= ssb_times.size() || ssb_times[n] != t) begin
        fail($sformatf("capture entry %0d at time %0d has no SSB sample", e, t));
        continue;
      end
      cap_read(e, v);
      for (int a = 0; a < 2; a++) begin
        real s[2] = '{0.0, 0.0};
        real stream[2];
        stream[0] = ssb_re[a][n];
        stream[1] = ssb_im[a][n];
        for (int q = -half_ssb; q <= half_ssb; q++) begin
          s[0] += g_ssb[q + half_ssb] * m_re[a][t - q];
          s[1] += g_ssb[q + half_ssb] * m_im[a][t - q];
        end
        for (int part = 0; part < 2; part++) begin
          int expect_word = round_even_quarter(int'(stream[part]));
          check(v[2 * a + part] == expect_word,
                $sformatf("capture entry %0d antenna %0d part %0d: %0d for stream %0d, expected %0d", e,
                          a, part, v[2 * a + part], int'(stream[part]), expect_word));
          cap_err_sum += real'(v[2 * a + part]) - s[part] / real'(CAP_SCALE);
          cap_count++;
        end
      end
    end

    check(cap_count > 2000, $sformatf("only %0d capture parts compared", cap_count));
    cap_mean = cap_err_sum / real'((cap_count > 0) ? cap_count : 1);
    ssb_mean = ssb_err_sum / real'((ssb_count > 0) ? ssb_count : 1);
    $display("tb_pss: mean error of %0d capture parts %.4f LSB, of %0d SSB stream parts %.4f ingress units",
             cap_count, cap_mean, ssb_count, ssb_mean);
    check(mag(cap_mean) <= CAP_MEAN_TOL, $sformatf("capture mean error %.4f LSB beyond %.2f", cap_mean,
                                                   CAP_MEAN_TOL));
    check(mag(ssb_mean) <= SSB_MEAN_TOL, $sformatf("SSB stream mean error %.4f beyond %.2f", ssb_mean,
                                                   SSB_MEAN_TOL));
  endtask

  // A quarter of a stream part rounded half to even, saturated to 10 bits
  function automatic int round_even_quarter(int value);
    int floor_q = value >>> 2;
    int rest = value - 4 * floor_q;
    int q = floor_q;
    if (rest > 2 || (rest == 2 && (floor_q % 2) != 0)) q = floor_q + 1;
    if (q > 511) q = 511;
    if (q < -512) q = -512;
    return q;
  endfunction

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "capture15";
    rng = new(seed);
    run_limit = 400_000_000;
    $display("tb_pss: test %s seed %0d", test_name, seed);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "capture15": test_capture(1'b0);
      "capture30": test_capture(1'b1);
      "response15": test_response(1'b0);
      "response30": test_response(1'b1);
      "fullscale15": test_fullscale(1'b0);
      "fullscale30": test_fullscale(1'b1);
      "bias15": test_bias(1'b0);
      "bias30": test_bias(1'b1);
      default: test_search(test_name);
    endcase
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED %s seed %0d: %0d checks", test_name, seed, checks);
    $finish;
  end

  task automatic test_search(string name);
    bit mu = $test$plusargs("MU30");
    int step = step_of(mu);
    int n_fft = mu ? 1024 : 2048;
    int shift = rng.range(-30, 30);
    int len = mu ? 30720 : 40960;
    int t_start = 2000;
    int length;
    real snr = 20.0;
    int thresh = 16'h1800;
    int spacing = 16;
    bit use_ref = 1'b1;
    real ffo_tol = FFO_TRUTH_SCS * (mu ? 30000.0 : 15000.0);
    bit expect_all = 1'b1;
    cells.delete();
    case (name)
      "search": begin
        cells.push_back(random_cell(t_start + rng.range(0, len - 2 * n_fft), -20000.0, 20000.0, 1.0));
        snr = rng.uniform_range(5.0, 20.0);
      end
      "cfo_half": begin
        // Near half a subcarrier either way
        real half = mu ? 15000.0 : 7500.0;
        real cfo = half + rng.uniform_range(-300.0, 300.0);
        if (rng.next() & 1) cfo = -cfo;
        cells.push_back(random_cell(t_start + rng.range(0, len - 2 * n_fft), cfo, cfo, 1.0));
        snr = rng.uniform_range(10.0, 20.0);
      end
      "two_cells": begin
        int t1 = t_start + rng.range(0, len / 2 - 2 * n_fft);
        int t2 = t_start + len / 2 + rng.range(0, len / 2 - 2 * n_fft);
        cell_t c1 = random_cell(t1, -20000.0, 20000.0, 1.0);
        cell_t c2 = random_cell(t2, -20000.0, 20000.0, 0.6);
        c2.nid2 = (c1.nid2 + rng.range(1, 2)) % 3;
        cells.push_back(c1);
        cells.push_back(c2);
        snr = 20.0;
      end
      "noise": begin
        thresh = NOISE_THRESH;
      end
      "spacing": begin
        // An echo of the same N_ID2 a few windows later
        int t1 = t_start + rng.range(0, len - 3 * n_fft);
        int gap = rng.range(spacing / 2, 2 * spacing);
        cell_t c1 = random_cell(t1, -2000.0, 2000.0, 1.0);
        cell_t c2 = c1;
        c2.t_useful = t1 + gap * step;
        c2.amp = 0.7;
        cells.push_back(c1);
        cells.push_back(c2);
        snr = 25.0;
        expect_all = 1'b0;
        // The echo overlaps the first PSS, so neither offset is checked
        ffo_tol = 1.0e9;
        $display("tb_pss: echo %0d windows after the first, spacing %0d", gap, spacing);
      end
      "ranking": begin
        // Six cells, only four can be kept
        for (int i = 0; i < 6; i++) begin
          cells.push_back(random_cell(t_start + i * (len / 6) + rng.range(0, len / 6 - 2 * n_fft),
                                      -15000.0, 15000.0, 0.4 + 0.1 * real'(i)));
        end
        snr = 25.0;
        expect_all = 1'b0;
      end
      "window": begin
        // One PSS just inside the end of the window, one just before its start
        cells.push_back(random_cell(t_start + len - rng.range(1, step), -5000.0, 5000.0, 1.0));
        cells.push_back(random_cell(t_start - rng.range(step + 1, 3 * step), -5000.0, 5000.0, 1.0));
        snr = 20.0;
      end
      "srst_mid", "hwreset_mid", "hwreset_short": begin
        restart_at = t_start + len / 3;
        restart_hard = (name != "srst_mid");
        restart_short = (name == "hwreset_short");
        cells.push_back(random_cell(restart_at + 1000 + rng.range(0, len / 2), -20000.0, 20000.0, 1.0));
        snr = 15.0;
      end
      default: begin
        $fatal(1, "TEST FAILED: unknown test %s", name);
      end
    endcase
    length = t_start + len + 4 * n_fft + 2000;
    // Scale the cells so that the input has about the level an AGC would set
    if (restart_at >= 0) length += len / 3;
    begin
      real level = 350.0 / $sqrt(real'(n_fft) / $pow(10.0, snr / 10.0) + 240.0);
      foreach (cells[c]) cells[c].amp *= level;
    end
    $display("tb_pss: %0d kHz SSB, shift %0d, SNR %.1f dB per RE, %0d cells", mu ? 30 : 15, shift,
             snr, cells.size());
    build_search_signal(mu, shift, length, snr);
    run_search(mu, shift, t_start, len, thresh, spacing, use_ref, ffo_tol, expect_all);
    if (name == "noise") check(cands.size() == 0, $sformatf("%0d peaks in noise", cands.size()));
  endtask

  function automatic cell_t random_cell(int t_useful, real cfo_low, real cfo_high, real amp);
    cell_t c;
    c.nid2 = rng.range(0, 2);
    c.t_useful = t_useful;
    c.cfo_hz = rng.uniform_range(cfo_low, cfo_high);
    c.amp = amp;
    return c;
  endfunction

endmodule
