// FFT unit test reference models

package tb_fft_ref_pkg;

  localparam real TWO_PI = 6.283185307179586;
  localparam int TABLE_POINTS = 2048;
  localparam int TWIDDLE_ONE = 2048;
  localparam int FRAC_BITS = 11;
  localparam int WORD_MAX = 2047;
  localparam int WORD_MIN = -2048;
  localparam int SHIFT_MIN = -8;
  localparam int PEAK_REF_BIT = 8;
  localparam int OUT_SHIFT_MAX = 15;
  localparam int SSB_ANGLE_HALF = 16;
  localparam int SSB_ANGLE_DROP = 5;

  function automatic int bit_reverse(input int value, input int bits);
    int result = 0;
    for (int i = 0; i < bits; i++) begin
      result = (result << 1) | ((value >> i) & 1);
    end
    return result;
  endfunction

  // Exact DFT by a radix-2 transform in double precision
  function automatic void dft_real(input int log2n, input int in_re[], input int in_im[],
                                   output real out_re[], output real out_im[]);
    real x_re[];
    real x_im[];
    x_re = new[1 << log2n];
    x_im = new[1 << log2n];
    foreach (x_re[i]) begin
      x_re[i] = real'(in_re[i]);
      x_im[i] = real'(in_im[i]);
    end
    dft_of_reals(log2n, x_re, x_im, out_re, out_im);
  endfunction

  function automatic void dft_of_reals(input int log2n, input real in_re[], input real in_im[],
                                       output real out_re[], output real out_im[]);
    int n = 1 << log2n;
    out_re = new[n];
    out_im = new[n];
    for (int i = 0; i < n; i++) begin
      int r = bit_reverse(i, log2n);
      out_re[r] = in_re[i];
      out_im[r] = in_im[i];
    end
    for (int len = 2; len <= n; len = len * 2) begin
      int half = len / 2;
      for (int start = 0; start < n; start += len) begin
        for (int j = 0; j < half; j++) begin
          real angle = -TWO_PI * real'(j) / real'(len);
          real wr = $cos(angle);
          real wi = $sin(angle);
          int  top = start + j;
          int  bottom = top + half;
          real br = out_re[bottom] * wr - out_im[bottom] * wi;
          real bi = out_re[bottom] * wi + out_im[bottom] * wr;
          out_re[bottom] = out_re[top] - br;
          out_im[bottom] = out_im[top] - bi;
          out_re[top] = out_re[top] + br;
          out_im[top] = out_im[top] + bi;
        end
      end
    end
  endfunction

  // Round half to even after dropping k fraction bits
  function automatic longint round_even(input longint value, input int k);
    longint floor_part;
    longint rest;
    longint half;
    if (k <= 0) return value <<< (-k);
    floor_part = value >>> k;
    rest = value - (floor_part <<< k);
    half = longint'(1) <<< (k - 1);
    if (rest > half) return floor_part + 1;
    if (rest < half) return floor_part;
    return floor_part + (floor_part & 1);
  endfunction

  // Stage scaling rule: bring the peak into [256, 512)
  function automatic int peak_shift(input int peak);
    int msb = -1;
    for (int i = 0; i < 11; i++) begin
      if ((peak >> i) & 1) msb = i;
    end
    if (msb < 0) return SHIFT_MIN;
    return msb - PEAK_REF_BIT;
  endfunction

  function automatic bit fits(input longint value);
    return (value <= WORD_MAX) && (value >= WORD_MIN);
  endfunction

  function automatic int ones_mag(input int value);
    return (value < 0) ? -value - 1 : value;
  endfunction

  // Bit-exact model of the block floating-point transform
  //
  // Returns the words of natural-order bins and the reported exponent.
  function automatic void fft_exact(input int log2n, input int in_re[], input int in_im[],
                                    output int out_re[], output int out_im[], output int exponent,
                                    output int overflows, input int exp_init = 0);
    int n = 1 << log2n;
    longint xr[];
    longint xi[];
    int peak = 0;
    int total = exp_init;
    xr = new[n];
    xi = new[n];
    overflows = 0;
    for (int i = 0; i < n; i++) begin
      xr[i] = in_re[i];
      xi[i] = in_im[i];
      peak |= ones_mag(in_re[i]) | ones_mag(in_im[i]);
    end
    for (int s = 0; s < log2n; s++) begin
      int h = n >> (s + 1);
      int shift = peak_shift(peak);
      total += shift;
      peak = 0;
      for (int x = 0; x < n; x++) begin
        if ((x & h) == 0) begin
          int tw = ((x & (h - 1)) << s) << (FRAC_BITS - log2n);
          real angle = TWO_PI * real'(tw) / real'(TABLE_POINTS);
          longint c = longint'(int'(TWIDDLE_ONE * $cos(angle)));
          longint sn = longint'(int'(TWIDDLE_ONE * $sin(angle)));
          longint ur = xr[x] + xr[x+h];
          longint ui = xi[x] + xi[x+h];
          longint dr = xr[x] - xr[x+h];
          longint di = xi[x] - xi[x+h];
          longint vr = dr * c + di * sn;
          longint vi = di * c - dr * sn;
          xr[x]   = round_even(ur <<< FRAC_BITS, FRAC_BITS + shift);
          xi[x]   = round_even(ui <<< FRAC_BITS, FRAC_BITS + shift);
          xr[x+h] = round_even(vr, FRAC_BITS + shift);
          xi[x+h] = round_even(vi, FRAC_BITS + shift);
          if (!fits(xr[x]) || !fits(xi[x]) || !fits(xr[x+h]) || !fits(xi[x+h])) overflows++;
          peak |= ones_mag(
              int'(xr[x])
          ) | ones_mag(
              int'(xi[x])
          ) | ones_mag(
              int'(xr[x+h])
          ) | ones_mag(
              int'(xi[x+h])
          );
        end
      end
    end
    out_re = new[n];
    out_im = new[n];
    for (int b = 0; b < n; b++) begin
      int a = bit_reverse(b, log2n);
      if (total < 0) begin
        int k = (-total > OUT_SHIFT_MAX) ? OUT_SHIFT_MAX : -total;
        out_re[b] = int'(round_even(xr[a], k));
        out_im[b] = int'(round_even(xi[a], k));
      end else begin
        out_re[b] = int'(xr[a]);
        out_im[b] = int'(xi[a]);
      end
    end
    exponent = (total < 0) ? 0 : total;
  endfunction

  // Exact rotation of the SSB samples, exp(-j 2 pi (phase + n rot) / 2^16)
  function automatic void ssb_rotate(input int s_re[], input int s_im[], input int phase,
                                     input int rot, output real r_re[], output real r_im[]);
    r_re = new[s_re.size()];
    r_im = new[s_re.size()];
    foreach (s_re[i]) begin
      real angle = -TWO_PI * real'((phase + i * rot) & 16'hFFFF) / 65536.0;
      r_re[i] = real'(s_re[i]) * $cos(angle) - real'(s_im[i]) * $sin(angle);
      r_im[i] = real'(s_re[i]) * $sin(angle) + real'(s_im[i]) * $cos(angle);
    end
  endfunction

  // Bit-exact model of the SSB copy: twice the sample, rotated by the table
  // entry nearest to the phase and rounded half to even
  function automatic void ssb_copy_exact(input int s_re[], input int s_im[], input int phase,
                                         input int rot, output int w_re[], output int w_im[]);
    w_re = new[s_re.size()];
    w_im = new[s_re.size()];
    foreach (s_re[i]) begin
      int     angle = ((phase + SSB_ANGLE_HALF + i * rot) & 16'hFFFF) >> SSB_ANGLE_DROP;
      bit     negate = (angle >> 10) & 1;
      int     t = angle & 1023;
      real    table_angle = TWO_PI * real'(t) / real'(TABLE_POINTS);
      longint c = longint'(int'(TWIDDLE_ONE * $cos(table_angle)));
      longint sn = longint'(int'(TWIDDLE_ONE * $sin(table_angle)));
      longint dr = negate ? -s_re[i] : s_re[i];
      longint di = negate ? -s_im[i] : s_im[i];
      w_re[i] = int'(round_even(dr * c + di * sn, FRAC_BITS - 1));
      w_im[i] = int'(round_even(di * c - dr * sn, FRAC_BITS - 1));
    end
  endfunction

endpackage
