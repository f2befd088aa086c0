// Control tests: registers, resets, configuration changes, ingress

// Reset values of every register that has one
class rfl_reset_values;
  static task check(rfl_apb_driver apb, bit check_time);
    apb.read_check(REG_ID, RFL_ID_VALUE, '1, "ID");
    apb.read_check(REG_CTRL, 32'h0, '1, "CTRL");
    apb.read_check(REG_STATE, 32'h0, '1, "STATE");
    apb.read_check(REG_EVENTS, 32'h0, '1, "EVENTS");
    apb.read_check(REG_IRQ_MASK, 32'h0, '1, "IRQ_MASK");
    if (check_time) apb.read_check(REG_SAMPLE_TIME, 32'h0, '1, "SAMPLE_TIME");
    apb.read_check(REG_SLOT_TIME, 32'h0, '1, "SLOT_TIME");
    apb.read_check(REG_POSITION, 32'h0, '1, "POSITION");
    apb.read_check(REG_INPUT_DROPS, 32'h0, '1, "INPUT_DROPS");
    apb.read_check(REG_CARRIER, 32'h0000_6A00, '1, "CARRIER");
    apb.read_check(REG_WINDOW, 32'd16, '1, "WINDOW");
    apb.read_check(REG_CARRIER_PHASE, 32'h0, '1, "CARRIER_PHASE");
    apb.read_check(REG_GRID_TIME, 32'h0, '1, "GRID_TIME");
    apb.read_check(REG_GRID_POS, 32'h0, '1, "GRID_POS");
    apb.read_check(REG_SLIP, 32'h0, '1, "SLIP");
    apb.read_check(REG_CARRIER_ACT, 32'h0000_6A00, '1, "CARRIER_ACT");
    apb.read_check(REG_WINDOW_ACT, 32'd16, '1, "WINDOW_ACT");
    apb.read_check(REG_CARRIER_PHASE_ACT, 32'h0, '1, "CARRIER_PHASE_ACT");
    for (int set = 0; set < 8; set++)
      apb.read_check(REG_NBIAS0 + 12'(4 * set), 32'h1000, '1, $sformatf("NBIAS%0d", set));
    apb.read_check(REG_ING_CTRL, 32'h000C_040A, '1, "ING_CTRL");
    apb.read_check(REG_NCO_FREQ, 32'h0, '1, "NCO_FREQ");
    apb.read_check(REG_PWR0, 32'h0, '1, "PWR0");
    apb.read_check(REG_PWR1, 32'h0, '1, "PWR1");
    apb.read_check(REG_CLIP, 32'h0, '1, "CLIP");
    apb.read_check(REG_WCOEF_ADDR, 32'h0, '1, "WCOEF_ADDR");
    apb.read_check(REG_JOB_PUSH, 32'h0, '1, "JOB_PUSH");
    apb.read_check(REG_ATTACH, 32'h0, '1, "ATTACH");
    apb.read_check(REG_STATUS, 32'h0, '1, "STATUS");
    apb.read_check(REG_STATUS_BEATS, 32'h0, '1, "STATUS_BEATS");
    apb.read_check(REG_STATUS_POP, 32'h0, '1, "STATUS_POP");
    for (int addr = 'h100; addr <= 'h184; addr += 4) begin
      if ((addr >= 'h114 && addr <= 'h11C) || (addr >= 'h148 && addr <= 'h15C)) continue;
      apb.read_check(addr[11:0], 32'h0, '1, "job staging or attach window");
    end
  endtask
endclass

// ID, reset values, field masks, strobes, refused and unmapped accesses
class rfl_test_regs extends rfl_test;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  // Write all ones and read back the listed fields
  task check_mask(bit [11:0] addr, bit [31:0] mask, string what);
    env.apb.write(addr, 32'hFFFF_FFFF);
    env.apb.read_check(addr, mask, '1, {what, " all ones"});
    env.apb.write(addr, 32'h0);
    env.apb.read_check(addr, 32'h0, '1, {what, " zero"});
  endtask

  virtual task run();
    bit [31:0] value, old_value;
    bit err;
    int waits;
    bit [11:0] read_only[$] = '{REG_ID, REG_STATE, REG_SAMPLE_TIME, REG_SLOT_TIME, REG_POSITION,
                               REG_INPUT_DROPS, REG_CARRIER_ACT, REG_WINDOW_ACT,
                               REG_CARRIER_PHASE_ACT, REG_DC_EST0, REG_DC_EST1, REG_PWR0, REG_PWR1,
                               REG_CLIP, REG_STATUS, REG_STATUS_BEATS, 12'h240, 12'h244, 12'h248,
                               12'h24C, 12'h250, 12'h254, 12'h258, 12'h310, 12'h314, 12'h318,
                               12'h31C, 12'h320, 12'h400, 12'h404, 12'h408, 12'h40C, 12'h44C};
    bit [11:0] unmapped[$] = '{12'h024, 12'h03C, 12'h04C, 12'h05C, 12'h06C, 12'h07C, 12'h09C,
                              12'h0A8, 12'h0BC, 12'h0D4, 12'h0FC, 12'h11C,
                              12'h148, 12'h15C, 12'h188, 12'h1E0, 12'h21C, 12'h25C, 12'h30C,
                              12'h324, 12'h3FC, 12'h450, 12'h800, 12'hFFC};
    env.watchdog.limit = 400_000;
    env.apb.idle();
    env.drv.idle();
    env.start();
    env.fw.active = 0;
    env.hardware_reset();

    rfl_log::info("reset values");
    rfl_reset_values::check(env.apb, 1);

    rfl_log::info("read-only registers refuse writes");
    foreach (read_only[i]) begin
      env.apb.read(read_only[i], old_value);
      env.apb.write(read_only[i], ~old_value, 1, "to a read-only register");
      env.apb.read_check(read_only[i], old_value, '1, "after a refused write");
    end

    rfl_log::info("unmapped addresses");
    foreach (unmapped[i]) begin
      env.apb.read(unmapped[i], value, 1);
      env.apb.write(unmapped[i], 32'h1234_5678, 1, "to an unmapped address");
    end
    rfl_reset_values::check(env.apb, 1);

    rfl_log::info("field masks of the RW registers");
    check_mask(REG_IRQ_MASK, 32'h0003_FFFF, "IRQ_MASK");
    check_mask(REG_GRID_TIME, 32'hFFFF_FFFF, "GRID_TIME");
    check_mask(REG_GRID_POS, 32'h03FF_001F, "GRID_POS");
    check_mask(REG_NCO_FREQ, 32'hFFFF_FFFF, "NCO_FREQ");
    check_mask(REG_JOB_TARGET, 32'h03FF_1FFF, "JOB_TARGET");
    check_mask(REG_JOB_FLAGS, 32'h0000_001F, "JOB_FLAGS");
    check_mask(REG_JOB_CS0_PDCCH, 32'h0013_FFFF, "JOB_CS0_PDCCH");
    check_mask(REG_JOB_CS1_PDCCH, 32'h0013_FFFF, "JOB_CS1_PDCCH");
    check_mask(REG_JOB_SSB, 32'h3FFF_7F7F, "JOB_SSB");
    check_mask(REG_JOB_CORESET0, 32'h3FFF_7F7F, "JOB_CORESET0");
    check_mask(REG_JOB_CORESET1, 32'h3FFF_7F7F, "JOB_CORESET1");
    for (int i = 0; i < 3; i++) check_mask(REG_PD_ALLOC0 + 4 * i, 32'hFFFF_FFFF, "PD_ALLOC");
    check_mask(REG_PD_ALLOC0 + 12, 32'h0000_03FF, "PD_ALLOC3");
    check_mask(REG_PD_SYMBOLS, 32'h3FFF_3FFF, "PD_SYMBOLS");
    check_mask(REG_PD_DMRS, 32'h1F31_3773, "PD_DMRS");
    check_mask(REG_PD_NID, 32'h0000_FFFF, "PD_NID");
    check_mask(REG_PD_WIENER, 32'h0000_0777, "PD_WIENER");
    check_mask(REG_PD_RM0, 32'h3FFF_7F7F, "PD_RM0");
    check_mask(REG_PD_RM1, 32'h3FFF_7F7F, "PD_RM1");
    for (int i = 0; i < 3; i++)
      check_mask(REG_PD_ALLOC0 + REG_ATT_OFFSET + 4 * i, 32'hFFFF_FFFF, "ATT_ALLOC");
    check_mask(REG_PD_ALLOC0 + REG_ATT_OFFSET + 12, 32'h0000_03FF, "ATT_ALLOC3");
    check_mask(REG_PD_SYMBOLS + REG_ATT_OFFSET, 32'h3FFF_3FFF, "ATT_SYMBOLS");
    check_mask(REG_PD_DMRS + REG_ATT_OFFSET, 32'h1F31_3773, "ATT_DMRS");
    check_mask(REG_PD_NID + REG_ATT_OFFSET, 32'h0000_FFFF, "ATT_NID");
    check_mask(REG_PD_WIENER + REG_ATT_OFFSET, 32'h0000_0777, "ATT_WIENER");
    check_mask(REG_PD_RM0 + REG_ATT_OFFSET, 32'h3FFF_7F7F, "ATT_RM0");
    check_mask(REG_PD_RM1 + REG_ATT_OFFSET, 32'h3FFF_7F7F, "ATT_RM1");
    env.apb.write(REG_ING_CTRL, 32'hFFFF_FFFF);
    env.apb.read_check(REG_ING_CTRL, 32'h001F_071F, '1, "ING_CTRL all ones");
    env.apb.write(REG_ING_CTRL, 32'h000C_040A);

    rfl_log::info("byte strobes");
    env.apb.write(REG_GRID_TIME, 32'h1122_3344);
    env.apb.write_strb(REG_GRID_TIME, 32'hAABB_CCDD, 4'b0101);
    env.apb.read_check(REG_GRID_TIME, 32'h11BB_33DD, '1, "GRID_TIME after strobes 0101");
    env.apb.write_strb(REG_GRID_TIME, 32'h5566_7788, 4'b1000);
    env.apb.read_check(REG_GRID_TIME, 32'h55BB_33DD, '1, "GRID_TIME after strobes 1000");
    env.apb.write_strb(REG_GRID_TIME, 32'h0, 4'b0000);
    env.apb.read_check(REG_GRID_TIME, 32'h55BB_33DD, '1, "GRID_TIME after no strobes");
    env.apb.write(REG_GRID_TIME, 32'h0);

    rfl_log::info("banked registers, range checks and COMMIT with the grid stopped");
    env.apb.write(REG_CARRIER, 32'h0000_0000, 1, "NRB 0");
    env.apb.write(REG_CARRIER, 32'h0000_6B00, 1, "NRB 107 at 15 kHz");
    env.apb.write(REG_CARRIER, 32'h0000_3401, 1, "NRB 52 at 30 kHz");
    env.apb.read_check(REG_CARRIER, 32'h0000_6A00, '1, "CARRIER after refused writes");
    env.apb.write(REG_CARRIER, 32'h0FFF_3301);
    env.apb.read_check(REG_CARRIER, 32'h0FFF_3301, '1, "CARRIER 51 RB at 30 kHz");
    env.apb.write(REG_WINDOW, 32'd65, 1, "WINDOW 65");
    env.apb.write(REG_WINDOW, 32'd64);
    env.apb.read_check(REG_WINDOW, 32'd64, '1, "WINDOW 64");
    env.apb.write(REG_CARRIER_PHASE, 32'hFFFF_FFFF);
    env.apb.read_check(REG_CARRIER_PHASE, 32'hFFFF_FFFF, '1, "CARRIER_PHASE all ones");
    env.apb.read_check(REG_CARRIER_ACT, 32'h0000_6A00, '1, "CARRIER_ACT before COMMIT");
    env.commit_now();
    env.apb.read_check(REG_CARRIER_ACT, 32'h0FFF_3301, '1, "CARRIER_ACT after COMMIT");
    env.apb.read_check(REG_WINDOW_ACT, 32'd64, '1, "WINDOW_ACT after COMMIT");
    env.apb.read_check(REG_CARRIER_PHASE_ACT, 32'hFFFF_FFFF, '1, "CARRIER_PHASE_ACT after COMMIT");
    env.apb.write(REG_CARRIER_PHASE, 32'h0);
    env.commit_now();
    for (int set = 0; set < 8; set++)
      check_mask(REG_NBIAS0 + 12'(4 * set), 32'h0000_FFFF, $sformatf("NBIAS%0d", set));
    env.apb.write(REG_CTRL, 32'h0);
    env.apb.read_check(REG_CTRL, 32'h0, '1, "CTRL after writing 0");

    rfl_log::info("coefficients: auto-increment, sign extension, wait states");
    env.apb.write(REG_WCOEF_ADDR, 32'd100);
    env.apb.write(REG_WCOEF_DATA, 32'h0000_0800);
    env.apb.write(REG_WCOEF_DATA, 32'h0000_07FF);
    env.apb.write(REG_WCOEF_DATA, 32'hFFFF_FABC);
    env.apb.read_check(REG_WCOEF_ADDR, 32'd103, '1, "WCOEF_ADDR after three writes");
    env.apb.write(REG_WCOEF_ADDR, 32'd100);
    env.apb.read_check(REG_WCOEF_DATA, 32'hFFFF_F800, '1, "coefficient 100");
    waits = env.apb.last_wait_states;
    env.apb.read_check(REG_WCOEF_ADDR, 32'd100, '1, "WCOEF_ADDR after a read");
    env.apb.write(REG_WCOEF_ADDR, 32'd101);
    env.apb.read_check(REG_WCOEF_DATA, 32'h0000_07FF, '1, "coefficient 101");
    env.apb.write(REG_WCOEF_ADDR, 32'd102);
    env.apb.read_check(REG_WCOEF_DATA, 32'hFFFF_FABC, '1, "coefficient 102");
    env.apb.write(REG_WCOEF_ADDR, 32'd767);
    env.apb.write(REG_WCOEF_DATA, 32'h0000_0123);
    env.apb.write(REG_WCOEF_ADDR, 32'd767);
    env.apb.read_check(REG_WCOEF_DATA, 32'h0000_0123, '1, "coefficient 767");
    rfl_log::info($sformatf("coefficient read took %0d wait states", waits));

    rfl_log::info("slip requests saturate at plus and minus seven");
    for (int i = 0; i < 9; i++) env.apb.write(REG_SLIP, 32'h1);
    env.apb.read_check(REG_SLIP, 32'h7, '1, "SLIP after nine LATE");
    for (int i = 0; i < 16; i++) env.apb.write(REG_SLIP, 32'h2);
    env.apb.read_check(REG_SLIP, 32'h9, '1, "SLIP after sixteen EARLY");

    rfl_log::info("descriptor checks, FIFO full, events, irq");
    env.apb.write(REG_CARRIER, 32'h0000_6A00);
    env.commit_now();
    env.apb.write(REG_IRQ_MASK, 32'h0000_0020);
    descriptor_checks();
    env.apb.read(REG_EVENTS, value);
    if (!value[EV_INVALID_DESC]) rfl_log::error("INVALID_DESC not set after refused pushes");
    if (env.sys.irq !== 1'b1) rfl_log::error("irq low with INVALID_DESC set and unmasked");
    env.apb.write(REG_EVENTS, 32'h0000_0020);
    env.apb.read_check(REG_EVENTS, 32'h0, 32'h0000_0020, "EVENTS after W1C");
    env.wait_cycles(2);
    if (env.sys.irq !== 1'b0) rfl_log::error("irq high after the event was cleared");
    fifo_full();

    rfl_log::info("soft reset empties the FIFO and posts no status");
    env.apb.write(REG_CTRL, 32'h7);
    env.soft_reset_wait(waits);
    env.apb.read_check(REG_STATE, 32'h0, '1, "STATE after the soft reset");
    env.apb.read_check(REG_STATUS, 32'h0, '1, "STATUS after the soft reset");
    env.apb.read_check(REG_CARRIER, 32'h0000_6A00, '1, "CARRIER kept by the soft reset");
    env.apb.read_check(REG_IRQ_MASK, 32'h0000_0020, '1, "IRQ_MASK kept by the soft reset");
    env.apb.read(REG_EVENTS, value);
    if (!value[EV_PUSH_REFUSED]) rfl_log::error("EVENTS lost PUSH_REFUSED in the soft reset");
    if (value[EV_STATUS_POSTED]) rfl_log::error("a status was posted by the soft reset");
    rfl_log::finish();
  endtask

  // Push each invalid descriptor case once
  task descriptor_checks();
    rfl_carrier c = carrier(0, 106);
    rfl_job base, job;
    bit [31:0] state;
    base = env.job_gen.random_job(c, 0, 3, 8'd9);
    for (int k = 0; k < 14; k++) begin
      job = base.copy();
      case (k)
        0: job.slot = 10;
        1: begin
          job.pdsch = 0;
          job.pending = 1;
        end
        2: job.alloc = '0;
        3: begin
          rfl_carrier narrow = carrier(0, 50);
          env.apb.write(REG_CARRIER, narrow.carrier_word());
          env.commit_now();
          job.alloc[50] = 1;
        end
        4: job.pdsch_sym = 0;
        5: job.dmrs_sym = 0;
        6: begin
          job.pdsch_sym = 14'h3FF0;
          job.dmrs_sym = 14'h0004;
        end
        7: job.layers = 2;
        8: begin
          job.dmrs_type = 1;
          job.cdm = 2;
          job.port0 = 4;
        end
        9: begin
          job.dmrs_type = 2;
          job.cdm = 3;
          job.port0 = 6;
        end
        10: job.cdm = 0;
        11: begin
          job.dmrs_type = 1;
          job.cdm = 3;
          job.port0 = 0;
        end
        12: begin
          job.dmrs_type = 2;
          job.cdm = 1;
          job.port0 = 2;
        end
        13: job.prg = 3;
        default: ;
      endcase
      push_expect(job, 1, $sformatf("invalid case %0d", k));
      if (k == 3) begin
        env.apb.write(REG_CARRIER, c.carrier_word());
        env.commit_now();
      end
    end
    job = base.copy();
    job.layers = 2;
    job.dmrs_type = 1;
    job.cdm = 1;
    job.port0 = 0;
    job.port1 = 2;
    push_expect(job, 1, "two layers, PORT1 in a CDM group with data");
    job.cdm = 2;
    job.port1 = 4;
    push_expect(job, 1, "two layers, PORT1 above 3 for type 1");
    job = base.copy();
    job.rbg = 1;
    push_expect(job, 1, "RBG 1");
    job.rbg = 17;
    push_expect(job, 1, "RBG 17");

    // Pending without a valid part is accepted, and so is a valid job
    job = base.copy();
    job.pending = 1;
    job.alloc = '0;
    push_expect(job, 0, "pending with an empty part");
    env.apb.read(REG_STATE, state);
    if (state[4:2] != 1) rfl_log::error($sformatf("STATE FIFO level %0d after one push", state[4:2]));
  endtask

  task push_expect(rfl_job job, bit expect_err, string what);
    bit err;
    bit [31:0] state_before, state_after;
    env.apb.read(REG_STATE, state_before);
    for (int addr = 'h100; addr <= 'h144; addr += 4) begin
      if (addr >= 'h114 && addr <= 'h11C) continue;
      env.apb.write(addr[11:0], job.reg_word(addr));
    end
    env.apb.try_write(REG_JOB_PUSH, 32'h1, err);
    env.apb.read(REG_STATE, state_after);
    if (err !== expect_err)
      rfl_log::error($sformatf("JOB_PUSH %s: PSLVERR %0d, expected %0d", what, err, expect_err));
    if (expect_err && state_after[4:2] != state_before[4:2])
      rfl_log::error($sformatf("JOB_PUSH %s refused but the FIFO level moved", what));
  endtask

  // Fill the FIFO, then one more push is refused
  task fifo_full();
    rfl_carrier c = carrier(0, 106);
    rfl_job job = env.job_gen.random_job(c, 5, 4, 8'd20);
    bit [31:0] value;
    for (int i = 0; i < 3; i++) push_expect(job, 0, $sformatf("fill %0d", i + 2));
    env.apb.read(REG_STATE, value);
    if (value[4:2] != 4) rfl_log::error($sformatf("STATE FIFO level %0d, expected 4", value[4:2]));
    push_expect(job, 1, "to a full FIFO");
    env.apb.read(REG_EVENTS, value);
    if (!value[EV_PUSH_REFUSED]) rfl_log::error("PUSH_REFUSED not set");
  endtask
endclass

// Hardware reset alone in mid-traffic, then the first cycle after it
class rfl_test_hw_reset extends rfl_test;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 24, 1);
    rfl_slot_plan p[$];
    bit [31:0] value, rdata;
    bit err;
    env.watchdog.limit = 64'd16 * 64'(c.slot_len()) * 15;
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= 7; s++) begin
      p.push_back(env.add_plan(c));
      void'(env.random_job(p[s]));
    end
    env.unplan_jobs(4, 5);
    p[3].job.pdsch_sym = 14'h3FFF;
    p[3].job.dmrs_sym = 14'h0004;
    p[3].job.ssb.nrb = 0;
    env.data_sink.set_backpressure(60, 4);
    env.bring_up(c);

    // Reset in the middle of slot 3 with jobs in flight, inside a packet
    env.wait_slot(3, 0.6);
    for (int i = 0; i < 2000 && env.sb.open_job == null; i++) rfl_clock::cycles(8);
    if (env.sb.open_job == null) rfl_log::error("no data packet open for the hardware reset");
    env.fw.active = 0;
    env.apb.lock.get();
    env.pause_driver();
    rfl_log::info($sformatf("hardware reset, data packet %s", (env.sb.open_job != null) ?
                            "open" : "closed"));
    rfl_clock::to_fall();
    env.sys.rst_n = 1'b0;
    env.forget_jobs(1);
    rfl_clock::to_sample();
    if (env.data_vif.tvalid !== 1'b0 || env.apb_vif.pready !== 1'b0 || env.sys.irq !== 1'b0)
      rfl_log::error("outputs active in the first edge of the hardware reset");

    // Pairs during the reset and up to the second edge after it must be ignored
    rfl_clock::to_fall();
    env.in_vif.valid = 1'b1;
    {env.in_vif.a1_q, env.in_vif.a1_i, env.in_vif.a0_q, env.in_vif.a0_i} = 64'h7FFF_7FFF_7FFF_7FFF;
    rfl_clock::cycles(8);
    env.sys.rst_n = 1'b1;
    rfl_clock::to_sample();
    if (env.apb_vif.pready !== 1'b0) rfl_log::error("pready high in the first edge after release");
    rfl_clock::to_sample();

    // First cycle after the second edge: an APB read and a pair
    rfl_clock::to_fall();
    {env.in_vif.a1_q, env.in_vif.a1_i, env.in_vif.a0_q, env.in_vif.a0_i} = 64'h0000_0000_8000_7FFF;
    env.apb.vif.psel = 1'b1;
    env.apb.vif.penable = 1'b0;
    env.apb.vif.pwrite = 1'b0;
    env.apb.vif.paddr = REG_ID;
    rfl_clock::to_fall();
    env.in_vif.valid = 1'b0;
    env.apb.vif.penable = 1'b1;
    rfl_clock::to_sample();
    rdata = env.apb.vif.prdata;
    err = env.apb.vif.pslverr;
    if (env.apb.vif.pready !== 1'b1 || rdata != RFL_ID_VALUE || err)
      rfl_log::error($sformatf("first APB read after reset: ID 0x%08h, pready %0d, PSLVERR %0d",
                               rdata, env.apb.vif.pready, err));
    rfl_clock::to_fall();
    env.apb.idle();
    env.apb.lock.put();
    env.drv.sample_time = 1;
    env.apb.read_check(REG_SAMPLE_TIME, 32'h1, '1, "SAMPLE_TIME after one pair");
    env.apb.read(REG_DC_EST0, value);
    if ($signed(value[15:0]) < 30 || $signed(value[15:0]) > 32 ||
        $signed(value[31:16]) < -33 || $signed(value[31:16]) > -31)
      rfl_log::error($sformatf("DC_EST0 0x%08h, one pair with DC_SHIFT 10 gives about (31, -32)",
                               value));
    else rfl_log::info("pair in the first cycle after the reset was taken");
    check_reset_state();

    // Restart from scratch and receive the later jobs
    env.configure(c);
    env.drv.paused = 0;
    env.new_epoch();
    env.start_grid(5);
    env.fw.active = 1;
    env.drain();
    for (int s = 6; s <= 7; s++) expect_code(p[s], ST_DONE);
    env.finish();
  endtask

  task check_reset_state();
    bit [31:0] value;
    env.apb.read_check(REG_CTRL, 32'h0, '1, "CTRL after reset");
    env.apb.read_check(REG_STATE, 32'h0, '1, "STATE after reset");
    env.apb.read_check(REG_EVENTS, 32'h0, '1, "EVENTS after reset");
    env.apb.read_check(REG_CARRIER_ACT, 32'h0000_6A00, '1, "CARRIER_ACT after reset");
    env.apb.read_check(REG_ING_CTRL, 32'h000C_040A, '1, "ING_CTRL after reset");
    env.apb.read_check(REG_STATUS, 32'h0, '1, "STATUS after reset");
    env.apb.read_check(REG_JOB_TARGET, 32'h0, '1, "JOB_TARGET after reset");
  endtask
endclass

// Soft reset in mid-traffic, then in mid-packet with TREADY low
class rfl_test_soft_reset extends rfl_test;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 24, 3);
    rfl_carrier c2 = carrier(1, 24, 3, 20);
    rfl_slot_plan p[$];
    bit [31:0] value, time_before, time_after, held_data;
    rfl_tb_job victim;
    int polls, beats_before;
    bit err;
    env.watchdog.limit = 64'd24 * 64'(c.slot_len()) * 15;
    p.push_back(env.add_plan(c));
    env.allowed_events[EV_ATTACH_REFUSED] = 1;
    for (int s = 1; s <= 11; s++) begin
      p.push_back(env.add_plan((s >= 5) ? c2 : c));
      void'(env.random_job(p[s]));
      p[s].job.pdsch_sym = 14'h3FFF;
      p[s].job.dmrs_sym = 14'h0004;
    end
    env.unplan_jobs(3, 5);
    env.unplan_jobs(8, 9);
    env.data_sink.set_backpressure(70, 4);
    env.bring_up(c);

    // Soft reset alone in the middle of slot 2, a WINDOW commit pending
    env.wait_slot(2, 0.4);
    env.apb.write(REG_WINDOW, c2.window_word());
    env.apb.write(REG_CTRL, 32'h2);
    env.apb.read(REG_SAMPLE_TIME, value);
    env.soft_reset_start();
    env.soft_reset_wait(polls);
    rfl_log::info($sformatf("soft reset ended after %0d polls", polls));
    time_before = 32'(env.drv.sample_time);
    env.apb.read(REG_SAMPLE_TIME, value);
    time_after = 32'(env.drv.sample_time);
    if (value < time_before || value > time_after)
      rfl_log::error($sformatf("SAMPLE_TIME %0d after the soft reset, pairs presented %0d to %0d",
                               value, time_before, time_after));
    env.apb.read(REG_STATE, value);
    if (value[10:0] != 0) rfl_log::error($sformatf("STATE 0x%08h after the soft reset", value));
    env.apb.read_check(REG_INPUT_DROPS, 32'h0, '1, "INPUT_DROPS after the soft reset");
    env.apb.read_check(REG_CARRIER, c.carrier_word(), '1, "CARRIER kept");
    env.apb.read_check(REG_WINDOW_ACT, c2.window_word(), '1,
                       "WINDOW_ACT, the pending COMMIT applied at the soft reset");
    env.apb.read_check(REG_CTRL, 32'h0, '1, "CTRL, COMMIT done");
    env.apb.read_check(REG_IRQ_MASK, 32'(env.fw.irq_mask), '1, "IRQ_MASK kept");
    for (int set = 0; set < 8; set++)
      env.apb.read_check(REG_NBIAS0 + 12'(4 * set), 32'(env.wiener.nbias[set]), '1,
                         $sformatf("NBIAS%0d kept", set));
    env.new_epoch();
    env.start_grid(5);

    // Soft reset with a beat presented and TREADY low
    env.wait_slot(7, 0.3);
    while (env.sb.open_job == null) rfl_clock::cycles(8);
    env.data_sink.hold_low = 1;
    rfl_clock::cycles(4);
    rfl_clock::to_sample();
    while (env.data_vif.tvalid !== 1'b1) rfl_clock::cycles(1);
    held_data = env.data_vif.tdata[31:0];
    victim = env.sb.open_job;
    beats_before = victim.beats.size();
    env.pause_driver();
    env.dc_shift = 4;
    env.write_ing_ctrl();
    rfl_log::info($sformatf("soft reset with %s open and TREADY low", victim.name()));
    env.soft_reset_start();
    env.wait_cycles(300);
    env.apb.read(REG_CTRL, value);
    if (!value[CTRL_SOFT_RESET])
      rfl_log::error("soft reset ended while a beat was still presented");
    env.apb.read_check(REG_ID, RFL_ID_VALUE, '1, "ID during the soft reset");
    env.apb.try_write(REG_JOB_PUSH, 32'h1, err);
    if (!err) rfl_log::error("JOB_PUSH accepted during the soft reset");
    env.apb.try_write(REG_ATTACH, {24'h0, victim.job.tag}, err);
    if (!err) rfl_log::error("ATTACH accepted during the soft reset");
    env.apb.try_write(REG_CTRL, 32'h4, err);
    if (!err) rfl_log::error("GRID_START accepted during the soft reset");
    if (env.data_vif.tvalid !== 1'b1 || env.data_vif.tdata[31:0] !== held_data)
      rfl_log::error("presented beat withdrawn or changed during the soft reset");

    // Release: the held beat, one abort beat, then the end with a pair in its first cycle
    env.data_sink.hold_low = 0;
    env.data_sink.set_backpressure(100);
    env.soft_reset_poll_with_pairs(64'h0000_0000_8000_7FFF, polls);
    if (victim.beats.size() != beats_before + 2)
      rfl_log::error($sformatf("%0d beats after the release, expected the held beat and one abort beat",
                               victim.beats.size() - beats_before));
    else if (victim.beats[beats_before].tdata[31:0] != held_data ||
             !victim.beats[beats_before + 1].abort())
      rfl_log::error("the held beat and then the abort beat were expected");

    // Wait for the pair to leave the input FIFO and update the DC estimate
    env.wait_cycles(16);
    env.apb.read(REG_DC_EST0, value);
    if ($signed(value[15:0]) < 2046 || $signed(value[15:0]) > 2048) begin
      rfl_log::error($sformatf("DC_EST0 0x%08h after %0d polls: the pair in the first cycle after the soft reset was not taken alone",
                               value, polls));
      env.drv.present_raw(64'h0000_0000_8000_7FFF);
      env.apb.read(REG_DC_EST0, value);
      rfl_log::info($sformatf("DC_EST0 0x%08h after one more pair", value));
    end else rfl_log::info("pair in the first cycle after the soft reset was taken");
    env.apb.read_check(REG_INPUT_DROPS, 32'h0, '1, "INPUT_DROPS, pairs ignored in the soft reset");

    // Restart and receive the later jobs
    env.dc_shift = 10;
    env.write_ing_ctrl();
    env.drv.paused = 0;
    env.new_epoch();
    env.start_grid(9);
    env.data_sink.set_backpressure(70, 4);
    env.drain();
    expect_code(p[6], ST_DONE);
    for (int s = 10; s <= 11; s++) expect_code(p[s], ST_DONE);
    env.finish();
  endtask
endclass
