// Tracking unit testbench

module tb_tracking;

  localparam real TWO_PI = 6.283185307179586;
  localparam real TWO32 = 4294967296.0;
  localparam int NRB = 24;
  localparam int NSC = 12 * NRB;
  localparam int HALF_SPAN = 6 * NRB;
  localparam int WIN = 16;
  localparam int LEAD = 64;
  localparam int NSYM = 14;
  localparam int NMAX = 2048;
  localparam int LAG = 12;
  // SSB detection forms its slope at N / 64 subcarriers (32 at 15 kHz, 16
  // at 30 kHz)
  localparam int SSB_LAG_DIV = 64;
  localparam real AMPLITUDE = 300.0;
  localparam int CHEST_DELAY = 300;
  localparam int READ_DELAY = 40;

  // Clock, resets and the three units in a closed loop
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic srst = 1'b0;

  always #1 clk = ~clk;

  logic        in_valid = 1'b0;
  logic [15:0] in_a0_i = '0;
  logic [15:0] in_a0_q = '0;
  logic [15:0] in_a1_i = '0;
  logic [15:0] in_a1_q = '0;
  logic [31:0] ctl_ing_nco_freq = '0;
  logic [31:0] ctl_act_carrier_phase = '0;
  logic        ctl_grid_start = 1'b0;
  logic [31:0] ctl_grid_time = '0;
  logic [ 4:0] ctl_grid_slot = '0;
  logic        ctl_act_mu = 1'b1;
  logic        ctl_slip_req = 1'b0;
  logic        ctl_slip_late = 1'b0;
  logic        ctl_slot_job = 1'b1;
  logic [ 0:0] ctl_slot_ctx = '0;
  logic        ctl_trk_freq_en = 1'b0;
  logic        ctl_trk_time_en = 1'b0;
  logic        ctl_trk_phase_en = 1'b0;
  logic [ 3:0] ctl_trk_kf_p = 4'd3;
  logic [ 3:0] ctl_trk_kf_i = 4'd8;
  logic [ 3:0] ctl_trk_kt_p = 4'd1;
  logic [ 3:0] ctl_trk_kt_i = 4'd4;
  logic [ 3:0] ctl_trk_kf_l = 4'd0;
  logic [ 3:0] ctl_trk_lock_th = 4'd0;
  logic [15:0] ctl_trk_hold = 16'd20;
  logic [15:0] ctl_trk_tlimit = 16'd1024;
  logic        che_trk_valid = 1'b0;
  logic [31:0] che_trk_slope = '0;
  logic        che_trk_dphase_valid = 1'b0;
  logic [31:0] che_trk_dphase = '0;
  logic [ 0:0] che_trk_ctx = '0;
  logic [ 3:0] che_trk_sym = '0;
  logic [ 3:0] che_trk_dsym_prev = '0;
  logic        ssb_trk_valid = 1'b0;
  logic [31:0] ssb_trk_phase = '0;
  logic [31:0] ssb_trk_slope = '0;
  logic [31:0] ssb_trk_time = '0;
  logic        eq_trk_rd_en = 1'b0;
  logic        che_rec_req = 1'b0;
  logic [ 0:0] che_rec_ctx = 1'b0;
  logic [ 3:0] che_rec_sym = 4'd0;
  wire         trk_che_rec_gnt;
  wire  [15:0] trk_che_rec_window;
  logic [ 0:0] eq_trk_rd_ctx = '0;
  logic [ 3:0] eq_trk_rd_sym = '0;

  wire         ing_smp_valid;
  wire  [23:0] ing_smp_a0;
  wire  [23:0] ing_smp_a1;
  wire  [31:0] ing_smp_time;
  wire  [15:0] ing_smp_carrier;
  wire  [31:0] ing_time;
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
  wire  [15:0] trk_rec_phase;
  wire  [15:0] trk_rec_window;
  wire  [31:0] trk_freq;
  wire         trk_freq_update;
  wire         trk_slip_req;
  wire         trk_slip_late;
  wire  [31:0] trk_drift;
  wire  [31:0] trk_time;
  wire  [31:0] trk_tdrift;
  wire         trk_hold;
  wire         trk_lost;
  wire         trk_unlock;
  wire         trk_locked;
  wire  [15:0] trk_slips;
  wire         trk_lost_ev;
  wire         trk_unlock_ev;

  // Unused unit outputs
  wire  [31:0] ing_drops;
  wire         ing_overrun;
  wire  [31:0] ing_dc_est0;
  wire  [31:0] ing_dc_est1;
  wire  [31:0] ing_pwr0;
  wire  [31:0] ing_pwr1;
  wire  [15:0] ing_clip0;
  wire  [15:0] ing_clip1;
  wire         ing_pwr_ready;
  wire         sym_commit_take;
  wire         sym_carrier_take;

  rfl_ingress u_ingress (
      .clk                  (clk),
      .rst_n                (rst_n),
      .srst                 (srst),
      .in_valid             (in_valid),
      .in_a0_i              (in_a0_i),
      .in_a0_q              (in_a0_q),
      .in_a1_i              (in_a1_i),
      .in_a1_q              (in_a1_q),
      .ctl_ing_dc_shift     (4'd15),
      .ctl_ing_dc_freeze    (1'b1),
      .ctl_ing_gain         (3'd4),
      .ctl_ing_pwr_log2     (5'd12),
      .ctl_ing_nco_freq     (ctl_ing_nco_freq),
      .ctl_act_carrier_phase(ctl_act_carrier_phase),
      .trk_freq             (trk_freq),
      .trk_freq_update      (trk_freq_update),
      .ing_smp_valid        (ing_smp_valid),
      .ing_smp_a0           (ing_smp_a0),
      .ing_smp_a1           (ing_smp_a1),
      .ing_smp_time         (ing_smp_time),
      .ing_smp_carrier      (ing_smp_carrier),
      .ing_time             (ing_time),
      .ing_overrun          (ing_overrun),
      .ing_drops            (ing_drops),
      .ing_dc_est0          (ing_dc_est0),
      .ing_dc_est1          (ing_dc_est1),
      .ing_pwr0             (ing_pwr0),
      .ing_pwr1             (ing_pwr1),
      .ing_clip0            (ing_clip0),
      .ing_clip1            (ing_clip1),
      .ing_pwr_ready        (ing_pwr_ready)
  );

  rfl_symbol_timing u_symbol_timing (
      .clk               (clk),
      .rst_n             (rst_n),
      .srst              (srst),
      .ing_smp_valid     (ing_smp_valid),
      .ing_smp_a0        (ing_smp_a0),
      .ing_smp_a1        (ing_smp_a1),
      .ing_smp_time      (ing_smp_time),
      .ing_smp_carrier   (ing_smp_carrier),
      .ctl_grid_start    (ctl_grid_start),
      .ctl_grid_time     (ctl_grid_time),
      .ctl_grid_frame    (10'd0),
      .ctl_grid_slot     (ctl_grid_slot),
      .ctl_act_mu        (ctl_act_mu),
      .ctl_act_win       (7'(WIN)),
      .ctl_commit_req    (1'b0),
      .ctl_prog_win      (7'(WIN)),
      .ctl_carrier_req   (1'b0),
      .ctl_prog_mu       (ctl_act_mu),
      .ctl_slip_req      (ctl_slip_req),
      .ctl_slip_late     (ctl_slip_late),
      .trk_slip_req      (trk_slip_req),
      .trk_slip_late     (trk_slip_late),
      .ctl_slot_job      (ctl_slot_job),
      .ctl_slot_ctx      (ctl_slot_ctx),
      .ctl_slot_need     (14'h3FFF),
      .sym_win_valid     (sym_win_valid),
      .sym_win_a0        (sym_win_a0),
      .sym_win_a1        (sym_win_a1),
      .sym_win_idx       (sym_win_idx),
      .sym_win_first     (sym_win_first),
      .sym_win_last      (sym_win_last),
      .sym_win_sym       (sym_win_sym),
      .sym_win_slot      (sym_win_slot),
      .sym_win_ctx       (sym_win_ctx),
      .sym_win_mu        (sym_win_mu),
      .sym_slot_start    (sym_slot_start),
      .sym_frame         (sym_frame),
      .sym_slot          (sym_slot),
      .sym_sym           (sym_sym),
      .sym_sym_end       (sym_sym_end),
      .sym_end_sym       (sym_end_sym),
      .sym_slot_time     (sym_slot_time),
      .sym_grid_run      (sym_grid_run),
      .sym_grid_armed    (sym_grid_armed),
      .sym_grid_started  (sym_grid_started),
      .sym_commit_take   (sym_commit_take),
      .sym_carrier_take  (sym_carrier_take),
      .sym_mu            (sym_mu),
      .sym_slip_pending  (sym_slip_pending),
      .sym_slip_take     (sym_slip_take),
      .sym_slip_take_late(sym_slip_take_late),
      .sym_cp_end        (sym_cp_end),
      .sym_cp_end_time   (sym_cp_end_time),
      .sym_cp_end_sym    (sym_cp_end_sym),
      .sym_cp_end_ctx    (sym_cp_end_ctx),
      .sym_cp_end_job    (sym_cp_end_job),
      .sym_cp_end_carrier(sym_cp_end_carrier),
      .sym_cpc_valid     (sym_cpc_valid),
      .sym_cpc_sym       (sym_cpc_sym),
      .sym_cpc_mu        (sym_cpc_mu),
      .sym_cpc_value     (sym_cpc_value)
  );

  rfl_tracking dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .srst                 (srst),
      .ctl_trk_freq_en      (ctl_trk_freq_en),
      .ctl_trk_time_en      (ctl_trk_time_en),
      .ctl_trk_phase_en     (ctl_trk_phase_en),
      .ctl_trk_kf_p         (ctl_trk_kf_p),
      .ctl_trk_kf_i         (ctl_trk_kf_i),
      .ctl_trk_kt_p         (ctl_trk_kt_p),
      .ctl_trk_kt_i         (ctl_trk_kt_i),
      .ctl_trk_kf_l         (ctl_trk_kf_l),
      .ctl_trk_lock_th      (ctl_trk_lock_th),
      .ctl_trk_hold         (ctl_trk_hold),
      .ctl_trk_tlimit       (ctl_trk_tlimit),
      .ctl_act_carrier_phase(ctl_act_carrier_phase),
      .ctl_ssb_mu           (ctl_act_mu),
      .ing_smp_valid        (ing_smp_valid),
      .sym_grid_run         (sym_grid_run),
      .sym_grid_started     (sym_grid_started),
      .sym_mu               (sym_mu),
      .sym_slot_start       (sym_slot_start),
      .sym_slot_time        (sym_slot_time),
      .sym_sym_end          (sym_sym_end),
      .sym_slip_pending     (sym_slip_pending),
      .sym_slip_take        (sym_slip_take),
      .sym_slip_take_late   (sym_slip_take_late),
      .sym_cp_end           (sym_cp_end),
      .sym_cp_end_sym       (sym_cp_end_sym),
      .sym_cp_end_ctx       (sym_cp_end_ctx),
      .sym_cp_end_job       (sym_cp_end_job),
      .sym_cp_end_carrier   (sym_cp_end_carrier),
      .sym_cpc_valid        (sym_cpc_valid),
      .sym_cpc_mu           (sym_cpc_mu),
      .sym_cpc_value        (sym_cpc_value),
      .che_trk_valid        (che_trk_valid),
      .che_trk_slope        (che_trk_slope),
      .che_trk_dphase_valid (che_trk_dphase_valid),
      .che_trk_dphase       (che_trk_dphase),
      .che_trk_ctx          (che_trk_ctx),
      .che_trk_sym          (che_trk_sym),
      .che_trk_dsym_prev    (che_trk_dsym_prev),
      .ssb_trk_valid        (ssb_trk_valid),
      .ssb_trk_phase        (ssb_trk_phase),
      .ssb_trk_slope        (ssb_trk_slope),
      .ssb_trk_time         (ssb_trk_time),
      .eq_trk_rd_en         (eq_trk_rd_en),
      .eq_trk_rd_ctx        (eq_trk_rd_ctx),
      .eq_trk_rd_sym        (eq_trk_rd_sym),
      .che_trk_rec_req      (che_rec_req),
      .che_trk_rec_ctx      (che_rec_ctx),
      .che_trk_rec_sym      (che_rec_sym),
      .trk_che_rec_gnt      (trk_che_rec_gnt),
      .trk_che_rec_window     (trk_che_rec_window),
      .trk_rec_phase        (trk_rec_phase),
      .trk_rec_window         (trk_rec_window),
      .trk_freq             (trk_freq),
      .trk_freq_update      (trk_freq_update),
      .trk_slip_req         (trk_slip_req),
      .trk_slip_late        (trk_slip_late),
      .trk_drift            (trk_drift),
      .trk_time             (trk_time),
      .trk_tdrift           (trk_tdrift),
      .trk_hold             (trk_hold),
      .trk_lost             (trk_lost),
      .trk_unlock           (trk_unlock),
      .trk_locked           (trk_locked),
      .trk_slips            (trk_slips),
      .trk_lost_ev          (trk_lost_ev),
      .trk_unlock_ev        (trk_unlock_ev)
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

  function automatic real uniform();
    return (real'(rnd()) + 0.5) / TWO32;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(TWO_PI * uniform());
  endfunction

  // Reporting
  string  test_name;
  int     seed;
  longint cycle;
  longint checks;
  int     errors;

  task automatic fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 10) $fatal(1, "TEST FAILED: too many errors");
  endtask

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endtask

  function automatic real fabs(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real wrap_pi(real angle);
    while (angle > TWO_PI / 2) angle -= TWO_PI;
    while (angle < -TWO_PI / 2) angle += TWO_PI;
    return angle;
  endfunction

  function automatic int s16(logic [15:0] value);
    return int'($signed(value));
  endfunction

  function automatic int s32(logic [31:0] value);
    return int'($signed(value));
  endfunction

  // Radix-2 transform in place, exp(-j) forward and exp(+j) inverse, no scaling
  real fre[NMAX];
  real fim[NMAX];

  task automatic fft(int n, bit inverse);
    int j;
    j = 0;
    for (int i = 1; i < n; i++) begin
      int bit_value;
      bit_value = n >> 1;
      while (j & bit_value) begin
        j ^= bit_value;
        bit_value >>= 1;
      end
      j |= bit_value;
      if (i < j) begin
        real t;
        t = fre[i];
        fre[i] = fre[j];
        fre[j] = t;
        t = fim[i];
        fim[i] = fim[j];
        fim[j] = t;
      end
    end
    for (int len = 2; len <= n; len <<= 1) begin
      real angle;
      angle = (inverse ? TWO_PI : -TWO_PI) / real'(len);
      for (int i = 0; i < n; i += len) begin
        for (int k = 0; k < len / 2; k++) begin
          real wr;
          real wi;
          real ur;
          real ui;
          real vr;
          real vi;
          wr = $cos(angle * k);
          wi = $sin(angle * k);
          ur = fre[i+k];
          ui = fim[i+k];
          vr = fre[i+k+len/2] * wr - fim[i+k+len/2] * wi;
          vi = fre[i+k+len/2] * wi + fim[i+k+len/2] * wr;
          fre[i+k] = ur + vr;
          fim[i+k] = ui + vi;
          fre[i+k+len/2] = ur - vr;
          fim[i+k+len/2] = ui - vi;
        end
      end
    end
  endtask

  // Transmitter: random QPSK on NSC subcarriers, an N-point inverse transform,
  // the CP, a carrier phase restarted at every useful part, a frequency offset
  // per sample, two flat antennas and noise
  int          tx_mu;
  int          tx_n;
  int          tx_sym;
  longint      tx_slot;
  int          tx_pos;
  int          tx_len;
  int          tx_cp;
  longint      tx_index;
  real         tx_re[2][NMAX+160];
  real         tx_im[2][NMAX+160];
  real         x_re[2][NSYM][NSC];
  real         x_im[2][NSYM][NSC];
  longint      u_rx[2][NSYM];
  real         frac_rx[2][NSYM];
  real         tx_frac;
  int          tx_pre;
  logic [31:0] cfo_phase;
  logic [31:0] f_true;
  real         noise_sigma;
  real         gain_re[2];
  real         gain_im[2];
  longint      rx_time;
  real         last_re[2];
  real         last_im[2];

  function automatic int cp_length(int mu, int sym);
    if (mu == 1) return (sym == 0) ? 88 : 72;
    return (sym == 0 || sym == 7) ? 160 : 144;
  endfunction

  // Sample clock: the signal delay grows at drift_ppm, its whole samples
  // inserted or dropped between symbols and its fraction applied to the
  // symbol as a cyclic delay, plus one-off jumps
  real    drift_ppm;
  real    delay_ref;
  longint delay_ref_index;
  longint delay_whole;
  longint inserted;
  longint deleted;

  function automatic real delay_now();
    return delay_ref + drift_ppm * 1.0e-6 * real'(tx_index - delay_ref_index);
  endfunction

  task automatic set_drift(real ppm);
    delay_ref = delay_now();
    delay_ref_index = tx_index;
    drift_ppm = ppm;
  endtask

  // Walk: the signal one sample later at every symbol, which the grid follows
  // with a late SLIP at every symbol end
  bit     walk_on;
  longint walk_slot;

  task automatic tx_new_symbol();
    real    scale;
    real    theta;
    int     key;
    real    delay;
    longint whole;
    key = int'(tx_slot % 2);
    if (walk_on) delay_ref += 1.0;
    delay = delay_now();
    whole = longint'($floor(delay));
    tx_frac = delay - real'(whole);
    tx_pre = 0;
    if (whole > delay_whole) begin
      tx_pre = int'(whole - delay_whole);
      inserted += whole - delay_whole;
    end else if (whole < delay_whole) begin
      deleted += delay_whole - whole;
    end
    for (int i = 0; i < tx_n; i++) begin
      fre[i] = 0.0;
      fim[i] = 0.0;
    end
    for (int k = 0; k < NSC; k++) begin
      int bin;
      x_re[key][tx_sym][k] = (rnd() & 1) ? 0.70710678 : -0.70710678;
      x_im[key][tx_sym][k] = (rnd() & 1) ? 0.70710678 : -0.70710678;
      bin = (k - HALF_SPAN + tx_n) % tx_n;
      theta = -TWO_PI * real'(k - HALF_SPAN) * tx_frac / real'(tx_n);
      fre[bin] = x_re[key][tx_sym][k] * $cos(theta) - x_im[key][tx_sym][k] * $sin(theta);
      fim[bin] = x_re[key][tx_sym][k] * $sin(theta) + x_im[key][tx_sym][k] * $cos(theta);
    end
    fft(tx_n, 1'b1);
    tx_cp = cp_length(tx_mu, tx_sym);
    tx_len = tx_cp + tx_n;
    scale = AMPLITUDE / $sqrt(real'(NSC));

    // Carrier phase restarted at the useful part, on the transmitter's own count
    theta = -TWO_PI * real'(32'(longint'(ctl_act_carrier_phase) * (tx_index + tx_cp))) / TWO32;
    for (int n = 0; n < tx_len; n++) begin
      int  src;
      real re;
      real im;
      src = (n < tx_cp) ? n + tx_n - tx_cp : n - tx_cp;
      re = (fre[src] * $cos(theta) - fim[src] * $sin(theta)) * scale;
      im = (fre[src] * $sin(theta) + fim[src] * $cos(theta)) * scale;
      for (int a = 0; a < 2; a++) begin
        tx_re[a][n] = re * gain_re[a] - im * gain_im[a];
        tx_im[a][n] = re * gain_im[a] + im * gain_re[a];
      end
    end
    // Dropped samples come off the start of the CP; they were sent, so the
    // transmitter's count still passes them
    tx_pos = (whole < delay_whole) ? int'(delay_whole - whole) : 0;
    tx_index += tx_pos;
    delay_whole = whole;
  endtask

  // Next transmitted sample of both antennas
  task automatic tx_next(output real re[2], output real im[2], output bit useful_start);
    useful_start = 1'b0;
    if (tx_pre > 0) begin
      tx_pre--;
      re = last_re;
      im = last_im;
      return;
    end
    if (tx_pos == tx_cp) begin
      useful_start = 1'b1;
      frac_rx[int'(tx_slot%2)][tx_sym] = tx_frac;
      u_key = int'(tx_slot % 2);
      u_sym = tx_sym;
    end
    for (int a = 0; a < 2; a++) begin
      re[a] = tx_re[a][tx_pos];
      im[a] = tx_im[a][tx_pos];
    end
    last_re = re;
    last_im = im;
    tx_index++;
    tx_pos++;
    if (tx_pos == tx_len) begin
      tx_sym++;
      if (tx_sym == NSYM) begin
        tx_sym = 0;
        tx_slot++;
      end
      tx_new_symbol();
    end
  endtask

  function automatic logic [15:0] to16(real value);
    int rounded;
    rounded = $rtoi(value + ((value < 0.0) ? -0.5 : 0.5));
    if (rounded > 32767) rounded = 32767;
    if (rounded < -32768) rounded = -32768;
    return 16'(rounded);
  endfunction

  int u_key;
  int u_sym;

  task automatic send_pair();
    real re[2];
    real im[2];
    real out_re[2];
    real out_im[2];
    real phase;
    bit  useful_start;
    tx_next(re, im, useful_start);
    if (useful_start) u_rx[u_key][u_sym] = rx_time;

    // Frequency offset per received pair, then noise
    phase = TWO_PI * real'(cfo_phase) / TWO32;
    for (int a = 0; a < 2; a++) begin
      out_re[a] = re[a] * $cos(phase) - im[a] * $sin(phase) + noise_sigma * gauss();
      out_im[a] = re[a] * $sin(phase) + im[a] * $cos(phase) + noise_sigma * gauss();
    end
    cfo_phase = cfo_phase + f_true;
    in_valid = 1'b1;
    in_a0_i = to16(out_re[0]);
    in_a0_q = to16(out_im[0]);
    in_a1_i = to16(out_re[1]);
    in_a1_q = to16(out_im[1]);
    rx_time++;
  endtask

  // Channel estimates of the received windows, per antenna and subcarrier
  real    win_re[2][NMAX];
  real    win_im[2][NMAX];
  real    h_re[NSYM][2][NSC];
  real    h_im[NSYM][2][NSC];
  bit     h_ok[NSYM];
  longint cp_end_rx[NSYM];
  longint win_start_time;
  int     slot_slips;
  int     slips_at_sym[NSYM];

  task automatic estimate(int slot, int sym);
    int key;
    int n;
    key = slot % 2;
    n = (sym_win_mu == 1'b1) ? 1024 : 2048;
    for (int a = 0; a < 2; a++) begin
      for (int i = 0; i < n; i++) begin
        fre[i] = win_re[a][i];
        fim[i] = win_im[a][i];
      end
      fft(n, 1'b0);
      for (int k = 0; k < NSC; k++) begin
        int bin;
        bin = (k - HALF_SPAN + n) % n;
        h_re[sym][a][k] = fre[bin] * x_re[key][sym][k] + fim[bin] * x_im[key][sym][k];
        h_im[sym][a][k] = fim[bin] * x_re[key][sym][k] - fre[bin] * x_im[key][sym][k];
      end
    end
    h_ok[sym] = 1'b1;
  endtask

  // Sum of h1 conj(h2) over both antennas, at a subcarrier lag
  task automatic correlate(int s1, int s2, int lag, output real re, output real im);
    re = 0.0;
    im = 0.0;
    for (int a = 0; a < 2; a++) begin
      for (int k = 0; k + lag < NSC; k++) begin
        re += h_re[s1][a][k] * h_re[s2][a][k+lag] + h_im[s1][a][k] * h_im[s2][a][k+lag];
        im += h_im[s1][a][k] * h_re[s2][a][k+lag] - h_re[s1][a][k] * h_im[s2][a][k+lag];
      end
    end
  endtask

  function automatic logic [31:0] pack(real re, real im);
    real peak;
    peak = (fabs(re) > fabs(im)) ? fabs(re) : fabs(im);
    if (peak == 0.0) return '0;
    return {16'($rtoi(im / peak * 16000.0)), 16'($rtoi(re / peak * 16000.0))};
  endfunction

  // References for the loops, and record checks, scheduled after each window
  bit          chest_on;
  bit          ssb_on;
  int          ssb_every;
  longint      che_cycle;
  logic [31:0] che_slope_value;
  logic [31:0] che_dphase_value;
  bit          che_dphase_on;
  logic [ 0:0] che_ctx_value;
  int          che_sym_value;
  longint      ssb_cycle;
  logic [31:0] ssb_phase_value;
  logic [31:0] ssb_slope_value;
  logic [31:0] ssb_time_value;
  longint      read_cycle;
  longint      last_read_cycle;
  longint      other_read_cycle;
  longint      read_collisions;
  int          read_sym;
  int          read_dmrs;
  logic [ 0:0] read_ctx;
  longint      last_ref_cycle;
  longint      refs_sent;

  // Record check: the equalizer's correction applied to a symbol's estimate
  // must bring it onto the DMRS estimate
  bit          rec_check_wanted;
  bit          rec_check_on;
  real         rec_phase_bound;
  real         rec_time_bound;
  real         worst_rec_phase;
  real         worst_rec_time;
  longint      rec_checked;
  longint      rec_exact;
  int          rec_phase_sym;
  int          rec_time_sym;

  task automatic check_records(int sym, int dmrs, logic [15:0] p_sym, logic [15:0] w_sym,
                               logic [15:0] p_dmrs, logic [15:0] w_dmrs);
    real dphi;
    real dtau;
    real c_re;
    real c_im;
    real s1_re;
    real s1_im;
    real s2_re;
    real s2_im;
    real cr[2][NSC];
    real ci[2][NSC];
    real err_phase;
    real err_time;
    int  n;
    n = (tx_mu == 1) ? 1024 : 2048;
    dphi = real'(s16(p_sym - p_dmrs)) / 65536.0;
    dtau = real'(s16(w_sym - w_dmrs)) / 256.0;
    c_re = 0.0;
    c_im = 0.0;
    for (int a = 0; a < 2; a++) begin
      for (int k = 0; k < NSC; k++) begin
        real angle;
        angle = -TWO_PI * (dphi + dtau * real'(k - HALF_SPAN) / real'(n));
        cr[a][k] = h_re[sym][a][k] * $cos(angle) - h_im[sym][a][k] * $sin(angle);
        ci[a][k] = h_re[sym][a][k] * $sin(angle) + h_im[sym][a][k] * $cos(angle);
        c_re += cr[a][k] * h_re[dmrs][a][k] + ci[a][k] * h_im[dmrs][a][k];
        c_im += ci[a][k] * h_re[dmrs][a][k] - cr[a][k] * h_im[dmrs][a][k];
      end
    end
    err_phase = $atan2(c_im, c_re);

    // With the loops open and no slip the records are the carrier phase alone:
    // their difference is the word times the CP-end distance, and the window
    // timings are zero
    if (test_name == "open" && slots_seen >= settle_slots) begin
      logic [31:0] span;
      logic [15:0] want;
      int          diff;
      span = ctl_act_carrier_phase * 32'(cp_end_rx[sym] - cp_end_rx[dmrs]);
      want = -span[31:16];
      diff = s16(p_sym - p_dmrs - want);
      rec_exact++;
      check(diff >= -1 && diff <= 1, $sformatf(
            "records of symbols %0d and %0d differ by %0d, carrier phase gives %0d", sym, dmrs,
            s16(p_sym - p_dmrs), s16(want)));
      check(w_sym == 16'd0 && w_dmrs == 16'd0, "window timing not zero with the timing loop off");
    end
    s1_re = 0.0;
    s1_im = 0.0;
    for (int a = 0; a < 2; a++) begin
      for (int k = 0; k + LAG < NSC; k++) begin
        s1_re += cr[a][k] * cr[a][k+LAG] + ci[a][k] * ci[a][k+LAG];
        s1_im += ci[a][k] * cr[a][k+LAG] - cr[a][k] * ci[a][k+LAG];
      end
    end
    correlate(dmrs, dmrs, LAG, s2_re, s2_im);
    err_time = wrap_pi($atan2(s1_im, s1_re) - $atan2(s2_im, s2_re)) * real'(n) / (TWO_PI * LAG);
    if (rec_check_on) begin
      rec_checked++;
      if (fabs(err_phase) > worst_rec_phase) begin
        worst_rec_phase = fabs(err_phase);
        rec_phase_sym = sym;
      end
      if (fabs(err_time) > worst_rec_time) begin
        worst_rec_time = fabs(err_time);
        rec_time_sym = sym;
      end
      check(fabs(err_phase) <= rec_phase_bound, $sformatf(
            "symbol %0d against DMRS %0d: phase error %f rad after the record correction",
            sym, dmrs, err_phase));
      check(fabs(err_time) <= rec_time_bound, $sformatf(
            "symbol %0d against DMRS %0d: timing error %f samples after the record correction",
            sym, dmrs, err_time));
    end
  endtask

  // Timing of the grid against the signal, and the window inside the CP
  bit     grid_check_on;
  real    grid_bound_real;
  int     worst_grid;
  longint windows;

  real    grid_offset[NSYM];
  real    window_bound = 0.08;
  real    worst_window;
  longint window_checked;
  longint window_slipped;

  task automatic window_done(int slot, int sym, logic [0:0] ctx);
    longint offset;
    real    offset_real;
    real    re;
    real    im;
    estimate(slot, sym);
    cp_end_rx[sym] = win_start_time + WIN;
    slips_at_sym[sym] = slot_slips;
    windows++;

    // Grid CP end against the signal's useful part, in samples
    offset_real = real'(cp_end_rx[sym] - u_rx[slot%2][sym]) - frac_rx[slot%2][sym];
    grid_offset[sym] = offset_real;
    offset = longint'($floor(offset_real + 0.5));
    if (grid_check_on) begin
      if (offset > worst_grid) worst_grid = int'(offset);
      if (-offset > worst_grid) worst_grid = int'(-offset);
      check(fabs(offset_real) <= grid_bound_real, $sformatf(
            "slot %0d symbol %0d: grid %f samples from the signal", slot, sym, offset_real));
    end
    check(offset <= WIN && offset >= -(cp_length(tx_mu, sym) - WIN), $sformatf(
          "slot %0d symbol %0d: window outside the CP, %0d samples", slot, sym, offset));

    // DMRS in symbols 2 and 11
    if (chest_on && (sym == 2 || sym == 11)) begin
      correlate(sym, sym, LAG, re, im);
      che_slope_value = pack(re, im);
      che_dphase_on = 1'b0;
      if (sym == 11 && h_ok[2]) begin
        int  turn;
        real moved;
        int  n;
        n = (sym_win_mu == 1'b1) ? 1024 : 2048;

        // Turn symbol 11 by the window timing difference before the
        // product, as the chest does
        turn = s16(win_rec[ctx][11] - win_rec[ctx][2]);
        re = 0.0;
        im = 0.0;
        for (int a = 0; a < 2; a++) begin
          for (int k = 0; k < NSC; k++) begin
            real angle, tr, ti;
            angle = -TWO_PI * real'(turn) * real'(k - HALF_SPAN) / (256.0 * real'(n));
            tr = h_re[11][a][k] * $cos(angle) - h_im[11][a][k] * $sin(angle);
            ti = h_re[11][a][k] * $sin(angle) + h_im[11][a][k] * $cos(angle);
            re += tr * h_re[2][a][k] + ti * h_im[2][a][k];
            im += ti * h_re[2][a][k] - tr * h_im[2][a][k];
          end
        end
        che_dphase_value = pack(re, im);
        che_dphase_on = 1'b1;

        // The window timings must follow the grid against the signal, slips
        // included, to within the drift that TRK_TDRIFT misses over the nine
        // symbols against the sample clock's true drift
        moved = grid_offset[11] - grid_offset[2];
        if (rec_check_on) begin
          real rate;
          real allowed;
          rate = -drift_ppm * 1.0e-6 * real'((tx_mu == 1) ? 1096 : 2192);
          allowed = window_bound + 9.0 * fabs(real'(s32(trk_tdrift)) / 65536.0 - rate);
          window_checked++;
          if (slips_at_sym[11] != slips_at_sym[2]) window_slipped++;
          if (fabs(real'(turn) / 256.0 - moved) > worst_window) worst_window = fabs(real'(turn) / 256.0 - moved);
          check(fabs(real'(turn) / 256.0 - moved) <= allowed, $sformatf(
                "slot %0d: window timings of symbols 2 and 11 differ by %0.3f samples, the grid moved %0.3f against the signal, bound %0.3f",
                slot, real'(turn) / 256.0, moved, allowed));
        end
      end
      che_ctx_value = ctx;
      che_sym_value = sym;
      che_cycle = cycle + CHEST_DELAY;
    end

    // SSB symbols 1 and 3 on symbols 3 and 5. The SSB path places its
    // symbols from the slot start and does not follow later slips, so the
    // slope is moved back by the slips taken in the slot before each symbol.
    if (ssb_on && sym == 5 && h_ok[3] && (slot % ssb_every) == 0) begin
      real re2;
      real im2;
      real turn3;
      real turn5;
      correlate(5, 3, 0, re, im);
      ssb_phase_value = pack(re, im);
      correlate(3, 3, tx_n / SSB_LAG_DIV, re, im);
      correlate(5, 5, tx_n / SSB_LAG_DIV, re2, im2);
      turn3 = TWO_PI * real'(slips_at_sym[3]) / real'(SSB_LAG_DIV);
      turn5 = TWO_PI * real'(slips_at_sym[5]) / real'(SSB_LAG_DIV);
      ssb_slope_value = pack(re * $cos(turn3) - im * $sin(turn3) + re2 * $cos(turn5) - im2 * $sin(turn5),
                             re * $sin(turn3) + im * $cos(turn3) + re2 * $sin(turn5) + im2 * $cos(turn5));
      ssb_time_value = 32'(cp_end_rx[3]);
      ssb_cycle = cycle + CHEST_DELAY;
    end

    // Records of this symbol and of DMRS symbol 2
    if (sym >= 3 && h_ok[2]) begin
      read_sym = sym;
      read_dmrs = 2;
      read_ctx = ctx;
      read_cycle = cycle + READ_DELAY;
    end
  endtask

  // Frequency against the truth
  bit     freq_check_on;
  real    freq_bound_hz;
  real    worst_freq_hz;

  function automatic real freq_error_hz();
    logic [31:0] total;
    total = f_true - ctl_ing_nco_freq - trk_freq;
    return real'(s32(total)) * 30.72e6 / TWO32;
  endfunction

  function automatic logic [31:0] hz(real value);
    return 32'($rtoi(value * TWO32 / 30.72e6));
  endfunction

  // Measurement errors per kind against the true residual, read from the
  // engine's result
  real worst_meas_hz[5];
  longint meas_count[5];
  real worst_meas_time[5];
  longint meas_time_count[5];
  real meas_bound_hz[5];

  always @(negedge clk) begin
    if (rst_n && !srst && dut.meas_time_valid && test_name == "open" && slots_seen >= settle_slots) begin
      int  kind;
      real got;
      kind = int'(dut.u_meas.ms_kind);
      got = real'(s32(dut.meas_value)) / 256.0;
      meas_time_count[kind]++;
      if (fabs(got - init_offset) > worst_meas_time[kind]) worst_meas_time[kind] = fabs(got - init_offset);
      check(fabs(got - init_offset) < 0.1, $sformatf("timing measurement of kind %0d: %f samples, expected %0d",
                                                     kind, got, init_offset));
    end
    if (rst_n && !srst && dut.meas_freq_valid && freq_check_on) begin
      int  kind;
      real truth;
      real got;
      kind = int'(dut.u_meas.ms_kind);
      truth = real'(s32(f_true - ctl_ing_nco_freq - u_ingress.u_nco.nco_trk)) * 30.72e6 / TWO32;
      got = real'(s32(dut.meas_value)) * 30.72e6 / TWO32;
      meas_count[kind]++;
      if (fabs(got - truth) > worst_meas_hz[kind]) worst_meas_hz[kind] = fabs(got - truth);
      if (gear_window && kind == 4) begin
        cp_err_sum2 += (got - truth) * (got - truth);
        cp_err_count++;
      end
      if (test_name == "open") begin
        check(fabs(got - truth) < meas_bound_hz[kind], $sformatf(
              "frequency measurement of kind %0d: %0.1f Hz, expected %0.1f Hz", kind, got, truth));
      end
    end
  end

  // Grid placement at a transmitted slot start
  task automatic arm_grid(int offset);
    longint next_slot_rx;
    longint next_slot;
    longint index;
    int     sym;
    // Next slot start on the transmitter's count, then on the receiver's
    index = tx_index - tx_pos;
    sym = tx_sym;
    next_slot = tx_slot;
    while (sym != 0 || index <= tx_index + 200) begin
      index += cp_length(tx_mu, sym) + tx_n;
      sym++;
      if (sym == NSYM) begin
        sym = 0;
        next_slot++;
      end
    end
    next_slot_rx = rx_time + tx_pre + (index - tx_index);
    ctl_grid_start = 1'b1;
    ctl_grid_time = 32'(next_slot_rx + offset);
    ctl_grid_slot = 5'(next_slot % (10 << tx_mu));
    $display("  cycle %0d: grid armed for slot %0d at sample time %0d", cycle, ctl_grid_slot, ctl_grid_time);
    for (int s = 0; s < NSYM; s++) h_ok[s] = 1'b0;
  endtask

  // Test settings
  logic [15:0] rec_hold_phase;
  logic [15:0] rec_hold_window;
  bit     arm_after_reset;
  bit     reset_done;
  longint quiet_until;
  longint run_slots;
  longint slots_seen;
  int     settle_slots;
  int     init_offset;
  longint step_slot;
  real    step_hz;
  real    ramp_hz;
  longint no_ref_from;
  longint no_ref_to;
  longint jump_slot;
  int     jump_size;
  longint reset_slot;
  bit     reset_hard;
  longint drift_turn_slot;

  // Lock gear: the loop's frequency error in every symbol and the CP
  // measurements' error over the same slots, and the lock at slot starts
  longint      gear_from;
  longint      gear_to;
  bit          gear_window;
  real         loop_err_sum2;
  longint      loop_err_count;
  real         cp_err_sum2;
  longint      cp_err_count;
  real         gear_ratio_bound;
  longint      lock_slots;
  longint      lock_expected;
  longint      lock_dropped_at;
  longint      lock_back_at;
  bit          hold_seen;

  always @(negedge clk) begin
    if (rst_n && !srst && trk_freq_update && gear_window) begin
      loop_err_sum2 += freq_error_hz() * freq_error_hz();
      loop_err_count++;
    end
    // HOLD and the lock overlap for one cycle when a reference ends a
    // hold-over, so the lock is checked at slot starts only
    if (rst_n && !srst && trk_hold && sym_slot_start) begin
      hold_seen = 1'b1;
      check(!trk_locked, "lock kept during hold-over");
    end
  end

  // Frequency bound while locked, at every symbol end. A step leaves the
  // lock set until a reference clears it, and the bound waits for the lock
  // to fall and return. The lock may rise only with TRK_DRIFT within its
  // limit.
  real    lock_bound_hz;
  real    worst_locked_hz;
  longint locked_symbols;
  int     lock_first_slot = -1;
  bit     lock_last;
  bit     lock_step_wait;
  bit     lock_gear_switch;
  int     lock_switch_slot = -1;

  // Hold-over bookkeeping
  int          slots_since_ref;
  bit          lost_seen;
  int          lost_at_slots;
  logic [31:0] freq_at_slot[$];
  logic [31:0] drift_at_slot[$];
  longint      unlock_events;
  longint      slips_seen;

  task automatic configure();
    tx_mu = 1;
    run_slots = 30;
    settle_slots = 6;
    init_offset = 0;
    step_slot = -1;
    step_hz = 0.0;
    ramp_hz = 0.0;
    no_ref_from = -1;
    no_ref_to = -1;
    jump_slot = -1;
    jump_size = 0;
    reset_slot = -1;
    reset_hard = 1'b0;
    drift_turn_slot = -1;
    drift_ppm = 0.0;
    walk_on = 1'b0;
    walk_slot = -1;
    gear_from = -1;
    gear_to = -1;
    gear_ratio_bound = 0.0;
    lock_bound_hz = 0.0;
    lock_gear_switch = 1'b0;
    ctl_trk_kf_p = 4'd3;
    ctl_trk_kf_i = 4'd8;
    ctl_trk_kf_l = 4'd0;
    ctl_trk_lock_th = 4'd0;
    chest_on = 1'b1;
    ssb_on = 1'b0;
    ssb_every = 1;
    noise_sigma = 10.0;
    f_true = '0;
    rec_phase_bound = 0.07;
    rec_time_bound = 0.2;
    grid_bound_real = 1.0;
    slot_slips = 0;
    freq_bound_hz = 40.0;
    ctl_trk_freq_en = 1'b1;
    ctl_trk_time_en = 1'b1;
    ctl_trk_phase_en = 1'b1;
    ctl_act_carrier_phase = '0;
    ctl_ing_nco_freq = '0;
    case (test_name)
      "open": begin
        // Loops open: every measurement against a known offset and timing
        ctl_trk_freq_en = 1'b0;
        ctl_trk_time_en = 1'b0;
        ctl_trk_phase_en = 1'b0;
        ctl_act_carrier_phase = 32'(longint'(3.5e9 / 30.72e6 * TWO32));
        f_true = hz(1200.0);
        init_offset = 0;
        ssb_on = 1'b1;
        run_slots = 12;
        settle_slots = 2;
        freq_bound_hz = 1e9;
      end
      "pull_in": begin
        f_true = hz(3000.0);
        ctl_ing_nco_freq = hz(-200.0);
        step_slot = 16;
        step_hz = 1000.0;
        settle_slots = 10;
        run_slots = 32;
      end
      "pull_in_mu0": begin
        tx_mu = 0;
        f_true = hz(2000.0);
        step_slot = 12;
        step_hz = -700.0;
        settle_slots = 8;
        run_slots = 26;
      end
      "drift": begin
        // 3.5 GHz carrier and a sample clock 300 ppm off one way, then the other
        ctl_act_carrier_phase = 32'(longint'(3.5e9 / 30.72e6 * TWO32));
        f_true = hz(500.0);
        drift_ppm = 300.0;
        drift_turn_slot = 18;
        init_offset = 2;
        settle_slots = 8;
        grid_bound_real = 1.25;
        run_slots = 36;
      end
      "ssb": begin
        ctl_act_carrier_phase = 32'(longint'(2.1e9 / 30.72e6 * TWO32));
        chest_on = 1'b0;
        ssb_on = 1'b1;
        ssb_every = 1;
        f_true = hz(-800.0);
        drift_ppm = 30.0;
        ctl_trk_hold = 16'd3;
        settle_slots = 12;
        run_slots = 36;
      end
      "hold": begin
        f_true = hz(300.0);
        ramp_hz = 25.0;
        ctl_trk_hold = 16'd4;
        no_ref_from = 12;
        no_ref_to = 20;
        run_slots = 26;
        freq_bound_hz = 60.0;
      end
      "gear": begin
        // CP correlations three times as noisy as elsewhere. Locked, the CP
        // gains drop 2^-4 and the loop noise should fall 2^-2 or more from
        // the 0.31 of one CP measurement's RMS that the loop shows without
        // the lock, so 0.2 separates the two. A gap without jobs must drop
        // the lock through HOLD, and a step beyond the threshold must drop
        // it at the next DMRS phase.
        noise_sigma = 30.0;
        ctl_act_carrier_phase = 32'(longint'(3.5e9 / 30.72e6 * TWO32));
        f_true = hz(600.0);
        ctl_trk_kf_l = 4'd4;
        ctl_trk_lock_th = 4'd6;
        void'($value$plusargs("KF_L=%d", ctl_trk_kf_l));
        settle_slots = 10;
        gear_from = 10;
        gear_to = 40;
        gear_ratio_bound = 0.2;
        no_ref_from = 40;
        no_ref_to = 43;
        step_slot = 52;
        step_hz = 800.0;
        reset_slot = 60;
        run_slots = 66;
      end
      "lock": begin
        // The recommended settings from a pull-in of 3 kHz, under 100 ppm of
        // drift with slips, and a 1 kHz step: the frequency error must stay
        // within the bound in every symbol that ends while locked, except
        // from the step until the lock has fallen and returned
        ctl_act_carrier_phase = 32'(longint'(3.5e9 / 30.72e6 * TWO32));
        f_true = hz(3000.0);
        ctl_ing_nco_freq = hz(-200.0);
        drift_ppm = 100.0;
        ctl_trk_kf_l = 4'd2;
        ctl_trk_lock_th = 4'd6;
        lock_bound_hz = 240.0;
        step_slot = 16;
        step_hz = 1000.0;
        settle_slots = 10;
        run_slots = 32;
      end
      "lock_acq": begin
        // Acquisition at KF_P 2, KF_I 6 and KF_L 0, then the tracking gains
        // with the lock once LOCK first reads 1, as the specification
        // recommends, with the checks of lock
        ctl_act_carrier_phase = 32'(longint'(3.5e9 / 30.72e6 * TWO32));
        f_true = hz(3000.0);
        ctl_ing_nco_freq = hz(-200.0);
        drift_ppm = 100.0;
        ctl_trk_kf_p = 4'd2;
        ctl_trk_kf_i = 4'd6;
        ctl_trk_kf_l = 4'd0;
        ctl_trk_lock_th = 4'd6;
        lock_bound_hz = 240.0;
        lock_gear_switch = 1'b1;
        step_slot = 16;
        step_hz = 1000.0;
        settle_slots = 10;
        run_slots = 32;
      end
      "unlock": begin
        f_true = hz(400.0);
        ctl_trk_tlimit = 16'd512;
        jump_slot = 10;
        jump_size = 12;
        run_slots = 24;
      end
      "window_wrap": begin
        // Loops open, and the grid walks with the signal one sample per
        // symbol from the middle of slot 3, so that the window timing passes
        // 128 samples, 0x7FFF to 0x8000 in the record, in slot 12. The
        // windows move against the DMRS estimates' own signal, so the
        // estimates are not compared.
        ctl_trk_freq_en = 1'b0;
        ctl_trk_time_en = 1'b0;
        ctl_trk_phase_en = 1'b0;
        walk_slot = 3;
        grid_bound_real = 1.5;
        settle_slots = 2;
        run_slots = 16;
      end
      "srst", "hwreset": begin
        f_true = hz(1500.0);
        ctl_act_carrier_phase = 32'(longint'(3.5e9 / 30.72e6 * TWO32));
        drift_ppm = 50.0;
        reset_slot = 10;
        reset_hard = (test_name == "hwreset");
        run_slots = 28;
      end
      default: $fatal(1, "TEST FAILED: unknown test %s", test_name);
    endcase
    tx_n = (tx_mu == 1) ? 1024 : 2048;
    ctl_act_mu = 1'(tx_mu);
    rec_check_wanted = (test_name != "open") && (walk_slot < 0);
  endtask

  // One reset of the three units, then a grid start at the next slot
  longint after_reset_cycle;
  bit     after_reset_checks;
  int     after_reset_time_meas;
  int     after_reset_freq_meas;

  bit locked_before_reset;

  task automatic do_reset();
    int length;
    length = rnd_range(1, 30);
    $display("  cycle %0d: %s reset of %0d cycles in slot %0d", cycle,
             reset_hard ? "hardware" : "soft", length, slots_seen);
    locked_before_reset = trk_locked;
    read_cycle = -1;
    if (reset_hard) rst_n = 1'b0;
    else srst = 1'b1;
    for (int c = 0; c < length; c++) begin
      @(negedge clk);
      cycle++;
      in_valid = 1'b0;
      che_trk_valid = 1'b0;
      che_trk_dphase_valid = 1'b0;
      ssb_trk_valid = 1'b0;
      eq_trk_rd_en = 1'b0;
      if (cycle % 15 == 0) begin
        // Pairs keep coming from the air and advance the sample time
        send_pair();
        if (reset_hard) rx_time = 0;
      end
    end
    rst_n = 1'b1;
    srst = 1'b0;
    if (reset_hard) rx_time = 0;

    // First cycle after the reset: a record read and an SSB reference. The
    // slope sum lies on the positive real axis, so its angle is exactly zero
    // and the measured timing equals its reference, the cleared timing.
    eq_trk_rd_en = 1'b1;
    eq_trk_rd_ctx = 1'b0;
    eq_trk_rd_sym = 4'd3;
    ssb_trk_valid = 1'b1;
    ssb_trk_phase = 32'h0000_4000;
    ssb_trk_slope = 32'h0000_4000;
    ssb_trk_time = 32'(rx_time);
    after_reset_cycle = cycle + 1;
    after_reset_checks = 1'b1;
    after_reset_time_meas = 0;
    after_reset_freq_meas = 0;
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "pull_in";
    rng_state = 64'hA0761D6478BD642F ^ (longint'(seed) << 16);
    void'(rnd());
    configure();
    $display("tb_tracking: test %s seed %0d, %0d slots at %0d kHz", test_name, seed, run_slots,
             15 << tx_mu);

    gain_re[0] = 1.0;
    gain_im[0] = 0.0;
    gain_re[1] = 0.6;
    gain_im[1] = 0.55;
    cycle = 0;
    checks = 0;
    rx_time = 0;
    tx_index = 0;
    tx_sym = 0;
    tx_slot = 0;
    delay_ref = 0.0;
    delay_ref_index = 0;
    delay_whole = 0;
    cfo_phase = '0;
    che_cycle = -1;
    ssb_cycle = -1;
    read_cycle = -1;
    last_read_cycle = -100;
    other_read_cycle = -100;
    read_collisions = 0;
    chest_reads = 0;
    chest_wait_cycles = 0;
    after_reset_cycle = -100;
    slots_seen = 0;
    worst_grid = 0;
    worst_freq_hz = 0.0;
    worst_rec_phase = 0.0;
    worst_rec_time = 0.0;
    last_ref_cycle = 0;
    slots_since_ref = 0;
    lost_seen = 1'b0;
    lost_at_slots = -1;
    after_reset_checks = 1'b0;
    reset_done = 1'b0;
    arm_after_reset = 1'b0;
    quiet_until = 0;
    inserted = 0;
    deleted = 0;
    windows = 0;
    window_reads = 0;
    timing_differs = 0;
    wrap_reads = 0;
    refs_sent = 0;
    rec_checked = 0;
    rec_exact = 0;
    gear_window = 1'b0;
    loop_err_sum2 = 0.0;
    loop_err_count = 0;
    cp_err_sum2 = 0.0;
    cp_err_count = 0;
    lock_slots = 0;
    lock_expected = 0;
    lock_dropped_at = -1;
    lock_back_at = -1;
    hold_seen = 1'b0;
    unlock_events = 0;
    slips_seen = 0;
    window_open = 1'b0;
    for (int k = 0; k < 5; k++) begin
      worst_meas_hz[k] = 0.0;
      meas_count[k] = 0;
      worst_meas_time[k] = 0.0;
      meas_time_count[k] = 0;
    end
    meas_bound_hz[0] = 0.0;
    meas_bound_hz[1] = 10.0;
    meas_bound_hz[2] = 0.0;
    meas_bound_hz[3] = 40.0;
    meas_bound_hz[4] = 100.0;
    for (int a = 0; a < 2; a++) begin
      last_re[a] = 0.0;
      last_im[a] = 0.0;
    end
    tx_new_symbol();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Noise until the first transmitted slot, with the grid armed for it
    while (slots_seen < run_slots) begin
      @(negedge clk);
      cycle++;
      observe();
      if (errors > 0 && cycle > 50000000) break;
      drive();
    end
    finish();
  end

  // Outputs of the cycle just ended
  longint rx_last_sample_time;
  bit     window_open;

  task automatic observe();
    // Window samples
    if (sym_win_valid) begin
      if (sym_win_first) begin
        win_start_time = longint'(ing_smp_time);
        window_open = 1'b1;
      end
      win_re[0][sym_win_idx] = real'($signed(sym_win_a0[11:0]));
      win_im[0][sym_win_idx] = real'($signed(sym_win_a0[23:12]));
      win_re[1][sym_win_idx] = real'($signed(sym_win_a1[11:0]));
      win_im[1][sym_win_idx] = real'($signed(sym_win_a1[23:12]));
      if (sym_win_last && window_open) begin
        window_open = 1'b0;
        if (sym_win_sym == 4'd0) begin
          for (int s = 0; s < NSYM; s++) h_ok[s] = 1'b0;
        end
        window_done(int'(sym_win_slot), int'(sym_win_sym), sym_win_ctx);
      end
    end

    // Slots: contexts, frequency and hold-over checks
    // A slip taken with the slot start moves the slot's later symbols too
    if (sym_slot_start) slot_slips = 0;
    if (sym_slip_take) slot_slips += sym_slip_take_late ? 1 : -1;
    if (sym_slot_start) begin
      slots_seen++;
      gear_window = (gear_from >= 0) && (slots_seen >= gear_from) && (slots_seen < gear_to);
      if (gear_window) begin
        lock_expected++;
        if (trk_locked) lock_slots++;
      end
      if (gear_from >= 0 && step_hz == 0.0 && step_slot >= 0 && slots_seen > step_slot) begin
        if (!trk_locked && lock_dropped_at < 0) lock_dropped_at = slots_seen;
        if (trk_locked && lock_dropped_at >= 0 && lock_back_at < 0) lock_back_at = slots_seen;
      end
      ctl_slot_ctx = ~ctl_slot_ctx;
      slots_since_ref++;
      freq_at_slot.push_back(trk_freq);
      drift_at_slot.push_back(trk_drift);
      if (slots_seen % 4 == 0) begin
        $display("  slot %0d: freq error %0.1f Hz, drift %0d, time %0d/256, tdrift %0d, slips %0d, windows %0d",
                 slots_seen, freq_error_hz(), s32(trk_drift), s32(trk_time), s32(trk_tdrift), trk_slips, windows);
      end
      if (freq_check_on) begin
        if (fabs(freq_error_hz()) > worst_freq_hz) worst_freq_hz = fabs(freq_error_hz());
        check(fabs(freq_error_hz()) <= freq_bound_hz, $sformatf(
              "frequency error %0.1f Hz at slot %0d", freq_error_hz(), slots_seen));
      end
    end
    // Lock rule and the frequency bound while locked
    if (!rst_n || srst) begin
      lock_last = 1'b0;
    end else begin
      if (trk_locked && !lock_last && (ctl_trk_kf_l != 4'd0 || lock_gear_switch)) begin
        if (lock_first_slot < 0) lock_first_slot = slots_seen;
      end
      if (trk_locked && !lock_last && ctl_trk_kf_l != 4'd0) begin
        check(s32(trk_drift) >= -(512 << ctl_trk_lock_th) / 64 &&
              s32(trk_drift) < (512 << ctl_trk_lock_th) / 64, $sformatf(
              "lock rose in slot %0d with TRK_DRIFT %0d", slots_seen, s32(trk_drift)));
      end
      lock_last = trk_locked;
      if (lock_gear_switch && trk_locked && lock_switch_slot < 0) begin
        lock_switch_slot = slots_seen;
        ctl_trk_kf_p = 4'd3;
        ctl_trk_kf_i = 4'd8;
        ctl_trk_kf_l = 4'd2;
        $display("  cycle %0d: tracking gains with the lock from slot %0d", cycle, slots_seen);
      end
      if (lock_step_wait && !trk_locked) lock_step_wait = 1'b0;
      if (lock_bound_hz > 0.0 && trk_freq_update && trk_locked && !lock_step_wait) begin
        locked_symbols++;
        if (fabs(freq_error_hz()) > worst_locked_hz) worst_locked_hz = fabs(freq_error_hz());
        check(fabs(freq_error_hz()) <= lock_bound_hz, $sformatf(
              "slot %0d: frequency error %0.1f Hz while locked, bound %0.0f", slots_seen,
              freq_error_hz(), lock_bound_hz));
      end
    end
    if (trk_unlock_ev) unlock_events++;
    if (trk_slip_req) slips_seen++;
    if (trk_lost_ev) begin
      lost_seen = 1'b1;
      lost_at_slots = slots_since_ref;
    end

    // First cycles after a reset: outputs cleared, the read returns zero and
    // the reference is taken
    if (after_reset_checks && cycle == after_reset_cycle) begin
      check(trk_rec_phase == 16'd0 && trk_rec_window == 16'd0, "record read after the reset is not zero");
      check(trk_freq == '0 && trk_drift == '0 && trk_tdrift == '0 && trk_slips == '0 && !trk_lost
            && !trk_hold && !trk_unlock && !trk_locked, "tracking state not cleared by the reset");
    end
    if (after_reset_checks && cycle >= after_reset_cycle && cycle < after_reset_cycle + 60) begin
      if (dut.meas_time_valid) after_reset_time_meas++;
      if (dut.meas_freq_valid) after_reset_freq_meas++;
    end
    if (after_reset_checks && cycle == after_reset_cycle + 60) begin
      check(after_reset_time_meas == 1 && after_reset_freq_meas == 1, $sformatf(
            "SSB reference in the first cycle after the reset: %0d timing and %0d frequency measurements, expected 1 each",
            after_reset_time_meas, after_reset_freq_meas));
      check(trk_drift != '0, "SSB phase in the first cycle after the reset did not reach TRK_DRIFT");
      // A zero timing error leaves the timing and its drift exactly at zero
      check(trk_time == '0 && trk_tdrift == '0, $sformatf(
            "SSB slope of angle zero after the reset moved TRK_TIME to %0d and TRK_TDRIFT to %0d",
            s32(trk_time), s32(trk_tdrift)));
      after_reset_checks = 1'b0;
    end
  endtask

  // Inputs of the next cycle
  task automatic drive();
    ctl_grid_start = 1'b0;
    ctl_slip_req = 1'b0;
    in_valid = 1'b0;
    che_trk_valid = 1'b0;
    che_trk_dphase_valid = 1'b0;
    ssb_trk_valid = 1'b0;
    eq_trk_rd_en = 1'b0;

    // Checks once settled, and again some slots after each step, jump or reset
    freq_check_on = (slots_seen >= settle_slots) && (slots_seen >= quiet_until);
    rec_check_on = freq_check_on && rec_check_wanted;
    grid_check_on = freq_check_on && (test_name != "open");
    ctl_slot_job = !(no_ref_from >= 0 && slots_seen >= no_ref_from && slots_seen < no_ref_to);
    if (no_ref_from >= 0 && slots_seen >= no_ref_from && slots_seen < no_ref_to + settle_slots) begin
      freq_check_on = 1'b0;
      rec_check_on = 1'b0;
      grid_check_on = 1'b0;
    end

    // Record reads, two cycles in a row, data one cycle later. The port
    // carries the window timing of each record, which must match the model
    // exactly.
    if (read_cycle == cycle) begin
      eq_trk_rd_en = 1'b1;
      eq_trk_rd_ctx = read_ctx;
      eq_trk_rd_sym = 4'(read_sym);
    end else if (read_cycle + 1 == cycle) begin
      eq_trk_rd_en = 1'b1;
      eq_trk_rd_ctx = read_ctx;
      eq_trk_rd_sym = 4'(read_dmrs);
      rec_hold_phase = trk_rec_phase;
      rec_hold_window = trk_rec_window;
      check_window_read(read_ctx, read_sym, trk_rec_window);
    end else if (read_cycle + 2 == cycle) begin
      int plain;
      check_window_read(read_ctx, read_dmrs, trk_rec_window);
      plain = s16(rec_hold_window) - s16(trk_rec_window);
      if (plain > 32767 || plain < -32768) wrap_reads++;
      check_records(read_sym, read_dmrs, rec_hold_phase, rec_hold_window, trk_rec_phase, trk_rec_window);
    end

    // Other equalizer reads of random records, two cycles in a row and at
    // least eleven cycles apart like the equalizer's own, so that the
    // engine's record reads have to wait for the port
    if (other_read_cycle + 1 == cycle) begin
      eq_trk_rd_en = 1'b1;
      eq_trk_rd_sym = 4'(rnd_range(0, NSYM - 1));
    end else if (!eq_trk_rd_en && cycle > last_read_cycle + 11 && cycle > after_reset_cycle + 4
                 && (read_cycle < cycle - 13 || read_cycle > cycle + 13) && rnd_range(0, 15) == 0) begin
      eq_trk_rd_en = 1'b1;
      eq_trk_rd_ctx = 1'(rnd_range(0, 1));
      eq_trk_rd_sym = 4'(rnd_range(0, NSYM - 1));
      other_read_cycle = cycle;
    end
    if (eq_trk_rd_en) last_read_cycle = cycle;
    drive_chest_read();

    // References
    if (che_cycle == cycle) begin
      che_trk_valid = 1'b1;
      che_trk_slope = che_slope_value;
      che_trk_ctx = che_ctx_value;
      che_trk_sym = 4'(che_sym_value);
      che_trk_dphase_valid = che_dphase_on;
      che_trk_dphase = che_dphase_value;
      che_trk_dsym_prev = 4'd2;
      last_ref_cycle = cycle;
      slots_since_ref = 0;
      refs_sent++;
    end
    if (ssb_cycle == cycle) begin
      ssb_trk_valid = 1'b1;
      ssb_trk_phase = ssb_phase_value;
      ssb_trk_slope = ssb_slope_value;
      ssb_trk_time = ssb_time_value;
      last_ref_cycle = cycle;
      slots_since_ref = 0;
      refs_sent++;
    end

    // Events of the run
    if (slots_seen == step_slot && step_hz != 0.0) begin
      quiet_until = slots_seen + settle_slots;
      f_true = f_true + hz(step_hz);
      lock_step_wait = 1'b1;
      $display("  cycle %0d: frequency step of %0.0f Hz", cycle, step_hz);
      step_hz = 0.0;
    end
    if (slots_seen == jump_slot && jump_size != 0) begin
      quiet_until = slots_seen + settle_slots;
      delay_ref += real'(jump_size);
      $display("  cycle %0d: timing jump of %0d samples", cycle, jump_size);
      jump_size = 0;
    end
    if (walk_slot >= 0 && slots_seen == walk_slot && sym_sym == 4'd7 && !walk_on) begin
      walk_on = 1'b1;
      $display("  cycle %0d: signal and grid walk one sample per symbol from slot %0d", cycle, slots_seen);
    end
    if (walk_on && sym_sym_end) begin
      ctl_slip_req = 1'b1;
      ctl_slip_late = 1'b1;
    end
    if (slots_seen == drift_turn_slot) begin
      quiet_until = slots_seen + settle_slots;
      set_drift(-drift_ppm);
      drift_turn_slot = -1;
      $display("  cycle %0d: sample clock drift now %0.0f ppm", cycle, drift_ppm);
    end
    if (slots_seen == reset_slot && !reset_done && sym_sym == 4'd6 && cycle % 15 == 7) begin
      reset_done = 1'b1;
      quiet_until = slots_seen + settle_slots + 2;
      do_reset();
      arm_after_reset = 1'b1;
      return;
    end
    if (arm_after_reset && cycle > after_reset_cycle + 80) begin
      arm_after_reset = 1'b0;
      arm_grid(0);
    end

    // Pairs every fifteen cycles, and the grid armed for the first slot
    if (cycle % 15 == 0) begin
      if (cycle < 15 * LEAD + 15) begin
        in_valid = 1'b1;
        in_a0_i = to16(noise_sigma * gauss());
        in_a0_q = to16(noise_sigma * gauss());
        in_a1_i = to16(noise_sigma * gauss());
        in_a1_q = to16(noise_sigma * gauss());
        rx_time++;
      end else begin
        if (ramp_hz != 0.0 && tx_pos == 0 && tx_sym == 0) f_true = f_true + hz(ramp_hz / 1.0);
        send_pair();
      end
    end
    if (cycle == 20) begin
      ctl_grid_start = 1'b1;
      ctl_grid_time = 32'(LEAD + init_offset);
      ctl_grid_slot = 5'd0;
    end
  endtask

  task automatic finish();
    string names[5];
    names[0] = "DMRS slope";
    names[1] = "DMRS phase";
    names[2] = "SSB slope";
    names[3] = "SSB phase";
    names[4] = "CP correlation";

    // Outcomes by test
    if (rec_checked < 20 && rec_check_wanted) fail($sformatf("only %0d record checks", rec_checked));
    check(read_collisions >= 10, $sformatf("only %0d engine record reads met an equalizer read",
                                           read_collisions));
    check(chest_reads >= 10, $sformatf("only %0d chest record reads compared", chest_reads));
    if (test_name == "open") begin
      check(meas_count[1] >= 5 && meas_count[3] >= 5 && meas_count[4] >= 50, "too few frequency measurements");
      check(meas_time_count[0] >= 5 && meas_time_count[2] >= 5, "too few timing measurements");
      check(rec_exact >= 50, "too few record read-backs");
    end
    if (test_name == "drift") begin
      check(slips_seen >= 30, $sformatf("only %0d slips under drift", slips_seen));
    end
    if (test_name == "ssb") begin
      check(meas_count[3] >= 5, "too few SSB phase measurements");
      check(!trk_lost && !lost_seen, "SSB references every second slot must keep tracking");
    end
    if (test_name == "hold") begin
      check(lost_seen, "tracking lost was not raised");
      check(lost_at_slots == int'(ctl_trk_hold) + 1, $sformatf(
            "tracking lost after %0d slots without a reference, expected %0d", lost_at_slots,
            ctl_trk_hold + 1));
      check(!trk_lost, "tracking lost still set after references came back");
      // Without references the frequency follows the drift exactly, symbol by symbol
      for (int s = int'(no_ref_from) + 2; s < int'(no_ref_to) - 1; s++) begin
        logic [31:0] moved;
        logic [31:0] drift_then;
        moved = freq_at_slot[s+1] - freq_at_slot[s];
        drift_then = drift_at_slot[s];
        check(moved == 32'(NSYM) * drift_then, $sformatf(
              "hold-over slot %0d: frequency moved by %0d, drift %0d per symbol", s, s32(moved),
              s32(drift_then)));
      end
      begin
        logic [31:0] learned;
        learned = drift_at_slot[no_ref_from+2];
        check(learned != 32'd0, "no drift was learned before the hold-over");
      end
    end
    if (test_name == "gear") begin
      real cp_rms;
      real loop_rms;
      cp_rms = (cp_err_count > 0) ? $sqrt(cp_err_sum2 / real'(cp_err_count)) : 0.0;
      loop_rms = (loop_err_count > 0) ? $sqrt(loop_err_sum2 / real'(loop_err_count)) : 0.0;
      $display("tb_tracking: slots %0d to %0d, CP measurement RMS error %0.1f Hz over %0d, loop RMS error %0.1f Hz over %0d symbols, ratio %0.3f against %0.3f",
               gear_from, gear_to - 1, cp_rms, cp_err_count, loop_rms, loop_err_count,
               (cp_rms > 0.0) ? loop_rms / cp_rms : 0.0, gear_ratio_bound);
      $display("tb_tracking: locked at %0d of %0d slot starts, lock dropped at slot %0d and back at slot %0d after the step",
               lock_slots, lock_expected, lock_dropped_at, lock_back_at);
      check(cp_err_count >= 200 && loop_err_count >= 200, "too few symbols for the loop noise");
      check(loop_rms <= gear_ratio_bound * cp_rms, $sformatf(
            "loop RMS error %0.1f Hz above %0.2f of the CP measurement RMS %0.1f Hz", loop_rms,
            gear_ratio_bound, cp_rms));
      check(lock_slots == lock_expected, "lock not held at every slot start once settled");
      check(hold_seen, "the gap without jobs did not reach hold-over");
      check(lock_dropped_at >= step_slot && lock_dropped_at <= step_slot + 2, $sformatf(
            "lock dropped at slot %0d after the step in slot %0d", lock_dropped_at, step_slot));
      check(lock_back_at > lock_dropped_at && lock_back_at <= step_slot + 8, $sformatf(
            "lock back at slot %0d after the step in slot %0d", lock_back_at, step_slot));
    end
    if (test_name == "gear") begin
      check(locked_before_reset, "no lock set before the reset");
    end
    if (test_name == "unlock") begin
      check(unlock_events >= 1, "timing unlock was not raised");
      check(!trk_unlock, "timing still unlocked at the end");
    end
    if (test_name == "pull_in" || test_name == "pull_in_mu0") begin
      check(worst_freq_hz <= freq_bound_hz, "pull-in missed");
    end

    $display("tb_tracking: %0d windows, %0d references, %0d record checks, %0d slips, %0d inserted and %0d dropped pairs",
             windows, refs_sent, rec_checked, slips_seen, inserted, deleted);
    if (lock_bound_hz > 0.0) begin
      $display("tb_tracking: lock first at slot %0d, %0d symbols ended while locked, worst error %0.1f Hz against %0.0f",
               lock_first_slot, locked_symbols, worst_locked_hz, lock_bound_hz);
      check(lock_first_slot >= 0 && lock_first_slot <= settle_slots, "no lock by the end of settling");
      check(locked_symbols > 14 * (run_slots - settle_slots) / 2, "locked for less than half of the settled symbols");
    end
    $display("tb_tracking: worst frequency error %0.1f Hz once settled, final %0.1f Hz", worst_freq_hz,
             freq_error_hz());
    $display("tb_tracking: worst record phase error %0.4f rad (symbol %0d), timing %0.3f samples (symbol %0d)",
             worst_rec_phase, rec_phase_sym, worst_rec_time, rec_time_sym);
    if (rec_exact > 0) $display("tb_tracking: %0d record pairs read back against the carrier phase", rec_exact);
    $display("tb_tracking: %0d engine record reads waited for an equalizer read", read_collisions);
    $display("tb_tracking: %0d chest record reads compared, %0d cycles waited for the port", chest_reads,
             chest_wait_cycles);
    $display("tb_tracking: %0d DMRS window timing differences checked, %0d across slips, worst %0.3f samples from the grid's move",
             window_checked, window_slipped, worst_window);
    $display("tb_tracking: %0d equalizer reads of the window timing, %0d of records whose timing differs, %0d pairs across the 16-bit wrap",
             window_reads, timing_differs, wrap_reads);
    check(window_reads >= 40, $sformatf("only %0d equalizer reads of the window timing", window_reads));
    if (test_name == "drift" || test_name == "window_wrap") begin
      check(timing_differs >= 10, $sformatf("only %0d records whose timing and window timing differ",
                                            timing_differs));
    end
    if (test_name == "window_wrap") begin
      check(wrap_reads >= 3, $sformatf("only %0d record pairs across the 16-bit wrap", wrap_reads));
    end
    if (test_name == "drift") check(window_slipped > 0, "no DMRS window timing difference checked across a slip");
    $display("tb_tracking: worst grid offset %0d samples once settled, %0d unlock events",
             worst_grid, unlock_events);
    for (int k = 0; k < 5; k++) begin
      if (meas_count[k] > 0) begin
        $display("tb_tracking: %s, %0d frequency measurements, worst error %0.1f Hz once settled",
                 names[k], meas_count[k], worst_meas_hz[k]);
      end
      if (meas_time_count[k] > 0) begin
        $display("tb_tracking: %s, %0d timing measurements, worst error %0.3f samples",
                 names[k], meas_time_count[k], worst_meas_time[k]);
      end
    end
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED %s seed %0d: %0d checks", test_name, seed, checks);
    $finish;
  endtask

  // Window timing, modelled from the slips the grid takes and the drift
  // steps at symbol ends, and its value at every CP end of a job. The
  // timing TRK_TIME at the same CP end, saturated to 16 bits, is the
  // record's timing field, kept to count the records in which the two differ.
  longint win_model = 0;
  logic [15:0] win_rec[2][NSYM];
  logic [15:0] time_rec[2][NSYM];
  bit          rec_written[2][NSYM];
  longint      window_reads;
  longint      timing_differs;
  longint      wrap_reads;

  function automatic logic [15:0] saturate16(logic [31:0] value);
    if (s32(value) > 32767) return 16'h7FFF;
    if (s32(value) < -32768) return 16'h8000;
    return value[15:0];
  endfunction

  always @(posedge clk) begin
    if (!rst_n || srst || sym_grid_started) begin
      win_model <= 0;
    end else begin
      win_model <= win_model +
          ((sym_sym_end && sym_grid_run && ctl_trk_time_en) ? longint'(s32(trk_tdrift)) : 0) +
          (!sym_slip_take ? 0 : sym_slip_take_late ? 65536 : -65536);
    end
    if (!rst_n || srst) begin
      for (int c = 0; c < 2; c++) begin
        for (int s = 0; s < NSYM; s++) rec_written[c][s] <= 1'b0;
      end
    end else if (sym_cp_end && sym_cp_end_job) begin
      win_rec[sym_cp_end_ctx][sym_cp_end_sym] <= 16'(win_model >>> 8);
      time_rec[sym_cp_end_ctx][sym_cp_end_sym] <= saturate16(trk_time);
      rec_written[sym_cp_end_ctx][sym_cp_end_sym] <= 1'b1;
    end
  end

  // Compare an equalizer read of a record with the model's window timing
  task automatic check_window_read(logic [0:0] ctx, int sym, logic [15:0] got);
    logic [15:0] want;
    want = rec_written[ctx][sym] ? win_rec[ctx][sym] : 16'd0;
    window_reads++;
    if (rec_written[ctx][sym] && time_rec[ctx][sym] != want) timing_differs++;
    check(got == want, $sformatf(
          "equalizer read of record %0d/%0d gave %0d, the model's window timing %0d (timing record %0d)",
          ctx, sym, s16(got), s16(want), s16(time_rec[ctx][sym])));
  endtask

  // Chest reads of the window timing: granted in a cycle, the word in the
  // next one. A read is compared with the model's word for that record,
  // unless a CP end may have rewritten it since.
  logic    che_rec_granted = 1'b0;
  longint  last_cp_end_cycle = -100;
  logic [15:0] che_rec_expect;
  longint  che_rec_from;
  longint  che_rec_at = -1;
  logic [0:0] che_rec_next_ctx;
  logic [3:0] che_rec_next_sym;
  longint  chest_reads;
  longint  chest_wait_cycles;

  always @(posedge clk) begin
    che_rec_granted <= rst_n && !srst && che_rec_req && trk_che_rec_gnt;
    if (rst_n && !srst && che_rec_req && !trk_che_rec_gnt) chest_wait_cycles <= chest_wait_cycles + 1;
    if (sym_cp_end) last_cp_end_cycle <= cycle;
  end

  task automatic drive_chest_read();
    if (!rst_n || srst) begin
      che_rec_req = 1'b0;
    end else if (che_rec_granted) begin
      if (last_cp_end_cycle < che_rec_from - 1) begin
        chest_reads++;
        check(trk_che_rec_window == che_rec_expect, $sformatf(
              "chest read of record %0d/%0d gave window timing %0d, the model %0d", che_rec_ctx,
              che_rec_sym, s16(trk_che_rec_window), s16(che_rec_expect)));
      end
      che_rec_req = 1'b0;
    end else if (!che_rec_req && read_cycle >= 0 && read_cycle + 2 == cycle) begin
      // Ask a few cycles later, so that some reads meet the others
      che_rec_at = cycle + rnd_range(1, 24);
      che_rec_expect = win_rec[read_ctx][read_sym];
      che_rec_from = read_cycle;
      che_rec_next_ctx = read_ctx;
      che_rec_next_sym = 4'(read_sym);
    end else if (!che_rec_req && che_rec_at == cycle) begin
      che_rec_req = 1'b1;
      che_rec_ctx = che_rec_next_ctx;
      che_rec_sym = che_rec_next_sym;
    end
  endtask

  // Engine reads that meet an equalizer read
  always @(posedge clk) begin
    if (rst_n && !srst && eq_trk_rd_en && dut.u_meas.rec_rd_en) read_collisions++;
  end

  // Cycle watchdog
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles > longint'(run_slots + 4) * 15 * 30720 + 100000) begin
      $fatal(1, "TEST FAILED: watchdog at cycle %0d", watchdog_cycles);
    end
  end

endmodule
