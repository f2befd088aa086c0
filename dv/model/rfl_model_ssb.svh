// SSB model

localparam int RFL_HALF_FRAME = 153600;
localparam int RFL_SSB_CASE_A = 0;
localparam int RFL_SSB_CASE_B = 1;
localparam int RFL_SSB_CASE_C = 2;

// SSB_CFG in model terms
class rfl_ssb_cfg;
  int mu = 0;
  int ssb_case = RFL_SSB_CASE_A;
  bit l8 = 0;
  int shift = 0;

  function new(int mu = 0, int ssb_case = 0, bit l8 = 0, int shift = 0);
    this.mu = mu;
    this.ssb_case = ssb_case;
    this.l8 = l8;
    this.shift = shift;
  endfunction

  // Useful part of one SSB symbol at 30.72 Msps
  function int fft_size();
    return (mu == 0) ? 2048 : 1024;
  endfunction

  // Decimation to 256 samples per SSB symbol
  function int decim();
    return (mu == 0) ? 8 : 4;
  endfunction

  function real scs_hz();
    return (mu == 0) ? 15.0e3 : 30.0e3;
  endfunction

  function real shift_hz();
    return 7.5e3 * real'(shift);
  endfunction

  // Frequency of SSB subcarrier k in the sample stream
  function real sc_hz(int k);
    return shift_hz() + real'(k - 120) * scs_hz();
  endfunction

  // CP of SSB-numerology symbol n counted from the half-frame start
  function int cp_len(int n);
    int l = n % 14;
    if (mu == 0) return (l == 0 || l == 7) ? 160 : 144;
    return (l == 0) ? 88 : 72;
  endfunction

  // First CP sample of symbol n after the half-frame start
  function int sym_start(int n);
    int slot_len = (mu == 0) ? 30720 : 15360;
    int offset = (n / 14) * slot_len;
    for (int l = (n / 14) * 14; l < n; l++) offset += cp_len(l) + fft_size();
    return offset;
  endfunction

  function int max_ssb();
    return l8 ? 8 : 4;
  endfunction

  // First symbol of SSB i, TS 38.213 section 4.1
  function int first_symbol(int i);
    int case_b[4] = '{4, 8, 16, 20};
    if (ssb_case == RFL_SSB_CASE_B) return 28 * (i / 4) + case_b[i % 4];
    return 14 * (i / 2) + ((i % 2) ? 8 : 2);
  endfunction

  // Offsets from the half-frame start of SSB i: first CP sample, and the
  // first useful sample of its symbol s
  function int ssb_start(int i);
    return sym_start(first_symbol(i));
  endfunction

  function int useful_start(int i, int s);
    int n = first_symbol(i) + s;
    return sym_start(n) + cp_len(n);
  endfunction

  function int ssb_span(int i);
    return sym_start(first_symbol(i) + 4) - sym_start(first_symbol(i));
  endfunction

  // i_SSB-bar of the PBCH DMRS for an SSB index and half frame
  function int issb_bar(int index, int hf);
    return l8 ? index % 8 : index % 4 + 4 * hf;
  endfunction

  function bit [31:0] word();
    bit [31:0] value = 0;
    value[0] = mu[0];
    value[2:1] = ssb_case[1:0];
    value[3] = l8;
    value[31:16] = shift[15:0];
    return value;
  endfunction

  function string sprint();
    string names[3] = '{"A", "B", "C"};
    return $sformatf("SSB %0d kHz case %s L%0d shift %0d", mu ? 30 : 15, names[ssb_case],
                     max_ssb(), shift);
  endfunction
endclass

// PBCH and PBCH-DMRS positions, TS 38.211 section 7.4.3.1
function automatic bit rfl_ssb_pbch_area(int s, int k);
  if (s == 1 || s == 3) return 1;
  return s == 2 && (k < 48 || k >= 192);
endfunction

function automatic bit rfl_ssb_is_dmrs(int s, int k, int cell_id);
  return rfl_ssb_pbch_area(s, k) && (k % 4 == cell_id % 4);
endfunction

function automatic bit rfl_ssb_is_pbch(int s, int k, int cell_id);
  return rfl_ssb_pbch_area(s, k) && (k % 4 != cell_id % 4);
endfunction

