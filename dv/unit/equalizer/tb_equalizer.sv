// Equalizer unit testbench

module tb_equalizer;

  `include "rfl_defs.vh"
  `include "tb_equalizer_ref.svh"
  `include "tb_seed.svh"

  localparam int WATCHDOG = 5000;
  localparam real X_SCALE = 4096.0;
  localparam real SINR_SCALE = 16.0;
  localparam real TWO_PI = 6.283185307179586;
  // Datapath bounds in output LSBs. One layer without rotation keeps the
  // bounds of the MRC datapath: half an LSB of final rounding with margin,
  // 1.5e-4 of the value for the mantissa truncations and the reciprocal, and
  // for x one LSB of the matched filter when the y exponents differ.
  localparam real MRC_ABS_TOL = 0.75;
  localparam real MRC_REL_TOL = 1.5e-4;
  // Two layers, or a rotated y: one LSB, 2^-11 of the value, and the weight
  // quantization (2^-12 of g |Y|) plus the rotator's rounding (a quarter of a
  // y LSB), both through the gain g of the equalizer row. The rotator's angle
  // error turns x as a whole, so a rotated x also gets 2^-11 of its magnitude
  // in each part. The two-layer SINR gets 0.75 LSB and 2^-12 of its value,
  // and 2^-14 lambda_max(R) |h_o|^2 / (det R + s_o) of it for the rounding of
  // adj(R) h_o, which a nearly singular R magnifies.
  localparam real IRC_ABS_TOL = 1.0;
  localparam real IRC_REL_TOL = 4.8828125e-4;
  localparam real IRC_Y_REL = 2.44140625e-4;
  localparam real IRC_Y_LSB = 0.25;
  localparam real IRC_SINR_REL = 2.44140625e-4;
  localparam real IRC_SINR_COND = 6.103515625e-5;
  // Bound of the specification. The unit sees no FFT, so q is taken as the
  // smallest value the specification allows for the RE: its own largest I
  // or Q part over 256, at least one LSB of its exponent when that is above
  // zero, because the FFT keeps a scaled symbol's peak at 256 LSBs or more,
  // and at least 1/16 LSB of the larger exponent, where the FFT's own
  // rounding of half an LSB already exceeds 4 q.
  localparam real SPEC_X_ABS = 0.02 * 4096.0;
  localparam real SPEC_X_REL = 0.02;
  localparam real SPEC_SINR_ABS = 0.25 * 16.0;
  localparam real SPEC_SINR_REL = 0.10;
  localparam real PERIOD_TARGET = 13.0;
  // Reciprocal unit: latency of the mantissa and of the result, and its
  // relative error bound (largest error over all mantissas 4.27e-5)
  localparam int RECIP_MANT_LAT = 2;
  localparam int RECIP_LAT = 7;
  localparam real RECIP_REL_TOL = 4.5e-5;

  typedef struct {
    bit kind;
    bit abort;
    bit last;
    int ctx;
    int tag;
    bit layers;
    bit mu;
    int nrb;
    int sym;
    int dsym;
    int sc;
    int y[4];
    int yexp[2];
    int h[8];
    int hexp;
    int nvar;
    int nexp;
    int r00;
    int r11;
    int r01i;
    int r01q;
    int job_beats;
    bit job_end;
  } item_t;

  typedef struct {
    bit abort;
    bit last;
    int tag;
    int sym;
    int sc;
    bit layer;
    real x_re;
    real x_im;
    real sinr;
    bit exact_zero;
    bit sinr_inf;
    real x_abs;
    real x_rel;
    real sinr_abs;
    real sinr_rel;
    real spec_abs;
    bit irc;
    string inputs;
  } beat_t;

  typedef struct {
    int ctx;
    bit aborted;
    int beats;
  } done_t;

  logic                        clk;
  // Power up with rst_n high, so that the reset at time 0 has a falling edge
  // and clears the design at once rather than at the first clock edge
  logic                        rst_n = 1'b1;
  logic                        srst;
  logic [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  logic                        che_eq_valid;
  logic                        eq_che_ready;
  logic                        che_eq_kind;
  logic                        che_eq_abort;
  logic                        che_eq_last;
  logic [       RFL_CTX_W-1:0] che_eq_ctx;
  logic [       RFL_SYM_W-1:0] che_eq_sym;
  logic [        RFL_SC_W-1:0] che_eq_sc;
  logic [       RFL_SYM_W-1:0] che_eq_dsym;
  logic [      RFL_CPLX_W-1:0] che_eq_y0;
  logic [      RFL_CPLX_W-1:0] che_eq_y1;
  logic [       RFL_EXP_W-1:0] che_eq_yexp0;
  logic [       RFL_EXP_W-1:0] che_eq_yexp1;
  logic [    2*RFL_HVAL_W-1:0] che_eq_h0;
  logic [    2*RFL_HVAL_W-1:0] che_eq_h1;
  logic [    2*RFL_HVAL_W-1:0] che_eq_h2;
  logic [    2*RFL_HVAL_W-1:0] che_eq_h3;
  logic [      RFL_HEXP_W-1:0] che_eq_hexp;
  logic [      RFL_NVAR_W-1:0] che_eq_nvar;
  logic [      RFL_NCOV_W-1:0] che_eq_r00;
  logic [      RFL_NCOV_W-1:0] che_eq_r11;
  logic [    2*RFL_NCOV_W-1:0] che_eq_r01;
  logic [      RFL_NEXP_W-1:0] che_eq_nexp;
  logic                        eq_trk_rd_en;
  logic [       RFL_CTX_W-1:0] eq_trk_rd_ctx;
  logic [       RFL_SYM_W-1:0] eq_trk_rd_sym;
  logic [ RFL_TRK_PHASE_W-1:0] trk_rec_phase;
  logic [  RFL_TRK_TIME_W-1:0] trk_rec_window;
  logic                        m_data_tvalid;
  logic                        m_data_tready;
  logic [      RFL_AXIS_W-1:0] m_data_tdata;
  logic                        m_data_tlast;
  logic [     RFL_TUSER_W-1:0] m_data_tuser;
  logic                        eq_job_done;
  logic [       RFL_CTX_W-1:0] eq_job_ctx;
  logic                        eq_job_aborted;
  logic [  RFL_BEAT_CNT_W-1:0] eq_job_beats;
  logic                        eq_out_idle;

  rfl_equalizer u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (srst),
      .ctl_ctx_desc  (ctl_ctx_desc),
      .che_eq_valid  (che_eq_valid),
      .eq_che_ready  (eq_che_ready),
      .che_eq_kind   (che_eq_kind),
      .che_eq_abort  (che_eq_abort),
      .che_eq_last   (che_eq_last),
      .che_eq_ctx    (che_eq_ctx),
      .che_eq_sym    (che_eq_sym),
      .che_eq_sc     (che_eq_sc),
      .che_eq_dsym   (che_eq_dsym),
      .che_eq_y0     (che_eq_y0),
      .che_eq_y1     (che_eq_y1),
      .che_eq_yexp0  (che_eq_yexp0),
      .che_eq_yexp1  (che_eq_yexp1),
      .che_eq_h0     (che_eq_h0),
      .che_eq_h1     (che_eq_h1),
      .che_eq_h2     (che_eq_h2),
      .che_eq_h3     (che_eq_h3),
      .che_eq_hexp   (che_eq_hexp),
      .che_eq_nvar   (che_eq_nvar),
      .che_eq_r00    (che_eq_r00),
      .che_eq_r11    (che_eq_r11),
      .che_eq_r01    (che_eq_r01),
      .che_eq_nexp   (che_eq_nexp),
      .eq_trk_rd_en  (eq_trk_rd_en),
      .eq_trk_rd_ctx (eq_trk_rd_ctx),
      .eq_trk_rd_sym (eq_trk_rd_sym),
      .trk_rec_phase (trk_rec_phase),
      .trk_rec_window  (trk_rec_window),
      .m_data_tvalid (m_data_tvalid),
      .m_data_tready (m_data_tready),
      .m_data_tdata  (m_data_tdata),
      .m_data_tlast  (m_data_tlast),
      .m_data_tuser  (m_data_tuser),
      .eq_job_done   (eq_job_done),
      .eq_job_ctx    (eq_job_ctx),
      .eq_job_aborted(eq_job_aborted),
      .eq_job_beats  (eq_job_beats),
      .eq_out_idle   (eq_out_idle)
  );

  // Settings
  string test_name;
  int    seed;
  int    num_jobs;
  int    ready_percent;
  int    gap_percent;
  int    mix_real;
  int    mix_wild;
  int    layer_percent;
  int    trk_mode;
  int    ill_percent;
  int    inr_max;

  // Counters
  int    errors;
  int    checks;
  int    cycle;
  int    last_progress;
  int    beats_seen;
  int    items_sent;
  int    jobs_done;
  int    closing_seen;
  int    saturated_x;
  int    saturated_sinr;
  int    tolerance_beats;
  int    irc_beats;
  int    rotated_beats;
  int    wrapped_items;
  int    exp_pairs_diff;
  int    reads_seen;
  int    reads_expected;
  bit    resets_seen;
  real   worst_x;
  real   worst_sinr;
  real   worst_irc_x;
  real   worst_irc_sinr;
  real   worst_spec_x;
  real   worst_spec_sinr;

  // Scoreboard
  item_t cur_item;
  beat_t exp_q[$];
  done_t done_q[$];
  bit    tb_open;
  int    tb_open_tag;
  bit    in_reset;
  bit    was_srst;
  int    accept_first;
  int    accept_last;
  int    accept_count;

  // Tracking records of both contexts: phase and window timing
  int    rec_phase[RFL_NCTX][RFL_NSYM];
  int    rec_window[RFL_NCTX][RFL_NSYM];
  bit    key_valid;
  int    key_ctx;
  int    key_sym;
  int    key_dsym;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic real pow2(int e);
    /* verilator no_inline_task */
    real value;
    value = 1.0;
    if (e >= 0) repeat (e) value = value * 2.0;
    else repeat (-e) value = value / 2.0;
    return value;
  endfunction

  function automatic real urand();
    /* verilator no_inline_task */
    return real'($urandom()) / 4294967296.0;
  endfunction

  function automatic real gauss();
    /* verilator no_inline_task */
    real u1;
    u1 = urand();
    if (u1 < 1.0e-12) u1 = 1.0e-12;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * urand());
  endfunction

  function automatic int clip(int value, int low, int high);
    /* verilator no_inline_task */
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  function automatic int iround(real value);
    /* verilator no_inline_task */
    return (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
  endfunction

  function automatic real absr(real value);
    /* verilator no_inline_task */
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real minr(real a, real b);
    /* verilator no_inline_task */
    return (a < b) ? a : b;
  endfunction

  function automatic string describe(item_t it);
    /* verilator no_inline_task */
    return $sformatf(
        {
          "layers %0d y0 (%0d, %0d) 2^%0d y1 (%0d, %0d) 2^%0d h (%0d, %0d) (%0d, %0d) (%0d, %0d) ",
          "(%0d, %0d) 2^%0d noise %0d r (%0d, %0d, %0d, %0d) 2^%0d sym %0d dmrs %0d k %0d nrb %0d mu %0d"
        },
        it.layers + 1,
        it.y[0],
        it.y[1],
        it.yexp[0],
        it.y[2],
        it.y[3],
        it.yexp[1],
        it.h[0],
        it.h[1],
        it.h[2],
        it.h[3],
        it.h[4],
        it.h[5],
        it.h[6],
        it.h[7],
        it.hexp,
        it.nvar,
        it.r00,
        it.r11,
        it.r01i,
        it.r01q,
        it.nexp,
        it.sym,
        it.dsym,
        it.sc,
        it.nrb,
        it.mu
    );
  endfunction

  // Window timing difference of the item's two records, taken modulo 2^16
  // as a two's complement number
  function automatic longint window_diff(item_t it);
    logic [15:0] diff;
    diff = 16'(rec_window[it.ctx][it.sym] - rec_window[it.ctx][it.dsym]);
    return longint'($signed(diff));
  endfunction

  // Whether the plain difference of the two windows, read as 16-bit two's
  // complement numbers, leaves 16 bits
  function automatic bit window_wraps(item_t it);
    int plain;
    plain = int'($signed(16'(rec_window[it.ctx][it.sym]))) -
        int'($signed(16'(rec_window[it.ctx][it.dsym])));
    return (plain > 32767) || (plain < -32768);
  endfunction

  // Rotation of the item in 2^-19 turns, from the records of its symbol and
  // its DMRS symbol: dphi + dR (k - 6 NRB) / N
  function automatic longint angle19(item_t it);
    longint dphi, ramp;
    dphi = longint'((rec_phase[it.ctx][it.sym] - rec_phase[it.ctx][it.dsym]) & 16'hffff);
    ramp = window_diff(it) * longint'(it.sc - 6 * it.nrb) * (it.mu ? 2 : 1);
    return (dphi * 8 + ramp) & 64'h7ffff;
  endfunction

  // Model every beat of an item
  function automatic void model_push(item_t it);
    beat_t b;
    cpx_t yv[2];
    cpx_t rot;
    cpx_t hm[2][2];
    int h_re[2][2];
    int h_im[2][2];
    int r_re[2][2];
    int r_im[2][2];
    irc_t res;
    real lam_max;
    real hpow[2];
    longint theta;
    bit rotated;
    real ymax, ye, hscale, gain, sigma2, q;
    b.abort = (it.kind == RFL_RE_KIND_END[0]) && it.abort;
    b.last = (it.kind == RFL_RE_KIND_END[0]) ? 1'b1 : (it.last && !it.layers);
    b.tag = it.tag;
    b.sym = it.sym;
    b.sc = it.sc;
    b.layer = 1'b0;
    b.x_re = 0.0;
    b.x_im = 0.0;
    b.sinr = 0.0;
    b.exact_zero = 1'b0;
    b.sinr_inf = 1'b0;
    b.x_abs = MRC_ABS_TOL;
    b.x_rel = MRC_REL_TOL;
    b.sinr_abs = MRC_ABS_TOL;
    b.sinr_rel = MRC_REL_TOL;
    b.irc = it.layers;
    b.spec_abs = SPEC_X_ABS;
    b.inputs = describe(it);
    if (it.kind == RFL_RE_KIND_END[0]) begin
      if (it.abort) exp_q.push_back(b);
      return;
    end
    // Rotated y
    theta = angle19(it);
    rotated = (theta % 131072) != 0;
    rot = cx($cos(TWO_PI * real'(theta) / 524288.0), -$sin(TWO_PI * real'(theta) / 524288.0));
    ymax = 0.0;
    for (int a = 0; a < 2; a++) begin
      yv[a] = cmul(cx(it.y[2*a] * pow2(it.yexp[a]), it.y[2*a+1] * pow2(it.yexp[a])), rot);
      if ($sqrt(cabs2(yv[a])) > ymax) ymax = $sqrt(cabs2(yv[a]));
    end
    ye = pow2((it.yexp[0] > it.yexp[1]) ? it.yexp[0] : it.yexp[1]);
    q  = 0.0;
    for (int a = 0; a < 2; a++) begin
      for (int c = 0; c < 2; c++) begin
        if (absr(it.y[2*a+c] * pow2(it.yexp[a])) / 256.0 > q)
          q = absr(it.y[2*a+c] * pow2(it.yexp[a])) / 256.0;
      end
      if (it.yexp[a] > 0 && pow2(it.yexp[a]) > q) q = pow2(it.yexp[a]);
    end
    if (ye / 16.0 > q) q = ye / 16.0;
    hscale = pow2(it.hexp);
    for (int a = 0; a < 2; a++) begin
      for (int l = 0; l < 2; l++) begin
        hm[a][l] = cx(it.h[4*l+2*a] * hscale, it.h[4*l+2*a+1] * hscale);
      end
    end
    if (!it.layers) begin
      gain = cabs2(hm[0][0]) + cabs2(hm[1][0]);
      if (gain == 0.0) begin
        b.exact_zero = 1'b1;
        exp_q.push_back(b);
        return;
      end
      b.spec_abs = SPEC_X_ABS + 4.0 * q / $sqrt(gain) * X_SCALE;
      b.x_re = (cmul(cconj(hm[0][0]), yv[0]).re + cmul(cconj(hm[1][0]), yv[1]).re) / gain * X_SCALE;
      b.x_im = (cmul(cconj(hm[0][0]), yv[0]).im + cmul(cconj(hm[1][0]), yv[1]).im) / gain * X_SCALE;
      if (rotated) begin
        b.x_abs = IRC_ABS_TOL + X_SCALE / $sqrt(gain) * (IRC_Y_REL * ymax + IRC_Y_LSB * ye) +
            IRC_REL_TOL * $sqrt(b.x_re * b.x_re + b.x_im * b.x_im);
        b.x_rel = IRC_REL_TOL;
      end else if (it.yexp[0] != it.yexp[1]) begin
        // One LSB of the matched filter at the larger y exponent
        b.x_abs = MRC_ABS_TOL + ye * hscale / gain * X_SCALE;
      end
      if (it.nvar == 0) begin
        b.sinr_inf = 1'b1;
      end else begin
        sigma2 = it.nvar * pow2(it.nexp);
        b.sinr = gain / sigma2 * SINR_SCALE;
      end
      exp_q.push_back(b);
      return;
    end
    // Two layers
    for (int a = 0; a < 2; a++) begin
      for (int l = 0; l < 2; l++) begin
        h_re[a][l] = it.h[4*l+2*a];
        h_im[a][l] = it.h[4*l+2*a+1];
      end
    end
    r_re[0][0] = it.r00;
    r_im[0][0] = 0;
    r_re[1][1] = it.r11;
    r_im[1][1] = 0;
    r_re[0][1] = it.r01i;
    r_im[0][1] = it.r01q;
    r_re[1][0] = it.r01i;
    r_im[1][0] = -it.r01q;
    res = irc_reference(h_re, h_im, it.hexp, r_re, r_im, it.nexp, yv);
    // Largest eigenvalue of R and the power of each layer's column
    lam_max = (0.5 * (it.r00 + it.r11) + $sqrt(0.25 * (1.0 * it.r00 - it.r11) * (1.0 * it.r00 - it.r11) +
                                                 1.0 * it.r01i * it.r01i + 1.0 * it.r01q * it.r01q))
        * pow2(it.nexp);
    for (int l = 0; l < 2; l++) hpow[l] = cabs2(hm[0][l]) + cabs2(hm[1][l]);
    for (int l = 0; l < 2; l++) begin
      b.layer = l[0];
      b.last = it.last && (l == 1);
      b.exact_zero = res.zero[l];
      b.sinr_inf = res.sinr_inf[l];
      b.x_re = res.x[l].re * X_SCALE;
      b.x_im = res.x[l].im * X_SCALE;
      b.sinr = res.sinr[l] * SINR_SCALE;
      b.x_abs = IRC_ABS_TOL + X_SCALE * res.gain[l] * (IRC_Y_REL * ymax + IRC_Y_LSB * ye);
      if (rotated) b.x_abs += IRC_REL_TOL * $sqrt(cabs2(res.x[l])) * X_SCALE;
      b.x_rel = IRC_REL_TOL;
      b.spec_abs = SPEC_X_ABS + 4.0 * q * res.gain[l] * X_SCALE;
      b.sinr_abs = MRC_ABS_TOL;
      b.sinr_rel = IRC_SINR_REL;
      if (res.den[l] > 0.0) b.sinr_rel += IRC_SINR_COND * lam_max * hpow[1-l] / res.den[l];
      exp_q.push_back(b);
    end
  endfunction

  // Item generators
  function automatic int qam_level(int order);
    /* verilator no_inline_task */
    return 2 * $urandom_range(0, order - 1) - (order - 1);
  endfunction

  function automatic cpx_t qam_symbol();
    /* verilator no_inline_task */
    int  order;
    real norm;
    order = 2 << $urandom_range(0, 3);
    norm  = $sqrt(2.0 * (order * order - 1) / 3.0);
    return cx(qam_level(order) / norm, qam_level(order) / norm);
  endfunction

  // Quantize both antennas' y, each on its own exponent
  function automatic void quantize_y(ref item_t it, input cpx_t yv[2]);
    /* verilator no_inline_task */
    real peak;
    int  e;
    for (int a = 0; a < 2; a++) begin
      e = 0;
      peak = (absr(yv[a].re) > absr(yv[a].im)) ? absr(yv[a].re) : absr(yv[a].im);
      while (e < 15 && peak / pow2(e) > 2047.0) e++;
      it.yexp[a] = e;
    end
    if ($urandom_range(0, 3) == 0) it.yexp[1] = clip(it.yexp[1] + $urandom_range(0, 4), 0, 15);
    for (int a = 0; a < 2; a++) begin
      it.y[2*a]   = clip(iround(yv[a].re / pow2(it.yexp[a])), -2048, 2047);
      it.y[2*a+1] = clip(iround(yv[a].im / pow2(it.yexp[a])), -2048, 2047);
    end
  endfunction

  function automatic void fill_random_cov(ref item_t it);
    /* verilator no_inline_task */
    it.r00  = $urandom_range(0, 65535);
    it.r11  = $urandom_range(0, 65535);
    it.r01i = $urandom_range(0, 65535) - 32768;
    it.r01q = $urandom_range(0, 65535) - 32768;
    for (int k = 4; k < 8; k++) it.h[k] = $urandom_range(0, 65535) - 32768;
  endfunction

  function automatic item_t gen_realistic();
    /* verilator no_inline_task */
    item_t it;
    int scale, fade;
    real h[4], snr, gain, sigma2;
    cpx_t sym, yv[2], hc;
    it.hexp = $urandom_range(0, 30) - 20;
    scale = 1 << $urandom_range(8, 15);
    fade = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 8) : 0;
    for (int k = 0; k < 4; k++) begin
      h[k] = gauss() * scale * 0.45;
      if (k >= 2) h[k] = h[k] / pow2(fade);
      it.h[k] = clip(iround(h[k]), -32768, 32767);
    end
    fill_random_cov(it);
    sym = qam_symbol();
    gain = (1.0 * it.h[0] * it.h[0] + 1.0 * it.h[1] * it.h[1] + 1.0 * it.h[2] * it.h[2] +
            1.0 * it.h[3] * it.h[3]) * pow2(2 * it.hexp);
    snr = 40.0 * urand() - 5.0;
    sigma2 = (gain / 2.0) / $pow(10.0, snr / 10.0);
    if (sigma2 <= 0.0) sigma2 = pow2(-40);
    for (int a = 0; a < 2; a++) begin
      hc = cx(it.h[2*a] * pow2(it.hexp), it.h[2*a+1] * pow2(it.hexp));
      yv[a] = cadd(cmul(hc, sym), cx(gauss() * $sqrt(sigma2 / 2.0), gauss() * $sqrt(sigma2 / 2.0)));
    end
    quantize_y(it, yv);
    // Noise variance as nvar 2^nexp with a 16-bit mantissa
    it.nexp = clip(int'($floor($ln(sigma2) / $ln(2.0))) - 15, -32, 31);
    it.nvar = clip(iround(sigma2 / pow2(it.nexp)), 0, 65535);
    return it;
  endfunction

  function automatic item_t gen_wild();
    /* verilator no_inline_task */
    item_t it;
    for (int k = 0; k < 4; k++) it.y[k] = $urandom_range(0, 4095) - 2048;
    it.yexp[0] = $urandom_range(0, 15);
    it.yexp[1] = $urandom_range(0, 15);
    for (int k = 0; k < 4; k++)
    it.h[k] = (int'($urandom_range(0, 65535)) - 32768) >>> $urandom_range(0, 15);
    fill_random_cov(it);
    it.hexp = $urandom_range(0, 63) - 32;
    it.nvar = ($urandom_range(0, 9) == 0) ? 0 : ($urandom_range(1, 65535) >> $urandom_range(0, 15));
    it.nexp = $urandom_range(0, 63) - 32;
    return it;
  endfunction

  function automatic item_t gen_edge();
    /* verilator no_inline_task */
    item_t it;
    it = gen_realistic();
    case ($urandom_range(
        0, 10
    ))
      0: for (int k = 0; k < 4; k++) it.h[k] = 0;
      1: begin
        it.h[0] = 0;
        it.h[1] = 0;
      end
      2: it.nvar = 0;
      3: for (int k = 0; k < 4; k++) it.y[k] = 0;
      4: begin
        for (int k = 0; k < 4; k++) it.h[k] = -32768;
        it.y[0] = -2048;
        it.y[1] = 2047;
      end
      5: begin
        // Small channel, large y: x saturates
        it.h[0] = $urandom_range(1, 3);
        it.h[1] = 0;
        it.h[2] = 0;
        it.h[3] = 0;
        it.y[0] = ($urandom_range(0, 1) == 0) ? 2047 : -2048;
        it.y[1] = ($urandom_range(0, 1) == 0) ? 2047 : -2048;
      end
      6: begin
        // Very high SINR saturates
        it.nvar = 1;
        it.nexp = -32;
      end
      7: begin
        it.yexp[0] = 0;
        it.yexp[1] = 15;
      end
      8: begin
        it.yexp[0] = 15;
        it.yexp[1] = 0;
      end
      9: it.hexp = ($urandom_range(0, 1) == 0) ? -32 : 31;
      default: begin
        // Tiny integers, scaled so that x lands between 4 and 8: the matched
        // filter then needs no mantissa shift
        real gain, peak, quad;
        for (int k = 0; k < 4; k++) begin
          it.h[k] = $urandom_range(0, 6) - 3;
          it.y[k] = $urandom_range(0, 6) - 3;
        end
        it.yexp[0] = $urandom_range(0, 2);
        it.yexp[1] = it.yexp[0];
        gain = it.h[0] * it.h[0] + it.h[1] * it.h[1] + it.h[2] * it.h[2] + it.h[3] * it.h[3];
        peak = absr(it.h[0] * it.y[0] + it.h[1] * it.y[1] + it.h[2] * it.y[2] + it.h[3] * it.y[3]);
        quad = absr(it.h[0] * it.y[1] - it.h[1] * it.y[0] + it.h[2] * it.y[3] - it.h[3] * it.y[2]);
        if (quad > peak) peak = quad;
        it.hexp = 0;
        if (gain > 0.0 && peak > 0.0) begin
          peak = peak * pow2(it.yexp[0]) / gain;
          while (peak < 4.0 && it.hexp > -32) begin
            peak = peak * 2.0;
            it.hexp--;
          end
        end
      end
    endcase
    return it;
  endfunction

  // Noise covariance: sigma^2 [1, rho e^jphi sqrt(f); ., f], quantized with
  // a 16-bit mantissa whose largest diagonal entry is in [2^14, 2^16)
  function automatic void gen_cov(ref item_t it, input real sigma2, input bit colored,
                                  output cpx_t rf[2][2]);
    real rho, phi, f, top, unit, d0, d1, c_re, c_im, inr, mag;
    cpx_t v0, v1;
    f = colored ? (0.2 + 4.8 * urand()) : 1.0;
    rho = colored ? ((urand() < 0.3) ? (0.99 + 0.0099 * urand()) : urand()) : 0.0;
    phi = TWO_PI * urand();
    d0 = sigma2;
    d1 = f * sigma2;
    c_re = rho * $sqrt(f) * sigma2 * $cos(phi);
    c_im = rho * $sqrt(f) * sigma2 * $sin(phi);
    if (colored && inr_max > 0 && $urandom_range(0, 1) == 1) begin
      // One interferer of up to INR dB over white noise: sigma^2 (I + p v v^H)
      inr  = $pow(10.0, inr_max * urand() / 10.0);
      v0   = cx(gauss(), gauss());
      v1   = cx(gauss(), gauss());
      mag  = $sqrt(cabs2(v0) + cabs2(v1));
      v0   = cscale(v0, 1.0 / mag);
      v1   = cscale(v1, 1.0 / mag);
      d0   = sigma2 * (1.0 + inr * cabs2(v0));
      d1   = sigma2 * (1.0 + inr * cabs2(v1));
      c_re = sigma2 * inr * cmul(v0, cconj(v1)).re;
      c_im = sigma2 * inr * cmul(v0, cconj(v1)).im;
    end
    top = (d1 > d0) ? d1 : d0;
    it.nexp =
        clip(int'($floor($ln(top) / $ln(2.0))) - (($urandom_range(0, 1) == 0) ? 15 : 14), -32, 31);
    unit = pow2(it.nexp);
    it.r00 = clip(iround(d0 / unit), 0, 65535);
    it.r11 = clip(iround(d1 / unit), 0, 65535);
    it.r01i = clip(iround(c_re / unit), -32768, 32767);
    it.r01q = clip(iround(c_im / unit), -32768, 32767);
    // Keep the quantized matrix positive semidefinite
    while (1.0 * it.r01i * it.r01i + 1.0 * it.r01q * it.r01q > 1.0 * it.r00 * it.r11) begin
      it.r01i = it.r01i * 15 / 16;
      it.r01q = it.r01q * 15 / 16;
    end
    it.nvar  = clip((it.r00 + it.r11 + 1) / 2, 0, 65535);
    rf[0][0] = cx(it.r00 * unit, 0.0);
    rf[1][1] = cx(it.r11 * unit, 0.0);
    rf[0][1] = cx(it.r01i * unit, it.r01q * unit);
    rf[1][0] = cconj(rf[0][1]);
  endfunction

  // Two layers: random, ill-conditioned or near-singular channels, white or
  // colored noise
  function automatic item_t gen_irc(int kind);
    item_t it;
    int scale;
    real snr, power, sigma2, eps, l1_gain, c00, c10, c11;
    cpx_t hv[2][2], coef, rf[2][2], xs[2], yv[2], noise[2], w0, w1;
    it.hexp = $urandom_range(0, 30) - 20;
    scale   = 1 << $urandom_range(8, 15);
    l1_gain = ($urandom_range(0, 3) == 0) ? pow2(-int'($urandom_range(1, 6))) : 1.0;
    for (int a = 0; a < 2; a++) begin
      for (int l = 0; l < 2; l++) hv[a][l] = cx(gauss() * 0.45, gauss() * 0.45);
    end
    if (kind != 0) begin
      // Layer 1 nearly parallel to layer 0
      coef = cx(gauss(), gauss());
      eps  = pow2(-int'($urandom_range(2, (kind == 2) ? 16 : 10)));
      for (int a = 0; a < 2; a++)
      hv[a][1] = cadd(cmul(coef, hv[a][0]), cx(eps * gauss(), eps * gauss()));
    end
    for (int a = 0; a < 2; a++) begin
      for (int l = 0; l < 2; l++) begin
        it.h[4*l+2*a] =
            clip(iround(hv[a][l].re * scale * ((l == 1) ? l1_gain : 1.0)), -32768, 32767);
        it.h[4*l+2*a+1] =
            clip(iround(hv[a][l].im * scale * ((l == 1) ? l1_gain : 1.0)), -32768, 32767);
        hv[a][l] = cx(it.h[4*l+2*a] * pow2(it.hexp), it.h[4*l+2*a+1] * pow2(it.hexp));
      end
    end
    power = 0.0;
    for (int k = 0; k < 8; k++) power += 1.0 * it.h[k] * it.h[k];
    power = power / 4.0 * pow2(2 * it.hexp);
    if (power <= 0.0) power = pow2(2 * it.hexp);
    snr = (kind == 2) ? (35.0 + 15.0 * urand()) : (45.0 * urand() - 5.0);
    sigma2 = power / $pow(10.0, snr / 10.0);
    gen_cov(it, sigma2, $urandom_range(0, 1) == 1, rf);
    // Noise with covariance R from its Cholesky factor
    c00 = $sqrt(rf[0][0].re);
    c10 = 0.0;
    c11 = 0.0;
    w0 = cx(gauss() * 0.7071, gauss() * 0.7071);
    w1 = cx(gauss() * 0.7071, gauss() * 0.7071);
    noise[0] = cscale(w0, c00);
    if (c00 > 0.0) begin
      noise[1] = cmul(cscale(cconj(rf[0][1]), 1.0 / c00), w0);
      c11 = rf[1][1].re - cabs2(rf[0][1]) / rf[0][0].re;
    end else begin
      noise[1] = cx(0.0, 0.0);
      c11 = rf[1][1].re;
    end
    if (c11 < 0.0) c11 = 0.0;
    noise[1] = cadd(noise[1], cscale(w1, $sqrt(c11)));
    if (c10 != 0.0) noise[1] = cadd(noise[1], cscale(w0, c10));
    xs[0] = qam_symbol();
    xs[1] = qam_symbol();
    for (int a = 0; a < 2; a++)
    yv[a] = cadd(cadd(cmul(hv[a][0], xs[0]), cmul(hv[a][1], xs[1])), noise[a]);
    quantize_y(it, yv);
    return it;
  endfunction

  function automatic item_t gen_irc_wild();
    item_t it;
    cpx_t  rf [2][2];
    it = gen_wild();
    for (int k = 4; k < 8; k++)
    it.h[k] = (int'($urandom_range(0, 65535)) - 32768) >>> $urandom_range(0, 15);
    gen_cov(it, pow2($urandom_range(0, 60) - 40), 1'b1, rf);
    it.nexp = $urandom_range(0, 63) - 32;
    return it;
  endfunction

  function automatic item_t gen_irc_edge();
    item_t it;
    it = gen_irc($urandom_range(0, 2));
    case ($urandom_range(
        0, 9
    ))
      0: for (int k = 4; k < 8; k++) it.h[k] = 0;
      1: for (int k = 0; k < 4; k++) it.h[k] = 0;
      2: begin
        // No noise: zero forcing, SINR saturates
        it.r00  = 0;
        it.r11  = 0;
        it.r01i = 0;
        it.r01q = 0;
      end
      3: begin
        // No noise and parallel columns: A is singular
        it.r00  = 0;
        it.r11  = 0;
        it.r01i = 0;
        it.r01q = 0;
        for (int k = 0; k < 4; k++) it.h[4+k] = it.h[k];
      end
      4: begin
        it.r01i = 0;
        it.r01q = 0;
      end
      5: begin
        it.r00  = 65535;
        it.r11  = 65535;
        it.r01i = -32768;
        it.r01q = 0;
      end
      6: for (int k = 0; k < 4; k++) it.y[k] = 0;
      7: begin
        it.yexp[0] = 0;
        it.yexp[1] = 15;
      end
      8: it.hexp = ($urandom_range(0, 1) == 0) ? -32 : 31;
      default: begin
        for (int k = 0; k < 8; k++) it.h[k] = $urandom_range(0, 6) - 3;
        it.hexp = 0;
      end
    endcase
    return it;
  endfunction

  function automatic item_t gen_re(int mode, bit layers);
    int pick;
    item_t it;
    pick = $urandom_range(0, 99);
    if (layers) begin
      if (mode == 1 || pick < mix_real)
        it = gen_irc(($urandom_range(0, 99) < ill_percent) ? $urandom_range(1, 2) : 0);
      else if (pick < mix_real + mix_wild) it = gen_irc_wild();
      else it = gen_irc_edge();
    end else begin
      if (mode == 1 || pick < mix_real) it = gen_realistic();
      else if (pick < mix_real + mix_wild) it = gen_wild();
      else it = gen_edge();
    end
    it.kind   = RFL_RE_KIND_RE[0];
    it.abort  = ($urandom_range(0, 9) == 0);
    it.layers = layers;
    return it;
  endfunction

  // Records of one context: none, a common phase, a timing ramp, both, or
  // both with window timings that pass from 0x7FFF to 0x8000 (or from 0xFFFF
  // to 0) between two symbols of the slot, moving by up to two samples per
  // symbol either way
  task automatic set_records(int ctx, int mode);
    int pass_sym, base;
    int rising[RFL_NSYM];
    bit falling;
    pass_sym = $urandom_range(1, RFL_NSYM - 1);
    base = ($urandom_range(0, 3) == 0) ? 65536 : 32768;
    falling = $urandom_range(0, 1);
    rising[pass_sym] = base + $urandom_range(0, 255);
    rising[pass_sym-1] = base - $urandom_range(1, 256);
    for (int s = pass_sym - 2; s >= 0; s--) rising[s] = rising[s+1] - $urandom_range(0, 512);
    for (int s = pass_sym + 1; s < RFL_NSYM; s++) rising[s] = rising[s-1] + $urandom_range(0, 512);
    for (int s = 0; s < RFL_NSYM; s++) begin
      rec_phase[ctx][s] = (mode == 1 || mode == 3 || mode == 4) ? int'($urandom_range(0, 65535)) : 0;
      if (mode == 4) rec_window[ctx][s] = (falling ? rising[RFL_NSYM-1-s] : rising[s]) & 16'hffff;
      else if (mode == 2 || mode == 3) rec_window[ctx][s] = int'($urandom_range(0, 16383)) - 8192;
      else rec_window[ctx][s] = 0;
    end
  endtask

  // Present one item, taken is 0 when a reset cut it off
  task automatic present(item_t it, output bit taken);
    logic [RFL_D_W-1:0] desc;
    while ($urandom_range(
        0, 99
    ) < gap_percent) begin
      che_eq_valid = 1'b0;
      @(negedge clk);
    end
    desc = ctl_ctx_desc[it.ctx*RFL_D_W+:RFL_D_W];
    desc[RFL_D_TAG_LSB+:RFL_TAG_W] = it.tag[RFL_TAG_W-1:0];
    desc[RFL_D_LAYERS_BIT] = it.layers;
    desc[RFL_D_MU_BIT] = it.mu;
    desc[RFL_D_NRB_LSB+:RFL_RB_W] = it.nrb[RFL_RB_W-1:0];
    ctl_ctx_desc[it.ctx*RFL_D_W+:RFL_D_W] = desc;
    cur_item = it;
    che_eq_valid = 1'b1;
    che_eq_kind = it.kind;
    che_eq_abort = it.abort;
    che_eq_last = it.last;
    che_eq_ctx = it.ctx[RFL_CTX_W-1:0];
    che_eq_sym = it.sym[RFL_SYM_W-1:0];
    che_eq_dsym = it.dsym[RFL_SYM_W-1:0];
    che_eq_sc = it.sc[RFL_SC_W-1:0];
    che_eq_y0 = {it.y[1][11:0], it.y[0][11:0]};
    che_eq_y1 = {it.y[3][11:0], it.y[2][11:0]};
    che_eq_yexp0 = it.yexp[0][RFL_EXP_W-1:0];
    che_eq_yexp1 = it.yexp[1][RFL_EXP_W-1:0];
    che_eq_h0 = {it.h[1][15:0], it.h[0][15:0]};
    che_eq_h1 = {it.h[3][15:0], it.h[2][15:0]};
    che_eq_h2 = {it.h[5][15:0], it.h[4][15:0]};
    che_eq_h3 = {it.h[7][15:0], it.h[6][15:0]};
    che_eq_hexp = it.hexp[RFL_HEXP_W-1:0];
    che_eq_nvar = it.nvar[RFL_NVAR_W-1:0];
    che_eq_nexp = it.nexp[RFL_NEXP_W-1:0];
    che_eq_r00 = it.r00[15:0];
    che_eq_r11 = it.r11[15:0];
    che_eq_r01 = {it.r01q[15:0], it.r01i[15:0]};
    taken = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n || srst) break;
      if (eq_che_ready) begin
        taken = 1'b1;
        break;
      end
    end
    @(negedge clk);
    che_eq_valid = 1'b0;
    che_eq_y0 = 24'($urandom());
    che_eq_h0 = $urandom();
    che_eq_h2 = $urandom();
    che_eq_r01 = $urandom();
    che_eq_kind = 1'($urandom());
    che_eq_last = 1'($urandom());
    che_eq_sym = 4'($urandom());
  endtask

  // One job: REs in symbol order, then the last flag, an abort marker or an
  // empty marker
  task automatic run_job(int count, int abort_after, bit empty_abort, int mode, int layers_mode);
    item_t it;
    bit taken, layers, mu;
    int ctx, tag, nrb, sym, dsym, sc;
    ctx = $urandom_range(0, RFL_NCTX - 1);
    tag = $urandom_range(0, 255);
    layers = (layers_mode == 2) ? ($urandom_range(0, 99) < layer_percent) : layers_mode[0];
    mu = $urandom_range(0, 1);
    nrb = $urandom_range(1, mu ? RFL_RB_MAX30 : RFL_RB_MAX);
    sym = $urandom_range(0, 6);
    dsym = $urandom_range(2, 3);
    sc = $urandom_range(0, 12 * nrb - 1);
    // New records for the job, once the reads of earlier items are done
    if (trk_mode != 0) begin
      repeat (3) @(negedge clk);
      set_records(ctx, trk_mode);
    end
    for (int n = 0; n < count; n++) begin
      if (abort_after >= 0 && n == abort_after) break;
      it = gen_re(mode, layers);
      it.ctx = ctx;
      it.tag = tag;
      it.mu = mu;
      it.nrb = nrb;
      it.sym = sym;
      it.dsym = dsym;
      it.sc = sc;
      it.last = (n == count - 1) && (abort_after < 0);
      it.job_end = it.last;
      it.job_beats = (n + 1) * (layers ? 2 : 1);
      present(it, taken);
      if (!taken) return;
      // Next place: subcarriers ascending, now and then the next symbol
      sc = sc + $urandom_range(1, 3);
      if (sc >= 12 * nrb || $urandom_range(0, 5) == 0) begin
        sc = $urandom_range(0, 24);
        if (sc >= 12 * nrb) sc = 0;
        if (sym < RFL_NSYM - 1) sym++;
        if ($urandom_range(0, 3) == 0) dsym = $urandom_range(0, RFL_NSYM - 1);
      end
    end
    if (count == 0 || abort_after >= 0) begin
      it = gen_re(mode, layers);
      it.kind = RFL_RE_KIND_END[0];
      it.abort = (abort_after >= 0) || empty_abort;
      it.last = 1'($urandom());
      it.ctx = ctx;
      it.tag = tag;
      it.mu = mu;
      it.nrb = nrb;
      it.sym = sym;
      it.dsym = dsym;
      it.sc = sc;
      it.job_end = 1'b1;
      it.job_beats = it.abort ? ((abort_after >= 0 ? abort_after : 0) * (layers ? 2 : 1) + 1) : 0;
      present(it, taken);
    end
  endtask

  task automatic random_job(int mode, int layers_mode);
    int count, abort_after;
    bit empty_abort;
    count = ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(1, 40);
    abort_after = ($urandom_range(0, 5) == 0) ? $urandom_range(0, count) : -1;
    if (abort_after == count) abort_after = -1;
    empty_abort = (count == 0) && ($urandom_range(0, 1) == 0);
    run_job(count, abort_after, empty_abort, mode, layers_mode);
  endtask

  // Output ready: random per cycle, high, stalls between bursts, or driven
  // by the test
  int ready_mode;
  int ready_hold;
  always @(negedge clk) begin
    seed_process(1);
    case (ready_mode)
      0: m_data_tready <= ($urandom_range(0, 99) < ready_percent);
      1: m_data_tready <= 1'b1;
      3: begin
        if (ready_hold == 0) begin
          m_data_tready <= !m_data_tready;
          ready_hold = m_data_tready ? $urandom_range(20, 200) : $urandom_range(1, 60);
        end else begin
          ready_hold--;
        end
      end
      4: ;
      default: m_data_tready <= 1'b0;
    endcase
  end

  // Tracking records, one cycle after the read; anything else when there is
  // no read, so that a capture in the wrong cycle shows
  always @(posedge clk) begin
    seed_process(2);
    if (eq_trk_rd_en === 1'b1) begin
      trk_rec_phase <= rec_phase[eq_trk_rd_ctx][eq_trk_rd_sym][15:0];
      trk_rec_window  <= rec_window[eq_trk_rd_ctx][eq_trk_rd_sym][15:0];
      reads_seen++;
    end else begin
      trk_rec_phase <= 16'($urandom());
      trk_rec_window  <= 16'($urandom());
    end
  end

  // Compare one beat with the model
  function automatic void check_beat(beat_t e);
    logic signed [15:0] got_re, got_im;
    logic [15:0] got_sinr;
    real want, want_sinr, tol, spec, err;
    checks++;
    if (m_data_tuser !== {7'd0, e.abort, e.tag[7:0]})
      fail($sformatf("TUSER %04x, expected tag %02x abort %0b", m_data_tuser, e.tag, e.abort));
    if (m_data_tlast !== e.last) fail($sformatf("TLAST %0b, expected %0b", m_data_tlast, e.last));
    if (e.abort) begin
      checks++;
      if (m_data_tdata !== 64'd0)
        fail($sformatf("abort beat data %016x is not zero", m_data_tdata));
      return;
    end
    checks += 6;
    if (m_data_tdata[RFL_BEAT_SYM_LSB+:RFL_SYM_W] !== e.sym[RFL_SYM_W-1:0])
      fail($sformatf("symbol %0d, expected %0d", m_data_tdata[RFL_BEAT_SYM_LSB+:RFL_SYM_W], e.sym));
    if (m_data_tdata[RFL_BEAT_SC_LSB+:RFL_SC_W] !== e.sc[RFL_SC_W-1:0])
      fail($sformatf("subcarrier %0d, expected %0d", m_data_tdata[RFL_BEAT_SC_LSB+:RFL_SC_W], e.sc
           ));
    if (m_data_tdata[RFL_BEAT_LAYER_LSB] !== e.layer)
      fail($sformatf("layer bit %0b, expected %0b", m_data_tdata[RFL_BEAT_LAYER_LSB], e.layer));
    got_re   = m_data_tdata[RFL_BEAT_I_LSB+:16];
    got_im   = m_data_tdata[RFL_BEAT_Q_LSB+:16];
    got_sinr = m_data_tdata[RFL_BEAT_SINR_LSB+:16];
    if (e.exact_zero) begin
      if (got_re !== 0 || got_im !== 0 || got_sinr !== 0)
        fail($sformatf(
             "zero gain: x (%0d, %0d) SINR %0d, expected all zero, inputs %s",
             got_re,
             got_im,
             got_sinr,
             e.inputs
             ));
      return;
    end
    // x, I and Q
    for (int part = 0; part < 2; part++) begin
      real value;
      int  got;
      value = part ? e.x_im : e.x_re;
      got   = part ? int'(got_im) : int'(got_re);
      want  = (value > 32767.0) ? 32767.0 : ((value < -32768.0) ? -32768.0 : value);
      tol   = e.x_abs + e.x_rel * minr(absr(value), 32768.0);
      spec  = e.spec_abs + SPEC_X_REL * minr(absr(value), 32768.0);
      err   = absr(real'(got) - want);
      if (want != value) saturated_x++;
      if (e.irc) begin
        if (err / tol > worst_irc_x) worst_irc_x = err / tol;
      end else begin
        if (err / tol > worst_x) worst_x = err / tol;
      end
      if (err / spec > worst_spec_x) worst_spec_x = err / spec;
      if (err > tol || err > spec)
        fail($sformatf(
             "layer %0d x %s %0d, model %.3f, bound %.3f (specification %.3f), inputs %s",
             e.layer,
             part ? "Q" : "I",
             got,
             value,
             tol,
             spec,
             e.inputs
             ));
    end
    // Post-SINR
    if (e.sinr_inf) begin
      if (got_sinr !== 16'hffff)
        fail($sformatf("infinite SINR: got %0d, expected 65535, inputs %s", got_sinr, e.inputs));
      saturated_sinr++;
    end else begin
      want_sinr = (e.sinr > 65535.0) ? 65535.0 : e.sinr;
      if (want_sinr != e.sinr) saturated_sinr++;
      tol  = e.sinr_abs + e.sinr_rel * minr(e.sinr, 65536.0);
      spec = SPEC_SINR_ABS + SPEC_SINR_REL * minr(e.sinr, 65536.0);
      err  = absr(real'(got_sinr) - want_sinr);
      if (e.irc) begin
        if (err / tol > worst_irc_sinr) worst_irc_sinr = err / tol;
      end else begin
        if (err / tol > worst_sinr) worst_sinr = err / tol;
      end
      if (err / spec > worst_spec_sinr) worst_spec_sinr = err / spec;
      if (err > tol || err > spec)
        fail($sformatf(
             "layer %0d SINR %0d, model %.3f, bound %.3f (specification %.3f), inputs %s",
             e.layer,
             got_sinr,
             e.sinr,
             tol,
             spec,
             e.inputs
             ));
    end
    tolerance_beats++;
    if (e.irc) irc_beats++;
  endfunction

  // Scoreboard on the rising edge, before the design updates
  always @(posedge clk) begin
    bit take;
    beat_t head;
    cycle <= cycle + 1;
    take = m_data_tvalid && m_data_tready;
    if (!rst_n) begin
      exp_q.delete();
      done_q.delete();
      tb_open   = 1'b0;
      was_srst  = 1'b0;
      key_valid = 1'b0;
      if (m_data_tvalid !== 1'b0) fail("TVALID high in hardware reset");
      if (eq_che_ready !== 1'b0) fail("input ready in hardware reset");
    end else begin
      // Input handshake: model the item and its record reads
      if (che_eq_valid && eq_che_ready) begin
        items_sent++;
        last_progress = cycle;
        if (accept_count == 0) accept_first = cycle;
        accept_last = cycle;
        accept_count++;
        if (cur_item.yexp[0] != cur_item.yexp[1]) exp_pairs_diff++;
        if (cur_item.kind == RFL_RE_KIND_RE[0] && angle19(cur_item) % 131072 != 0) rotated_beats++;
        if (cur_item.kind == RFL_RE_KIND_RE[0] && window_wraps(cur_item)) wrapped_items++;
        model_push(cur_item);
        if (cur_item.job_end) begin
          done_t d;
          d.ctx = cur_item.ctx;
          d.aborted = (cur_item.kind == RFL_RE_KIND_END[0]) && cur_item.abort;
          d.beats = cur_item.job_beats;
          done_q.push_back(d);
        end
        if (cur_item.kind == RFL_RE_KIND_RE[0]) begin
          if (!key_valid || key_ctx != cur_item.ctx || key_sym != cur_item.sym ||
              key_dsym != cur_item.dsym)
            reads_expected += 2;
          key_valid = !cur_item.last;
          key_ctx   = cur_item.ctx;
          key_sym   = cur_item.sym;
          key_dsym  = cur_item.dsym;
        end else begin
          key_valid = 1'b0;
        end
      end

      // Output beat
      if (take) begin
        beats_seen++;
        last_progress = cycle;
        if (exp_q.size() == 0) begin
          fail($sformatf(
               "unexpected beat %016x user %04x last %0b", m_data_tdata, m_data_tuser, m_data_tlast
               ));
        end else begin
          head = exp_q.pop_front();
          check_beat(head);
          if (head.abort) closing_seen++;
        end
        tb_open = !m_data_tlast;
        tb_open_tag = m_data_tuser[7:0];
      end

      // Job reports
      checks++;
      if (eq_job_done) begin
        if (srst) fail("job report during soft reset");
        if (done_q.size() == 0) begin
          fail("unexpected job report");
        end else begin
          done_t d;
          d = done_q.pop_front();
          jobs_done++;
          checks += 3;
          if (eq_job_ctx !== d.ctx[RFL_CTX_W-1:0] || eq_job_aborted !== d.aborted ||
              eq_job_beats !== d.beats[RFL_BEAT_CNT_W-1:0])
            fail($sformatf(
                 "job report ctx %0d aborted %0b beats %0d, expected %0d %0b %0d",
                 eq_job_ctx,
                 eq_job_aborted,
                 eq_job_beats,
                 d.ctx,
                 d.aborted,
                 d.beats
                 ));
          if (d.beats != 0 && !(take && m_data_tlast))
            fail("report of a job with beats outside its TLAST handshake");
          if (d.beats == 0 && take && m_data_tlast)
            fail("report of an empty job in the cycle of a TLAST handshake");
        end
      end else if (take && m_data_tlast && !in_reset && !srst) begin
        fail("TLAST beat taken without a job report");
      end

      // Soft reset: keep the presented beat and expect one closing beat
      if (srst && !was_srst) begin
        beat_t kept[$];
        bit open_after;
        kept.delete();
        key_valid = 1'b0;
        if (m_data_tvalid && !take && exp_q.size() != 0) kept.push_back(exp_q[0]);
        open_after = (kept.size() != 0) ? !kept[0].last : tb_open;
        exp_q = kept;
        done_q.delete();
        if (open_after) begin
          beat_t close;
          close.abort = 1'b1;
          close.last  = 1'b1;
          close.tag   = tb_open_tag;
          if (kept.size() != 0) close.tag = kept[0].tag;
          exp_q.push_back(close);
        end
        $display("cycle %0d: soft reset, %0d beat presented, closing beat %s", cycle, kept.size(),
                 open_after ? "expected" : "not expected");
      end
      was_srst = srst;
      if (srst) begin
        checks++;
        if (eq_che_ready) fail("input ready during soft reset");
        if (eq_out_idle && exp_q.size() != 0) fail("idle while a beat or a closing beat is due");
      end
    end
    if (cycle - last_progress > WATCHDOG) begin
      $display("ERROR: watchdog, no progress for %0d cycles (%0d beats due)", WATCHDOG,
               exp_q.size());
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  // Reciprocal unit against 2^30 / m on every cycle, whatever the item
  logic [39:0] recip_args[$];
  int recip_checked;
  real recip_worst;

  function automatic int leading_one(logic [39:0] value);
    /* verilator no_inline_task */
    int position;
    position = -1;
    for (int i = 0; i < 40; i++) if (value[i]) position = i;
    return position;
  endfunction

  function automatic longint mantissa16(logic [39:0] value, int lead);
    /* verilator no_inline_task */
    logic [63:0] wide;
    wide = {24'd0, value} << (63 - lead);
    return longint'(wide[63:48]);
  endfunction

  always @(posedge clk) begin
    logic [39:0] arg;
    int lead;
    longint mant;
    real ideal, err;
    recip_args.push_back(u_dut.eq_recip_arg);
    if (recip_args.size() > RECIP_MANT_LAT) begin
      arg = recip_args[recip_args.size()-1-RECIP_MANT_LAT];
      if (arg != 0) begin
        lead = leading_one(arg);
        mant = mantissa16(arg, lead);
        if (u_dut.eq_recip_mant !== 15'(mant >> 1))
          fail($sformatf(
               "reciprocal mantissa %0d of %0d, expected %0d", u_dut.eq_recip_mant, arg, mant >> 1
               ));
      end
    end
    if (recip_args.size() > RECIP_LAT) begin
      arg = recip_args.pop_front();
      recip_checked++;
      checks++;
      if (arg == 0) begin
        if (u_dut.eq_recip_zero !== 1'b1 || u_dut.eq_recip_value !== 16'd32767)
          fail($sformatf(
               "reciprocal of zero: zero flag %0b value %0d",
               u_dut.eq_recip_zero,
               u_dut.eq_recip_value
               ));
      end else begin
        lead  = leading_one(arg);
        mant  = mantissa16(arg, lead);
        ideal = 1073741824.0 / real'(mant);
        if (ideal > 32767.0) ideal = 32767.0;
        err = absr(real'(u_dut.eq_recip_value) - ideal) / ideal;
        if (err > recip_worst) recip_worst = err;
        if (u_dut.eq_recip_zero !== 1'b0 || u_dut.eq_recip_lead !== 6'(lead) || err > RECIP_REL_TOL)
          fail($sformatf(
               "reciprocal of %0d: lead %0d value %0d, expected lead %0d value %.2f",
               arg,
               u_dut.eq_recip_lead,
               u_dut.eq_recip_value,
               lead,
               ideal
               ));
      end
    end
  end

  task automatic wait_drained();
    int guard;
    guard = 0;
    while ((exp_q.size() != 0 || done_q.size() != 0 || m_data_tvalid) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (exp_q.size() != 0 || done_q.size() != 0)
      fail($sformatf("%0d beats and %0d reports never came", exp_q.size(), done_q.size()));
  endtask

  task automatic hard_reset();
    rst_n = 1'b0;
    srst = 1'b0;
    che_eq_valid = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Soft reset held until the output is idle, as control does
  task automatic soft_reset(int stall_cycles, bit short_pulse);
    int guard;
    resets_seen = 1'b1;
    @(negedge clk);
    srst = 1'b1;
    in_reset = 1'b1;
    @(negedge clk);
    if (short_pulse) begin
      srst = 1'b0;
      repeat (stall_cycles) @(negedge clk);
      ready_mode = 0;
    end else begin
      repeat (stall_cycles) @(negedge clk);
      ready_mode = 0;
      guard = 0;
      while (!eq_out_idle && guard < 10000) begin
        @(negedge clk);
        guard++;
      end
      if (!eq_out_idle) fail("output never became idle in soft reset");
      srst = 1'b0;
    end
    while (exp_q.size() != 0) @(posedge clk);
    @(negedge clk);
    in_reset = 1'b0;
    if (!eq_out_idle) fail("output not idle after soft reset");
    checks++;
  endtask

  task automatic run_random(int mode);
    for (int j = 0; j < num_jobs; j++) begin
      random_job(mode, 2);
      if (j % 50 == 49)
        $display("cycle %0d: %0d jobs sent, %0d beats checked", cycle, j + 1, beats_seen);
    end
    wait_drained();
  endtask

  task automatic run_exponents();
    item_t it;
    bit taken;
    int hexps[5] = '{-32, -9, 0, 7, 31};
    int count;
    count = 0;
    for (int e0 = 0; e0 < 16; e0++) begin
      for (int e1 = 0; e1 < 16; e1++) begin
        for (int k = 0; k < 5; k++) begin
          it = gen_re(1, (k % 2) == 1);
          it.yexp[0] = e0;
          it.yexp[1] = e1;
          it.hexp = hexps[k];
          it.nexp = $urandom_range(0, 63) - 32;
          it.ctx = 0;
          it.tag = e0 * 16 + e1;
          it.mu = 0;
          it.nrb = RFL_RB_MAX;
          it.sym = 5;
          it.dsym = 2;
          it.sc = 100 + k;
          it.last = (k == 4);
          it.job_end = it.last;
          it.job_beats = 7;
          if (k < 4) it.job_beats = 0;
          present(it, taken);
          count++;
        end
      end
    end
    $display("exponents: %0d items over all y exponent pairs", count);
    wait_drained();
  endtask

  // Full input stream with TREADY high, one or two layers
  task automatic run_throughput(bit layers);
    item_t it;
    bit taken;
    int n;
    real per_re;
    int latency;
    gap_percent = 0;
    ready_mode = 1;
    n = 2000;
    accept_count = 0;
    fork
      begin
        wait (accept_count != 0);
        wait (m_data_tvalid);
        latency = cycle - accept_first;
      end
    join_none
    for (int k = 0; k < n; k++) begin
      it = gen_re(1, layers);
      it.ctx = 1;
      it.tag = 8'h5a;
      it.mu = 0;
      it.nrb = RFL_RB_MAX;
      it.sym = 4 + k / 1000;
      it.dsym = 3;
      it.sc = k % 1000;
      it.last = (k == n - 1);
      it.job_end = it.last;
      it.job_beats = (k + 1) * (layers ? 2 : 1);
      present(it, taken);
    end
    wait_drained();
    per_re = real'(accept_last - accept_first) / real'(accept_count - 1);
    $display(
        "THROUGHPUT cycles_per_re=%.2f over %0d REs with %0d layer(s), TREADY high (target %.0f or fewer)",
        per_re, accept_count, layers + 1, PERIOD_TARGET);
    $display("LATENCY accept to beat presented: %0d cycles", latency);
    checks++;
    if (per_re > PERIOD_TARGET)
      fail($sformatf("%.2f cycles per RE exceeds %.0f", per_re, PERIOD_TARGET));
  endtask

  // Soft resets at random points, often with TREADY low in mid-packet
  task automatic run_srst();
    for (int k = 0; k < num_jobs; k++) begin
      fork
        begin
          run_job($urandom_range(5, 60), -1, 1'b0, 0, 2);
        end
        begin
          repeat ($urandom_range(20, 400)) @(negedge clk);
          if ($urandom_range(0, 1) == 0) ready_mode = 2;
          repeat ($urandom_range(0, 30)) @(negedge clk);
        end
      join_any
      disable fork;
      che_eq_valid = 1'b0;
      soft_reset($urandom_range(0, 20), (k % 7) == 6);
      if (k % 10 == 9)
        $display("cycle %0d: %0d soft resets, %0d closing beats", cycle, k + 1, closing_seen);
    end
    // A job presented in the first cycle after the last soft reset
    run_job(30, -1, 1'b0, 0, 2);
    wait_drained();
  endtask

  // Soft reset with TREADY low in mid-packet, step by step, two layers
  task automatic run_srst_directed();
    int taken_before;
    int closes_before;
    int reports_before;
    int accepted_before;
    resets_seen = 1'b1;
    ready_mode  = 0;
    gap_percent = 0;
    fork
      run_job(40, -1, 1'b0, 1, 1);
    join_none
    while (beats_seen < 10) @(negedge clk);
    ready_mode = 2;
    repeat (40) @(negedge clk);
    if (!m_data_tvalid) fail("no beat presented with TREADY low");
    taken_before  = beats_seen;
    closes_before = closing_seen;
    @(negedge clk);
    srst = 1'b1;
    in_reset = 1'b1;
    repeat (15) @(negedge clk);
    if (!m_data_tvalid) fail("presented beat dropped in soft reset");
    if (eq_out_idle) fail("idle with a beat presented");
    ready_mode = 1;
    while (!eq_out_idle) @(negedge clk);
    checks += 3;
    if (beats_seen - taken_before != 2)
      fail($sformatf(
           "%0d beats in soft reset, expected the presented one and one closing beat",
           beats_seen - taken_before
           ));
    if (closing_seen - closes_before != 1) fail("no closing beat");
    repeat (20) @(negedge clk);
    if (m_data_tvalid) fail("beat after the closing beat");
    disable fork;
    che_eq_valid = 1'b0;
    srst = 1'b0;
    in_reset = 1'b0;
    $display("srst: presented beat and one closing beat sent, output idle");
    // New two-layer job in the first cycle after the soft reset: its first
    // item is taken in that cycle
    accepted_before = items_sent;
    fork
      run_job(12, -1, 1'b0, 1, 1);
    join_none
    @(posedge clk);
    #1;
    checks++;
    if (items_sent != accepted_before + 1)
      fail("item in the first cycle after the soft reset not taken");
    wait fork;
    wait_drained();

    // Soft reset while the job's TLAST beat waits: it completes, with no
    // closing beat and no job report
    ready_mode = 4;
    m_data_tready = 1'b0;
    fork
      run_job(6, -1, 1'b0, 1, 1);
    join_none
    while (!(m_data_tvalid && m_data_tlast)) begin
      @(negedge clk);
      if (m_data_tvalid && !m_data_tlast) begin
        m_data_tready = 1'b1;
        @(negedge clk);
        m_data_tready = 1'b0;
      end
    end
    taken_before = beats_seen;
    closes_before = closing_seen;
    reports_before = jobs_done;
    srst = 1'b1;
    in_reset = 1'b1;
    repeat (5) @(negedge clk);
    ready_mode = 1;
    while (!eq_out_idle) @(negedge clk);
    repeat (10) @(negedge clk);
    checks += 3;
    if (beats_seen - taken_before != 1) fail("TLAST beat in soft reset not sent alone");
    if (closing_seen != closes_before) fail("closing beat after a complete packet");
    if (jobs_done != reports_before) fail("job report for a job cut by the soft reset");
    disable fork;
    che_eq_valid = 1'b0;
    srst = 1'b0;
    in_reset = 1'b0;
    $display("srst: TLAST beat sent without closing beat or report");

    // Soft reset while the first beat of a new job waits: the closing beat
    // carries the new job's tag, not the one of the packet before
    ready_mode = 1;
    run_job(3, -1, 1'b0, 1, 1);
    wait_drained();
    ready_mode = 4;
    m_data_tready = 1'b0;
    fork
      run_job(8, -1, 1'b0, 1, 1);
    join_none
    while (!m_data_tvalid) @(negedge clk);
    closes_before = closing_seen;
    srst = 1'b1;
    in_reset = 1'b1;
    repeat (3) @(negedge clk);
    ready_mode = 1;
    while (!eq_out_idle) @(negedge clk);
    checks++;
    if (closing_seen - closes_before != 1) fail("no closing beat after the first beat of a job");
    disable fork;
    che_eq_valid = 1'b0;
    srst = 1'b0;
    in_reset = 1'b0;
    $display("srst: closing beat after the first beat of a new job");

    // Soft reset with nothing open: no beat at all
    taken_before = beats_seen;
    @(negedge clk);
    srst = 1'b1;
    in_reset = 1'b1;
    repeat (10) @(negedge clk);
    checks += 2;
    if (!eq_out_idle) fail("not idle in a soft reset with no packet open");
    if (beats_seen != taken_before) fail("beat in a soft reset with no packet open");
    srst = 1'b0;
    in_reset = 1'b0;
    run_job(5, -1, 1'b0, 1, 1);
    wait_drained();
  endtask

  // Soft reset before any traffic after the hardware reset, TREADY high
  task automatic run_srst_first();
    int taken_before;
    resets_seen = 1'b1;
    ready_mode = 1;
    taken_before = beats_seen;
    srst = 1'b1;
    in_reset = 1'b1;
    for (int k = 0; k < 20; k++) begin
      @(negedge clk);
      checks++;
      if (m_data_tvalid !== 1'b0)
        fail($sformatf("TVALID high in cycle %0d of a soft reset with nothing sent", k));
    end
    checks += 2;
    if (!eq_out_idle) fail("not idle in a soft reset with nothing sent");
    if (beats_seen != taken_before) fail("beat in a soft reset with nothing sent");
    srst = 1'b0;
    in_reset = 1'b0;
    repeat (10) @(negedge clk);
    checks++;
    if (m_data_tvalid !== 1'b0) fail("TVALID high after a soft reset with nothing sent");
    $display("srst_first: no beat in or after the soft reset");

    // One job received in full
    run_job(30, -1, 1'b0, 0, 2);
    wait_drained();
  endtask

  // Hardware reset in mid-traffic, and an item in the first cycle after it
  task automatic run_hwreset();
    int accepted_before;
    int saved_gap;
    resets_seen = 1'b1;
    for (int k = 0; k < num_jobs; k++) begin
      fork
        run_job($urandom_range(5, 60), -1, 1'b0, 0, 2);
        repeat ($urandom_range(20, 400)) @(negedge clk);
      join_any
      disable fork;
      rst_n = 1'b0;
      che_eq_valid = 1'b0;
      @(negedge clk);
      checks++;
      if (m_data_tvalid !== 1'b0) fail("TVALID high in hardware reset");
      repeat ($urandom_range(1, 4)) @(negedge clk);
      rst_n = 1'b1;
      accepted_before = items_sent;
      saved_gap = gap_percent;
      gap_percent = 0;
      fork
        run_job($urandom_range(1, 20), -1, 1'b0, 0, 2);
      join_none
      // The ready comes from registers only, so it rises one cycle after the
      // hardware reset ends
      @(posedge clk);
      #1;
      checks++;
      if (items_sent != accepted_before)
        fail("item taken in the first cycle after the hardware reset");
      @(posedge clk);
      #1;
      checks++;
      if (items_sent != accepted_before + 1)
        fail("item presented in the first cycle after the hardware reset not taken a cycle later");
      gap_percent = saved_gap;
      wait fork;
      wait_drained();
    end
  endtask

  task automatic finish_test();
    repeat (10) @(posedge clk);
    if (exp_q.size() != 0) fail($sformatf("%0d beats never came", exp_q.size()));
    if (done_q.size() != 0) fail($sformatf("%0d job reports never came", done_q.size()));
    $display("equalizer: %0d items in, %0d beats out (%0d closing), %0d job reports", items_sent,
             beats_seen, closing_seen, jobs_done);
    $display(
        "equalizer: %0d beats held to the bounds (%0d of two layers), %0d rotated items, %0d x and %0d SINR saturated, %0d with unequal y exponents",
        tolerance_beats, irc_beats, rotated_beats, saturated_x, saturated_sinr, exp_pairs_diff);
    $display(
        "equalizer: worst error over the datapath bound, one layer x %.3f SINR %.3f, two layers x %.3f SINR %.3f",
        worst_x, worst_sinr, worst_irc_x, worst_irc_sinr);
    $display("equalizer: worst error over the bound of the specification, x %.4f SINR %.4f",
             worst_spec_x, worst_spec_sinr);
    $display("equalizer: %0d reciprocals checked, worst relative error %.2e", recip_checked,
             recip_worst);
    $display("equalizer: %0d items whose two window timings lie across the 16-bit wrap",
             wrapped_items);
    if (trk_mode == 4) begin
      checks++;
      if (wrapped_items < 100)
        fail($sformatf("only %0d items with window timings across the wrap", wrapped_items));
    end
    if (!resets_seen) begin
      checks++;
      $display("equalizer: %0d record reads, %0d expected", reads_seen, reads_expected);
      if (reads_seen != reads_expected)
        fail($sformatf("%0d record reads, expected %0d", reads_seen, reads_expected));
    end
    $display("equalizer: %0d checks, %0d errors", checks, errors);
    if (tolerance_beats == 0 && test_name != "srst_directed")
      fail("no beat was checked against the model");
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED %s seed %0d", test_name, seed);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("JOBS=%d", num_jobs)) num_jobs = 200;
    if (!$value$plusargs("READY=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("GAP=%d", gap_percent)) gap_percent = 20;
    if (!$value$plusargs("REAL=%d", mix_real)) mix_real = 60;
    if (!$value$plusargs("WILD=%d", mix_wild)) mix_wild = 25;
    if (!$value$plusargs("READYMODE=%d", ready_mode)) ready_mode = 0;
    if (!$value$plusargs("LAYERS=%d", layer_percent)) layer_percent = 50;
    if (!$value$plusargs("TRK=%d", trk_mode)) trk_mode = 0;
    if (!$value$plusargs("ILL=%d", ill_percent)) ill_percent = 30;
    if (!$value$plusargs("INR=%d", inr_max)) inr_max = 0;
    ready_hold = 0;
    seed_process(0);
    $display(
        "equalizer: test %s seed %0d, ready %0d%%, input gaps %0d%%, two layers %0d%%, records mode %0d",
        test_name, seed, ready_percent, gap_percent, layer_percent, trk_mode);
    errors = 0;
    checks = 0;
    cycle = 0;
    last_progress = 0;
    in_reset = 1'b0;
    accept_count = 0;
    recip_checked = 0;
    recip_worst = 0.0;
    reads_seen = 0;
    reads_expected = 0;
    wrapped_items = 0;
    resets_seen = 1'b0;
    key_valid = 1'b0;
    for (int c = 0; c < RFL_NCTX; c++) set_records(c, 0);
    ctl_ctx_desc = {($bits(ctl_ctx_desc) + 31) / 32{$urandom()}};
    che_eq_kind  = 1'b0;
    che_eq_abort = 1'b0;
    che_eq_last  = 1'b0;
    hard_reset();
    case (test_name)
      "random": run_random(0);
      "realistic": run_random(1);
      "exponents": run_exponents();
      "throughput": run_throughput(1'b0);
      "throughput2": run_throughput(1'b1);
      "srst": run_srst();
      "srst_directed": run_srst_directed();
      "hwreset": run_hwreset();
      "srst_first": run_srst_first();
      default: $fatal(1, "TEST FAILED: unknown test %s", test_name);
    endcase
    finish_test();
  end

endmodule
