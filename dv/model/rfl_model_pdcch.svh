// PDCCH estimate of a CORESET symbol

// One PDCCH RE as the model expects it, in FFT units
class rfl_pdcch_re;
  int sc;
  real y_re[2];
  real y_im[2];
  real h_re[2];
  real h_im[2];
endclass

// One PDCCH packet: kind, symbol, REs, noise variance and FFT rounding step
class rfl_pdcch_exp;
  int kind;
  int sym;
  bit [7:0] tag;
  real sigma2;
  real q;
  int residuals;
  rfl_pdcch_re res[$];

  function string name();
    return $sformatf("CORESET %0d packet tag %0d symbol %0d", kind, tag, sym);
  endfunction
endclass

class rfl_pdcch_model;
  // REG bundle width in RBs of a BUNDLE field
  static function int bundle_rbs(int bundle);
    case (bundle)
      0: return 1;
      1: return 2;
      2: return 3;
      default: return 6;
    endcase
  endfunction

  // Packets of a job in stream order, as (kind, symbol) pairs
  static function void packets(rfl_job job, output int kinds[$], output int syms[$]);
    kinds.delete();
    syms.delete();
    for (int l = 0; l < 14; l++)
      for (int cs = 0; cs < 2; cs++)
        if (job.pdcch[cs] && job.coreset[cs].nrb > 0 && job.coreset[cs].sym[l]) begin
          kinds.push_back(cs);
          syms.push_back(l);
        end
  endfunction

  // Segments of a CORESET in RBs from its RB0: REG bundles or the whole CORESET
  static function void segments(rfl_job job, int cs, output int first[$], output int count[$]);
    int size = job.cs_gran[cs] ? job.coreset[cs].nrb : bundle_rbs(job.cs_bundle[cs]);
    first.delete();
    count.delete();
    for (int q = 0; q < job.coreset[cs].nrb; q += size) begin
      first.push_back(q);
      count.push_back((q + size <= job.coreset[cs].nrb) ? size : job.coreset[cs].nrb - q);
    end
  endfunction

  // DMRS values r(m_n) of DMRS REs n = 0 .. 3 NRB - 1 of a CORESET in symbol l
  static function void dmrs(rfl_carrier c, rfl_job job, int cs, int l, output real r_re[],
                            output real r_im[]);
    bit bits[];
    int nrb = job.coreset[cs].nrb;
    int m0 = 3 * (c.crb0 + job.coreset[cs].rb0);
    rfl_gold(rfl_pdcch_dmrs_cinit(job.slot, l, job.cs_nid[cs]), 2 * m0, 6 * nrb, bits);
    r_re = new[3 * nrb];
    r_im = new[3 * nrb];
    foreach (r_re[n]) rfl_qpsk(bits[2 * n], bits[2 * n + 1], r_re[n], r_im[n]);
  endfunction

  // Subcarrier of DMRS RE n of a CORESET
  static function int dmrs_sc(rfl_job job, int cs, int n);
    return 12 * (job.coreset[cs].rb0 + n / 3) + 4 * (n % 3) + 1;
  endfunction

  // Expected packet of one CORESET symbol from demodulated values y[a][k]
  static function rfl_pdcch_exp expect_symbol(rfl_carrier c, rfl_job job, int cs, int l,
                                              ref real y_re[2][], ref real y_im[2][],
                                              input real q);
    rfl_pdcch_exp e = new();
    int first[$], count[$];
    real r_re[], r_im[];
    real l_re[2][], l_im[2][];
    real sum = 0.0;
    int nrb = job.coreset[cs].nrb;
    int rb0 = job.coreset[cs].rb0;
    e.kind = cs;
    e.sym = l;
    e.tag = job.tag;
    e.q = q;
    e.residuals = 0;

    // Least squares at every DMRS RE
    dmrs(c, job, cs, l, r_re, r_im);
    for (int a = 0; a < 2; a++) begin
      l_re[a] = new[3 * nrb];
      l_im[a] = new[3 * nrb];
      for (int n = 0; n < 3 * nrb; n++) begin
        int k = dmrs_sc(job, cs, n);
        l_re[a][n] = y_re[a][k] * r_re[n] + y_im[a][k] * r_im[n];
        l_im[a][n] = y_im[a][k] * r_re[n] - y_re[a][k] * r_im[n];
      end
    end

    // Interpolation and residuals within each segment
    segments(job, cs, first, count);
    foreach (first[s]) begin
      int f = 3 * first[s];
      int g = 3 * (first[s] + count[s]) - 1;
      for (int n = f + 1; n < g; n++)
        for (int a = 0; a < 2; a++) begin
          real e_re = l_re[a][n] - 0.5 * (l_re[a][n - 1] + l_re[a][n + 1]);
          real e_im = l_im[a][n] - 0.5 * (l_im[a][n - 1] + l_im[a][n + 1]);
          sum += e_re * e_re + e_im * e_im;
          e.residuals++;
        end
      for (int k = 12 * (rb0 + first[s]); k < 12 * (rb0 + first[s] + count[s]); k++) begin
        rfl_pdcch_re re;
        int kf = dmrs_sc(job, cs, f);
        int kg = dmrs_sc(job, cs, g);
        if (k % 4 == 1) continue;
        re = new();
        re.sc = k;
        for (int a = 0; a < 2; a++) begin
          re.y_re[a] = y_re[a][k];
          re.y_im[a] = y_im[a][k];
          if (k < kf) begin
            re.h_re[a] = l_re[a][f];
            re.h_im[a] = l_im[a][f];
          end else if (k > kg) begin
            re.h_re[a] = l_re[a][g];
            re.h_im[a] = l_im[a][g];
          end else begin
            int n = f + (k - kf) / 4;
            int kn = dmrs_sc(job, cs, n);
            real w0 = real'(kn + 4 - k) / 4.0;
            real w1 = real'(k - kn) / 4.0;
            re.h_re[a] = w0 * l_re[a][n] + w1 * l_re[a][n + 1];
            re.h_im[a] = w0 * l_im[a][n] + w1 * l_im[a][n + 1];
          end
        end
        e.res.push_back(re);
      end
    end
    e.sigma2 = (e.residuals > 0) ? (2.0 / 3.0) * sum / real'(e.residuals) : 0.0;
    return e;
  endfunction

  // Expected packets of a job in stream order, from the pairs kept by a
  // reference receiver; shift[l] moves symbol l's window as in predict_shifted
  static function void predict(rfl_ref_rx ref_rx, rfl_carrier c, rfl_job job,
                               longint slot_first_pair, int shift[14],
                               output rfl_pdcch_exp res[$]);
    int kinds[$], syms[$];
    int nsc = 12 * c.nrb;
    real y_re[2][], y_im[2][];
    real out_re[], out_im[], peak, q;
    int done_sym = -1;
    res.delete();
    packets(job, kinds, syms);
    foreach (kinds[i]) begin
      int l = syms[i];

      // Demodulate the symbol once for both CORESETs
      if (l != done_sym) begin
        q = 0.0;
        for (int a = 0; a < 2; a++) begin
          ref_rx.demod(c, slot_first_pair + c.sym_start(l) + shift[l] + c.cp_len(l) - c.win, a,
                       out_re, out_im, peak);
          if (peak / 256.0 > q) q = peak / 256.0;
          y_re[a] = new[nsc];
          y_im[a] = new[nsc];
          foreach (out_re[k]) begin
            y_re[a][k] = out_re[k];
            y_im[a][k] = out_im[k];
          end
        end
        done_sym = l;
      end
      res.push_back(expect_symbol(c, job, kinds[i], l, y_re, y_im, q));
    end
  endfunction
