// Ideal receiver in real arithmetic

class rfl_ref_rx;
  localparam int BufSize = 1 << 18;

  // Ingress settings
  int dc_shift = 10;
  bit dc_freeze = 0;
  int gain = 4;
  bit [31:0] nco_freq = 0;

  // Round the gain's output only while the block derotates at this
  // receiver's own phase. Under the tracking loop's frequency or an ideal
  // offset the block's phase is not known here, and the unrounded value,
  // which is the mean of the block's rounded one, is kept instead.
  bit round_output = 1;

  // Frequency the NCO takes from pair nco_step_at on (-1 for none)
  longint nco_step_at = -1;
  bit [31:0] nco_step_freq = 0;

  // Ingress state
  bit [31:0] phase = 0;
  real dc_est[2][2];
  longint pushed = 0;
  real buf_re[2][];
  real buf_im[2][];

  // Saturation at the block's NCO phase when clip_late is set: the buffer
  // then holds unsaturated values, and from pair block_from[i] on the block
  // derotates with block_base plus block_trk[i]
  bit clip_late = 0;
  bit [31:0] block_base = 0;
  longint block_from[$];
  bit [31:0] block_trk[$];
  bit [31:0] block_start[$];
  bit [31:0] phase_buf[];

  // Intermediate results of the last predict: per symbol l and subcarrier k
  // at index l * 12 * NRB + k the demodulated values per antenna and the
  // estimates per layer and antenna, and per DMRS symbol and RB group the
  // noise covariance and variance
  real y_re[2][];
  real y_im[2][];
  real h_re[2][2][];
  real h_im[2][2][];
  real cov00[14][];
  real cov11[14][];
  real cov01_re[14][];
  real cov01_im[14][];
  real noise_var[14][];
  int dmrs_used[14];
  real fft_step[14];

  // Phase records in 2^-16 turns and timing records in 1/256 sample pairs of
  // the last predict, without the loops' own contributions
  int rec_phase[14];
  int rec_time[14];

  // Delay of the signal at each symbol of the slot to predict, in samples,
  // which the ideal timing record holds
  real rec_delay[14] = '{default: 0.0};

  function new();
    for (int a = 0; a < 2; a++) begin
      buf_re[a] = new[BufSize];
      buf_im[a] = new[BufSize];
    end
    phase_buf = new[BufSize];
    soft_reset();
  endfunction

  function void set_ingress(int dc_shift, bit dc_freeze, int gain, bit [31:0] nco_freq);
    this.dc_shift = (dc_shift < 4) ? 4 : dc_shift;
    this.dc_freeze = dc_freeze;
    this.gain = gain;
    this.nco_freq = nco_freq;
  endfunction

  // Clear the NCO phase and the DC estimates, as both resets do
  function void soft_reset();
    phase = 0;
    foreach (dc_est[a, c]) dc_est[a][c] = 0.0;
  endfunction

  function void push(bit [63:0] pair);
    real x, x_dc[2], y[2], angle, cs, sn;
    real g = $pow(2.0, real'(gain)) / 16.0;
    int slot = int'(pushed % BufSize);
    angle = 2.0 * RFL_PI * real'(phase) / 4294967296.0;
    cs = $cos(angle);
    sn = $sin(angle);
    for (int a = 0; a < 2; a++) begin
      // Remove DC with the estimate before this pair's update, rounded to 2^-4
      for (int c = 0; c < 2; c++) begin
        x = real'($signed(pair[32 * a + 16 * c +: 16]));
        x_dc[c] = x - round_half_up(dc_est[a][c] * 16.0) / 16.0;
        if (x_dc[c] > 32767.9375) x_dc[c] = 32767.9375;
        if (x_dc[c] < -32768.0) x_dc[c] = -32768.0;
        if (!dc_freeze) dc_est[a][c] += (x - dc_est[a][c]) / $pow(2.0, real'(dc_shift));
      end

      // Derotate, apply the gain and round, then saturate to 12 bits
      y[0] = g * (x_dc[0] * cs + x_dc[1] * sn);
      y[1] = g * (x_dc[1] * cs - x_dc[0] * sn);
      if (round_output)
        foreach (y[c]) y[c] = round_half_up(y[c]);
      if (!clip_late)
        foreach (y[c]) y[c] = saturate(y[c]);
      buf_re[a][slot] = y[0];
      buf_im[a][slot] = y[1];
    end
    phase_buf[slot] = phase;
    pushed++;
    if (pushed == nco_step_at) nco_freq = nco_step_freq;
    phase += nco_freq;
  endfunction

  static function real round_half_up(real x);
    return $floor(x + 0.5);
  endfunction

  static function real saturate(real x);
    if (x > 2047.0) return 2047.0;
    if (x < -2048.0) return -2048.0;
    return x;
  endfunction

  // Take the block's NCO increment NCO_FREQ plus trk from pair first on
  function void block_nco(longint first, bit [31:0] trk);
    bit [31:0] start = 0;
    int n = block_from.size();
    if (n > 0) begin
      if (first <= block_from[n - 1]) return;
      start = block_start[n - 1] + (block_base + block_trk[n - 1]) * 32'(first - block_from[n - 1]);
    end
    block_from.push_back(first);
    block_trk.push_back(trk);
    block_start.push_back(start);
  endfunction

  // Pair i of antenna a from the buffer. With clip_late the value is
  // saturated where the block derotates, at phase psi from the model's
  // own NCO, and turned back onto the model's phase.
  function void sample(int a, longint i, output real re, output real im);
    bit [31:0] psi, block_phase = 0;
    real angle, cs, sn, b_re, b_im;
    int n;
    re = buf_re[a][i % BufSize];
    im = buf_im[a][i % BufSize];
    if (!clip_late || re * re + im * im <= 2047.0 * 2047.0) return;

    // Find the block's phase at pair i
    n = block_from.size();
    for (int e = n - 1; e >= 0; e--)
      if (block_from[e] <= i) begin
        block_phase = block_start[e] + (block_base + block_trk[e]) * 32'(i - block_from[e]);
        break;
      end
    if (n == 0 || block_from[0] > i) block_phase = block_base * 32'(i);
    psi = phase_buf[i % BufSize] - block_phase;
    angle = 2.0 * RFL_PI * real'(psi) / 4294967296.0;
    cs = $cos(angle);
    sn = $sin(angle);
    b_re = saturate(re * cs - im * sn);
    b_im = saturate(re * sn + im * cs);
    re = b_re * cs + b_im * sn;
    im = b_im * cs - b_re * sn;
  endfunction

  // Y[k] of the N-sample window starting at sample start of t, with the
  // window advance removed, and the largest I or Q part over all N bins
  static function void demod_array(rfl_carrier c, ref real t_re[], ref real t_im[], input int start,
                                   ref real out_re[], ref real out_im[], output real peak);
    int n = c.fft_size();
    int nsc = 12 * c.nrb;
    real b_re[], b_im[];
    real angle, cs, sn, re, im;
    b_re = new[n];
    b_im = new[n];
    for (int i = 0; i < n; i++) begin
      b_re[i] = t_re[start + i];
      b_im[i] = t_im[start + i];
    end
    rfl_fft::run(b_re, b_im, 0);

    // Rotate bin m by exp(+j 2 pi m w / N)
    peak = 0.0;
    for (int m = 0; m < n; m++) begin
      angle = 2.0 * RFL_PI * real'((m * c.win) % n) / real'(n);
      cs = $cos(angle);
      sn = $sin(angle);
      re = b_re[m] * cs - b_im[m] * sn;
      im = b_re[m] * sn + b_im[m] * cs;
      b_re[m] = re;
      b_im[m] = im;
      if (re > peak) peak = re;
      if (-re > peak) peak = -re;
      if (im > peak) peak = im;
      if (-im > peak) peak = -im;
    end
    out_re = new[nsc];
    out_im = new[nsc];
    for (int k = 0; k < nsc; k++) begin
      out_re[k] = b_re[(k - 6 * c.nrb + n) % n];
      out_im[k] = b_im[(k - 6 * c.nrb + n) % n];
    end
  endfunction

  // Demodulate the window of one symbol of pushed pairs
  function void demod(rfl_carrier c, longint first, int ant, ref real out_re[], ref real out_im[],
                      output real peak);
    int n = c.fft_size();
    real t_re[], t_im[];
    if (first < 0 || first + n > pushed || first < pushed - BufSize)
      $fatal(1, "rfl_ref_rx: window %0d to %0d is outside the %0d pushed pairs kept", first,
             first + n - 1, pushed);
    t_re = new[n];
    t_im = new[n];
    for (int i = 0; i < n; i++) sample(ant, first + i, t_re[i], t_im[i]);
    demod_array(c, t_re, t_im, 0, out_re, out_im, peak);
  endfunction

  // Frequency error in Hz that tracking takes from the CP correlation of
  // symbol l, whose CP starts at pair first. The block rounds its own
  // samples, derotated with another NCO phase, so its sum differs from this
  // one by independent rounding of both factors. sd_hz returns the standard
  // deviation that this difference gives the error.
  function real cp_error_hz(rfl_carrier c, longint first, int l, output real sd_hz);
    int n = c.fft_size();
    int span = (c.mu == 0) ? 96 : 48;
    int last = c.cp_len(l) - c.win - 1;
    int lo = last + 1 - span;
    real acc_re = 0.0, acc_im = 0.0, power = 0.0;
    real x_re, x_im, y_re, y_im;
    sd_hz = 0.0;
    if (lo < 1) lo = 1;
    if (first + lo < pushed - BufSize || first + last + n >= pushed)
      $fatal(1, "rfl_ref_rx: CP of the symbol at pair %0d is outside the %0d pairs pushed", first,
             pushed);
    for (int a = 0; a < 2; a++)
      for (int i = lo; i <= last; i++) begin
        sample(a, first + i, x_re, x_im);
        sample(a, first + i + n, y_re, y_im);
        x_re = cp_part(x_re);
        x_im = cp_part(x_im);
        y_re = cp_part(y_re);
        y_im = cp_part(y_im);
        acc_re += x_re * y_re + x_im * y_im;
        acc_im += x_im * y_re - x_re * y_im;
        power += x_re * x_re + x_im * x_im + y_re * y_re + y_im * y_im;
      end
    if (acc_re == 0.0 && acc_im == 0.0) return 0.0;

    // Two roundings of variance 1/12 per part, half of it across the sum
    sd_hz = $sqrt(power / 6.0) / $sqrt(acc_re * acc_re + acc_im * acc_im) / (2.0 * RFL_PI) *
        RFL_FS_HZ / real'(n);
    return -$atan2(acc_im, acc_re) / (2.0 * RFL_PI) * RFL_FS_HZ / real'(n);
  endfunction

  // One part of a CP sample at 8 bits, as the correlator takes it
  static function real cp_part(real x);
    real r = $floor(x / 16.0 + 0.5);
    if (r > 127.0) r = 127.0;
    if (r < -128.0) r = -128.0;
    return r;
  endfunction

  // DMRS phase between DMRS symbols p < d of a job, whose windows start at
  // pairs first_p and first_d, in turns. Each despread pilot is first turned
  // by its symbol's window timing time_p or time_d (1/256 sample pairs) at
  // the middle subcarrier of its CDM pair, and summed per antenna, layer and
  // 8-RB chunk of the carrier. The angle is that of the sum over chunks,
  // antennas and layers of S_d conj(S_p). sd_turns is the deviation that the
  // rounding of the FFT output gives it. pilot_turns is the angle of the
  // same products taken pilot by pilot, and chunk_power the power of symbol
  // p's pilots per chunk.
  function real dmrs_phase_turns(rfl_carrier c, rfl_job job, int p, int d, longint first_p,
                                 longint first_d, real time_p, real time_d, output real sd_turns,
                                 output real pilot_turns, output real chunk_power[]);
    int n = c.fft_size();
    int np = job.pilots_per_rb();
    int chunks = (c.nrb + 7) / 8;
    int size = 2 * 2 * np * c.nrb;
    int sym[2];
    longint first[2];
    real rec[2];
    int count[];
    real q[2];
    real h_re[2][], h_im[2][], sum_re[2][], sum_im[2][];
    bit used[];
    real out_re[2][], out_im[2][], peak;
    real acc_re = 0.0, acc_im = 0.0, var_sum = 0.0, chunk_re = 0.0, chunk_im = 0.0;
    sym = '{p, d};
    first = '{first_p, first_d};
    rec = '{time_p, time_d};
    count = new[4 * chunks];
    foreach (count[i]) count[i] = 0;
    used = new[size];
    foreach (used[i]) used[i] = 0;
    chunk_power = new[chunks];
    foreach (chunk_power[i]) chunk_power[i] = 0.0;

    for (int s = 0; s < 2; s++) begin
      bit bits[];
      h_re[s] = new[size];
      h_im[s] = new[size];
      sum_re[s] = new[4 * chunks];
      sum_im[s] = new[4 * chunks];
      foreach (sum_re[s][i]) begin
        sum_re[s][i] = 0.0;
        sum_im[s][i] = 0.0;
      end

      // Demodulate both antennas on the given window
      q[s] = 0.0;
      for (int a = 0; a < 2; a++) begin
        demod(c, first[s], a, out_re[a], out_im[a], peak);
        if (peak / 256.0 > q[s]) q[s] = peak / 256.0;
      end
      rfl_gold(rfl_pdsch_dmrs_cinit(job.slot, sym[s], job.nid, job.nscid), 0,
               4 * np * (c.crb0 + c.nrb) + 4, bits);

      // Despread, then turn by the timing record
      for (int layer = 0; layer < job.layers; layer++) begin
        int port = job.port_of(layer);
        for (int r = 0; r < c.nrb; r++) begin
          if (!job.rb_allocated(c, r)) continue;
          for (int j = 0; j < np; j++) begin
            real k_mid = 12.0 * r + 0.5 * real'(job.pilot_re(j, 0, port) + job.pilot_re(j, 1, port));
            real angle = -2.0 * RFL_PI * rec[s] * (k_mid - 6.0 * c.nrb) / (256.0 * n);
            for (int a = 0; a < 2; a++) begin
              real acc_p_re = 0.0, acc_p_im = 0.0, r_re, r_im, wf;
              int m = np * (c.crb0 + r) + j;
              int i = ((layer * 2 + a) * c.nrb + r) * np + j;
              int g = (layer * 2 + a) * chunks + r / 8;
              for (int kp = 0; kp < 2; kp++) begin
                int k = 12 * r + job.pilot_re(j, kp, port);
                wf = job.wf(port, kp);
                rfl_qpsk(bits[2 * (2 * m + kp)], bits[2 * (2 * m + kp) + 1], r_re, r_im);
                acc_p_re += wf * (r_re * out_re[a][k] + r_im * out_im[a][k]);
                acc_p_im += wf * (r_re * out_im[a][k] - r_im * out_re[a][k]);
              end
              acc_p_re *= 0.5;
              acc_p_im *= 0.5;
              h_re[s][i] = acc_p_re * $cos(angle) - acc_p_im * $sin(angle);
              h_im[s][i] = acc_p_re * $sin(angle) + acc_p_im * $cos(angle);
              sum_re[s][g] += h_re[s][i];
              sum_im[s][g] += h_im[s][i];
              if (s == 0) count[g]++;
              used[i] = 1;
              if (s == 0) chunk_power[r / 8] += h_re[s][i] ** 2 + h_im[s][i] ** 2;
            end
          end
        end
      end
    end

    // Products per pilot
    foreach (used[i]) begin
      if (!used[i]) continue;
      acc_re += h_re[1][i] * h_re[0][i] + h_im[1][i] * h_im[0][i];
      acc_im += h_im[1][i] * h_re[0][i] - h_re[1][i] * h_im[0][i];
    end
    pilot_turns = $atan2(acc_im, acc_re) / (2.0 * RFL_PI);

    // Products per chunk, and the rounding of both factors (q^2/12 per part
    // and pilot before the despreading average)
    for (int g = 0; g < 4 * chunks; g++) begin
      chunk_re += sum_re[1][g] * sum_re[0][g] + sum_im[1][g] * sum_im[0][g];
      chunk_im += sum_im[1][g] * sum_re[0][g] - sum_re[1][g] * sum_im[0][g];
      var_sum += real'(count[g]) * ((sum_re[0][g] ** 2 + sum_im[0][g] ** 2) * q[1] * q[1] +
                                    (sum_re[1][g] ** 2 + sum_im[1][g] ** 2) * q[0] * q[0]) / 12.0;
    end
    sd_turns = $sqrt(var_sum / 2.0) / $sqrt(chunk_re * chunk_re + chunk_im * chunk_im) /
        (2.0 * RFL_PI);
    return $atan2(chunk_im, chunk_re) / (2.0 * RFL_PI);
  endfunction

  // Records of a slot whose first sample is pair slot_first. The carrier
  // phase is recorded at each CP end with the slips taken out, which leaves
  // the nominal time of the symbol's useful part, and every slip moves the
  // timing by one sample pair.
  function void make_records(rfl_carrier c, longint slot_first, int shift[14]);
    bit [31:0] theta;
    for (int l = 0; l < 14; l++) begin
      theta = c.carrier_phase * 32'(slot_first + c.sym_start(l) + c.cp_len(l));
      rec_phase[l] = int'(16'(-theta[31:16]));
      rec_time[l] = int'($floor(256.0 * (real'(shift[l]) - rec_delay[l]) + 0.5));
    end
  endfunction

  // Rotation of the equalizer for symbol l on the estimate of symbol d at
  // subcarrier k, in turns
  function real record_turns(rfl_carrier c, int l, int d, int k);
    int dp = int'($signed(16'(rec_phase[l] - rec_phase[d])));
    return -(real'(dp) / 65536.0 +
             real'(rec_time[l] - rec_time[d]) * real'(k - 6 * c.nrb) / (256.0 * c.fft_size()));
  endfunction

  // DMRS symbol used by PDSCH symbol l
  static function int choose_dmrs(rfl_job job, int l);
    int dp = -1, dn = -1, count = 0;
    if (job.dmrs_sym[l]) return l;
    for (int d = 0; d < l; d++) if (job.dmrs_sym[d]) dp = d;
    for (int d = 13; d > l; d--) if (job.dmrs_sym[d]) dn = d;
    if (dp < 0) return dn;
    if (dn < 0) return dp;
    for (int i = l; i <= dn; i++) if (job.pdsch_sym[i]) count++;
    if (dn - l < l - dp && count <= 3) return dn;
    return dp;
  endfunction

  // MRC and SINR of one RE with the PDSCH channel (power offset removed)
  static function void mrc(real h0_re, real h0_im, real h1_re, real h1_im, real y0_re, real y0_im,
                           real y1_re, real y1_im, real sigma2, output real x_re, output real x_im,
                           output real sinr);
    real den = h0_re * h0_re + h0_im * h0_im + h1_re * h1_re + h1_im * h1_im;
    real num_re = h0_re * y0_re + h0_im * y0_im + h1_re * y1_re + h1_im * y1_im;
    real num_im = h0_re * y0_im - h0_im * y0_re + h1_re * y1_im - h1_im * y1_re;
    if (den <= 0.0) begin
      x_re = 0.0;
      x_im = 0.0;
      sinr = 0.0;
      return;
    end
    x_re = num_re / den;
    x_im = num_im / den;
    sinr = (sigma2 > 0.0) ? den / sigma2 : 1.0e12;
  endfunction

  // MMSE-IRC of two layers: H[a][l], Y[a] and the noise covariance R. Gives
  // the unbiased x, SINR and the norm g of the equalizer row per layer.
  static function void irc(real hr[2][2], real hi[2][2], real yr[2], real yi[2], real r00,
                           real r11, real r01_re, real r01_im, output real x_re[2],
                           output real x_im[2], output real sinr[2], output real g[2]);
    real a00, a11, a01_re, a01_im, det;
    real inv_re[2][2], inv_im[2][2];
    real b_re[2][2], b_im[2][2];
    real nu, acc, gr, gi;

    // A = H H^H + R
    a00 = r00 + hr[0][0] ** 2 + hi[0][0] ** 2 + hr[0][1] ** 2 + hi[0][1] ** 2;
    a11 = r11 + hr[1][0] ** 2 + hi[1][0] ** 2 + hr[1][1] ** 2 + hi[1][1] ** 2;
    a01_re = r01_re;
    a01_im = r01_im;
    for (int l = 0; l < 2; l++) begin
      a01_re += hr[0][l] * hr[1][l] + hi[0][l] * hi[1][l];
      a01_im += hi[0][l] * hr[1][l] - hr[0][l] * hi[1][l];
    end
    det = a00 * a11 - a01_re ** 2 - a01_im ** 2;
    if (det <= 0.0) begin
      foreach (x_re[l]) begin
        x_re[l] = 0.0;
        x_im[l] = 0.0;
        sinr[l] = 0.0;
        g[l] = 0.0;
      end
      return;
    end

    // A^-1 = adj(A) / det(A)
    inv_re[0][0] = a11 / det;
    inv_im[0][0] = 0.0;
    inv_re[1][1] = a00 / det;
    inv_im[1][1] = 0.0;
    inv_re[0][1] = -a01_re / det;
    inv_im[0][1] = -a01_im / det;
    inv_re[1][0] = -a01_re / det;
    inv_im[1][0] = a01_im / det;

    // B = H^H A^-1, nu_l = (B H)[l][l], G = B / nu
    for (int l = 0; l < 2; l++) begin
      for (int a = 0; a < 2; a++) begin
        b_re[l][a] = 0.0;
        b_im[l][a] = 0.0;
        for (int m = 0; m < 2; m++) begin
          b_re[l][a] += hr[m][l] * inv_re[m][a] + hi[m][l] * inv_im[m][a];
          b_im[l][a] += hr[m][l] * inv_im[m][a] - hi[m][l] * inv_re[m][a];
        end
      end
      nu = 0.0;
      for (int a = 0; a < 2; a++) nu += b_re[l][a] * hr[a][l] - b_im[l][a] * hi[a][l];
      x_re[l] = 0.0;
      x_im[l] = 0.0;
      acc = 0.0;
      for (int a = 0; a < 2; a++) begin
        gr = b_re[l][a] / nu;
        gi = b_im[l][a] / nu;
        x_re[l] += gr * yr[a] - gi * yi[a];
        x_im[l] += gr * yi[a] + gi * yr[a];
        acc += gr * gr + gi * gi;
      end
      g[l] = $sqrt(acc);
      sinr[l] = (nu < 1.0) ? nu / (1.0 - nu) : 1.0e12;
    end
  endfunction

  // Expected beats in stream order, tags and positions only
  static function void enumerate(rfl_carrier c, rfl_job job, output rfl_re_exp res[$]);
    rfl_re_exp e;
    res.delete();
    if (job == null || !job.pdsch) return;
    for (int l = 0; l < 14; l++)
      for (int k = 0; k < 12 * c.nrb; k++)
        for (int layer = 0; layer < job.layers; layer++) begin
          if (!job.is_pdsch_re(c, l, k)) continue;
          e = new();
          e.sym = l;
          e.sc = k;
          e.layer = layer;
          e.layers = job.layers;
          e.tag = job.tag;
          e.x_re = 0.0;
          e.x_im = 0.0;
          e.sinr = 0.0;
          res.push_back(e);
        end
  endfunction

  function void predict(rfl_carrier c, rfl_job job, longint slot_first_pair, rfl_wiener w,
                        output rfl_re_exp res[$]);
    int shift[14];
    foreach (shift[l]) shift[l] = 0;
    predict_shifted(c, job, slot_first_pair, shift, w, res);
  endfunction

  // As predict, with symbol l's window moved by shift[l] samples (slips and
  // lost pairs before that symbol inside the slot)
  function void predict_shifted(rfl_carrier c, rfl_job job, longint slot_first_pair,
                                int shift[14], rfl_wiener w, output rfl_re_exp res[$]);
    int nsc = 12 * c.nrb;
    int p, taps, groups;
    int first[$], count[$];
    real out_re[], out_im[], peak;
    real pil_re[2][2][], pil_im[2][2][];
    real sum00[], sum11[], sum01_re[], sum01_im[], n_e[];
    real row_sum[];
    rfl_re_exp e;

    res.delete();
    if (job == null || !job.pdsch) return;
    make_records(c, slot_first_pair, shift);
    p = job.pilots_per_rb();
    taps = job.filter_taps();
    groups = (c.nrb + job.rbg - 1) / job.rbg;

    // Demodulate the PDSCH symbols and keep their FFT rounding steps
    for (int a = 0; a < 2; a++) begin
      y_re[a] = new[14 * nsc];
      y_im[a] = new[14 * nsc];
      for (int layer = 0; layer < 2; layer++) begin
        h_re[layer][a] = new[14 * nsc];
        h_im[layer][a] = new[14 * nsc];
        pil_re[layer][a] = new[p * c.nrb];
        pil_im[layer][a] = new[p * c.nrb];
      end
    end
    for (int l = 0; l < 14; l++) begin
      fft_step[l] = 0.0;
      if (!job.pdsch_sym[l]) continue;
      for (int a = 0; a < 2; a++) begin
        demod(c, slot_first_pair + c.sym_start(l) + shift[l] + c.cp_len(l) - c.win, a, out_re,
              out_im, peak);
        if (peak / 256.0 > fft_step[l]) fft_step[l] = peak / 256.0;
        for (int k = 0; k < nsc; k++) begin
          y_re[a][l * nsc + k] = out_re[k];
          y_im[a][l * nsc + k] = out_im[k];
        end
      end
    end

    job.segments(c, first, count);

    // Sum of the coefficient magnitudes of the row behind each subcarrier's estimate
    row_sum = new[nsc];
    foreach (row_sum[k]) row_sum[k] = 0.0;
    foreach (first[i]) begin
      int m_total = p * count[i];
      int s_max = (m_total - taps > 0) ? m_total - taps : 0;
      for (int q = 0; q < count[i]; q++) begin
        int set = (q == 0) ? job.wset_left : (q == count[i] - 1) ? job.wset_right : job.wset_interior;
        int s = p * q - 2;
        if (s > s_max) s = s_max;
        if (s < 0) s = 0;
        for (int i12 = 0; i12 < 12; i12++)
          for (int t = 0; t < taps && s + t < m_total; t++) begin
            real v = w.value(set, i12, t);
            row_sum[12 * (first[i] + q) + i12] += (v < 0.0) ? -v : v;
          end
      end
    end

    for (int d = 0; d < 14; d++) begin
      bit bits[];
      if (!job.dmrs_sym[d]) continue;
      rfl_gold(rfl_pdsch_dmrs_cinit(job.slot, d, job.nid, job.nscid), 0,
               4 * p * (c.crb0 + c.nrb) + 4, bits);
      sum00 = new[groups];
      sum11 = new[groups];
      sum01_re = new[groups];
      sum01_im = new[groups];
      n_e = new[groups];
      foreach (sum00[g]) begin
        sum00[g] = 0.0;
        sum11[g] = 0.0;
        sum01_re[g] = 0.0;
        sum01_im[g] = 0.0;
        n_e[g] = 0.0;
      end

      for (int layer = 0; layer < job.layers; layer++) begin
        int port = job.port_of(layer);

        // Despread the port's pilots of every allocated RB
        for (int r = 0; r < c.nrb; r++) begin
          if (!job.rb_allocated(c, r)) continue;
          for (int j = 0; j < p; j++)
            for (int a = 0; a < 2; a++) begin
              real acc_re = 0.0, acc_im = 0.0, r_re, r_im, wf;
              int n = p * (c.crb0 + r) + j;
              for (int kp = 0; kp < 2; kp++) begin
                int k = 12 * r + job.pilot_re(j, kp, port);
                wf = job.wf(port, kp);
                rfl_qpsk(bits[2 * (2 * n + kp)], bits[2 * (2 * n + kp) + 1], r_re, r_im);
                acc_re += wf * (r_re * y_re[a][d * nsc + k] + r_im * y_im[a][d * nsc + k]);
                acc_im += wf * (r_re * y_im[a][d * nsc + k] - r_im * y_re[a][d * nsc + k]);
              end
              pil_re[layer][a][p * r + j] = 0.5 * acc_re;
              pil_im[layer][a][p * r + j] = 0.5 * acc_im;
            end
        end

        // Filter per segment, then residuals into the group's covariance
        foreach (first[i]) begin
          int m_total = p * count[i];
          for (int q = 0; q < count[i]; q++) begin
            int r = first[i] + q;
            int set = (q == 0) ? job.wset_left :
                      (q == count[i] - 1) ? job.wset_right : job.wset_interior;
            int s = p * q - 2;
            int s_max = (m_total - taps > 0) ? m_total - taps : 0;
            int base = d * nsc + 12 * r;
            if (s > s_max) s = s_max;
            if (s < 0) s = 0;
            for (int a = 0; a < 2; a++)
              for (int i12 = 0; i12 < 12; i12++) begin
                real acc_re = 0.0, acc_im = 0.0;
                for (int t = 0; t < taps && s + t < m_total; t++) begin
                  acc_re += w.value(set, i12, t) * pil_re[layer][a][p * first[i] + s + t];
                  acc_im += w.value(set, i12, t) * pil_im[layer][a][p * first[i] + s + t];
                end
                h_re[layer][a][base + i12] = acc_re;
                h_im[layer][a][base + i12] = acc_im;
              end
            for (int j = 0; j < p; j++) begin
              int row = job.pilot_offset(j, port);
              int g = r / job.rbg;
              real e_re[2], e_im[2];
              for (int a = 0; a < 2; a++) begin
                e_re[a] = pil_re[layer][a][p * r + j] - h_re[layer][a][base + row];
                e_im[a] = pil_im[layer][a][p * r + j] - h_im[layer][a][base + row];
              end
              sum00[g] += w.bias(set) * (e_re[0] ** 2 + e_im[0] ** 2);
              sum11[g] += w.bias(set) * (e_re[1] ** 2 + e_im[1] ** 2);
              sum01_re[g] += w.bias(set) * (e_re[0] * e_re[1] + e_im[0] * e_im[1]);
              sum01_im[g] += w.bias(set) * (e_im[0] * e_re[1] - e_re[0] * e_im[1]);
              n_e[g] += 1.0;
            end
          end
        end
      end

      cov00[d] = new[groups];
      cov11[d] = new[groups];
      cov01_re[d] = new[groups];
      cov01_im[d] = new[groups];
      noise_var[d] = new[groups];
      foreach (n_e[g]) begin
        real scale = (n_e[g] > 0.0) ? 1.0 / n_e[g] : 0.0;
        cov00[d][g] = scale * sum00[g];
        cov11[d][g] = scale * sum11[g];
        cov01_re[d][g] = scale * sum01_re[g];
        cov01_im[d][g] = scale * sum01_im[g];
        noise_var[d][g] = 0.5 * (cov00[d][g] + cov11[d][g]);
      end
    end

    // Equalize in stream order
    for (int l = 0; l < 14; l++) begin
      int d;
      real scale;
      dmrs_used[l] = -1;
      if (!job.pdsch_sym[l]) continue;
      d = choose_dmrs(job, l);
      dmrs_used[l] = d;
      scale = 1.0 / $sqrt(real'(job.cdm));
      for (int k = 0; k < nsc; k++) begin
        int g = (k / 12) / job.rbg;
        real hr[2][2], hi[2][2], yr[2], yi[2];
        real x_re[2], x_im[2], sinr[2], gain[2], rot_re, rot_im;
        if (!job.is_pdsch_re(c, l, k)) continue;
        if (l != d) begin
          real angle = 2.0 * RFL_PI * record_turns(c, l, d, k);
          rot_re = $cos(angle);
          rot_im = $sin(angle);
        end else begin
          rot_re = 1.0;
          rot_im = 0.0;
        end
        for (int a = 0; a < 2; a++) begin
          yr[a] = rot_re * y_re[a][l * nsc + k] - rot_im * y_im[a][l * nsc + k];
          yi[a] = rot_re * y_im[a][l * nsc + k] + rot_im * y_re[a][l * nsc + k];
          for (int layer = 0; layer < 2; layer++) begin
            hr[a][layer] = scale * h_re[layer][a][d * nsc + k];
            hi[a][layer] = scale * h_im[layer][a][d * nsc + k];
          end
        end
        if (job.layers == 1) begin
          mrc(hr[0][0], hi[0][0], hr[1][0], hi[1][0], yr[0], yi[0], yr[1], yi[1],
              noise_var[d][g], x_re[0], x_im[0], sinr[0]);
          gain[0] = hr[0][0] ** 2 + hi[0][0] ** 2 + hr[1][0] ** 2 + hi[1][0] ** 2;
          gain[0] = (gain[0] > 0.0) ? 1.0 / $sqrt(gain[0]) : 0.0;
        end else begin
          irc(hr, hi, yr, yi, cov00[d][g], cov11[d][g], cov01_re[d][g], cov01_im[d][g], x_re,
              x_im, sinr, gain);
        end
        for (int layer = 0; layer < job.layers; layer++) begin
          e = new();
          e.sym = l;
          e.sc = k;
          e.layer = layer;
          e.layers = job.layers;
          e.tag = job.tag;
          e.x_re = x_re[layer];
          e.x_im = x_im[layer];
          e.sinr = sinr[layer];
          e.q = fft_step[l];
          e.g = gain[layer];
          e.row_sum = row_sum[k];
          for (int m = 0; m < job.layers; m++) e.x_norm += x_re[m] ** 2 + x_im[m] ** 2;
          e.x_norm = $sqrt(e.x_norm);
          res.push_back(e);
        end
      end
    end
  endfunction
endclass
