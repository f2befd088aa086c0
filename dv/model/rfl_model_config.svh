// Carrier, rectangle, channel and expected-beat records

class rfl_carrier;
  int mu = 0;
  int nrb = 106;
  int crb0 = 0;
  int win = 16;

  // CARRIER_PHASE word, turns per sample pair times 2^32
  bit [31:0] carrier_phase = 0;

  function int fft_size();
    return (mu == 0) ? 2048 : 1024;
  endfunction

  function int cp_len(int sym);
    if (mu == 0) return (sym == 0 || sym == 7) ? 160 : 144;
    return (sym == 0) ? 88 : 72;
  endfunction

  // Offset of a symbol's first CP sample from the start of its slot
  function int sym_start(int sym);
    int offset = 0;
    for (int l = 0; l < sym; l++) offset += cp_len(l) + fft_size();
    return offset;
  endfunction

  function int slot_len();
    return sym_start(14);
  endfunction

  function int slots_per_frame();
    return (mu == 0) ? 10 : 20;
  endfunction

  function int max_nrb();
    return (mu == 0) ? 106 : 51;
  endfunction

  function real scs_hz();
    return (mu == 0) ? 15.0e3 : 30.0e3;
  endfunction

  function bit [31:0] carrier_word();
    bit [31:0] word = 0;
    word[0] = mu[0];
    word[14:8] = nrb[6:0];
    word[27:16] = crb0[11:0];
    return word;
  endfunction

  function bit [31:0] window_word();
    bit [31:0] word = 0;
    word[6:0] = win[6:0];
    return word;
  endfunction

  function rfl_carrier copy();
    rfl_carrier other = new();
    other.mu = mu;
    other.nrb = nrb;
    other.crb0 = crb0;
    other.win = win;
    other.carrier_phase = carrier_phase;
    return other;
  endfunction
endclass

class rfl_rect;
  int rb0;
  int nrb;
  bit [13:0] sym;

  function new(int rb0 = 0, int nrb = 0, bit [13:0] sym = 0);
    this.rb0 = rb0;
    this.nrb = nrb;
    this.sym = sym;
  endfunction

  function bit covers(int rb, int l);
    return nrb > 0 && sym[l] && rb >= rb0 && rb < rb0 + nrb;
  endfunction

  // Register image of a rectangle: RB0, NRB and the symbol mask
  function bit [31:0] word();
    bit [31:0] value = 0;
    value[6:0] = rb0[6:0];
    value[14:8] = nrb[6:0];
    value[29:16] = sym;
    return value;
  endfunction

  function rfl_rect copy();
    rfl_rect other = new(rb0, nrb, sym);
    return other;
  endfunction
endclass

class rfl_chan_cfg;
  real snr_db = 30.0;
  real cfo_hz = 0.0;

  // Frequency step to cfo_step_hz at sample cfo_step_at of the slot (-1 for
  // none), and sample-clock drift that delays the signal by drift_ppm
  // millionths of a sample per sample, from symbol start to symbol start
  int cfo_step_at = -1;
  real cfo_step_hz = 0.0;
  real drift_ppm = 0.0;
  int ntaps = 4;
  real max_delay_samples = 8.0;

  // Keep the paths of the slot before instead of drawing new ones
  bit keep_paths = 0;
  bit prg_precoder = 0;
  real dc[2][2];
  real level_dbfs = -30.0;
  int unsigned seed = 1;

  // Interferer received at antenna 1, and at antenna 0 with amplitude
  // coupling and a random phase, through a random two-tap filter
  bit interference = 0;
  real inr_db = 10.0;
  real coupling = 0.0;

  function new();
    foreach (dc[a, c]) dc[a][c] = 0.0;
  endfunction
endclass

class rfl_re_exp;
  int sym;
  int sc;
  int layer;
  int layers;
  bit [7:0] tag;
  real x_re;
  real x_im;
  real sinr;

  // FFT rounding step q of the symbol and norm g of the equalizer row
  real q;
  real g;

  // Sum of the magnitudes of the coefficient row of the RE's estimate, and
  // the norm of x over the RE's layers
  real row_sum = 0.0;
  real x_norm = 0.0;

  function string sprint();
    return $sformatf("tag %0d sym %0d sc %0d layer %0d x (%.4f, %.4f) sinr %.3f q %.3f g %.2e",
                     tag, sym, sc, layer, x_re, x_im, sinr, q, g);
  endfunction
