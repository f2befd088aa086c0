// Equalizer reference in real arithmetic

typedef struct {
  real re;
  real im;
} cpx_t;

function automatic cpx_t cx(real re, real im);
  cpx_t value;
  value.re = re;
  value.im = im;
  return value;
endfunction

function automatic cpx_t cadd(cpx_t a, cpx_t b);
  return cx(a.re + b.re, a.im + b.im);
endfunction

function automatic cpx_t csub(cpx_t a, cpx_t b);
  return cx(a.re - b.re, a.im - b.im);
endfunction

function automatic cpx_t cmul(cpx_t a, cpx_t b);
  return cx(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
endfunction

function automatic cpx_t cconj(cpx_t a);
  return cx(a.re, -a.im);
endfunction

function automatic cpx_t cscale(cpx_t a, real factor);
  return cx(a.re * factor, a.im * factor);
endfunction

function automatic real cabs2(cpx_t a);
  return a.re * a.re + a.im * a.im;
endfunction

function automatic cpx_t cdiv(cpx_t a, cpx_t b);
  real den;
  den = cabs2(b);
  return cscale(cmul(a, cconj(b)), 1.0 / den);
endfunction

// Two-layer MMSE-IRC of the specification: A = H H^H + R,
// nu_l = (H^H A^-1 H)[l][l], G = diag(1/nu) H^H A^-1, x = G Y,
// SINR = nu / (1 - nu). A^-1 is adj(A) / det(A), which is evaluated exactly
// in wide integers from the integer inputs: A on the smaller of the two
// exponents, adj(A) h_l, nu'_l = h_l^H adj(A) h_l and det(A). Only the last
// products with the rotated Y are real. The closed form needs no pivoting and
// keeps its precision for a nearly singular A, where an inverse in real
// arithmetic would not.
typedef logic signed [511:0] big_t;

typedef struct {
  big_t re;
  big_t im;
} bigc_t;

typedef struct {
  cpx_t x[2];
  real  sinr[2];
  real  gain[2];
  real  den[2];
  bit   zero[2];
  bit   sinr_inf[2];
} irc_t;

function automatic real big_to_real(big_t value);
  big_t magnitude;
  int   msb;
  real  result;
  if (value == 0) return 0.0;
  magnitude = (value < 0) ? -value : value;
  msb = 0;
  for (int i = 0; i < 511; i++) if (magnitude[i]) msb = i;
  if (msb > 61) result = real'(longint'(magnitude >> (msb - 61))) * pow2(msb - 61);
  else result = real'(longint'(magnitude));
  return (value < 0) ? -result : result;
endfunction

function automatic bigc_t bmul(bigc_t a, bigc_t b);
  bigc_t result;
  result.re = a.re * b.re - a.im * b.im;
  result.im = a.re * b.im + a.im * b.re;
  return result;
endfunction

function automatic bigc_t badd(bigc_t a, bigc_t b);
  bigc_t result;
  result.re = a.re + b.re;
  result.im = a.im + b.im;
  return result;
endfunction

function automatic bigc_t bconj(bigc_t a);
  bigc_t result;
  result.re = a.re;
  result.im = -a.im;
  return result;
endfunction

function automatic bigc_t bneg(bigc_t a);
  bigc_t result;
  result.re = -a.re;
  result.im = -a.im;
  return result;
endfunction

function automatic bigc_t bshift(bigc_t a, int left);
  bigc_t result;
  result.re = a.re <<< left;
  result.im = a.im <<< left;
  return result;
endfunction

// h[a][l] and r[i][j] are integer mantissas with exponents hexp and nexp,
// y the rotated Y in FFT units
function automatic irc_t irc_reference(input int h_re[2][2], input int h_im[2][2], input int hexp,
                                       input int r_re[2][2], input int r_im[2][2], input int nexp,
                                       input cpx_t y[2]);
  irc_t result;
  bigc_t hb[2][2];
  bigc_t a[2][2];
  bigc_t adj[2][2];
  bigc_t w;
  bigc_t term;
  bigc_t wl[2];
  big_t nu;
  big_t det;
  big_t den;
  int base;
  real nu_real;
  cpx_t g;
  base = (2 * hexp < nexp) ? 2 * hexp : nexp;
  for (int i = 0; i < 2; i++) begin
    for (int l = 0; l < 2; l++) begin
      hb[i][l].re = big_t'(h_re[i][l]);
      hb[i][l].im = big_t'(h_im[i][l]);
    end
  end
  for (int i = 0; i < 2; i++) begin
    for (int j = 0; j < 2; j++) begin
      a[i][j].re = big_t'(r_re[i][j]);
      a[i][j].im = big_t'(r_im[i][j]);
      a[i][j] = bshift(a[i][j], nexp - base);
      for (int l = 0; l < 2; l++) begin
        a[i][j] = badd(a[i][j], bshift(bmul(hb[i][l], bconj(hb[j][l])), 2 * hexp - base));
      end
    end
  end
  adj[0][0] = a[1][1];
  adj[1][1] = a[0][0];
  adj[0][1] = bneg(a[0][1]);
  adj[1][0] = bneg(a[1][0]);
  det = bmul(a[0][0], a[1][1]).re - bmul(a[0][1], a[1][0]).re;
  for (int l = 0; l < 2; l++) begin
    result.x[l] = cx(0.0, 0.0);
    result.sinr[l] = 0.0;
    result.gain[l] = 0.0;
    result.den[l] = 0.0;
    result.zero[l] = 1'b1;
    result.sinr_inf[l] = 1'b0;
  end
  if (det == 0) return result;
  for (int l = 0; l < 2; l++) begin
    // w = adj(A) h_l on base + hexp, nu' = h_l^H w on base + 2 hexp
    nu = 0;
    for (int i = 0; i < 2; i++) begin
      w.re = 0;
      w.im = 0;
      for (int c = 0; c < 2; c++) w = badd(w, bmul(adj[i][c], hb[c][l]));
      wl[i] = w;
      term = bmul(bconj(hb[i][l]), w);
      nu = nu + term.re;
    end
    if (nu <= 0) continue;
    result.zero[l] = 1'b0;
    nu_real = big_to_real(nu);
    for (int i = 0; i < 2; i++) begin
      g = cscale(cx(big_to_real(wl[i].re), -big_to_real(wl[i].im)), pow2(-hexp) / nu_real);
      result.x[l] = cadd(result.x[l], cmul(g, y[i]));
      result.gain[l] += cabs2(g);
    end
    result.gain[l] = $sqrt(result.gain[l]);
    // SINR = nu' / (det(A) - nu'), both on 2 base
    nu = nu <<< (2 * hexp - base);
    den = det - nu;
    result.den[l] = big_to_real(den) * pow2(2 * base);
    if (den <= 0) result.sinr_inf[l] = 1'b1;
    else result.sinr[l] = big_to_real(nu) / big_to_real(den);
  end
  return result;
endfunction
