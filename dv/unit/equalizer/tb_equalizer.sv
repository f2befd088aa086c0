// Equalizer unit testbench

module tb_equalizer;

  `include "rfl_defs.vh"

  localparam int WATCHDOG = 5000;
  localparam real X_SCALE = 4096.0;
  localparam real SINR_SCALE = 16.0;
  // Error bounds against the real-valued model, in output LSBs: half an LSB
  // of final rounding with margin, a part relative to the value for the
  // mantissa truncations and the reciprocal (1.04e-4 together for x and for
  // the SINR), and for x one LSB of the matched filter when the y exponents
  // differ
  localparam real X_ABS_TOL = 0.75;
  localparam real X_REL_TOL = 1.5e-4;
  localparam real SINR_ABS_TOL = 0.75;
  localparam real SINR_REL_TOL = 1.5e-4;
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
    int sym;
    int sc;
    int y0i, y0q, y1i, y1q;
    int yexp0, yexp1;
    int h0i, h0q, h1i, h1q;
    int hexp;
    int nvar;
    int nexp;
    int job_beats;
    bit job_end;
  } item_t;

  typedef struct {
    bit abort;
    bit last;
    int tag;
    int sym;
    int sc;
    real x_re;
    real x_im;
    real x_extra;
    real sinr;
    bit exact_zero;
    bit sinr_inf;
    string inputs;
  } beat_t;

  typedef struct {
    int ctx;
    bit aborted;
    int beats;
  } done_t;

  logic                        clk;
  logic                        rst_n;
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
  logic [      RFL_CPLX_W-1:0] che_eq_y0;
  logic [      RFL_CPLX_W-1:0] che_eq_y1;
  logic [       RFL_EXP_W-1:0] che_eq_yexp0;
  logic [       RFL_EXP_W-1:0] che_eq_yexp1;
  logic [    2*RFL_HVAL_W-1:0] che_eq_h0;
  logic [    2*RFL_HVAL_W-1:0] che_eq_h1;
  logic [      RFL_HEXP_W-1:0] che_eq_hexp;
  logic [      RFL_NVAR_W-1:0] che_eq_nvar;
  logic [      RFL_NEXP_W-1:0] che_eq_nexp;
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
      .che_eq_y0     (che_eq_y0),
      .che_eq_y1     (che_eq_y1),
      .che_eq_yexp0  (che_eq_yexp0),
      .che_eq_yexp1  (che_eq_yexp1),
      .che_eq_h0     (che_eq_h0),
      .che_eq_h1     (che_eq_h1),
      .che_eq_hexp   (che_eq_hexp),
      .che_eq_nvar   (che_eq_nvar),
      .che_eq_nexp   (che_eq_nexp),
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
  int    exp_pairs_diff;
  real   worst_x;
  real   worst_sinr;
  real   worst_x_rel;
  real   worst_sinr_rel;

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
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * urand());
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

  // Real-valued MRC on the integer inputs
  function automatic beat_t model(item_t it);
    /* verilator no_inline_task */
    beat_t b;
    real h0r, h0i, h1r, h1i, y0r, y0i, y1r, y1i, gain, num_re, num_im, sigma2, ye;
    b.abort = (it.kind == RFL_RE_KIND_END[0]) && it.abort;
    b.last = (it.kind == RFL_RE_KIND_END[0]) ? 1'b1 : it.last;
    b.tag = it.tag;
    b.sym = it.sym;
    b.sc = it.sc;
    b.x_re = 0.0;
    b.x_im = 0.0;
    b.x_extra = 0.0;
    b.sinr = 0.0;
    b.exact_zero = 1'b0;
    b.sinr_inf = 1'b0;
    b.inputs = $sformatf(
        "y0 (%0d, %0d) 2^%0d y1 (%0d, %0d) 2^%0d h0 (%0d, %0d) h1 (%0d, %0d) 2^%0d noise %0d 2^%0d",
        it.y0i,
        it.y0q,
        it.yexp0,
        it.y1i,
        it.y1q,
        it.yexp1,
        it.h0i,
        it.h0q,
        it.h1i,
        it.h1q,
        it.hexp,
        it.nvar,
        it.nexp
    );
    if (it.kind == RFL_RE_KIND_END[0]) return b;
    h0r  = it.h0i * pow2(it.hexp);
    h0i  = it.h0q * pow2(it.hexp);
    h1r  = it.h1i * pow2(it.hexp);
    h1i  = it.h1q * pow2(it.hexp);
    y0r  = it.y0i * pow2(it.yexp0);
    y0i  = it.y0q * pow2(it.yexp0);
    y1r  = it.y1i * pow2(it.yexp1);
    y1i  = it.y1q * pow2(it.yexp1);
    gain = h0r * h0r + h0i * h0i + h1r * h1r + h1i * h1i;
    if (gain == 0.0) begin
      b.exact_zero = 1'b1;
      return b;
    end
    num_re = h0r * y0r + h0i * y0i + h1r * y1r + h1i * y1i;
    num_im = h0r * y0i - h0i * y0r + h1r * y1i - h1i * y1r;
    b.x_re = num_re / gain * X_SCALE;
    b.x_im = num_im / gain * X_SCALE;
    // One LSB of the matched filter at the larger y exponent
    if (it.yexp0 != it.yexp1) begin
      ye = pow2((it.yexp0 > it.yexp1) ? it.yexp0 : it.yexp1);
      b.x_extra = ye * pow2(it.hexp) / gain * X_SCALE;
    end
    if (it.nvar == 0) begin
      b.sinr_inf = 1'b1;
    end else begin
      sigma2 = it.nvar * pow2(it.nexp);
      b.sinr = gain / sigma2 * SINR_SCALE;
    end
    return b;
  endfunction

  // Item generators
  function automatic int qam_level(int order);
    /* verilator no_inline_task */
    return 2 * $urandom_range(0, order - 1) - (order - 1);
  endfunction

  function automatic item_t gen_realistic();
    /* verilator no_inline_task */
    item_t it;
    int scale, fade, order, e0, e1;
    real h[4], snr, gain, sigma2, norm, sym_re, sym_im, yr, yi, peak, yv[4];
    it.hexp = $urandom_range(0, 30) - 20;
    scale = 1 << $urandom_range(8, 15);
    fade = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 8) : 0;
    for (int k = 0; k < 4; k++) begin
      h[k] = gauss() * scale * 0.45;
      if (k >= 2) h[k] = h[k] / pow2(fade);
    end
    it.h0i = clip(iround(h[0]), -32768, 32767);
    it.h0q = clip(iround(h[1]), -32768, 32767);
    it.h1i = clip(iround(h[2]), -32768, 32767);
    it.h1q = clip(iround(h[3]), -32768, 32767);
    order = 2 << $urandom_range(0, 3);
    norm = $sqrt(2.0 * (order * order - 1) / 3.0);
    sym_re = qam_level(order) / norm;
    sym_im = qam_level(order) / norm;
    gain = (1.0 * it.h0i * it.h0i + 1.0 * it.h0q * it.h0q + 1.0 * it.h1i * it.h1i +
            1.0 * it.h1q * it.h1q) * pow2(2 * it.hexp);
    snr = 40.0 * urand() - 5.0;
    sigma2 = (gain / 2.0) / $pow(10.0, snr / 10.0);
    if (sigma2 <= 0.0) sigma2 = pow2(-40);
    // y per antenna, each on its own exponent
    for (int a = 0; a < 2; a++) begin
      real hr, hi;
      hr = ((a == 0) ? it.h0i : it.h1i) * pow2(it.hexp);
      hi = ((a == 0) ? it.h0q : it.h1q) * pow2(it.hexp);
      yr = hr * sym_re - hi * sym_im + gauss() * $sqrt(sigma2 / 2.0);
      yi = hr * sym_im + hi * sym_re + gauss() * $sqrt(sigma2 / 2.0);
      yv[2*a] = yr;
      yv[2*a+1] = yi;
    end
    e0   = 0;
    peak = (absr(yv[0]) > absr(yv[1])) ? absr(yv[0]) : absr(yv[1]);
    while (e0 < 15 && peak / pow2(e0) > 2047.0) e0++;
    e1   = 0;
    peak = (absr(yv[2]) > absr(yv[3])) ? absr(yv[2]) : absr(yv[3]);
    while (e1 < 15 && peak / pow2(e1) > 2047.0) e1++;
    if ($urandom_range(0, 3) == 0) e1 = clip(e1 + $urandom_range(0, 4), 0, 15);
    it.yexp0 = e0;
    it.yexp1 = e1;
    it.y0i   = clip(iround(yv[0] / pow2(e0)), -2048, 2047);
    it.y0q   = clip(iround(yv[1] / pow2(e0)), -2048, 2047);
    it.y1i   = clip(iround(yv[2] / pow2(e1)), -2048, 2047);
    it.y1q   = clip(iround(yv[3] / pow2(e1)), -2048, 2047);
    // Noise variance as nvar 2^nexp with a 16-bit mantissa
    it.nexp  = clip(int'($floor($ln(sigma2) / $ln(2.0))) - 15, -32, 31);
    it.nvar  = clip(iround(sigma2 / pow2(it.nexp)), 0, 65535);
    return it;
  endfunction

  function automatic item_t gen_wild();
    /* verilator no_inline_task */
    item_t it;
    it.y0i = $urandom_range(0, 4095) - 2048;
    it.y0q = $urandom_range(0, 4095) - 2048;
    it.y1i = $urandom_range(0, 4095) - 2048;
    it.y1q = $urandom_range(0, 4095) - 2048;
    it.yexp0 = $urandom_range(0, 15);
    it.yexp1 = $urandom_range(0, 15);
    it.h0i = (int'($urandom_range(0, 65535)) - 32768) >>> $urandom_range(0, 15);
    it.h0q = (int'($urandom_range(0, 65535)) - 32768) >>> $urandom_range(0, 15);
    it.h1i = (int'($urandom_range(0, 65535)) - 32768) >>> $urandom_range(0, 15);
    it.h1q = (int'($urandom_range(0, 65535)) - 32768) >>> $urandom_range(0, 15);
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
      0: begin
        it.h0i = 0;
        it.h0q = 0;
        it.h1i = 0;
        it.h1q = 0;
      end
      1: begin
        it.h0i = 0;
        it.h0q = 0;
      end
      2: it.nvar = 0;
      3: begin
        it.y0i = 0;
        it.y0q = 0;
        it.y1i = 0;
        it.y1q = 0;
      end
      4: begin
        it.h0i = -32768;
        it.h0q = -32768;
        it.h1i = -32768;
        it.h1q = -32768;
        it.y0i = -2048;
        it.y0q = 2047;
      end
      5: begin
        // Small channel, large y: x saturates
        it.h0i = $urandom_range(1, 3);
        it.h0q = 0;
        it.h1i = 0;
        it.h1q = 0;
        it.y0i = ($urandom_range(0, 1) == 0) ? 2047 : -2048;
        it.y0q = ($urandom_range(0, 1) == 0) ? 2047 : -2048;
      end
      6: begin
        // Very high SINR saturates
        it.nvar = 1;
        it.nexp = -32;
      end
      7: begin
        it.yexp0 = 0;
        it.yexp1 = 15;
      end
      8: begin
        it.yexp0 = 15;
        it.yexp1 = 0;
      end
      9: begin
        it.hexp = ($urandom_range(0, 1) == 0) ? -32 : 31;
      end
      default: begin
        // Tiny integers, scaled so that x lands between 4 and 8: the matched
        // filter then needs no mantissa shift
        real gain, peak, quad;
        it.h0i = $urandom_range(0, 6) - 3;
        it.h0q = $urandom_range(0, 6) - 3;
        it.h1i = $urandom_range(0, 6) - 3;
        it.h1q = $urandom_range(0, 6) - 3;
        it.y0i = $urandom_range(0, 6) - 3;
        it.y0q = $urandom_range(0, 6) - 3;
        it.y1i = $urandom_range(0, 6) - 3;
        it.y1q = $urandom_range(0, 6) - 3;
        it.yexp0 = $urandom_range(0, 2);
        it.yexp1 = it.yexp0;
        gain = it.h0i * it.h0i + it.h0q * it.h0q + it.h1i * it.h1i + it.h1q * it.h1q;
        peak = absr(it.h0i * it.y0i + it.h0q * it.y0q + it.h1i * it.y1i + it.h1q * it.y1q);
        quad = absr(it.h0i * it.y0q - it.h0q * it.y0i + it.h1i * it.y1q - it.h1q * it.y1i);
        if (quad > peak) peak = quad;
        it.hexp = 0;
        if (gain > 0.0 && peak > 0.0) begin
          peak = peak * pow2(it.yexp0) / gain;
          while (peak < 4.0 && it.hexp > -32) begin
            peak = peak * 2.0;
            it.hexp--;
          end
        end
      end
    endcase
    return it;
  endfunction

  function automatic item_t gen_re(int mode);
    int pick;
    item_t it;
    pick = $urandom_range(0, 99);
    if (mode == 1 || pick < mix_real) it = gen_realistic();
    else if (pick < mix_real + mix_wild) it = gen_wild();
    else it = gen_edge();
    it.kind = RFL_RE_KIND_RE[0];
    it.abort = ($urandom_range(0, 9) == 0);
    it.sym = $urandom_range(0, 13);
    it.sc = $urandom_range(0, RFL_SC_MAX - 1);
    return it;
  endfunction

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
    ctl_ctx_desc[it.ctx*RFL_D_W+:RFL_D_W] = desc;
    cur_item = it;
    che_eq_valid = 1'b1;
    che_eq_kind = it.kind;
    che_eq_abort = it.abort;
    che_eq_last = it.last;
    che_eq_ctx = it.ctx[RFL_CTX_W-1:0];
    che_eq_sym = it.sym[RFL_SYM_W-1:0];
    che_eq_sc = it.sc[RFL_SC_W-1:0];
    che_eq_y0 = {it.y0q[11:0], it.y0i[11:0]};
    che_eq_y1 = {it.y1q[11:0], it.y1i[11:0]};
    che_eq_yexp0 = it.yexp0[RFL_EXP_W-1:0];
    che_eq_yexp1 = it.yexp1[RFL_EXP_W-1:0];
    che_eq_h0 = {it.h0q[15:0], it.h0i[15:0]};
    che_eq_h1 = {it.h1q[15:0], it.h1i[15:0]};
    che_eq_hexp = it.hexp[RFL_HEXP_W-1:0];
    che_eq_nvar = it.nvar[RFL_NVAR_W-1:0];
    che_eq_nexp = it.nexp[RFL_NEXP_W-1:0];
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
    che_eq_kind = 1'($urandom());
    che_eq_last = 1'($urandom());
  endtask

  // One job: REs, then the last flag, an abort marker or an empty marker
  task automatic run_job(int count, int abort_after, bit empty_abort, int mode);
    item_t it;
    bit taken;
    int ctx, tag;
    ctx = $urandom_range(0, RFL_NCTX - 1);
    tag = $urandom_range(0, 255);
    for (int n = 0; n < count; n++) begin
      if (abort_after >= 0 && n == abort_after) break;
      it = gen_re(mode);
      it.ctx = ctx;
      it.tag = tag;
      it.last = (n == count - 1) && (abort_after < 0);
      it.job_end = it.last;
      it.job_beats = n + 1;
      present(it, taken);
      if (!taken) return;
    end
    if (count == 0 || abort_after >= 0) begin
      it = gen_re(mode);
      it.kind = RFL_RE_KIND_END[0];
      it.abort = (abort_after >= 0) || empty_abort;
      it.last = 1'($urandom());
      it.ctx = ctx;
      it.tag = tag;
      it.job_end = 1'b1;
      it.job_beats = it.abort ? ((abort_after >= 0 ? abort_after : 0) + 1) : 0;
      present(it, taken);
    end
  endtask

  task automatic random_job(int mode);
    int count, abort_after;
    bit empty_abort;
    count = ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(1, 40);
    abort_after = ($urandom_range(0, 5) == 0) ? $urandom_range(0, count) : -1;
    if (abort_after == count) abort_after = -1;
    empty_abort = (count == 0) && ($urandom_range(0, 1) == 0);
    run_job(count, abort_after, empty_abort, mode);
  endtask

  // Output ready: random per cycle, high, stalls between bursts, or driven
  // by the test
  int ready_mode;
  int ready_hold;
  always @(negedge clk) begin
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

  // Compare one beat with the model
  function automatic void check_beat(beat_t e);
    logic signed [15:0] got_re, got_im;
    logic [15:0] got_sinr;
    real want_re, want_im, want_sinr, tol, err;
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
    if (m_data_tdata[RFL_BEAT_LAYER_LSB] !== 1'b0) fail("layer bit set");
    got_re   = m_data_tdata[RFL_BEAT_I_LSB+:16];
    got_im   = m_data_tdata[RFL_BEAT_Q_LSB+:16];
    got_sinr = m_data_tdata[RFL_BEAT_SINR_LSB+:16];
    if (e.exact_zero) begin
      if (got_re !== 0 || got_im !== 0 || got_sinr !== 0)
        fail($sformatf(
             "zero channel: x (%0d, %0d) SINR %0d, expected all zero", got_re, got_im, got_sinr));
      return;
    end
    // x, I and Q
    for (int part = 0; part < 2; part++) begin
      real value;
      int  got;
      value = part ? e.x_im : e.x_re;
      got = part ? int'(got_im) : int'(got_re);
      want_re = (value > 32767.0) ? 32767.0 : ((value < -32768.0) ? -32768.0 : value);
      tol = X_ABS_TOL + X_REL_TOL * minr(absr(value), 32768.0) + e.x_extra;
      err = absr(real'(got) - want_re);
      if (want_re != value) saturated_x++;
      if (err / tol > worst_x) worst_x = err / tol;
      if (absr(
              value
          ) > 1024.0 && absr(
              value
          ) < 32000.0 && e.x_extra == 0.0 && (err - 0.5) / absr(
              value
          ) > worst_x_rel)
        worst_x_rel = (err - 0.5) / absr(value);
      if (err > tol)
        fail($sformatf(
             "x %s %0d, model %.3f, bound %.3f, inputs %s",
             part ? "Q" : "I",
             got,
             value,
             tol,
             e.inputs
             ));
    end
    // Post-SINR
    if (e.sinr_inf) begin
      if (got_sinr !== 16'hffff) fail($sformatf("zero noise: SINR %0d, expected 65535", got_sinr));
      saturated_sinr++;
    end else begin
      want_sinr = (e.sinr > 65535.0) ? 65535.0 : e.sinr;
      if (want_sinr != e.sinr) saturated_sinr++;
      tol = SINR_ABS_TOL + SINR_REL_TOL * minr(e.sinr, 65536.0);
      err = absr(real'(got_sinr) - want_sinr);
      if (err / tol > worst_sinr) worst_sinr = err / tol;
      if (e.sinr > 1024.0 && e.sinr < 65000.0 && (err - 0.5) / e.sinr > worst_sinr_rel)
        worst_sinr_rel = (err - 0.5) / e.sinr;
      if (err > tol)
        fail($sformatf(
             "SINR %0d, model %.3f, bound %.3f, inputs %s", got_sinr, e.sinr, tol, e.inputs));
    end
    tolerance_beats++;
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
      tb_open  = 1'b0;
      was_srst = 1'b0;
      if (m_data_tvalid !== 1'b0) fail("TVALID high in hardware reset");
    end else begin
      // Input handshake: model the item
      if (che_eq_valid && eq_che_ready) begin
        items_sent++;
        last_progress = cycle;
        if (accept_count == 0) accept_first = cycle;
        accept_last = cycle;
        accept_count++;
        if (cur_item.yexp0 != cur_item.yexp1) exp_pairs_diff++;
        if (cur_item.kind == RFL_RE_KIND_RE[0] || cur_item.abort) exp_q.push_back(model(cur_item));
        if (cur_item.job_end) begin
          done_t d;
          d.ctx = cur_item.ctx;
          d.aborted = (cur_item.kind == RFL_RE_KIND_END[0]) && cur_item.abort;
          d.beats = cur_item.job_beats;
          done_q.push_back(d);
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

  function automatic int leading_one(logic [32:0] value);
    /* verilator no_inline_task */
    int position;
    position = -1;
    for (int i = 0; i < 33; i++) if (value[i]) position = i;
    return position;
  endfunction

  // Reciprocal unit against 2^30 / m on every cycle, whatever the item
  logic [32:0] recip_args[$];
  int recip_checked;
  real recip_worst;

  always @(posedge clk) begin
    logic [32:0] arg;
    int lead;
    longint mant;
    real ideal, err;
    recip_args.push_back(u_dut.eq_recip_arg);
    if (recip_args.size() > RECIP_MANT_LAT) begin
      arg = recip_args[recip_args.size()-1-RECIP_MANT_LAT];
      if (arg != 0) begin
        lead = leading_one(arg);
        mant = (longint'(arg) << (32 - lead)) >> 17;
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
        mant  = (longint'(arg) << (32 - lead)) >> 17;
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
      random_job(mode);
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
          it = gen_re(1);
          it.yexp0 = e0;
          it.yexp1 = e1;
          it.hexp = hexps[k];
          it.nexp = $urandom_range(0, 63) - 32;
          it.ctx = 0;
          it.tag = e0 * 16 + e1;
          it.last = (k == 4);
          it.job_end = it.last;
          it.job_beats = k + 1;
          present(it, taken);
          count++;
        end
      end
    end
    $display("exponents: %0d items over all y exponent pairs", count);
    wait_drained();
  endtask

  task automatic run_throughput();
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
      it = gen_re(1);
      it.ctx = 1;
      it.tag = 8'h5a;
      it.last = (k == n - 1);
      it.job_end = it.last;
      it.job_beats = k + 1;
      present(it, taken);
    end
    wait_drained();
    per_re = real'(accept_last - accept_first) / real'(accept_count - 1);
    $display("THROUGHPUT cycles_per_re=%.2f over %0d REs with TREADY high (target %.0f or fewer)",
             per_re, accept_count, PERIOD_TARGET);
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
          run_job($urandom_range(5, 60), -1, 1'b0, 0);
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
    run_job(30, -1, 1'b0, 0);
    wait_drained();
  endtask

  // Soft reset with TREADY low in mid-packet, step by step
  task automatic run_srst_directed();
    item_t it;
    int taken_before;
    int closes_before;
    int reports_before;
    ready_mode  = 0;
    gap_percent = 0;
    fork
      run_job(40, -1, 1'b0, 1);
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
    // New job in the first cycle after the soft reset
    run_job(12, -1, 1'b0, 1);
    wait_drained();

    // Soft reset while the job's TLAST beat waits: it completes, with no
    // closing beat and no job report
    ready_mode = 4;
    m_data_tready = 1'b0;
    fork
      run_job(6, -1, 1'b0, 1);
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
    run_job(3, -1, 1'b0, 1);
    wait_drained();
    ready_mode = 4;
    m_data_tready = 1'b0;
    fork
      run_job(8, -1, 1'b0, 1);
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
    run_job(5, -1, 1'b0, 1);
    wait_drained();
  endtask

  // Hardware reset in mid-traffic
  task automatic run_hwreset();
    for (int k = 0; k < num_jobs; k++) begin
      fork
        run_job($urandom_range(5, 60), -1, 1'b0, 0);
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
      run_job($urandom_range(1, 20), -1, 1'b0, 0);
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
        "equalizer: %0d beats held to the bounds, %0d x and %0d SINR saturated, %0d with unequal y exponents",
        tolerance_beats, saturated_x, saturated_sinr, exp_pairs_diff);
    $display(
        "equalizer: worst error over bound x %.3f SINR %.3f, worst error beyond rounding relative to the value x %.2e SINR %.2e",
        worst_x, worst_sinr, worst_x_rel, worst_sinr_rel);
    $display("equalizer: %0d reciprocals checked, worst relative error %.2e", recip_checked,
             recip_worst);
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
    ready_hold = 0;
    process::self().srandom(seed);
    $display("equalizer: test %s seed %0d, ready %0d%%, input gaps %0d%%", test_name, seed,
             ready_percent, gap_percent);
    errors = 0;
    checks = 0;
    cycle = 0;
    last_progress = 0;
    in_reset = 1'b0;
    accept_count = 0;
    recip_checked = 0;
    recip_worst = 0.0;
    ctl_ctx_desc = {($bits(ctl_ctx_desc) + 31) / 32{$urandom()}};
    che_eq_kind = 1'b0;
    che_eq_abort = 1'b0;
    che_eq_last = 1'b0;
    hard_reset();
    case (test_name)
      "random": run_random(0);
      "realistic": run_random(1);
      "exponents": run_exponents();
      "throughput": run_throughput();
      "srst": run_srst();
      "srst_directed": run_srst_directed();
      "hwreset": run_hwreset();
      default: $fatal(1, "TEST FAILED: unknown test %s", test_name);
    endcase
    finish_test();
  end

endmodule
