// Random numbers, FFT and Gold sequence

localparam real RFL_PI = 3.14159265358979323846;
localparam real RFL_FS_HZ = 30.72e6;

// Seeded generator with its own state (splitmix64), so that streams of
// different objects never interfere and runs repeat exactly.
class rfl_rng;
  bit [63:0] state;
  bit        have_spare;
  real       spare;

  function new(int unsigned seed = 1);
    reseed(seed);
  endfunction

  function void reseed(int unsigned seed);
    state = {32'h9E3779B9, seed} ^ 64'h2545F4914F6CDD1D;
    have_spare = 0;
    void'(next64());
  endfunction

  function bit [63:0] next64();
    bit [63:0] z;
    state = state + 64'h9E3779B97F4A7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function int unsigned next32();
    bit [63:0] z = next64();
    return z[63:32];
  endfunction

  // Uniform integer in [lo, hi]
  function int range(int lo, int hi);
    bit [63:0] z;
    if (hi <= lo) return lo;
    z = next64();
    return lo + int'(z[63:32] % (hi - lo + 1));
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction

  // Uniform real in [0, 1)
  function real uniform();
    bit [63:0] z = next64();
    return real'(z[63:11]) / 9007199254740992.0;
  endfunction

  // Standard normal, Box-Muller
  function real gauss();
    real u1, u2, r;
    if (have_spare) begin
      have_spare = 0;
      return spare;
    end
    do u1 = uniform(); while (u1 <= 1.0e-300);
    u2 = uniform();
    r = $sqrt(-2.0 * $ln(u1));
    spare = r * $sin(2.0 * RFL_PI * u2);
    have_spare = 1;
    return r * $cos(2.0 * RFL_PI * u2);
  endfunction
endclass

// In-place radix-2 FFT in real arithmetic.
// forward: X[m] = sum x[n] exp(-j 2 pi m n / N), inverse without the 1/N.
class rfl_fft;
  static real cos_tab[int][];
  static real sin_tab[int][];
  static int  rev_tab[int][];

  static function void prepare(int n);
    int bits, r;
    if (cos_tab.exists(n)) return;
    bits = $clog2(n);
    if ((1 << bits) != n) $fatal(1, "rfl_fft: size %0d is not a power of two", n);
    cos_tab[n] = new[n / 2];
    sin_tab[n] = new[n / 2];
    rev_tab[n] = new[n];
    for (int i = 0; i < n / 2; i++) begin
      cos_tab[n][i] = $cos(2.0 * RFL_PI * i / n);
      sin_tab[n][i] = $sin(2.0 * RFL_PI * i / n);
    end
    for (int i = 0; i < n; i++) begin
      r = 0;
      for (int b = 0; b < bits; b++) if (i & (1 << b)) r |= 1 << (bits - 1 - b);
      rev_tab[n][i] = r;
    end
  endfunction

  static function void run(ref real re[], ref real im[], input bit inverse);
    int n = re.size();
    real tr, ti, wr, wi, sgn;
    int half, step;
    prepare(n);
    for (int i = 0; i < n; i++) begin
      int j = rev_tab[n][i];
      if (j > i) begin
        tr = re[i]; re[i] = re[j]; re[j] = tr;
        ti = im[i]; im[i] = im[j]; im[j] = ti;
      end
    end
    sgn = inverse ? 1.0 : -1.0;
    for (int len = 2; len <= n; len <<= 1) begin
      half = len / 2;
      step = n / len;
      for (int base = 0; base < n; base += len) begin
        for (int k = 0; k < half; k++) begin
          int a = base + k;
          int b = a + half;
          wr = cos_tab[n][k * step];
          wi = sgn * sin_tab[n][k * step];
          tr = re[b] * wr - im[b] * wi;
          ti = re[b] * wi + im[b] * wr;
          re[b] = re[a] - tr;
          im[b] = im[a] - ti;
          re[a] = re[a] + tr;
          im[a] = im[a] + ti;
        end
      end
    end
  endfunction
endclass

// Gold sequence c(n) of TS 38.211 section 5.2.1, bits first .. first+count-1
function automatic void rfl_gold(input bit [30:0] c_init, input int first, input int count,
                                 ref bit seq[]);
  bit [30:0] x1 = 31'd1;
  bit [30:0] x2 = c_init;
  bit b1, b2;
  int total = 1600 + first + count;
  seq = new[count];
  for (int n = 0; n < total; n++) begin
    if (n >= 1600 + first) seq[n - 1600 - first] = x1[0] ^ x2[0];
    b1 = x1[3] ^ x1[0];
    b2 = x2[3] ^ x2[2] ^ x2[1] ^ x2[0];
    x1 = {b1, x1[30:1]};
    x2 = {b2, x2[30:1]};
  end
endfunction

// QPSK value of sequence bits 2m and 2m+1
function automatic void rfl_qpsk(bit b0, bit b1, output real re, output real im);
  re = (b0 ? -1.0 : 1.0) / $sqrt(2.0);
  im = (b1 ? -1.0 : 1.0) / $sqrt(2.0);
endfunction
