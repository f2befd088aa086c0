// Connected-mode SSB order under load

typedef class rfl_pdcch_board;

// A neighbour about one SSB symbol behind the serving cell, with SSB_SHARE 0
// and a job in each occasion's slot that has the FFT transform every symbol.
// The serving cell must be measured and send its PBCH on every occasion.
class rfl_test_ssb_order extends rfl_test_connected;
  localparam int Carrier15 = 1;
  localparam int Walk = 2;

  int variant;
  int nbr_id;
  bit neighbour_on = 1;
  int offset_of[$];
  bit pbch_of[$];
  rfl_ssb_cell nbr_at[$];
  rfl_pdcch_board board;

  function new(rfl_env env, string name, int variant);
    super.new(env, name, -1);
    this.variant = variant;
    board = new(env);
  endfunction

  // Carrier, SSB, neighbour offsets and PBCH flags per occasion
  function void order_scenario();
    int offset;
    int walk[7] = '{1024, 936, -1024, 904, 300, 1000, -96};
    bit walk_pbch[7] = '{1, 0, 1, 1, 0, 1, 0};
    case (variant)
      Carrier15: begin
        c = carrier(0, 106, 4);
        cfg = new(1, RFL_SSB_CASE_C, 0, -600);
        offset = 800;
      end
      default: begin
        // SSB on RBs 16 to 35 of the carrier's grid
        c = carrier(1, 51, 0);
        cfg = new(1, RFL_SSB_CASE_B, 0, 4 * (12 * 16 + 120 - 6 * 51));
        offset = 936;
      end
    endcase
    index = 1;
    share = 0;
    occasions = 3;
    nbr_gain_db[0] = -6.0;
    ssb_rectangle();

    // Offsets across the range, close behind the serving cell more often
    if (variant == Walk) occasions = $size(walk);
    void'($value$plusargs("OCCASIONS=%d", occasions));
    void'($value$plusargs("NBR_OFFSET=%d", offset));
    if ($test$plusargs("NO_NEIGHBOUR")) neighbour_on = 0;
    for (int o = 0; o <= occasions; o++) begin
      offset_of.push_back((variant == Walk) ? walk[(o + $size(walk) - 1) % $size(walk)] : offset);
      pbch_of.push_back((variant == Walk) ? walk_pbch[(o + $size(walk) - 1) % $size(walk)] : 1'b1);
    end

    // PDSCH 2 MHz clear of the SSB's band, and at 30 kHz also on the SSB
    // rectangle's RBs, which are rate-matched out in the SSB symbols. With
    // +ADJACENT the 30 kHz PDSCH covers every RB. The FFT transforms every
    // symbol of the slot either way.
    alloc = 0;
    for (int r = 0; r < c.nrb; r++) begin
      real lo_hz = real'(12 * r - 6 * c.nrb) * c.scs_hz() - 2.0e6;
      real hi_hz = real'(12 * r + 12 - 6 * c.nrb) * c.scs_hz() + 2.0e6;
      bit in_rect = r >= job_ssb.rb0 && r < job_ssb.rb0 + job_ssb.nrb;
      if (hi_hz < cfg.sc_hz(0) - cfg.scs_hz() || lo_hz > cfg.sc_hz(239) + cfg.scs_hz() ||
          (c.mu == 1 && (in_rect || $test$plusargs("ADJACENT"))))
        alloc[r] = 1;
    end
  endfunction

  // Serving cell, and one neighbour SSB per occasion at that occasion's offset
  function void build_order_air(int unsigned seed);
    rfl_chan_cfg ch = short_channel();
    air = new(cfg);
    serving = new(env.rng.range(0, 1007), seed, ch);
    serving.hf_first = 0;
    serving.period_hf = 1;
    serving.ssb_mask = 8'(1 << index);
    serving.gain_db = serving_gain_db;
    air.cells.push_back(serving);
    do nbr_id = env.rng.range(0, 1007); while (nbr_id == serving.cell_id);
    for (int o = 0; o <= occasions; o++) begin
      rfl_ssb_cell n = new(nbr_id, seed + 7 * o + 1, ch);
      n.hf_first = longint'(o) * RFL_HALF_FRAME + offset_of[o];
      n.period_hf = 1 << 16;
      n.hf_bit = o % 2;
      n.ssb_mask = serving.ssb_mask;
      n.gain_db = nbr_gain_db[0];
      nbr_at.push_back(n);
      if (neighbour_on) air.cells.push_back(n);
    end

    // Registers of the base class's bring-up: NBR0 with occasion 0's offset
    nbr_enabled = neighbour_on ? 4'h1 : 4'h0;
    if (neighbour_on) nbr.push_back(nbr_at[0]);
    nbr_offset[0][0] = offset_of[0];
    env.tx.air = air;
    env.tx.grid_ssb = 0;
  endfunction

  // One job in the slot of each occasion: PDCCH in symbols 0 and 1, PDSCH in
  // 2 to 13 with its DMRS in symbol 2, the SSB rectangle rate-matched out
  function void plan_order_slots();
    int last = slot_of(pss_gen(occasions)) + 1;
    env.job_gen.pct_pending = 0;
    env.job_gen.pct_ssb = 0;
    env.job_gen.pct_coreset = 0;
    env.job_gen.pct_rm = 0;
    env.job_gen.pct_type_b = 0;
    env.job_gen.pct_two_layers = 50;
    for (int s = 0; s <= last; s++) begin
      rfl_slot_plan p;
      rfl_chan_cfg ch = new();
      ch.snr_db = snr_db;
      ch.ntaps = 2;
      ch.max_delay_samples = 3.0;
      ch.level_dbfs = level_dbfs;
      ch.seed = env.rng.next32();
      p = env.add_plan(c, null, ch);
      for (int o = 1; o <= occasions; o++) begin
        rfl_job job;
        if (slot_of(pss_gen(o)) != s) continue;
        job = env.random_job(p);
        job.alloc = alloc;
        env.job_gen.fit_segments(c, job);
        job.pdsch_sym = 14'h3FFC;
        job.dmrs_sym = 14'h0004;
        job.ssb = job_ssb.copy();
        job.pbch = pbch_of[o];
        job.coreset[0].rb0 = 0;
        job.coreset[0].nrb = (c.mu == 1) ? 24 : 48;
        job.coreset[0].sym = 14'h0003;
        job.pdcch[0] = 1;
        job.cs_nid[0] = env.rng.range(0, 65535);
        job.cs_bundle[0] = 3;
        job.cs_gran[0] = 0;
        tag_of[o] = int'(job.tag);
      end
    end
    planned = last + 1;
  endfunction

  // Only the neighbour of occasion o is on the air with the serving cell then
  virtual function real misaligned_share(int o);
    real own = serving.sss_power(cfg), other, misaligned = 0.0;
    int cp = cfg.cp_len(cfg.first_symbol(index) + 1);
    if (!neighbour_on) return 0.0;
    other = nbr_at[o].sss_power(cfg);
    if (offset_of[o] < 0 || offset_of[o] > cp - cfg.decim()) misaligned = other;
    return misaligned / (own + other + $pow(10.0, -snr_db / 10.0));
  endfunction

  virtual task run();
    env.allowed_events[EV_SSB_MEAS] = 1;
    env.allowed_events[EV_SSB_SKIPPED] = 1;
    order_scenario();
    build_order_air(env.seed * 16 + 5);
    plan_order_slots();
    env.watchdog.limit = 64'(occasions + 3) * RFL_HALF_FRAME * 15;
    rfl_log::info($sformatf("%s: carrier %0d kHz %0d RB, %s, serving N_ID %0d index %0d, SSB rectangle RBs %0d to %0d, PDSCH on %0d RBs, %0d occasions, SSB_SHARE 0",
                            name, c.mu ? 30 : 15, c.nrb, cfg.sprint(), serving.cell_id, index,
                            job_ssb.rb0, job_ssb.rb0 + job_ssb.nrb - 1, $countones(alloc),
                            occasions));
    for (int o = 1; o <= occasions; o++)
      rfl_log::info($sformatf("occasion %0d: %s, job with PDCCH, PDSCH and %s", o,
                              neighbour_on ? $sformatf("neighbour N_ID %0d at %.0f dB, PSS offset %0d",
                                                       nbr_id, nbr_gain_db[0], offset_of[o]) :
                                             "no neighbour",
                              pbch_of[o] ? "PBCH" : "no PBCH"));
    bring_up_connected();
    fork
      board.run();
    join_none
    for (int o = 0; o <= occasions; o++) order_occasion(o);
    env.drain();
    board.final_check();
    env.finish();
  endtask

  // Wait for an occasion's results, set the next offset and check them
  task order_occasion(int o);
    env.wait_slot(slot_of(pss_gen(o)) + 1, 0.6);
    if (o < occasions)
      env.apb.write(REG_NBR_OFFSET0, {16'h0, 16'(offset_of[o + 1])});
    check_cells(o);
    if (o == 0) return;
    if (pbch_of[o]) check_pbch(o, 8'(tag_of[o]));
    else expect_no_pbch(o, 8'(tag_of[o]));
  endtask

  // MEAS0 and MEAS1 after occasion o: the serving cell measured, the
  // neighbour measured or reported skipped
  task check_cells(int o);
    bit [31:0] t_word, rsrp, sinr, status;
    for (int m = 0; m < 2; m++) begin
      bit [11:0] base = REG_MEAS0 + 12'(MEAS_STRIDE * m);
      rfl_ssb_cell measured;
      rfl_ssb_truth t;
      string what = "serving cell";
      longint sss;
      real truth_time;
      int posted;
      if (m == 1 && !neighbour_on) continue;
      if (m == 1) what = "neighbour";
      env.apb.read(base + 12'h0, t_word);
      env.apb.read(base + 12'h4, rsrp);
      env.apb.read(base + 12'h8, sinr);
      env.apb.read(base + 12'hC, status);
      posted = (int'(status[15:0]) - meas_count[m] + 65536) % 65536;
      meas_count[m] = int'(status[15:0]);
      if (m == 0) begin
        rsrp_before[o + 1] = rsrp;
        valid_before[o + 1] = status[31];
      end
      if (o == 0) continue;

      // Posted count and SKIPPED
      if (m == 0 && (posted != 1 || status[16])) begin
        rfl_log::error($sformatf("occasion %0d: serving cell not measured: %0d results posted, MEAS0_STATUS 0x%08h",
                                 o, posted, status));
        continue;
      end
      if (m == 1 && posted == 0 && status[16]) begin
        rfl_log::info($sformatf("occasion %0d: neighbour at offset %0d reported skipped", o,
                                offset_of[o]));
        continue;
      end
      if (m == 1 && (posted != 1 || status[16])) begin
        rfl_log::error($sformatf("occasion %0d: neighbour neither measured nor reported skipped: %0d results posted, MEAS1_STATUS 0x%08h",
                                 o, posted, status));
        continue;
      end
      if (!status[31]) rfl_log::error($sformatf("occasion %0d: MEAS%0d_STATUS not VALID", o, m));

      // Values against the model's truth and the result bounds
      measured = (m == 0) ? serving : nbr_at[o];
      sss = pss_gen(o) + cfg.useful_start(index, 2) - cfg.useful_start(index, 0) +
          ((m == 0) ? 0 : offset_of[o]);
      t = measured.truth(cfg, (m == 0) ? o : 0, index, env.plans[slot_of(pss_gen(o))].scale,
                     gain_lin(), $pow(10.0, -snr_db / 10.0), air.sss_interference(measured, sss));
      truth_time = real'(time_offset) + real'(o) * RFL_HALF_FRAME + cfg.useful_start(index, 0) +
          ((m == 0) ? 0.0 : real'(offset_of[o]));
      rfl_log::info($sformatf("occasion %0d: %s TIME %0d (nominal %.0f), RSRP %.1f and SINR %.2f against truth %s",
                              o, what, t_word, truth_time,
                              real'(rsrp) / 256.0, real'(sinr[15:0]) / 64.0, t.sprint()));
      check_rsrp_sinr($sformatf("occasion %0d: %s", o, what),
                      t, real'(rsrp) / 256.0, real'(sinr[15:0]) / 64.0);
      if (real'(longint'(t_word)) != truth_time)
        rfl_log::error($sformatf("occasion %0d: MEAS%0d_TIME %0d, nominal PSS at %.0f", o, m,
                                 t_word, truth_time));
    end
  endtask
endclass