endclass

// Data beat fields in real units
function automatic void rfl_decode_beat(input bit [63:0] tdata, output real x_re, output real x_im,
                                        output real sinr, output int sym, output int sc,
                                        output int layer);
  x_re = real'($signed(tdata[15:0])) / 4096.0;
  x_im = real'($signed(tdata[31:16])) / 4096.0;
  sinr = real'(tdata[47:32]) / 16.0;
  sym = int'(tdata[51:48]);
  sc = int'(tdata[62:52]);
  layer = int'(tdata[63]);
endfunction

// I or Q of x saturated to the beat format
function automatic real rfl_beat_x(real x);
  if (x > 32767.0 / 4096.0) return 32767.0 / 4096.0;
  if (x < -32768.0 / 4096.0) return -32768.0 / 4096.0;
  return x;
endfunction

// Bounds of the specification, applied after the model's values are
// saturated to the beat format as the block's output would be.
function automatic void rfl_bounds_ok_impl(rfl_re_exp e, real dut_re, real dut_im, real dut_sinr,
                                           output bit ok, output string why);
  real max_sinr = 65535.0 / 16.0;
  real m_re = rfl_beat_x(e.x_re), m_im = rfl_beat_x(e.x_im), m_sinr = e.sinr;
  real mag, tol_x, s_floor, u, s_low, s_high;
  if (m_sinr > max_sinr) m_sinr = max_sinr;
  if (m_sinr < 0.0) m_sinr = 0.0;
  mag = $sqrt(e.x_re * e.x_re + e.x_im * e.x_im);
  s_floor = (e.sinr > 1.0 / 16.0) ? e.sinr : 1.0 / 16.0;
  if (e.layers == 2)
    tol_x = 0.02 * (1.0 + s_floor) / s_floor + (0.02 + 0.1 / (1.0 + s_floor)) * mag
            + 4.0 * e.q * e.g * (1.0 + e.row_sum * e.x_norm);
  else tol_x = 0.02 + 0.02 * mag + 4.0 * e.q * e.g * (1.0 + e.row_sum * e.x_norm);

  // Noise estimate moved by the pilot rounding of few residuals
  u = e.q * e.g * $sqrt(2.0 * s_floor);
  s_low = m_sinr / ((1.0 + u) * (1.0 + u)) - 0.1 * m_sinr - 0.25;
  s_high = (u >= 0.5) ? max_sinr + 1.0 : m_sinr / ((1.0 - u) * (1.0 - u)) + 0.1 * m_sinr + 0.25;
  ok = 1;
  why = "";
  if ((dut_re - m_re > tol_x) || (m_re - dut_re > tol_x)) begin
    ok = 0;
    why = {why, $sformatf("I %.4f vs model %.4f (bound %.4f) ", dut_re, m_re, tol_x)};
  end
  if ((dut_im - m_im > tol_x) || (m_im - dut_im > tol_x)) begin
    ok = 0;
    why = {why, $sformatf("Q %.4f vs model %.4f (bound %.4f) ", dut_im, m_im, tol_x)};
  end
  if ((dut_sinr > s_high) || (dut_sinr < s_low)) begin
    ok = 0;
    why = {why, $sformatf("SINR %.3f vs model %.3f (bounds %.3f to %.3f) ", dut_sinr, m_sinr,
                          s_low, s_high)};
  end

  // Name the terms of the bound for diagnosis
  if (!ok)
    why = {why, $sformatf("[S %.3f, |x| %.3f, q %.3f, g %.3e, C %.2f, ||x|| %.3f]", e.sinr, mag,
                          e.q, e.g, e.row_sum, e.x_norm)};
endfunction

// Leaves why empty when every field is within its bound
function automatic void rfl_bounds_ok(rfl_re_exp e, real dut_re, real dut_im, real dut_sinr,
                                      output string why);
  bit ok;
  rfl_bounds_ok_impl(e, dut_re, dut_im, dut_sinr, ok, why);
  if (!ok && why == "") why = "out of bounds";
endfunction

function automatic bit rfl_bounds_pass(rfl_re_exp e, real dut_re, real dut_im, real dut_sinr);
  bit ok;
  string why;
  rfl_bounds_ok_impl(e, dut_re, dut_im, dut_sinr, ok, why);
  return ok;
endfunction