// SSB grid of four symbols, index s * 240 + k, with random PBCH QPSK
function automatic void rfl_ssb_grid(int cell_id, int issb_bar, rfl_rng rng,
                                     output real g_re[], output real g_im[]);
  int pss[], sss[];
  bit dmrs_bits[];
  int m = 0;
  real re, im;
  g_re = new[960];
  g_im = new[960];
  rfl_pss(cell_id % 3, pss);
  rfl_sss(cell_id / 3, cell_id % 3, sss);
  rfl_gold(rfl_pbch_dmrs_cinit(cell_id, issb_bar), 0, 288, dmrs_bits);
  for (int s = 0; s < 4; s++)
    for (int k = 0; k < 240; k++) begin
      re = 0.0;
      im = 0.0;
      if (s == 0 && k >= 56 && k <= 182) re = pss[k-56];
      else if (s == 2 && k >= 56 && k <= 182) re = sss[k-56];
      else if (rfl_ssb_is_dmrs(s, k, cell_id)) begin
        rfl_qpsk(dmrs_bits[2*m], dmrs_bits[2*m+1], re, im);
        m++;
      end else if (rfl_ssb_pbch_area(s, k)) rfl_qpsk(rng.range(0, 1), rng.range(0, 1), re, im);
      g_re[s*240+k] = re;
      g_im[s*240+k] = im;
    end
endfunction

// PBCH DMRS value at an RE, in transmission order of the sequence
function automatic void rfl_ssb_dmrs_value(int cell_id, int issb_bar, int s, int k,
                                           output real re, output real im);
  bit bits[];
  int m = 0;
  rfl_gold(rfl_pbch_dmrs_cinit(cell_id, issb_bar), 0, 288, bits);
  for (int ss = 1; ss < 4; ss++)
    for (int kk = 0; kk < 240; kk++) begin
      if (!rfl_ssb_is_dmrs(ss, kk, cell_id)) continue;
      if (ss == s && kk == k) begin
        rfl_qpsk(bits[2*m], bits[2*m+1], re, im);
        return;
      end
      m++;
    end
  re = 0.0;
  im = 0.0;
endfunction

// One SSB transmission of a cell
class rfl_ssb_occasion;
  longint start;
  longint hf_start;
  int index;
  int hf;
  int issb_bar;
  real g_re[];
  real g_im[];
  real w_re[];
  real w_im[];
endclass

// What detection and measurement must report for one SSB
class rfl_ssb_truth;
  int cell_id;
  int index;
  int hf;
  int issb_bar;
  longint hf_gen;
  longint pss_gen;
  real mean_delay;
  real rsrp;
  real sinr;
  real hf_time_exact;

  function string sprint();
    return $sformatf("N_ID %0d index %0d hf %0d HF at %.2f (delay %.2f) RSRP %.2f SINR %.2f dB",
                     cell_id, index, hf, hf_time_exact, mean_delay, rsrp,
                     10.0 * $log10(sinr > 1.0e-12 ? sinr : 1.0e-12));
  endfunction
endclass

