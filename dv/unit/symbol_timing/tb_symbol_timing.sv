// Symbol timing unit testbench

module tb_symbol_timing;

  localparam int NSYM = 14;
  localparam int WIN_MAX = 64;
  localparam int SLIP_MAX = 7;

  // Clock, reset and DUT
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        srst = 1'b0;
  logic        ing_smp_valid = 1'b0;
  logic [23:0] ing_smp_a0 = '0;
  logic [23:0] ing_smp_a1 = '0;
  logic [31:0] ing_smp_time = '0;
  logic [15:0] ing_smp_carrier = '0;
  logic        ctl_grid_start = 1'b0;
  logic [31:0] ctl_grid_time = '0;
  logic [ 9:0] ctl_grid_frame = '0;
  logic [ 4:0] ctl_grid_slot = '0;
  logic        ctl_act_mu = 1'b0;
  logic [ 6:0] ctl_act_win = '0;
  logic        ctl_commit_req = 1'b0;
  logic [ 6:0] ctl_prog_win = '0;
  logic        ctl_carrier_req = 1'b0;
  logic        ctl_prog_mu = 1'b0;
  logic        ctl_slip_req = 1'b0;
  logic        ctl_slip_late = 1'b0;
  logic        trk_slip_req = 1'b0;
  logic        trk_slip_late = 1'b0;
  logic        ctl_slot_job = 1'b0;
  logic [ 0:0] ctl_slot_ctx = '0;
  logic [13:0] ctl_slot_need = '0;

  wire         sym_win_valid;
  wire  [23:0] sym_win_a0;
  wire  [23:0] sym_win_a1;
  wire  [10:0] sym_win_idx;
  wire         sym_win_first;
  wire         sym_win_last;
  wire  [ 3:0] sym_win_sym;
  wire  [ 4:0] sym_win_slot;
  wire  [ 0:0] sym_win_ctx;
  wire         sym_win_mu;
  wire         sym_slot_start;
  wire  [ 9:0] sym_frame;
  wire  [ 4:0] sym_slot;
  wire  [ 3:0] sym_sym;
  wire         sym_sym_end;
  wire  [ 3:0] sym_end_sym;
  wire  [31:0] sym_slot_time;
  wire         sym_grid_run;
  wire         sym_grid_armed;
  wire         sym_grid_started;
  wire         sym_commit_take;
  wire         sym_carrier_take;
  wire         sym_mu;
  wire  [ 3:0] sym_slip_pending;
  wire         sym_slip_take;
  wire         sym_slip_take_late;
  wire         sym_cp_end;
  wire  [31:0] sym_cp_end_time;
  wire  [ 3:0] sym_cp_end_sym;
  wire  [ 0:0] sym_cp_end_ctx;
  wire         sym_cp_end_job;
  wire  [15:0] sym_cp_end_carrier;
  wire         sym_cpc_valid;
  wire  [ 3:0] sym_cpc_sym;
  wire         sym_cpc_mu;
  wire  [31:0] sym_cpc_value;

  localparam int HALF_PERIOD = 5;
  localparam int PERIOD = 2 * HALF_PERIOD;
  localparam int STEP_OFFSET = 2;

  always #HALF_PERIOD clk = ~clk;

  rfl_symbol_timing dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .srst            (srst),
      .ing_smp_valid   (ing_smp_valid),
      .ing_smp_a0      (ing_smp_a0),
      .ing_smp_a1      (ing_smp_a1),
      .ing_smp_time    (ing_smp_time),
      .ing_smp_carrier (ing_smp_carrier),
      .ctl_grid_start  (ctl_grid_start),
      .ctl_grid_time   (ctl_grid_time),
      .ctl_grid_frame  (ctl_grid_frame),
      .ctl_grid_slot   (ctl_grid_slot),
      .ctl_act_mu      (ctl_act_mu),
      .ctl_act_win     (ctl_act_win),
      .ctl_commit_req  (ctl_commit_req),
      .ctl_prog_win    (ctl_prog_win),
      .ctl_carrier_req (ctl_carrier_req),
      .ctl_prog_mu     (ctl_prog_mu),
      .ctl_slip_req    (ctl_slip_req),
      .ctl_slip_late   (ctl_slip_late),
      .trk_slip_req    (trk_slip_req),
      .trk_slip_late   (trk_slip_late),
      .ctl_slot_job    (ctl_slot_job),
      .ctl_slot_ctx    (ctl_slot_ctx),
      .ctl_slot_need   (ctl_slot_need),
      .sym_win_valid   (sym_win_valid),
      .sym_win_a0      (sym_win_a0),
      .sym_win_a1      (sym_win_a1),
      .sym_win_idx     (sym_win_idx),
      .sym_win_first   (sym_win_first),
      .sym_win_last    (sym_win_last),
      .sym_win_sym     (sym_win_sym),
      .sym_win_slot    (sym_win_slot),
      .sym_win_ctx     (sym_win_ctx),
      .sym_win_mu      (sym_win_mu),
      .sym_slot_start  (sym_slot_start),
      .sym_frame       (sym_frame),
      .sym_slot        (sym_slot),
      .sym_sym         (sym_sym),
      .sym_sym_end     (sym_sym_end),
      .sym_end_sym     (sym_end_sym),
      .sym_slot_time   (sym_slot_time),
      .sym_grid_run    (sym_grid_run),
      .sym_grid_armed  (sym_grid_armed),
      .sym_grid_started(sym_grid_started),
      .sym_commit_take (sym_commit_take),
      .sym_carrier_take(sym_carrier_take),
      .sym_mu          (sym_mu),
      .sym_slip_pending(sym_slip_pending),
      .sym_slip_take   (sym_slip_take),
      .sym_slip_take_late(sym_slip_take_late),
      .sym_cp_end      (sym_cp_end),
      .sym_cp_end_time (sym_cp_end_time),
      .sym_cp_end_sym  (sym_cp_end_sym),
      .sym_cp_end_ctx  (sym_cp_end_ctx),
      .sym_cp_end_job  (sym_cp_end_job),
      .sym_cp_end_carrier(sym_cp_end_carrier),
      .sym_cpc_valid   (sym_cpc_valid),
      .sym_cpc_sym     (sym_cpc_sym),
      .sym_cpc_mu      (sym_cpc_mu),
      .sym_cpc_value   (sym_cpc_value)
  );

  // Random numbers
  longint unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  // A second stream for the CP signal, the carrier phase and tracking slips,
  // so that the older tests keep their stimulus
  longint unsigned rng2_state;

  function automatic int unsigned rnd2();
    rng2_state = rng2_state ^ (rng2_state << 13);
    rng2_state = rng2_state ^ (rng2_state >> 7);
    rng2_state = rng2_state ^ (rng2_state << 17);
    return rng2_state[31:0];
  endfunction

  function automatic int rnd2_range(int low, int high);
    return low + int'(rnd2() % (high - low + 1));
  endfunction

  // Grid model: every boundary is kept as an absolute sample count from the grid start
  bit          g_armed;
  bit          g_run;
  logic [31:0] g_start_time;
  int          g_start_frame;
  int          g_start_slot;
  longint      g_count;
  longint      g_sym_begin;
  longint      g_next_begin;
  longint      g_win_begin;
  longint      g_win_end;
  longint      g_nominal_offset;
  int          g_mu;
  int          g_win;
  int          g_sym_win;
  int          g_frame;
  int          g_slot;
  int          g_sym;
  int          g_pending;
  logic [31:0] g_slot_time;
  bit          g_win_send;
  logic [ 0:0] g_win_ctx;
  int          g_slips_taken;
  longint      g_cp_end;
  longint      g_cstart;
  longint      g_cend;
  longint      g_tstart;
  longint      g_tend;
  int          g_cp_i[96][2];
  int          g_cp_q[96][2];
  longint      g_acc_re;
  longint      g_acc_im;

  // CP correlation expected from the specification: up to span CP samples
  // ending at the window start, never the first, against their copies N
  // samples later, quantized to 8 bits
  typedef struct {
    int     sym;
    int     mu;
    int     value_re;
    int     value_im;
  } cpc_t;

  cpc_t        cpc_expect[$];
  longint      cpc_checked;
  longint      cp_ends;

  // Expected outputs for the next cycle
  typedef struct {
    bit          win_valid;
    logic [23:0] win_a0;
    logic [23:0] win_a1;
    int          win_idx;
    bit          win_first;
    bit          win_last;
    int          win_sym;
    int          win_slot;
    logic [0:0]  win_ctx;
    int          win_mu;
    bit          slot_start;
    bit          sym_end;
    int          end_sym;
    bit          started;
    bit          slip_take;
    bit          slip_take_late;
    bit          cp_end;
    logic [31:0] cp_end_time;
    int          cp_end_sym;
    logic [0:0]  cp_end_ctx;
    bit          cp_end_job;
    logic [15:0] cp_end_carrier;
  } expect_t;

  expect_t e_next;

  // The take pulses are unregistered and belong to the cycle of the first sample
  bit g_commit_take;
  bit g_carrier_take;
  bit commit_taken;
  bit carrier_taken;
  logic [6:0] step_prog_win;
  logic step_prog_mu;
  longint take_changes;

  function automatic int cp_length(int mu, int sym);
    if (mu == 1) return (sym == 0) ? 88 : 72;
    return (sym == 0 || sym == 7) ? 160 : 144;
  endfunction

  function automatic int fft_size(int mu);
    return (mu == 1) ? 1024 : 2048;
  endfunction

  function automatic int clamp_win(int w);
    return (w > WIN_MAX) ? WIN_MAX : w;
  endfunction

  function automatic int cpc_span(int mu);
    return (mu == 1) ? 48 : 96;
  endfunction

  // 12-bit part to 8 bits: round half up, saturate
  function automatic int quantize8(logic [11:0] part);
    int value;
    value = int'($signed(part));
    value = (value + 8) >>> 4;
    if (value > 127) value = 127;
    if (value < -128) value = -128;
    return value;
  endfunction

  // Halve both parts, rounding down, until both fit 16 bits
  function automatic int fit_shift(longint re, longint im);
    int shift;
    shift = 0;
    while ((re >>> shift) > 32767 || (re >>> shift) < -32768 || (im >>> shift) > 32767
           || (im >>> shift) < -32768) begin
      shift++;
    end
    return shift;
  endfunction

  // Statistics
  longint cycle;
  longint checks;
  int     errors;
  longint samples_in;
  longint win_samples;
  longint windows_sent;
  longint windows_skipped;
  longint slots_seen;
  longint frames_wrapped;
  longint symbols_seen;
  longint commits;
  longint carriers;
  longint slips_late;
  longint slips_early;
  longint grid_starts;
  longint max_offset;
  longint min_offset;

  task automatic fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 10) $fatal(1, "TEST FAILED: too many errors");
  endtask

  task automatic check_eq(string what, longint got, longint want);
    checks++;
    if (got != want) fail($sformatf("%s got %0d expected %0d", what, got, want));
  endtask

  // Start of a symbol at sample index g_count
  task automatic begin_symbol(bit at_grid_start);
    int cp;
    int slip;
    if (at_grid_start) begin
      g_sym = 0;
      g_slot = g_start_slot;
      g_frame = g_start_frame;
      g_mu = int'(ctl_act_mu);
      g_win = clamp_win(int'(ctl_act_win));
      e_next.started = 1'b1;
      e_next.slot_start = 1'b1;
      g_nominal_offset = 0;
    end else begin
      g_sym++;
      if (g_sym == NSYM) begin
        g_sym = 0;
        g_slot++;
        if (g_slot >= (10 << g_mu)) begin
          g_slot = 0;
          g_frame = (g_frame + 1) % 1024;
          frames_wrapped++;
        end
        e_next.slot_start = 1'b1;
        if (ctl_commit_req) begin
          if (ctl_prog_win != step_prog_win) take_changes++;
          g_win = clamp_win(int'(ctl_prog_win));
          g_commit_take = 1'b1;
          commits++;
        end
        if (ctl_carrier_req && (g_mu == 0 || g_slot % 2 == 0)) begin
          if (ctl_prog_mu != step_prog_mu) take_changes++;
          g_slot = (g_slot >> g_mu) << int'(ctl_prog_mu);
          g_mu = int'(ctl_prog_mu);
          g_carrier_take = 1'b1;
          carriers++;
        end
      end
    end
    if (e_next.slot_start) begin
      g_slot_time = ing_smp_time;
      slots_seen++;
    end
    slip = 0;
    if (g_pending > 0) slip = 1;
    if (g_pending < 0) slip = -1;
    if (slip > 0) slips_late++;
    if (slip < 0) slips_early++;
    e_next.slip_take = (slip != 0);
    e_next.slip_take_late = (slip > 0);
    g_pending -= slip;
    g_nominal_offset += slip;
    if (g_nominal_offset > max_offset) max_offset = g_nominal_offset;
    if (g_nominal_offset < min_offset) min_offset = g_nominal_offset;
    cp = cp_length(g_mu, g_sym) + slip;
    g_sym_begin = g_count;
    g_win_begin = g_count + cp - g_win;
    g_sym_win = g_win;
    g_win_end = g_win_begin + fft_size(g_mu) - 1;
    g_next_begin = g_count + cp + fft_size(g_mu);
    g_cp_end = g_count + cp;
    g_cend = g_win_begin;
    g_cstart = g_win_begin - cpc_span(g_mu);
    if (g_cstart < g_count + 1) g_cstart = g_count + 1;
    g_tstart = g_cstart + fft_size(g_mu);
    g_tend = g_cend - 1 + fft_size(g_mu);
    g_win_send = 1'b0;
    symbols_seen++;
  endtask

  // One cycle of the model with the inputs of this cycle
  task automatic model_step();
    e_next = '{default: 0};
    g_commit_take = 1'b0;
    g_carrier_take = 1'b0;
    if (!rst_n || srst) begin
      cpc_expect.delete();
      g_armed = 1'b0;
      g_run = 1'b0;
      g_pending = 0;
      g_frame = 0;
      g_slot = 0;
      g_sym = 0;
      g_mu = 0;
      g_slot_time = '0;
      return;
    end

    if (ctl_grid_start) begin
      cpc_expect.delete();
      g_armed = 1'b1;
      g_run = 1'b0;
      g_start_time = ctl_grid_time;
      g_start_frame = int'(ctl_grid_frame);
      g_start_slot = int'(ctl_grid_slot);
      g_pending = 0;
      return;
    end

    if (ing_smp_valid) begin
      bit handled;
      handled = 1'b0;
      if (g_armed && ing_smp_time == g_start_time) begin
        g_armed = 1'b0;
        g_run = 1'b1;
        g_count = 0;
        begin_symbol(1'b1);
        handled = 1'b1;
      end else if (g_run) begin
        g_count++;
        if (g_count == g_next_begin) begin
          begin_symbol(1'b0);
        end
        handled = 1'b1;
      end
      if (handled) begin
        if (g_count == g_win_begin) begin
          g_win_send = ctl_slot_job && ctl_slot_need[g_sym];
          g_win_ctx = ctl_slot_ctx;
          if (g_win_send) windows_sent++;
          else windows_skipped++;
        end
        if (g_win_send && g_count >= g_win_begin && g_count <= g_win_end) begin
          e_next.win_valid = 1'b1;
          e_next.win_a0 = ing_smp_a0;
          e_next.win_a1 = ing_smp_a1;
          e_next.win_idx = (int'(g_count - g_win_begin) - g_sym_win + fft_size(g_mu)) % fft_size(g_mu);
          e_next.win_first = (g_count == g_win_begin);
          e_next.win_last = (g_count == g_win_end);
          e_next.win_sym = g_sym;
          e_next.win_slot = g_slot;
          e_next.win_ctx = g_win_ctx;
          e_next.win_mu = g_mu;
          win_samples++;
        end
        if (g_count == g_next_begin - 1) begin
          e_next.sym_end = 1'b1;
          e_next.end_sym = g_sym;
        end
        if (g_count == g_cp_end) begin
          e_next.cp_end = 1'b1;
          e_next.cp_end_time = ing_smp_time;
          e_next.cp_end_sym = g_sym;
          e_next.cp_end_ctx = ctl_slot_ctx;
          e_next.cp_end_job = ctl_slot_job;
          e_next.cp_end_carrier = ing_smp_carrier;
          cp_ends++;
        end
        model_cpc();
      end
    end

    // Slip requests count after any slip taken in this cycle, firmware and
    // tracking alike
    if (ctl_slip_req || trk_slip_req) begin
      if (ctl_slip_req) g_pending += ctl_slip_late ? 1 : -1;
      if (trk_slip_req) g_pending += trk_slip_late ? 1 : -1;
      if (g_pending > SLIP_MAX) g_pending = SLIP_MAX;
      if (g_pending < -SLIP_MAX) g_pending = -SLIP_MAX;
    end
  endtask

  // CP buffer and correlation of the current sample
  task automatic model_cpc();
    logic [23:0] pair[2];
    int idx;
    pair[0] = ing_smp_a0;
    pair[1] = ing_smp_a1;
    if (g_count >= g_cstart && g_count < g_cend) begin
      idx = int'(g_count - g_cstart);
      for (int a = 0; a < 2; a++) begin
        g_cp_i[idx][a] = quantize8(pair[a][11:0]);
        g_cp_q[idx][a] = quantize8(pair[a][23:12]);
      end
    end
    if (g_win_send && g_count >= g_tstart && g_count <= g_tend) begin
      idx = int'(g_count - g_tstart);
      if (idx == 0) begin
        g_acc_re = 0;
        g_acc_im = 0;
      end
      for (int a = 0; a < 2; a++) begin
        int ti;
        int tq;
        ti = quantize8(pair[a][11:0]);
        tq = quantize8(pair[a][23:12]);
        g_acc_re += longint'(g_cp_i[idx][a] * ti + g_cp_q[idx][a] * tq);
        g_acc_im += longint'(g_cp_q[idx][a] * ti - g_cp_i[idx][a] * tq);
      end
      if (g_count == g_tend) begin
        cpc_t item;
        item.sym = g_sym;
        item.mu = g_mu;
        item.value_re = int'(g_acc_re >>> fit_shift(g_acc_re, g_acc_im));
        item.value_im = int'(g_acc_im >>> fit_shift(g_acc_re, g_acc_im));
        cpc_expect.push_back(item);
      end
    end
  endtask

  // CP correlation results come out in quiet cycles, so a monitor takes them
  always @(negedge clk) begin
    if (rst_n && sym_cpc_valid) begin
      if (cpc_expect.size() == 0) begin
        fail("CP correlation without a sent symbol");
      end else begin
        cpc_t item;
        item = cpc_expect.pop_front();
        check_eq("sym_cpc_sym", sym_cpc_sym, item.sym);
        check_eq("sym_cpc_mu", sym_cpc_mu, item.mu);
        check_eq("sym_cpc_value I", $signed(sym_cpc_value[15:0]), item.value_re);
        check_eq("sym_cpc_value Q", $signed(sym_cpc_value[31:16]), item.value_im);
        cpc_checked++;
      end
    end
  end

  task automatic check_outputs(expect_t e);
    check_eq("sym_grid_run", sym_grid_run, g_run);
    check_eq("sym_grid_armed", sym_grid_armed, g_armed);
    check_eq("sym_grid_started", sym_grid_started, e.started);
    check_eq("sym_slot_start", sym_slot_start, e.slot_start);
    check_eq("sym_sym_end", sym_sym_end, e.sym_end);
    if (e.sym_end) check_eq("sym_end_sym", sym_end_sym, e.end_sym);
    check_eq("sym_slip_pending", $signed(sym_slip_pending), g_pending);
    check_eq("sym_frame", sym_frame, g_frame);
    check_eq("sym_slot", sym_slot, g_slot);
    check_eq("sym_sym", sym_sym, g_sym);
    check_eq("sym_mu", sym_mu, g_mu);
    check_eq("sym_slot_time", sym_slot_time, g_slot_time);
    check_eq("sym_win_valid", sym_win_valid, e.win_valid);
    check_eq("sym_slip_take", sym_slip_take, e.slip_take);
    if (e.slip_take) check_eq("sym_slip_take_late", sym_slip_take_late, e.slip_take_late);
    check_eq("sym_cp_end", sym_cp_end, e.cp_end);
    if (e.cp_end) begin
      check_eq("sym_cp_end_time", sym_cp_end_time, e.cp_end_time);
      check_eq("sym_cp_end_sym", sym_cp_end_sym, e.cp_end_sym);
      check_eq("sym_cp_end_ctx", sym_cp_end_ctx, e.cp_end_ctx);
      check_eq("sym_cp_end_job", sym_cp_end_job, e.cp_end_job);
      check_eq("sym_cp_end_carrier", sym_cp_end_carrier, e.cp_end_carrier);
    end
    if (e.win_valid) begin
      check_eq("sym_win_a0", sym_win_a0, e.win_a0);
      check_eq("sym_win_a1", sym_win_a1, e.win_a1);
      check_eq("sym_win_idx", sym_win_idx, e.win_idx);
      check_eq("sym_win_first", sym_win_first, e.win_first);
      check_eq("sym_win_last", sym_win_last, e.win_last);
      check_eq("sym_win_sym", sym_win_sym, e.win_sym);
      check_eq("sym_win_slot", sym_win_slot, e.win_slot);
      check_eq("sym_win_ctx", sym_win_ctx, e.win_ctx);
      check_eq("sym_win_mu", sym_win_mu, e.win_mu);
    end
  endtask

  // Stimulus settings
  string       test_name;
  int          seed;
  longint      run_samples;
  int          gap_min;
  int          gap_max;
  int          skip_rate;
  int          need_rate;
  int          commit_rate;
  int          carrier_rate;
  int          prog_change_rate;
  int          slip_rate;
  int          slip_run;
  int          srst_rate;
  int          reset_rate;
  int          restart_rate;
  logic [31:0] next_time;
  int          start_mu;
  bit          all_needed;
  int          run_late_left;
  int          run_early_left;

  // Stimulus schedule: inputs change only at steps, and cycles between steps are quiet
  longint      next_sample_cycle;
  longint      srst_end_cycle;
  longint      reset_end_cycle;
  longint      restart_cycle;
  longint      next_step_cycle;
  bit          pulse_driven;

  // Sample pairs: random words, or a signal with a cyclic prefix so that the
  // correlation is large; the symbol model drives its own CP copies
  int          sig_mode;
  int          sig_hist_i[4096][2];
  int          sig_hist_q[4096][2];
  longint      sig_count;

  function automatic logic [11:0] rnd12(int amplitude);
    return 12'(rnd2_range(-amplitude, amplitude));
  endfunction

  task automatic make_pair();
    if (sig_mode == 0) begin
      ing_smp_a0 = 24'(rnd());
      ing_smp_a1 = 24'(rnd());
    end else begin
      // Repeat the pair of 1024 samples ago half of the time, so the CP and
      // its copy agree at 30 kHz wherever the grid is
      for (int a = 0; a < 2; a++) begin
        int i;
        int q;
        if (sig_count >= 1024 && rnd2_range(0, 1) == 0) begin
          i = sig_hist_i[(sig_count - 1024) % 4096][a];
          q = sig_hist_q[(sig_count - 1024) % 4096][a];
        end else begin
          i = int'($signed(rnd12(2047)));
          q = int'($signed(rnd12(2047)));
        end
        sig_hist_i[sig_count % 4096][a] = i;
        sig_hist_q[sig_count % 4096][a] = q;
        if (a == 0) ing_smp_a0 = {12'(q), 12'(i)};
        else ing_smp_a1 = {12'(q), 12'(i)};
      end
      sig_count++;
    end
  endtask

  task automatic arm_grid();
    ctl_grid_start = 1'b1;
    ctl_grid_time = next_time + 32'(rnd_range(5, 300));
    ctl_act_mu = (start_mu < 0) ? 1'(rnd_range(0, 1)) : 1'(start_mu);
    // Start near the end of a frame at first and half of the time later, so that frames wrap
    if (grid_starts == 0) begin
      ctl_grid_slot = 5'((10 << ctl_act_mu) - 1);
    end else if (rnd_range(0, 1) == 0) begin
      ctl_grid_slot = 5'((10 << ctl_act_mu) - rnd_range(1, 2));
    end else begin
      ctl_grid_slot = 5'(rnd_range(0, (10 << ctl_act_mu) - 1));
    end
    ctl_grid_frame = (grid_starts == 0 || rnd_range(0, 3) == 0) ? 10'd1023 : 10'(rnd_range(0, 1023));
    ctl_act_win = 7'(rnd_range(0, 80));
    grid_starts++;
  endtask

  task automatic drive_inputs();
    bit sample_step;

    // One-cycle requests end here
    ctl_grid_start = 1'b0;
    ctl_slip_req = 1'b0;
    trk_slip_req = 1'b0;
    ing_smp_valid = 1'b0;
    sample_step = (cycle == next_sample_cycle);

    // Hold requests until taken, as the control unit does
    if (commit_taken) ctl_commit_req = 1'b0;
    if (carrier_taken) ctl_carrier_req = 1'b0;
    commit_taken = 1'b0;
    carrier_taken = 1'b0;

    // Hardware reset, asserted between clock edges
    if (!rst_n && cycle == reset_end_cycle) begin
      rst_n = 1'b1;
      restart_cycle = cycle + rnd_range(0, 20);
    end else if (rst_n && !srst && sample_step && reset_rate > 0 && rnd_range(1, reset_rate) == 1) begin
      rst_n = 1'b0;
      reset_end_cycle = cycle + rnd_range(1, 20);
    end

    // Soft reset, then a new grid start
    if (srst && cycle == srst_end_cycle) begin
      srst = 1'b0;
      restart_cycle = cycle + rnd_range(0, 20);
    end else if (!srst && sample_step && srst_rate > 0 && rnd_range(1, srst_rate) == 1) begin
      srst = 1'b1;
      srst_end_cycle = cycle + rnd_range(1, 40);
    end else if (!srst && sample_step && restart_rate > 0 && rnd_range(1, restart_rate) == 1) begin
      restart_cycle = cycle + rnd_range(1, 20);
    end
    if (!srst && rst_n && cycle == restart_cycle) begin
      arm_grid();
    end

    if (sample_step) begin
      // Job and needed symbols
      if (all_needed) begin
        ctl_slot_job = 1'b1;
        ctl_slot_need = '1;
      end else if (need_rate > 0 && rnd_range(1, need_rate) == 1) begin
        ctl_slot_job = (rnd_range(0, 5) != 0);
        ctl_slot_need = 14'(rnd());
        ctl_slot_ctx = 1'(rnd());
      end

      // Commit and carrier requests
      if (commit_rate > 0 && !ctl_commit_req && rnd_range(1, commit_rate) == 1) begin
        ctl_commit_req = 1'b1;
        ctl_prog_win = (rnd_range(0, 7) == 0) ? 7'(rnd_range(65, 127)) : 7'(rnd_range(0, 64));
      end
      if (carrier_rate > 0 && !ctl_carrier_req && rnd_range(1, carrier_rate) == 1) begin
        ctl_carrier_req = 1'b1;
        ctl_prog_mu = ~sym_mu;
      end

      // Sample pairs; a skipped time stands for a pair lost to an overrun
      ing_smp_valid = 1'b1;
      ing_smp_time = next_time;
      ing_smp_carrier = 16'(rnd2());
      make_pair();
      next_time = next_time + 1;
      if (skip_rate > 0 && rnd_range(1, skip_rate) == 1) next_time = next_time + 1;
      next_sample_cycle = cycle + rnd_range(gap_min, gap_max);
      samples_in++;
    end

    // Slips, random or one per symbol in long runs, from firmware and tracking
    if (slip_run) begin
      if (sym_sym_end && run_late_left > 0) begin
        trk_slip_req = 1'b1;
        trk_slip_late = 1'b1;
        run_late_left--;
      end else if (sym_sym_end && run_late_left == 0 && run_early_left > 0) begin
        ctl_slip_req = 1'b1;
        ctl_slip_late = 1'b0;
        run_early_left--;
      end
    end else begin
      if (slip_rate > 0 && rnd_range(1, slip_rate) == 1) begin
        ctl_slip_req = 1'b1;
        ctl_slip_late = 1'(rnd());
      end
      if (slip_rate > 0 && rnd2_range(1, slip_rate) == 1) begin
        trk_slip_req = 1'b1;
        trk_slip_late = 1'(rnd2());
      end
    end

    // Change the programmed values at random steps, take cycles included
    step_prog_mu = ctl_prog_mu;
    step_prog_win = ctl_prog_win;
    if (prog_change_rate > 0 && rnd2_range(1, prog_change_rate) == 1) ctl_prog_mu = ~ctl_prog_mu;
    if (prog_change_rate > 0 && rnd2_range(1, prog_change_rate) == 1) begin
      ctl_prog_win = 7'(rnd2_range(0, 80));
    end

    // A pulse or a sample needs the next cycle as a step, to end it and check its outputs
    pulse_driven = ing_smp_valid || ctl_grid_start || ctl_slip_req || trk_slip_req;
    next_step_cycle = next_sample_cycle;
    if (srst && srst_end_cycle < next_step_cycle) next_step_cycle = srst_end_cycle;
    if (!rst_n && reset_end_cycle < next_step_cycle) next_step_cycle = reset_end_cycle;
    if (restart_cycle > cycle && restart_cycle < next_step_cycle) next_step_cycle = restart_cycle;
    if (pulse_driven || next_step_cycle <= cycle) next_step_cycle = cycle + 1;
  endtask

  // Compare the take pulses before the edge that ends their cycle
  always @(posedge clk) begin
    check_eq("sym_commit_take", sym_commit_take, g_commit_take);
    check_eq("sym_carrier_take", sym_carrier_take, g_carrier_take);
    if (sym_commit_take) commit_taken = 1'b1;
    if (sym_carrier_take) carrier_taken = 1'b1;
  end

  // Quiet cycles between steps: no event and no change of state
  bit          quiet;
  logic [63:0] quiet_state;
  longint      quiet_checks;

  function automatic logic [63:0] state_vector();
    return {sym_grid_run, sym_grid_armed, sym_slip_pending, sym_frame, sym_slot, sym_sym, sym_mu,
            sym_slot_time};
  endfunction

  always @(negedge clk) begin
    if (quiet) begin
      quiet_checks <= quiet_checks + 1;
      if (sym_win_valid || sym_slot_start || sym_sym_end || sym_grid_started || sym_commit_take
          || sym_carrier_take || state_vector() != quiet_state) begin
        $display("ERROR time %0t: output changed in a quiet cycle", $time);
        if (errors >= 10) $fatal(1, "TEST FAILED: too many errors");
        errors++;
      end
    end
  end

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    rng_state = 64'hD1B54A32D192ED03 ^ (longint'(seed) << 8);
    void'(rnd());
    rng2_state = 64'h8CB92BA72F3D8DD7 ^ (longint'(seed) << 8);
    void'(rnd2());

    gap_min = 8;
    gap_max = 20;
    skip_rate = 0;
    need_rate = 0;
    commit_rate = 0;
    carrier_rate = 0;
    prog_change_rate = 0;
    take_changes = 0;
    slip_rate = 0;
    slip_run = 0;
    srst_rate = 0;
    reset_rate = 0;
    restart_rate = 0;
    all_needed = 1'b0;
    start_mu = -1;
    sig_mode = 0;
    sig_count = 0;
    cpc_checked = 0;
    cp_ends = 0;
    run_late_left = 0;
    run_early_left = 0;
    case (test_name)
      "mu0": begin
        start_mu = 0;
        all_needed = 1'b1;
        run_samples = 2 * 30720 + 5000;
      end
      "mu1": begin
        start_mu = 1;
        sig_mode = 1;
        all_needed = 1'b1;
        run_samples = 3 * 15360 + 5000;
      end
      "need": begin
        need_rate = 300;
        skip_rate = 5000;
        run_samples = 3 * 15360;
      end
      "commit": begin
        start_mu = 1;
        need_rate = 2000;
        commit_rate = 3000;
        run_samples = 6 * 15360;
      end
      "carrier": begin
        need_rate = 2000;
        commit_rate = 30000;
        carrier_rate = 20000;
        run_samples = 8 * 15360;
      end
      "prog_race": begin
        need_rate = 2000;
        commit_rate = 500;
        carrier_rate = 500;
        prog_change_rate = 2;
        run_samples = 30 * 15360;
      end
      "slips": begin
        start_mu = 1;
        need_rate = 2000;
        slip_rate = 40;
        commit_rate = 40000;
        run_samples = 5 * 15360;
      end
      "slip_run": begin
        start_mu = 1;
        sig_mode = 1;
        all_needed = 1'b1;
        slip_run = 1;
        run_late_left = 150;
        run_early_left = 150;
        gap_min = 8;
        gap_max = 10;
        run_samples = 310 * 1100;
      end
      "srst": begin
        need_rate = 500;
        slip_rate = 200;
        srst_rate = 8000;
        restart_rate = 20000;
        run_samples = 6 * 15360;
      end
      "hwreset": begin
        need_rate = 500;
        slip_rate = 200;
        reset_rate = 8000;
        run_samples = 6 * 15360;
      end
      "random": begin
        need_rate = 500;
        skip_rate = 20000;
        commit_rate = 20000;
        carrier_rate = 30000;
        slip_rate = 150;
        srst_rate = 40000;
        reset_rate = 60000;
        restart_rate = 40000;
        run_samples = 6 * 15360;
      end
      default: $fatal(1, "TEST FAILED: unknown test %s", test_name);
    endcase
    $display("tb_symbol_timing: test %s seed %0d, %0d samples", test_name, seed, run_samples);

    cycle = 0;
    next_time = rnd();
    next_sample_cycle = 3;
    srst_end_cycle = 0;
    reset_end_cycle = 0;
    restart_cycle = 0;
    max_offset = 0;
    min_offset = 0;
    quiet = 1'b0;
    quiet_checks = 0;
    e_next = '{default: 0};
    model_step();

    repeat (4) @(negedge clk);
    #STEP_OFFSET;
    rst_n = 1'b1;
    #PERIOD;
    arm_grid();
    model_step();
    next_step_cycle = 1;

    // Steps fall just after a falling edge, and the quiet cycles between them pass in one delay
    while (samples_in < run_samples) begin
      if (next_step_cycle > cycle + 1) begin
        quiet_state = {1'(g_run), 1'(g_armed), 4'(g_pending), 10'(g_frame), 5'(g_slot), 4'(g_sym),
                       1'(g_mu), g_slot_time};
        #PERIOD;
        check_outputs(e_next);
        e_next = '{default: 0};
        quiet = 1'b1;
        #(PERIOD * (next_step_cycle - cycle - 1));
        quiet = 1'b0;
      end else begin
        #PERIOD;
      end
      cycle = next_step_cycle;
      check_outputs(e_next);
      drive_inputs();
      model_step();
      if (samples_in % 100000 == 0 && ing_smp_valid) begin
        $display("  cycle %0d: %0d samples, %0d symbols, %0d slots, %0d windows, %0d checks",
                 cycle, samples_in, symbols_seen, slots_seen, windows_sent, checks + quiet_checks);
      end
    end
    #PERIOD;
    cycle++;
    check_outputs(e_next);

    if (symbols_seen < 20) fail($sformatf("only %0d symbols", symbols_seen));
    if (srst_rate == 0 && reset_rate == 0 && restart_rate == 0 && frames_wrapped == 0) fail("no frame boundary was crossed");
    if (!all_needed && windows_skipped == 0) fail("no symbol was left out");
    if (windows_sent == 0) fail("no window was sent");
    if (test_name == "commit" && commits < 3) fail("too few commits");
    if (test_name == "carrier" && carriers < 2) fail("too few numerology changes");
    if (test_name == "prog_race" && (commits < 3 || carriers < 3 || take_changes < 3)) begin
      fail("too few takes with a change in their cycle");
    end
    if (test_name == "slip_run" && (slips_late < 150 || slips_early < 150)) fail("slip run too short");

    if (cpc_expect.size() != 0) fail("CP correlation results missing at the end");
    if (windows_sent > 2 && cpc_checked == 0) fail("no CP correlation result");
    if (cp_ends < symbols_seen - grid_starts - 2) fail("CP end events missing");
    $display("tb_symbol_timing: %0d CP correlations checked, %0d CP ends", cpc_checked, cp_ends);
    $display("tb_symbol_timing: %0d samples, %0d symbols, %0d slots, %0d windows sent, %0d left out",
             samples_in, symbols_seen, slots_seen, windows_sent, windows_skipped);
    $display("tb_symbol_timing: %0d grid starts, %0d frame wraps, %0d commits, %0d numerology changes",
             grid_starts, frames_wrapped, commits, carriers);
    $display("tb_symbol_timing: %0d takes with a programmed value changed in their cycle", take_changes);
    $display("tb_symbol_timing: %0d late and %0d early slips, grid offset from %0d to %0d samples",
             slips_late, slips_early, min_offset, max_offset);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED %s seed %0d: %0d checks", test_name, seed, checks + quiet_checks);
    $finish;
  end

  // Cycle watchdog
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles > 25 * run_samples + 10000) begin
      $fatal(1, "TEST FAILED: watchdog at cycle %0d", watchdog_cycles);
    end
  end

endmodule
