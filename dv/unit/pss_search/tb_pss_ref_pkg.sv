// PSS search unit test reference models

package tb_pss_ref_pkg;

  localparam real TWO_PI = 6.283185307179586;
  localparam real FS = 30.72e6;
  localparam int PSS_LEN = 127;
  localparam int PSS_N = 128;
  localparam int SSB_NSC = 240;
  localparam int SSB_CENTRE = 120;
  localparam int PSS_FIRST_SC = 56;
  localparam int NSEG = 4;
  localparam int SEG_LEN = 32;

  // Random numbers, xorshift so that a seed gives the same run everywhere
  class tb_rng;
    longint unsigned state;

    function new(int seed);
      state = 64'h9E3779B97F4A7C15 ^ longint'(seed);
      void'(next());
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[31:0];
    endfunction

    function int range(int low, int high);
      return low + int'(next() % (high - low + 1));
    endfunction

    function real uniform();
      return (real'(next()) + 0.5) / 4294967296.0;
    endfunction

    function real uniform_range(real low, real high);
      return low + (high - low) * uniform();
    endfunction

    // Standard normal by Box-Muller
    function real normal();
      real u1 = uniform();
      real u2 = uniform();
      return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
    endfunction
  endclass

  // PSS sequence of TS 38.211 section 7.4.2.2
  function automatic void pss_sequence(input int nid2, output int d[PSS_LEN]);
    int x[PSS_LEN];
    x[0] = 0;
    x[1] = 1;
    x[2] = 1;
    x[3] = 0;
    x[4] = 1;
    x[5] = 1;
    x[6] = 1;
    for (int i = 0; i < PSS_LEN - 7; i++) x[i+7] = (x[i+4] + x[i]) % 2;
    for (int n = 0; n < PSS_LEN; n++) d[n] = 1 - 2 * x[(n + 43 * nid2) % PSS_LEN];
  endfunction

  // Exact PSS m in time at the PSS rate, 128 samples of the useful part
  function automatic void pss_time(input int nid2, output real re[PSS_N], output real im[PSS_N]);
    int d[PSS_LEN];
    pss_sequence(nid2, d);
    for (int i = 0; i < PSS_N; i++) begin
      re[i] = 0.0;
      im[i] = 0.0;
      for (int n = 0; n < PSS_LEN; n++) begin
        real angle = TWO_PI * real'((n - 64) * i) / real'(PSS_N);
        re[i] += real'(d[n]) * $cos(angle);
        im[i] += real'(d[n]) * $sin(angle);
      end
    end
  endfunction

  // Two-antenna complex sample record at 30.72 Msps
  class tb_signal;
    int length;
    real re[2][];
    real im[2][];

    function new(int n);
      length = n;
      for (int a = 0; a < 2; a++) begin
        re[a] = new[n];
        im[a] = new[n];
        foreach (re[a][i]) begin
          re[a][i] = 0.0;
          im[a][i] = 0.0;
        end
      end
    endfunction

    // Add one OFDM symbol: subcarrier k (0 to 239) at (k - 120) spacings from
    // the SSB centre, which sits at shift * 7.5 kHz, times a frequency offset.
    // The useful part starts at t_useful; the cyclic prefix has cp samples.
    function void add_symbol(int t_useful, int cp, int mu, int shift, real cfo_hz,
                             real sc_re[SSB_NSC], real sc_im[SSB_NSC], real gain_re[2],
                             real gain_im[2]);
      int n_fft = mu ? 1024 : 2048;
      int first = t_useful - cp;
      for (int k = 0; k < SSB_NSC; k++) begin
        real f;
        real step_re;
        real step_im;
        real ph_re;
        real ph_im;
        if (sc_re[k] == 0.0 && sc_im[k] == 0.0) continue;
        f = real'(k - SSB_CENTRE) / real'(n_fft) + real'(shift) / 4096.0 + cfo_hz / FS;
        step_re = $cos(TWO_PI * f);
        step_im = $sin(TWO_PI * f);
        // Phase of the subcarrier at the first CP sample, zero at t_useful for
        // the subcarrier term and absolute for the shift and offset terms
        begin
          real a0 = TWO_PI * (real'(k - SSB_CENTRE) / real'(n_fft) * real'(first - t_useful) +
                              (real'(shift) / 4096.0 + cfo_hz / FS) * real'(first));
          ph_re = $cos(a0);
          ph_im = $sin(a0);
        end
        for (int t = first; t < t_useful + n_fft; t++) begin
          real v_re = sc_re[k] * ph_re - sc_im[k] * ph_im;
          real v_im = sc_re[k] * ph_im + sc_im[k] * ph_re;
          real next_re;
          if (t >= 0 && t < length) begin
            for (int a = 0; a < 2; a++) begin
              re[a][t] += v_re * gain_re[a] - v_im * gain_im[a];
              im[a][t] += v_re * gain_im[a] + v_im * gain_re[a];
            end
          end
          next_re = ph_re * step_re - ph_im * step_im;
          ph_im = ph_re * step_im + ph_im * step_re;
          ph_re = next_re;
        end
      end
    endfunction

    // Complex tone on both antennas, phase of antenna 1 offset
    function void add_tone(real f_hz, real amplitude, real phase0, real phase1);
      for (int t = 0; t < length; t++) begin
        real angle = TWO_PI * f_hz / FS * real'(t);
        re[0][t] += amplitude * $cos(angle + phase0);
        im[0][t] += amplitude * $sin(angle + phase0);
        re[1][t] += amplitude * $cos(angle + phase1);
        im[1][t] += amplitude * $sin(angle + phase1);
      end
    endfunction

    function void add_noise(tb_rng rng, real sigma);
      for (int a = 0; a < 2; a++) begin
        for (int t = 0; t < length; t++) begin
          re[a][t] += sigma * rng.normal();
          im[a][t] += sigma * rng.normal();
        end
      end
    endfunction
  endclass

  // One SSB: PSS in symbol 0, an SSS-like BPSK sequence and PBCH-like QPSK in
  // the others, placed as TS 38.211 section 7.4.3.1 places them
  function automatic void add_ssb(tb_signal sig, tb_rng rng, int t_pss_useful, int mu, int shift,
                                  int nid2, real cfo_hz, real gain_re[2], real gain_im[2]);
    int cp = mu ? 72 : 144;
    int n_fft = mu ? 1024 : 2048;
    int d[PSS_LEN];
    pss_sequence(nid2, d);
    for (int l = 0; l < 4; l++) begin
      real sc_re[SSB_NSC];
      real sc_im[SSB_NSC];
      for (int k = 0; k < SSB_NSC; k++) begin
        bit pss_band = (k >= PSS_FIRST_SC) && (k < PSS_FIRST_SC + PSS_LEN);
        sc_re[k] = 0.0;
        sc_im[k] = 0.0;
        case (l)
          0: if (pss_band) sc_re[k] = real'(d[k-PSS_FIRST_SC]);
          2: begin
            if (pss_band) sc_re[k] = (rng.next() & 1) ? 1.0 : -1.0;
            else if (k < 48 || k >= 192) begin
              sc_re[k] = (rng.next() & 1) ? 0.7071 : -0.7071;
              sc_im[k] = (rng.next() & 1) ? 0.7071 : -0.7071;
            end
          end
          default: begin
            sc_re[k] = (rng.next() & 1) ? 0.7071 : -0.7071;
            sc_im[k] = (rng.next() & 1) ? 0.7071 : -0.7071;
          end
        endcase
      end
      sig.add_symbol(t_pss_useful + l * (n_fft + cp), cp, mu, shift, cfo_hz, sc_re, sc_im, gain_re,
                     gain_im);
    end
  endfunction

  // Ideal decimation: windowed-sinc lowpass of the shifted stream, evaluated
  // at one sample time, both antennas
  function automatic void ideal_sample(tb_signal sig, int shift, int t, real cutoff_hz, int half,
                                       output real out_re[2], output real out_im[2]);
    real fc = cutoff_hz / FS;
    for (int a = 0; a < 2; a++) begin
      out_re[a] = 0.0;
      out_im[a] = 0.0;
    end
    for (int n = -half; n <= half; n++) begin
      int u = t - n;
      real h;
      real w;
      real mix;
      real m_re;
      real m_im;
      if (u < 0 || u >= sig.length) continue;
      h = (n == 0) ? 2.0 * fc : $sin(TWO_PI * fc * real'(n)) / (3.141592653589793 * real'(n));
      w = 0.42 + 0.5 * $cos(3.141592653589793 * real'(n) / real'(half + 1)) +
          0.08 * $cos(TWO_PI * real'(n) / real'(half + 1));
      mix = -TWO_PI * real'(shift) * real'(u) / 4096.0;
      m_re = $cos(mix) * h * w;
      m_im = $sin(mix) * h * w;
      for (int a = 0; a < 2; a++) begin
        out_re[a] += sig.re[a][u] * m_re - sig.im[a][u] * m_im;
        out_im[a] += sig.re[a][u] * m_im + sig.im[a][u] * m_re;
      end
    end
  endfunction

  // Metric and phase product of the specification for one window, on real
  // samples and the exact PSS
  function automatic void window_metric(real r_re[2][], real r_im[2][], int start, real p_re[PSS_N],
                                        real p_im[PSS_N], output real metric,
                                        output real ph_re, output real ph_im);
    real s_re[2][NSEG];
    real s_im[2][NSEG];
    real energy = 0.0;
    real power = 0.0;
    real p_energy = 0.0;
    for (int i = 0; i < PSS_N; i++) p_energy += p_re[i] * p_re[i] + p_im[i] * p_im[i];
    for (int a = 0; a < 2; a++) begin
      for (int s = 0; s < NSEG; s++) begin
        s_re[a][s] = 0.0;
        s_im[a][s] = 0.0;
        for (int i = 0; i < SEG_LEN; i++) begin
          int j = s * SEG_LEN + i;
          real x_re = r_re[a][start+j];
          real x_im = r_im[a][start+j];
          s_re[a][s] += x_re * p_re[j] + x_im * p_im[j];
          s_im[a][s] += x_im * p_re[j] - x_re * p_im[j];
          energy += x_re * x_re + x_im * x_im;
        end
        power += s_re[a][s] * s_re[a][s] + s_im[a][s] * s_im[a][s];
      end
    end
    metric = (energy > 0.0) ? 4.0 * power / (energy * p_energy) : 0.0;
    ph_re = 0.0;
    ph_im = 0.0;
    for (int a = 0; a < 2; a++) begin
      for (int s = 0; s < NSEG - 1; s++) begin
        ph_re += s_re[a][s+1] * s_re[a][s] + s_im[a][s+1] * s_im[a][s];
        ph_im += s_im[a][s+1] * s_re[a][s] - s_re[a][s+1] * s_im[a][s];
      end
    end
  endfunction

  // DFT bin of a complex record
  function automatic void dft_bin(real x_re[], real x_im[], int first, int n, real cycles,
                                  output real out_re, output real out_im);
    out_re = 0.0;
    out_im = 0.0;
    for (int i = 0; i < n; i++) begin
      real angle = -TWO_PI * cycles * real'(i) / real'(n);
      out_re += x_re[first+i] * $cos(angle) - x_im[first+i] * $sin(angle);
      out_im += x_re[first+i] * $sin(angle) + x_im[first+i] * $cos(angle);
    end
  endfunction

  function automatic real db20(real value);
    return 20.0 * $log10((value > 1.0e-30) ? value : 1.0e-30);
  endfunction

endpackage
