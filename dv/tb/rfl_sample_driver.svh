// Sample-pair driver

class rfl_sample_driver;
  virtual rfl_in_if vif;
  virtual rfl_sys_if sys;
  rfl_transceiver tx;
  rfl_rng rng;

  // Cadence: exactly 15 cycles, or alternating 15 + d and 15 - d
  bit jitter = 0;
  int jitter_max = 7;
  bit enabled = 0;
  bit paused = 0;

  // Positions: generation index and sample time of the next pair
  longint gen_next = 0;
  longint sample_time = 0;
  longint unsigned last_cycle = 0;

  // Reference receiver of the current epoch and the pairs it holds
  rfl_ref_rx ref_rx;
  bit to_ref = 0;
  longint ref_count = 0;

  // Power statistics, cumulative per antenna, for the AGC checks
  localparam int StatSize = 1 << 16;
  real power_sum[2][];
  longint clip_sum[2][];

  // Cycle at which each generation index was presented, for latency figures
  longint unsigned mark_gen = -1;
  longint unsigned mark_cycle = 0;

  function new(virtual rfl_in_if vif, virtual rfl_sys_if sys, rfl_transceiver tx,
               int unsigned seed);
    this.vif = vif;
    this.sys = sys;
    this.tx = tx;
    rng = new(seed);
    for (int a = 0; a < 2; a++) begin
      power_sum[a] = new[StatSize];
      clip_sum[a] = new[StatSize];
    end
  endfunction

  task idle();
    vif.valid = 1'b0;
    vif.a0_i = '0;
    vif.a0_q = '0;
    vif.a1_i = '0;
    vif.a1_q = '0;
  endtask

  // Present one pair outside the transmitted stream
  task present_raw(bit [63:0] pair);
    rfl_clock::to_fall();
    vif.valid = 1'b1;
    {vif.a1_q, vif.a1_i, vif.a0_q, vif.a0_i} = pair;
    rfl_clock::cycles(1);
    vif.valid = 1'b0;
    sample_time++;
  endtask

  function void note_stats(bit [63:0] pair);
    int slot, prev;
    slot = int'(ref_count % StatSize);
    prev = int'((ref_count + StatSize - 1) % StatSize);
    for (int a = 0; a < 2; a++) begin
      real re = real'($signed(pair[32 * a +: 16])) - ref_rx.dc_est[a][0];
      real im = real'($signed(pair[32 * a + 16 +: 16])) - ref_rx.dc_est[a][1];
      bit clip = 0;
      for (int c = 0; c < 2; c++) begin
        bit [15:0] v = pair[32 * a + 16 * c +: 16];
        if (v == 16'h8000 || v == 16'h7FFF) clip = 1;
      end
      power_sum[a][slot] = ((ref_count == 0) ? 0.0 : power_sum[a][prev]) + re * re + im * im;
      clip_sum[a][slot] = ((ref_count == 0) ? 0 : clip_sum[a][prev]) + clip;
    end
  endfunction

  // Mean power and clip count of the window of n pairs ending before pair index last
  function void window_stats(int ant, longint last, int n, output real power, output longint clips);
    longint hi, lo, c_hi, c_lo;
    real p_hi, p_lo;
    int i_hi, i_lo;
    hi = last - 1;
    lo = last - 1 - n;
    i_hi = int'(hi % StatSize);
    i_lo = (lo < 0) ? 0 : int'(lo % StatSize);
    p_hi = power_sum[ant][i_hi];
    c_hi = clip_sum[ant][i_hi];
    p_lo = power_sum[ant][i_lo];
    c_lo = clip_sum[ant][i_lo];
    if (lo < 0) begin
      p_lo = 0.0;
      c_lo = 0;
    end
    power = (p_hi - p_lo) / n;
    clips = c_hi - c_lo;
  endfunction

  task run();
    int gap, pending_back = 0;
    bit [63:0] pair;
    idle();
    rfl_clock::to_fall();
    forever begin
      if (!enabled || paused) begin
        rfl_clock::cycles(16);
        continue;
      end
      if (tx.samples.size() == 0) begin
        rfl_log::error("sample driver: the transmitted stream ran dry");
        rfl_clock::cycles(1024);
        continue;
      end
      pair = tx.samples.pop_front();
      vif.valid = 1'b1;
      {vif.a1_q, vif.a1_i, vif.a0_q, vif.a0_i} = pair;
      if (to_ref) begin
        note_stats(pair);
        ref_rx.push(pair);
        ref_count++;
      end
      if (gen_next == mark_gen) mark_cycle = sys.cycle + 1;
      gen_next++;
      sample_time++;
      last_cycle = sys.cycle + 1;
      rfl_clock::cycles(1);
      vif.valid = 1'b0;

      // Wait the rest of the pair period
      if (!jitter) gap = 15;
      else if (pending_back != 0) begin
        gap = 15 - pending_back;
        pending_back = 0;
      end else begin
        pending_back = rng.range(-jitter_max, jitter_max);
        gap = 15 + pending_back;
      end
      rfl_clock::cycles(gap - 1);
    end
  endtask
endclass
