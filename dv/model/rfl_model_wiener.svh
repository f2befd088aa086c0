// Wiener coefficient sets

class rfl_wiener;
  int coef[8][12][8];
  int nbias[8];

  // Design figures of the last make_default or make_for call
  real design_lo;
  real design_hi;
  real design_snr_db;
  real residual_factor[8];

  // Layout of each set: DMRS type, taps in use and the tap of the RB's first pilot
  int set_type[8];
  int set_taps[8];
  int set_own_tap[8];

  function new();
    foreach (coef[s, k, t]) coef[s][k][t] = 0;
    foreach (nbias[s]) nbias[s] = 'h1000;
  endfunction

  // Noise bias of a set in real units
  function real bias(int set);
    return real'(nbias[set]) / 4096.0;
  endfunction

  function bit [11:0] word(int addr);
    int value = coef[addr / 96][(addr % 96) / 8][addr % 8];
    return value[11:0];
  endfunction

  function real value(int set, int row, int tap);
    return real'(coef[set][row][tap]) / 1024.0;
  endfunction

  // Real part of the frequency correlation at a lag of d subcarriers for
  // delays uniform in [lo, hi] (fractions of N)
  static function real corr(real d, real lo, real hi);
    real a, b;
    if (d == 0.0) return 1.0;
    a = 2.0 * RFL_PI * d * lo;
    b = 2.0 * RFL_PI * d * hi;
    if (hi - lo < 1.0e-9) return $cos(a);
    return ($sin(b) - $sin(a)) / (b - a);
  endfunction

  // Solve a x = y in place by Gaussian elimination with pivoting
  static function void solve_linear(int n, ref real a[8][8], ref real y[8]);
    real f, tmp;
    int p;
    for (int i = 0; i < n; i++) begin
      p = i;
      for (int r = i + 1; r < n; r++) if (a[r][i] * a[r][i] > a[p][i] * a[p][i]) p = r;
      if (p != i) begin
        for (int c = 0; c < n; c++) begin
          tmp = a[i][c]; a[i][c] = a[p][c]; a[p][c] = tmp;
        end
        tmp = y[i]; y[i] = y[p]; y[p] = tmp;
      end
      for (int r = i + 1; r < n; r++) begin
        f = a[r][i] / a[i][i];
        for (int c = i; c < n; c++) a[r][c] -= f * a[i][c];
        y[r] -= f * y[i];
      end
    end
    for (int i = n - 1; i >= 0; i--) begin
      for (int c = i + 1; c < n; c++) y[i] -= a[i][c] * y[c];
      y[i] /= a[i][i];
    end
  endfunction

  // Design one set. Tap t observes pilot (t - own_tap0) counted from the
  // first pilot of the target RB, and taps at or above used_taps stay zero.
  function void design_set(int set, int dmrs_type, int used_taps, int own_tap0, real lo,
                           real hi, real snr_db);
    int p = (dmrs_type == 1) ? 3 : 2;
    int spacing = 12 / p;
    int pair_gap = (dmrs_type == 1) ? 2 : 1;
    real pos[8];
    real a[8][8];
    real y[8];
    real a_copy[8][8];
    real ones[8];
    real sum_y, sum_ones;
    real noise = 0.5 * $pow(10.0, -snr_db / 10.0);
    int q;
    for (int t = 0; t < used_taps; t++) pos[t] = spacing * (t - own_tap0);
    for (int row = 0; row < 12; row++) begin
      for (int i = 0; i < used_taps; i++) begin
        for (int j = 0; j < used_taps; j++)
          a[i][j] = 0.25 * (2.0 * corr(pos[i] - pos[j], lo, hi) +
                            corr(pos[i] - pos[j] + pair_gap, lo, hi) +
                            corr(pos[i] - pos[j] - pair_gap, lo, hi));
        a[i][i] += noise;
        y[i] = 0.5 * (corr(row - pos[i], lo, hi) + corr(row - pos[i] - pair_gap, lo, hi));
      end
      // Keep the taps summing to one, so a flat channel is passed exactly
      for (int i = 0; i < used_taps; i++) begin
        for (int j = 0; j < used_taps; j++) a_copy[i][j] = a[i][j];
        ones[i] = 1.0;
      end
      solve_linear(used_taps, a, y);
      solve_linear(used_taps, a_copy, ones);
      sum_y = 0.0;
      sum_ones = 0.0;
      for (int i = 0; i < used_taps; i++) begin
        sum_y += y[i];
        sum_ones += ones[i];
      end
      for (int i = 0; i < used_taps; i++) y[i] += (1.0 - sum_y) / sum_ones * ones[i];
      for (int t = 0; t < 8; t++) begin
        q = (t < used_taps) ? int'($floor(y[t] * 1024.0 + 0.5)) : 0;
        if (q > 2047) q = 2047;
        if (q < -2048) q = -2048;
        coef[set][row][t] = q;
      end
    end
  endfunction

  // Mean noise power of a residual over that of a despread pilot, for the
  // RB's own pilots at the taps the set was designed for (delta 0)
  function real set_residual(int set);
    int p = (set_type[set] == 1) ? 3 : 2;
    real sum = 0.0, c;
    for (int j = 0; j < p; j++) begin
      int row = (12 / p) * j;
      for (int t = 0; t < set_taps[set]; t++) begin
        c = value(set, row, t);
        if (t == set_own_tap[set] + j) c = 1.0 - c;
        sum += c * c;
      end
    end
    return sum / p;
  endfunction

  function void design_and_record(int set, int dmrs_type, int used_taps, int own_tap0, real lo,
                                  real hi, real snr_db);
    real b;
    set_type[set] = dmrs_type;
    set_taps[set] = used_taps;
    set_own_tap[set] = own_tap0;
    design_set(set, dmrs_type, used_taps, own_tap0, lo, hi, snr_db);

    // A despread pilot carries half the noise of an RE
    residual_factor[set] = set_residual(set);
    b = 2.0 / residual_factor[set];
    nbias[set] = int'($floor(b * 4096.0 + 0.5));
    if (nbias[set] > 65535) nbias[set] = 65535;
  endfunction

  // Sets for delays uniform in [lo, hi] (fractions of N) at a design SNR:
  // per DMRS type an interior set, a left edge set on the RB's own pilots, a
  // right edge set for windows of T pilots and one for two-RB segments, each
  // with its own noise bias.
  function void make_for(real lo, real hi, real snr_db);
    // Design the two-tap left edge set of type 2 at 5 dB or less. At 20 dB
    // it almost reproduces each pilot, and a residual of about 1 % of the
    // pilot noise leaves nothing to estimate the noise from.
    real edge_snr_db = (snr_db < 5.0) ? snr_db : 5.0;
    design_lo = lo;
    design_hi = hi;
    design_snr_db = snr_db;
    design_and_record(RFL_WSET_T1_INTERIOR, 1, 8, 2, lo, hi, snr_db);
    design_and_record(RFL_WSET_T1_LEFT, 1, 3, 0, lo, hi, snr_db);
    design_and_record(RFL_WSET_T1_RIGHT, 1, 8, 5, lo, hi, snr_db);
    design_and_record(RFL_WSET_T1_RIGHT_SHORT, 1, 6, 3, lo, hi, snr_db);
    design_and_record(RFL_WSET_T2_INTERIOR, 2, 6, 2, lo, hi, snr_db);
    design_and_record(RFL_WSET_T2_LEFT, 2, 2, 0, lo, hi, edge_snr_db);
    design_and_record(RFL_WSET_T2_RIGHT, 2, 6, 4, lo, hi, snr_db);
    design_and_record(RFL_WSET_T2_RIGHT_SHORT, 2, 4, 2, lo, hi, snr_db);
  endfunction

  function void make_default();
    make_for(0.0, 40.0 / 2048.0, 20.0);
  endfunction
endclass
