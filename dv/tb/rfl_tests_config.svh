// Configuration and ingress tests: carrier change, slips, window, CFO, DC and AGC

// Bandwidth and numerology changes through COMMIT under continuous jobs
class rfl_test_carrier extends rfl_test;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  task commit_at(int seq, rfl_carrier c_new);
    bit [31:0] value;
    env.wait_slot(seq, 0.5);
    env.apb.write(REG_CARRIER, c_new.carrier_word());
    env.apb.write(REG_CTRL, 32'h2);
    env.apb.read(REG_STATE, value);
    if (!value[10]) rfl_log::error("STATE.CARRIER_PEND low after COMMIT");
    env.apb.read(REG_CTRL, value);
    if (!value[CTRL_COMMIT]) rfl_log::error("CTRL.COMMIT low while the CARRIER copy waits");
    env.apb.read_check(REG_CARRIER_ACT, env.plans[seq].c.carrier_word(), '1,
                       "CARRIER_ACT before the subframe boundary");
  endtask

  task check_after(int seq);
    bit [31:0] value;
    env.wait_slot(seq, 0.5);
    env.apb.read_check(REG_CARRIER_ACT, env.plans[seq].c.carrier_word(), '1,
                       "CARRIER_ACT after the subframe boundary");
    env.apb.read(REG_STATE, value);
    if (value[10]) rfl_log::error("STATE.CARRIER_PEND still high after the boundary");
    env.apb.read_check(REG_CTRL, 32'h0, '1, "CTRL after the copy");
    env.apb.read(REG_POSITION, value);
    if (value[4:0] != env.plans[seq].slot || value[25:16] != env.plans[seq].frame)
      rfl_log::error($sformatf("POSITION 0x%08h, expected frame %0d slot %0d", value,
                               env.plans[seq].frame, env.plans[seq].slot));
  endtask

  virtual task run();
    rfl_carrier c1 = carrier(1, 24, 2);
    rfl_carrier c2 = carrier(1, 51, 2);
    rfl_carrier c3 = carrier(0, 40, 2);
    rfl_slot_plan p[$];
    env.watchdog.limit = 64'd6 * 64'(c3.slot_len()) * 15 + 64'd10 * 64'(c1.slot_len()) * 15;
    p.push_back(env.add_plan(c1));
    for (int s = 1; s <= 7; s++) begin
      rfl_carrier c = (s <= 3) ? c1 : (s <= 5) ? c2 : c3;
      p.push_back(env.add_plan(c));
      if (s == 6) continue;
      // Jobs pushed before a bandwidth change fit the old carrier
      void'(env.random_job(p[s]));
      if (s == 4 || s == 5) begin
        p[s].job = env.job_gen.random_job(c1, p[s].frame, p[s].slot, p[s].job.tag);
        p[s].job.ssb.nrb = 0;
      end
      if (s == 7) begin
        p[s].push_seq = 6;
        p[s].push_frac = 0.3;
      end
    end
    env.bring_up(c1);
    commit_at(3, c2);
    check_after(4);
    commit_at(5, c3);
    check_after(6);
    env.drain();
    for (int s = 1; s <= 7; s++) if (s != 6) expect_code(p[s], ST_DONE);
    env.finish();
  endtask
endclass

// Slips inside a slot, then a WINDOW change at a slot boundary under backpressure
class rfl_test_slip_window extends rfl_test;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 32, 1);
    rfl_carrier c_wide = carrier(1, 32, 1, 40);
    rfl_slot_plan p[$];
    bit [31:0] value;
    env.watchdog.limit = 64'd14 * 64'(c.slot_len()) * 15;
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= 5; s++) begin
      p.push_back(env.add_plan((s >= 5) ? c_wide : c));
      void'(env.random_job(p[s]));
    end
    env.data_sink.set_backpressure(60, 8);
    env.bring_up(c);

    // One LATE slip in the middle of symbol 5 of slot 2
    env.wait_sym(2, 5, 0.5);
    env.apb.write(REG_SLIP, 32'h1);
    env.note_slip(2, 6, 1);
    env.apb.read_check(REG_SLIP, 32'h1, '1, "SLIP pending after LATE");
    env.wait_sym(2, 7, 0.5);
    env.apb.read_check(REG_SLIP, 32'h0, '1, "SLIP after the next symbol started");

    // Two EARLY slips in symbol 9 of slot 3, taken one per symbol
    env.wait_sym(3, 9, 0.5);
    env.apb.write(REG_SLIP, 32'h2);
    env.apb.write(REG_SLIP, 32'h2);
    env.note_slip(3, 10, -1);
    env.note_slip(3, 11, -1);
    env.apb.read_check(REG_SLIP, 32'hE, '1, "SLIP pending after two EARLY");
    env.wait_sym(3, 10, 0.5);
    env.apb.read_check(REG_SLIP, 32'hF, '1, "SLIP after one symbol");
    env.wait_sym(3, 12, 0.5);
    env.apb.read_check(REG_SLIP, 32'h0, '1, "SLIP after two symbols");

    // WINDOW 40 committed in slot 4, active from slot 5
    env.wait_slot(4, 0.5);
    env.apb.write(REG_WINDOW, c_wide.window_word());
    env.apb.write(REG_CTRL, 32'h2);
    env.apb.read_check(REG_WINDOW_ACT, c.window_word(), '1, "WINDOW_ACT before the boundary");
    env.wait_slot(5, 0.5);
    env.apb.read_check(REG_WINDOW_ACT, c_wide.window_word(), '1, "WINDOW_ACT after the boundary");
    env.apb.read_check(REG_CTRL, 32'h2, '1, "CTRL, the CARRIER copy waits for the subframe");
    env.apb.read_check(REG_STATE, 32'h400, 32'h400, "STATE.CARRIER_PEND");
    env.wait_slot(6, 0.5);
    env.apb.read_check(REG_CTRL, 32'h0, '1, "CTRL after every copy");
    env.drain();
    for (int s = 1; s <= 5; s++) expect_code(p[s], ST_DONE);
    env.finish();
  endtask
endclass

// Carrier offset corrected through NCO_FREQ, with a step in the offset
class rfl_test_cfo extends rfl_test;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  function bit [31:0] nco_word(real hz);
    return 32'(longint'($floor(hz / 30.72e6 * 4294967296.0 + 0.5)));
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 32, 0);
    rfl_slot_plan p[$];
    real cfo_a = 14000.0, cfo_b = -9000.0;
    env.watchdog.limit = 64'd14 * 64'(c.slot_len()) * 15;
    p.push_back(env.add_plan(c));
    p[0].ch.cfo_hz = cfo_a;
    for (int s = 1; s <= 4; s++) begin
      p.push_back(env.add_plan(c));
      void'(env.random_job(p[s]));
      p[s].ch.cfo_hz = (s <= 2) ? cfo_a : cfo_b;
      p[s].ch.snr_db = 25.0;
    end
    env.nco_freq = nco_word(cfo_a);
    rfl_log::info($sformatf("CFO %.0f Hz, NCO_FREQ 0x%08h, then %.0f Hz from slot 3", cfo_a,
                            env.nco_freq, cfo_b));
    env.data_sink.set_backpressure(80, 4);
    env.bring_up(c);
    env.wait_slot(3, 0.0);
    env.wait_gen(env.slot_gen(3) + 8);
    env.write_nco(nco_word(cfo_b));
    env.apb.read_check(REG_NCO_FREQ, nco_word(cfo_b), '1, "NCO_FREQ");
    env.drain();
    for (int s = 1; s <= 4; s++) expect_code(p[s], ST_DONE);
    env.finish();
  endtask
endclass

// DC offsets removed in the ingress, AGC model on the power figures with level steps
class rfl_test_dc_agc extends rfl_test;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 24, 0);
    rfl_slot_plan p[$];
    bit [31:0] value;
    real levels[8] = '{-30.0, -30.0, -30.0, -12.0, -12.0, 2.0, -20.0, -20.0};
    env.watchdog.limit = 64'd16 * 64'(c.slot_len()) * 15;
    for (int s = 0; s <= 7; s++) begin
      p.push_back(env.add_plan(c));
      if (s > 0) void'(env.random_job(p[s]));
      p[s].ch.level_dbfs = levels[s];
      p[s].ch.dc[0][0] = 400.0;
      p[s].ch.dc[0][1] = -300.0;
      p[s].ch.dc[1][0] = -250.0;
      p[s].ch.dc[1][1] = 150.0;
    end
    env.fw.agc_enabled = 1;
    env.data_sink.set_backpressure(80, 4);
    env.bring_up(c);

    // The DC estimate follows the model's after it settles
    env.wait_slot(2, 0.5);
    for (int a = 0; a < 2; a++) begin
      real want_i, want_q;
      int got_i, got_q;
      env.apb.read(a ? REG_DC_EST1 : REG_DC_EST0, value);
      got_i = int'($signed(value[15:0]));
      got_q = int'($signed(value[31:16]));
      want_i = env.drv.ref_rx.dc_est[a][0];
      want_q = env.drv.ref_rx.dc_est[a][1];
      if (rfl_tb_abs(real'(got_i) - want_i) > 4.0 || rfl_tb_abs(real'(got_q) - want_q) > 4.0)
        rfl_log::error($sformatf("DC_EST%0d (%0d, %0d), model (%.1f, %.1f)", a, got_i, got_q,
                                 want_i, want_q));
      else
        rfl_log::info($sformatf("DC_EST%0d (%0d, %0d), model (%.1f, %.1f)", a, got_i, got_q,
                                want_i, want_q));
    end
    if (env.fw.last_clip == 0) rfl_log::info("no clipped pairs in the windows read so far");
    env.drain();
    rfl_log::info($sformatf("AGC: %0d power reads, final gain %0d, last PWR %0d/%0d CLIP 0x%08h",
                            env.fw.power_reads, env.gain, env.fw.last_pwr[0], env.fw.last_pwr[1],
                            env.fw.last_clip));
    if (env.fw.power_reads < 10) rfl_log::error("too few POWER_READY events for the AGC");
    if (env.fw.clip_seen == 0) rfl_log::error("the level step to +2 dBFS showed no clipped pairs in CLIP");
    else rfl_log::info($sformatf("CLIP counted clipped pairs in %0d windows", env.fw.clip_seen));
    expect_event(EV_POWER_READY);
    for (int s = 1; s <= 7; s++) expect_code(p[s], ST_DONE);
    env.finish();
  endtask
endclass
