// Firmware model: interrupt service, status FIFO and AGC

virtual class rfl_gain_listener;
  pure virtual task request_gain(int gain);
endclass

class rfl_firmware;
  rfl_apb_driver apb;
  virtual rfl_sys_if sys;
  rfl_scoreboard sb;
  rfl_sample_driver drv;
  rfl_gain_listener gain_sink;

  bit [EV_COUNT-1:0] irq_mask = '1;
  bit [EV_COUNT-1:0] seen_events = '0;
  int event_count[EV_COUNT];
  bit active = 1;
  int statuses_read = 0;

  // AGC settings
  bit agc_enabled = 0;
  bit agc_check_stats = 1;
  int agc_gain = 4;
  real agc_target_rms = 512.0;
  int pwr_log2 = 12;
  int power_reads = 0;
  int power_mismatches = 0;
  bit [31:0] last_pwr[2];
  bit [31:0] last_clip;
  int clip_seen = 0;

  function new(rfl_apb_driver apb, virtual rfl_sys_if sys, rfl_scoreboard sb,
               rfl_sample_driver drv);
    this.apb = apb;
    this.sys = sys;
    this.sb = sb;
    this.drv = drv;
    foreach (event_count[i]) event_count[i] = 0;
  endfunction

  task run();
    rfl_clock::to_sample();
    forever begin
      if (sys.irq !== 1'b1 || !active || sys.rst_n !== 1'b1) begin
        rfl_clock::cycles(32);
        continue;
      end
      service();
      rfl_clock::to_sample();
    end
  endtask

  // Read, clear and act on the events
  task service();
    bit [31:0] events;
    bit irq_now, irq_next;
    longint accepted = drv.ref_count;
    apb.read(REG_EVENTS, events);
    irq_now = sys.irq;
    rfl_clock::to_sample();
    irq_next = sys.irq;
    if ((events[EV_COUNT-1:0] & irq_mask) != 0 && !irq_now && !irq_next)
      rfl_log::error($sformatf("irq low while EVENTS 0x%03h and IRQ_MASK 0x%03h", events,
                               irq_mask));
    if ((events[EV_COUNT-1:0] & irq_mask) == 0 && irq_now && irq_next)
      rfl_log::warn($sformatf("irq high while EVENTS reads 0x%03h", events));
    if (events[31:EV_COUNT] != 0)
      rfl_log::error($sformatf("EVENTS reads 0x%08h, bits above %0d must be zero", events,
                               EV_COUNT - 1));
    if (events == 0) return;
`ifdef RFL_COVERAGE
    rfl_coverage::get().sample_events(events);
`endif
    apb.write(REG_EVENTS, events);
    for (int i = 0; i < EV_COUNT; i++)
      if (events[i]) begin
        if (!seen_events[i] && i != EV_STATUS_POSTED && i != EV_POWER_READY)
          rfl_log::info($sformatf("event %s", rfl_event_name(i)));
        seen_events[i] = 1;
        event_count[i]++;
      end
    if (events[EV_STATUS_POSTED]) drain_status();
    if (events[EV_POWER_READY] && agc_enabled) agc_step(accepted);
  endtask

  task drain_status();
    bit [31:0] status, beats;
    forever begin
      apb.read(REG_STATUS, status);
      if (!status[31]) break;
      if (status[30:12] != 0)
        rfl_log::error($sformatf("STATUS reads 0x%08h, unlisted bits set", status));
      apb.read(REG_STATUS_BEATS, beats);
      apb.write(REG_STATUS_POP, 32'h1);
      statuses_read++;
`ifdef RFL_COVERAGE
      rfl_coverage::get().sample_status(int'(status[11:8]));
`endif
      sb.on_status(status[7:0], int'(status[11:8]), int'(beats[15:0]), sys.cycle,
                   int'(beats[31:16]));
    end
  endtask

  // Read the power figures, check them against the pairs sent and set the gain
  task agc_step(longint accepted);
    bit [31:0] pwr[2], clip;
    real want, power, best_err;
    longint clips;
    int gain, n = 1 << pwr_log2;
    bit matched;
    apb.read(REG_PWR0, pwr[0]);
    apb.read(REG_PWR1, pwr[1]);
    apb.read(REG_CLIP, clip);
    last_pwr = pwr;
    last_clip = clip;
    power_reads++;
    if (clip != 0) clip_seen++;

    // The window ended a few pairs before the event was seen
    if (agc_check_stats && drv.ref_count > 2 * n) begin
      for (int a = 0; a < 2; a++) begin
        matched = 0;
        best_err = 1.0e30;
        for (int back = 0; back <= 24 && !matched; back++) begin
          drv.window_stats(a, accepted - back, n, power, clips);
          if (rfl_tb_abs(real'(pwr[a]) - power) <= 0.02 * power + 4.0 &&
              clips == longint'(clip[16*a+:16]))
            matched = 1;
          if (rfl_tb_abs(real'(pwr[a]) - power) < best_err) best_err = rfl_tb_abs(real'(pwr[a]) - power);
        end
        if (!matched) begin
          power_mismatches++;
          drv.window_stats(a, accepted, n, power, clips);
          rfl_log::error($sformatf("PWR%0d %0d CLIP %0d, pairs sent give %.1f and %0d", a,
                                   pwr[a], clip[16*a+:16], power, clips));
        end
      end
    end

    // Gain for the target level of the stronger antenna
    power = (pwr[0] > pwr[1]) ? real'(pwr[0]) : real'(pwr[1]);
    if (power < 1.0) power = 1.0;
    want = $ln(16.0 * agc_target_rms / $sqrt(power)) / $ln(2.0);
    gain = int'($floor(want + 0.5));
    if (gain < 0) gain = 0;
    if (gain > 7) gain = 7;
    if (gain != agc_gain && gain_sink != null) begin
      rfl_log::info($sformatf("AGC: PWR %0d/%0d, CLIP 0x%08h, gain %0d to %0d", pwr[0], pwr[1],
                              clip, agc_gain, gain));
      agc_gain = gain;
      gain_sink.request_gain(gain);
    end
  endtask
endclass
