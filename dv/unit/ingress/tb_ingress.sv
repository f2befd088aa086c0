// Ingress unit testbench

module tb_ingress;

  // Model limits and latencies of the unit
  localparam int FIFO_DEPTH = 16;
  localparam int DRAIN_GAP = 8;
  localparam int LAT_OUT = 13;
  localparam int LAT_DC = 5;
  localparam int LAT_PWR = 9;
  localparam int DC_FRAC = 16;
  localparam int IQ_MAX = 2047;
  localparam int IQ_MIN = -2048;
  localparam real SINE_ERR = 2.6 / 32768.0;
  localparam real TWO_PI = 6.283185307179586;

  // Clock, reset and DUT
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        srst = 1'b0;
  logic        in_valid = 1'b0;
  logic [15:0] in_a0_i = '0;
  logic [15:0] in_a0_q = '0;
  logic [15:0] in_a1_i = '0;
  logic [15:0] in_a1_q = '0;
  logic [ 3:0] ctl_ing_dc_shift = 4'd8;
  logic        ctl_ing_dc_freeze = 1'b0;
  logic [ 2:0] ctl_ing_gain = 3'd0;
  logic [ 4:0] ctl_ing_pwr_log2 = 5'd4;
  logic [31:0] ctl_ing_nco_freq = '0;
  logic [31:0] ctl_act_carrier_phase = '0;
  logic [31:0] trk_freq = '0;
  logic        trk_freq_update = 1'b0;

  wire         ing_smp_valid;
  wire  [23:0] ing_smp_a0;
  wire  [23:0] ing_smp_a1;
  wire  [31:0] ing_smp_time;
  wire  [15:0] ing_smp_carrier;
  wire  [31:0] ing_time;
  wire         ing_overrun;
  wire  [31:0] ing_drops;
  wire  [31:0] ing_dc_est0;
  wire  [31:0] ing_dc_est1;
  wire  [31:0] ing_pwr0;
  wire  [31:0] ing_pwr1;
  wire  [15:0] ing_clip0;
  wire  [15:0] ing_clip1;
  wire         ing_pwr_ready;

  always #1 clk = ~clk;

  rfl_ingress dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .in_valid         (in_valid),
      .in_a0_i          (in_a0_i),
      .in_a0_q          (in_a0_q),
      .in_a1_i          (in_a1_i),
      .in_a1_q          (in_a1_q),
      .ctl_ing_dc_shift (ctl_ing_dc_shift),
      .ctl_ing_dc_freeze(ctl_ing_dc_freeze),
      .ctl_ing_gain     (ctl_ing_gain),
      .ctl_ing_pwr_log2 (ctl_ing_pwr_log2),
      .ctl_ing_nco_freq (ctl_ing_nco_freq),
      .ctl_act_carrier_phase(ctl_act_carrier_phase),
      .trk_freq         (trk_freq),
      .trk_freq_update  (trk_freq_update),
      .ing_smp_valid    (ing_smp_valid),
      .ing_smp_a0       (ing_smp_a0),
      .ing_smp_a1       (ing_smp_a1),
      .ing_smp_time     (ing_smp_time),
      .ing_smp_carrier  (ing_smp_carrier),
      .ing_time         (ing_time),
      .ing_overrun      (ing_overrun),
      .ing_drops        (ing_drops),
      .ing_dc_est0      (ing_dc_est0),
      .ing_dc_est1      (ing_dc_est1),
      .ing_pwr0         (ing_pwr0),
      .ing_pwr1         (ing_pwr1),
      .ing_clip0        (ing_clip0),
      .ing_clip1        (ing_clip1),
      .ing_pwr_ready    (ing_pwr_ready)
  );

  // Random numbers, xorshift so that a seed gives the same run everywhere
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

  // Model of the unit
  typedef struct {
    logic [15:0] comp[4];
    logic [31:0] stamp;
    logic [31:0] carrier;
  } pair_t;

  typedef struct {
    longint    cycle;
    logic [31:0] stamp;
    logic [31:0] carrier;
    real       expect_val[4];
    real       bound[4];
    int        dcx[4];
    int        gain;
  } out_t;

  typedef struct {
    longint cycle;
    longint value[4];
  } dc_update_t;

  typedef struct {
    longint      cycle;
    logic [31:0] pwr[2];
    logic [15:0] clip[2];
  } pwr_update_t;

  pair_t       m_fifo[$];
  out_t        m_out[$];
  dc_update_t  m_dc_pending[$];
  pwr_update_t m_pwr_pending[$];
  int          m_gap;
  logic [31:0] m_time;
  logic [31:0] m_drops;
  logic        m_overrun;
  longint      m_dc[4];
  longint      m_dc_seen[4];
  logic [31:0] m_phase;
  logic [31:0] m_trk;
  logic [31:0] m_carrier;
  longint      m_pwr_sum[2];
  int          m_pwr_clip[2];
  int          m_pwr_count;
  int          m_pwr_log2;
  int          m_pwr_setting;
  logic [31:0] m_pwr_seen[2];
  logic [15:0] m_clip_seen[2];
  longint      m_drop_total;
  longint      m_accept_total;

  // Statistics
  longint      cycle;
  longint      checks;
  int          errors;
  longint      outputs_seen;
  longint      windows_seen;
  longint      freq_changes;
  longint      trk_updates;
  longint      carrier_changes;
  real         worst_excess;
  real         worst_phase;
  real         worst_rel;

  task automatic fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 10) begin
      $fatal(1, "TEST FAILED: too many errors");
    end
  endtask

  task automatic check_eq(string what, longint got, longint want);
    checks++;
    if (got != want) begin
      fail($sformatf("%s got %0d expected %0d", what, got, want));
    end
  endtask

  function automatic int sext16(logic [15:0] value);
    return int'($signed(value));
  endfunction

  function automatic int sext12(logic [11:0] value);
    return int'($signed(value));
  endfunction

  function automatic int sat16(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function automatic real fabs(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real clamp_iq(real value);
    if (value > IQ_MAX) return real'(IQ_MAX);
    if (value < IQ_MIN) return real'(IQ_MIN);
    return value;
  endfunction

  function automatic longint floor_shift(longint value, int shift);
    return value >>> shift;
  endfunction

  task automatic model_clear_datapath();
    m_fifo.delete();
    m_gap = 0;
    m_phase = '0;
    m_trk = '0;
    for (int k = 0; k < 4; k++) m_dc[k] = 0;
    m_pwr_count = 0;
    m_pwr_log2 = 0;
    m_pwr_setting = 0;
    m_drops = '0;
    m_overrun = 1'b0;
  endtask

  // Drop events that a reset at the end of this cycle cancels
  task automatic model_cancel_after(longint last_cycle);
    while (m_out.size() > 0 && m_out[$].cycle > last_cycle) void'(m_out.pop_back());
    while (m_dc_pending.size() > 0 && m_dc_pending[$].cycle > last_cycle)
      void'(m_dc_pending.pop_back());
    while (m_pwr_pending.size() > 0 && m_pwr_pending[$].cycle > last_cycle)
      void'(m_pwr_pending.pop_back());
  endtask

  task automatic model_hard_reset();
    model_clear_datapath();
    model_cancel_after(-1);
    m_time = '0;
    m_carrier = '0;
    for (int k = 0; k < 4; k++) m_dc_seen[k] = 0;
    for (int a = 0; a < 2; a++) begin
      m_pwr_seen[a]  = '0;
      m_clip_seen[a] = '0;
    end
  endtask

  // One pair leaving the FIFO in cycle n with the settings of that cycle
  task automatic model_drain(pair_t pair, longint n);
    int         shift;
    int         log2_eff;
    int         gain;
    int         x[4];
    int         dcx[4];
    real        dcf[4];
    dc_update_t update;
    out_t       item;
    real        theta;
    real        scale;
    longint     square[2];
    bit         clip[2];

    shift = (ctl_ing_dc_shift < 4) ? 4 : int'(ctl_ing_dc_shift);
    log2_eff = (ctl_ing_pwr_log2 < 4) ? 4 : (ctl_ing_pwr_log2 > 20) ? 20 : int'(ctl_ing_pwr_log2);
    gain = int'(ctl_ing_gain);

    // DC removal with the estimate ahead of this pair
    for (int k = 0; k < 4; k++) begin
      longint diff;
      longint step;
      x[k] = sext16(pair.comp[k]);
      // x - dc with the estimate rounded to 2^-4, and its integer part for
      // the power squares
      begin
        longint fine;
        fine = (longint'(x[k]) <<< 4) - floor_shift(m_dc[k] + (longint'(1) <<< (DC_FRAC - 5)), DC_FRAC - 4);
        if (fine > 524287) fine = 524287;
        if (fine < -524288) fine = -524288;
        dcf[k] = real'(fine) / 16.0;
        dcx[k] = int'(floor_shift(fine, 4));
      end
      diff = (longint'(x[k]) <<< DC_FRAC) - m_dc[k];
      if (diff > 0) begin
        step = (diff + (longint'(1) <<< shift) - 1) >>> shift;
      end else begin
        step = diff >>> shift;
      end
      if (!ctl_ing_dc_freeze) m_dc[k] = m_dc[k] + step;
      update.value[k] = m_dc[k];
    end
    update.cycle = n + LAT_DC;
    m_dc_pending.push_back(update);

    // Power window
    for (int a = 0; a < 2; a++) begin
      square[a] = longint'(dcx[2*a]) * dcx[2*a] + longint'(dcx[2*a+1]) * dcx[2*a+1];
      clip[a] = 1'b0;
      for (int k = 2 * a; k < 2 * a + 2; k++) begin
        if (x[k] == 32767 || x[k] == -32768) clip[a] = 1'b1;
      end
    end
    if (m_pwr_count == 0 || int'(ctl_ing_pwr_log2) != m_pwr_setting) begin
      m_pwr_count = 0;
      m_pwr_log2 = log2_eff;
      m_pwr_setting = int'(ctl_ing_pwr_log2);
      for (int a = 0; a < 2; a++) begin
        m_pwr_sum[a]  = 0;
        m_pwr_clip[a] = 0;
      end
    end
    for (int a = 0; a < 2; a++) begin
      m_pwr_sum[a] += square[a];
      if (clip[a] && m_pwr_clip[a] < 65535) m_pwr_clip[a]++;
    end
    m_pwr_count++;
    if (m_pwr_count == (1 << m_pwr_log2)) begin
      pwr_update_t publish;
      publish.cycle = n + LAT_PWR;
      for (int a = 0; a < 2; a++) begin
        publish.pwr[a]  = 32'(m_pwr_sum[a] >> m_pwr_log2);
        publish.clip[a] = 16'(m_pwr_clip[a]);
      end
      m_pwr_pending.push_back(publish);
      m_pwr_count = 0;
    end

    // Derotation by the accumulated phase, then the gain; the increment is
    // NCO_FREQ plus the loop word taken at its last update
    theta = TWO_PI * real'(m_phase) / 4294967296.0;
    m_phase = m_phase + ctl_ing_nco_freq + m_trk;
    scale = real'(1 << gain) / 16.0;
    for (int a = 0; a < 2; a++) begin
      real re;
      real im;
      real err;
      re = dcf[2*a] * $cos(theta) + dcf[2*a+1] * $sin(theta);
      im = dcf[2*a+1] * $cos(theta) - dcf[2*a] * $sin(theta);
      err = ((fabs(dcf[2*a]) + fabs(dcf[2*a+1])) * SINE_ERR) * scale;
      item.expect_val[2*a] = clamp_iq(re * scale);
      item.expect_val[2*a+1] = clamp_iq(im * scale);
      item.bound[2*a] = 0.5 + err + 1.0e-9;
      item.bound[2*a+1] = 0.5 + err + 1.0e-9;
    end
    for (int k = 0; k < 4; k++) item.dcx[k] = dcx[k];
    item.gain = gain;
    item.cycle = n + LAT_OUT;
    item.stamp = pair.stamp;
    item.carrier = pair.carrier;
    m_out.push_back(item);
  endtask

  // One cycle of the model, with the inputs the DUT samples at the next edge
  task automatic model_step(longint n);
    bit drain;
    bit push;
    bit drop;

    if (!rst_n) begin
      model_hard_reset();
      return;
    end
    drop = 1'b0;
    if (srst) begin
      model_clear_datapath();
      model_cancel_after(n);
      for (int k = 0; k < 4; k++) m_dc_seen[k] = 0;
      for (int a = 0; a < 2; a++) begin
        m_pwr_seen[a]  = '0;
        m_clip_seen[a] = '0;
      end
    end else begin
      drain = (m_fifo.size() > 0) && (m_gap == 0);
      push = in_valid && (m_fifo.size() < FIFO_DEPTH);
      drop = in_valid && (m_fifo.size() == FIFO_DEPTH);
      if (drain) begin
        model_drain(m_fifo.pop_front(), n);
        m_gap = DRAIN_GAP - 1;
      end else if (m_gap > 0) begin
        m_gap--;
      end
      if (push) begin
        pair_t pair;
        pair.comp[0] = in_a0_i;
        pair.comp[1] = in_a0_q;
        pair.comp[2] = in_a1_i;
        pair.comp[3] = in_a1_q;
        pair.stamp = m_time;
        pair.carrier = m_carrier;
        m_fifo.push_back(pair);
        m_accept_total++;
      end
      if (drop) begin
        m_drops = m_drops + 1;
        m_drop_total++;
      end
    end
    m_overrun = drop;
    if (!srst && trk_freq_update) m_trk = trk_freq;
    if (in_valid) begin
      m_time = m_time + 1;
      m_carrier = m_carrier + ctl_act_carrier_phase;
    end
  endtask

  // Compare every output with the model in the current cycle
  task automatic check_outputs(longint n);
    check_eq("ing_time", ing_time, m_time);
    check_eq("ing_overrun", ing_overrun, m_overrun);
    check_eq("ing_drops", ing_drops, m_drops);

    while (m_dc_pending.size() > 0 && m_dc_pending[0].cycle <= n) begin
      dc_update_t update;
      update = m_dc_pending.pop_front();
      for (int k = 0; k < 4; k++) m_dc_seen[k] = update.value[k];
    end
    check_eq("ing_dc_est0 I", sext16(ing_dc_est0[15:0]), m_dc_seen[0] >>> DC_FRAC);
    check_eq("ing_dc_est0 Q", sext16(ing_dc_est0[31:16]), m_dc_seen[1] >>> DC_FRAC);
    check_eq("ing_dc_est1 I", sext16(ing_dc_est1[15:0]), m_dc_seen[2] >>> DC_FRAC);
    check_eq("ing_dc_est1 Q", sext16(ing_dc_est1[31:16]), m_dc_seen[3] >>> DC_FRAC);

    if (m_pwr_pending.size() > 0 && m_pwr_pending[0].cycle == n) begin
      pwr_update_t publish;
      publish = m_pwr_pending.pop_front();
      for (int a = 0; a < 2; a++) begin
        m_pwr_seen[a]  = publish.pwr[a];
        m_clip_seen[a] = publish.clip[a];
      end
      check_eq("ing_pwr_ready", ing_pwr_ready, 1);
      windows_seen++;
    end else begin
      check_eq("ing_pwr_ready", ing_pwr_ready, 0);
    end
    check_eq("ing_pwr0", ing_pwr0, m_pwr_seen[0]);
    check_eq("ing_pwr1", ing_pwr1, m_pwr_seen[1]);
    check_eq("ing_clip0", ing_clip0, m_clip_seen[0]);
    check_eq("ing_clip1", ing_clip1, m_clip_seen[1]);

    if (m_out.size() > 0 && m_out[0].cycle == n) begin
      out_t item;
      int   got[4];
      item = m_out.pop_front();
      check_eq("ing_smp_valid", ing_smp_valid, 1);
      check_eq("ing_smp_time", ing_smp_time, item.stamp);
      check_eq("ing_smp_carrier", ing_smp_carrier, item.carrier[31:16]);
      got[0] = sext12(ing_smp_a0[11:0]);
      got[1] = sext12(ing_smp_a0[23:12]);
      got[2] = sext12(ing_smp_a1[11:0]);
      got[3] = sext12(ing_smp_a1[23:12]);
      for (int k = 0; k < 4; k++) begin
        real diff;
        real magnitude;
        diff = fabs(real'(got[k]) - item.expect_val[k]);
        checks++;
        if (diff > item.bound[k]) begin
          fail($sformatf("sample %0d component %0d got %0d expected %f bound %f",
                         item.stamp, k, got[k], item.expect_val[k], item.bound[k]));
        end
        magnitude = (fabs(real'(item.dcx[k & 2])) + fabs(real'(item.dcx[(k & 2) + 1])))
                    * real'(1 << item.gain) / 16.0;
        if (diff > 0.5 && magnitude > 0.0 && (diff - 0.5) / magnitude > worst_rel) begin
          worst_rel = (diff - 0.5) / magnitude;
        end
        if (diff - 0.5 > worst_excess) worst_excess = diff - 0.5;
      end

      // Phase of output against the model, where the output is large and not clipped
      for (int a = 0; a < 2; a++) begin
        real ref_re;
        real ref_im;
        real radius;
        real got_angle;
        real ref_angle;
        real delta;
        real allowed;
        ref_re = item.expect_val[2*a];
        ref_im = item.expect_val[2*a+1];
        radius = $sqrt(ref_re * ref_re + ref_im * ref_im);
        if (radius > 256.0 && fabs(ref_re) < IQ_MAX - 1 && fabs(ref_im) < IQ_MAX - 1) begin
          got_angle = $atan2(real'(got[2*a+1]), real'(got[2*a]));
          ref_angle = $atan2(ref_im, ref_re);
          delta = got_angle - ref_angle;
          if (delta > TWO_PI / 2) delta -= TWO_PI;
          if (delta < -TWO_PI / 2) delta += TWO_PI;
          allowed = $asin(1.4143 * item.bound[2*a] / radius);
          checks++;
          if (fabs(delta) > allowed) begin
            fail($sformatf("sample %0d antenna %0d phase error %f rad, allowed %f",
                           item.stamp, a, delta, allowed));
          end
          if (fabs(delta) > worst_phase) worst_phase = fabs(delta);
        end
      end
      outputs_seen++;
    end else begin
      check_eq("ing_smp_valid", ing_smp_valid, 0);
    end
  endtask

  // Stimulus settings
  string  test_name;
  int     seed;
  longint run_cycles;
  int     mode;
  int     mode_left;
  int     paced_gap;
  int     amplitude;
  int     dc_offset[4];
  int     clip_rate;
  int     cfg_rate;
  int     freq_rate;
  int     trk_rate;
  int     carrier_rate;
  int     srst_rate;
  int     reset_rate;
  int     srst_left;
  int     reset_left;
  bit     first_after_reset;
  longint paced_drop_base;
  bit     in_paced;

  localparam int MODE_PACED = 0;
  localparam int MODE_BURST = 1;
  localparam int MODE_RANDOM = 2;
  localparam int MODE_IDLE = 3;

  function automatic logic [15:0] make_component(int k);
    int value;
    if (clip_rate > 0 && rnd_range(1, clip_rate) == 1) begin
      case (rnd_range(0, 1))
        0: return 16'h7FFF;
        default: return 16'h8000;
      endcase
    end
    value = dc_offset[k] + rnd_range(-amplitude, amplitude);
    return 16'(sat16(value));
  endfunction

  task automatic new_mode();
    if (test_name == "phase" || test_name == "power_long") begin
      mode = MODE_PACED;
    end else begin
      mode = rnd_range(0, 3);
    end
    mode_left = rnd_range(200, 2000);
    paced_gap = (test_name == "power_long") ? DRAIN_GAP : rnd_range(DRAIN_GAP, 20);
    case (rnd_range(0, 3))
      0: amplitude = 200;
      1: amplitude = 2000;
      2: amplitude = 12000;
      default: amplitude = 30000;
    endcase
    if (test_name == "phase") amplitude = 20000;
    for (int k = 0; k < 4; k++) begin
      dc_offset[k] = (test_name == "phase") ? 0 : rnd_range(-3000, 3000);
    end
    in_paced = 1'b0;
  endtask

  task automatic random_config();
    ctl_ing_dc_shift = 4'(rnd_range(0, 15));
    ctl_ing_dc_freeze = (rnd_range(0, 7) == 0);
    ctl_ing_gain = 3'(rnd_range(0, 7));
    ctl_ing_pwr_log2 = 5'(rnd_range(0, 31));
  endtask

  task automatic drive_inputs();
    bit valid;

    // Resets
    if (reset_left > 0) begin
      reset_left--;
      rst_n = (reset_left == 0);
      if (reset_left == 0) first_after_reset = 1'b1;
    end else if (reset_rate > 0 && rnd_range(1, reset_rate) == 1) begin
      reset_left = rnd_range(1, 20);
      rst_n = 1'b0;
    end
    if (srst_left > 0) begin
      srst_left--;
      srst = (srst_left != 0);
      if (srst_left == 0) first_after_reset = 1'b1;
    end else if (srst_rate > 0 && rnd_range(1, srst_rate) == 1) begin
      srst_left = rnd_range(1, 50);
      srst = 1'b1;
    end

    // Settings
    if (cfg_rate > 0 && rnd_range(1, cfg_rate) == 1) random_config();
    if (freq_rate > 0 && rnd_range(1, freq_rate) == 1) begin
      case (rnd_range(0, 2))
        0: ctl_ing_nco_freq = rnd();
        1: ctl_ing_nco_freq = 32'(rnd_range(-2000000, 2000000));
        default: ctl_ing_nco_freq = -ctl_ing_nco_freq;
      endcase
      freq_changes++;
    end
    trk_freq_update = 1'b0;
    if (trk_rate > 0 && rnd_range(1, trk_rate) == 1) begin
      trk_freq = (rnd_range(0, 1) == 0) ? rnd() : 32'(rnd_range(-300000, 300000));
      trk_freq_update = 1'b1;
      trk_updates++;
    end else if (trk_rate > 0 && rnd_range(1, trk_rate) == 1) begin
      // A word change without the strobe must not reach the NCO
      trk_freq = rnd();
    end
    if (carrier_rate > 0 && rnd_range(1, carrier_rate) == 1) begin
      ctl_act_carrier_phase = rnd();
      carrier_changes++;
    end

    // Pair pattern
    if (mode_left == 0) new_mode();
    mode_left--;
    case (mode)
      MODE_PACED: valid = (paced_gap == 0) ? 1'b0 : ((cycle % paced_gap) == 0);
      MODE_BURST: valid = ((cycle / 40) % 5) == 0;
      MODE_RANDOM: valid = rnd_range(0, 5) == 0;
      default: valid = 1'b0;
    endcase
    if (first_after_reset && rst_n) begin
      valid = 1'b1;
      first_after_reset = 1'b0;
    end
    in_valid = valid;
    if (test_name == "phase") begin
      real angle0;
      real angle1;
      angle0 = TWO_PI * real'(rnd() % 65536) / 65536.0;
      angle1 = TWO_PI * real'(rnd() % 65536) / 65536.0;
      in_a0_i = 16'($rtoi(30000.0 * $cos(angle0)));
      in_a0_q = 16'($rtoi(30000.0 * $sin(angle0)));
      in_a1_i = 16'($rtoi(30000.0 * $cos(angle1)));
      in_a1_q = 16'($rtoi(30000.0 * $sin(angle1)));
    end else begin
      in_a0_i = make_component(0);
      in_a0_q = make_component(1);
      in_a1_i = make_component(2);
      in_a1_q = make_component(3);
    end
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    rng_state = 64'h9E3779B97F4A7C15 ^ longint'(seed);
    void'(rnd());
    run_cycles = 600000;
    clip_rate = 0;
    cfg_rate = 0;
    freq_rate = 0;
    trk_rate = 0;
    carrier_rate = 0;
    srst_rate = 0;
    reset_rate = 0;
    case (test_name)
      "fifo": begin
        cfg_rate = 5000;
      end
      "datapath": begin
        cfg_rate = 700;
        freq_rate = 3000;
        clip_rate = 500;
      end
      "power": begin
        cfg_rate = 400;
        clip_rate = 20;
        freq_rate = 5000;
      end
      "power_long": begin
        clip_rate = 2;
        run_cycles = DRAIN_GAP * (3 << 16) + 20000;
      end
      "phase": begin
        freq_rate = 60;
        trk_rate = 80;
        carrier_rate = 500;
        run_cycles = 600000;
      end
      "srst": begin
        cfg_rate = 1500;
        freq_rate = 2000;
        trk_rate = 500;
        carrier_rate = 3000;
        clip_rate = 300;
        srst_rate = 3000;
      end
      "hwreset": begin
        cfg_rate = 1500;
        freq_rate = 2000;
        trk_rate = 500;
        carrier_rate = 3000;
        clip_rate = 300;
        reset_rate = 4000;
      end
      "random": begin
        cfg_rate = 900;
        freq_rate = 900;
        trk_rate = 300;
        carrier_rate = 2000;
        clip_rate = 200;
        srst_rate = 20000;
        reset_rate = 40000;
      end
      default: $fatal(1, "TEST FAILED: unknown test %s", test_name);
    endcase
    $display("tb_ingress: test %s seed %0d, %0d cycles", test_name, seed, run_cycles);

    ctl_ing_gain = 3'd0;
    ctl_ing_dc_freeze = (test_name == "phase");
    ctl_ing_nco_freq = rnd();
    ctl_act_carrier_phase = rnd();
    if (test_name == "power") ctl_ing_pwr_log2 = 5'd5;
    if (test_name == "power_long") ctl_ing_pwr_log2 = 5'd16;
    cycle = 0;
    m_drop_total = 0;
    m_accept_total = 0;
    model_hard_reset();
    new_mode();

    // Hold reset a few cycles, then run
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    first_after_reset = 1'b0;
    for (cycle = 0; cycle < run_cycles; cycle++) begin
      @(negedge clk);
      check_outputs(cycle);
      // Once the FIFO has emptied, pairs no faster than the drain must never drop
      if (mode == MODE_PACED && !in_paced && m_fifo.size() == 0) begin
        in_paced = 1'b1;
        paced_drop_base = m_drop_total;
      end
      if (in_paced && m_drop_total != paced_drop_base) begin
        fail("pair dropped below the drain rate");
        paced_drop_base = m_drop_total;
      end
      drive_inputs();
      if (test_name == "power_long" && windows_seen > 0) ctl_ing_pwr_log2 = 5'd17;
      model_step(cycle);
      if (cycle % 50000 == 0) begin
        $display("  cycle %0d: %0d pairs out, %0d windows, %0d drops, %0d checks", cycle,
                 outputs_seen, windows_seen, m_drop_total, checks);
      end
    end

    // Drain what is still in flight
    for (int k = 0; k < FIFO_DEPTH * DRAIN_GAP + 2 * LAT_OUT; k++) begin
      @(negedge clk);
      check_outputs(cycle);
      in_valid = 1'b0;
      trk_freq_update = 1'b0;
      srst = 1'b0;
      rst_n = 1'b1;
      model_step(cycle);
      cycle++;
    end
    if (m_out.size() != 0 || m_fifo.size() != 0) fail("pairs left in the model at the end");
    if (outputs_seen < 1000) fail($sformatf("only %0d pairs came out", outputs_seen));
    if (test_name == "power" && windows_seen < 100) fail("too few power windows");
    if (test_name == "fifo" && m_drop_total < 100) fail("too few overflow drops");
    if (test_name == "phase" && freq_changes < 1000) fail("too few frequency changes");
    if (test_name == "phase" && trk_updates < 1000) fail("too few loop updates");
    if (test_name == "power_long" && (windows_seen < 2 || m_clip_seen[0] != 16'hFFFF)) begin
      fail("long windows did not complete with a saturated clip count");
    end

    $display("tb_ingress: %0d pairs out, %0d accepted, %0d dropped, %0d windows, %0d freq changes",
             outputs_seen, m_accept_total, m_drop_total, windows_seen, freq_changes);
    $display("tb_ingress: %0d loop word updates, %0d carrier word changes", trk_updates,
             carrier_changes);
    $display("tb_ingress: worst error beyond rounding %f LSB, %e of |I|+|Q| scaled",
             worst_excess, worst_rel);
    $display("tb_ingress: worst phase error %e rad", worst_phase);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED %s seed %0d: %0d checks", test_name, seed, checks);
    $finish;
  end

  // Cycle watchdog
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles > run_cycles + 10000) begin
      $fatal(1, "TEST FAILED: watchdog at cycle %0d", watchdog_cycles);
    end
  end

endmodule
