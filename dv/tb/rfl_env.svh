// Top-level environment

class rfl_action;
  longint at_gen;
  int kind;
  rfl_slot_plan plan;
endclass

localparam int ACT_PUSH = 0;
localparam int ACT_ATTACH = 1;

class rfl_env extends rfl_gain_listener;
  virtual rfl_sys_if sys;
  virtual rfl_apb_if apb_vif;
  virtual rfl_in_if in_vif;
  virtual rfl_axis_if data_vif;
  virtual rfl_axis_if ctrl_vif;

  int unsigned seed;
  rfl_rng rng;
  rfl_apb_driver apb;
  rfl_sample_driver drv;
  rfl_axis_sink data_sink;
  rfl_cs_checker ctrl_sink;
  rfl_watchdog watchdog;
  rfl_scoreboard sb;
  rfl_firmware fw;
  rfl_transceiver tx;
  rfl_wiener wiener;
  rfl_job_gen job_gen;

  // Register settings the reference receiver follows
  int dc_shift = 10;
  bit dc_freeze = 0;
  int gain = 4;
  int pwr_log2 = 12;
  bit [31:0] nco_freq = 0;
  int pending_gain = -1;

  // Offset the ideal receiver removes on top of NCO_FREQ, where tracking
  // pulls the block onto the stimulus offset
  bit [31:0] ideal_nco_offset = 0;

  // Saturate the ideal receiver's input at the block's NCO phase, which the
  // test gives it symbol by symbol
  bit clip_at_block = 0;

  // Set once the frequency loop may have moved the block's NCO. The ideal
  // receiver then leaves the ingress output unrounded, and stays so until
  // the end of the test because the loop's frequency outlives FREQ_EN.
  bit nco_loop = 0;

  // Slot plans and what has been generated of them
  rfl_slot_plan plans[$];
  int gen_seq = 0;
  int lookahead = 2;
  rfl_action actions[$];
  int next_tag = 1;
  int planned = 0;

  // Grid and epoch of the reference receiver, and the samples by which the
  // grid starts after the planned slot's first pair
  int grid_offset = 0;
  int epoch = 0;
  bit grid_on = 0;
  int grid_seq0 = -1;
  longint epoch_gen0 = 0;
  int slip_taken[int][14];
  rfl_carrier c_active;
  rfl_carrier c_programmed;
  int boundary_seq = 0;
  longint unsigned boundary_cycle[int];

  // Job FIFO and context model
  rfl_tb_job fifo_model[$];
  rfl_tb_job contexts[$];
  bit allow_abort = 0;
  longint unsigned ambiguity = 2000;
  bit [EV_COUNT-1:0] allowed_events;

  function new(virtual rfl_sys_if sys, virtual rfl_apb_if apb_vif, virtual rfl_in_if in_vif,
               virtual rfl_axis_if data_vif, virtual rfl_axis_if ctrl_vif, int unsigned seed);
    this.sys = sys;
    this.apb_vif = apb_vif;
    this.in_vif = in_vif;
    this.data_vif = data_vif;
    this.ctrl_vif = ctrl_vif;
    this.seed = seed;
    rng = new(seed ^ 32'h7E57BE4C);
    apb = new(apb_vif);
    tx = new(seed);
    drv = new(in_vif, sys, tx, seed + 11);
    data_sink = new("data", data_vif, seed + 23);
    ctrl_sink = new(ctrl_vif, sys, seed + 29);
    watchdog = new(sys, 64'd20_000_000);
    sb = new();
    sb.tx = tx;
    data_sink.listener = sb;
    fw = new(apb, sys, sb, drv);
    fw.gain_sink = this;
    wiener = new();
    wiener.make_default();
    sb.wiener = wiener;
    job_gen = new(seed + 5);
    c_active = new();
    c_programmed = new();
    allowed_events = '0;
    allowed_events[EV_STATUS_POSTED] = 1;
    allowed_events[EV_POWER_READY] = 1;
    allowed_events[EV_GRID_STARTED] = 1;
  endfunction

  // Threads that run for the whole test
  task start();
    fork
      watchdog.run();
      drv.run();
      data_sink.run();
      ctrl_sink.run();
      fw.run();
      generator();
      action_runner();
      boundary_runner();
      check_runner();
    join_none
  endtask

  // Waits on the sample stream, polled every 16 cycles
  task wait_gen(longint g);
    while (drv.gen_next < g) begin
      longint n = (g - drv.gen_next) * 14;
      rfl_clock::cycles((n > 16) ? n : 16);
    end
  endtask

  task wait_cycles(int n);
    rfl_clock::cycles(n);
  endtask

  function longint slot_gen(int seq, real frac = 0.0);
    return plans[seq].gen_first + longint'(frac * plans[seq].c.slot_len());
  endfunction

  function longint sym_gen(int seq, int sym, real frac = 0.0);
    rfl_carrier c = plans[seq].c;
    return plans[seq].gen_first + c.sym_start(sym) +
        longint'(frac * (c.cp_len(sym) + c.fft_size()));
  endfunction

  task wait_slot(int seq, real frac = 0.0);
    while (plans.size() <= seq || !plans[seq].generated) rfl_clock::cycles(1024);
    wait_gen(slot_gen(seq, frac));
  endtask

  task wait_sym(int seq, int sym, real frac = 0.0);
    while (plans.size() <= seq || !plans[seq].generated) rfl_clock::cycles(1024);
    wait_gen(sym_gen(seq, sym, frac));
  endtask

  // Sample time of a pair not yet presented
  function longint sample_time_of(longint g);
    return drv.sample_time + (g - drv.gen_next);
  endfunction

  // Plans

  function rfl_slot_plan add_plan(rfl_carrier c, rfl_job job = null, rfl_chan_cfg ch = null);
    rfl_slot_plan p = new();
    rfl_slot_plan last;
    p.seq = plans.size();
    p.c = c.copy();
    if (p.seq == 0) begin
      p.frame = 0;
      p.slot = 0;
    end else begin
      last = plans[$];
      next_position(last, p.c, p.frame, p.slot);
    end
    p.ch = (ch == null) ? default_channel() : ch;
    p.job = job;
    if (job != null) begin
      job.frame = p.frame;
      job.slot = p.slot;
    end
    p.push_seq = (p.seq >= 2) ? p.seq - 2 : 0;
    plans.push_back(p);
    return p;
  endfunction

  // Frame and slot after a slot, with the numerology rule at a change
  function void next_position(rfl_slot_plan last, rfl_carrier c, output int frame,
                              output int slot);
    int spf = last.c.slots_per_frame();
    frame = last.frame;
    slot = last.slot + 1;
    if (slot == spf) begin
      slot = 0;
      frame = (frame + 1) % 1024;
    end
    if (c.mu != last.c.mu) slot = (slot >> last.c.mu) << c.mu;
  endfunction

  function rfl_chan_cfg default_channel();
    rfl_chan_cfg ch = new();
    ch.snr_db = 30.0;
    ch.ntaps = 4;
    ch.max_delay_samples = 8.0;
    ch.level_dbfs = -24.0;
    ch.seed = rng.next32();
    return ch;
  endfunction

  function bit [7:0] take_tag();
    bit [7:0] tag = next_tag[7:0];
    next_tag++;
    if (next_tag > 255) next_tag = 1;
    return tag;
  endfunction

  // A random job for a planned slot
  function rfl_job random_job(rfl_slot_plan p);
    rfl_job job = job_gen.random_job(p.c, p.frame, p.slot, take_tag());
    p.job = job;
    return job;
  endfunction

  // Generation of the sample stream ahead of the driver
  task generator();
    forever begin
      if (plans.size() == 0) begin
        rfl_clock::cycles(1024);
        continue;
      end
      if (gen_seq >= plans.size()) void'(add_plan(plans[$].c));
      if (gen_seq < lookahead + 1 || drv.gen_next >= plans[gen_seq - lookahead].gen_first) begin
        generate_slot(plans[gen_seq]);
        gen_seq++;
      end else rfl_clock::cycles(1024);
    end
  endtask

  function void generate_slot(rfl_slot_plan p);
    rfl_job tx_job = p.job;
    p.gen_first = tx.sample_count;
    tx.gen_slot(p.c, p.frame, p.slot, tx_job, p.ch);
    p.generated = 1;
    p.scale = tx.last_scale;

    // Queue the pushes and attaches that fall in this slot
    foreach (plans[i]) begin
      rfl_slot_plan q = plans[i];
      if (q.job != null && q.push && !q.push_at_setup && q.push_seq == p.seq)
        add_action(slot_gen(p.seq, q.push_frac), ACT_PUSH, q);
    end
    if (p.job != null && p.job.pending && p.attach_mode == ATTACH_AT) begin
      longint at;
      if (p.attach_before_end >= 0) at = sym_gen(p.seq, 5) - p.attach_before_end;
      else at = sym_gen(p.seq, p.attach_sym, p.attach_frac);
      add_action(at, ACT_ATTACH, p);
    end
  endfunction

  function void add_action(longint at_gen, int kind, rfl_slot_plan plan);
    rfl_action a = new();
    int i = 0;
    a.at_gen = at_gen;
    a.kind = kind;
    a.plan = plan;
    while (i < actions.size() && actions[i].at_gen <= at_gen) i++;
    actions.insert(i, a);
  endfunction

  task action_runner();
    rfl_action a;
    forever begin
      if (actions.size() == 0) begin
        rfl_clock::cycles(256);
        continue;
      end
      if (drv.gen_next < actions[0].at_gen) begin
        wait_gen(actions[0].at_gen);
        continue;
      end
      a = actions.pop_front();
      case (a.kind)
        ACT_PUSH: if (a.plan.push) push_job(a.plan);
        ACT_ATTACH: attach_job(a.plan, a.plan.job);
        default: ;
      endcase
    end
  endtask

  // Stage a descriptor and push it, the outcome predicted from the FIFO model
  task push_job(rfl_slot_plan p, bit expect_refusal = 0);
    rfl_tb_job j = new();
    bit err, want_err;
    j.plan = p;
    j.job = p.job;
    j.c = p.c.copy();
    j.rx_job = p.job.copy();
    j.rx_job.pending = 0;
    foreach (j.allowed[i]) j.allowed[i] = 0;
    // A pending job leaves its PDSCH part out, so stage an empty allocation
    for (int addr = 'h100; addr <= 'h144; addr += 4) begin
      if (addr == 'h11C) continue;
      if (p.job.pending && addr >= 'h120 && addr <= 'h12C) apb.write(addr[11:0], 32'h0);
      else apb.write(addr[11:0], p.job.reg_word(addr));
    end
    want_err = !p.job.valid(c_active) || fifo_model.size() >= 4 || expect_refusal;
    apb.try_write(REG_JOB_PUSH, 32'h1, err);
    if (err !== want_err)
      rfl_log::error($sformatf("JOB_PUSH of %s: PSLVERR %0d, expected %0d (FIFO model %0d deep)",
                               j.name(), err, want_err, fifo_model.size()));
    if (err) begin
      rfl_log::info($sformatf("push of %s refused", j.name()));
      return;
    end
    j.epoch = epoch;
`ifdef RFL_COVERAGE
    rfl_coverage::get().sample_job(p.job, p.c);
`endif
    sb.add_job(j);
    fifo_model.push_back(j);
    rfl_log::info($sformatf("pushed %s: %0d PDSCH beats", j.name(), expected_beats(j)));
  endtask

  function int expected_beats(rfl_tb_job j);
    rfl_re_exp order[$];
    rfl_model_io::enumerate(p_carrier(j), j.rx_job, order);
    return order.size();
  endfunction

  function rfl_carrier p_carrier(rfl_tb_job j);
    return j.plan.c;
  endfunction

  // Attach the PDSCH part of a pending job
  task attach_job(rfl_slot_plan p, rfl_job part, int expect_err = -1);
    rfl_tb_job j;
    bit err;
    longint deadline = sym_gen(p.seq, 5);
    longint margin = 40;
    for (int addr = 'h160; addr <= 'h184; addr += 4) apb.write(addr[11:0], part.reg_word(addr));
    apb.try_write(REG_ATTACH, {24'h0, p.job.tag}, err);
    if (!sb.jobs.exists(int'(p.job.tag))) begin
      if (!err) rfl_log::error($sformatf("ATTACH of unknown tag %0d accepted", p.job.tag));
      return;
    end
    j = sb.jobs[int'(p.job.tag)];
    if (expect_err < 0) begin
      if (!part.pdsch_valid(j.c == null ? c_active : j.c) || j.state != JOB_STARTED ||
          drv.gen_next > deadline + margin)
        expect_err = 1;
      else if (drv.gen_next < deadline - margin) expect_err = 0;
    end
    rfl_log::info($sformatf("ATTACH %s at pair %0d of symbol 4's end: PSLVERR %0d",
                            j.name(), drv.gen_next - deadline, err));
    if (expect_err >= 0 && err !== expect_err[0])
      rfl_log::error($sformatf("ATTACH of %s %0d pairs from the deadline: PSLVERR %0d, expected %0d",
                               j.name(), drv.gen_next - deadline, err, expect_err));
    if (!err) begin
      j.attached = 1;
      j.rx_job = part.copy();
      j.rx_job.tag = p.job.tag;
      j.rx_job.frame = p.job.frame;
      j.rx_job.slot = p.job.slot;
      j.rx_job.pending = 0;
      j.rx_job.pdsch = 1;
      j.allow_only(ST_DONE);
      if (allow_abort || p.allow_abort) j.allowed[ST_ABORTED] = 1;
    end else begin
      j.attach_refused = 1;
    end
  endtask

  // Slot boundaries in the testbench's view of the grid

  function longint slot_ref(int seq);
    longint r = plans[grid_seq0].gen_first - epoch_gen0;
    for (int s = grid_seq0; s < seq; s++) r += plans[s].c.slot_len() + slip_taken[s][13];
    return r;
  endfunction

  function void slot_shift(int seq, output int shift[14]);
    foreach (shift[l]) shift[l] = slip_taken.exists(seq) ? slip_taken[seq][l] : 0;
  endfunction

  // Record a slip taken at the start of symbol sym of slot seq
  function void note_slip(int seq, int sym, int dir);
    if (!slip_taken.exists(seq)) foreach (slip_taken[seq][l]) slip_taken[seq][l] = 0;
    for (int l = sym; l < 14; l++) slip_taken[seq][l] += dir;
  endfunction

  function bit target_earlier(rfl_job job, rfl_slot_plan now);
    int s = now.c.slots_per_frame();
    int diff = ((now.frame * s + now.slot) - (job.frame * s + job.slot)) % (1024 * s);
    if (diff < 0) diff += 1024 * s;
    return diff >= 1 && diff <= 512 * s - 1;
  endfunction

  task boundary_runner();
    forever begin
      while (boundary_seq >= plans.size() || !plans[boundary_seq].generated)
        rfl_clock::cycles(1024);
      wait_gen(plans[boundary_seq].gen_first);
      boundary_cycle[boundary_seq] = sys.cycle;
      if (pending_gain >= 0) begin
        wait_gen(plans[boundary_seq].gen_first + 8);
        apply_gain(pending_gain);
        pending_gain = -1;
      end
      wait_gen(plans[boundary_seq].gen_first + 150);
      if (grid_on && boundary_seq > grid_seq0) model_boundary(boundary_seq);
      boundary_seq++;
    end
  endtask

  // Context state at a boundary: 0 busy, 1 free, 2 undecided
  function int context_free(rfl_tb_job j, int seq);
    longint unsigned t = boundary_cycle[seq];
    longint unsigned t_end;
    if (j.job.pdcch[0] || j.job.pdcch[1]) begin
      if (!j.status_seen) return 0;
      t_end = j.status_cycle;
    end else if (!j.rx_job.pdsch || !j.job.pdsch) return 1;
    else if (j.packet_closed) t_end = j.end_cycle;
    else if (j.status_seen) t_end = j.status_cycle;
    else return 0;
    if (t_end + ambiguity < t) return 1;
    if (t_end > t + ambiguity) return 0;
    return 2;
  endfunction

  function void model_boundary(int seq);
    rfl_slot_plan p = plans[seq];
    int free_sure = 0, free_maybe = 0, state;
    rfl_tb_job j;

    // Carrier and window of this slot
    c_active = p.c.copy();

    // Release contexts
    for (int i = contexts.size() - 1; i >= 0; i--) begin
      if (contexts[i].status_seen && contexts[i].code == ST_NO_CONTEXT) begin
        contexts.delete(i);
        continue;
      end
      state = context_free(contexts[i], seq);
      if (state == 1) contexts.delete(i);
      else if (state == 2) free_maybe++;
    end
    free_sure = 2 - contexts.size();

    // Drop late heads
    while (fifo_model.size() > 0 && target_earlier(fifo_model[0].job, p)) begin
      j = fifo_model.pop_front();
      j.allow_only(ST_LATE);
      j.decided = 1;
      if (j.status_seen) sb.judge_status(j);
      rfl_log::info($sformatf("boundary frame %0d slot %0d: %s late", p.frame, p.slot, j.name()));
    end

    // Start the head whose target is this slot
    if (fifo_model.size() == 0) return;
    j = fifo_model[0];
    if (j.job.frame != p.frame || j.job.slot != p.slot) return;
    void'(fifo_model.pop_front());
    foreach (j.allowed[i]) j.allowed[i] = 0;
    if (free_sure > 0 || free_maybe > 0) begin
      if (!j.job.pdsch) j.allowed[ST_DONE] = 1;
      else if (j.job.pending && p.attach_mode != ATTACH_AT) j.allowed[ST_ATTACH_MISSED] = 1;
      else if (j.job.pending) begin
        j.allowed[ST_ATTACH_MISSED] = 1;
        j.allowed[ST_DONE] = 1;
      end else j.allowed[ST_DONE] = 1;
      if ((allow_abort || p.allow_abort) && j.job.pdsch) j.allowed[ST_ABORTED] = 1;
      j.state = JOB_STARTED;
      j.c = p.c.copy();
      j.first_ref = slot_ref(seq);
      j.epoch = epoch;
      contexts.push_back(j);
    end
    if (free_sure == 0) j.allowed[ST_NO_CONTEXT] = 1;
    if (p.force_code >= 0) j.allow_only(p.force_code);
    j.decided = 1;
    if (j.status_seen) sb.judge_status(j);
    rfl_log::info($sformatf("boundary frame %0d slot %0d: %s starts, expected %s", p.frame, p.slot,
                            j.name(), j.allowed_names()));
  endfunction

  // Gain changes from the AGC model take effect at the next slot start
  virtual task request_gain(int gain);
    pending_gain = gain;
  endtask

  task apply_gain(int new_gain);
    gain = new_gain;
    write_ing_ctrl();
  endtask

  task write_ing_ctrl();
    bit [31:0] word = 0;
    word[3:0] = dc_shift[3:0];
    word[4] = dc_freeze;
    word[10:8] = gain[2:0];
    word[20:16] = pwr_log2[4:0];
    apb.write(REG_ING_CTRL, word);
    follow_ingress();
    fw.agc_gain = gain;
    fw.pwr_log2 = pwr_log2;
  endtask

  task write_nco(bit [31:0] freq);
    nco_freq = freq;
    apb.write(REG_NCO_FREQ, freq);
    follow_ingress();
  endtask

  // Give the ideal receiver the ingress settings, and let it round only
  // while it derotates at the block's phase
  function void follow_ingress();
    if (drv.ref_rx == null) return;
    drv.ref_rx.set_ingress(dc_shift, dc_freeze, gain, nco_freq + ideal_nco_offset);
    drv.ref_rx.round_output = !nco_loop && ideal_nco_offset == 0;
  endfunction

  // Scoreboard checks as slots complete
  task check_runner();
    forever begin
      rfl_clock::cycles(32768);
      sb.refs[epoch] = drv.ref_rx;
      sb.ref_pushed[epoch] = drv.ref_count;
      check_ready();
    end
  endtask

  function void check_ready();
    foreach (sb.by_push[i]) begin
      rfl_tb_job j = sb.by_push[i];
      int shift[14];
      if (!sb.ready_to_check(j)) continue;
      if (j.state != JOB_FLUSHED && j.first_ref >= 0) begin
        slot_shift(j.plan.seq, shift);
        sb.shift = shift;
      end
      sb.check_job(j);
    end
  endfunction

  // Reset and setup

  task hardware_reset(int cycles = 20);
    rfl_clock::to_fall();
    sys.rst_n = 1'b0;
    apb.idle();
    drv.idle();
    rfl_clock::cycles(cycles);
    sys.rst_n = 1'b1;
    rfl_clock::cycles(2);
    drv.sample_time = 0;
  endtask

  // Program the carrier, coefficients and ingress before the grid starts
  task configure(rfl_carrier c);
    bit [31:0] value;
    rfl_log::info($sformatf("configure: mu %0d, %0d RB, CRB0 %0d, window %0d", c.mu, c.nrb,
                            c.crb0, c.win));
    apb.write(REG_CARRIER, c.carrier_word());
    apb.write(REG_WINDOW, c.window_word());
    apb.write(REG_CARRIER_PHASE, c.carrier_phase);
    commit_now();
    apb.read_check(REG_CARRIER_ACT, c.carrier_word(), '1, "CARRIER_ACT");
    apb.read_check(REG_WINDOW_ACT, c.window_word(), '1, "WINDOW_ACT");
    apb.read_check(REG_CARRIER_PHASE_ACT, c.carrier_phase, '1, "CARRIER_PHASE_ACT");
    load_biases();
    c_active = c.copy();
    c_programmed = c.copy();
    load_coefficients();
    write_ing_ctrl();
    write_nco(nco_freq);
    apb.write(REG_IRQ_MASK, 32'(fw.irq_mask));
  endtask

  task commit_now();
    bit [31:0] value;
    apb.write(REG_CTRL, 32'h2);
    for (int i = 0; i < 100; i++) begin
      apb.read(REG_CTRL, value);
      if (!value[CTRL_COMMIT]) return;
    end
    rfl_log::error("CTRL.COMMIT still reads 1 with the grid stopped");
  endtask

  // Noise bias of each coefficient set, read back
  task load_biases();
    for (int set = 0; set < 8; set++) apb.write(REG_NBIAS0 + 12'(4 * set), 32'(wiener.nbias[set]));
    for (int set = 0; set < 8; set++)
      apb.read_check(REG_NBIAS0 + 12'(4 * set), 32'(wiener.nbias[set]), '1,
                     $sformatf("NBIAS%0d", set));
  endtask

  task load_coefficients();
    apb.write(REG_WCOEF_ADDR, 32'h0);
    for (int addr = 0; addr < 768; addr++) apb.write(REG_WCOEF_DATA, {20'h0, wiener.word(addr)});
  endtask

  // Start a new reference epoch from the next pair presented
  function void new_epoch();
    rfl_ref_rx r = new();
    r.set_ingress(dc_shift, dc_freeze, gain, nco_freq + ideal_nco_offset);
    r.round_output = !nco_loop && ideal_nco_offset == 0;
    r.clip_late = clip_at_block;
    r.block_base = nco_freq;
    epoch++;
    drv.ref_rx = r;
    drv.ref_count = 0;
    drv.to_ref = 1;
    epoch_gen0 = drv.gen_next;
    sb.refs[epoch] = r;
    sb.ref_pushed[epoch] = 0;
  endfunction

  // Start the grid at the first pair of a planned slot that is not yet presented
  task start_grid(int seq);
    longint t;
    while (!plans[seq].generated) rfl_clock::cycles(1024);
    t = sample_time_of(plans[seq].gen_first);
    if (drv.gen_next > plans[seq].gen_first) rfl_log::error("testbench: grid start in the past");
    apb.write(REG_GRID_TIME, 32'(t + grid_offset));
    apb.write(REG_GRID_POS, {6'h0, 10'(plans[seq].frame), 11'h0, 5'(plans[seq].slot)});
    apb.write(REG_CTRL, 32'h4);
    grid_on = 1;
    grid_seq0 = seq;
    rfl_log::info($sformatf("grid start at sample time %0d, frame %0d slot %0d", t,
                            plans[seq].frame, plans[seq].slot));
  endtask

  // Forget the queued and running jobs after a reset, and stop the grid model
  function void forget_jobs(bit hardware);
    sb.flush_open(hardware);
    fifo_model.delete();
    contexts.delete();
    grid_on = 0;
    drv.to_ref = 0;
  endfunction

  // Drop the jobs of planned slots from first to last
  function void unplan_jobs(int first, int last);
    for (int s = first; s <= last && s < plans.size(); s++) plans[s].push = 0;
  endfunction

  task soft_reset_start();
    rfl_log::info("soft reset");
    apb.write(REG_CTRL, 32'h1);
    forget_jobs(0);
  endtask

  // Poll CTRL until the soft reset ends; returns the reads that saw it running
  task soft_reset_wait(output int polls);
    bit [31:0] value;
    polls = 0;
    forever begin
      apb.read(REG_CTRL, value);
      if (!value[CTRL_SOFT_RESET]) break;
      polls++;
      if (polls > 100000) begin
        rfl_log::error("CTRL.SOFT_RESET never cleared");
        break;
      end
    end
    if (value[2:1] != 0) rfl_log::error($sformatf("CTRL reads 0x%08h after the soft reset", value));
  endtask

  // Poll CTRL back to back with a pair in the cycle of every read; the pair
  // presented with the first read of 0 is the first taken
  task soft_reset_poll_with_pairs(bit [63:0] pair, output int polls);
    bit [31:0] value;
    bit err;
    polls = 0;
    apb.lock.get();
    rfl_clock::to_fall();
    forever begin
      apb.vif.psel = 1'b1;
      apb.vif.penable = 1'b0;
      apb.vif.pwrite = 1'b0;
      apb.vif.paddr = REG_CTRL;
      in_vif.valid = 1'b0;
      rfl_clock::to_fall();
      apb.vif.penable = 1'b1;
      in_vif.valid = 1'b1;
      {in_vif.a1_q, in_vif.a1_i, in_vif.a0_q, in_vif.a0_i} = pair;
      drv.sample_time++;
      rfl_clock::to_sample();
      if (apb.vif.pready !== 1'b1) begin
        rfl_log::error("CTRL read with wait states during the soft reset");
        break;
      end
      value = apb.vif.prdata;
      rfl_clock::to_fall();
      in_vif.valid = 1'b0;
      if (!value[CTRL_SOFT_RESET]) break;
      polls++;
      if (polls > 100000) begin
        rfl_log::error("CTRL.SOFT_RESET never cleared");
        break;
      end
    end
    apb.vif.psel = 1'b0;
    apb.vif.penable = 1'b0;
    apb.lock.put();
  endtask

  // Stop the sample driver between pairs
  task pause_driver();
    drv.paused = 1;
    rfl_clock::cycles(20);
  endtask

  // Standard start: reset, setup, first slots, grid and traffic
  task bring_up(rfl_carrier c);
    apb.idle();
    drv.idle();
    planned = plans.size();
    start();
    hardware_reset();
    configure(c);
    while (gen_seq < lookahead + 1) rfl_clock::cycles(64);
    new_epoch();
    start_grid(0);
    drv.enabled = 1;
  endtask

  // Wait until every job has settled, then the final checks
  task drain(int max_slots = 8);
    int last = (planned > 0) ? planned : plans.size();
    bit done;
    wait_slot(last - 1, 0.99);
    for (int n = 0; n < 4 * max_slots; n++) begin
      wait_slot(last + n / 4, 0.25 * (n % 4));
      sb.refs[epoch] = drv.ref_rx;
      sb.ref_pushed[epoch] = drv.ref_count;
      check_ready();
      done = 1;
      foreach (sb.by_push[i]) begin
        rfl_tb_job j = sb.by_push[i];
        if (!j.checked && !(j.expect_none && j.beats.size() == 0 && !j.status_seen)) done = 0;
      end
      if (done) break;
    end
  endtask

  task finish();
    bit [31:0] value;
    fw.active = 0;
    if (sys.irq === 1'b1) fw.service();
    fw.drain_status();
    check_ready();
    sb.final_check();
    for (int i = 0; i < EV_COUNT; i++)
      if (fw.seen_events[i] && !allowed_events[i])
        rfl_log::error($sformatf("event %s raised, not expected in this test",
                                 rfl_event_name(i)));
    apb.read(REG_INPUT_DROPS, value);
    if (!allowed_events[EV_INPUT_OVERRUN] && value != 0)
      rfl_log::error($sformatf("INPUT_DROPS reads %0d", value));
    sb.report();
    rfl_log::info($sformatf("data stream: %0d beats, %0d cycles stalled by TREADY",
                            data_sink.beats, data_sink.stall_cycles));
    rfl_log::finish();
  endtask
endclass
