// Channel estimation unit testbench

module tb_chest;

  `include "rfl_defs.vh"
  `include "tb_seed.svh"

  localparam int NC = 1600;
  localparam int NSET = 2;
  localparam int NSLOT = 4;
  localparam int NCOEF = 768;
  localparam int MAXPIL = 318;
  // A coefficient of set 2, which is never an identity set
  localparam int COEF_PROBE = 2 * 96 + 5;
  localparam int WATCHDOG = 200000;
  localparam int IDLE_QUIET = 64;
  localparam real SQRT2 = 1.4142135623730951;
  // Largest noise value: mantissa 32767 at exponent 31
  localparam real NV_MAX_VALUE = 32767.0 * 2147483648.0;
  real                             nv_max = NV_MAX_VALUE;

  // ------------------------------------------------------------------
  // DUT ports
  logic                            clk;
  logic                            rst_n;
  logic                            srst;
  logic [    RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  logic [            RFL_NCTX-1:0] ctl_ctx_abort;
  logic [                   127:0] ctl_nbias;
  logic                            ctl_wcoef_we;
  logic                            ctl_wcoef_re;
  logic [        RFL_WCOEF_AW-1:0] ctl_wcoef_addr;
  logic [         RFL_WCOEF_W-1:0] ctl_wcoef_wdata;
  logic                            che_wcoef_rvalid;
  logic [         RFL_WCOEF_W-1:0] che_wcoef_rdata;
  logic                            buf_che_valid;
  logic                            che_buf_ready;
  logic [         RFL_BSLOT_W-1:0] buf_che_slot;
  logic [           RFL_CTX_W-1:0] buf_che_ctx;
  logic [           RFL_SYM_W-1:0] buf_che_sym;
  logic [          RFL_ESET_W-1:0] buf_che_set;
  logic [           RFL_EXP_W-1:0] buf_che_exp0;
  logic [           RFL_EXP_W-1:0] buf_che_exp1;
  logic                            che_buf_done;
  logic                            che_rb_req;
  logic [         RFL_BSLOT_W-1:0] che_rb_slot;
  logic                            che_rb_ant;
  logic [            RFL_SC_W-1:0] che_rb_sc;
  logic                            buf_rb_gnt;
  logic                            buf_rb_rvalid;
  logic [          RFL_CPLX_W-1:0] buf_rb_rdata;
  logic [           RFL_NESET-1:0] che_es_en;
  logic [           RFL_NESET-1:0] che_es_we;
  logic [RFL_NESET*RFL_EST_AW-1:0] che_es_addr;
  logic [RFL_NESET*RFL_CPLX_W-1:0] che_es_wdata;
  logic [RFL_NESET*RFL_CPLX_W-1:0] buf_es_rdata;
  logic                            buf_re_valid;
  logic                            che_re_ready;
  logic                            buf_re_kind;
  logic                            buf_re_abort;
  logic                            buf_re_last;
  logic [           RFL_CTX_W-1:0] buf_re_ctx;
  logic [           RFL_SYM_W-1:0] buf_re_sym;
  logic [            RFL_SC_W-1:0] buf_re_sc;
  logic [          RFL_ESET_W-1:0] buf_re_set;
  logic                            buf_re_set_last;
  logic [          RFL_CPLX_W-1:0] buf_re_y0;
  logic [          RFL_CPLX_W-1:0] buf_re_y1;
  logic [           RFL_EXP_W-1:0] buf_re_exp0;
  logic [           RFL_EXP_W-1:0] buf_re_exp1;
  logic                            che_set_free;
  logic [          RFL_ESET_W-1:0] che_set_free_id;
  logic                            che_seq_req_valid;
  logic                            seq_req_ready;
  logic [                    30:0] che_seq_req_cinit;
  logic [                    16:0] che_seq_req_start;
  logic [                     6:0] che_seq_req_words;
  logic                            seq_out_valid;
  logic                            che_seq_out_ready;
  logic [                    23:0] seq_out_data;
  logic                            seq_out_last;
  logic                            che_eq_valid;
  logic                            eq_che_ready;
  logic                            che_eq_kind;
  logic                            che_eq_abort;
  logic                            che_eq_last;
  logic [           RFL_CTX_W-1:0] che_eq_ctx;
  logic [           RFL_SYM_W-1:0] che_eq_sym;
  logic [            RFL_SC_W-1:0] che_eq_sc;
  logic [          RFL_CPLX_W-1:0] che_eq_y0;
  logic [          RFL_CPLX_W-1:0] che_eq_y1;
  logic [           RFL_EXP_W-1:0] che_eq_yexp0;
  logic [           RFL_EXP_W-1:0] che_eq_yexp1;
  logic [        2*RFL_HVAL_W-1:0] che_eq_h0;
  logic [        2*RFL_HVAL_W-1:0] che_eq_h1;
  logic [        2*RFL_HVAL_W-1:0] che_eq_h2;
  logic [        2*RFL_HVAL_W-1:0] che_eq_h3;
  logic [          RFL_HEXP_W-1:0] che_eq_hexp;
  logic [          RFL_NVAR_W-1:0] che_eq_nvar;
  logic [          RFL_NCOV_W-1:0] che_eq_r00;
  logic [          RFL_NCOV_W-1:0] che_eq_r11;
  logic [        2*RFL_NCOV_W-1:0] che_eq_r01;
  logic [          RFL_NEXP_W-1:0] che_eq_nexp;
  logic [           RFL_SYM_W-1:0] che_eq_dsym;
  logic                            che_trk_valid;
  logic [           RFL_CTX_W-1:0] che_trk_ctx;
  logic [           RFL_SYM_W-1:0] che_trk_sym;
  logic [                    31:0] che_trk_slope;
  logic                            che_trk_dphase_valid;
  logic [                    31:0] che_trk_dphase;
  logic [           RFL_SYM_W-1:0] che_trk_dsym_prev;
  logic                            che_trk_rec_req;
  logic [           RFL_CTX_W-1:0] che_trk_rec_ctx;
  logic [           RFL_SYM_W-1:0] che_trk_rec_sym;
  logic                            trk_che_rec_gnt;
  logic [      RFL_TRK_TIME_W-1:0] trk_che_rec_window;

  rfl_chest u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .srst                (srst),
      .ctl_ctx_desc        (ctl_ctx_desc),
      .ctl_ctx_abort       (ctl_ctx_abort),
      .ctl_nbias           (ctl_nbias),
      .ctl_wcoef_we        (ctl_wcoef_we),
      .ctl_wcoef_re        (ctl_wcoef_re),
      .ctl_wcoef_addr      (ctl_wcoef_addr),
      .ctl_wcoef_wdata     (ctl_wcoef_wdata),
      .che_wcoef_rvalid    (che_wcoef_rvalid),
      .che_wcoef_rdata     (che_wcoef_rdata),
      .buf_che_valid       (buf_che_valid),
      .che_buf_ready       (che_buf_ready),
      .buf_che_slot        (buf_che_slot),
      .buf_che_ctx         (buf_che_ctx),
      .buf_che_sym         (buf_che_sym),
      .buf_che_set         (buf_che_set),
      .buf_che_exp0        (buf_che_exp0),
      .buf_che_exp1        (buf_che_exp1),
      .che_buf_done        (che_buf_done),
      .che_rb_req          (che_rb_req),
      .che_rb_slot         (che_rb_slot),
      .che_rb_ant          (che_rb_ant),
      .che_rb_sc           (che_rb_sc),
      .buf_rb_gnt          (buf_rb_gnt),
      .buf_rb_rvalid       (buf_rb_rvalid),
      .buf_rb_rdata        (buf_rb_rdata),
      .che_es_en           (che_es_en),
      .che_es_we           (che_es_we),
      .che_es_addr         (che_es_addr),
      .che_es_wdata        (che_es_wdata),
      .buf_es_rdata        (buf_es_rdata),
      .buf_re_valid        (buf_re_valid),
      .che_re_ready        (che_re_ready),
      .buf_re_kind         (buf_re_kind),
      .buf_re_abort        (buf_re_abort),
      .buf_re_last         (buf_re_last),
      .buf_re_ctx          (buf_re_ctx),
      .buf_re_sym          (buf_re_sym),
      .buf_re_sc           (buf_re_sc),
      .buf_re_set          (buf_re_set),
      .buf_re_set_last     (buf_re_set_last),
      .buf_re_y0           (buf_re_y0),
      .buf_re_y1           (buf_re_y1),
      .buf_re_exp0         (buf_re_exp0),
      .buf_re_exp1         (buf_re_exp1),
      .che_set_free        (che_set_free),
      .che_set_free_id     (che_set_free_id),
      .che_seq_req_valid   (che_seq_req_valid),
      .seq_req_ready       (seq_req_ready),
      .che_seq_req_cinit   (che_seq_req_cinit),
      .che_seq_req_start   (che_seq_req_start),
      .che_seq_req_words   (che_seq_req_words),
      .seq_out_valid       (seq_out_valid),
      .che_seq_out_ready   (che_seq_out_ready),
      .seq_out_data        (seq_out_data),
      .seq_out_last        (seq_out_last),
      .che_eq_valid        (che_eq_valid),
      .eq_che_ready        (eq_che_ready),
      .che_eq_kind         (che_eq_kind),
      .che_eq_abort        (che_eq_abort),
      .che_eq_last         (che_eq_last),
      .che_eq_ctx          (che_eq_ctx),
      .che_eq_sym          (che_eq_sym),
      .che_eq_sc           (che_eq_sc),
      .che_eq_y0           (che_eq_y0),
      .che_eq_y1           (che_eq_y1),
      .che_eq_yexp0        (che_eq_yexp0),
      .che_eq_yexp1        (che_eq_yexp1),
      .che_eq_h0           (che_eq_h0),
      .che_eq_h1           (che_eq_h1),
      .che_eq_h2           (che_eq_h2),
      .che_eq_h3           (che_eq_h3),
      .che_eq_hexp         (che_eq_hexp),
      .che_eq_nvar         (che_eq_nvar),
      .che_eq_r00          (che_eq_r00),
      .che_eq_r11          (che_eq_r11),
      .che_eq_r01          (che_eq_r01),
      .che_eq_nexp         (che_eq_nexp),
      .che_eq_dsym         (che_eq_dsym),
      .che_trk_valid       (che_trk_valid),
      .che_trk_ctx         (che_trk_ctx),
      .che_trk_sym         (che_trk_sym),
      .che_trk_slope       (che_trk_slope),
      .che_trk_dphase_valid(che_trk_dphase_valid),
      .che_trk_dphase      (che_trk_dphase),
      .che_trk_dsym_prev   (che_trk_dsym_prev),
      .che_trk_rec_req     (che_trk_rec_req),
      .che_trk_rec_ctx     (che_trk_rec_ctx),
      .che_trk_rec_sym     (che_trk_rec_sym),
      .trk_che_rec_gnt     (trk_che_rec_gnt),
      .trk_che_rec_window    (trk_che_rec_window)
  );

  // ------------------------------------------------------------------
  // Settings and bookkeeping
  string test_name;
  int seed;
  int jobs_total;
  int gnt_pct;
  int seq_pct;
  int re_pct;
  int eq_pct;
  real noise_sigma;
  real amp_min;
  real amp_max;
  int force_type;
  int force_cdm;
  int force_prg;
  int force_pattern;
  int force_layers;
  int force_dmrs;
  int slips_max;
  int force_group;
  bit colored;
  int force_mu;
  real truth_bound;
  int nbias[8];
  int unused_pct;
  int nrb_max;
  bit one_set;
  int coef_mode;
  int errors;
  int checks;
  int cycle;
  int last_progress;
  int skipped_noise;
  bit full_items;
  int show_items;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog: fails a run that stops making progress
  always @(posedge clk) begin
    if (cycle - last_progress > WATCHDOG) begin
      $display("ERROR: watchdog, no progress for %0d cycles at cycle %0d", WATCHDOG, cycle);
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR [%0d]: %s", cycle, what);
  endtask

  function automatic int sext(input int value, input int width);
    int v;
    v = value & ((1 << width) - 1);
    if (v >= (1 << (width - 1))) v -= (1 << width);
    return v;
  endfunction

  function automatic real pow2(input int e);
    real r;
    r = 1.0;
    if (e >= 0) for (int i = 0; i < e; i++) r = r * 2.0;
    else for (int i = 0; i < -e; i++) r = r / 2.0;
    return r;
  endfunction

  function automatic real abs_r(input real v);
    return (v < 0.0) ? -v : v;
  endfunction

  function automatic real gauss();
    real u1, u2;
    u1 = (real'($urandom_range(1, 1 << 30))) / real'(1 << 30);
    u2 = (real'($urandom_range(0, 1 << 30))) / real'(1 << 30);
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic real urand(input real lo, input real hi);
    return lo + (hi - lo) * (real'($urandom_range(0, 1 << 30)) / real'(1 << 30));
  endfunction

  // ------------------------------------------------------------------
  // Gold sequence of TS 38.211, bit by bit
  function automatic void gold(input bit [30:0] cinit, input int count, ref bit c[$]);
    bit x1[$];
    bit x2[$];
    int total;
    total = NC + count + 31;
    x1.delete();
    x2.delete();
    for (int i = 0; i < 31; i++) begin
      x1.push_back(i == 0);
      x2.push_back(cinit[i]);
    end
    for (int n = 0; n + 31 < total; n++) begin
      x1.push_back(x1[n+3] ^ x1[n]);
      x2.push_back(x2[n+3] ^ x2[n+2] ^ x2[n+1] ^ x2[n]);
    end
    c.delete();
    for (int n = 0; n < count; n++) c.push_back(x1[n+NC] ^ x2[n+NC]);
  endfunction

  // ------------------------------------------------------------------
  // Coefficient sets, Q1.10
  int coef[NCOEF];
  bit coef_identity[8][12];

  function automatic real cval(input int set, input int pos, input int t);
    return real'(coef[set*96+pos*8+t]) / 1024.0;
  endfunction

  // Sets 0 and 1 pass one tap, the others are a main tap with small side
  // taps, small random taps (coef_mode 1) or taps near full scale that
  // drive the output into saturation (coef_mode 2)
  task automatic make_coefficients();
    for (int set = 0; set < 8; set++) begin
      for (int pos = 0; pos < 12; pos++) begin
        int main_tap;
        main_tap = $urandom_range(0, 7);
        coef_identity[set][pos] = (set < 2);
        for (int t = 0; t < 8; t++) begin
          int v;
          if (set < 2) v = (t == main_tap) ? 1024 : 0;
          else if (coef_mode == 1) v = $urandom_range(0, 600) - 300;
          else if (coef_mode == 2)
            v = ($urandom_range(
                0, 1
            ) == 1) ? $urandom_range(
                1500, 2047
            ) : -$urandom_range(
                1500, 2048
            );
          else if (t == main_tap) v = 1024 - $urandom_range(0, 200);
          else v = $urandom_range(0, 300) - 150;
          coef[set*96+pos*8+t] = v;
        end
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Jobs and DMRS symbols. Pilot arrays are indexed (rx*2 + layer)*MAXPIL
  // + pilot, the layout of the estimate sets.
  localparam int NPV = 4 * MAXPIL;

  // Noise covariance of one RB group: R00, R11, Re and Im of R01
  class cov_c;
    real v[4];
    real b[4];
  endclass

  class dmrs_c;
    int sym;
    int set;
    int bslot;
    int expo[2];
    int pexp[2];
    int pexp_max;
    int npil;
    real pil_re[NPV];
    real pil_im[NPV];
    real pilc_re[NPV];
    real pilc_im[NPV];
    int m_re[NPV];
    int m_im[NPV];
    real st_re[NPV];
    real st_im[NPV];
    cov_c cov1[64];
    cov_c cov2[64];
    bit nv_skip[64];
    bit done;
    bit aborted;
    bit unused;
    real phase;
    real tau;
    // Window timing relative to the job's first DMRS symbol, and the 16-bit
    // word that tracking returns for it
    int rel;
    int win;
  endclass

  class job_c;
    int id;
    int ctx;
    int frame;
    int slot;
    int nrb;
    int crb0;
    int dtype;
    int mu;
    int layers;
    int port[2];
    int cdm;
    int nscid;
    int nid;
    int prg;
    int rbg;
    int wint;
    int wleft;
    int wright;
    bit alloc[RFL_RB_MAX];
    int pilots;
    int taps;
    int rb_base[RFL_RB_MAX];
    int seg_first_rb[RFL_RB_MAX];
    int seg_rbs[RFL_RB_MAX];
    int first_rb;
    int last_rb;
    int nalloc;
    real chan_re[2][2][RFL_SC_MAX];
    real chan_im[2][2][RFL_SC_MAX];
    dmrs_c dm[$];
    bit abort_job;
    int abort_delay;
    bit no_res;
    bit stream_abort;
    bit stream_done;
    bit unused;
    int nbias[8];
    real sigma[2];
    real rho_re;
    real rho_im;

    function int lambda(int l);
      return port[l] / 2;
    endfunction

    function int fft_size();
      return (mu == 1) ? 1024 : 2048;
    endfunction

    // Rotation that removes the timing record R of a symbol from pilot np of
    // RB r of layer l: -2 pi R (k - 6 NRB) / (256 N) at the pair's centre
    function real record_turn(int rec, int l, int r, int np);
      real kc;
      kc = (dtype == 0) ? real'(12 * r + 4 * np + 1 + lambda(l)) :
          real'(12 * r + 6 * np + 2 * lambda(l)) + 0.5;
      return -6.283185307179586 * real'(rec) * (kc - real'(6 * nrb)) / (256.0 * real'(fft_size()));
    endfunction

    // Twice the distance of pilot np of RB r of layer l from 6 NRB
    function int centre_distance2(int l, int r, int np);
      if (dtype == 0) return 2 * (12 * r + 4 * np + 1 + lambda(l)) - 12 * nrb;
      return 2 * (12 * r + 6 * np + 2 * lambda(l)) + 1 - 12 * nrb;
    endfunction

    // Subcarrier offset in the RB of layer l's pair n' and k'
    function int pilot_offset(int l, int np, int kp);
      if (dtype == 0) return 4 * np + 2 * kp + lambda(l);
      return 6 * np + kp + 2 * lambda(l);
    endfunction

    function bit boundary_before(int r);
      int c;
      c = crb0 + r;
      if (prg == 0) return (c % 2) == 0;
      if (prg == 1) return (c % 4) == 0;
      return 0;
    endfunction

    // Pilot numbering and segments
    function void setup();
      int j;
      pilots = (dtype == 0) ? 3 : 2;
      taps = (dtype == 0) ? 8 : 6;
      j = 0;
      first_rb = -1;
      last_rb = -1;
      nalloc = 0;
      for (int r = 0; r < nrb; r++) begin
        rb_base[r] = j;
        if (alloc[r]) begin
          if (first_rb < 0) first_rb = r;
          last_rb = r;
          nalloc++;
          if (r > 0 && alloc[r-1] && !boundary_before(r)) seg_first_rb[r] = seg_first_rb[r-1];
          else seg_first_rb[r] = r;
          j += pilots;
        end
      end
      for (int r = nrb - 1; r >= 0; r--) begin
        if (!alloc[r]) continue;
        if (r < nrb - 1 && alloc[r+1] && !boundary_before(r + 1)) seg_rbs[r] = seg_rbs[r+1];
        else seg_rbs[r] = r - seg_first_rb[r] + 1;
      end
    endfunction

    // Window of an allocated RB: first pilot, usable count and set
    function void window(int r, output int s, output int m_total, output int wset);
      int q, qn, seg_base;
      q = r - seg_first_rb[r];
      qn = seg_rbs[r];
      m_total = pilots * qn;
      s = pilots * q - 2;
      if (s > ((m_total - taps > 0) ? m_total - taps : 0))
        s = (m_total - taps > 0) ? m_total - taps : 0;
      if (s < 0) s = 0;
      seg_base = rb_base[seg_first_rb[r]];
      s = seg_base + s;
      m_total = seg_base + m_total;
      if (q == 0) wset = wleft;
      else if (q == qn - 1) wset = wright;
      else wset = wint;
    endfunction

    function logic [RFL_D_W-1:0] desc();
      logic [RFL_D_W-1:0] d;
      d = '0;
      d[RFL_D_SLOT_LSB+:RFL_SLOT_W] = slot[RFL_SLOT_W-1:0];
      d[RFL_D_FRAME_LSB+:RFL_FRAME_W] = frame[RFL_FRAME_W-1:0];
      foreach (dm[k]) d[RFL_D_DMSYM_LSB+dm[k].sym] = 1'b1;
      d[RFL_D_PDSCH_BIT] = 1'b1;
      d[RFL_D_NRB_LSB+:RFL_RB_W] = nrb[RFL_RB_W-1:0];
      d[RFL_D_CRB0_LSB+:RFL_CRB_W] = crb0[RFL_CRB_W-1:0];
      for (int r = 0; r < RFL_RB_MAX; r++) d[RFL_D_ALLOC_LSB+r] = alloc[r];
      d[RFL_D_DMTYPE_BIT] = dtype[0];
      d[RFL_D_MU_BIT] = mu[0];
      d[RFL_D_LAYERS_BIT] = (layers == 2);
      d[RFL_D_PORT0_LSB+:3] = port[0][2:0];
      d[RFL_D_PORT1_LSB+:3] = port[1][2:0];
      d[RFL_D_CDM_LSB+:2] = cdm[1:0];
      d[RFL_D_NSCID_BIT] = nscid[0];
      d[RFL_D_NID_LSB+:16] = nid[15:0];
      d[RFL_D_PRG_LSB+:2] = prg[1:0];
      d[RFL_D_RBG_LSB+:RFL_D_RBG_W] = rbg[RFL_D_RBG_W-1:0];
      d[RFL_D_WIN_LSB+:3] = wint[2:0];
      d[RFL_D_WLEFT_LSB+:3] = wleft[2:0];
      d[RFL_D_WRIGHT_LSB+:3] = wright[2:0];
      return d;
    endfunction
  endclass

  job_c jobs[$];

  // ------------------------------------------------------------------
  // RE buffer model and its read port (2-cycle latency, random grants)
  int ybuf_i[NSLOT][2][RFL_SC_MAX];
  int ybuf_q[NSLOT][2][RFL_SC_MAX];
  logic [RFL_CPLX_W-1:0] rb_pipe1;
  logic [RFL_CPLX_W-1:0] rb_pipe2;
  logic rb_v1;
  logic rb_v2;
  int rb_reads;
  int rb_slot_expect;
  int rb_nsc_expect;

  always @(posedge clk) begin
    seed_process(1);
    if (!rst_n || srst) begin
      rb_v1 <= 1'b0;
      rb_v2 <= 1'b0;
      buf_rb_gnt <= 1'b0;
    end else begin
      buf_rb_gnt <= ($urandom_range(0, 99) < gnt_pct);
      rb_v1 <= che_rb_req && buf_rb_gnt;
      if (che_rb_req && buf_rb_gnt) begin
        rb_reads++;
        if (che_rb_slot != rb_slot_expect[1:0])
          fail($sformatf("read of slot %0d, job slot %0d", che_rb_slot, rb_slot_expect));
        if (int'(che_rb_sc) >= rb_nsc_expect)
          fail($sformatf("read of subcarrier %0d outside the carrier", che_rb_sc));
        rb_pipe1 <= {
          ybuf_q[che_rb_slot][che_rb_ant][che_rb_sc][11:0],
          ybuf_i[che_rb_slot][che_rb_ant][che_rb_sc][11:0]
        };
      end
      rb_v2 <= rb_v1;
      rb_pipe2 <= rb_pipe1;
    end
  end

  assign buf_rb_rvalid = rb_v2;
  assign buf_rb_rdata  = rb_pipe2;

  // ------------------------------------------------------------------
  // Estimate set RAMs and who may use them
  localparam int SET_FREE = 0;
  localparam int SET_DMRS = 1;
  localparam int SET_READY = 2;
  logic [RFL_CPLX_W-1:0] est_mem[NSET][RFL_EST_DEPTH];
  logic [RFL_CPLX_W-1:0] est_rdata[NSET];
  int set_state[NSET];
  int set_writes[NSET];
  int ready_reads;
  int window_reads;
  bit win_model_valid;
  int win_model_low;
  int win_model_loaded;

  always @(posedge clk) begin
    for (int s = 0; s < NSET; s++) begin
      if (rst_n && che_es_en[s]) begin
        int addr;
        addr = int'(che_es_addr[s*RFL_EST_AW+:RFL_EST_AW]);
        if (addr >= RFL_EST_DEPTH) fail($sformatf("estimate address %0d out of range", addr));
        else if (che_es_we[s]) begin
          if (set_state[s] != SET_DMRS)
            fail($sformatf("write to set %0d in state %0d", s, set_state[s]));
          est_mem[s][addr] <= che_es_wdata[s*RFL_CPLX_W+:RFL_CPLX_W];
          set_writes[s]++;
        end else begin
          if (set_state[s] == SET_FREE) fail($sformatf("read of free set %0d", s));
          if (set_state[s] == SET_READY) ready_reads++;
          est_rdata[s] <= est_mem[s][addr];
        end
      end
    end
  end

  assign buf_es_rdata = {est_rdata[1], est_rdata[0]};

  // ------------------------------------------------------------------
  // Sequence generator model
  logic [30:0] seq_cinit_expect;
  int seq_start_expect;
  int seq_words_expect;
  bit seq_expect_valid;
  int seq_requests;
  bit seq_active;
  int seq_left;
  int seq_pos;
  bit seq_bits[$];
  logic [23:0] seq_word_next;

  always @(posedge clk) begin
    seed_process(2);
    if (!rst_n || srst) begin
      seq_req_ready <= 1'b0;
      seq_out_valid <= 1'b0;
      seq_out_last <= 1'b0;
      seq_active <= 1'b0;
    end else begin
      seq_req_ready <= !seq_active && ($urandom_range(0, 99) < seq_pct);
      if (che_seq_req_valid && seq_req_ready) begin
        seq_requests++;
        checks++;
        if (!seq_expect_valid) fail("sequence request without a DMRS job");
        if (che_seq_req_cinit != seq_cinit_expect || int'(che_seq_req_start) != seq_start_expect ||
            int'(che_seq_req_words) != seq_words_expect)
          fail($sformatf(
               "sequence request cinit %h start %0d words %0d, expected %h %0d %0d",
               che_seq_req_cinit,
               che_seq_req_start,
               che_seq_req_words,
               seq_cinit_expect,
               seq_start_expect,
               seq_words_expect
               ));
        gold(che_seq_req_cinit, int'(che_seq_req_start) + 24 * int'(che_seq_req_words), seq_bits);
        seq_active <= (che_seq_req_words != 0);
        seq_left <= int'(che_seq_req_words);
        seq_pos <= int'(che_seq_req_start);
        seq_req_ready <= 1'b0;
      end
      if (seq_out_valid && che_seq_out_ready) begin
        seq_out_valid <= 1'b0;
        seq_out_last  <= 1'b0;
        if (seq_out_last) seq_active <= 1'b0;
      end else if (seq_active && !seq_out_valid && seq_left > 0 && $urandom_range(
              0, 99
          ) < seq_pct) begin
        for (int i = 0; i < 24; i++) seq_word_next[i] = seq_bits[seq_pos+i];
        seq_out_data <= seq_word_next;
        seq_out_valid <= 1'b1;
        seq_out_last <= (seq_left == 1);
        seq_left <= seq_left - 1;
        seq_pos <= seq_pos + 24;
      end
    end
  end

  // ------------------------------------------------------------------
  // RE stream items, their expectations, driver and sink
  class item_c;
    bit kind;
    bit abort;
    bit last;
    int ctx;
    int sym;
    int sc;
    int set;
    bit set_last;
    int yi0;
    int yq0;
    int yi1;
    int yq1;
    int e0;
    int e1;
    int layers;
    int dsym;
    // Expected channel per rx*2 + layer: from the model pilots (1) and from
    // the stored pilots (2), with the bound of the first
    real h1_re[4];
    real h1_im[4];
    real b1[4];
    real h2_re[4];
    real h2_im[4];
    int pexp_max;
    bit exact;
    cov_c cov1;
    cov_c cov2;
    bit nv_skip;
  endclass

  item_c drive_q[$];
  item_c expect_q[$];
  item_c cur;
  bit cur_valid;
  int items_sent;
  int items_checked;
  int res_checked;
  int set_last_sent[NSET];
  int frees_seen[NSET];
  int first_take_cycle;
  bit measure_arm;
  int last_out_cycle;

  always @(posedge clk) begin
    seed_process(3);
    if (!rst_n || srst) begin
      buf_re_valid <= 1'b0;
      cur_valid <= 1'b0;
    end else begin
      if (buf_re_valid && che_re_ready) begin
        expect_q.push_back(cur);
        items_sent++;
        if (measure_arm) begin
          first_take_cycle = cycle;
          measure_arm = 1'b0;
        end
        if (cur.set_last) set_last_sent[cur.set]++;
        last_progress = cycle;
      end
      if ((!buf_re_valid || che_re_ready) && drive_q.size() > 0 && $urandom_range(
              0, 99
          ) < re_pct) begin
        item_c it;
        it = drive_q.pop_front();
        cur <= it;
        buf_re_valid <= 1'b1;
        buf_re_kind <= it.kind;
        buf_re_abort <= it.abort;
        buf_re_last <= it.last;
        buf_re_ctx <= it.ctx[0];
        buf_re_sym <= it.sym[3:0];
        buf_re_sc <= it.sc[10:0];
        buf_re_set <= it.set[0];
        buf_re_set_last <= it.set_last;
        buf_re_y0 <= {it.yq0[11:0], it.yi0[11:0]};
        buf_re_y1 <= {it.yq1[11:0], it.yi1[11:0]};
        buf_re_exp0 <= it.e0[3:0];
        buf_re_exp1 <= it.e1[3:0];
      end else if (buf_re_valid && che_re_ready) begin
        buf_re_valid <= 1'b0;
      end
    end
  end

  // Check one estimate against both expectations
  task automatic check_h(input item_c e, input int v, input logic [31:0] h, input int hexp);
    real got_re, got_im, lsb, d2;
    int hi, hq;
    hi = sext(int'(h[15:0]), 16);
    hq = sext(int'(h[31:16]), 16);
    lsb = pow2(hexp);
    got_re = real'(hi) * lsb;
    got_im = real'(hq) * lsb;
    checks += 3;
    if (hexp > e.pexp_max - 2)
      fail($sformatf("hexp %0d coarser than pilot exponent %0d allows", hexp, e.pexp_max));
    if (abs_r(
            got_re - e.h1_re[v]
        ) > e.b1[v] + 0.5 * lsb || abs_r(
            got_im - e.h1_im[v]
        ) > e.b1[v] + 0.5 * lsb)
      fail($sformatf(
           "sym %0d sc %0d rx %0d layer %0d: H (%f,%f) model (%f,%f) bound %f",
           e.sym,
           e.sc,
           v / 2,
           v % 2,
           got_re,
           got_im,
           e.h1_re[v],
           e.h1_im[v],
           e.b1[v] + 0.5 * lsb
           ));
    d2 = abs_r(got_re - e.h2_re[v]);
    if (d2 > 0.5 * lsb * 1.000001 || abs_r(got_im - e.h2_im[v]) > 0.5 * lsb * 1.000001)
      fail($sformatf(
           "sym %0d sc %0d rx %0d layer %0d: H (%f,%f) from stored pilots (%f,%f) lsb %f",
           e.sym,
           e.sc,
           v / 2,
           v % 2,
           got_re,
           got_im,
           e.h2_re[v],
           e.h2_im[v],
           lsb
           ));
    if (e.exact && (got_re != e.h2_re[v] || got_im != e.h2_im[v]))
      fail($sformatf(
           "sym %0d sc %0d rx %0d layer %0d: identity taps not exact (%f,%f) vs (%f,%f)",
           e.sym,
           e.sc,
           v / 2,
           v % 2,
           got_re,
           got_im,
           e.h2_re[v],
           e.h2_im[v]
           ));
  endtask

  // Check the noise terms against both expectations. The noise word
  // saturates at its largest exponent with R01 cleared.
  real ratio_sum;
  int  ratio_n;

  task automatic check_noise(input item_c e);
    real got[4];
    real nv, lsb, big1, big2;
    int nexp;
    string names[4];
    names = '{"R00", "R11", "Re R01", "Im R01"};
    nexp = sext(int'(che_eq_nexp), RFL_NEXP_W);
    lsb = pow2(nexp);
    got[0] = real'(che_eq_r00) * lsb;
    got[1] = real'(che_eq_r11) * lsb;
    got[2] = real'(sext(int'(che_eq_r01[15:0]), 16)) * lsb;
    got[3] = real'(sext(int'(che_eq_r01[31:16]), 16)) * lsb;
    nv = real'(che_eq_nvar) * lsb;
    checks += 4;
    if (che_eq_nvar[15] || che_eq_r00[15] || che_eq_r11[15]) fail("noise mantissa with bit 15 set");
    if (che_eq_r01[1:0] != 2'b00 || che_eq_r01[17:16] != 2'b00) fail("R01 below its four-LSB step");
    if (che_eq_r00 == 0 && che_eq_r11 == 0 && nexp != 0) fail("zero noise with a nonzero exponent");
    if (int'(che_eq_nvar) != (int'(che_eq_r00) + int'(che_eq_r11)) / 2)
      fail($sformatf(
           "nvar %0d is not (R00 + R11)/2 of %0d and %0d", che_eq_nvar, che_eq_r00, che_eq_r11));
    big1 = (e.cov1.v[0] > e.cov1.v[1]) ? e.cov1.v[0] : e.cov1.v[1];
    big2 = (e.cov2.v[0] > e.cov2.v[1]) ? e.cov2.v[0] : e.cov2.v[1];
    // Ratio of the block's diagonal terms to those of the unrounded model
    // pilots, which shows what the 12-bit pilot words add
    for (int t = 0; t < 2; t++)
      if (e.cov1.v[t] > 0.0) begin
        ratio_sum += got[t] / e.cov1.v[t];
        ratio_n++;
      end
    if (big2 > nv_max) begin
      checks++;
      if (che_eq_r00 != 16'h7fff || che_eq_r11 != 16'h7fff || che_eq_r01 != 0 || nexp != 31)
        fail($sformatf("sym %0d sc %0d: noise above the range not saturated", e.sym, e.sc));
      return;
    end
    for (int t = 0; t < 4; t++) begin
      if (abs_r(got[t] - e.cov1.v[t]) > e.cov1.b[t])
        fail($sformatf(
             "sym %0d sc %0d: %s %g, model %g bound %g",
             e.sym,
             e.sc,
             names[t],
             got[t],
             e.cov1.v[t],
             e.cov1.b[t]
             ));
      if (abs_r(got[t] - e.cov2.v[t]) > e.cov2.b[t])
        fail($sformatf(
             "sym %0d sc %0d: %s %g, from stored pilots %g bound %g",
             e.sym,
             e.sc,
             names[t],
             got[t],
             e.cov2.v[t],
             e.cov2.b[t]
             ));
    end
    if (abs_r(nv - 0.5 * (e.cov2.v[0] + e.cov2.v[1])) > 0.5 * (e.cov2.b[0] + e.cov2.b[1]) + lsb)
      fail($sformatf(
           "sym %0d sc %0d: noise variance %g, from stored pilots %g",
           e.sym,
           e.sc,
           nv,
           0.5 * (e.cov2.v[0] + e.cov2.v[1])
           ));
    if (res_checked <= show_items)
      $display(
          "  sym %0d sc %4d: R00 %g R11 %g R01 (%g,%g), model %g %g (%g,%g)",
          e.sym,
          e.sc,
          got[0],
          got[1],
          got[2],
          got[3],
          e.cov1.v[0],
          e.cov1.v[1],
          e.cov1.v[2],
          e.cov1.v[3]
      );
    if (big1 < 0.0) fail("negative model noise");
  endtask

  always @(posedge clk) begin
    seed_process(4);
    if (!rst_n || srst) begin
      eq_che_ready <= 1'b0;
    end else begin
      eq_che_ready <= ($urandom_range(0, 99) < eq_pct);
      if (che_eq_valid && eq_che_ready) begin
        item_c e;
        last_progress  = cycle;
        last_out_cycle = cycle;
        if (expect_q.size() == 0) begin
          fail("output item with none expected");
        end else begin
          e = expect_q.pop_front();
          items_checked++;
          checks++;
          if (che_eq_kind != e.kind || che_eq_abort != e.abort || che_eq_last != e.last || int'(che_eq_ctx) != e.ctx ||
              int'(che_eq_sym) != e.sym || int'(che_eq_sc) != e.sc ||
              che_eq_y0 != {e.yq0[11:0], e.yi0[11:0]} || che_eq_y1 != {e.yq1[11:0], e.yi1[11:0]} ||
              int'(che_eq_yexp0) != e.e0 || int'(che_eq_yexp1) != e.e1)
            fail($sformatf(
                 "pass-through fields differ: sym %0d sc %0d kind %0d, got sym %0d sc %0d kind %0d",
                 e.sym,
                 e.sc,
                 e.kind,
                 che_eq_sym,
                 che_eq_sc,
                 che_eq_kind
                 ));
          if (e.kind == 1'b0) begin
            int hexp;
            hexp = sext(int'(che_eq_hexp), RFL_HEXP_W);
            check_h(e, 0, che_eq_h0, hexp);
            check_h(e, 2, che_eq_h1, hexp);
            if (e.layers == 2) begin
              check_h(e, 1, che_eq_h2, hexp);
              check_h(e, 3, che_eq_h3, hexp);
            end else begin
              checks++;
              if (che_eq_h2 != 0 || che_eq_h3 != 0) fail("layer 1 estimate on a one-layer job");
            end
            checks++;
            if (int'(che_eq_dsym) != e.dsym)
              fail($sformatf(
                   "sym %0d sc %0d: DMRS symbol %0d, expected %0d", e.sym, e.sc, che_eq_dsym, e.dsym
                   ));
            res_checked++;
            if (res_checked <= show_items)
              $display(
                  "  sym %0d sc %4d: h0 (%0d,%0d)*2^%0d model (%0.1f,%0.1f) stored (%0.1f,%0.1f)",
                  e.sym,
                  e.sc,
                  sext(
                      int'(che_eq_h0[15:0]), 16
                  ),
                  sext(
                      int'(che_eq_h0[31:16]), 16
                  ),
                  hexp,
                  e.h1_re[0],
                  e.h1_im[0],
                  e.h2_re[0],
                  e.h2_im[0]
              );
            if (e.nv_skip) skipped_noise++;
            else check_noise(e);
          end
        end
      end
    end
  end

  // Debug trace of the covariance terms
  bit debug_noise;

  always @(posedge clk) begin
    if (debug_noise && u_dut.fir_cov_valid)
      $display(
          "[%0d]   DUT covariance group %0d rbend %0d class %0d: %0d %0d %0d %0d",
          cycle,
          u_dut.fir_cov_group,
          u_dut.fir_cov_rbend,
          u_dut.fir_cov_class,
          u_dut.fir_cov_r00,
          u_dut.fir_cov_r11,
          $signed(
              u_dut.fir_cov_re
          ),
          $signed(
              u_dut.fir_cov_im
          )
      );
    if (debug_noise && u_dut.u_fir.take_sm)
      $display(
          "[%0d]   DUT smoothing request start %0d taps %0d coef %0d self %0d mask %0d group %0d",
          cycle,
          u_dut.sm_req_start,
          u_dut.sm_req_taps,
          u_dut.sm_req_coef,
          u_dut.sm_req_self,
          u_dut.sm_req_mask,
          u_dut.sm_req_group
      );
    if (debug_noise && u_dut.u_noise.push)
      $display(
          "[%0d] DUT group %0d rbs %0d sums %0d %0d %0d %0d",
          cycle,
          u_dut.u_noise.grp_group,
          u_dut.u_noise.grp_nrb,
          u_dut.u_noise.grp_r00,
          u_dut.u_noise.grp_r11,
          u_dut.u_noise.grp_re,
          u_dut.u_noise.grp_im
      );
  end

  // Set frees and job completions
  int dones_seen;

  always @(posedge clk) begin
    if (rst_n && !srst) begin
      if (che_set_free) begin
        int s;
        s = int'(che_set_free_id);
        frees_seen[s]++;
        checks++;
        if (set_state[s] != SET_READY)
          fail($sformatf("free of set %0d in state %0d", s, set_state[s]));
        if (frees_seen[s] > set_last_sent[s])
          fail($sformatf("free of set %0d before its last item", s));
        set_state[s] = SET_FREE;
      end
      if (che_buf_done) dones_seen++;
    end
  end

  // ------------------------------------------------------------------
  // Register port for the coefficients
  task automatic coef_write(input int addr, input int value);
    @(posedge clk);
    ctl_wcoef_we <= 1'b1;
    ctl_wcoef_addr <= addr[9:0];
    ctl_wcoef_wdata <= value[11:0];
    @(posedge clk);
    ctl_wcoef_we <= 1'b0;
  endtask

  task automatic coef_read_check(input int addr);
    int waited;
    @(posedge clk);
    ctl_wcoef_re   <= 1'b1;
    ctl_wcoef_addr <= addr[9:0];
    @(posedge clk);
    ctl_wcoef_re <= 1'b0;
    waited = 0;
    while (!che_wcoef_rvalid && waited < 10) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (!che_wcoef_rvalid) fail($sformatf("coefficient read of %0d not answered", addr));
    else if (sext(int'(che_wcoef_rdata), 12) != coef[addr])
      fail($sformatf(
           "coefficient %0d reads %0d, wrote %0d", addr, sext(int'(che_wcoef_rdata), 12), coef[addr]
           ));
  endtask

  bit coef_poke_en;
  bit coef_poke_busy;

  task automatic load_coefficients();
    bit poke_was;
    poke_was = coef_poke_en;
    coef_poke_en = 1'b0;
    while (coef_poke_busy) @(posedge clk);
    make_coefficients();
    for (int a = 0; a < NCOEF; a++) coef_write(a, coef[a]);
    for (int a = 0; a < NCOEF; a += 1 + $urandom_range(0, 6)) coef_read_check(a);
    $display("[%0d] coefficients written and read back", cycle);
    coef_poke_en = poke_was;
  endtask

  // Reads in the middle of traffic steal cycles from the filter bank

  initial begin
    seed_process(5);
    wait (rst_n === 1'b1);
    forever begin
      repeat ($urandom_range(50, 400)) @(posedge clk);
      if (coef_poke_en && !srst && rst_n) begin
        coef_poke_busy = 1'b1;
        coef_read_check($urandom_range(0, NCOEF - 1));
        coef_poke_busy = 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Random jobs
  function automatic job_c new_job(input int id);
    job_c j;
    int   pattern;
    int   g0;
    bit   same;
    j = new();
    j.id = id;
    j.ctx = id % 2;
    j.slot = id % 20;
    j.frame = id / 20;
    j.dtype = (force_type >= 0) ? force_type : $urandom_range(0, 1);
    j.mu = force_mu;
    j.cdm = (force_cdm > 0) ? force_cdm : $urandom_range(1, (j.dtype == 0) ? 2 : 3);
    j.layers = (force_layers > 0) ? force_layers : $urandom_range(1, 2);
    g0 = $urandom_range(0, j.cdm - 1);
    j.port[0] = 2 * g0 + $urandom_range(0, 1);
    same = (force_group == 1) ? 1'b1 : (force_group == 2) ? 1'b0 : 1'($urandom_range(0, 1));
    if (!same && j.cdm == 1) same = 1'b1;
    if (j.layers == 2 && same) begin
      j.port[1] = j.port[0] ^ 1;
    end else if (j.layers == 2) begin
      int g1;
      do g1 = $urandom_range(0, j.cdm - 1); while (g1 == g0);
      j.port[1] = 2 * g1 + $urandom_range(0, 1);
    end else begin
      // A one-layer job carries an unused PORT1 that must be ignored
      j.port[1] = $urandom_range(0, 7);
    end
    j.nscid = $urandom_range(0, 1);
    j.nid = $urandom_range(0, 65535);
    j.prg = (force_prg >= 0) ? force_prg : $urandom_range(0, 2);
    j.rbg = $urandom_range(2, 16);
    j.wint = $urandom_range(0, 7);
    j.wleft = $urandom_range(0, 7);
    j.wright = $urandom_range(0, 7);
    j.nrb = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 24) : $urandom_range(24, RFL_RB_MAX);
    if (j.nrb > nrb_max) j.nrb = $urandom_range(1, nrb_max);
    j.crb0 = $urandom_range(0, 274 - j.nrb);
    foreach (j.alloc[r]) j.alloc[r] = 1'b0;
    pattern = (force_pattern >= 0) ? force_pattern : $urandom_range(0, 6);
    case (pattern)
      0: for (int r = 0; r < j.nrb; r++) j.alloc[r] = 1'b1;
      1: begin
        int a, b;
        a = $urandom_range(0, j.nrb - 1);
        b = $urandom_range(a, j.nrb - 1);
        for (int r = a; r <= b; r++) j.alloc[r] = 1'b1;
      end
      2: for (int r = 0; r < j.nrb; r++) j.alloc[r] = ($urandom_range(0, 99) < 70);
      3: begin
        int r;
        r = 0;
        while (r < j.nrb) begin
          int run;
          run = $urandom_range(1, 6);
          for (int k = 0; k < run && r < j.nrb; k++) begin
            j.alloc[r] = 1'b1;
            r++;
          end
          r += $urandom_range(1, 3);
        end
      end
      4:
      for (int r = 0; r < j.nrb; r++)
      j.alloc[r] = (r == 0 || r == j.nrb - 1 || $urandom_range(0, 99) < 50);
      5: for (int r = 0; r < j.nrb; r++) j.alloc[r] = (r % 2 == 0);
      default: for (int r = 0; r < j.nrb; r++) j.alloc[r] = (r % 3 != 2);
    endcase
    j.alloc[$urandom_range(0, j.nrb-1)] = 1'b1;
    j.setup();
    // Noise of antenna 1: other power and correlated with antenna 0
    j.sigma[0] = noise_sigma;
    j.sigma[1] = noise_sigma;
    j.rho_re   = 0.0;
    j.rho_im   = 0.0;
    if (colored) begin
      real mag, ang;
      j.sigma[1] = noise_sigma * urand(0.4, 2.0);
      mag = urand(0.0, 0.9);
      ang = urand(0.0, 6.283185307179586);
      j.rho_re = mag * $cos(ang);
      j.rho_im = mag * $sin(ang);
    end
    return j;
  endfunction

  // Channel per PRG and layer, so that a pilot taken across a boundary
  // shows
  function automatic void make_channel(job_c j);
    real amp[2][2], ph[2][2], slope[2][2];
    int last_group;
    last_group = -1;
    for (int k = 0; k < 12 * j.nrb; k++) begin
      int crb, group;
      crb   = j.crb0 + k / 12;
      group = (j.prg == 0) ? crb / 2 : (j.prg == 1) ? crb / 4 : 0;
      if (group != last_group) begin
        for (int rx = 0; rx < 2; rx++)
        for (int l = 0; l < 2; l++) begin
          amp[rx][l] = urand(amp_min, amp_max);
          ph[rx][l] = urand(0.0, 6.283185307179586);
          slope[rx][l] = urand(-0.05, 0.05);
        end
        last_group = group;
      end
      for (int rx = 0; rx < 2; rx++)
      for (int l = 0; l < 2; l++) begin
        real a;
        a = ph[rx][l] + slope[rx][l] * real'(k);
        j.chan_re[rx][l][k] = amp[rx][l] * $cos(a);
        j.chan_im[rx][l][k] = amp[rx][l] * $sin(a);
      end
    end
  endfunction

  function automatic int clamp12(input real v);
    int x;
    x = (v >= 0.0) ? int'(v + 0.5) : -int'(-v + 0.5);
    if (x > 2047) x = 2047;
    if (x < -2048) x = -2048;
    return x;
  endfunction

  // Fill a buffer slot with the DMRS symbol and model the pilots
  real clean_re[2][RFL_SC_MAX];
  real clean_im[2][RFL_SC_MAX];
  bit clean_use[RFL_SC_MAX];

  task automatic build_dmrs(job_c j, dmrs_c d);
    bit c[$];
    bit [63:0] big;
    bit [30:0] cinit;
    real beta;
    int nbits;
    real root;
    big = (64'd1 << 17) * 64'(14 * j.slot + d.sym + 1) * 64'(2 * j.nid + 1) + 64'(2 * j.nid + j.nscid);
    cinit = big[30:0];
    nbits = 4 * j.pilots * (j.crb0 + j.nrb) + 8;
    gold(cinit, nbits, c);
    beta = $sqrt(real'(j.cdm));
    root = $sqrt(1.0 - j.rho_re * j.rho_re - j.rho_im * j.rho_im);

    // Noise-like fill, then the DMRS REs of every port in use
    for (int rx = 0; rx < 2; rx++)
      for (int k = 0; k < RFL_SC_MAX; k++) begin
        ybuf_i[d.bslot][rx][k] = $urandom_range(0, 1600) - 800;
        ybuf_q[d.bslot][rx][k] = $urandom_range(0, 1600) - 800;
        clean_re[rx][k] = 0.0;
        clean_im[rx][k] = 0.0;
        clean_use[k] = 1'b0;
      end
    for (int r = 0; r < j.nrb; r++) begin
      if (!j.alloc[r]) continue;
      for (int np = 0; np < j.pilots; np++) begin
        int n;
        n = j.pilots * (j.crb0 + r) + np;
        for (int l = 0; l < j.layers; l++)
        for (int kp = 0; kp < 2; kp++) begin
          int k, m;
          real wf, r_re, r_im, rot;
          k = 12 * r + j.pilot_offset(l, np, kp);
          m = 2 * n + kp;
          wf = (j.port[l] % 2 == 1 && kp == 1) ? -1.0 : 1.0;
          r_re = (1.0 - 2.0 * real'(c[2*m])) / SQRT2;
          r_im = (1.0 - 2.0 * real'(c[2*m+1])) / SQRT2;
          clean_use[k] = 1'b1;
          // Common phase and timing offset of this DMRS symbol
          rot = d.phase + 6.283185307179586 * d.tau * real'(k) / real'(j.fft_size());
          for (int rx = 0; rx < 2; rx++) begin
            real c_re, c_im;
            c_re = j.chan_re[rx][l][k] * $cos(rot) - j.chan_im[rx][l][k] * $sin(rot);
            c_im = j.chan_re[rx][l][k] * $sin(rot) + j.chan_im[rx][l][k] * $cos(rot);
            clean_re[rx][k] += wf * beta * (c_re * r_re - c_im * r_im);
            clean_im[rx][k] += wf * beta * (c_re * r_im + c_im * r_re);
          end
        end
      end
    end
    for (int k = 0; k < RFL_SC_MAX; k++) begin
      real g0r, g0i, g1r, g1i, n1r, n1i;
      if (!clean_use[k]) continue;
      g0r = gauss();
      g0i = gauss();
      g1r = gauss();
      g1i = gauss();
      n1r = j.rho_re * g0r - j.rho_im * g0i + root * g1r;
      n1i = j.rho_re * g0i + j.rho_im * g0r + root * g1i;
      ybuf_i[d.bslot][0][k] = clamp12(clean_re[0][k] + j.sigma[0] * g0r);
      ybuf_q[d.bslot][0][k] = clamp12(clean_im[0][k] + j.sigma[0] * g0i);
      ybuf_i[d.bslot][1][k] = clamp12(clean_re[1][k] + j.sigma[1] * n1r);
      ybuf_q[d.bslot][1][k] = clamp12(clean_im[1][k] + j.sigma[1] * n1i);
    end

    // Despread each port in FFT units from the stored integers
    d.npil = 0;
    for (int r = 0; r < j.nrb; r++) begin
      if (!j.alloc[r]) continue;
      for (int np = 0; np < j.pilots; np++) begin
        int n;
        n = j.pilots * (j.crb0 + r) + np;
        for (int l = 0; l < j.layers; l++)
        for (int rx = 0; rx < 2; rx++) begin
          real acc_re, acc_im, scale;
          acc_re = 0.0;
          acc_im = 0.0;
          scale  = pow2(d.expo[rx]);
          for (int kp = 0; kp < 2; kp++) begin
            int k, m;
            real wf, r_re, r_im, y_re, y_im;
            k = 12 * r + j.pilot_offset(l, np, kp);
            m = 2 * n + kp;
            wf = (j.port[l] % 2 == 1 && kp == 1) ? -1.0 : 1.0;
            r_re = (1.0 - 2.0 * real'(c[2*m])) / SQRT2;
            r_im = (1.0 - 2.0 * real'(c[2*m+1])) / SQRT2;
            y_re = real'(ybuf_i[d.bslot][rx][k]) * scale;
            y_im = real'(ybuf_q[d.bslot][rx][k]) * scale;
            acc_re += wf * (r_re * y_re + r_im * y_im);
            acc_im += wf * (r_re * y_im - r_im * y_re);
          end
          // Pilot of the PDSCH channel: h / beta
          d.pil_re[(rx*2+l)*MAXPIL+d.npil] = 0.5 * acc_re / beta;
          d.pil_im[(rx*2+l)*MAXPIL+d.npil] = 0.5 * acc_im / beta;
        end
        d.npil++;
      end
    end
  endtask

  // Interpolated estimate of RB r at position pos for value v = rx*2 +
  // layer, from the model pilots or from the stored ones
  function automatic void interp_at(job_c j, dmrs_c d, bit stored, int r, int pos, int v,
                                    output real h_re, output real h_im, output real csum,
                                    output bit ident);
    int s, m_total, wset;
    j.window(r, s, m_total, wset);
    h_re = 0.0;
    h_im = 0.0;
    csum = 0.0;
    for (int t = 0; t < j.taps && s + t < m_total; t++) begin
      real cv;
      cv = cval(wset, pos, t);
      if (stored) begin
        h_re += cv * d.st_re[v*MAXPIL+s+t];
        h_im += cv * d.st_im[v*MAXPIL+s+t];
      end else begin
        h_re += cv * d.pilc_re[v*MAXPIL+s+t];
        h_im += cv * d.pilc_im[v*MAXPIL+s+t];
      end
      csum += abs_r(cv);
    end
    ident = coef_identity[wset][pos];
  endfunction

  // Stored pilots as reals and the noise covariance per RB group, R =
  // n * mean of b(n) e e^H over the group's pilots and layers
  task automatic model_after_done(job_c j, dmrs_c d);
    real sum1[64][4], sum2[64][4], err1[64][4], err2[64][4], cnt[64], big;
    int ngroups;
    d.pexp_max = (d.pexp[0] > d.pexp[1]) ? d.pexp[0] : d.pexp[1];
    for (int v = 0; v < 4; v++) begin
      int rx;
      rx = v / 2;
      if (v % 2 >= j.layers) continue;
      for (int p = 0; p < d.npil; p++) begin
        logic [23:0] w;
        real lsb, ex_re, ex_im, bound;
        w = est_mem[d.set][v*MAXPIL+p];
        d.m_re[v*MAXPIL+p] = sext(int'(w[11:0]), 12);
        d.m_im[v*MAXPIL+p] = sext(int'(w[23:12]), 12);
        lsb = pow2(d.pexp[rx]);
        d.st_re[v*MAXPIL+p] = real'(d.m_re[v*MAXPIL+p]) * lsb;
        d.st_im[v*MAXPIL+p] = real'(d.m_im[v*MAXPIL+p]) * lsb;
        // Pilot: rounding plus the power-offset constant, saturated
        ex_re = d.pil_re[v*MAXPIL+p] / lsb;
        ex_im = d.pil_im[v*MAXPIL+p] / lsb;
        if (ex_re > 2047.0) ex_re = 2047.0;
        if (ex_re < -2048.0) ex_re = -2048.0;
        if (ex_im > 2047.0) ex_im = 2047.0;
        if (ex_im < -2048.0) ex_im = -2048.0;
        d.pilc_re[v*MAXPIL+p] = ex_re * lsb;
        d.pilc_im[v*MAXPIL+p] = ex_im * lsb;
        bound = 0.5 + 2.5e-4 * (abs_r(ex_re) + abs_r(ex_im)) + 1e-6;
        checks += 2;
        if (abs_r(
                real'(d.m_re[v*MAXPIL+p]) - ex_re
            ) > bound || abs_r(
                real'(d.m_im[v*MAXPIL+p]) - ex_im
            ) > bound)
          fail($sformatf(
               "job %0d pilot %0d rx %0d layer %0d: stored (%0d,%0d) model (%f,%f)",
               j.id,
               p,
               rx,
               v % 2,
               d.m_re[v*MAXPIL+p],
               d.m_im[v*MAXPIL+p],
               ex_re,
               ex_im
               ));
      end
    end

    // Every pilot written once, nothing else
    checks++;
    if (set_writes[d.set] != 2 * j.layers * d.npil)
      fail($sformatf(
           "job %0d: %0d estimate writes for %0d pilots of %0d layers",
           j.id,
           set_writes[d.set],
           d.npil,
           j.layers
           ));

    // Residuals per group, from model and from stored pilots
    ngroups = (j.nrb + j.rbg - 1) / j.rbg;
    for (int g = 0; g < 64; g++) begin
      for (int t = 0; t < 4; t++) begin
        sum1[g][t] = 0.0;
        sum2[g][t] = 0.0;
        err1[g][t] = 0.0;
        err2[g][t] = 0.0;
      end
      cnt[g] = 0.0;
      d.nv_skip[g] = 1'b0;
    end
    for (int r = 0; r < j.nrb; r++) begin
      int s_w, m_w, wset;
      real bias;
      if (!j.alloc[r]) continue;
      j.window(r, s_w, m_w, wset);
      bias = real'(j.nbias[wset]) / 4096.0;
      for (int np = 0; np < j.pilots; np++) begin
        int p, g, pos;
        p = j.rb_base[r] + np;
        g = r / j.rbg;
        for (int l = 0; l < j.layers; l++) begin
          real e1_re[2], e1_im[2], q1[2], em_re[2], em_im[2], lsb[2], al;
          pos = j.pilot_offset(l, np, 0);
          for (int rx = 0; rx < 2; rx++) begin
            real hs_re, hs_im, cs;
            bit ident;
            int v;
            v = rx * 2 + l;
            lsb[rx] = pow2(d.pexp[rx]);
            interp_at(j, d, 1'b0, r, pos, v, hs_re, hs_im, cs, ident);
            e1_re[rx] = d.pilc_re[v*MAXPIL+p] - hs_re;
            e1_im[rx] = d.pilc_im[v*MAXPIL+p] - hs_im;
            // Pilot rounding moves each residual part by up to q1
            q1[rx] = (0.76 * (1.0 + cs)) * lsb[rx];
            interp_at(j, d, 1'b1, r, pos, v, hs_re, hs_im, cs, ident);
            em_re[rx] = (d.st_re[v*MAXPIL+p] - hs_re) / lsb[rx];
            em_im[rx] = (d.st_im[v*MAXPIL+p] - hs_im) / lsb[rx];
            if (abs_r(em_re[rx]) > 2046.0 || abs_r(em_im[rx]) > 2046.0) d.nv_skip[g] = 1'b1;
          end
          // Model pilots
          sum1[g][0] += bias * (e1_re[0] * e1_re[0] + e1_im[0] * e1_im[0]);
          sum1[g][1] += bias * (e1_re[1] * e1_re[1] + e1_im[1] * e1_im[1]);
          sum1[g][2] += bias * (e1_re[0] * e1_re[1] + e1_im[0] * e1_im[1]);
          sum1[g][3] += bias * (e1_im[0] * e1_re[1] - e1_re[0] * e1_im[1]);
          err1[g][0] += bias * (2.0 * q1[0] * (abs_r(
              e1_re[0]
          ) + abs_r(
              e1_im[0]
          )) + 2.0 * q1[0] * q1[0]);
          err1[g][1] += bias * (2.0 * q1[1] * (abs_r(
              e1_re[1]
          ) + abs_r(
              e1_im[1]
          )) + 2.0 * q1[1] * q1[1]);
          for (int t = 2; t < 4; t++)
          err1[g][t] += bias * (q1[0] * (abs_r(
              e1_re[1]
          ) + abs_r(
              e1_im[1]
          )) + q1[1] * (abs_r(
              e1_re[0]
          ) + abs_r(
              e1_im[0]
          )) + 2.0 * q1[0] * q1[1]);
          // Stored pilots, residuals in pilot LSBs
          sum2[g][0] += bias * (em_re[0] * em_re[0] + em_im[0] * em_im[0]) * lsb[0] * lsb[0];
          sum2[g][1] += bias * (em_re[1] * em_re[1] + em_im[1] * em_im[1]) * lsb[1] * lsb[1];
          sum2[g][2] += bias * (em_re[0] * em_re[1] + em_im[0] * em_im[1]) * lsb[0] * lsb[1];
          sum2[g][3] += bias * (em_im[0] * em_re[1] - em_re[0] * em_im[1]) * lsb[0] * lsb[1];
          // Residuals kept to 1/16 LSB, cut to 12-bit operands with a shift
          // common to the operation, then aligned to the larger exponent
          // with the low bits dropped
          begin
            real big_op, step;
            int r;
            big_op = 0.0;
            for (int rx = 0; rx < 2; rx++) begin
              if (abs_r(em_re[rx]) > big_op) big_op = abs_r(em_re[rx]);
              if (abs_r(em_im[rx]) > big_op) big_op = abs_r(em_im[rx]);
            end
            r = 0;
            while (r < 4 && big_op * 16.0 >= 1024.0 * pow2(r)) r++;
            step = (pow2(r) + 0.5) / 16.0;
            al   = pow2(2 * d.pexp_max - 8);
            err2[g][0] += bias * ((2.0 * step * (abs_r(
                em_re[0]
            ) + abs_r(
                em_im[0]
            )) + 2.0 * step * step) * lsb[0] * lsb[0] + al);
            err2[g][1] += bias * ((2.0 * step * (abs_r(
                em_re[1]
            ) + abs_r(
                em_im[1]
            )) + 2.0 * step * step) * lsb[1] * lsb[1] + al);
            for (int t = 2; t < 4; t++)
            err2[g][t] += bias * ((step * (abs_r(
                em_re[0]
            ) + abs_r(
                em_im[0]
            ) + abs_r(
                em_re[1]
            ) + abs_r(
                em_im[1]
            )) + 2.0 * step * step) * lsb[0] * lsb[1] + al);
          end
          cnt[g] += 1.0;
        end
      end
    end
    for (int g = 0; g < ngroups; g++) begin
      if (cnt[g] == 0.0) continue;
      d.cov1[g] = new();
      d.cov2[g] = new();
      for (int t = 0; t < 4; t++) begin
        d.cov1[g].v[t] = real'(j.cdm) * sum1[g][t] / cnt[g];
        d.cov2[g].v[t] = real'(j.cdm) * sum2[g][t] / cnt[g];
      end
      big = (d.cov2[g].v[0] > d.cov2[g].v[1]) ? d.cov2[g].v[0] : d.cov2[g].v[1];
      for (int t = 0; t < 4; t++) begin
        d.cov1[g].b[t] = real'(j.cdm) * (err1[g][t] + err2[g][t]) / cnt[g] + 3e-3 * big + pow2(-17);
        d.cov2[g].b[t] = real'(j.cdm) * err2[g][t] / cnt[g] + 1e-3 * big + 1e-9;
        // The noise format flushes values below its range to zero
        if (big < pow2(-18)) d.cov2[g].b[t] += pow2(-17);
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Tracking measurements: one per DMRS symbol whose despreading ended
  // without an abort
  class trk_c;
    int ctx;
    int sym;
    int sl_re;
    int sl_im;
    bit dp_valid;
    int dp_re;
    int dp_im;
    int dsym_prev;
  endclass

  trk_c trk_q[$];
  int trk_checked;
  int trk_skipped;
  int dph_checked;
  int dph_skipped;
  real dph_cost_sum;
  real dph_cost_max;
  int dph_cost_n;
  int truth_n;
  int pilot_n;
  int pilot_slip_n;
  real pilot_max;
  real truth_max;
  real truth_ref_max;
  real truth_allowed_max;

  always @(posedge clk) begin
    if (debug_noise && u_dut.u_track.fin_v1)
      $display(
          "[%0d] DUT slope sums %0d %0d", cycle, u_dut.u_track.slope_re, u_dut.u_track.slope_im
      );
    if (rst_n && !srst && che_trk_valid) begin
      trk_c t;
      t = new();
      t.ctx = int'(che_trk_ctx);
      t.sym = int'(che_trk_sym);
      t.sl_re = sext(int'(che_trk_slope[15:0]), 16);
      t.sl_im = sext(int'(che_trk_slope[31:16]), 16);
      t.dp_valid = che_trk_dphase_valid;
      t.dp_re = sext(int'(che_trk_dphase[15:0]), 16);
      t.dp_im = sext(int'(che_trk_dphase[31:16]), 16);
      t.dsym_prev = int'(che_trk_dsym_prev);
      trk_q.push_back(t);
    end
  end

  function automatic real wrap(input real a);
    while (a > 3.141592653589793) a -= 6.283185307179586;
    while (a < -3.141592653589793) a += 6.283185307179586;
    return a;
  endfunction

  // Check a scaled output against its reference sum: the larger part lies
  // in [2^14, 2^15) and the angle is that of the reference within the
  // error bound of the reduced precision
  task automatic check_angle(input string what, input int got_re, input int got_im,
                             input real ref_re, input real ref_im, input real err,
                             output bit skipped);
    real mag, bound, diff;
    int big;
    mag = $sqrt(ref_re * ref_re + ref_im * ref_im);
    skipped = 1'b0;
    if (mag == 0.0 || err > 0.5 * mag) begin
      skipped = 1'b1;
      return;
    end
    big = (got_re < 0) ? -got_re : got_re;
    if (((got_im < 0) ? -got_im : got_im) > big) big = (got_im < 0) ? -got_im : got_im;
    checks += 2;
    if (big < 16383 || big > 32768)
      fail($sformatf("%s: scaled output (%0d,%0d) outside [2^14, 2^15)", what, got_re, got_im));
    bound = $asin(err / mag) + 2.0 / 16384.0;
    diff  = wrap($atan2(real'(got_im), real'(got_re)) - $atan2(ref_im, ref_re));
    if (abs_r(diff) > bound)
      fail($sformatf(
           "%s: angle %f, reference %f, bound %f",
           what,
           $atan2(
               real'(got_im), real'(got_re)
           ),
           $atan2(
               ref_im, ref_re
           ),
           bound
           ));
  endtask

  // The rotator as the chest's document gives it: the angle R x2 in 2^-20
  // turns (2^-19 at 30 kHz) cut to 2^-14 turns, the nearest quarter turn by
  // swaps and ones' complements of the pilot times 8, ten CORDIC iterations
  // with atan(2^-i) rounded to 2^-14 turns, and rounding of a sixteenth
  int atan_table[10] = '{2048, 1209, 639, 324, 163, 81, 41, 20, 10, 5};

  function automatic void rotate_pilot(input int cut_re, input int cut_im, input int rec,
                                       input int x2, input int mu, output int out_re,
                                       output int out_im);
    longint turn;
    int angle, quarter, z, x, y, x_next;
    turn = (longint'(rec) * longint'(x2)) & 64'hfffff;
    if (mu == 1) turn = (turn << 1) & 64'hfffff;
    angle = int'(turn >> 6);
    quarter = ((angle >> 12) + ((angle >> 11) & 1)) & 3;
    z = angle & 12'hfff;
    if (z >= 2048) z -= 4096;
    case (quarter)
      0: begin
        x = 8 * cut_re;
        y = 8 * cut_im;
      end
      1: begin
        x = 8 * cut_im;
        y = -8 * cut_re - 1;
      end
      2: begin
        x = -8 * cut_re - 1;
        y = -8 * cut_im - 1;
      end
      default: begin
        x = -8 * cut_im - 1;
        y = 8 * cut_re;
      end
    endcase
    for (int i = 0; i < 10; i++) begin
      if (z >= 0) begin
        x_next = x + (y >>> i);
        y = y - (x >>> i);
        z -= atan_table[i];
      end else begin
        x_next = x - (y >>> i);
        y = y + (x >>> i);
        z += atan_table[i];
      end
      x = x_next;
    end
    out_re = (x + 8) >>> 4;
    out_im = (y + 8) >>> 4;
  endfunction

  // Check the measurement of DMRS symbol k of a job. The slope reference
  // is the sum over values in use and pilot pairs one RB apart in one
  // segment of h(k) conj(h(k+12)), from the stored pilots; the block cuts
  // each part to 10 bits, which moves it by up to 3 LSBs.
  task automatic check_track(job_c j, int k);
    dmrs_c d, dp;
    trk_c t;
    real sl_re, sl_im, sl_err, dp_re, dp_im, dp_err, full_re, full_im, round_pow;
    bit skipped;
    int found;
    int turn_p, turn_d;
    d = j.dm[k];
    found = -1;
    foreach (trk_q[i]) if (found < 0 && trk_q[i].ctx == j.ctx && trk_q[i].sym == d.sym) found = i;
    checks++;
    if (d.aborted) begin
      if (found >= 0) trk_q.delete(found);
      return;
    end
    if (found < 0) begin
      fail($sformatf("job %0d DMRS symbol %0d: no tracking measurement", j.id, d.sym));
      return;
    end
    t = trk_q[found];
    trk_q.delete(found);
    if (found != 0) fail("tracking measurements out of order");

    sl_re  = 0.0;
    sl_im  = 0.0;
    sl_err = 0.0;
    for (int v = 0; v < 4; v++) begin
      int rx;
      real lsb, al;
      rx = v / 2;
      if (v % 2 >= j.layers) continue;
      lsb = pow2(d.pexp[rx]);
      al  = pow2(2 * d.pexp_max);
      for (int r = 0; r < j.nrb; r++) begin
        if (!j.alloc[r]) continue;
        for (int np = 0; np < j.pilots; np++) begin
          int p, rn, pn;
          real a, b, c, e;
          p  = j.rb_base[r] + np;
          rn = r + 1;
          if (rn >= j.nrb) continue;
          if (!j.alloc[rn] || j.seg_first_rb[rn] != j.seg_first_rb[r]) continue;
          pn = j.rb_base[rn] + np;
          a  = d.st_re[v*MAXPIL+p];
          b  = d.st_im[v*MAXPIL+p];
          c  = d.st_re[v*MAXPIL+pn];
          e  = d.st_im[v*MAXPIL+pn];
          sl_re += a * c + b * e;
          sl_im += b * c - a * e;
          sl_err += (6.0 * (abs_r(
              a
          ) + abs_r(
              b
          ) + abs_r(
              c
          ) + abs_r(
              e
          )) / lsb + 18.0) * lsb * lsb + ((d.pexp[rx] != d.pexp_max) ? 2.0 * al : 0.0);
        end
      end
    end
    check_angle($sformatf("job %0d DMRS symbol %0d slope", j.id, d.sym), t.sl_re, t.sl_im, sl_re,
                sl_im, sl_err, skipped);
    if (skipped) trk_skipped++;
    else trk_checked++;

    // The phase difference exists for every DMRS symbol but the first of
    // its job, against the one just before it
    checks++;
    if (t.dp_valid != (k > 0) || (k > 0 && t.dsym_prev != j.dm[k-1].sym))
      fail($sformatf(
           "job %0d DMRS symbol %0d: phase difference valid %0d against symbol %0d",
           j.id,
           d.sym,
           t.dp_valid,
           t.dsym_prev
           ));
    if (k == 0 || !t.dp_valid) return;
    dp = j.dm[k-1];

    // Both symbols turn by their window timing against the job's first DMRS
    // symbol, as the 16-bit difference of the words tracking returned
    turn_p = int'($signed(16'(dp.win - j.dm[0].win)));
    turn_d = int'($signed(16'(d.win - j.dm[0].win)));

    // Reference: sums over chunks of 8 carrier RBs of this symbol's pilots
    // times the conjugate of the previous symbol's chunk sums, each pilot
    // first cut and rotated by its symbol's window timing as the block does
    dp_re = 0.0;
    dp_im = 0.0;
    dp_err = 0.0;
    round_pow = 0.0;
    full_re = 0.0;
    full_im = 0.0;
    for (int ch = 0; ch < 14; ch++) begin
      real s1_re[4], s1_im[4], s2_re[4], s2_im[4], n1, big_int, step1;
      real lsb1, lsb2;
      n1 = 0.0;
      big_int = 0.0;
      for (int v = 0; v < 4; v++) begin
        s1_re[v] = 0.0;
        s1_im[v] = 0.0;
        s2_re[v] = 0.0;
        s2_im[v] = 0.0;
        if (v % 2 >= j.layers) continue;
        for (int r = 8 * ch; r < 8 * ch + 8 && r < j.nrb; r++) begin
          if (!j.alloc[r]) continue;
          for (int np = 0; np < j.pilots; np++) begin
            int p, x2, r1_re, r1_im, r2_re, r2_im;
            real a0, b0, a1, b1, a2, b2, t1, t2;
            p  = j.rb_base[r] + np;
            x2 = j.centre_distance2(v % 2, r, np);
            // The block's rotated pilots, from the pilots cut to 10 bits
            rotate_pilot(dp.m_re[v*MAXPIL+p] >>> 2, dp.m_im[v*MAXPIL+p] >>> 2, turn_p, x2, j.mu,
                         r1_re, r1_im);
            rotate_pilot(d.m_re[v*MAXPIL+p] >>> 2, d.m_im[v*MAXPIL+p] >>> 2, turn_d, x2, j.mu,
                         r2_re, r2_im);
            s1_re[v] += real'(r1_re) * 4.0 * pow2(dp.pexp[v/2]);
            s1_im[v] += real'(r1_im) * 4.0 * pow2(dp.pexp[v/2]);
            s2_re[v] += real'(r2_re) * 4.0 * pow2(d.pexp[v/2]);
            s2_im[v] += real'(r2_im) * 4.0 * pow2(d.pexp[v/2]);
            // Exact rotation of the stored pilots, for the per-pilot sum
            t1 = j.record_turn(turn_p, v % 2, r, np);
            t2 = j.record_turn(turn_d, v % 2, r, np);
            a0 = dp.st_re[v*MAXPIL+p];
            b0 = dp.st_im[v*MAXPIL+p];
            a1 = a0 * $cos(t1) - b0 * $sin(t1);
            b1 = a0 * $sin(t1) + b0 * $cos(t1);
            a0 = d.st_re[v*MAXPIL+p];
            b0 = d.st_im[v*MAXPIL+p];
            a2 = a0 * $cos(t2) - b0 * $sin(t2);
            b2 = a0 * $sin(t2) + b0 * $cos(t2);
            full_re += a2 * a1 + b2 * b1;
            full_im += b2 * a1 - a2 * b1;
            if (v == 0) n1 += 1.0;
          end
        end
        // Largest part of the chunk in units of the cut pilots
        if (abs_r(s1_re[v]) / (4.0 * pow2(dp.pexp[v/2])) > big_int)
          big_int = abs_r(s1_re[v]) / (4.0 * pow2(dp.pexp[v/2]));
        if (abs_r(s1_im[v]) / (4.0 * pow2(dp.pexp[v/2])) > big_int)
          big_int = abs_r(s1_im[v]) / (4.0 * pow2(dp.pexp[v/2]));
      end
      if (n1 == 0.0) continue;
      for (int v = 0; v < 4; v++) begin
        real m1, m2;
        if (v % 2 >= j.layers) continue;
        dp_re += s2_re[v] * s1_re[v] + s2_im[v] * s1_im[v];
        dp_im += s2_im[v] * s1_re[v] - s2_re[v] * s1_im[v];
        // Rounding of the cut and the rotator, 0.55 cut LSBs RMS per part
        lsb1 = 2.2 * pow2(dp.pexp[v/2]);
        lsb2 = 2.2 * pow2(d.pexp[v/2]);
        round_pow += n1 * (lsb2 * lsb2 * (s1_re[v] * s1_re[v] + s1_im[v] * s1_im[v]) +
                           lsb1 * lsb1 * (s2_re[v] * s2_re[v] + s2_im[v] * s2_im[v]));
        // The previous symbol's sums keep 10 bits of their chunk's largest
        // part
        step1 = 4.0 * pow2(dp.pexp[v/2]) * ((big_int > 256.0) ? big_int / 256.0 : 1.0);
        m1 = step1;
        m2 = 0.0;
        dp_err += 2.0 * (m2 * (abs_r(
            s1_re[v]
        ) + abs_r(
            s1_im[v]
        )) + m1 * (abs_r(
            s2_re[v]
        ) + abs_r(
            s2_im[v]
        )) + 2.0 * m1 * m2) + 4.0 * pow2(
            dp.pexp_max + d.pexp_max + 4
        );
      end
    end
    check_angle($sformatf("job %0d DMRS symbol %0d phase difference", j.id, d.sym), t.dp_re,
                t.dp_im, dp_re, dp_im, dp_err, skipped);
    if (skipped) dph_skipped++;
    else begin
      real cost;
      dph_checked++;
      cost = abs_r(wrap($atan2(dp_im, dp_re) - $atan2(full_im, full_re)));
      dph_cost_sum += cost;
      dph_cost_n++;
      if (cost > dph_cost_max) dph_cost_max = cost;
    end

    // Against the truth: the common phase change at the carrier centre,
    // which no channel weighting and no timing change may move. The bound
    // adds five times the RMS angle of the roundings to the plusarg's.
    if (truth_bound > 0.0 && !skipped) begin
      real truth, miss, allowed;
      allowed = truth_bound + 5.0 * $sqrt(round_pow) / $sqrt(dp_re * dp_re + dp_im * dp_im);
      truth = d.phase - dp.phase + 6.283185307179586 * (d.tau - dp.tau) * real'(6 * j.nrb) /
          real'(j.fft_size());
      miss = abs_r(wrap($atan2(real'(t.dp_im), real'(t.dp_re)) - truth));
      truth_n++;
      if (miss > truth_max) truth_max = miss;
      if (abs_r(wrap($atan2(dp_im, dp_re) - truth)) > truth_ref_max)
        truth_ref_max = abs_r(wrap($atan2(dp_im, dp_re) - truth));
      checks++;
      if (allowed > truth_allowed_max) truth_allowed_max = allowed;
      if (miss > allowed)
        fail($sformatf(
             "job %0d DMRS symbol %0d phase difference %f rad from the true %f, bound %f (timing change %0d/256)",
             j.id,
             d.sym,
             miss,
             wrap(truth),
             allowed,
             turn_d - turn_p
             ));

      // Against the per-pilot sum of the specification on the stored
      // pilots, with the same bound
      miss = abs_r(wrap($atan2(real'(t.dp_im), real'(t.dp_re)) - $atan2(full_im, full_re)));
      pilot_n++;
      if (turn_d - turn_p >= 192 || turn_d - turn_p <= -192) pilot_slip_n++;
      if (miss > pilot_max) pilot_max = miss;
      checks++;
      if (miss > allowed)
        fail($sformatf(
             "job %0d DMRS symbol %0d phase difference %f rad from the per-pilot sum, bound %f (timing change %0d/256)",
             j.id,
             d.sym,
             miss,
             allowed,
             turn_d - turn_p
             ));
    end
  endtask

  // ------------------------------------------------------------------
  // DMRS jobs
  int ctx_busy[RFL_NCTX];

  // Timing records of the jobs' DMRS symbols, read as tracking would: a
  // grant in about three cycles of four, the word in the cycle after it,
  // and noise on the bus in every other cycle
  int rec_table[RFL_NCTX][RFL_NSYM];
  bit rec_set[RFL_NCTX][RFL_NSYM];
  logic [15:0] rec_noise = 16'hace1;
  int rec_reads;

  assign trk_che_rec_gnt = che_trk_rec_req && (rec_noise[1:0] != 2'b00);

  always @(posedge clk) begin
    seed_process(6);
    rec_noise <= 16'($urandom());
    trk_che_rec_window <= rec_noise;
    if (rst_n && !srst && che_trk_rec_req && trk_che_rec_gnt) begin
      rec_reads++;
      if (!rec_set[che_trk_rec_ctx][che_trk_rec_sym])
        fail($sformatf("timing record read of context %0d symbol %0d, not a DMRS symbol",
                       che_trk_rec_ctx, che_trk_rec_sym));
      trk_che_rec_window <= 16'(rec_table[che_trk_rec_ctx][che_trk_rec_sym]);
    end
  end
  int dmrs_jobs;
  int dmrs_aborted;
  int last_dmrs_cycles;

  function automatic int k_of(job_c j, dmrs_c d);
    foreach (j.dm[k]) if (j.dm[k] == d) return k;
    return -1;
  endfunction

  task automatic run_dmrs(job_c j, dmrs_c d);
    int waited;
    int requests_before;
    while (set_state[d.set] != SET_FREE) @(posedge clk);
    set_state[d.set]  = SET_DMRS;
    set_writes[d.set] = 0;
    build_dmrs(j, d);
    rb_slot_expect = d.bslot;
    rb_nsc_expect = 12 * j.nrb;
    seq_cinit_expect = 31'(((64'd1 << 17) * 64'(14 * j.slot + d.sym + 1) * 64'(2 * j.nid + 1) + 64'(2 * j.nid + j.nscid)));
    seq_start_expect = 4 * j.pilots * (j.crb0 + j.first_rb);
    seq_words_expect = (4 * j.pilots * (j.last_rb - j.first_rb + 1) + 23) / 24;
    seq_expect_valid = 1'b1;
    // New biases for every job; the job keeps those it takes
    for (int k = 0; k < 8; k++) begin
      nbias[k]   = ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(2048, 12288);
      j.nbias[k] = nbias[k];
      ctl_nbias[k*16+:16] <= 16'(nbias[k]);
    end
    @(posedge clk);
    buf_che_valid <= 1'b1;
    buf_che_slot  <= d.bslot[1:0];
    buf_che_ctx   <= j.ctx[0];
    buf_che_sym   <= d.sym[3:0];
    buf_che_set   <= d.set[0];
    buf_che_exp0  <= d.expo[0][3:0];
    buf_che_exp1  <= d.expo[1][3:0];
    @(posedge clk);
    while (!che_buf_ready) @(posedge clk);
    buf_che_valid <= 1'b0;
    // The job keeps the biases it took, so they may change at once
    for (int k = 0; k < 8; k++) ctl_nbias[k*16+:16] <= 16'($urandom_range(0, 65535));
    @(posedge clk);
    for (int k = 0; k < 8; k++) ctl_nbias[k*16+:16] <= 16'(nbias[k]);
    dmrs_jobs++;
    requests_before = seq_requests;
    waited = 0;
    while (!che_buf_done) begin
      @(posedge clk);
      waited++;
      if (j.abort_job && waited == j.abort_delay) ctl_ctx_abort[j.ctx] <= 1'b1;
    end
    last_progress = cycle;
    seq_expect_valid = 1'b0;
    last_dmrs_cycles = waited;
    // A job aborted during its allocation scan (106 cycles) asks for no
    // sequence
    if (j.abort_job && j.abort_delay <= 100) begin
      checks++;
      if (seq_requests != requests_before)
        fail($sformatf("job %0d aborted in its scan asked for a sequence", j.id));
    end
    if (ctl_ctx_abort[j.ctx] || (j.abort_job && waited >= j.abort_delay)) begin
      d.aborted = 1'b1;
      ctl_ctx_abort[j.ctx] <= 1'b1;
      dmrs_aborted++;
    end else begin
      @(posedge clk);
      model_after_done(j, d);
    end
    check_track(j, k_of(j, d));
    // A DMRS symbol that no data symbol uses is released by the buffers
    // without passing through the RE stream
    set_state[d.set] = (j.unused || d.unused) ? SET_FREE : SET_READY;
    d.done = 1'b1;
    $display(
        "[%0d] job %0d DMRS symbol %0d on set %0d done%s (%0d pilots, type %0d, cdm %0d, prg %0d)",
        cycle, j.id, d.sym, d.set, d.aborted ? ", aborted" : "", d.npil, j.dtype + 1, j.cdm, j.prg);
  endtask

  int next_bslot;

  task automatic dmrs_thread();
    foreach (jobs[i]) begin
      job_c j;
      j = jobs[i];
      while (ctx_busy[j.ctx] != 0) @(posedge clk);
      ctx_busy[j.ctx] = 1;
      foreach (rec_set[j.ctx][s]) rec_set[j.ctx][s] = 1'b0;
      foreach (j.dm[k]) begin
        rec_table[j.ctx][j.dm[k].sym] = j.dm[k].win;
        rec_set[j.ctx][j.dm[k].sym] = 1'b1;
      end
      ctl_ctx_desc[j.ctx*RFL_D_W+:RFL_D_W] <= j.desc();
      ctl_ctx_abort[j.ctx] <= 1'b0;
      make_channel(j);
      foreach (j.dm[k]) begin
        j.dm[k].bslot = next_bslot;
        next_bslot = (next_bslot + 1) % NSLOT;
        run_dmrs(j, j.dm[k]);
        if (j.dm[k].aborted) break;
      end
    end
  endtask

  // ------------------------------------------------------------------
  // RE streams
  // Reads of a sliding window: two per pilot and layer that enters it, a full load
  // when a window starts below the previous one or beyond what is loaded
  function automatic void window_model(int s, int n, int layers);
    int e;
    e = s + n;
    if (win_model_valid && s >= win_model_low && s <= win_model_loaded) begin
      if (e > win_model_loaded) begin
        window_reads += 2 * layers * (e - win_model_loaded);
        win_model_loaded = e;
      end
    end else begin
      window_reads += 2 * layers * n;
      win_model_loaded = e;
    end
    win_model_low   = s;
    win_model_valid = 1'b1;
  endfunction

  // Usable taps of the window of RB r
  function automatic int window_taps(job_c j, int r, output int s);
    int m_total, wset, n;
    j.window(r, s, m_total, wset);
    n = m_total - s;
    return (n < j.taps) ? n : j.taps;
  endfunction

  task automatic push_items(job_c j);
    item_c it;
    int first_item;
    int nsym;
    bit aborted;
    dmrs_c used[$];
    aborted = 1'b0;
    first_item = drive_q.size();
    foreach (j.dm[k]) if (j.dm[k].aborted) aborted = 1'b1;
    if (j.unused) return;
    it = new();
    it.ctx = j.ctx;
    if (aborted) begin
      // An aborted job sends only its closing marker, which frees its set
      it.kind = 1'b1;
      it.abort = 1'b1;
      it.set = j.dm[0].set;
      it.set_last = 1'b1;
      it.sym = 0;
      drive_q.push_back(it);
      return;
    end
    if (j.no_res) begin
      foreach (j.dm[k]) begin
        if (j.dm[k].unused) continue;
        it = new();
        it.ctx = j.ctx;
        it.kind = 1'b1;
        it.set = j.dm[k].set;
        it.set_last = 1'b1;
        it.last = (k == j.dm.size() - 1);
        drive_q.push_back(it);
      end
      return;
    end
    nsym = full_items ? 2 : $urandom_range(1, 3);
    begin
      int s0, n0;
      n0 = window_taps(j, j.last_rb, s0);
      win_model_valid = 1'b1;
      win_model_low = s0;
      win_model_loaded = s0 + n0;
    end
    for (int ds = 0; ds < j.dm.size(); ds++) begin
      dmrs_c d;
      int sym_here;
      d = j.dm[ds];
      if (d.unused) continue;
      for (int sidx = 0; sidx < nsym; sidx++) begin
        int keep_pct;
        sym_here = d.sym + sidx;
        keep_pct = full_items ? 100 : $urandom_range(60, 100);
        for (int r = 0; r < j.nrb; r++) begin
          if (!j.alloc[r] || $urandom_range(0, 99) >= keep_pct) continue;
          for (int i = 0; i < 12; i++) begin
            int k, s, m_total, wset, g;
            bit  ident;
            real cs;
            k = 12 * r + i;
            if (!full_items && $urandom_range(0, 99) < 15) continue;
            it = new();
            it.kind = 1'b0;
            it.ctx = j.ctx;
            it.sym = sym_here % 14;
            it.sc = k;
            it.set = d.set;
            it.layers = j.layers;
            it.dsym = d.sym;
            it.yi0 = $urandom_range(0, 4095) - 2048;
            it.yq0 = $urandom_range(0, 4095) - 2048;
            it.yi1 = $urandom_range(0, 4095) - 2048;
            it.yq1 = $urandom_range(0, 4095) - 2048;
            it.e0 = $urandom_range(0, 15);
            it.e1 = $urandom_range(0, 15);
            it.pexp_max = d.pexp_max;
            it.exact = 1'b1;
            for (int v = 0; v < 4; v++) begin
              real hre, him, hlsb;
              int rx;
              rx = v / 2;
              if (v % 2 >= j.layers) continue;
              hlsb = pow2(d.pexp_max - 2);
              interp_at(j, d, 1'b0, r, i, v, it.h1_re[v], it.h1_im[v], cs, ident);
              it.b1[v] = 0.76 * cs * pow2(d.pexp[rx]);
              if (it.h1_re[v] / hlsb > 32767.0) it.h1_re[v] = 32767.0 * hlsb;
              if (it.h1_re[v] / hlsb < -32768.0) it.h1_re[v] = -32768.0 * hlsb;
              if (it.h1_im[v] / hlsb > 32767.0) it.h1_im[v] = 32767.0 * hlsb;
              if (it.h1_im[v] / hlsb < -32768.0) it.h1_im[v] = -32768.0 * hlsb;
              interp_at(j, d, 1'b1, r, i, v, hre, him, cs, ident);
              // Saturation of the 16-bit output
              if (hre / hlsb > 32767.0) hre = 32767.0 * hlsb;
              if (hre / hlsb < -32768.0) hre = -32768.0 * hlsb;
              if (him / hlsb > 32767.0) him = 32767.0 * hlsb;
              if (him / hlsb < -32768.0) him = -32768.0 * hlsb;
              it.h2_re[v] = hre;
              it.h2_im[v] = him;
              it.exact = it.exact && ident && (d.pexp[0] == d.pexp[1]);
            end
            j.window(r, s, m_total, wset);
            window_model(s, window_taps(j, r, s), j.layers);
            g = r / j.rbg;
            it.cov1 = d.cov1[g];
            it.cov2 = d.cov2[g];
            it.nv_skip = d.nv_skip[g];
            drive_q.push_back(it);
          end
        end
      end
      // The set's last item, or a marker when nothing used it
      if (drive_q.size() > 0 && drive_q[drive_q.size()-1].kind == 1'b0 && drive_q[drive_q.size()-1].set == d.set &&
          drive_q[drive_q.size()-1].ctx == j.ctx && !drive_q[drive_q.size()-1].set_last) begin
        drive_q[drive_q.size()-1].set_last = 1'b1;
      end else begin
        it = new();
        it.kind = 1'b1;
        it.ctx = j.ctx;
        it.set = d.set;
        it.set_last = 1'b1;
        drive_q.push_back(it);
      end
    end
    drive_q[drive_q.size()-1].last = 1'b1;

    // An abort in the middle of the stream: the REs stop and the closing
    // marker frees the set
    if (j.stream_abort && j.dm.size() == 1) begin
      int keep;
      keep = $urandom_range(0, drive_q.size() - first_item);
      // Often cut just after the first RE of an RB, while its pilots load
      if ($urandom_range(0, 1) == 1) begin
        while (keep > 1 && drive_q[first_item+keep-1].sc / 12 == drive_q[first_item+keep-2].sc / 12)
        keep--;
      end
      while (drive_q.size() > first_item + keep) void'(drive_q.pop_back());
      if (drive_q.size() > first_item) begin
        drive_q[drive_q.size()-1].last = 1'b0;
        drive_q[drive_q.size()-1].set_last = 1'b0;
      end
      it = new();
      it.kind = 1'b1;
      it.abort = 1'b1;
      it.ctx = j.ctx;
      it.sym = 13;
      it.set = j.dm[0].set;
      it.set_last = 1'b1;
      drive_q.push_back(it);
    end
  endtask

  task automatic stream_thread();
    foreach (jobs[i]) begin
      job_c j;
      bit   all_done;
      j = jobs[i];
      do begin
        @(posedge clk);
        all_done = 1'b1;
        foreach (j.dm[k]) if (!j.dm[k].done && !(k > 0 && j.dm[k-1].aborted)) all_done = 1'b0;
      end while (!all_done);
      // Keep the stream in order: wait for room
      while (drive_q.size() > 2000) @(posedge clk);
      push_items(j);
      $display("[%0d] job %0d items queued (%0d waiting)", cycle, j.id, drive_q.size());
      while (drive_q.size() != 0 || expect_q.size() != 0 || buf_re_valid) @(posedge clk);
      j.stream_done = 1'b1;
      ctl_ctx_abort[j.ctx] <= 1'b0;
      ctx_busy[j.ctx] = 0;
    end
  endtask

  // ------------------------------------------------------------------
  // Test plans
  task automatic plan_jobs();
    int n_dm;
    for (int id = 0; id < jobs_total; id++) begin
      job_c j;
      int win_base;
      j = new_job(id);
      win_base = $urandom_range(0, 65535);
      n_dm = ($urandom_range(0, 4) == 0 && test_name != "abort" && !one_set) ? 2 : 1;
      if (force_dmrs > 0) n_dm = (force_dmrs == 3) ? $urandom_range(2, 3) : force_dmrs;
      for (int k = 0; k < n_dm; k++) begin
        dmrs_c d;
        d = new();
        if (n_dm == 3) d.sym = 1 + 4 * k + $urandom_range(0, 2);
        else d.sym = (k == 0) ? $urandom_range(1, 4) : $urandom_range(8, 11);
        // With three DMRS symbols the first serves no data symbol, so that
        // its set is free again for the third
        d.unused = (n_dm == 3 && k == 0);
        d.phase = urand(0.0, 6.283185307179586);
        // The symbol's offset in 1/256 sample pairs. With +SLIPS a later
        // DMRS symbol moves by whole slips and a drift of up to a quarter of
        // a sample from the one before. The window timing that tracking
        // returns is the offset plus a base common to the job, in 16 bits.
        if (k == 0 || slips_max == 0) d.rel = $urandom_range(0, 1024) - 512;
        else
          d.rel = j.dm[k-1].rel + 256 * ($urandom_range(0, 2 * slips_max) - slips_max) +
              $urandom_range(0, 128) - 64;
        d.tau = real'(d.rel) / 256.0;
        d.win = (win_base + d.rel) & 16'hffff;
        d.set = -1;
        d.expo[0] = $urandom_range(4, 12);
        d.expo[1] = ($urandom_range(0, 2) == 0) ? d.expo[0] + $urandom_range(0, 3) - 1 : d.expo[0];
        if (d.expo[1] > 15) d.expo[1] = 15;
        if (d.expo[1] < 0) d.expo[1] = 0;
        for (int rx = 0; rx < 2; rx++) d.pexp[rx] = d.expo[rx] + ((j.cdm == 1) ? 1 : 0);
        j.dm.push_back(d);
      end
      j.abort_job = (test_name == "abort") && ($urandom_range(0, 1) == 1);
      case ($urandom_range(
          0, 2
      ))
        0: j.abort_delay = $urandom_range(1, 150);
        1: j.abort_delay = $urandom_range(150, 1500);
        default: j.abort_delay = $urandom_range(1500, 3500);
      endcase
      j.no_res = ($urandom_range(0, 19) == 0);
      j.unused = ($urandom_range(0, 99) < unused_pct) && !j.abort_job;
      j.stream_abort = (test_name == "abort") && !j.abort_job && ($urandom_range(0, 1) == 1);
      jobs.push_back(j);
    end
  endtask

  // Sets are taken in turn, each freed by its last item
  int set_rr;

  task automatic assign_sets();
    foreach (jobs[i])
      foreach (jobs[i].dm[k]) begin
        jobs[i].dm[k].set = set_rr;
        if (!one_set) set_rr = (set_rr + 1) % NSET;
      end
  endtask

  task automatic reset_models();
    drive_q.delete();
    expect_q.delete();
    trk_q.delete();
    for (int s = 0; s < NSET; s++) begin
      set_state[s] = SET_FREE;
      set_last_sent[s] = 0;
      frees_seen[s] = 0;
    end
    ctx_busy[0] = 0;
    ctx_busy[1] = 0;
    seq_expect_valid = 1'b0;
  endtask

  task automatic run_jobs();
    assign_sets();
    fork
      dmrs_thread();
      stream_thread();
    join
    repeat (50) @(posedge clk);
  endtask

  // Throughput: three full allocations of two layers, each a DMRS symbol
  // and two symbols of REs. The smoothing passes of the second and third
  // DMRS symbols run while the stream of the one before is served.
  task automatic run_throughput(input int dtype, input int layers, input bit same);
    job_c j;
    int n_before, t0, t1, n, dmrs_cycles;
    real   per_re;
    string what;
    jobs.delete();
    for (int id = 0; id < 3; id++) begin
      dmrs_c d;
      j = new_job(900 + id);
      j.dtype = dtype;
      j.cdm = 2;
      j.layers = layers;
      j.port[0] = 0;
      j.port[1] = same ? 1 : 2;
      j.prg = 2;
      j.nrb = RFL_RB_MAX;
      j.crb0 = 0;
      foreach (j.alloc[r]) j.alloc[r] = 1'b1;
      j.setup();
      d = new();
      d.sym = 2;
      d.expo[0] = 8;
      d.expo[1] = 8;
      d.pexp[0] = 8;
      d.pexp[1] = 8;
      j.dm.push_back(d);
      j.no_res = 1'b0;
      j.unused = 1'b0;
      jobs.push_back(j);
    end
    gnt_pct = 100;
    seq_pct = 100;
    re_pct  = 100;
    eq_pct  = 100;
    assign_sets();
    n_before = items_sent;
    full_items = 1'b1;
    measure_arm = 1'b1;
    fork
      dmrs_thread();
      stream_thread();
    join
    n = items_sent - n_before;
    full_items = 1'b0;
    dmrs_cycles = last_dmrs_cycles;
    what = (layers == 1) ? "1 layer" : same ? "2 layers, one CDM group" : "2 layers, two CDM groups";
    $display(
        "DMRS JOB type %0d, %s: %0d pilots per antenna and layer, %0d cycles from job taken to done",
        dtype + 1, what, jobs[2].dm[0].npil, dmrs_cycles);
    t0 = first_take_cycle;
    t1 = last_out_cycle;
    per_re = real'(t1 - t0) / real'(n);
    $display(
        "THROUGHPUT type %0d, %s: %0d items in %0d cycles with two smoothing passes, %0.2f cycles per RE",
        dtype + 1, what, n, t1 - t0, per_re);
    checks++;
    if (per_re > 13.0) fail($sformatf("throughput %0.2f cycles per RE is above 13", per_re));
  endtask

  // ------------------------------------------------------------------
  // Resets in the middle of traffic
  task automatic reset_mid_traffic(input bit hard);
    fork
      begin
        fork
          dmrs_thread();
          stream_thread();
        join
      end
      begin
        repeat ($urandom_range(2000, 9000)) @(posedge clk);
      end
    join_any
    disable fork;
    coef_poke_en = 1'b0;
    while (coef_poke_busy) @(posedge clk);
    $display("[%0d] %s reset in mid-traffic", cycle, hard ? "hardware" : "soft");
    if (hard) rst_n <= 1'b0;
    else srst <= 1'b1;
    buf_che_valid <= 1'b0;
    ctl_ctx_abort <= '0;
    repeat ($urandom_range(3, 12)) @(posedge clk);
    // The register port keeps working through a soft reset
    if (!hard) begin
      coef[COEF_PROBE] = $urandom_range(0, 600) - 300;
      coef_write(COEF_PROBE, coef[COEF_PROBE]);
    end
    reset_models();
    if (hard) rst_n <= 1'b1;
    else srst <= 1'b0;
    // First cycle after the reset: both input ports take a transfer and a
    // coefficient read is answered
    ctl_wcoef_re   <= 1'b1;
    ctl_wcoef_addr <= COEF_PROBE;
    @(posedge clk);
    ctl_wcoef_re <= 1'b0;
    checks += 2;
    if (che_eq_valid || che_set_free || che_seq_req_valid || che_rb_req)
      fail("output active right after reset");
    if (!che_buf_ready || !che_re_ready)
      fail("input port not ready in the first cycle after reset");
    repeat (3) @(posedge clk);
    checks++;
    if (!che_wcoef_rvalid) fail("coefficient read in the first cycle after reset not answered");
    else if (!hard && sext(int'(che_wcoef_rdata), 12) != coef[COEF_PROBE])
      fail("coefficient lost in soft reset");
    if (hard) load_coefficients();
    coef_poke_en = 1'b1;
  endtask

  // ------------------------------------------------------------------
  // Soft reset with every job finished
  // The filter's pipeline still holds the last operation of the job before,
  // so the reset must leave nothing of it for the ports or the next job.
  task automatic reset_idle();
    int hold;
    coef_poke_en = 1'b0;
    while (coef_poke_busy) @(posedge clk);
    hold = $urandom_range(8, 16);
    $display("[%0d] soft reset for %0d cycles with the unit idle", cycle, hold);
    srst <= 1'b1;
    repeat (hold) @(posedge clk);
    reset_models();
    srst <= 1'b0;

    // Check the ports stay quiet with no job
    repeat (IDLE_QUIET) begin
      @(posedge clk);
      checks++;
      if (che_eq_valid || che_set_free || che_buf_done || che_seq_req_valid || che_rb_req ||
          (|che_es_we) || che_trk_valid || che_trk_dphase_valid || che_trk_rec_req)
        fail("output active after a soft reset with no job");
    end
    coef_poke_en = 1'b1;
  endtask

  // Finish jobs that end on the given client of the filter, then reset
  task automatic run_then_reset_idle(input bit smooth_last);
    if (smooth_last) $display("[%0d] jobs ending on a smoothing pass", cycle);
    else $display("[%0d] jobs ending on interpolation", cycle);
    jobs.delete();
    jobs_total = 2;
    plan_jobs();
    foreach (jobs[i]) begin
      jobs[i].no_res = 1'b0;
      jobs[i].unused = 1'b0;
    end
    run_jobs();

    // Add a job with no data symbol, whose smoothing pass is the last work
    if (smooth_last) begin
      jobs.delete();
      jobs_total = 1;
      plan_jobs();
      jobs[0].unused = 1'b1;
      run_jobs();
    end

    // Stop before the next reset, which would hide the cause of any error
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors before the soft reset", errors);
    reset_idle();
  endtask

  // ------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("JOBS=%d", jobs_total)) jobs_total = 12;
    if (!$value$plusargs("GNT=%d", gnt_pct)) gnt_pct = 70;
    if (!$value$plusargs("SEQ=%d", seq_pct)) seq_pct = 60;
    if (!$value$plusargs("RE=%d", re_pct)) re_pct = 80;
    if (!$value$plusargs("EQ=%d", eq_pct)) eq_pct = 70;
    if (!$value$plusargs("TYPE=%d", force_type)) force_type = -1;
    if (!$value$plusargs("CDM=%d", force_cdm)) force_cdm = 0;
    if (!$value$plusargs("PRG=%d", force_prg)) force_prg = -1;
    if (!$value$plusargs("PATTERN=%d", force_pattern)) force_pattern = -1;
    if (!$value$plusargs("NRBMAX=%d", nrb_max)) nrb_max = RFL_RB_MAX;
    one_set = $test$plusargs("ONESET");
    if (!$value$plusargs("LAYERS=%d", force_layers)) force_layers = 0;
    if (!$value$plusargs("DMRS=%d", force_dmrs)) force_dmrs = 0;
    if (!$value$plusargs("SLIPS=%d", slips_max)) slips_max = 0;
    if (!$value$plusargs("GROUP=%d", force_group)) force_group = 0;
    colored = $test$plusargs("COLOR");
    if (!$value$plusargs("MU=%d", force_mu)) force_mu = 0;
    if (!$value$plusargs("TRUTH=%f", truth_bound)) truth_bound = 0.0;
    if (!$value$plusargs("UNUSED=%d", unused_pct)) unused_pct = 0;
    if (!$value$plusargs("COEF=%d", coef_mode)) coef_mode = 0;
    if (!$value$plusargs("SIGMA=%f", noise_sigma)) noise_sigma = 20.0;
    if (!$value$plusargs("AMPMIN=%f", amp_min)) amp_min = 150.0;
    if (!$value$plusargs("AMPMAX=%f", amp_max)) amp_max = 450.0;
    if (!$value$plusargs("SHOW=%d", show_items)) show_items = 0;
    debug_noise = $test$plusargs("DEBUGNZ");
    seed_process(0);
    $display("tb_chest: test %s seed %0d", test_name, seed);

    errors = 0;
    checks = 0;
    cycle = 0;
    last_progress = 0;
    rst_n = 1'b0;
    srst = 1'b0;
    ctl_ctx_desc = '0;
    ctl_ctx_abort = '0;
    ctl_nbias = {8{16'h1000}};
    ctl_wcoef_we = 1'b0;
    ctl_wcoef_re = 1'b0;
    ctl_wcoef_addr = '0;
    ctl_wcoef_wdata = '0;
    buf_che_valid = 1'b0;
    coef_poke_en = 1'b0;
    reset_models();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    load_coefficients();
    coef_poke_en = (test_name != "throughput");

    case (test_name)
      "throughput": begin
        run_throughput(0, 1, 1'b1);
        run_throughput(1, 1, 1'b1);
        run_throughput(0, 2, 1'b1);
        run_throughput(0, 2, 1'b0);
        run_throughput(1, 2, 1'b1);
        run_throughput(1, 2, 1'b0);
      end
      "srst_idle": begin
        run_then_reset_idle(1'b0);
        run_then_reset_idle(1'b1);
        jobs.delete();
        jobs_total = 4;
        plan_jobs();
        run_jobs();
      end
      "srst", "rst": begin
        plan_jobs();
        assign_sets();
        reset_mid_traffic(test_name == "rst");
        jobs.delete();
        jobs_total = 4;
        plan_jobs();
        run_jobs();
      end
      default: begin
        plan_jobs();
        run_jobs();
      end
    endcase

    coef_poke_en = 1'b0;
    repeat (100) @(posedge clk);
    checks++;
    if (expect_q.size() != 0 || drive_q.size() != 0)
      fail($sformatf("%0d items never came out", expect_q.size() + drive_q.size()));
    if (one_set && test_name == "random") begin
      checks++;
      $display("tb_chest: %0d estimate reads by the interpolator, %0d expected", ready_reads,
               window_reads);
      if (ready_reads != window_reads)
        fail($sformatf(
             "%0d estimate reads by the interpolator, %0d for a sliding window",
             ready_reads,
             window_reads
             ));
    end
    for (int s = 0; s < NSET; s++) begin
      checks++;
      if (frees_seen[s] != set_last_sent[s])
        fail($sformatf("set %0d: %0d frees for %0d last items", s, frees_seen[s], set_last_sent[s]
             ));
    end
    $display(
        "tb_chest: tracking: %0d slopes checked (%0d skipped as noise), %0d phase differences checked (%0d skipped)",
        trk_checked, trk_skipped, dph_checked, dph_skipped);
    if (dph_cost_n > 0)
      $display(
          "TRACKING chunk sums against the per-pilot phase difference: mean %0.4f rad, largest %0.4f rad over %0d",
          dph_cost_sum / real'(dph_cost_n),
          dph_cost_max,
          dph_cost_n
      );
    if (truth_bound > 0.0) begin
      $display(
          "TRACKING phase difference against the truth: largest %0.4f rad over %0d (reference sums %0.4f), bounds %0.4f to %0.4f",
          truth_max, truth_n, truth_ref_max, truth_bound, truth_allowed_max);
      checks++;
      if (truth_n == 0) fail("no phase difference checked against the truth");
      $display(
          "TRACKING phase difference against the per-pilot sum: largest %0.4f rad over %0d, %0d of them a slip or more apart",
          pilot_max, pilot_n, pilot_slip_n);
      if (slips_max > 0) begin
        checks++;
        if (pilot_slip_n == 0) fail("no phase difference checked across a slip");
      end
    end
    $display("tb_chest: %0d timing records read", rec_reads);
    if (ratio_n > 0)
      $display(
          "NOISE diagonal terms against those of the unrounded model pilots: mean ratio %0.4f over %0d",
          ratio_sum / real'(ratio_n),
          ratio_n
      );
    checks++;
    if (trk_q.size() != 0)
      fail($sformatf("%0d tracking measurements with no DMRS job", trk_q.size()));
    $display(
        "tb_chest: %0d DMRS jobs (%0d aborted), %0d items, %0d estimates checked, %0d noise checks skipped, %0d checks, %0d errors",
        dmrs_jobs, dmrs_aborted, items_checked, res_checked, skipped_noise, checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
