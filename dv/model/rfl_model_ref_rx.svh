// Ideal receiver in real arithmetic

class rfl_ref_rx;
  localparam int BufSize = 1 << 18;

  // Ingress settings
  int dc_shift = 10;
  bit dc_freeze = 0;
  int gain = 4;
  bit [31:0] nco_freq = 0;

  // Ingress state
  bit [31:0] phase = 0;
  real dc_est[2][2];
  longint pushed = 0;
  real buf_re[2][];
  real buf_im[2][];

  // Intermediate results of the last predict, per symbol l and subcarrier k
  // at index l * 12 * NRB + k, and noise per DMRS symbol and RB group
  real y_re[2][];
  real y_im[2][];
  real h_re[2][];
  real h_im[2][];
  real noise_var[14][];
  int dmrs_used[14];

  function new();
    for (int a = 0; a < 2; a++) begin
      buf_re[a] = new[BufSize];
      buf_im[a] = new[BufSize];
    end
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
    real x[2], y[2], angle, cs, sn;
    real g = $pow(2.0, real'(gain)) / 16.0;
    int slot = int'(pushed % BufSize);
    angle = 2.0 * RFL_PI * real'(phase) / 4294967296.0;
    cs = $cos(angle);
    sn = $sin(angle);
    for (int a = 0; a < 2; a++) begin
      // Remove DC with the estimate before this pair's update
      for (int c = 0; c < 2; c++) begin
        x[c] = real'($signed(pair[32 * a + 16 * c +: 16])) - dc_est[a][c];
        if (!dc_freeze) dc_est[a][c] += x[c] / $pow(2.0, real'(dc_shift));
      end

      // Derotate and apply the gain with 12-bit saturation
      y[0] = g * (x[0] * cs + x[1] * sn);
      y[1] = g * (x[1] * cs - x[0] * sn);
      foreach (y[c]) begin
        if (y[c] > 2047.0) y[c] = 2047.0;
        if (y[c] < -2048.0) y[c] = -2048.0;
      end
      buf_re[a][slot] = y[0];
      buf_im[a][slot] = y[1];
    end
    phase += nco_freq;
    pushed++;
  endfunction

  // Y[k] of the N-sample window starting at sample start of t
  static function void demod_array(rfl_carrier c, ref real t_re[], ref real t_im[], input int start,
                                   ref real out_re[], ref real out_im[]);
    int n = c.fft_size();
    int nsc = 12 * c.nrb;
    real b_re[], b_im[];
    b_re = new[n];
    b_im = new[n];
    for (int i = 0; i < n; i++) begin
      b_re[i] = t_re[start + i];
      b_im[i] = t_im[start + i];
    end
    rfl_fft::run(b_re, b_im, 0);
    out_re = new[nsc];
    out_im = new[nsc];
    for (int k = 0; k < nsc; k++) begin
      out_re[k] = b_re[(k - 6 * c.nrb + n) % n];
      out_im[k] = b_im[(k - 6 * c.nrb + n) % n];
    end
  endfunction

  // Demodulate the window of one symbol of pushed pairs
  function void demod(rfl_carrier c, longint first, int ant, ref real out_re[], ref real out_im[]);
    int n = c.fft_size();
    real t_re[], t_im[];
    if (first < 0 || first + n > pushed || first < pushed - BufSize)
      $fatal(1, "rfl_ref_rx: window %0d to %0d is outside the %0d pushed pairs kept", first,
             first + n - 1, pushed);
    t_re = new[n];
    t_im = new[n];
    for (int i = 0; i < n; i++) begin
      t_re[i] = buf_re[ant][(first + i) % BufSize];
      t_im[i] = buf_im[ant][(first + i) % BufSize];
    end
    demod_array(c, t_re, t_im, 0, out_re, out_im);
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
    real out_re[], out_im[];
    real pil_re[2][], pil_im[2][];
    real sum_e[], n_e[];
    rfl_re_exp e;

    res.delete();
    if (job == null || !job.pdsch) return;
    p = job.pilots_per_rb();
    taps = job.filter_taps();
    groups = (c.nrb + job.rbg - 1) / job.rbg;

    // Demodulate the PDSCH symbols
    for (int a = 0; a < 2; a++) begin
      y_re[a] = new[14 * nsc];
      y_im[a] = new[14 * nsc];
      h_re[a] = new[14 * nsc];
      h_im[a] = new[14 * nsc];
      pil_re[a] = new[p * c.nrb];
      pil_im[a] = new[p * c.nrb];
    end
    for (int l = 0; l < 14; l++) begin
      if (!job.pdsch_sym[l]) continue;
      for (int a = 0; a < 2; a++) begin
        demod(c, slot_first_pair + c.sym_start(l) + shift[l] + c.cp_len(l) - c.win, a, out_re,
              out_im);
        for (int k = 0; k < nsc; k++) begin
          y_re[a][l * nsc + k] = out_re[k];
          y_im[a][l * nsc + k] = out_im[k];
        end
      end
    end

    job.segments(c, first, count);
    for (int d = 0; d < 14; d++) begin
      bit bits[];
      if (!job.dmrs_sym[d]) continue;

      // Despread the pilots of every allocated RB
      rfl_gold(rfl_pdsch_dmrs_cinit(job.slot, d, job.nid, job.nscid), 0,
               4 * p * (c.crb0 + c.nrb) + 4, bits);
      for (int r = 0; r < c.nrb; r++) begin
        if (!job.rb_allocated(c, r)) continue;
        for (int j = 0; j < p; j++)
          for (int a = 0; a < 2; a++) begin
            real acc_re = 0.0, acc_im = 0.0, r_re, r_im, wf;
            int n = p * (c.crb0 + r) + j;
            for (int kp = 0; kp < 2; kp++) begin
              int k = 12 * r + job.pilot_offset(j) + ((job.dmrs_type == 1) ? 2 * kp : kp);
              wf = (job.port0 % 2 == 1 && kp == 1) ? -1.0 : 1.0;
              rfl_qpsk(bits[2 * (2 * n + kp)], bits[2 * (2 * n + kp) + 1], r_re, r_im);
              acc_re += wf * (r_re * y_re[a][d * nsc + k] + r_im * y_im[a][d * nsc + k]);
              acc_im += wf * (r_re * y_im[a][d * nsc + k] - r_im * y_re[a][d * nsc + k]);
            end
            pil_re[a][p * r + j] = 0.5 * acc_re;
            pil_im[a][p * r + j] = 0.5 * acc_im;
          end
      end

      // Filter per segment, then residuals per RB group
      sum_e = new[groups];
      n_e = new[groups];
      foreach (sum_e[g]) begin
        sum_e[g] = 0.0;
        n_e[g] = 0.0;
      end
      foreach (first[i]) begin
        int m_total = p * count[i];
        for (int q = 0; q < count[i]; q++) begin
          int r = first[i] + q;
          int set = (q == 0) ? job.wset_left :
                    (q == count[i] - 1) ? job.wset_right : job.wset_interior;
          int s = p * q - 2;
          int s_max = (m_total - taps > 0) ? m_total - taps : 0;
          if (s > s_max) s = s_max;
          if (s < 0) s = 0;
          for (int a = 0; a < 2; a++) begin
            for (int i12 = 0; i12 < 12; i12++) begin
              real acc_re = 0.0, acc_im = 0.0;
              for (int t = 0; t < taps && s + t < m_total; t++) begin
                acc_re += w.value(set, i12, t) * pil_re[a][p * first[i] + s + t];
                acc_im += w.value(set, i12, t) * pil_im[a][p * first[i] + s + t];
              end
              h_re[a][d * nsc + 12 * r + i12] = acc_re;
              h_im[a][d * nsc + 12 * r + i12] = acc_im;
            end
            for (int j = 0; j < p; j++) begin
              int row = job.pilot_offset(j);
              real e_re = pil_re[a][p * r + j] - h_re[a][d * nsc + 12 * r + row];
              real e_im = pil_im[a][p * r + j] - h_im[a][d * nsc + 12 * r + row];
              sum_e[r / job.rbg] += e_re * e_re + e_im * e_im;
              n_e[r / job.rbg] += 1.0;
            end
          end
        end
      end
      noise_var[d] = new[groups];
      foreach (sum_e[g])
        noise_var[d][g] = (n_e[g] > 0.0) ? real'(w.noise_bias) / 4096.0 * sum_e[g] / n_e[g] : 0.0;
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
        if (!job.is_pdsch_re(c, l, k)) continue;
        e = new();
        e.sym = l;
        e.sc = k;
        e.layer = 0;
        e.tag = job.tag;
        mrc(scale * h_re[0][d * nsc + k], scale * h_im[0][d * nsc + k], scale * h_re[1][d * nsc + k],
            scale * h_im[1][d * nsc + k], y_re[0][l * nsc + k], y_im[0][l * nsc + k],
            y_re[1][l * nsc + k], y_im[1][l * nsc + k], noise_var[d][(k / 12) / job.rbg], e.x_re,
            e.x_im, e.sinr);
        res.push_back(e);
      end
    end
  endfunction
endclass
