// PDCCH tests: noise, granularity, edges, backpressure, resets, descriptors

// PDCCH packets of every job against the model, as the jobs finish
class rfl_pdcch_board;
  rfl_env env;
  int jobs_checked = 0;
  int packets_checked = 0;
  longint unsigned res_checked = 0;
  int value_errors = 0;

  // REs outside the statistical form of the bounds but inside the hard form.
  // The specification calls the terms in q statistical and gives no number
  // for how many REs may exceed them, so these are counted and printed, and
  // only the hard form fails a test.
  int stat_only = 0;
  localparam int StatPrinted = 50;
  bit [7:0] checked_tags[$];
  int done[int];

  // Noise of every compared packet, block and model, for the test's figures
  real noise_block[int][$];
  real noise_model[int][$];

  function new(rfl_env env);
    this.env = env;
  endfunction

  static function bit has_pdcch(rfl_tb_job j);
    return j.job.pdcch[0] || j.job.pdcch[1];
  endfunction

  // PDCCH packets of a tag in order of arrival
  function void packets_of(bit [7:0] tag, output rfl_cs_packet list[$]);
    list.delete();
    foreach (env.ctrl_sink.packets[i])
      if (env.ctrl_sink.packets[i].kind < CS_KIND_PBCH && env.ctrl_sink.packets[i].tag == tag)
        list.push_back(env.ctrl_sink.packets[i]);
  endfunction

  function int last_cs_symbol(rfl_job job);
    int last = 0;
    for (int l = 0; l < 14; l++)
      foreach (job.coreset[cs]) if (job.pdcch[cs] && job.coreset[cs].sym[l]) last = l;
    return last;
  endfunction

  function bit ready(rfl_tb_job j);
    if (!has_pdcch(j) || done.exists(j.push_index)) return 0;
    if (j.state == JOB_FLUSHED) return 1;
    if (!j.status_seen || !j.decided) return 0;
    if (j.code != ST_DONE && j.code != ST_ABORTED) return 1;
    if (!env.sb.refs.exists(j.epoch) || j.first_ref < 0) return 0;
    return env.sb.ref_pushed[j.epoch] >= j.first_ref + j.c.sym_start(last_cs_symbol(j.rx_job) + 1) + 16;
  endfunction

  task run();
    forever begin
      rfl_clock::cycles(16384);
      poll();
    end
  endtask

  function void poll();
    env.sb.refs[env.epoch] = env.drv.ref_rx;
    env.sb.ref_pushed[env.epoch] = env.drv.ref_count;
    foreach (env.sb.by_push[i]) if (ready(env.sb.by_push[i])) check_job(env.sb.by_push[i]);
  endfunction

  function void fail(rfl_tb_job j, string msg);
    rfl_log::error($sformatf("%s PDCCH: %s", j.name(), msg));
  endfunction

  // One job's PDCCH packets: shape, order, values, count and end
  function void check_job(rfl_tb_job j);
    rfl_cs_packet got[$];
    rfl_pdcch_exp expected[$];
    int kinds[$], syms[$], shift[14];
    int beats = 0, aborts = 0, errors_here = 0;
    done[j.push_index] = 1;
    jobs_checked++;
    packets_of(j.job.tag, got);
    foreach (got[i]) begin
      beats += got[i].beats.size();
      if (got[i].aborted) aborts++;
      if (got[i].aborted && i != got.size() - 1) fail(j, $sformatf("%s after an abort beat", got[i + 1].name()));
    end

    // Flushed by a reset: a prefix, an open packet closed by one abort beat
    if (j.state == JOB_FLUSHED) begin
      if (aborts > 1) fail(j, $sformatf("%0d abort beats", aborts));
      foreach (got[i]) if (!got[i].closed) fail(j, $sformatf("%s left open", got[i].name()));
      rfl_log::info($sformatf("%s PDCCH: flushed with %0d packets, %0d aborted", j.name(),
                              got.size(), aborts));
      return;
    end

    // Status: count and end after the last beat of both streams
    if (j.code != ST_DONE && j.code != ST_ABORTED) begin
      if (got.size() != 0) fail(j, $sformatf("%s but %0d packets sent", rfl_status_name(j.code), got.size()));
      return;
    end
    if (j.status_ctrl_beats != beats)
      fail(j, $sformatf("STATUS_BEATS control count %0d, %0d beats seen", j.status_ctrl_beats, beats));
    if (got.size() > 0 && got[$].last_cycle >= j.status_cycle)
      fail(j, $sformatf("status read at cycle %0d before its last control beat at %0d",
                        j.status_cycle, got[$].last_cycle));
    if (j.packet_closed && j.end_cycle >= j.status_cycle)
      fail(j, $sformatf("status read at cycle %0d before its last data beat at %0d",
                        j.status_cycle, j.end_cycle));

    // Expected packets from the model
    rfl_pdcch_model::packets(j.rx_job, kinds, syms);
    env.slot_shift(j.plan.seq, shift);
    rfl_pdcch_model::predict(env.sb.refs[j.epoch], j.c, j.rx_job, j.first_ref, shift, expected);
    if (j.code == ST_DONE) begin
      if (aborts != 0) fail(j, "DONE with an abort beat");
      if (got.size() != expected.size())
        fail(j, $sformatf("DONE with %0d packets, expected %0d", got.size(), expected.size()));
    end else if (aborts > 1 || got.size() > expected.size()) begin
      fail(j, $sformatf("ABORTED with %0d packets and %0d abort beats, at most %0d and one",
                        got.size(), aborts, expected.size()));
    end
    foreach (got[i]) begin
      if (i >= expected.size()) break;
      errors_here += compare(j, got[i], expected[i]);
    end
    rfl_log::info($sformatf("checked %s PDCCH: %s, %0d packets, %0d beats, %0d REs outside the hard form",
                            j.name(), rfl_status_name(j.code), got.size(), beats, errors_here));
  endfunction

  // One packet against its expectation; returns the REs outside the bounds
  function int compare(rfl_tb_job j, rfl_cs_packet p, rfl_pdcch_exp e);
    int n = p.res(), errors_here = 0, noise_word;
    real y_re[2], y_im[2], h_re[2], h_im[2];
    real unit = $pow(2.0, real'(p.exponent));
    string why;
    packets_checked++;
    if (p.kind != e.kind || p.sym != e.sym) begin
      fail(j, $sformatf("%s where CORESET %0d symbol %0d was expected", p.name(), e.kind, e.sym));
      return 1;
    end
    if (!p.aborted && n != e.res.size())
      fail(j, $sformatf("%s holds %0d REs, expected %0d", p.name(), n, e.res.size()));
    if (p.aborted && n > e.res.size())
      fail(j, $sformatf("aborted %s holds %0d REs, more than %0d", p.name(), n, e.res.size()));
    if (p.exponent > 15) fail(j, $sformatf("%s: exponent %0d", p.name(), p.exponent));
    if (n > 0 && !p.aborted) begin
      noise_block[int'(j.job.tag)].push_back(p.noise[0]);
      noise_model[int'(j.job.tag)].push_back(e.sigma2);
    end
    for (int i = 0; i < n && i < e.res.size(); i++) begin
      rfl_pdcch_re m = e.res[i];
      if (p.sc[i] != m.sc) begin
        fail(j, $sformatf("%s: RE %0d at subcarrier %0d, expected %0d", p.name(), i, p.sc[i], m.sc));
        return errors_here + 1;
      end
      if (i < p.noise.size() && p.noise[i] != p.noise[0])
        fail(j, $sformatf("%s: noise changes at RE %0d", p.name(), i));
      if (i >= p.noise.size()) break;
      for (int a = 0; a < 2; a++) begin
        y_re[a] = p.y_re[a][i];
        y_im[a] = p.y_im[a][i];
        h_re[a] = p.h_re[a][i];
        h_im[a] = p.h_im[a][i];
        if (rfl_tb_abs(y_re[a]) > 1024.0 * unit || rfl_tb_abs(y_im[a]) > 1024.0 * unit ||
            rfl_tb_abs(h_re[a]) > 1448.0 * unit || rfl_tb_abs(h_im[a]) > 1448.0 * unit)
          fail(j, $sformatf("%s: subcarrier %0d word beyond the ranges of y or h", p.name(), m.sc));
      end
      noise_word = int'(p.noise[i] * 64.0 / (unit * unit) + 0.5);
      res_checked++;
      case (rfl_pdcch_bounds(e, m, p.exponent, y_re, y_im, h_re, h_im, p.noise[i], noise_word, why))
        RFL_PDCCH_HARD: begin
          errors_here++;
          value_errors++;
          if (errors_here <= 3)
            fail(j, $sformatf("%s subcarrier %0d, exponent %0d, outside the hard form: %s",
                              p.name(), m.sc, p.exponent, why));
        end
        RFL_PDCCH_STAT_ONLY: begin
          stat_only++;
          if (stat_only <= StatPrinted)
            rfl_log::info($sformatf("%s PDCCH: %s subcarrier %0d, exponent %0d, outside the statistical form only: %s",
                                    j.name(), p.name(), m.sc, p.exponent, why));
        end
        default: ;
      endcase
    end
    return errors_here;
  endfunction

  // Packets of different jobs leave in job start order
  function void check_order();
    int last = -1;
    foreach (env.ctrl_sink.packets[i]) begin
      rfl_cs_packet p = env.ctrl_sink.packets[i];
      rfl_tb_job j;
      if (p.kind >= CS_KIND_PBCH || !env.sb.jobs.exists(int'(p.tag))) continue;
      j = env.sb.jobs[int'(p.tag)];
      if (j.push_index < last)
        rfl_log::error($sformatf("%s of %s after a packet of a later job", p.name(), j.name()));
      if (j.push_index > last) last = j.push_index;
    end
  endfunction

  function void final_check();
    poll();
    check_order();
    foreach (env.sb.by_push[i]) begin
      rfl_tb_job j = env.sb.by_push[i];
      if (has_pdcch(j) && !done.exists(j.push_index) && !(j.expect_none && !j.status_seen))
        rfl_log::error($sformatf("%s PDCCH: never checked (status %0d)", j.name(), j.code));
    end
    rfl_log::info($sformatf("PDCCH: %0d jobs, %0d packets, %0d REs compared, %0d outside the hard form, %0d outside the statistical form only",
                            jobs_checked, packets_checked, res_checked, value_errors, stat_only));
  endfunction

  // Mean noise of a tag's packets, block and model
  function void noise_figures(bit [7:0] tag, output real block, output real model);
    block = 0.0;
    model = 0.0;
    if (!noise_block.exists(int'(tag))) return;
    foreach (noise_block[int'(tag)][i]) begin
      block += noise_block[int'(tag)][i] / noise_block[int'(tag)].size();
      model += noise_model[int'(tag)][i] / noise_model[int'(tag)].size();
    end
  endfunction
endclass

// Shared steps of the PDCCH tests
virtual class rfl_test_pdcch_base extends rfl_test;
  rfl_pdcch_board board;

  function new(rfl_env env, string name);
    super.new(env, name);
    board = new(env);
  endfunction

  // A job with PDCCH output on one CORESET
  function void set_coreset(rfl_job job, int cs, int rb0, int nrb, bit [13:0] mask,
                            int bundle = 3, bit gran = 0);
    job.coreset[cs].rb0 = rb0;
    job.coreset[cs].nrb = nrb;
    job.coreset[cs].sym = mask;
    job.pdcch[cs] = 1;
    job.cs_nid[cs] = env.rng.range(0, 65535);
    job.cs_bundle[cs] = bundle;
    job.cs_gran[cs] = gran;
  endfunction

  // A random PDSCH job with its first DMRS at symbol 3, clear of the CORESET
  // symbols 0 to 2, so that no more than four symbols wait for it. Unless
  // random_alloc is set, the PDSCH covers every RB as one wideband segment.
  function rfl_job pdsch_job(rfl_slot_plan p, bit random_alloc = 0);
    rfl_job job = env.random_job(p);
    job.dmrs_sym = (job.dmrs_sym & 14'h3FF0) | 14'h0008;
    job.pdsch_sym |= job.dmrs_sym;
    if (!random_alloc) begin
      job.alloc = '0;
      for (int r = 0; r < p.c.nrb; r++) job.alloc[r] = 1;
      job.prg = 2;
      job.wset_right = (job.dmrs_type == 1) ? RFL_WSET_T1_RIGHT : RFL_WSET_T2_RIGHT;
    end
    job.ssb.nrb = 0;
    job.coreset[0].nrb = 0;
    job.coreset[1].nrb = 0;
    return job;
  endfunction

  function rfl_job pdcch_only_job(rfl_slot_plan p);
    rfl_job job = env.random_job(p);
    job.pdsch = 0;
    job.ssb.nrb = 0;
    job.coreset[0].nrb = 0;
    job.coreset[1].nrb = 0;
    job.rm[0].nrb = 0;
    job.rm[1].nrb = 0;
    return job;
  endfunction

  task start_board();
    fork
      board.run();
    join_none
  endtask

  task finish_all();
    env.drain();
    board.final_check();
    env.finish();
  endtask
endclass

// R9: PDCCH-only slots before and after a power step and an AGC gain step
class rfl_test_pdcch_noise extends rfl_test_pdcch_base;
  bit over_dc;

  function new(rfl_env env, string name, bit over_dc);
    super.new(env, name);
    this.over_dc = over_dc;
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 51, 5);
    rfl_slot_plan p[$];
    real level[7] = '{-30.0, -30.0, -30.0, -30.0, -42.0, -42.0, -42.0};
    real snr[7] = '{30.0, 32.0, 12.0, 12.0, 12.0, 6.0, 20.0};
    env.watchdog.limit = 64'd12 * 64'(c.slot_len()) * 15;
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= 6; s++) begin
      p.push_back(env.add_plan(c));
      p[s].ch.level_dbfs = level[s];
      p[s].ch.snr_db = snr[s];
      if (s == 1) void'(pdsch_job(p[s]));
      else void'(pdcch_only_job(p[s]));
      if (over_dc)
        set_coreset(p[s].job, 0, 3 + 2 * s, 12 + 3 * s, (s == 1) ? 14'h0003 : 14'h0007, s % 4, s % 2);
      else set_coreset(p[s].job, 0, 26 + s, 25 - s, (s == 1) ? 14'h0003 : 14'h0007, s % 4, s % 2);
    end
    env.bring_up(c);
    start_board();

    // Gain 4 to 6 at the boundary of slot 4, where the level falls by 12 dB
    env.wait_slot(3, 0.5);
    rfl_log::info("power step of -12 dB and AGC gain 4 to 6 at slot 4");
    env.request_gain(6);
    env.drain();
    for (int s = 1; s <= 6; s++) begin
      real block, model;
      rfl_tb_job j = job_of(p[s]);
      expect_code(p[s], ST_DONE);
      if (j == null) continue;
      board.noise_figures(j.job.tag, block, model);
      rfl_log::info($sformatf("slot %0d (level %.0f dBFS, SNR %.0f dB): mean PDCCH noise variance %.1f, model %.1f",
                              s, level[s], snr[s], block, model));
    end
    board.final_check();
    env.finish();
  endtask
endclass

// Two CORESETs, REG bundles of 1, 2, 3 and 6 RBs against all contiguous RBs
class rfl_test_pdcch_gran extends rfl_test_pdcch_base;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 51, 3);
    rfl_slot_plan p[$];
    int nrb0[4] = '{7, 11, 14, 20};
    env.watchdog.limit = 64'd12 * 64'(c.slot_len()) * 15;
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= 4; s++) begin
      p.push_back(env.add_plan(c));
      if (s % 2 == 0) void'(pdsch_job(p[s]));
      else void'(pdcch_only_job(p[s]));
      set_coreset(p[s].job, 0, s, nrb0[s - 1], 14'h0003, s - 1, 0);
      set_coreset(p[s].job, 1, 24 + s, 51 - 24 - s - (s % 3), (s == 3) ? 14'h0002 : 14'h0007,
                  env.rng.range(0, 3), 1);
      p[s].ch.snr_db = 25.0;
      p[s].ch.max_delay_samples = 4.0;
    end

    // CORESET 1 with REG bundles of 6 RBs and CORESET 0 with all contiguous RBs
    p.push_back(env.add_plan(c));
    void'(pdcch_only_job(p[5]));
    set_coreset(p[5].job, 0, 0, 25, 14'h0001, 0, 1);
    set_coreset(p[5].job, 1, 25, 26, 14'h0003, 3, 0);
    env.ctrl_sink.set_backpressure(80, 4);
    env.bring_up(c);
    start_board();
    env.drain();
    for (int s = 1; s <= 5; s++) expect_code(p[s], ST_DONE);
    board.final_check();
    env.finish();
  endtask
endclass

// CORESETs on the first and last RB, and one over the whole carrier
class rfl_test_pdcch_edges extends rfl_test_pdcch_base;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 51, 17);
    rfl_slot_plan p[$];
    env.watchdog.limit = 64'd10 * 64'(c.slot_len()) * 15;
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= 3; s++) p.push_back(env.add_plan(c));
    void'(pdsch_job(p[1]));
    for (int r = 0; r < 51; r++) p[1].job.alloc[r] = 1;
    set_coreset(p[1].job, 0, 0, 6, 14'h0003, 3, 0);
    set_coreset(p[1].job, 1, 44, 7, 14'h0003, 2, 0);
    void'(pdcch_only_job(p[2]));
    set_coreset(p[2].job, 0, 0, 51, 14'h0007, 1, 0);
    void'(pdcch_only_job(p[3]));
    set_coreset(p[3].job, 1, 0, 51, 14'h0001, 0, 1);
    set_coreset(p[3].job, 0, 50, 1, 14'h0002, 0, 0);
    env.bring_up(c);
    start_board();
    env.drain();
    for (int s = 1; s <= 3; s++) expect_code(p[s], ST_DONE);
    board.final_check();
    env.finish();
  endtask
endclass

// CORESETs and PDSCH in the same jobs, both streams under backpressure
class rfl_test_pdcch_pdsch extends rfl_test_pdcch_base;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 51, 2);
    rfl_slot_plan p[$];
    env.watchdog.limit = 64'd14 * 64'(c.slot_len()) * 15;
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= 6; s++) begin
      p.push_back(env.add_plan(c));
      void'(pdsch_job(p[s], 1));
      set_coreset(p[s].job, 0, env.rng.range(0, 20), env.rng.range(6, 30), (s % 2) ? 14'h0003 : 14'h0001,
                  env.rng.range(0, 3), env.rng.range(0, 1));
      if (p[s].job.coreset[0].rb0 + p[s].job.coreset[0].nrb > 51)
        p[s].job.coreset[0].nrb = 51 - p[s].job.coreset[0].rb0;
      if (s % 3 == 0) set_coreset(p[s].job, 1, 40, 11, 14'h0006, 1, 0);
      p[s].ch.snr_db = 20.0 + env.rng.range(0, 10);
    end
    env.data_sink.set_backpressure(60, 8);
    env.ctrl_sink.set_backpressure(50, 16);
    env.drv.jitter = 1;
    env.bring_up(c);
    start_board();
    env.drain();
    for (int s = 1; s <= 6; s++) expect_code(p[s], ST_DONE);
    rfl_log::info($sformatf("control stream: %0d beats, %0d cycles stalled by TREADY",
                            env.ctrl_sink.beats, env.ctrl_sink.stall_cycles));
    board.final_check();
    env.finish();
  endtask
endclass

// Soft and hardware reset with a PDCCH packet open and TREADY low
class rfl_test_pdcch_reset extends rfl_test_pdcch_base;
  bit hardware;

  function new(rfl_env env, string name, bit hardware);
    super.new(env, name);
    this.hardware = hardware;
  endfunction

  // Wait for a PDCCH packet with some beats sent, then hold TREADY low
  task hold_in_packet(output rfl_cs_packet open, output bit [63:0] held);
    open = null;
    for (int i = 0; i < 20000; i++) begin
      if (env.ctrl_sink.open != null && env.ctrl_sink.open.kind < CS_KIND_PBCH &&
          env.ctrl_sink.open.beats.size() >= 40)
        break;
      rfl_clock::cycles(4);
    end
    env.ctrl_sink.hold_low = 1;
    rfl_clock::cycles(4);
    rfl_clock::to_sample();
    while (env.ctrl_vif.tvalid !== 1'b1) rfl_clock::cycles(1);
    open = env.ctrl_sink.open;
    held = env.ctrl_vif.tdata;
    if (open == null) rfl_log::error("no PDCCH packet open for the reset");
    else rfl_log::info($sformatf("control stream held in %s after %0d beats", open.name(),
                                 open.beats.size()));
  endtask

  virtual task run();
    rfl_carrier c = carrier(1, 24, 3);
    rfl_slot_plan p[$];
    rfl_cs_packet open;
    bit [63:0] held;
    int beats_before, polls;
    env.watchdog.limit = 64'd16 * 64'(c.slot_len()) * 15;
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= 8; s++) begin
      p.push_back(env.add_plan(c));
      if (s == 2) void'(pdsch_job(p[s]));
      else void'(pdcch_only_job(p[s]));
      set_coreset(p[s].job, 0, 0, 24, 14'h0007, 1, 0);
      if (s == 2) set_coreset(p[s].job, 1, 0, 24, 14'h0002, 0, 1);
    end
    env.unplan_jobs(3, 5);
    env.data_sink.set_backpressure(70, 4);
    env.bring_up(c);
    start_board();
    env.wait_slot(2, 0.0);
    hold_in_packet(open, held);
    beats_before = (open != null) ? open.beats.size() : 0;

    if (!hardware) begin
      bit [31:0] value;
      env.pause_driver();
      env.dc_shift = 4;
      env.write_ing_ctrl();
      env.soft_reset_start();
      env.wait_cycles(300);
      env.apb.read(REG_CTRL, value);
      if (!value[CTRL_SOFT_RESET]) rfl_log::error("soft reset ended while a control beat was presented");
      if (env.ctrl_vif.tvalid !== 1'b1 || env.ctrl_vif.tdata !== held)
        rfl_log::error("presented control beat withdrawn or changed during the soft reset");

      // The held beat, one abort beat, then a CTRL read and a pair in the first cycle
      env.ctrl_sink.hold_low = 0;
      env.soft_reset_poll_with_pairs(64'h0000_0000_8000_7FFF, polls);
      rfl_log::info($sformatf("soft reset ended after %0d polls", polls));
      if (open != null) begin
        if (open.beats.size() != beats_before + 2 || !open.closed || !open.aborted)
          rfl_log::error($sformatf("%s: %0d beats after the release, closed %0d, aborted %0d; expected the held beat and one abort beat",
                                   open.name(), open.beats.size() - beats_before, open.closed,
                                   open.aborted));
        else if (open.beats[beats_before].tdata != held)
          rfl_log::error("the first beat after the release is not the held one");
        else if (open.beats[$].tuser[10:9] != open.kind[1:0] || open.beats[$].tag() != open.tag)
          rfl_log::error("abort beat without the packet's kind and tag");
      end
      if (!env.ctrl_sink.idle()) rfl_log::error("control packet open after the soft reset");

      // One pair with DC_SHIFT 4 leaves DC_EST0 at about (2047, -2048)
      env.wait_cycles(16);
      env.apb.read(REG_DC_EST0, value);
      if ($signed(value[15:0]) < 2046 || $signed(value[15:0]) > 2048)
        rfl_log::error($sformatf("DC_EST0 0x%08h: the pair in the first cycle after the soft reset was not taken alone",
                                 value));
      else rfl_log::info("pair in the first cycle after the soft reset was taken");
      env.apb.read_check(REG_INPUT_DROPS, 32'h0, '1, "INPUT_DROPS after the soft reset");
      env.dc_shift = 10;
      env.write_ing_ctrl();
      env.drv.paused = 0;
    end else begin
      bit [31:0] rdata;
      env.fw.active = 0;
      env.apb.lock.get();
      env.pause_driver();
      rfl_clock::to_fall();
      env.sys.rst_n = 1'b0;
      env.forget_jobs(1);
      rfl_log::info("hardware reset with the control stream held");
      rfl_clock::to_sample();
      if (env.ctrl_vif.tvalid !== 1'b0 || env.data_vif.tvalid !== 1'b0 || env.apb_vif.pready !== 1'b0)
        rfl_log::error("outputs active in the first edge of the hardware reset");
      rfl_clock::cycles(8);
      rfl_clock::to_fall();
      env.sys.rst_n = 1'b1;
      env.ctrl_sink.hold_low = 0;
      rfl_clock::to_sample();
      rfl_clock::to_sample();

      // First cycle after the second edge: an APB read of ID
      rfl_clock::to_fall();
      env.apb.vif.psel = 1'b1;
      env.apb.vif.penable = 1'b0;
      env.apb.vif.pwrite = 1'b0;
      env.apb.vif.paddr = REG_ID;
      rfl_clock::to_fall();
      env.apb.vif.penable = 1'b1;
      rfl_clock::to_sample();
      rdata = env.apb.vif.prdata;
      if (env.apb.vif.pready !== 1'b1 || rdata != RFL_ID_VALUE || env.apb.vif.pslverr)
        rfl_log::error($sformatf("first APB read after the reset: ID 0x%08h, pready %0d", rdata,
                                 env.apb.vif.pready));
      else rfl_log::info("APB read in the first cycle after the reset completed");
      rfl_clock::to_fall();
      env.apb.idle();
      env.apb.lock.put();
      env.drv.sample_time = 0;
      if (env.ctrl_vif.tvalid !== 1'b0) rfl_log::error("control TVALID high after the reset");
      env.configure(c);
      env.drv.paused = 0;
      env.fw.active = 1;
    end

    // Start again and receive the later jobs
    env.new_epoch();
    env.start_grid(5);
    env.drain();
    for (int s = 6; s <= 8; s++) expect_code(p[s], ST_DONE);
    board.final_check();
    env.finish();
  endtask
endclass

// Invalid CORESET rectangles with the PDCCH flag are refused; without it they are not checked
class rfl_test_pdcch_invalid extends rfl_test_pdcch_base;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  // Push a descriptor that must be refused, outside the slot plans
  task push_refused(rfl_slot_plan p, string what);
    bit [31:0] value;
    rfl_log::info($sformatf("JOB_PUSH with %s", what));
    env.apb.write(REG_EVENTS, 32'(1 << EV_INVALID_DESC));
    env.push_job(p, 1);
    env.apb.read(REG_EVENTS, value);
    if (!value[EV_INVALID_DESC]) rfl_log::error($sformatf("INVALID_DESC not set after %s", what));
    env.apb.read(REG_STATE, value);
    if (value[4:2] != 3'(env.fifo_model.size()))
      rfl_log::error($sformatf("job FIFO level %0d after a refused push, expected %0d", value[4:2],
                               env.fifo_model.size()));
  endtask

  virtual task run();
    rfl_carrier c = carrier(1, 40, 6);
    rfl_slot_plan p[$];
    rfl_slot_plan probe;
    rfl_job bad;
    env.watchdog.limit = 64'd12 * 64'(c.slot_len()) * 15;
    env.allowed_events[EV_INVALID_DESC] = 1;
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= 5; s++) p.push_back(env.add_plan(c));

    // Valid: CORESET up to the last RB, and invalid rectangles with the flag clear
    void'(pdcch_only_job(p[3]));
    set_coreset(p[3].job, 0, 34, 6, 14'h0003, 3, 0);
    p[3].job.coreset[1].rb0 = 38;
    p[3].job.coreset[1].nrb = 9;
    p[3].job.coreset[1].sym = 14'h0000;
    void'(pdsch_job(p[4]));
    set_coreset(p[4].job, 1, 0, 40, 14'h0001, 2, 1);
    p[4].job.coreset[0].rb0 = 20;
    p[4].job.coreset[0].nrb = 0;
    p[4].job.coreset[0].sym = 14'h0002;
    env.bring_up(c);
    start_board();

    // Refused: NRB 0, empty mask, beyond the carrier, in either CORESET
    env.wait_slot(1, 0.3);
    probe = env.plans[5];
    probe.job = pdcch_only_job(probe);
    probe.push = 0;
    bad = probe.job;
    set_coreset(bad, 0, 10, 0, 14'h0003);
    push_refused(probe, "CORESET 0 of NRB 0");
    set_coreset(bad, 0, 10, 4, 14'h0000);
    push_refused(probe, "CORESET 0 with an empty symbol mask");
    set_coreset(bad, 0, 35, 6, 14'h0001);
    push_refused(probe, "CORESET 0 one RB beyond the carrier");
    bad.pdcch[0] = 0;
    set_coreset(bad, 1, 0, 41, 14'h0001);
    push_refused(probe, "CORESET 1 of 41 RB on 40");
    set_coreset(bad, 1, 39, 2, 14'h0004);
    push_refused(probe, "CORESET 1 from the last RB over the edge");
    bad.coreset[1].rb0 = 127;
    bad.coreset[1].nrb = 127;
    push_refused(probe, "CORESET 1 with RB0 and NRB at their largest");
    env.drain();
    expect_code(p[3], ST_DONE);
    expect_code(p[4], ST_DONE);
    board.final_check();
    env.finish();
  endtask
endclass

// Numerology change at a subframe boundary under load, the last symbol before
// it and the first two after it needed, optionally with the data stream held
class rfl_test_pdcch_numerology extends rfl_test_pdcch_base;
  int from_mu;
  bit hold;

  function new(rfl_env env, string name, int from_mu, bit hold);
    super.new(env, name);
    this.from_mu = from_mu;
    this.hold = hold;
  endfunction

  // A PDSCH on every RB and symbol, DMRS at 2 and optionally 7. A DMRS at 11
  // would keep symbols 9 to 12 waiting in the RE buffer, and a hold across
  // the change would then drop symbol 13 even without a change.
  function void full_job(rfl_slot_plan p, bit second_dmrs);
    void'(pdsch_job(p));
    p.job.alloc = '0;
    for (int r = 0; r < p.c.nrb; r++) p.job.alloc[r] = 1;
    p.job.pdsch_sym = 14'h3FFF;
    p.job.dmrs_sym = second_dmrs ? 14'h0084 : 14'h0004;
    p.job.prg = 2;
    p.job.wset_right = (p.job.dmrs_type == 1) ? RFL_WSET_T1_RIGHT : RFL_WSET_T2_RIGHT;
    p.job.rm[0].nrb = 0;
    p.job.rm[1].nrb = 0;
  endfunction

  virtual task run();
    rfl_carrier c_old = carrier(from_mu, 51, 4);
    rfl_carrier c_new = carrier(1 - from_mu, 51, 4);
    rfl_slot_plan p[$];
    bit [31:0] value;
    env.watchdog.limit = 64'd3 * 64'(c_old.slot_len()) * 15 + 64'd6 * 64'(c_new.slot_len()) * 15;
    for (int s = 0; s <= 4; s++) p.push_back(env.add_plan((s <= 1) ? c_old : c_new));
    full_job(p[1], 1);
    set_coreset(p[1].job, 0, 10, 20, 14'h0003, 1, 0);
    full_job(p[2], 0);
    set_coreset(p[2].job, 0, 0, 30, 14'h0003, 3, 0);
    set_coreset(p[2].job, 1, 31, 20, 14'h0001, 0, 1);
    void'(pdcch_only_job(p[3]));
    set_coreset(p[3].job, 1, 5, 40, 14'h0006, 2, 0);
    full_job(p[4], 1);
    foreach (p[s]) if (p[s].job != null) p[s].job.qm = 4;
    env.bring_up(c_old);
    start_board();

    // Commit in the last slot of the old numerology, an odd slot at 30 kHz
    env.wait_slot(1, 0.2);
    rfl_log::info($sformatf("COMMIT of %0d kHz at the subframe boundary after slot 1",
                            c_new.mu ? 30 : 15));
    env.apb.write(REG_CARRIER, c_new.carrier_word());
    env.apb.write(REG_CTRL, 32'h2);
    env.apb.read(REG_STATE, value);
    if (!value[10]) rfl_log::error("STATE.CARRIER_PEND low after COMMIT");

    // Hold the data stream from symbol 12 before the change to symbol 1 after it
    if (hold) begin
      env.wait_sym(1, 12);
      rfl_log::info("data TREADY held low from symbol 12");
      env.data_sink.hold_low = 1;
      env.wait_sym(2, 1, 0.9);
      env.data_sink.hold_low = 0;
      rfl_log::info("data TREADY released at the end of symbol 1 after the change");
    end
    env.wait_slot(2, 0.5);
    env.apb.read_check(REG_CARRIER_ACT, c_new.carrier_word(), '1, "CARRIER_ACT after the change");
    env.apb.read(REG_POSITION, value);
    if (value[4:0] != p[2].slot || value[25:16] != p[2].frame)
      rfl_log::error($sformatf("POSITION 0x%08h, expected frame %0d slot %0d", value, p[2].frame,
                               p[2].slot));
    env.drain();
    for (int s = 1; s <= 4; s++) expect_code(p[s], ST_DONE);
    board.final_check();
    env.finish();
  endtask
endclass

// Control TREADY, and with both set also data TREADY, held from inside a
// PDCCH packet until the RE buffer overruns. With the control stream alone
// the held job's PDSCH symbols pass through the one slot left, so the next
// job is the one to lose a symbol.
class rfl_test_pdcch_overrun extends rfl_test_pdcch_base;
  bit both;

  function new(rfl_env env, string name, bit both);
    super.new(env, name);
    this.both = both;
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 24, 1);
    rfl_slot_plan p[$];
    rfl_cs_packet open;
    int aborted;
    env.watchdog.limit = 64'd12 * 64'(c.slot_len()) * 15;
    env.allowed_events[EV_REBUF_OVERRUN] = 1;
    p.push_back(env.add_plan(c));
    for (int s = 1; s <= 6; s++) begin
      p.push_back(env.add_plan(c));
      void'(pdsch_job(p[s]));
      p[s].job.pdsch_sym = 14'h3FFF;
      p[s].job.dmrs_sym = 14'h0008;
      set_coreset(p[s].job, 0, 0, 24, 14'h0007, 1, 0);
      if (s <= 3) p[s].allow_abort = 1;
    end
    env.bring_up(c);
    start_board();

    // Hold inside the first PDCCH packet of slot 1 until the middle of slot 2
    env.wait_slot(1, 0.0);
    for (int i = 0; i < 20000; i++) begin
      if (env.ctrl_sink.open != null && env.ctrl_sink.open.kind < CS_KIND_PBCH &&
          env.ctrl_sink.open.beats.size() >= 40)
        break;
      rfl_clock::cycles(4);
    end
    open = env.ctrl_sink.open;
    env.ctrl_sink.hold_low = 1;
    env.data_sink.hold_low = both;
    if (open == null) rfl_log::error("no PDCCH packet open for the hold");
    else rfl_log::info($sformatf("%s held low in %s", both ? "both TREADYs" : "control TREADY",
                                 open.name()));
    env.wait_slot(2, 0.5);
    env.ctrl_sink.hold_low = 0;
    env.data_sink.hold_low = 0;
    rfl_log::info("TREADY released");
    env.drain();
    expect_event(EV_REBUF_OVERRUN);
    aborted = count_code(ST_ABORTED);
    if (aborted == 0) rfl_log::error("no job ended ABORTED after the control stream held the RE buffer");
    if (both && open != null && !(open.aborted && open.closed))
      rfl_log::error($sformatf("%s not closed by an abort beat", open.name()));
    for (int s = 4; s <= 6; s++) expect_code(p[s], ST_DONE);
    board.final_check();
    env.finish();
  endtask
endclass

// Two overlapping CORESETs across the carrier's centre at a low level, with
// NCO_FREQ 0 and a DC offset whose estimate keeps a fraction. The level is
// the amplitude of one RE in ingress units (RE_UNITS), and DC_FREEZE holds
// the DC estimate at zero.
class rfl_test_pdcch_overlap extends rfl_test_pdcch_base;
  function new(rfl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rfl_carrier c = carrier(1, 51, 5);
    rfl_slot_plan p[$];
    real re_units = 420.0, snr_db = 30.0, level_dbfs;
    real dc[2][2];
    int slots = 4;
    void'($value$plusargs("RE_UNITS=%f", re_units));
    void'($value$plusargs("SLOTS=%d", slots));
    env.dc_freeze = $test$plusargs("DC_FREEZE");
    env.watchdog.limit = 64'(slots + 8) * 64'(c.slot_len()) * 15;

    // Level for that RE amplitude, as the transceiver scales it
    level_dbfs = 20.0 * $log10(re_units * $sqrt(real'(12 * c.nrb) / real'(c.fft_size()) +
                                                 $pow(10.0, -snr_db / 10.0)) / 32768.0);
    foreach (dc[a, k]) dc[a][k] = real'(env.rng.range(-300, 300)) + env.rng.uniform();
    rfl_log::info($sformatf("RE amplitude %.0f ingress units (%.1f dBFS), DC (%.3f, %.3f) and (%.3f, %.3f), DC_FREEZE %0d",
                            re_units, level_dbfs, dc[0][0], dc[0][1], dc[1][0], dc[1][1],
                            env.dc_freeze));

    for (int s = 0; s <= slots; s++) begin
      int rb0, nrb0, rb1, nrb1;
      p.push_back(env.add_plan(c));
      p[s].ch.level_dbfs = level_dbfs;
      p[s].ch.snr_db = snr_db;
      p[s].ch.dc = dc;
      if (s == 0) continue;

      // CORESET 0 over RB 25, which holds the centre, and CORESET 1 across part of it
      void'(pdcch_only_job(p[s]));
      rb0 = env.rng.range(14, 24);
      nrb0 = env.rng.range(27 - rb0, 40 - rb0);
      rb1 = rb0 + env.rng.range(-6, nrb0 - 2);
      if (rb1 < 0) rb1 = 0;
      nrb1 = env.rng.range(6, 18);
      if (rb1 + nrb1 > c.nrb) nrb1 = c.nrb - rb1;
      set_coreset(p[s].job, 0, rb0, nrb0, 14'h0003, env.rng.range(0, 3), env.rng.range(0, 1));
      set_coreset(p[s].job, 1, rb1, nrb1, 14'h0006, env.rng.range(0, 3), env.rng.range(0, 1));
      rfl_log::info($sformatf("slot %0d: CORESET 0 RBs %0d to %0d in symbols 0 and 1, CORESET 1 RBs %0d to %0d in symbols 1 and 2",
                              s, rb0, rb0 + nrb0 - 1, rb1, rb1 + nrb1 - 1));
    end
    env.bring_up(c);
    start_board();
    env.drain();
    for (int s = 1; s <= slots; s++) expect_code(p[s], ST_DONE);
    board.final_check();
    env.finish();
  endtask
endclass