// A cell's SSB bursts through its own tapped delay line
class rfl_ssb_cell;
  int cell_id;
  real gain_db = 0.0;
  longint hf_first = 0;
  int hf_bit = 0;
  int period_hf = 1;
  bit [7:0] ssb_mask = 8'h0F;
  int unsigned seed;

  // Carrier phase restarted at each useful part, as a receiver with a
  // free-running oscillator and the word carrier_phase sees it; time_base
  // is the sample time of render position 0
  bit [31:0] carrier_phase = 0;
  longint time_base = 0;
  rfl_chan_cfg ch;
  rfl_transceiver chan;
  int fir_len;
  real fir_re[2][];
  real fir_im[2][];
  rfl_ssb_occasion cache[longint];

  function new(int cell_id, int unsigned seed, rfl_chan_cfg ch);
    this.cell_id = cell_id;
    this.seed = seed;
    this.ch = ch;
    chan = new(seed);
    chan.chan_rng.reseed(seed ^ 32'h3C3C5A5A);
    chan.draw_channel(ch);
    fir_len = int'($ceil(ch.max_delay_samples)) + rfl_transceiver::SincHalf + 1;
    for (int a = 0; a < 2; a++) chan.channel_fir(a, 0, fir_len, fir_re[a], fir_im[a]);
  endfunction

  function real amplitude();
    return $pow(10.0, gain_db / 20.0);
  endfunction

  // Power-weighted mean delay of the realized paths, both antennas
  function real mean_delay();
    real num = 0.0, den = 0.0, p;
    for (int a = 0; a < 2; a++)
      foreach (chan.path_delay[a][0][i]) begin
        p = chan.path_re[a][0][i] ** 2 + chan.path_im[a][0][i] ** 2;
        num += p * chan.path_delay[a][0][i];
        den += p;
      end
    return (den > 0.0) ? num / den : 0.0;
  endfunction

  // Frequency response of the FIR of antenna a at f Hz
  function void response(int a, real f_hz, output real re, output real im);
    real angle;
    re = 0.0;
    im = 0.0;
    for (int n = 0; n < fir_len; n++) begin
      angle = -2.0 * RFL_PI * f_hz * real'(n) / RFL_FS_HZ;
      re += fir_re[a][n] * $cos(angle) - fir_im[a][n] * $sin(angle);
      im += fir_re[a][n] * $sin(angle) + fir_im[a][n] * $cos(angle);
    end
  endfunction

  // Mean channel power over the SSS subcarriers and both antennas, amplitude included
  function real sss_power(rfl_ssb_cfg cfg);
    real sum = 0.0, re, im;
    for (int a = 0; a < 2; a++)
      for (int k = 56; k <= 182; k++) begin
        response(a, cfg.sc_hz(k), re, im);
        sum += re * re + im * im;
      end
    return sum / 254.0 * amplitude() ** 2;
  endfunction

  // Half frame number b starts at hf_first + b * period_hf half frames
  function longint hf_start_of(longint b);
    return hf_first + b * period_hf * RFL_HALF_FRAME;
  endfunction

  // SSBs whose span meets [first, last)
  function void occasions(rfl_ssb_cfg cfg, longint first, longint last,
                          output rfl_ssb_occasion list[$]);
    longint period = longint'(period_hf) * RFL_HALF_FRAME;
    longint b0 = (first - hf_first - RFL_HALF_FRAME) / period - 1;
    longint b1 = (last - hf_first) / period + 1;
    list.delete();
    for (longint b = b0; b <= b1; b++)
      for (int i = 0; i < cfg.max_ssb(); i++) begin
        longint start = hf_start_of(b) + cfg.ssb_start(i);
        if (!ssb_mask[i]) continue;
        if (start + cfg.ssb_span(i) <= first || start >= last) continue;
        list.push_back(occasion(cfg, b, i));
      end
  endfunction

  // Grid and transmitted waveform of SSB i in half frame b, kept once built
  function rfl_ssb_occasion occasion(rfl_ssb_cfg cfg, longint b, int i);
    longint start = hf_start_of(b) + cfg.ssb_start(i);
    rfl_ssb_occasion o;
    rfl_rng rng;
    int n = cfg.fft_size(), pos = 0, span = cfg.ssb_span(i), cp, sym;
    real b_re[], b_im[], scale = 1.0 / $sqrt(real'(n)), angle, re, im;
    if (cache.exists(start)) return cache[start];
    o = new();
    o.start = start;
    o.hf_start = hf_start_of(b);
    o.index = i;
    o.hf = int'((longint'(hf_bit) + b * period_hf) % 2);
    if (o.hf < 0) o.hf += 2;
    o.issb_bar = cfg.issb_bar(i, o.hf);
    rng = new(seed ^ 32'(start) ^ 32'h51B7E5A3);
    rfl_ssb_grid(cell_id, o.issb_bar, rng, o.g_re, o.g_im);

    // Modulate each symbol with its subcarriers' phase restarted at the useful part
    o.w_re = new[span];
    o.w_im = new[span];
    b_re = new[n];
    b_im = new[n];
    for (int s = 0; s < 4; s++) begin
      real turn_re = 1.0, turn_im = 0.0;
      sym = cfg.first_symbol(i) + s;
      cp = cfg.cp_len(sym);
      if (carrier_phase != 0) begin
        bit [31:0] theta = carrier_phase * 32'(time_base + start + pos + cp);
        turn_re = $cos(2.0 * RFL_PI * real'(theta) / 4294967296.0);
        turn_im = -$sin(2.0 * RFL_PI * real'(theta) / 4294967296.0);
      end
      foreach (b_re[j]) begin
        b_re[j] = 0.0;
        b_im[j] = 0.0;
      end
      for (int k = 0; k < 240; k++) begin
        b_re[(k-120+n)%n] = o.g_re[s*240+k];
        b_im[(k-120+n)%n] = o.g_im[s*240+k];
      end
      rfl_fft::run(b_re, b_im, 1);
      for (int m = -cp; m < n; m++) begin
        angle = 2.0 * RFL_PI * cfg.shift_hz() * real'(m) / RFL_FS_HZ;
        re = scale * (b_re[(m+n)%n] * turn_re - b_im[(m+n)%n] * turn_im);
        im = scale * (b_re[(m+n)%n] * turn_im + b_im[(m+n)%n] * turn_re);
        o.w_re[pos+cp+m] = re * $cos(angle) - im * $sin(angle);
        o.w_im[pos+cp+m] = re * $sin(angle) + im * $cos(angle);
      end
      pos += cp + n;
    end
    cache[start] = o;
    return o;
  endfunction

  // Add the received signal of samples [first, first + len) to out
  function void render(rfl_ssb_cfg cfg, longint first, int len, ref real out_re[2][],
                       ref real out_im[2][]);
    rfl_ssb_occasion list[$];
    real amp = amplitude(), xr, xi, acc_re, acc_im;
    longint lo, hi, span;
    occasions(cfg, first - fir_len, first + len, list);
    foreach (list[o]) begin
      span = list[o].w_re.size();
      lo = (list[o].start > first) ? list[o].start : first;
      hi = list[o].start + span + fir_len;
      if (hi > first + len) hi = first + len;
      for (longint t = lo; t < hi; t++)
        for (int a = 0; a < 2; a++) begin
          acc_re = 0.0;
          acc_im = 0.0;
          for (int n = 0; n < fir_len; n++) begin
            longint idx = t - n - list[o].start;
            if (idx < 0 || idx >= span) continue;
            xr = list[o].w_re[idx];
            xi = list[o].w_im[idx];
            acc_re += fir_re[a][n] * xr - fir_im[a][n] * xi;
            acc_im += fir_re[a][n] * xi + fir_im[a][n] * xr;
          end
          out_re[a][t-first] += amp * acc_re;
          out_im[a][t-first] += amp * acc_im;
        end
    end
    // Forget SSBs that lie wholly behind this range
    foreach (cache[start]) if (start + RFL_HALF_FRAME < first) cache.delete(start);
  endfunction

  // Truth of SSB i in half frame b, with the signal power and the noise and
  // interference power of the specification's SS-SINR. scale is the input
  // LSBs per unit amplitude, gain the ingress gain, noise_var the noise per
  // sample and interference the other cells' power on this cell's SSS REs
  // (rfl_ssb_air::sss_interference), both in units of one RE's power through
  // a flat channel.
  function rfl_ssb_truth truth(rfl_ssb_cfg cfg, longint b, int i, real scale, real gain,
                               real noise_var, real interference = 0.0);
    rfl_ssb_truth t = new();
    rfl_ssb_occasion o = occasion(cfg, b, i);
    real unit = scale * gain / $sqrt(real'(cfg.fft_size()));
    rfl_ssb_cell own[$];
    real power;
    own.push_back(this);
    power = rfl_ssb_sss_power(cfg, own, o.hf_start + cfg.useful_start(i, 2));
    t.cell_id = cell_id;
    t.index = i;
    t.hf = o.hf;
    t.issb_bar = o.issb_bar;
    t.hf_gen = o.hf_start;
    t.pss_gen = o.hf_start + cfg.useful_start(i, 0);
    t.mean_delay = mean_delay();
    t.hf_time_exact = real'(t.hf_gen) + t.mean_delay;
    t.rsrp = 256.0 * unit * unit * power;
    t.sinr = power / (noise_var * rfl_ssb_noise_gain(cfg) + interference);
    return t;
  endfunction
endclass

// Every cell on the air, rendered into the transceiver's received signal
class rfl_ssb_air;
  rfl_ssb_cfg cfg;
  rfl_ssb_cell cells[$];

  function new(rfl_ssb_cfg cfg);
    this.cfg = cfg;
  endfunction

  // Power per RE that the cells other than own put on own's SSS REs in its
  // SSS window, whose useful part starts at render time sss_useful: the
  // interference of SS-SINR
  function real sss_interference(rfl_ssb_cell own, longint sss_useful);
    rfl_ssb_cell others[$];
    foreach (cells[c]) if (cells[c] != own) others.push_back(cells[c]);
    return rfl_ssb_sss_power(cfg, others, sss_useful);
  endfunction

  function void render(longint first, int len, ref real out_re[2][], ref real out_im[2][]);
    for (int a = 0; a < 2; a++) begin
      out_re[a] = new[len];
      out_im[a] = new[len];
      foreach (out_re[a][i]) begin
        out_re[a][i] = 0.0;
        out_im[a][i] = 0.0;
      end
    end
    foreach (cells[c]) cells[c].render(cfg, first, len, out_re, out_im);
  endfunction
endclass

// Stand-alone capture of SSBs in noise, for cell search. snr_db is the
// per-RE SNR of a cell of gain 0 dB through a channel of unit mean gain,
// level_dbfs the RMS of such a cell's SSB symbols plus noise against 32768.
class rfl_ssb_capture;
  static function void make(rfl_ssb_air air, real snr_db, real cfo_hz, real level_dbfs,
                            int len, int unsigned seed, ref bit [63:0] pairs[$],
                            output real scale, output real noise_var);
    rfl_rng rng = new(seed ^ 32'hC0FFEE11);
    real x_re[2][], x_im[2][];
    real noise_sd, phase, re, im, cs, sn;
    bit [15:0] q[2][2];
    noise_var = $pow(10.0, -snr_db / 10.0);
    noise_sd = $sqrt(noise_var / 2.0);
    scale = 32768.0 * $pow(10.0, level_dbfs / 20.0) /
        $sqrt(240.0 / air.cfg.fft_size() + noise_var);
    air.render(0, len, x_re, x_im);
    pairs.delete();
    for (int m = 0; m < len; m++) begin
      phase = 2.0 * RFL_PI * cfo_hz * real'(m) / RFL_FS_HZ;
      cs = $cos(phase);
      sn = $sin(phase);
      for (int a = 0; a < 2; a++) begin
        re = x_re[a][m] + noise_sd * rng.gauss();
        im = x_im[a][m] + noise_sd * rng.gauss();
        q[a][0] = rfl_transceiver::quantize(scale * (re * cs - im * sn));
        q[a][1] = rfl_transceiver::quantize(scale * (re * sn + im * cs));
      end
      pairs.push_back({q[1][1], q[1][0], q[0][1], q[0][0]});
    end
  endfunction
endclass

// One expected PBCH RE with the local estimates of both antennas
class rfl_pbch_re;
  int sym;
  int sc;
  real y_re[2];
  real y_im[2];
  real h_re[2];
  real h_im[2];
  real tx_re;
  real tx_im;
endclass

// Expected PBCH output of one occasion
class rfl_pbch_exp;
  rfl_pbch_re res[3][$];
  real noise[3];
  real noise_inner[3];
  real inner_share[3];
endclass

// Taps of half-band stage k (1 from the ingress side) of the SSB
// transform, h[j] at offset j - (size - 1) / 2 input samples of the stage
function automatic void rfl_ssb_stage_taps(int stage, output real h[]);
  int hb1[2] = '{75, -12};
  int hb2[12] = '{5200, -1696, 988, -664, 483, -356, 267, -202, 150, -108, 76, -87};
  int pairs = (stage == 1) ? 2 : 12;
  real c;
  h = new[4 * pairs - 1];
  foreach (h[j]) h[j] = 0.0;
  h[2 * pairs - 1] = 0.5;
  for (int i = 0; i < pairs; i++) begin
    c = (stage == 1) ? real'(hb1[i]) / 256.0 : real'(hb2[i]) / 16384.0;
    h[2 * pairs - 2 - 2 * i] = c;
    h[2 * pairs + 2 * i] = c;
  end
endfunction

// Input pairs the chain reaches on either side of the output's sample time
function automatic int rfl_ssb_chain_reach(rfl_ssb_cfg cfg);
  int reach = 0;
  real h[];
  for (int k = 1; (1 << k) <= cfg.decim(); k++) begin
    rfl_ssb_stage_taps(k, h);
    reach += (h.size() - 1) / 2 * (1 << (k - 1));
  end
  return reach;
endfunction

// Decimated stream of the SSB transform in real arithmetic: the mixer and
// the half-band stages evaluated at sample times first + n D for n below
// count. x holds the ingress output from sample time x_first on, and the
// mixer's phase is 0 at sample time phase_ref.
function automatic void rfl_ssb_chain(rfl_ssb_cfg cfg, real x_re[], real x_im[],
                                      longint x_first,
                                      longint first, int count, longint phase_ref,
                                      output real s_re[],
                                      output real s_im[]);
  int d = cfg.decim(), reach = rfl_ssb_chain_reach(cfg), stages = $clog2(cfg.decim());
  int lead[4], size;
  real cur_re[], cur_im[], next_re[], next_im[], h[], angle;
  longint t;

  // Reach of every stage's output grid before first
  lead[stages] = 0;
  for (int k = stages; k >= 1; k--) begin
    rfl_ssb_stage_taps(k, h);
    lead[k-1] = lead[k] + (h.size() - 1) / 2 * (1 << (k - 1));
  end
  if (first - reach < x_first || first + longint'(count - 1) * d + reach >= x_first + x_re.size())
    $fatal(1, "rfl_ssb_chain: samples %0d to %0d outside the %0d kept from %0d", first - reach,
           first + longint'(count - 1) * d + reach, x_re.size(), x_first);

  // Mix to the SSB's centre
  size = (count - 1) * d + 2 * lead[0] + 1;
  cur_re = new[size];
  cur_im = new[size];
  for (int m = 0; m < size; m++) begin
    t = first - lead[0] + m;
    angle = -2.0 * RFL_PI * cfg.shift_hz() * real'(t - phase_ref) / RFL_FS_HZ;
    cur_re[m] = x_re[t - x_first] * $cos(angle) - x_im[t - x_first] * $sin(angle);
    cur_im[m] = x_re[t - x_first] * $sin(angle) + x_im[t - x_first] * $cos(angle);
  end

  // Each stage on the grid of its output rate, centred on its middle tap
  for (int k = 1; k <= stages; k++) begin
    int half, step = 1 << (k - 1);
    rfl_ssb_stage_taps(k, h);
    half = (h.size() - 1) / 2;
    size = ((count - 1) * d + 2 * lead[k]) / (2 * step) + 1;
    next_re = new[size];
    next_im = new[size];
    for (int j = 0; j < size; j++) begin
      int centre = (2 * step * j + lead[k-1] - lead[k]) / step;
      next_re[j] = 0.0;
      next_im[j] = 0.0;
      foreach (h[i]) begin
        if (h[i] == 0.0) continue;
        next_re[j] += h[i] * cur_re[centre + i - half];
        next_im[j] += h[i] * cur_im[centre + i - half];
      end
    end
    cur_re = next_re;
    cur_im = next_im;
  end
  s_re = cur_re;
  s_im = cur_im;
endfunction

// SSB transform of the specification: the 256-point transform of the
// decimated stream from useful_first on, with the mixer's phase restarted
// there and cfo_hz removed
function automatic void rfl_ssb_transform_stream(rfl_ssb_cfg cfg, real x_re[], real x_im[],
                                                 longint x_first, longint useful_first,
                                                 real cfo_hz,
                                                 output real y_re[], output real y_im[]);
  real s_re[], s_im[], angle, re, im;
  rfl_ssb_chain(cfg, x_re, x_im, x_first, useful_first, 256, useful_first, s_re, s_im);
  for (int n = 0; n < 256; n++) begin
    angle = -2.0 * RFL_PI * cfo_hz * real'(n * cfg.decim()) / RFL_FS_HZ;
    re = s_re[n] * $cos(angle) - s_im[n] * $sin(angle);
    im = s_re[n] * $sin(angle) + s_im[n] * $cos(angle);
    s_re[n] = re;
    s_im[n] = im;
  end
  rfl_fft::run(s_re, s_im, 0);
  y_re = new[240];
  y_im = new[240];
  for (int k = 0; k < 240; k++) begin
    y_re[k] = s_re[(k + 136) % 256];
    y_im[k] = s_im[(k + 136) % 256];
  end
endfunction

// Mean |Y|^2 over the SSS REs and both antennas of the cells in list alone,
// in the SSS window whose useful part starts at render time sss_useful, in
// units of one RE's power through a flat channel
function automatic real rfl_ssb_sss_power(rfl_ssb_cfg cfg, rfl_ssb_cell list[$],
                                          longint sss_useful);
  int reach = rfl_ssb_chain_reach(cfg), len = 255 * cfg.decim() + 2 * reach + 1;
  longint first = sss_useful - reach;
  real x_re[2][], x_im[2][], y_re[], y_im[], sum = 0.0;
  if (list.size() == 0) return 0.0;
  for (int a = 0; a < 2; a++) begin
    x_re[a] = new[len];
    x_im[a] = new[len];
    foreach (x_re[a][i]) begin
      x_re[a][i] = 0.0;
      x_im[a][i] = 0.0;
    end
  end
  foreach (list[c]) list[c].render(cfg, first, len, x_re, x_im);
  for (int a = 0; a < 2; a++) begin
    rfl_ssb_transform_stream(cfg, x_re[a], x_im[a], first, sss_useful, 0.0, y_re, y_im);
    for (int k = 56; k <= 182; k++) sum += y_re[k] ** 2 + y_im[k] ** 2;
  end
  return sum / 254.0 * real'(cfg.fft_size()) / 65536.0;
endfunction

// Taps of the whole chain on the 30.72 Msps stream, g[q + reach]
function automatic void rfl_ssb_cascade(rfl_ssb_cfg cfg, output real g[]);
  real h[], next[];
  g = new[1];
  g[0] = 1.0;
  for (int k = 1; (1 << k) <= cfg.decim(); k++) begin
    int step = 1 << (k - 1);
    rfl_ssb_stage_taps(k, h);
    next = new[g.size() + (h.size() - 1) * step];
    foreach (next[i]) next[i] = 0.0;
    foreach (g[i])
      foreach (h[j]) next[i + j * step] += g[i] * h[j];
    g = next;
  end
endfunction

// Receiver noise on an SSS RE of Y for white noise of unit power per sample,
// in units of one RE's power through a flat channel: the chain's power gain
// at the RE plus its aliases, averaged over the SSS REs
function automatic real rfl_ssb_noise_gain(rfl_ssb_cfg cfg);
  real g[], sum = 0.0, nu, re, im;
  int d = cfg.decim(), reach;
  rfl_ssb_cascade(cfg, g);
  reach = (g.size() - 1) / 2;
  for (int k = 56; k <= 182; k++)
    for (int m = 0; m < d; m++) begin
      nu = (real'(k - 120) / 256.0 + real'(m)) / real'(d);
      re = 0.0;
      im = 0.0;
      foreach (g[q]) begin
        re += g[q] * $cos(2.0 * RFL_PI * nu * real'(q - reach));
        im -= g[q] * $sin(2.0 * RFL_PI * nu * real'(q - reach));
      end
      sum += re * re + im * im;
    end
  return sum / 127.0;
endfunction

// Ingress output of one antenna around a window, from a reference receiver
function automatic void rfl_ssb_segment(rfl_ref_rx rx, rfl_ssb_cfg cfg, longint first,
                                        int count, int ant, output longint x_first,
                                        output real x_re[], output real x_im[]);
  int reach = rfl_ssb_chain_reach(cfg), len;
  longint slot;
  x_first = first - reach;
  len = (count - 1) * cfg.decim() + 2 * reach + 1;
  if (x_first < 0 || x_first + len > rx.pushed || x_first < rx.pushed - rfl_ref_rx::BufSize)
    $fatal(1, "rfl_ssb_segment: pairs %0d to %0d outside the %0d pairs kept", x_first,
           x_first + len - 1, rx.pushed);
  x_re = new[len];
  x_im = new[len];
  for (int m = 0; m < len; m++) begin
    slot = (x_first + m) % rfl_ref_rx::BufSize;
    x_re[m] = rx.buf_re[ant][slot];
    x_im[m] = rx.buf_im[ant][slot];
  end
endfunction

// SSB transform on the ingress output kept by a reference receiver
function automatic void rfl_ssb_transform(rfl_ref_rx rx, rfl_ssb_cfg cfg, longint useful_first,
                                          int ant, real cfo_hz, output real y_re[],
                                          output real y_im[]);
  real x_re[], x_im[];
  longint x_first;
  rfl_ssb_segment(rx, cfg, useful_first, 256, ant, x_first, x_re, x_im);
  rfl_ssb_transform_stream(cfg, x_re, x_im, x_first, useful_first, cfo_hz, y_re, y_im);
endfunction

// Decimated stream around one SSB window: x[m] for m = 0 to size - 1 is
// decimated sample m - lead of the window at useful_first, mixer phase 0 at
// useful_first, or zeros when the reference receiver no longer keeps it
function automatic void rfl_ssb_decimated(rfl_ref_rx rx, rfl_ssb_cfg cfg, longint useful_first,
                                          int ant, int lead, int size, output real x_re[],
                                          output real x_im[]);
  real in_re[], in_im[];
  longint first = useful_first - longint'(lead) * cfg.decim(), x_first;
  int reach = rfl_ssb_chain_reach(cfg);
  if (first - reach < 0 || first + longint'(size - 1) * cfg.decim() + reach >= rx.pushed ||
      first - reach < rx.pushed - rfl_ref_rx::BufSize) begin
    x_re = new[size];
    x_im = new[size];
    foreach (x_re[m]) begin
      x_re[m] = 0.0;
      x_im[m] = 0.0;
    end
    return;
  end
  rfl_ssb_segment(rx, cfg, first, size, ant, x_first, in_re, in_im);
  rfl_ssb_chain(cfg, in_re, in_im, x_first, first, size, useful_first, x_re, x_im);
endfunction

// PBCH REs of one SSB with the estimates and noise variance of the
// specification. useful_first[s] is the first pushed pair of symbol s.
function automatic void rfl_pbch_expect(rfl_ref_rx rx, rfl_ssb_cfg cfg, longint useful_first[4],
                                        int cell_id, int issb_bar, real cfo_hz,
                                        rfl_ssb_occasion tx, output rfl_pbch_exp e);
  real y_re[2][4][], y_im[2][4][];
  real ls_re[2][], ls_im[2][], m_re[2][20], m_im[2][20];
  real d_re, d_im, sum_sq, sum_inner;
  int count, count_inner, v = cell_id % 4;
  rfl_pbch_re re;
  e = new();
  for (int a = 0; a < 2; a++)
    for (int s = 0; s < 4; s++)
      rfl_ssb_transform(rx, cfg, useful_first[s], a, cfo_hz, y_re[a][s], y_im[a][s]);
  for (int s = 1; s < 4; s++) begin
    // LS at the DMRS and its mean per RB
    for (int a = 0; a < 2; a++) begin
      ls_re[a] = new[240];
      ls_im[a] = new[240];
      for (int r = 0; r < 20; r++) begin
        m_re[a][r] = 0.0;
        m_im[a][r] = 0.0;
      end
      for (int k = 0; k < 240; k++) begin
        if (!rfl_ssb_is_dmrs(s, k, cell_id)) continue;
        rfl_ssb_dmrs_value(cell_id, issb_bar, s, k, d_re, d_im);
        ls_re[a][k] = y_re[a][s][k] * d_re + y_im[a][s][k] * d_im;
        ls_im[a][k] = y_im[a][s][k] * d_re - y_re[a][s][k] * d_im;
        m_re[a][k/12] += ls_re[a][k] / 3.0;
        m_im[a][k/12] += ls_im[a][k] / 3.0;
      end
    end

    // Noise from the spread of the LS estimates about their RB mean, also
    // over RBs 1 to 18 alone, whose DMRS lie in the chain's passband
    sum_sq = 0.0;
    count = 0;
    sum_inner = 0.0;
    count_inner = 0;
    for (int a = 0; a < 2; a++)
      for (int k = 0; k < 240; k++) begin
        real term;
        if (!rfl_ssb_is_dmrs(s, k, cell_id)) continue;
        term = (ls_re[a][k] - m_re[a][k/12]) ** 2 + (ls_im[a][k] - m_im[a][k/12]) ** 2;
        sum_sq += term;
        count++;
        if (k / 12 >= 1 && k / 12 <= 18) begin
          sum_inner += term;
          count_inner++;
        end
      end
    e.noise[s-1] = 1.5 * sum_sq / real'(count);
    e.noise_inner[s-1] = 1.5 * sum_inner / real'(count_inner);
    e.inner_share[s-1] = real'(count_inner) / real'(count);

    for (int k = 0; k < 240; k++) begin
      if (!rfl_ssb_is_pbch(s, k, cell_id)) continue;
      re = new();
      re.sym = s;
      re.sc = k;
      for (int a = 0; a < 2; a++) begin
        re.y_re[a] = y_re[a][s][k];
        re.y_im[a] = y_im[a][s][k];
        re.h_re[a] = m_re[a][k/12];
        re.h_im[a] = m_im[a][k/12];
      end
      if (tx != null) begin
        re.tx_re = tx.g_re[s*240+k];
        re.tx_im = tx.g_im[s*240+k];
      end
      e.res[s-1].push_back(re);
    end
  end
endfunction

// Control-stream beat fields in real units, with the packet's exponent
function automatic void rfl_ctrl_decode(bit [63:0] tdata, int exponent, output real v0_re,
                                        output real v0_im, output real v1_re,
                                        output real v1_im, output int sym, output int sc,
                                        output real noise);
  real unit = $pow(2.0, real'(exponent));
  v0_re = real'($signed(tdata[11:0])) * unit;
  v0_im = real'($signed(tdata[23:12])) * unit;
  v1_re = real'($signed(tdata[35:24])) * unit;
  v1_im = real'($signed(tdata[47:36])) * unit;
  sym = int'(tdata[51:48]);
  sc = int'(tdata[62:52]);
  noise = real'(tdata[62:48]) * unit * unit / 64.0;
endfunction

// MRC of one RE with its local estimates
function automatic void rfl_pbch_mrc(real y_re[2], real y_im[2], real h_re[2], real h_im[2],
                                     output real z_re, output real z_im, output real power);
  z_re = 0.0;
  z_im = 0.0;
  power = 0.0;
  for (int a = 0; a < 2; a++) begin
    z_re += h_re[a] * y_re[a] + h_im[a] * y_im[a];
    z_im += h_re[a] * y_im[a] - h_im[a] * y_re[a];
    power += h_re[a] ** 2 + h_im[a] ** 2;
  end
  if (power > 0.0) begin
    z_re /= power;
    z_im /= power;
  end
endfunction
