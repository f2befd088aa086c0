// PDCCH estimator unit testbench

module tb_pdcch;

  `include "rfl_defs.vh"
  `include "tb_seed.svh"

  localparam int NC = 1600;
  localparam int HOLD_LIMIT = 20000;
  localparam real PI = 3.14159265358979;

  // Clock and resets
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic srst = 1'b0;
  always #1 clk = !clk;

  // Control side
  logic [RFL_D_W-1:0] desc_ctx[RFL_NCTX];
  logic [RFL_NCTX-1:0] ctl_ctx_valid = '0;
  logic [RFL_NCTX-1:0] ctl_ctx_abort = '0;
  logic ctl_job_start = 1'b0;
  logic ctl_job_ctx = 1'b0;
  wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc = {desc_ctx[1], desc_ctx[0]};

  // Buffers side
  logic buf_pdc_valid = 1'b0;
  wire pdc_buf_ready;
  logic [RFL_BSLOT_W-1:0] buf_pdc_slot = '0;
  logic buf_pdc_ctx = 1'b0;
  logic [RFL_SYM_W-1:0] buf_pdc_sym = '0;
  logic buf_pdc_cs = 1'b0;
  logic [RFL_EXP_W-1:0] buf_pdc_exp0 = '0;
  logic [RFL_EXP_W-1:0] buf_pdc_exp1 = '0;
  logic buf_pdc_final = 1'b0;
  wire pdc_buf_done;
  wire pdc_rb_req;
  wire [RFL_BSLOT_W-1:0] pdc_rb_slot;
  wire [RFL_SC_W-1:0] pdc_rb_sc;
  logic buf_pdc_rb_gnt = 1'b0;
  logic buf_pdc_rb_rvalid = 1'b0;
  logic [RFL_CPLX_W-1:0] buf_pdc_rb_y0 = '0;
  logic [RFL_CPLX_W-1:0] buf_pdc_rb_y1 = '0;

  // Sequence generator side
  wire pdc_seq_req_valid;
  logic seq_req_ready = 1'b0;
  wire [RFL_SEQ_CINIT_W-1:0] pdc_seq_req_cinit;
  wire [RFL_SEQ_START_W-1:0] pdc_seq_req_start;
  wire [RFL_SEQ_WORDS_W-1:0] pdc_seq_req_words;
  logic seq_out_valid = 1'b0;
  wire pdc_seq_out_ready;
  logic [RFL_SEQ_WORD_W-1:0] seq_out_data = '0;
  logic seq_out_last = 1'b0;

  // Control-stream side
  wire che_cs_valid;
  logic cs_che_ready = 1'b0;
  wire [RFL_TUSER_KIND_W-1:0] che_cs_kind;
  wire [RFL_TAG_W-1:0] che_cs_tag;
  wire che_cs_ctx;
  wire [RFL_TUSER_EXP_W-1:0] che_cs_exp;
  wire [RFL_SYM_W-1:0] che_cs_sym;
  wire [RFL_SC_W-1:0] che_cs_sc;
  wire [RFL_CPLX_W-1:0] che_cs_y0;
  wire [RFL_CPLX_W-1:0] che_cs_y1;
  wire [RFL_CPLX_W-1:0] che_cs_h0;
  wire [RFL_CPLX_W-1:0] che_cs_h1;
  wire [RFL_CS_NVAR_W-1:0] che_cs_nvar;
  wire che_cs_last;
  wire che_cs_abort;
  wire che_cs_final;
  wire pdc_none;
  wire pdc_none_ctx;
  wire [RFL_NCTX*RFL_BEAT_CNT_W-1:0] pdc_cs_beats;

  rfl_chest_pdcch dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .ctl_ctx_desc     (ctl_ctx_desc),
      .ctl_ctx_valid    (ctl_ctx_valid),
      .ctl_ctx_abort    (ctl_ctx_abort),
      .ctl_job_start    (ctl_job_start),
      .ctl_job_ctx      (ctl_job_ctx),
      .buf_pdc_valid    (buf_pdc_valid),
      .pdc_buf_ready    (pdc_buf_ready),
      .buf_pdc_slot     (buf_pdc_slot),
      .buf_pdc_ctx      (buf_pdc_ctx),
      .buf_pdc_sym      (buf_pdc_sym),
      .buf_pdc_cs       (buf_pdc_cs),
      .buf_pdc_exp0     (buf_pdc_exp0),
      .buf_pdc_exp1     (buf_pdc_exp1),
      .buf_pdc_final    (buf_pdc_final),
      .pdc_buf_done     (pdc_buf_done),
      .pdc_rb_req       (pdc_rb_req),
      .pdc_rb_slot      (pdc_rb_slot),
      .pdc_rb_sc        (pdc_rb_sc),
      .buf_pdc_rb_gnt   (buf_pdc_rb_gnt),
      .buf_pdc_rb_rvalid(buf_pdc_rb_rvalid),
      .buf_pdc_rb_y0    (buf_pdc_rb_y0),
      .buf_pdc_rb_y1    (buf_pdc_rb_y1),
      .pdc_seq_req_valid(pdc_seq_req_valid),
      .seq_req_ready    (seq_req_ready),
      .pdc_seq_req_cinit(pdc_seq_req_cinit),
      .pdc_seq_req_start(pdc_seq_req_start),
      .pdc_seq_req_words(pdc_seq_req_words),
      .seq_out_valid    (seq_out_valid),
      .pdc_seq_out_ready(pdc_seq_out_ready),
      .seq_out_data     (seq_out_data),
      .seq_out_last     (seq_out_last),
      .che_cs_valid     (che_cs_valid),
      .cs_che_ready     (cs_che_ready),
      .che_cs_kind      (che_cs_kind),
      .che_cs_tag       (che_cs_tag),
      .che_cs_ctx       (che_cs_ctx),
      .che_cs_exp       (che_cs_exp),
      .che_cs_sym       (che_cs_sym),
      .che_cs_sc        (che_cs_sc),
      .che_cs_y0        (che_cs_y0),
      .che_cs_y1        (che_cs_y1),
      .che_cs_h0        (che_cs_h0),
      .che_cs_h1        (che_cs_h1),
      .che_cs_nvar      (che_cs_nvar),
      .che_cs_last      (che_cs_last),
      .che_cs_abort     (che_cs_abort),
      .che_cs_final     (che_cs_final),
      .pdc_none         (pdc_none),
      .pdc_none_ctx     (pdc_none_ctx),
      .pdc_cs_beats     (pdc_cs_beats)
  );

  // ---------------------------------------------------------------------------
  // Records

  typedef struct {
    int sc;
    int y0i, y0q, y1i, y1q;
    int h0i, h0q, h1i, h1q;
    bit last;
    real hr[4];
  } item_t;

  // One job of the control FIFO: a context, a descriptor and its CORESET symbols
  class cjob;
    int uid;
    int ctx;
    logic [RFL_D_W-1:0] desc;
    int items_sym[$];
    int items_cs[$];
    int next_item;
    bit aborted;
    longint t_abort = -1;
    longint plan_abort = -1;
    int abort_at_item = -1;
    bit ended;
    int re_taken;
    int abort_taken;
    bit final_seen;
    bit none_seen;
  endclass

  // One CORESET symbol handed to the estimator
  class pjob;
    cjob job;
    int sym;
    int cs;
    int slot;
    int e[2];
    bit fin;
    int rb0, nrb, crb0, nid, bundle, gran, ns, carrier_nrb;
    int w[2][][2];
    item_t want[$];
    int got;
    int want_e;
    int want_v;
    real sigma2;
    real sigma2_true;
    bit sat;
    bit taken;
    bit done;
    longint t_offer;
  endclass

  // ---------------------------------------------------------------------------
  // Settings and state

  string test_name = "random";
  int seed = 1;
  int n_jobs = 20;
  int ready_pct = 70;
  int gnt_pct = 85;
  int pace = 1;
  int abort_pct = 0;
  int carrier_nrb = 24;
  int snr_lo = 5;
  int snr_hi = 35;
  int srst_at = -1;
  int rstn_at = -1;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  int uid_next = 1;

  cjob fifo_jobs[$];
  cjob ctx_job[RFL_NCTX];
  cjob offer_order[$];
  pjob cur = null;
  pjob last_pjob = null;
  pjob done_jobs[$];
  pjob item_q[$];
  longint ctx_freed_at[RFL_NCTX] = '{-1000, -1000};
  int n_items = 0;
  int n_pjobs = 0;
  int n_aborted = 0;
  int n_abort_items = 0;
  int n_none = 0;
  int n_finals = 0;
  int n_reads = 0;
  int n_seq = 0;
  int n_sat = 0;
  int n_lift = 0;
  int n_flat = 0;
  real worst_h = 0.0;
  longint span_cycles = 0;
  int span_rbs = 0;
  real span_worst = 0.0;
  real worst_v = 0.0;
  real noise_ratio_sum = 0.0;
  int noise_ratio_n = 0;
  bit traffic = 1'b1;
  longint stall_until = 0;

  // Read pipe of the slot memory, two cycles
  int rd_pipe_sc[$];
  longint rd_pipe_t[$];

  // Sequence generator model
  int seq_state = 0;
  longint seq_due = 0;
  bit [RFL_SEQ_WORD_W-1:0] seq_words_q[$];

  // ---------------------------------------------------------------------------
  // Helpers

  task automatic fail(string msg);
    errors++;
    $display("ERROR %0d @%0d: %s", errors, cycle, msg);
    if (errors >= 20) $fatal(1, "TEST FAILED: too many errors");
  endtask

  `define CHECK(cond, msg) begin checks++; if (!(cond)) fail(msg); end

  function automatic int urand(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  function automatic real gauss();
    real u1 = (real'($urandom % 1000000) + 0.5) / 1000000.0;
    real u2 = (real'($urandom % 1000000) + 0.5) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic int fld(logic [RFL_D_W-1:0] d, int lsb, int w);
    logic [RFL_D_W-1:0] x = d >> lsb;
    return int'(x[31:0]) & ((1 << w) - 1);
  endfunction

  task automatic put(ref logic [RFL_D_W-1:0] d, input int lsb, input int w, input int v);
    logic [RFL_D_W-1:0] m = ((RFL_D_W'(1) << w) - 1) << lsb;
    d = (d & ~m) | ((RFL_D_W'(v) << lsb) & m);
  endtask

  function automatic int sext12(int v);
    return (v & 12'h800) ? (v | ~32'hFFF) : (v & 12'hFFF);
  endfunction

  // Round v / 2^sh to the nearest, ties upward
  function automatic longint round_shift(longint v, int sh);
    if (sh <= 0) return v;
    return (v + (longint'(1) << (sh - 1))) >>> sh;
  endfunction

  // Gold sequence c(n) of TS 38.211 section 5.2.1, from n = 0
  function automatic void gold(bit [30:0] cinit, int len, ref bit c[]);
    bit x1[];
    bit x2[];
    x1 = new[len + NC + 31];
    x2 = new[len + NC + 31];
    for (int i = 0; i < 31; i++) begin
      x1[i] = (i == 0);
      x2[i] = cinit[i];
    end
    for (int n = 0; n < len + NC; n++) begin
      x1[n+31] = x1[n+3] ^ x1[n];
      x2[n+31] = x2[n+3] ^ x2[n+2] ^ x2[n+1] ^ x2[n];
    end
    c = new[len];
    for (int n = 0; n < len; n++) c[n] = x1[n+NC] ^ x2[n+NC];
  endfunction

  function automatic bit [30:0] spec_cinit(int ns, int l, int nid);
    longint v = (longint'(1) << 17) * longint'(14 * ns + l + 1) * longint'(2 * nid + 1) + 2 * nid;
    return 31'(v % (longint'(1) << 31));
  endfunction

  function automatic int bundle_rbs(int code);
    case (code)
      0: return 1;
      1: return 2;
      2: return 3;
      default: return 6;
    endcase
  endfunction

  // Square of one part cut to an 11-bit mantissa, as the block forms it
  function automatic longint square_cut(longint x);
    longint mag = (x < 0) ? -x : x;
    int sh = (mag >= 8192) ? 3 : (mag >= 4096) ? 2 : (mag >= 2048) ? 1 : 0;
    longint m = mag >> sh;
    return (m * m) << (2 * sh);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference of one CORESET symbol: fixed point as specified, and the real
  // values of the interface specification for the bounds

  task automatic build_want(pjob p);
    bit c[];
    int np = 3 * p.nrb;
    int seg[];
    int lp[][2][2];
    real lr[][2][2];
    int e0x;
    longint sum = 0;
    int cnt = 0;
    longint q0;
    int bits;
    int lift;
    int ex;
    int s;
    real rsum = 0.0;
    int width = bundle_rbs(p.bundle);
    int ml = 6 * (p.crb0 + p.rb0 + p.nrb) + 2;

    gold(spec_cinit(p.ns, p.sym, p.nid), ml, c);
    seg = new[p.nrb];
    for (int r = 0; r < p.nrb; r++) seg[r] = p.gran ? 0 : r / width;
    e0x = ((p.e[0] > p.e[1]) ? p.e[0] : p.e[1]) + 1;
    lp = new[np];
    lr = new[np];
    for (int n = 0; n < np; n++) begin
      int sc = 12 * (p.rb0 + n / 3) + 4 * (n % 3) + 1;
      int m = 3 * (p.crb0 + p.rb0 + n / 3) + n % 3;
      int a = c[2*m] ? -1 : 1;
      int b = c[2*m+1] ? -1 : 1;
      for (int ant = 0; ant < 2; ant++) begin
        longint yi = round_shift(p.w[ant][sc][0], e0x - p.e[ant]);
        longint yq = round_shift(p.w[ant][sc][1], e0x - p.e[ant]);
        real ri = real'(p.w[ant][sc][0]) * (2.0 ** p.e[ant]);
        real rq = real'(p.w[ant][sc][1]) * (2.0 ** p.e[ant]);
        lp[n][ant][0] = int'(a * yi + b * yq);
        lp[n][ant][1] = int'(a * yq - b * yi);
        lr[n][ant][0] = (a * ri + b * rq) / $sqrt(2.0);
        lr[n][ant][1] = (a * rq - b * ri) / $sqrt(2.0);
      end
    end

    // Residuals of every pilot with both neighbours in its segment
    for (int n = 1; n < np - 1; n++) begin
      if (seg[(n-1)/3] != seg[n/3] || seg[(n+1)/3] != seg[n/3]) continue;
      for (int ant = 0; ant < 2; ant++) begin
        for (int part = 0; part < 2; part++) begin
          longint x = 2 * lp[n][ant][part] - lp[n-1][ant][part] - lp[n+1][ant][part];
          real xr = lr[n][ant][part] - (lr[n-1][ant][part] + lr[n+1][ant][part]) / 2.0;
          sum += square_cut(x);
          rsum += xr * xr;
        end
        cnt++;
      end
    end
    q0 = (cnt == 0) ? 0 : (16 * sum) / (3 * cnt);
    bits = 0;
    for (int i = 0; i < 62; i++) if (q0 >= (longint'(1) << i)) bits = i + 1;
    lift = (bits > 15) ? (bits - 14) / 2 : 0;
    ex = e0x + lift;
    if (ex > 15) ex = 15;
    s = ex - e0x;
    p.want_e = ex;
    p.want_v = int'(((q0 >> (2 * s)) > 32767) ? 32767 : (q0 >> (2 * s)));
    p.sat = (p.want_v == 32767 && ex == 15);
    p.sigma2 = (cnt == 0) ? 0.0 : (2.0 / 3.0) * rsum / real'(cnt);
    if (lift > 0) n_lift++;
    if (p.sat) n_sat++;

    // Data REs, subcarriers ascending
    for (int r = 0; r < p.nrb; r++) begin
      for (int j = 0; j < 12; j++) begin
        item_t it;
        int lo;
        int hi;
        int wt;
        if (j == 1 || j == 5 || j == 9) continue;
        if (j == 0) begin
          hi = 3 * r;
          lo = 3 * r - 1;
          wt = (r > 0 && seg[r-1] == seg[r]) ? 3 : 4;
        end else if (j < 5) begin
          lo = 3 * r;
          hi = 3 * r + 1;
          wt = j - 1;
        end else if (j < 9) begin
          lo = 3 * r + 1;
          hi = 3 * r + 2;
          wt = j - 5;
        end else begin
          lo = 3 * r + 2;
          hi = 3 * r + 3;
          wt = (r + 1 < p.nrb && seg[r+1] == seg[r]) ? j - 9 : 0;
        end
        if (wt == 4) lo = hi;
        if (wt == 0) hi = lo;
        it.sc = 12 * (p.rb0 + r) + j;
        it.last = (r == p.nrb - 1) && (j == 11);
        it.y0i = int'(round_shift(p.w[0][it.sc][0], ex - p.e[0]));
        it.y0q = int'(round_shift(p.w[0][it.sc][1], ex - p.e[0]));
        it.y1i = int'(round_shift(p.w[1][it.sc][0], ex - p.e[1]));
        it.y1q = int'(round_shift(p.w[1][it.sc][1], ex - p.e[1]));
        for (int lane = 0; lane < 4; lane++) begin
          longint num = (4 - wt) * lp[lo][lane/2][lane%2] + wt * lp[hi][lane/2][lane%2];
          longint prod = (num <<< 7) + (num <<< 5) + (num <<< 4) + (num <<< 2) + num + (num >>> 6)
              + (num >>> 8) + (longint'(1) << (9 + s));
          int h = int'(prod >>> (10 + s));
          case (lane)
            0: it.h0i = h;
            1: it.h0q = h;
            2: it.h1i = h;
            default: it.h1q = h;
          endcase
          it.hr[lane] = ((4 - wt) * lr[lo][lane/2][lane%2] + wt * lr[hi][lane/2][lane%2]) / 4.0;
        end
        p.want.push_back(it);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus: a channel over the carrier with a few paths, and noise

  task automatic make_words(pjob p, bit flat, int snr_db);
    bit c[];
    int nsc = 12 * p.carrier_nrb;
    real amp = flat ? 200.0 + real'(urand(0, 200)) : 300.0 + real'(urand(0, 500));
    real gain[2][3][2];
    real delay[3];
    int npath = flat ? 1 : urand(1, 3);
    real sigma = amp / (10.0 ** (real'(snr_db) / 20.0)) / $sqrt(2.0);
    real noise = 0.0;
    int ml = 6 * (p.crb0 + p.carrier_nrb) + 2;
    gold(spec_cinit(p.ns, p.sym, p.nid), ml, c);
    for (int t = 0; t < 3; t++) begin
      delay[t] = flat ? 0.0 : real'(urand(0, 40)) / 2048.0;
      for (int ant = 0; ant < 2; ant++) begin
        gain[ant][t][0] = gauss() / $sqrt(real'(npath));
        gain[ant][t][1] = gauss() / $sqrt(real'(npath));
      end
    end
    for (int ant = 0; ant < 2; ant++) p.w[ant] = new[nsc];
    for (int k = 0; k < nsc; k++) begin
      int rbk = k / 12;
      int j = k % 12;
      real xi;
      real xq;
      if (j == 1 || j == 5 || j == 9) begin
        int m = 3 * (p.crb0 + rbk) + (j - 1) / 4;
        xi = (c[2*m] ? -1.0 : 1.0) / $sqrt(2.0);
        xq = (c[2*m+1] ? -1.0 : 1.0) / $sqrt(2.0);
      end else begin
        xi = chance(50) ? 0.7071 : -0.7071;
        xq = chance(50) ? 0.7071 : -0.7071;
      end
      for (int ant = 0; ant < 2; ant++) begin
        real hi = 0.0;
        real hq = 0.0;
        for (int t = 0; t < npath; t++) begin
          real ph = -2.0 * PI * real'(k) * delay[t];
          hi += gain[ant][t][0] * $cos(ph) - gain[ant][t][1] * $sin(ph);
          hq += gain[ant][t][0] * $sin(ph) + gain[ant][t][1] * $cos(ph);
        end
        for (int part = 0; part < 2; part++) begin
          real v = amp * ((part == 0) ? (hi * xi - hq * xq) : (hi * xq + hq * xi)) + sigma * gauss();
          int iv = int'(v);
          if (iv > 2047) iv = 2047;
          if (iv < -2048) iv = -2048;
          p.w[ant][k][part] = iv;
        end
      end
    end
    for (int ant = 0; ant < 2; ant++) noise += sigma * sigma * 2.0 * (4.0 ** p.e[ant]);
    p.sigma2_true = noise / 2.0;
  endtask

  // ---------------------------------------------------------------------------
  // Control model: jobs with one or two CORESETs in their contexts

  task automatic new_job();
    cjob j = new();
    logic [RFL_D_W-1:0] d = '0;
    int which;
    j.uid = uid_next++;
    j.ctx = -1;
    for (int i = 0; i < RFL_D_W; i++) d[i] = chance(50);
    put(d, RFL_D_TAG_LSB, RFL_TAG_W, j.uid % 256);
    put(d, RFL_D_SLOT_LSB, RFL_SLOT_W, urand(0, 19));
    put(d, RFL_D_NRB_LSB, RFL_RB_W, carrier_nrb);
    put(d, RFL_D_CRB0_LSB, RFL_CRB_W, chance(30) ? 0 : urand(0, 4095 - carrier_nrb));
    which = urand(1, 3);
    for (int c = 0; c < 2; c++) begin
      int rb0;
      int len;
      int mask;
      d[RFL_D_PDCCH0_BIT+c] = which[c];
      if (test_name == "edges") begin
        case (urand(0, 4))
          0: begin
            rb0 = 0;
            len = carrier_nrb;
          end
          1: begin
            rb0 = 0;
            len = urand(1, 6);
          end
          2: begin
            len = urand(1, 6);
            rb0 = carrier_nrb - len;
          end
          3: begin
            rb0 = urand(0, carrier_nrb - 1);
            len = 1;
          end
          default: begin
            rb0 = urand(0, carrier_nrb - 1);
            len = urand(1, carrier_nrb - rb0);
          end
        endcase
      end else begin
        rb0 = urand(0, carrier_nrb - 1);
        len = chance(50) ? urand(1, carrier_nrb - rb0) : urand(1, (carrier_nrb - rb0 < 8) ? carrier_nrb - rb0 : 8);
      end
      mask = chance(70) ? ((1 << urand(1, 3)) - 1) << urand(0, 2) : urand(1, 16383);
      if (test_name == "abort" && chance(50)) mask = 14'h0007;
      put(d, c ? RFL_D_CS1_RB0_LSB : RFL_D_CS0_RB0_LSB, RFL_RB_W, rb0);
      put(d, c ? RFL_D_CS1_NRB_LSB : RFL_D_CS0_NRB_LSB, RFL_RB_W, len);
      put(d, c ? RFL_D_CS1_SYM_LSB : RFL_D_CS0_SYM_LSB, RFL_NSYM, mask);
      put(d, c ? RFL_D_CS1_NID_LSB : RFL_D_CS0_NID_LSB, RFL_PDC_NID_W, urand(0, 65535));
      put(d, c ? RFL_D_CS1_BUNDLE_LSB : RFL_D_CS0_BUNDLE_LSB, RFL_PDC_BUNDLE_W, urand(0, 3));
      d[c ? RFL_D_CS1_GRAN_BIT : RFL_D_CS0_GRAN_BIT] = chance(50);
    end
    for (int l = 0; l < RFL_NSYM; l++) begin
      for (int c = 0; c < 2; c++) begin
        if (d[RFL_D_PDCCH0_BIT+c] && d[(c ? RFL_D_CS1_SYM_LSB : RFL_D_CS0_SYM_LSB)+l]) begin
          j.items_sym.push_back(l);
          j.items_cs.push_back(c);
        end
      end
    end
    j.desc = d;
    if (chance(abort_pct)) begin
      if (chance(50)) j.plan_abort = 1;
      else j.abort_at_item = urand(1, 60);
    end
    fifo_jobs.push_back(j);
  endtask

  // Start the next job when a context is free
  task automatic control_step();
    ctl_job_start <= 1'b0;
    if (fifo_jobs.size() > 0 && !srst && rst_n) begin
      for (int c = 0; c < RFL_NCTX; c++) begin
        if (ctx_job[c] == null && fifo_jobs.size() > 0 && cycle > ctx_freed_at[c] + 200 && chance(20)) begin
          cjob j = fifo_jobs.pop_front();
          j.ctx = c;
          ctx_job[c] = j;
          desc_ctx[c] <= j.desc;
          ctl_ctx_valid[c] <= 1'b1;
          ctl_ctx_abort[c] <= 1'b0;
          ctl_job_start <= 1'b1;
          ctl_job_ctx <= c[0];
          offer_order.push_back(j);
          if (j.plan_abort > 0) j.plan_abort = cycle + urand(1, 6000);
          break;
        end
      end
    end

    // Aborts and context ends
    for (int c = 0; c < RFL_NCTX; c++) begin
      cjob j = ctx_job[c];
      if (j == null) continue;
      if (j.plan_abort > 0 && cycle >= j.plan_abort && !j.aborted) begin
        j.aborted = 1'b1;
        j.t_abort = cycle;
        n_aborted++;
        ctl_ctx_abort[c] <= 1'b1;
      end
      if (j.final_seen || j.none_seen) begin
        int beats = 2 * j.re_taken + j.abort_taken;
        `CHECK(pdc_cs_beats[c*16+:16] == 16'(beats),
               $sformatf("job %0d: %0d control-stream beats counted, expected %0d", j.uid,
                         pdc_cs_beats[c*16+:16], beats));
        `CHECK(j.final_seen != j.none_seen, $sformatf("job %0d ended twice", j.uid));
        if (!j.aborted) begin
          `CHECK(j.next_item == j.items_sym.size() && j.final_seen,
                 $sformatf("job %0d ended after %0d of %0d symbols", j.uid, j.next_item, j.items_sym.size()));
        end
        j.ended = 1'b1;
        ctx_job[c] = null;
        ctx_freed_at[c] = cycle;
        ctl_ctx_valid[c] <= 1'b0;
        ctl_ctx_abort[c] <= 1'b0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Buffers model: one CORESET symbol at a time, in job order

  task automatic buffers_step();
    buf_pdc_rb_rvalid <= 1'b0;

    // Offer the next symbol once the last one is done
    if (buf_pdc_valid && pdc_buf_ready) begin
      cur.taken = 1'b1;
      cur.t_offer = cycle;
      item_q.push_back(cur);
      n_pjobs++;
      buf_pdc_valid <= 1'b0;
    end else if (!buf_pdc_valid && (cur == null || cur.done) && offer_order.size() > 0) begin
      cjob j = offer_order[0];
      if (j.ended || j.aborted || j.next_item >= j.items_sym.size()) begin
        void'(offer_order.pop_front());
      end else if (chance(30)) begin
        pjob p = new();
        p.job = j;
        p.sym = j.items_sym[j.next_item];
        p.cs = j.items_cs[j.next_item];
        j.next_item++;
        p.fin = (j.next_item == j.items_sym.size());
        p.slot = urand(0, RFL_NBSLOT - 1);
        for (int ant = 0; ant < 2; ant++) begin
          p.e[ant] = (test_name == "noise") ? urand(0, 10) : urand(0, 13);
        end
        if (chance(30)) p.e[1] = p.e[0];
        p.rb0 = fld(j.desc, p.cs ? RFL_D_CS1_RB0_LSB : RFL_D_CS0_RB0_LSB, RFL_RB_W);
        p.nrb = fld(j.desc, p.cs ? RFL_D_CS1_NRB_LSB : RFL_D_CS0_NRB_LSB, RFL_RB_W);
        p.nid = fld(j.desc, p.cs ? RFL_D_CS1_NID_LSB : RFL_D_CS0_NID_LSB, RFL_PDC_NID_W);
        p.bundle = fld(j.desc, p.cs ? RFL_D_CS1_BUNDLE_LSB : RFL_D_CS0_BUNDLE_LSB, RFL_PDC_BUNDLE_W);
        p.gran = j.desc[p.cs ? RFL_D_CS1_GRAN_BIT : RFL_D_CS0_GRAN_BIT];
        p.crb0 = fld(j.desc, RFL_D_CRB0_LSB, RFL_CRB_W);
        p.ns = fld(j.desc, RFL_D_SLOT_LSB, RFL_SLOT_W);
        p.carrier_nrb = carrier_nrb;
        if (test_name == "noise") begin
          n_flat++;
          make_words(p, 1'b1, urand(snr_lo, snr_hi));
        end else begin
          make_words(p, chance(20), urand(snr_lo, snr_hi));
        end
        build_want(p);
        p.t_offer = cycle;
        cur = p;
        buf_pdc_valid <= 1'b1;
        buf_pdc_slot <= p.slot[RFL_BSLOT_W-1:0];
        buf_pdc_ctx <= j.ctx[0];
        buf_pdc_sym <= p.sym[RFL_SYM_W-1:0];
        buf_pdc_cs <= p.cs[0];
        buf_pdc_exp0 <= p.e[0][RFL_EXP_W-1:0];
        buf_pdc_exp1 <= p.e[1][RFL_EXP_W-1:0];
        buf_pdc_final <= p.fin;
      end
    end

    // Done ends the symbol's reads
    if (pdc_buf_done) begin
      if (cur == null || !cur.taken || cur.done) begin
        fail("PDCCH done without a job");
      end else begin
        cur.done = 1'b1;
        `CHECK(rd_pipe_sc.size() == 0, "PDCCH done with reads in flight");
        if (!cur.job.aborted) begin
          `CHECK(cur.got == cur.want.size() || cur.got >= 0,
                 $sformatf("job %0d symbol %0d done", cur.job.uid, cur.sym));
        end
        done_jobs.push_back(cur);
        last_pjob = cur;
      end
    end

    // Slot reads, two cycles to the data
    if (rd_pipe_sc.size() > 0 && rd_pipe_t[0] + 2 == cycle) begin
      int sc = rd_pipe_sc.pop_front();
      void'(rd_pipe_t.pop_front());
      buf_pdc_rb_rvalid <= 1'b1;
      buf_pdc_rb_y0 <= {12'(cur.w[0][sc][1]), 12'(cur.w[0][sc][0])};
      buf_pdc_rb_y1 <= {12'(cur.w[1][sc][1]), 12'(cur.w[1][sc][0])};
    end
    if (pdc_rb_req && buf_pdc_rb_gnt) begin
      n_reads++;
      if (cur == null || !cur.taken || cur.done) begin
        fail("PDCCH read without a job");
      end else begin
        `CHECK(pdc_rb_slot == cur.slot[RFL_BSLOT_W-1:0],
               $sformatf("read of slot %0d, job in slot %0d", pdc_rb_slot, cur.slot));
        `CHECK(pdc_rb_sc >= 12 * cur.rb0 && pdc_rb_sc < 12 * (cur.rb0 + cur.nrb),
               $sformatf("read of subcarrier %0d outside the CORESET", pdc_rb_sc));
        rd_pipe_sc.push_back(int'(pdc_rb_sc));
        rd_pipe_t.push_back(cycle);
      end
    end
    buf_pdc_rb_gnt <= chance(gnt_pct);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence generator model

  task automatic seq_step();
    seq_req_ready <= 1'b0;
    case (seq_state)
      0: begin
        if (pdc_seq_req_valid && !seq_req_ready) begin
          seq_due = cycle + urand(1, 20);
          seq_state = 1;
        end
      end
      1: begin
        if (cycle >= seq_due) begin
          bit c[];
          int start = int'(pdc_seq_req_start);
          int words = int'(pdc_seq_req_words);
          n_seq++;
          if (cur == null) begin
            fail("sequence request without a job");
          end else begin
            `CHECK(pdc_seq_req_cinit == spec_cinit(cur.ns, cur.sym, cur.nid),
                   $sformatf("c_init %08h, expected %08h", pdc_seq_req_cinit, spec_cinit(cur.ns, cur.sym, cur.nid)));
            `CHECK(start == 6 * (cur.crb0 + cur.rb0), $sformatf("sequence start %0d", start));
            `CHECK(words == (cur.nrb + 3) / 4, $sformatf("sequence words %0d", words));
          end
          gold(pdc_seq_req_cinit, start + 24 * words + 1, c);
          seq_words_q.delete();
          for (int w = 0; w < words; w++) begin
            bit [RFL_SEQ_WORD_W-1:0] v;
            for (int i = 0; i < 24; i++) v[i] = c[start+24*w+i];
            seq_words_q.push_back(v);
          end
          seq_req_ready <= 1'b1;
          seq_state = 2;
        end
      end
      default: begin
        bit taken = seq_out_valid && pdc_seq_out_ready;
        if (taken) void'(seq_words_q.pop_front());
        if (taken && seq_out_last) begin
          seq_out_valid <= 1'b0;
          seq_state = 0;
        end else if (!seq_out_valid || taken) begin
          if (seq_words_q.size() > 0 && chance(80)) begin
            seq_out_valid <= 1'b1;
            seq_out_data <= seq_words_q[0];
            seq_out_last <= (seq_words_q.size() == 1);
          end else begin
            seq_out_valid <= 1'b0;
          end
        end
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Control-stream model: take items and compare them

  logic cs_valid_q = 1'b0;
  longint cs_since = 0;
  logic [255:0] cs_item_q;
  wire [255:0] cs_item = {che_cs_kind, che_cs_tag, che_cs_ctx, che_cs_exp, che_cs_sym, che_cs_sc, che_cs_y0, che_cs_y1,
                          che_cs_h0, che_cs_h1, che_cs_nvar, che_cs_last, che_cs_abort, che_cs_final};

  function automatic bit item_is(pjob p);
    return che_cs_ctx == p.job.ctx[0] && che_cs_tag == 8'(p.job.uid % 256) && che_cs_sym == 4'(p.sym)
        && che_cs_kind == 2'(p.cs);
  endfunction

  task automatic check_item();
    pjob p;
    cjob j;

    // Items leave in job order, and an aborted job may leave none
    while (item_q.size() > 0 && (item_q[0].got < 0 || (item_q[0].done && item_q[0].job.aborted
                                                          && item_q[0].got == 0 && !item_is(item_q[0])))) begin
      void'(item_q.pop_front());
    end
    if (item_q.size() == 0) begin
      fail($sformatf("control-stream item without a job: ctx %0d tag %0d sc %0d abort %0d last %0d final %0d",
                     che_cs_ctx, che_cs_tag, che_cs_sc, che_cs_abort, che_cs_last, che_cs_final));
      return;
    end
    p = item_q[0];
    j = p.job;
    `CHECK(che_cs_ctx == j.ctx[0] && che_cs_tag == 8'(j.uid % 256) && che_cs_kind == 2'(p.cs),
           $sformatf("item of job %0d: ctx %0d tag %0d kind %0d", j.uid, che_cs_ctx, che_cs_tag, che_cs_kind));
    if (che_cs_abort) begin
      n_abort_items++;
      j.abort_taken++;
      `CHECK(j.aborted, $sformatf("abort item for job %0d, which was not aborted", j.uid));
      `CHECK(p.got > 0 && p.got < p.want.size(), $sformatf("abort item for job %0d after %0d of %0d REs", j.uid,
                                                         p.got, p.want.size()));
      `CHECK(che_cs_final, "abort item without the final flag");
      `CHECK(!j.final_seen, $sformatf("job %0d has a second final", j.uid));
      j.final_seen = 1'b1;
      p.got = -1;
      return;
    end
    if (p.got < 0 || p.got >= p.want.size()) begin
      fail($sformatf("job %0d symbol %0d: item beyond its %0d REs", j.uid, p.sym, p.want.size()));
      return;
    end
    begin
      item_t w = p.want[p.got];
      bit ok;
      j.re_taken++;
      n_items++;
      if (j.aborted && cs_since > j.t_abort + 3) begin
        `CHECK(0, $sformatf("job %0d: RE offered %0d cycles after its abort", j.uid, cs_since - j.t_abort));
      end
      ok = (che_cs_sc == 11'(w.sc)) && (che_cs_sym == 4'(p.sym)) && (che_cs_exp == 5'(p.want_e))
          && (che_cs_nvar == 15'(p.want_v)) && (che_cs_last == w.last) && (che_cs_final == p.fin)
          && (che_cs_y0 == {12'(w.y0q), 12'(w.y0i)}) && (che_cs_y1 == {12'(w.y1q), 12'(w.y1i)})
          && (che_cs_h0 == {12'(w.h0q), 12'(w.h0i)}) && (che_cs_h1 == {12'(w.h1q), 12'(w.h1i)});
      `CHECK(ok, $sformatf({"job %0d sym %0d RE %0d: sc %0d exp %0d v %0d last %0d final %0d y %06h %06h h %06h %06h,",
                            " expected sc %0d exp %0d v %0d last %0d final %0d y %06h %06h h %06h %06h"},
                           j.uid, p.sym, p.got, che_cs_sc, $signed(che_cs_exp), che_cs_nvar, che_cs_last,
                           che_cs_final, che_cs_y0, che_cs_y1, che_cs_h0, che_cs_h1, w.sc, p.want_e, p.want_v,
                           w.last, p.fin, {12'(w.y0q), 12'(w.y0i)}, {12'(w.y1q), 12'(w.y1i)},
                           {12'(w.h0q), 12'(w.h0i)}, {12'(w.h1q), 12'(w.h1i)}));

      // Bounds of the interface specification against the real values
      begin
        real scale = 2.0 ** p.want_e;
        int hv[4] = '{sext12(che_cs_h0[11:0]), sext12(che_cs_h0[23:12]), sext12(che_cs_h1[11:0]),
                      sext12(che_cs_h1[23:12])};
        for (int lane = 0; lane < 4; lane++) begin
          real err = (real'(hv[lane]) * scale - w.hr[lane]) / scale;
          if (err < 0.0) err = -err;
          if (err > worst_h) worst_h = err;
          `CHECK(err <= 2.0, $sformatf("job %0d sym %0d RE %0d: h part %0d off by %.2f LSB", j.uid, p.sym, p.got,
                                       lane, err));
        end
        if (p.got == 0 && !p.sat) begin
          real sv = $sqrt(real'(che_cs_nvar) * scale * scale / 64.0);
          real sr = $sqrt(p.sigma2);
          real err = sv - sr;
          if (err < 0.0) err = -err;
          if (err / scale > worst_v) worst_v = err / scale;
          `CHECK(err <= 0.01 * sr + 2.0 * scale,
                 $sformatf("job %0d sym %0d: noise %.3f against %.3f", j.uid, p.sym, sv, sr));
          `CHECK(p.want_e == ((p.e[0] > p.e[1]) ? p.e[0] : p.e[1]) + 1 || che_cs_nvar >= 8192
                 || p.want_e == 15, "exponent raised with a small noise field");
          if (test_name == "noise" && p.sigma2_true > 0.0) begin
            noise_ratio_sum += p.sigma2 / p.sigma2_true;
            noise_ratio_n++;
          end
        end
      end
      p.got++;
      if (j.abort_at_item >= 0 && j.re_taken == j.abort_at_item && !j.aborted) begin
        j.aborted = 1'b1;
        j.t_abort = cycle;
        n_aborted++;
        ctl_ctx_abort[j.ctx] <= 1'b1;
      end
      if (w.last) begin
        span_cycles += cycle - p.t_offer;
        span_rbs += p.nrb;
        if (real'(cycle - p.t_offer) / real'(p.nrb) > span_worst) span_worst = real'(cycle - p.t_offer) / real'(p.nrb);
        p.got = -1;
        if (p.fin) begin
          `CHECK(!j.final_seen, $sformatf("job %0d has a second final", j.uid));
          j.final_seen = 1'b1;
          n_finals++;
        end
      end
    end
  endtask

  task automatic cs_step();
    // The item must hold while it waits
    if (cs_valid_q) begin
      `CHECK(che_cs_valid && che_cs_item_same(), "control-stream item changed before it was taken");
    end
    if (che_cs_valid && !cs_valid_q) cs_since = cycle;
    cs_valid_q <= che_cs_valid && !cs_che_ready;
    cs_item_q <= cs_item;
    if (che_cs_valid && cs_che_ready) check_item();
    if (pdc_none) begin
      cjob j = ctx_job[pdc_none_ctx];
      n_none++;
      if (j == null) begin
        fail($sformatf("PDCCH none for free context %0d", pdc_none_ctx));
      end else begin
        `CHECK(j.aborted && !j.final_seen && !j.none_seen,
               $sformatf("PDCCH none for job %0d: aborted %0d final %0d", j.uid, j.aborted, j.final_seen));
        j.none_seen = 1'b1;
      end
    end
    if (test_name == "backpressure" && cycle >= stall_until && chance(1)) stall_until = cycle + urand(50, 3000);
    // PACE=2 takes at most one item every second cycle, the rate of the
    // control stream at two beats per RE
    cs_che_ready <= (cycle >= stall_until) && (cycle % pace == 0) && chance(ready_pct);
  endtask

  function automatic bit che_cs_item_same();
    return cs_item == cs_item_q;
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop

  bit models_on = 1'b0;
  longint last_progress = 0;
  int last_items = 0;

  // An aborted context must end once the abort has been seen, so a context
  // that holds an aborted job arms the watchdog as well.
  function automatic bit abort_open();
    foreach (ctx_job[c]) if (ctx_job[c] != null && ctx_job[c].aborted) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    seed_process(1);
    cycle++;
    if (models_on) begin
      control_step();
      seq_step();
      cs_step();
      buffers_step();
      if (n_items + n_none + n_pjobs != last_items) begin
        last_items = n_items + n_none + n_pjobs;
        last_progress = cycle;
      end
      if (cycle - last_progress > HOLD_LIMIT && (offer_order.size() > 0 || cur != null && !cur.done || abort_open()))
      begin
        $fatal(1, "TEST FAILED: no progress for %0d cycles at cycle %0d", HOLD_LIMIT, cycle);
      end
    end
  end

  task automatic reset_models();
    foreach (ctx_job[c]) begin
      if (ctx_job[c] != null) ctx_job[c].ended = 1'b1;
      ctx_job[c] = null;
      ctx_freed_at[c] = cycle;
    end
    offer_order.delete();
    item_q.delete();
    cur = null;
    rd_pipe_sc.delete();
    rd_pipe_t.delete();
    seq_words_q.delete();
    seq_state = 0;
    cs_valid_q = 1'b0;
    buf_pdc_valid = 1'b0;
    buf_pdc_rb_rvalid = 1'b0;
    seq_out_valid = 1'b0;
    seq_req_ready = 1'b0;
    ctl_ctx_valid = '0;
    ctl_ctx_abort = '0;
    ctl_job_start = 1'b0;
  endtask

  task automatic mid_reset(bit hard);
    $display("[%0d] %s reset in mid-traffic", cycle, hard ? "hardware" : "soft");
    @(negedge clk);
    models_on = 1'b0;
    if (hard) rst_n = 1'b0;
    else srst = 1'b1;
    reset_models();
    repeat (3) @(negedge clk);
    `CHECK(!che_cs_valid && !pdc_rb_req && !pdc_seq_req_valid && !pdc_buf_ready && !pdc_none,
           "outputs active in reset");
    if (hard) begin
      rst_n = 1'b1;
      #0.1;
      `CHECK(!pdc_buf_ready, "job taken in the first cycle after the hardware reset");
    end else begin
      srst = 1'b0;
    end
    @(negedge clk);
    `CHECK(pdc_buf_ready, "no job taken in the cycle after the reset");
    models_on = 1'b1;
  endtask

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("JOBS=%d", n_jobs));
    void'($value$plusargs("READY=%d", ready_pct));
    void'($value$plusargs("GNT=%d", gnt_pct));
    void'($value$plusargs("PACE=%d", pace));
    void'($value$plusargs("ABORT=%d", abort_pct));
    void'($value$plusargs("NRB=%d", carrier_nrb));
    void'($value$plusargs("SNRLO=%d", snr_lo));
    void'($value$plusargs("SNRHI=%d", snr_hi));
    void'($value$plusargs("SRST=%d", srst_at));
    void'($value$plusargs("RSTN=%d", rstn_at));
    seed_process(0);
    if (test_name == "abort" && abort_pct == 0) abort_pct = 50;
    desc_ctx[0] = '0;
    desc_ctx[1] = '0;
    $display("tb_pdcch: test %s seed %0d, %0d jobs, NRB %0d, ready %0d%%, grant %0d%%, SNR %0d to %0d dB", test_name,
             seed, n_jobs, carrier_nrb, ready_pct, gnt_pct, snr_lo, snr_hi);
    for (int i = 0; i < n_jobs; i++) new_job();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    #0.1;
    `CHECK(!pdc_buf_ready, "job taken in the first cycle after the hardware reset");
    @(negedge clk);
    `CHECK(pdc_buf_ready, "no job taken in the second cycle after the hardware reset");
    models_on = 1'b1;
    while (fifo_jobs.size() > 0 || ctx_job[0] != null || ctx_job[1] != null) begin
      @(negedge clk);
      if (srst_at >= 0 && n_pjobs == srst_at && cur != null && cur.got > 3) begin
        srst_at = -1;
        mid_reset(1'b0);
      end
      if (rstn_at >= 0 && n_pjobs == rstn_at && cur != null && cur.got > 3) begin
        rstn_at = -1;
        mid_reset(1'b1);
      end
      if (cycle % 100000 == 0) begin
        $display("[%0d] %0d symbols, %0d REs, %0d aborts, %0d checks", cycle, n_pjobs, n_items, n_aborted, checks);
      end
    end
    repeat (20) @(negedge clk);
    `CHECK(pdc_buf_ready && !che_cs_valid, "estimator not idle at the end");
    $display("summary: %0d CORESET symbols, %0d REs, %0d reads, %0d sequence requests", n_pjobs, n_items, n_reads, n_seq);
    $display("summary: %0d finals, %0d aborts, %0d abort items, %0d ends without a final", n_finals, n_aborted,
             n_abort_items, n_none);
    $display("summary: %0d packets with a raised exponent, %0d saturated", n_lift, n_sat);
    $display("summary: worst h error %.3f LSB, worst noise error %.3f LSB (bound 2 each)", worst_h, worst_v);
    if (span_rbs > 0) begin
      $display("summary: %.1f cycles per CORESET RB from job to last RE on average, %.1f at most",
               real'(span_cycles) / real'(span_rbs), span_worst);
    end
    if (noise_ratio_n > 0) begin
      $display("summary: noise estimate over true noise, mean %.3f over %0d packets", noise_ratio_sum / noise_ratio_n,
               noise_ratio_n);
      `CHECK(noise_ratio_sum / noise_ratio_n > 0.9 && noise_ratio_sum / noise_ratio_n < 1.1,
             "noise estimate biased on a flat channel");
    end
    if (test_name == "abort") `CHECK(n_abort_items > 0 && n_none > 0, "abort test missed an abort case");
    if (test_name == "noise" && snr_lo < 15) `CHECK(n_lift > 0, "noise test never raised the exponent");
    $display("summary: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    if (n_items == 0) $fatal(1, "TEST FAILED: no RE was checked");
    $display("TEST PASSED %s seed %0d: %0d checks", test_name, seed, checks);
    $finish;
  end

endmodule
