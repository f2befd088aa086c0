// Connected-mode neighbour fill beside light jobs

// Neighbours with SSB_SHARE 0 while the jobs give the FFT no main symbol
// during the occasion: no job, a PBCH-only job, or a PDCCH-only job with its
// CORESET in symbols 0 and 1, in the occasion's slot and in the slot before.
// The carrier has no other content. Every enabled neighbour must be measured
// on every checked occasion, and the serving cell too.
class rfl_test_ssb_fill extends rfl_test_connected;
  localparam int Pbch30 = 0;
  localparam int Pdcch30 = 1;
  localparam int Carrier15 = 2;
  localparam int PrevSlot = 3;
  localparam int Walk = 4;

  localparam int NoJob = 0;
  localparam int PbchJob = 1;
  localparam int PdcchJob = 2;

  int variant;
  int period = 0;
  bit serv_hf = 0;
  int half_frames[$];
  int offset_at[int][4];
  int job_at[int];
  int job_before[int];
  int tag_before[int];
  int nbr_id[4];
  rfl_ssb_cell cell_at[int][4];
  rfl_rect coreset;
  int skipped_seen = 0;
  rfl_pdcch_board board;

  function new(rfl_env env, string name, int variant);
    super.new(env, name, -1);
    this.variant = variant;
    board = new(env);
  endfunction

  function string shape_name(int shape);
    case (shape)
      PbchJob: return "PBCH-only job";
      PdcchJob: return "PDCCH-only job";
      default: return "no job";
    endcase
  endfunction

  // Place SSB subcarrier 0 on the first subcarrier of carrier RB rb
  function void ssb_at_rb(int rb);
    int carrier_steps = c.mu ? 4 : 2, ssb_steps = cfg.mu ? 4 : 2;
    cfg.shift = carrier_steps * (12 * rb - 6 * c.nrb) + ssb_steps * 120;
  endfunction

  // Width of the SSB in carrier RBs
  function int ssb_rbs();
    return (cfg.mu ? 40 : 20) / (c.mu ? 2 : 1);
  endfunction

  // CORESET on the longest run of RBs at least 2 MHz clear of the SSB's band
  // and off the carrier's centre RBs, up to 24 RBs, in symbols 0 and 1
  function int place_coreset();
    int best_rb0 = 0, best_len = 0, run_rb0 = 0, run_len = 0;
    for (int r = 0; r <= c.nrb; r++) begin
      bit clear = 0;
      if (r < c.nrb) begin
        real lo_hz = real'(12 * r - 6 * c.nrb) * c.scs_hz() - 2.0e6;
        real hi_hz = real'(12 * r + 12 - 6 * c.nrb) * c.scs_hz() + 2.0e6;
        clear = (hi_hz < cfg.sc_hz(0) - cfg.scs_hz() || lo_hz > cfg.sc_hz(239) + cfg.scs_hz()) &&
            (r < c.nrb / 2 - 1 || r > c.nrb / 2 + 1);
      end
      if (clear) begin
        if (run_len == 0) run_rb0 = r;
        run_len++;
      end else begin
        if (run_len > best_len) begin
          best_rb0 = run_rb0;
          best_len = run_len;
        end
        run_len = 0;
      end
    end
    coreset = new(best_rb0, (best_len > 24) ? 24 : best_len, 14'h0003);
    return best_len;
  endfunction

  // Lowest offset whose SSB starts a whole symbol after CORESET symbol 1 of
  // the occasion's slot ends, so the FFT has no main symbol left by then
  function int lowest_offset(int h);
    longint slot_first = longint'(slot_of(pss_gen(h))) * c.slot_len();
    longint ssb_first = longint'(h) * RFL_HALF_FRAME + cfg.ssb_start(index);
    longint lowest = slot_first + c.sym_start(3) - ssb_first;
    return (lowest < -1024) ? -1024 : int'(lowest);
  endfunction

  // Half frames of the serving cell's occasions up to last
  function void occasion_half_frames(int last);
    half_frames.delete();
    for (int h = 0; h <= last; h++)
      if (period == 0 || (h % 2 == serv_hf && (h / 2) % (1 << (period - 1)) == 0))
        half_frames.push_back(h);
  endfunction

  // Directed cases: carrier, SSB, occasions, offsets and jobs
  function void directed_scenario();
    int first[4], second[4];
    case (variant)
      Carrier15: begin
        c = carrier(0, 106, 0);
        cfg = new(1, RFL_SSB_CASE_C, 0, 0);
        index = 1;
        ssb_at_rb(4);
        occasion_half_frames(2);
        first = '{-1024, 1024, -515, 333};
        second = '{1024, -1024, 600, -90};
      end
      PrevSlot: begin
        c = carrier(1, 51, 0);
        cfg = new(1, RFL_SSB_CASE_B, 0, 0);
        index = 1;
        ssb_at_rb(29);
        occasion_half_frames(2);
        first = '{-1010, 88, 512, -400};
        second = '{-1024, 1024, -200, 700};
      end
      default: begin
        c = carrier(1, 51, 0);
        cfg = new(1, RFL_SSB_CASE_B, 0, 0);
        index = 3;
        period = 1;
        serv_hf = 1;
        ssb_at_rb(2);
        occasion_half_frames(3);
        first = '{-1004, 144, -877, -956};
        second = '{512, -1024, 1024, -64};
      end
    endcase
    nbr_enabled = 4'hF;

    // Keep the neighbours 6 dB or more below the serving cell, because
    // stronger misaligned cells leave PBCH REs whose decisions the block and
    // the model can take either way within the y bound
    nbr_gain_db = '{-6.0, -8.0, -10.0, -12.0};
    foreach (half_frames[i]) begin
      int h = half_frames[i];
      for (int j = 0; j < 4; j++)
        offset_at[h][j] = (i == half_frames.size() - 1) ? second[j] : first[j];
      job_at[h] = NoJob;
      job_before[h] = NoJob;
      if (h == 0) continue;
      if (variant == PrevSlot) job_before[h] = (h == 1) ? PbchJob : PdcchJob;
      else job_at[h] = (variant == Pdcch30) ? PdcchJob : PbchJob;
    end
  endfunction

  // Random case: carrier, SSB, period and neighbours per line, offsets and
  // jobs per occasion
  function void walk_scenario();
    int mu = env.rng.range(0, 1), count = env.rng.range(1, 4), pick, rb, lowest;
    int ssb_case = env.rng.range(0, 4);
    if (ssb_case == 0) cfg = new(0, RFL_SSB_CASE_A, 0, 0);
    else cfg = new(1, (ssb_case <= 2) ? RFL_SSB_CASE_B : RFL_SSB_CASE_C, env.rng.chance(30), 0);
    c = (mu == 1) ? carrier(1, env.rng.range(40, 51), 0) : carrier(0, env.rng.range(80, 106), 0);
    index = env.rng.range(0, cfg.max_ssb() - 1);
    period = env.rng.chance(30) ? 1 : 0;
    serv_hf = env.rng.range(0, 1);
    occasion_half_frames(3);

    // SSB anywhere with room for a CORESET beside it
    do begin
      rb = env.rng.range(0, c.nrb - ssb_rbs());
      ssb_at_rb(rb);
    end while (place_coreset() < 6);

    // Neighbour registers in use and their levels
    while ($countones(nbr_enabled) < count) nbr_enabled[env.rng.range(0, 3)] = 1'b1;
    for (int j = 0; j < 4; j++) nbr_gain_db[j] = -real'(env.rng.range(4, 12));

    // Jobs and offsets, with a CORESET in the occasion's slot only where the
    // neighbours start after it
    foreach (half_frames[i]) begin
      int h = half_frames[i];
      job_at[h] = (h == 0) ? NoJob : env.rng.range(0, 2);
      job_before[h] = (h == 0) ? NoJob : env.rng.range(0, 2);
      lowest = lowest_offset(h);
      if (job_at[h] == PdcchJob && lowest > 1024) job_at[h] = env.rng.range(0, 1);
      if (job_at[h] != PdcchJob) lowest = -1024;
      for (int j = 0; j < 4; j++) begin
        pick = env.rng.range(0, 7);
        if (!nbr_enabled[j]) offset_at[h][j] = 0;
        else if (pick == 0) offset_at[h][j] = lowest;
        else if (pick == 1) offset_at[h][j] = 1024;
        else offset_at[h][j] = env.rng.range(lowest, 1024);
      end
    end
  endfunction

  function void fill_scenario();
    if (variant == Walk) walk_scenario();
    else directed_scenario();
    if (place_coreset() < 6)
      rfl_log::error($sformatf("testbench: no room for a CORESET beside the SSB (shift %0d)",
                               cfg.shift));
    if ($test$plusargs("NO_JOBS"))
      foreach (half_frames[i]) begin
        job_at[half_frames[i]] = NoJob;
        job_before[half_frames[i]] = NoJob;
      end
  endfunction

  // Serving cell in every half frame, and each neighbour once per occasion
  // at that occasion's offset
  function void build_fill_air(int unsigned seed);
    rfl_chan_cfg ch = short_channel();
    air = new(cfg);
    serving = new(env.rng.range(0, 1007), seed, ch);
    serving.hf_first = 0;
    serving.period_hf = 1;
    serving.ssb_mask = 8'(1 << index);
    serving.gain_db = serving_gain_db;
    air.cells.push_back(serving);
    for (int j = 0; j < 4; j++) begin
      bit taken;
      do begin
        nbr_id[j] = env.rng.range(0, 1007);
        taken = nbr_id[j] == serving.cell_id;
        for (int k = 0; k < j; k++) if (nbr_id[k] == nbr_id[j]) taken = 1;
      end while (taken);
    end
    foreach (half_frames[i]) begin
      int h = half_frames[i];
      for (int j = 0; j < 4; j++) begin
        rfl_ssb_cell n;
        if (!nbr_enabled[j]) continue;
        n = new(nbr_id[j], seed + 16 * h + j + 1, ch);
        n.hf_first = longint'(h) * RFL_HALF_FRAME + offset_at[h][j];
        n.period_hf = 1 << 16;
        n.hf_bit = h % 2;
        n.ssb_mask = serving.ssb_mask;
        n.gain_db = nbr_gain_db[j];
        cell_at[h][j] = n;
        air.cells.push_back(n);
      end
    end
    env.tx.air = air;
    env.tx.grid_ssb = 0;
  endfunction

  // A job without a PDSCH part: PBCH only, or PDCCH only on the CORESET
  function int add_job(rfl_slot_plan p, int shape);
    rfl_job job = env.random_job(p);
    job.pdsch = 0;
    job.pending = 0;
    job.alloc = 0;
    job.ssb.nrb = 0;
    foreach (job.coreset[cs]) job.coreset[cs].nrb = 0;
    foreach (job.rm[i]) job.rm[i].nrb = 0;
    job.pdcch = '{0, 0};
    job.pbch = (shape == PbchJob);
    if (shape == PdcchJob) begin
      job.coreset[0] = coreset.copy();
      job.pdcch[0] = 1;
      job.cs_nid[0] = env.rng.range(0, 65535);
      job.cs_bundle[0] = env.rng.range(0, 3);
      job.cs_gran[0] = env.rng.chance(30);
    end
    return int'(job.tag);
  endfunction

  // Slots without content up to the one after the last occasion, with the
  // jobs of each occasion's slot and of the slot before
  function void plan_fill_slots();
    int last = slot_of(pss_gen(half_frames[$])) + 1;
    for (int s = 0; s <= last; s++) begin
      rfl_slot_plan p;
      rfl_chan_cfg ch = new();
      ch.snr_db = snr_db;
      ch.ntaps = 2;
      ch.max_delay_samples = 3.0;
      ch.level_dbfs = level_dbfs;
      ch.seed = env.rng.next32();
      p = env.add_plan(c, null, ch);
      foreach (half_frames[i]) begin
        int h = half_frames[i];
        if (slot_of(pss_gen(h)) == s + 1 && job_before[h] != NoJob)
          tag_before[h] = add_job(p, job_before[h]);
        if (slot_of(pss_gen(h)) == s && job_at[h] != NoJob) tag_of[h] = add_job(p, job_at[h]);
      end
    end
    planned = last + 1;
  endfunction

  virtual task program_connected(int parity);
    bit [31:0] serv = 0;
    serv[9:0] = serving.cell_id[9:0];
    serv[18:16] = index[2:0];
    serv[19] = serv_hf;
    serv[22:20] = period[2:0];
    serv[31] = 1'b1;
    env.apb.write(REG_SSB_CFG, cfg.word());
    env.apb.write(REG_SSB_SHARE, 32'(share));
    for (int j = 0; j < 4; j++)
      env.apb.write(REG_NBR_CELL0 + 12'(8 * j), {nbr_enabled[j], 21'h0, 10'(nbr_id[j])});
    write_offsets(half_frames[0]);
    env.apb.write(REG_SSB_SERV, serv);
  endtask

  task write_offsets(int h);
    for (int j = 0; j < 4; j++)
      if (nbr_enabled[j])
        env.apb.write(REG_NBR_OFFSET0 + 12'(8 * j), {16'h0, 16'(offset_at[h][j])});
  endtask

  // The neighbours of occasion o whose symbols are misaligned with the
  // serving cell's window
  virtual function real misaligned_share(int o);
    real own = serving.sss_power(cfg), other = 0.0, misaligned = 0.0;
    int cp = cfg.cp_len(cfg.first_symbol(index) + 1);
    for (int j = 0; j < 4; j++) begin
      if (!nbr_enabled[j]) continue;
      other += cell_at[o][j].sss_power(cfg);
      if (offset_at[o][j] < 0 || offset_at[o][j] > cp - cfg.decim())
        misaligned += cell_at[o][j].sss_power(cfg);
    end
    return misaligned / (own + other + $pow(10.0, -snr_db / 10.0));
  endfunction

  virtual task run();
    env.allowed_events[EV_SSB_MEAS] = 1;

    // SSB_SKIPPED is checked per occasion, so the first one's may pass
    env.allowed_events[EV_SSB_SKIPPED] = 1;
    fill_scenario();
    build_fill_air(env.seed * 16 + 5);
    plan_fill_slots();
    env.watchdog.limit = 64'(half_frames[$] + 3) * RFL_HALF_FRAME * 15;
    rfl_log::info($sformatf("%s: carrier %0d kHz %0d RB without other content, %s, serving N_ID %0d index %0d, PERIOD %0d, HF %0d, SSB_SHARE 0, CORESET RBs %0d to %0d",
                            name, c.mu ? 30 : 15, c.nrb, cfg.sprint(), serving.cell_id, index,
                            period, serv_hf, coreset.rb0, coreset.rb0 + coreset.nrb - 1));
    for (int j = 0; j < 4; j++)
      if (nbr_enabled[j])
        rfl_log::info($sformatf("neighbour %0d: N_ID %0d at %.0f dB", j, nbr_id[j],
                                nbr_gain_db[j]));
    foreach (half_frames[i]) begin
      int h = half_frames[i];
      string offsets = "", note = "";
      if (h == 0) note = " after the grid start, not checked";
      for (int j = 0; j < 4; j++)
        if (nbr_enabled[j]) offsets = {offsets, $sformatf(" %0d", offset_at[h][j])};
      rfl_log::info($sformatf("occasion %0d (slot %0d)%s: neighbour offsets%s, %s in the slot, %s in the slot before",
                              h, slot_of(pss_gen(h)), note, offsets, shape_name(job_at[h]),
                              shape_name(job_before[h])));
    end
    bring_up_connected();
    fork
      board.run();
    join_none
    foreach (half_frames[i]) fill_occasion(i);
    env.drain();
    board.final_check();
    env.finish();
  endtask

  // Wait for an occasion's results, set the next offsets and check them
  task fill_occasion(int i);
    int h = half_frames[i];
    env.wait_slot(slot_of(pss_gen(h)) + 1, 0.6);
    if (i + 1 < half_frames.size()) write_offsets(half_frames[i + 1]);
    check_cells(h, (i + 1 < half_frames.size()) ? half_frames[i + 1] : -1);
    if (h == 0) return;
    if (job_at[h] == PbchJob) check_pbch(h, 8'(tag_of[h]));
    else if (job_at[h] == PdcchJob) expect_no_pbch(h, 8'(tag_of[h]));
    if (job_before[h] != NoJob)
      expect_no_pbch(h, 8'(tag_before[h]), "from the slot before the occasion");
  endtask

  // Every MEAS register set after occasion h: one result of the serving cell
  // and of each enabled neighbour, none of a disabled one, and no SSB_SKIPPED
  task check_cells(int h, int next);
    bit [31:0] t_word, rsrp, sinr, status;
    int skipped = env.fw.event_count[EV_SSB_SKIPPED];
    for (int m = 0; m < 5; m++) begin
      bit [11:0] base = REG_MEAS0 + 12'(MEAS_STRIDE * m);
      string what = (m == 0) ? "serving cell" : $sformatf("neighbour %0d", m - 1);
      rfl_ssb_cell measured;
      rfl_ssb_truth t;
      longint sss;
      real truth_time;
      int posted, offset = (m == 0) ? 0 : offset_at[h][m-1];
      env.apb.read(base + 12'h0, t_word);
      env.apb.read(base + 12'h4, rsrp);
      env.apb.read(base + 12'h8, sinr);
      env.apb.read(base + 12'hC, status);
      posted = (int'(status[15:0]) - meas_count[m] + 65536) % 65536;
      meas_count[m] = int'(status[15:0]);
      if (m == 0 && next >= 0) begin
        rsrp_before[next] = rsrp;
        valid_before[next] = status[31];
      end
      if (h == 0) continue;

      // Posted count, SKIPPED and VALID
      if (m > 0 && !nbr_enabled[m-1]) begin
        if (posted != 0)
          rfl_log::error($sformatf("occasion %0d: %0d results posted to MEAS%0d with NBR%0d_CELL.EN clear",
                                   h, posted, m, m - 1));
        continue;
      end
      if (posted != 1 || status[16] || !status[31]) begin
        rfl_log::error($sformatf("occasion %0d: %s at offset %0d not measured: %0d results posted, MEAS%0d_STATUS 0x%08h",
                                 h, what, offset, posted, m, status));
        continue;
      end

      // Values against the model's truth and the result bounds
      measured = (m == 0) ? serving : cell_at[h][m-1];
      sss = pss_gen(h) + cfg.useful_start(index, 2) - cfg.useful_start(index, 0) + offset;
      t = measured.truth(cfg, (m == 0) ? h : 0, index, env.plans[slot_of(pss_gen(h))].scale,
                         gain_lin(), $pow(10.0, -snr_db / 10.0),
                         air.sss_interference(measured, sss));
      truth_time = real'(time_offset) + real'(h) * RFL_HALF_FRAME + cfg.useful_start(index, 0) +
          real'(offset);
      rfl_log::info($sformatf("occasion %0d: %s at offset %0d TIME %0d (nominal %.0f), RSRP %.1f and SINR %.2f against truth %s",
                              h, what, offset, t_word, truth_time, real'(rsrp) / 256.0,
                              real'(sinr[15:0]) / 64.0, t.sprint()));
      check_rsrp_sinr($sformatf("occasion %0d: %s", h, what), t, real'(rsrp) / 256.0,
                      real'(sinr[15:0]) / 64.0);
      if (real'(longint'(t_word)) != truth_time)
        rfl_log::error($sformatf("occasion %0d: MEAS%0d_TIME %0d, nominal PSS at %.0f", h, m,
                                 t_word, truth_time));
    end
    if (h > 0 && skipped != skipped_seen)
      rfl_log::error($sformatf("occasion %0d: SSB_SKIPPED set", h));
    skipped_seen = skipped;
  endtask
endclass