endclass

function automatic real rfl_pdcch_abs(real x);
  return (x < 0.0) ? -x : x;
endfunction

// Classes of a PDCCH RE against the per-RE bounds
typedef enum int {
  RFL_PDCCH_INSIDE = 0,
  RFL_PDCCH_STAT_ONLY = 1,
  RFL_PDCCH_HARD = 2
} rfl_pdcch_class_e;

function automatic real rfl_pdcch_max(real a, real b);
  return (a > b) ? a : b;
endfunction

function automatic rfl_pdcch_class_e rfl_pdcch_worse(rfl_pdcch_class_e a, rfl_pdcch_class_e b);
  return (a > b) ? a : b;
endfunction

// FFT bound per part, F = 2^(E0 + 3), as far as the port shows it. A noise
// word below 8192 means E = E0. Otherwise only F <= 2^(E + 3) and F <= the
// larger of 16 and 256 q / 15 are known, and F is a power of two from 16 up.
function automatic real rfl_pdcch_fft_bound(real q, int exponent, int noise_word);
  real f = $pow(2.0, real'(exponent + 3));
  real cap = 256.0 * q / 15.0;
  real p2 = 16.0;
  if (noise_word < 8192) return f;
  while (2.0 * p2 <= cap) p2 *= 2.0;
  return (p2 < f) ? p2 : f;
endfunction

// One field of a PDCCH RE against its statistical and hard bound
function automatic rfl_pdcch_class_e rfl_pdcch_field(real error, real stat_bound, real hard_bound);
  if (error > hard_bound) return RFL_PDCCH_HARD;
  if (error > stat_bound) return RFL_PDCCH_STAT_ONLY;
  return RFL_PDCCH_INSIDE;
endfunction

// Per-RE bounds of a PDCCH beat against the model, in FFT units. The
// statistical form counts the FFT's error as 4 q, 6 q and 10 q, the hard form
// as max(4 q, F), max(6 q, 1.5 F) and max(10 q, 2.5 F). The class is the worse
// of all fields, and why names the first field of that class.
function automatic rfl_pdcch_class_e rfl_pdcch_bounds(rfl_pdcch_exp e, rfl_pdcch_re m,
                                                      int exponent, real y_re[2], real y_im[2],
                                                      real h_re[2], real h_im[2], real noise,
                                                      int noise_word, output string why);
  real unit = $pow(2.0, real'(exponent));
  real f = rfl_pdcch_fft_bound(e.q, exponent, noise_word);
  real stat_y = 4.0 * e.q + 0.5 * unit;
  real stat_h = 6.0 * e.q + 2.0 * unit;
  real hard_y = rfl_pdcch_max(4.0 * e.q, f) + 0.5 * unit;
  real hard_h = rfl_pdcch_max(6.0 * e.q, 1.5 * f) + 2.0 * unit;
  real sd_model = $sqrt(e.sigma2);
  real sd_block = $sqrt(noise);
  real stat_v = 0.01 * sd_model + 10.0 * e.q + 2.0 * unit;
  real hard_v = 0.01 * sd_model + rfl_pdcch_max(10.0 * e.q, 2.5 * f) + 2.0 * unit;
  rfl_pdcch_class_e worst = RFL_PDCCH_INSIDE, c;
  string text;
  why = "";

  // Both antennas' y and h, part by part
  for (int a = 0; a < 2; a++) begin
    c = rfl_pdcch_field(rfl_pdcch_abs(y_re[a] - m.y_re[a]), stat_y, hard_y);
    c = rfl_pdcch_worse(c, rfl_pdcch_field(rfl_pdcch_abs(y_im[a] - m.y_im[a]), stat_y, hard_y));
    text = $sformatf("y%0d (%.1f, %.1f) against the model's (%.1f, %.1f), bounds %.1f and %.1f",
                     a, y_re[a], y_im[a], m.y_re[a], m.y_im[a], stat_y, hard_y);
    if (c > worst) begin
      worst = c;
      why = text;
    end
    c = rfl_pdcch_field(rfl_pdcch_abs(h_re[a] - m.h_re[a]), stat_h, hard_h);
    c = rfl_pdcch_worse(c, rfl_pdcch_field(rfl_pdcch_abs(h_im[a] - m.h_im[a]), stat_h, hard_h));
    text = $sformatf("h%0d (%.1f, %.1f) against the model's (%.1f, %.1f), bounds %.1f and %.1f",
                     a, h_re[a], h_im[a], m.h_re[a], m.h_im[a], stat_h, hard_h);
    if (c > worst) begin
      worst = c;
      why = text;
    end
  end

  // Noise deviation, unless saturated at E = 15
  if (!(noise_word == 32767 && exponent == 15)) begin
    c = rfl_pdcch_field(rfl_pdcch_abs(sd_block - sd_model), stat_v, hard_v);
    if (c > worst) begin
      worst = c;
      why = $sformatf("noise deviation %.2f against the model's %.2f, bounds %.2f and %.2f",
                      sd_block, sd_model, stat_v, hard_v);
    end
  end
  return worst;
endfunction
