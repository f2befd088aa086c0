// Events: every event by its real cause, sticky bit, interrupt and clear

class rfl_test_events extends rfl_test;
  localparam bit [11:0] RegTrkHold = 12'h304;
  localparam bit [11:0] RegTrkTlimit = 12'h308;
  rfl_carrier c;
  rfl_slot_plan p[$];
  bit draining = 1;
  bit [EV_COUNT-1:0] passed = '0;

  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  // A PDSCH on every RB, one DMRS symbol, no rectangles
  function rfl_job simple_job(rfl_slot_plan plan);
    rfl_job job = env.random_job(plan);
    job.alloc = '0;
    for (int r = 0; r < c.nrb; r++) job.alloc[r] = 1;
    job.pdsch_sym = 14'h3FFC;
    job.dmrs_sym = 14'h0004;
    job.dmrs_type = 1;
    job.cdm = 1;
    job.port0 = 0;
    job.layers = 1;
    job.prg = 2;
    job.wset_interior = RFL_WSET_T1_INTERIOR;
    job.wset_left = RFL_WSET_T1_LEFT;
    job.wset_right = RFL_WSET_T1_RIGHT;
    job.ssb.nrb = 0;
    job.coreset[0].nrb = 0;
    job.coreset[1].nrb = 0;
    job.rm[0].nrb = 0;
    job.rm[1].nrb = 0;
    return job;
  endfunction

  // Clear an event and make sure it is not already pending
  task arm(int ev);
    bit [31:0] value;
    env.apb.write(REG_EVENTS, 32'(1 << ev));
    env.apb.read(REG_EVENTS, value);
    if (value[ev]) rfl_log::error($sformatf("%s set again before its cause", rfl_event_name(ev)));
  endtask

  // Wait for the event, then check masking, the interrupt and the write-one clear
  task expect_raised(int ev, longint max_cycles, string cause);
    bit [31:0] value;
    longint waited = 0;
    forever begin
      env.apb.read(REG_EVENTS, value);
      if (value[ev] || waited > max_cycles) break;
      rfl_clock::cycles(256);
      waited += 256;
    end
    if (!value[ev]) begin
      rfl_log::error($sformatf("%s not raised by %s", rfl_event_name(ev), cause));
      return;
    end
    rfl_clock::to_sample();
    if (env.sys.irq !== 1'b0)
      rfl_log::error($sformatf("irq high with %s set and masked", rfl_event_name(ev)));
    env.apb.write(REG_IRQ_MASK, 32'(1 << ev));
    rfl_clock::cycles(2);
    rfl_clock::to_sample();
    if (env.sys.irq !== 1'b1)
      rfl_log::error($sformatf("irq low with %s set and unmasked", rfl_event_name(ev)));
    env.apb.write(REG_EVENTS, 32'(1 << ev));
    env.apb.read(REG_EVENTS, value);
    rfl_clock::to_sample();
    if (value[ev] && ev != EV_POWER_READY && ev != EV_STATUS_POSTED)
      rfl_log::error($sformatf("%s still set after its write-one clear", rfl_event_name(ev)));
    else if (!value[ev] && env.sys.irq !== 1'b0)
      rfl_log::error($sformatf("irq high after %s was cleared", rfl_event_name(ev)));
    env.apb.write(REG_IRQ_MASK, 32'h0);
    passed[ev] = 1;
    rfl_log::info($sformatf("event %s raised by %s: sticky, masked, interrupt and clear as expected",
                            rfl_event_name(ev), cause));
  endtask

  task status_drainer();
    forever begin
      rfl_clock::cycles(8192);
      if (draining && env.sys.rst_n === 1'b1) env.fw.drain_status();
    end
  endtask

  // Serving cell every half frame, four neighbours with priority on every occasion
  task program_ssb();
    rfl_ssb_cfg cfg = new(1, RFL_SSB_CASE_C, 0, 0);
    int offsets[4] = '{0, 2, -3, 5};
    bit [31:0] serv = 0;
    env.apb.write(REG_SSB_CFG, cfg.word());
    env.apb.write(REG_SSB_SHARE, 32'h1);
    for (int j = 0; j < 4; j++) begin
      env.apb.write(REG_NBR_CELL0 + 12'(8 * j), 32'h8000_0000 | 32'(100 + j));
      env.apb.write(REG_NBR_OFFSET0 + 12'(8 * j), {16'h0, 16'(offsets[j])});
    end
    serv[9:0] = 10'd321;
    serv[31] = 1'b1;
    env.apb.write(REG_SSB_SERV, serv);
  endtask

  // Pairs in every cycle overflow the input FIFO
  task input_burst(int pairs);
    rfl_clock::to_fall();
    env.in_vif.valid = 1'b1;
    {env.in_vif.a1_q, env.in_vif.a1_i, env.in_vif.a0_q, env.in_vif.a0_i} = 64'h0;
    rfl_clock::cycles(pairs);
    env.in_vif.valid = 1'b0;
    env.drv.sample_time += pairs;
  endtask

  virtual task run();
    rfl_slot_plan probe;
    rfl_tb_job lost;
    bit [31:0] value;
    bit err;
    c = carrier(1, 24, 0);
    env.watchdog.limit = 64'd20 * 64'(c.slot_len()) * 15;
    for (int ev = 0; ev < EV_COUNT; ev++) env.allowed_events[ev] = 1;
    env.fw.irq_mask = '0;
    env.fw.active = 0;
    env.job_gen.pct_coreset = 0;
    for (int s = 0; s <= 13; s++) p.push_back(env.add_plan(c));
    for (int s = 1; s <= 4; s++) begin
      void'(simple_job(p[s]));
      p[s].push = 0;
    end
    void'(simple_job(p[5]));
    p[5].push_seq = 5;
    p[5].push_frac = 0.3;
    void'(simple_job(p[6]));
    p[6].job.pending = 1;
    p[6].attach_mode = ATTACH_NEVER;
    p[6].push_seq = 5;
    p[6].push_frac = 0.5;
    void'(simple_job(p[7]));
    p[7].push = 0;
    for (int s = 10; s <= 13; s++) void'(simple_job(p[s]));
    p[10].job.pbch = 1;
    p[10].allow_abort = 1;
    p[11].allow_abort = 1;

    // Bring-up without the grid, statuses left in their FIFO
    env.apb.idle();
    env.drv.idle();
    env.planned = p.size();
    env.start();
    draining = 0;
    fork
      status_drainer();
    join_none
    env.hardware_reset();
    env.configure(c);
    env.apb.write(RegTrkTlimit, 32'd100);
    program_ssb();

    // Before the grid: overrun, refused descriptor and attach, full job FIFO
    arm(EV_INPUT_OVERRUN);
    input_burst(48);
    expect_raised(EV_INPUT_OVERRUN, 1000, "48 pairs in consecutive cycles");
    env.apb.read(REG_INPUT_DROPS, value);
    if (value == 0 || value > 32)
      rfl_log::error($sformatf("INPUT_DROPS %0d after 48 pairs into a 16-entry FIFO", value));

    arm(EV_INVALID_DESC);
    probe = new();
    probe.c = c;
    probe.job = simple_job(p[8]);
    p[8].job = null;
    probe.job.coreset[0].nrb = 0;
    probe.job.coreset[0].sym = 14'h0003;
    probe.job.pdcch[0] = 1;
    env.push_job(probe, 1);
    expect_raised(EV_INVALID_DESC, 1000, "a CORESET of NRB 0 with PDCCH0 set");

    arm(EV_ATTACH_REFUSED);
    env.apb.try_write(REG_ATTACH, 32'h0, err);
    if (!err) rfl_log::error("ATTACH of tag 0 with no job in flight accepted");
    expect_raised(EV_ATTACH_REFUSED, 1000, "an ATTACH of an unknown tag");

    arm(EV_PUSH_REFUSED);
    for (int s = 1; s <= 4; s++) env.push_job(p[s]);
    env.push_job(p[7], 1);
    expect_raised(EV_PUSH_REFUSED, 1000, "a fifth JOB_PUSH into the full FIFO");

    arm(EV_GRID_STARTED);
    arm(EV_POWER_READY);
    arm(EV_STATUS_POSTED);
    arm(EV_STATUS_LOST);
    arm(EV_JOB_LATE);
    arm(EV_ATTACH_MISSED);
    while (env.gen_seq < env.lookahead + 1) rfl_clock::cycles(64);
    env.new_epoch();
    env.start_grid(0);
    env.drv.enabled = 1;
    expect_raised(EV_GRID_STARTED, 2000, "the grid start");
    expect_raised(EV_POWER_READY, 70000, "a power window of 4096 pairs");
    expect_raised(EV_STATUS_POSTED, 2 * c.slot_len() * 15, "the end of the job of slot 1");

    // No reference after slot 4: TRK_HOLD 2 is reached at the start of slot 7
    env.wait_slot(5, 0.3);
    arm(EV_TRACK_LOST);
    env.apb.write(RegTrkHold, 32'd2);

    // Jobs 1 to 4 fill the status FIFO, the LATE status of job 5 is lost
    env.wait_slot(6, 0.1);
    expect_raised(EV_JOB_LATE, 1000, "a job pushed in its own slot");
    expect_raised(EV_STATUS_LOST, 1000, "a fifth status into the full status FIFO");
    env.apb.read(REG_STATE, value);
    if (value[7:5] != 3'd4) rfl_log::error($sformatf("status FIFO level %0d, expected 4", value[7:5]));
    env.fw.drain_status();
    draining = 1;
    lost = job_of(p[5]);
    if (lost == null || lost.status_seen)
      rfl_log::error("the LATE status of the job of slot 5 was expected to be lost");
    else begin
      rfl_log::info($sformatf("%s: LATE status lost as expected", lost.name()));
      lost.checked = 1;
    end
    expect_raised(EV_ATTACH_MISSED, c.slot_len() * 15, "a pending PDSCH never attached");

    // A search, and a slip beyond the timing limit
    env.wait_slot(7, 0.1);
    arm(EV_SEARCH_DONE);
    arm(EV_TIMING_UNLOCK);
    env.apb.write(REG_SEARCH_LEN, 32'd4096);
    env.apb.write(REG_SEARCH, 32'h1);
    expect_raised(EV_TRACK_LOST, c.slot_len() * 15, "two slot starts without a reference");
    env.wait_slot(7, 0.4);
    env.apb.write(REG_SLIP, 32'h1);
    env.note_slip(7, 6, 1);
    expect_raised(EV_SEARCH_DONE, c.slot_len() * 15, "a search of 4096 pairs");
    expect_raised(EV_TIMING_UNLOCK, c.slot_len() * 15, "one late slip against a limit of 100/256");

    // Slot 10: the SSB occasion with neighbour priority, and TREADY low across
    // two slot boundaries
    env.wait_slot(9, 0.5);
    arm(EV_SSB_MEAS);
    arm(EV_SSB_SKIPPED);
    arm(EV_PBCH_DROP);
    arm(EV_REBUF_OVERRUN);
    arm(EV_NO_CONTEXT);
    env.wait_sym(10, 2);
    rfl_log::info("data TREADY held low from symbol 2 of slot 10 to symbol 6 of slot 12");
    env.data_sink.hold_low = 1;
    env.wait_slot(11, 0.3);
    expect_raised(EV_SSB_MEAS, 1000, "connected-mode measurement of the occasion in slot 10");
    expect_raised(EV_SSB_SKIPPED, 1000, "neighbour priority over the serving cell in slot 10");
    expect_raised(EV_PBCH_DROP, 1000, "the PBCH of the skipped serving cell");
    env.wait_sym(12, 6);
    env.data_sink.hold_low = 0;
    expect_raised(EV_REBUF_OVERRUN, 1000, "a symbol without an RE-buffer slot");
    expect_raised(EV_NO_CONTEXT, 1000, "a job with both contexts busy");
    env.drain();
    for (int s = 1; s <= 4; s++) expect_code(p[s], ST_DONE);
    expect_code(p[6], ST_ATTACH_MISSED);
    expect_code(p[12], ST_NO_CONTEXT);
    expect_code(p[13], ST_DONE);
    for (int ev = 0; ev < EV_COUNT; ev++)
      if (!passed[ev]) rfl_log::error($sformatf("event %s not shown", rfl_event_name(ev)));
    env.finish();
  endtask
endclass

// Search results in the PEAK registers against the cell's truth and the
// specification's result bounds, for both SSB spacings
class rfl_test_search_results extends rfl_test_ssb;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    env.watchdog.limit = 64'd6_000_000;
    start_bare();
    env.hardware_reset();
    capture(0, 3.2e3, 9.0, 1);
    capture(1, -11.5e3, 6.0, 2);
    env.finish();
  endtask

  // One cell, one capture, every PEAK0 result checked
  task capture(int mu, real cfo, real snr_db, int seed);
    rfl_ssb_cfg cfg = new(mu, mu ? RFL_SSB_CASE_C : RFL_SSB_CASE_A, 0, 0);
    rfl_ssb_air air = new(cfg);
    rfl_ssb_cell c = burst_cell(cfg, 211 + 97 * seed, 700 + seed, 21000, 0, 8'h0F);
    rfl_ssb_truth t;
    rfl_search_result r;
    longint t0;
    real scale, noise_var, ffo_error, bound;
    bit ended;
    reset_block(seed % 2 == 0);
    air.cells.push_back(c);
    rfl_ssb_capture::make(air, snr_db, cfo, -40.0, 61440 + 30720, 710 + seed, env.tx.samples,
                          scale, noise_var);
    t = c.truth(cfg, 0, 0, scale, 1.0, noise_var);
    rfl_log::info($sformatf("%0d kHz SSB, offset %.0f Hz, %.0f dB: %s", mu ? 30 : 15, cfo, snr_db,
                            t.sprint()));
    program_search(cfg);
    search(61440, t0, ended);
    read_peaks();
    foreach (peaks[n]) rfl_log::info(peaks[n].sprint());
    check_peak_rules(cfg, t0, 61440, 16'h1800);

    // Identity and half-frame time
    r = judge(t, t0);
    if (!r.hit) begin
      rfl_log::error($sformatf("offset %.0f Hz: cell not found: %s", cfo, r.cause));
      return;
    end
    rfl_log::info($sformatf("N_ID %0d and HF_TIME within %.1f samples", r.best.nid(),
                            r.timing_error));

    // Frequency offset within four deviations
    ffo_error = r.best.ffo_hz() - cfo;
    bound = 4.0 / (2.0 * RFL_PI * 548.0 * real'(cfg.decim()) / RFL_FS_HZ *
                   $sqrt(64.0 * bound_sinr(t))) + RFL_FS_HZ / 4294967296.0;
    rfl_log::info($sformatf("FFO %.0f Hz, error %.0f Hz, bound %.0f Hz", r.best.ffo_hz(),
                            ffo_error, bound));
    if (rfl_tb_abs(ffo_error) > bound)
      rfl_log::error($sformatf("offset %.0f Hz: FFO error %.0f Hz beyond %.0f Hz", cfo, ffo_error,
                               bound));

    // SS-RSRP and SS-SINR within the result bounds
    rfl_log::info($sformatf("PEAK%0d RSRP %.2f (model %.2f), SINR %.2f (model %.2f)", r.best.n,
                            real'(r.best.rsrp) / 256.0, t.rsrp, real'(r.best.sinr[15:0]) / 64.0,
                            t.sinr));
    check_rsrp_sinr($sformatf("PEAK%0d", r.best.n), t, real'(r.best.rsrp) / 256.0,
                    real'(r.best.sinr[15:0]) / 64.0);
  endtask
endclass
