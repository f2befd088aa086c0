// Buffers unit testbench

module tb_buffers;

  `include "rfl_defs.vh"
  `include "tb_seed.svh"

  localparam integer NRECT = 5;
  localparam integer INFLIGHT_MAX = 8;
  localparam integer HOLD_SLACK = 400;
  localparam integer NPAT = 4;

  // Clock and resets
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg srst = 1'b0;
  always #1 clk = !clk;

  // Control side
  reg [RFL_D_W-1:0] desc_ctx[0:RFL_NCTX-1];
  reg [RFL_NCTX-1:0] ctl_ctx_valid = '0;
  reg [RFL_NCTX-1:0] ctl_ctx_abort = '0;
  reg ctl_job_start = 1'b0;
  reg ctl_job_ctx = 1'b0;
  reg ctl_attach = 1'b0;
  reg ctl_attach_ctx = 1'b0;
  reg ctl_attach_expire = 1'b0;
  reg ctl_attach_expire_ctx = 1'b0;
  wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc = {desc_ctx[1], desc_ctx[0]};

  // FFT side
  reg fft_slot_req = 1'b0;
  reg fft_slot_ctx = 1'b0;
  reg [RFL_SYM_W-1:0] fft_slot_sym = '0;
  wire buf_slot_ready;
  wire [RFL_BSLOT_W-1:0] buf_slot_id;
  reg fft_wr_valid = 1'b0;
  reg [RFL_BSLOT_W-1:0] fft_wr_slot = '0;
  reg fft_wr_ant = 1'b0;
  reg [RFL_SC_W-1:0] fft_wr_sc = '0;
  reg [RFL_CPLX_W-1:0] fft_wr_data = '0;
  reg fft_sym_done = 1'b0;
  reg [RFL_BSLOT_W-1:0] fft_done_slot = '0;
  reg [RFL_EXP_W-1:0] fft_done_exp0 = '0;
  reg [RFL_EXP_W-1:0] fft_done_exp1 = '0;

  // Chest side
  wire buf_che_valid;
  reg che_buf_ready = 1'b0;
  wire [RFL_BSLOT_W-1:0] buf_che_slot;
  wire buf_che_ctx;
  wire [RFL_SYM_W-1:0] buf_che_sym;
  wire buf_che_set;
  wire [RFL_EXP_W-1:0] buf_che_exp0;
  wire [RFL_EXP_W-1:0] buf_che_exp1;
  reg che_buf_done = 1'b0;
  reg che_rb_req = 1'b0;
  reg [RFL_BSLOT_W-1:0] che_rb_slot = '0;
  reg che_rb_ant = 1'b0;
  reg [RFL_SC_W-1:0] che_rb_sc = '0;
  wire buf_rb_gnt;
  wire buf_rb_rvalid;
  wire [RFL_CPLX_W-1:0] buf_rb_rdata;
  reg [RFL_NESET-1:0] che_es_en = '0;
  reg [RFL_NESET-1:0] che_es_we = '0;
  reg [RFL_NESET*RFL_EST_AW-1:0] che_es_addr = '0;
  reg [RFL_NESET*RFL_CPLX_W-1:0] che_es_wdata = '0;
  wire [RFL_NESET*RFL_CPLX_W-1:0] buf_es_rdata;
  wire buf_re_valid;
  reg che_re_ready = 1'b0;
  wire buf_re_kind;
  wire buf_re_abort;
  wire buf_re_last;
  wire buf_re_ctx;
  wire [RFL_SYM_W-1:0] buf_re_sym;
  wire [RFL_SC_W-1:0] buf_re_sc;
  wire buf_re_set;
  wire buf_re_set_last;
  wire [RFL_CPLX_W-1:0] buf_re_y0;
  wire [RFL_CPLX_W-1:0] buf_re_y1;
  wire [RFL_EXP_W-1:0] buf_re_exp0;
  wire [RFL_EXP_W-1:0] buf_re_exp1;
  reg che_set_free = 1'b0;
  reg che_set_free_id = 1'b0;

  // PDCCH estimator side
  wire buf_pdc_valid;
  reg pdc_buf_ready = 1'b0;
  wire [RFL_BSLOT_W-1:0] buf_pdc_slot;
  wire buf_pdc_ctx;
  wire [RFL_SYM_W-1:0] buf_pdc_sym;
  wire buf_pdc_cs;
  wire [RFL_EXP_W-1:0] buf_pdc_exp0;
  wire [RFL_EXP_W-1:0] buf_pdc_exp1;
  wire buf_pdc_final;
  reg pdc_buf_done = 1'b0;
  reg pdc_rb_req = 1'b0;
  reg [RFL_BSLOT_W-1:0] pdc_rb_slot = '0;
  reg [RFL_SC_W-1:0] pdc_rb_sc = '0;
  wire buf_pdc_rb_gnt;
  wire buf_pdc_rb_rvalid;
  wire [RFL_CPLX_W-1:0] buf_pdc_rb_y0;
  wire [RFL_CPLX_W-1:0] buf_pdc_rb_y1;

  rfl_buffers dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .srst                 (srst),
      .ctl_ctx_desc         (ctl_ctx_desc),
      .ctl_ctx_valid        (ctl_ctx_valid),
      .ctl_ctx_abort        (ctl_ctx_abort),
      .ctl_job_start        (ctl_job_start),
      .ctl_job_ctx          (ctl_job_ctx),
      .ctl_attach           (ctl_attach),
      .ctl_attach_ctx       (ctl_attach_ctx),
      .ctl_attach_expire    (ctl_attach_expire),
      .ctl_attach_expire_ctx(ctl_attach_expire_ctx),
      .fft_slot_req         (fft_slot_req),
      .fft_slot_ctx         (fft_slot_ctx),
      .fft_slot_sym         (fft_slot_sym),
      .buf_slot_ready       (buf_slot_ready),
      .buf_slot_id          (buf_slot_id),
      .fft_wr_valid         (fft_wr_valid),
      .fft_wr_slot          (fft_wr_slot),
      .fft_wr_ant           (fft_wr_ant),
      .fft_wr_sc            (fft_wr_sc),
      .fft_wr_data          (fft_wr_data),
      .fft_sym_done         (fft_sym_done),
      .fft_done_slot        (fft_done_slot),
      .fft_done_exp0        (fft_done_exp0),
      .fft_done_exp1        (fft_done_exp1),
      .buf_che_valid        (buf_che_valid),
      .che_buf_ready        (che_buf_ready),
      .buf_che_slot         (buf_che_slot),
      .buf_che_ctx          (buf_che_ctx),
      .buf_che_sym          (buf_che_sym),
      .buf_che_set          (buf_che_set),
      .buf_che_exp0         (buf_che_exp0),
      .buf_che_exp1         (buf_che_exp1),
      .che_buf_done         (che_buf_done),
      .che_rb_req           (che_rb_req),
      .che_rb_slot          (che_rb_slot),
      .che_rb_ant           (che_rb_ant),
      .che_rb_sc            (che_rb_sc),
      .buf_rb_gnt           (buf_rb_gnt),
      .buf_rb_rvalid        (buf_rb_rvalid),
      .buf_rb_rdata         (buf_rb_rdata),
      .che_es_en            (che_es_en),
      .che_es_we            (che_es_we),
      .che_es_addr          (che_es_addr),
      .che_es_wdata         (che_es_wdata),
      .buf_es_rdata         (buf_es_rdata),
      .buf_re_valid         (buf_re_valid),
      .che_re_ready         (che_re_ready),
      .buf_re_kind          (buf_re_kind),
      .buf_re_abort         (buf_re_abort),
      .buf_re_last          (buf_re_last),
      .buf_re_ctx           (buf_re_ctx),
      .buf_re_sym           (buf_re_sym),
      .buf_re_sc            (buf_re_sc),
      .buf_re_set           (buf_re_set),
      .buf_re_set_last      (buf_re_set_last),
      .buf_re_y0            (buf_re_y0),
      .buf_re_y1            (buf_re_y1),
      .buf_re_exp0          (buf_re_exp0),
      .buf_re_exp1          (buf_re_exp1),
      .che_set_free         (che_set_free),
      .che_set_free_id      (che_set_free_id),
      .buf_pdc_valid        (buf_pdc_valid),
      .pdc_buf_ready        (pdc_buf_ready),
      .buf_pdc_slot         (buf_pdc_slot),
      .buf_pdc_ctx          (buf_pdc_ctx),
      .buf_pdc_sym          (buf_pdc_sym),
      .buf_pdc_cs           (buf_pdc_cs),
      .buf_pdc_exp0         (buf_pdc_exp0),
      .buf_pdc_exp1         (buf_pdc_exp1),
      .buf_pdc_final        (buf_pdc_final),
      .pdc_buf_done         (pdc_buf_done),
      .pdc_rb_req           (pdc_rb_req),
      .pdc_rb_slot          (pdc_rb_slot),
      .pdc_rb_sc            (pdc_rb_sc),
      .buf_pdc_rb_gnt       (buf_pdc_rb_gnt),
      .buf_pdc_rb_rvalid    (buf_pdc_rb_rvalid),
      .buf_pdc_rb_y0        (buf_pdc_rb_y0),
      .buf_pdc_rb_y1        (buf_pdc_rb_y1)
  );

  // ---------------------------------------------------------------------------
  // Records

  typedef class job_rec;

  class sym_rec;
    job_rec job;
    int l;
    int slot;
    int nsc;
    bit [RFL_CPLX_W-1:0] w0[];
    bit [RFL_CPLX_W-1:0] w1[];
    bit [RFL_EXP_W-1:0] e0;
    bit [RFL_EXP_W-1:0] e1;
    longint t_take;
    longint t_written = -1;
  endclass

  class job_rec;
    int uid;
    int ctx;
    longint t_start;
    bit has_pd;
    bit pending;
    bit attached;
    longint t_attach = -1;
    bit expired;
    longint t_expire = -1;
    bit aborted;
    longint t_abort = -1;
    bit complete;
    longint t_final = -1;
    bit freed;
    bit cut_by_reset;
    logic [RFL_D_W-1:0] desc;
    logic [RFL_D_W-1:0] pd_desc;
    longint plan_attach = -1;
    longint plan_abort = -1;
    bit abort_on_dmrs;
    bit abort_on_pdcch;
    bit lookahead;
    bit data_over;
    // PDCCH items, CORESET c of symbol l at c*RFL_NSYM + l
    bit has_pdcch;
    bit pdc_item[2*RFL_NSYM];
    bit pdc_taken[2*RFL_NSYM];
    longint pdc_done[2*RFL_NSYM];
    // expected stream
    int re_sym[$];
    int re_sc[$];
    bit re_setlast[$];
    int next_re;
    int after_abort;
    bit pd_sym[RFL_NSYM];
    bit dm_sym[RFL_NSYM];
    bit used[RFL_NSYM];
    int dmrs_of[RFL_NSYM];
    int re_count[RFL_NSYM];
    int re_seen[RFL_NSYM];
    longint t_sym_last[RFL_NSYM];
    // DMRS jobs
    int dm_set[RFL_NSYM];
    bit dm_taken[RFL_NSYM];
    longint dm_done[RFL_NSYM];
    bit dm_users[RFL_NSYM];
    sym_rec syms[RFL_NSYM];
    function new();
      for (int l = 0; l < RFL_NSYM; l++) begin /*verilator unroll_disable*/
        dm_set[l] = -1;
        dm_done[l] = -1;
        pdc_done[l] = -1;
        pdc_done[RFL_NSYM+l] = -1;
        t_sym_last[l] = -1;
        syms[l] = null;
      end
    endfunction
  endclass

  class fft_item;
    job_rec job;
    int l;
    longint t_ready;
  endclass

  class dmrs_item;
    job_rec job;
    int l;
    int slot;
    int set;
    int phase;
    longint t_wait;
    int rd_ant;
    int rd_sc;
    int wr_idx;
  endclass

  class read_item;
    sym_rec rec;
    int ant;
    int sc;
  endclass

  class pdc_item_t;
    job_rec job;
    int l;
    int cs;
    int slot;
    sym_rec rec;
    int phase;
    longint t_wait;
    int sc;
    int sc_end;
  endclass

  class pdc_read;
    sym_rec rec;
    int sc;
  endclass

  class free_item;
    int set;
    longint t_due;
  endclass

  class est_check;
    int set;
    int addr;
    bit [RFL_CPLX_W-1:0] want;
    int uid;
    int l;
  endclass

  // ---------------------------------------------------------------------------
  // Configuration

  int seed = 1;
  string test_name = "random";
  int n_slots = 40;
  int cfg_nrb = 12;
  int sym_period;
  int xform;
  int hold_max;
  int p_job = 90;
  int p_nopd = 8;
  int p_pend = 25;
  int p_expire = 20;
  int p_abort = 6;
  int p_weird = 8;
  int p_rect = 40;
  int ready_pct = 60;
  int stall_pct = 0;
  int chest_pct = 40;
  int p_pdcch = 0;
  int pdc_pct = 50;
  int srst_slot = -1;
  int rstn_slot = -1;
  bit rate_test = 0;
  bit lookahead_test = 0;
  longint watchdog;

  // ---------------------------------------------------------------------------
  // State

  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  int uid_next = 1;
  job_rec ctx_job[RFL_NCTX];
  longint ctx_freed_at[RFL_NCTX];
  job_rec expect_q[$];
  job_rec all_jobs[$];
  sym_rec slot_occ[RFL_NBSLOT];
  int air_slot = -1;
  longint slot_t0 = 0;
  job_rec slot_job;
  bit traffic_on = 1'b1;
  int n_started = 0;
  int n_complete = 0;
  int n_aborted = 0;
  int n_expired = 0;
  int n_drops = 0;
  int n_res = 0;
  int n_markers = 0;
  int n_dmrs = 0;
  int n_reads = 0;
  int n_est = 0;
  int n_regrant = 0;
  int n_stalls = 0;
  int n_abort_expire = 0;
  int n_abort_chest = 0;
  int n_abort_wait = 0;
  int n_lookahead = 0;
  int n_lookahead_want = 0;
  int n_pdc_jobs = 0;
  int n_pdc_reads = 0;
  int n_pdc_final = 0;
  int n_pdc_abort = 0;
  int n_pdc_share = 0;
  int n_pdc_wait = 0;

  // FFT
  fft_item fft_q[$];
  int fft_state = 0;
  fft_item fft_cur;
  sym_rec fft_rec;
  int fft_ant;
  int fft_sc;
  longint fft_req_since = -1;

  // Chest
  dmrs_item che_q[$];
  read_item rd_q[$];
  read_item rd_pipe[$];
  free_item free_q[$];
  est_check est_pipe[$];
  int set_owner_uid[RFL_NESET];
  job_rec set_owner_job[RFL_NESET];
  int set_owner_sym[RFL_NESET];
  bit set_freed[RFL_NESET];
  bit set_read[RFL_NESET];
  longint stall_until = 0;

  // PDCCH consumer
  pdc_item_t pdc_cur = null;
  pdc_read pdc_q[$];
  pdc_read pdc_pipe[$];
  longint pdc_offer_since = -1;
  longint pdc_stall_until = 0;
  int pdc_starve = 0;

  // Rate measurement
  longint rate_first[RFL_NSYM];
  longint rate_cycles[RFL_NSYM];
  int rate_cnt[RFL_NSYM];

  // ---------------------------------------------------------------------------
  // Helpers

  task automatic fail(string msg);
    errors++;
    $display("ERROR %0d @%0d: %s", errors, cycle, msg);
    if (errors >= 20) begin
      $fatal(1, "TEST FAILED: too many errors");
    end
  endtask

  // Count a check and format its message only when it fails
`define CHECK(cond, msg) \
  begin \
    checks++; \
    if (!(cond)) fail(msg); \
  end

  // Rectangle fields: SSB, CORESET 0, CORESET 1, rate matching 0 and 1
  typedef struct {
    int rb0[NRECT];
    int nrb[NRECT];
    int sym[NRECT];
  } rects_t;

  // Reference model and stimulus helpers, kept in a class so that the
  // simulator compiles them once instead of at every call
  class model;
    static int p_rect = 40;
    static int p_weird = 8;

    static function int urand(int lo, int hi);
      if (hi <= lo) return lo;
      return lo + int'($urandom % (hi - lo + 1));
    endfunction

    static function bit chance(int pct);
      return int'($urandom % 100) < pct;
    endfunction

    static function bit [RFL_CPLX_W-1:0] pattern(int uid, int l, int addr);
      return RFL_CPLX_W'((uid * 977 + l * 131 + addr * 17 + 5) ^ (uid << 13));
    endfunction

    static function int fld(logic [RFL_D_W-1:0] d, int lsb, int w);
      logic [RFL_D_W-1:0] x = d >> lsb;
      return int'(x[31:0]) & ((1 << w) - 1);
    endfunction

    static task put(ref logic [RFL_D_W-1:0] d, input int lsb, input int w, input int v);
      logic [RFL_D_W-1:0] m = ((RFL_D_W'(1) << w) - 1) << lsb;
      d = (d & ~m) | ((RFL_D_W'(v) << lsb) & m);
    endtask

    // ---------------------------------------------------------------------------
    // Reference model of the PDSCH REs and the DMRS choice

    static function rects_t get_rects(logic [RFL_D_W-1:0] d);
      rects_t t;
      t.rb0[0] = fld(d, RFL_D_SSB_RB0_LSB, RFL_RB_W);
      t.nrb[0] = fld(d, RFL_D_SSB_NRB_LSB, RFL_RB_W);
      t.sym[0] = fld(d, RFL_D_SSB_SYM_LSB, RFL_NSYM);
      t.rb0[1] = fld(d, RFL_D_CS0_RB0_LSB, RFL_RB_W);
      t.nrb[1] = fld(d, RFL_D_CS0_NRB_LSB, RFL_RB_W);
      t.sym[1] = fld(d, RFL_D_CS0_SYM_LSB, RFL_NSYM);
      t.rb0[2] = fld(d, RFL_D_CS1_RB0_LSB, RFL_RB_W);
      t.nrb[2] = fld(d, RFL_D_CS1_NRB_LSB, RFL_RB_W);
      t.sym[2] = fld(d, RFL_D_CS1_SYM_LSB, RFL_NSYM);
      t.rb0[3] = fld(d, RFL_D_RM0_RB0_LSB, RFL_RB_W);
      t.nrb[3] = fld(d, RFL_D_RM0_NRB_LSB, RFL_RB_W);
      t.sym[3] = fld(d, RFL_D_RM0_SYM_LSB, RFL_NSYM);
      t.rb0[4] = fld(d, RFL_D_RM1_RB0_LSB, RFL_RB_W);
      t.nrb[4] = fld(d, RFL_D_RM1_NRB_LSB, RFL_RB_W);
      t.sym[4] = fld(d, RFL_D_RM1_SYM_LSB, RFL_NSYM);
      return t;
    endfunction

    static function bit rect_cut(rects_t t, int r, int l);
      for (int k = 0; k < NRECT; k++) begin /*verilator unroll_disable*/
        if (t.sym[k][l] && r >= t.rb0[k] && r < t.rb0[k] + t.nrb[k]) return 1'b1;
      end
      return 1'b0;
    endfunction

    static function bit cdm_cut(logic [RFL_D_W-1:0] d, int i);
      int n = fld(d, RFL_D_CDM_LSB, 2);
      int g;
      if (d[RFL_D_DMTYPE_BIT]) g = (i % 6) / 2;
      else g = i % 2;
      return g < n;
    endfunction

    static function int nearest_dmrs(job_rec j, int l);
      int dp = -1;
      int dn = -1;
      int run = 0;
      if (j.dm_sym[l]) return l;
      for (int s = l - 1; s >= 0; s--) begin /*verilator unroll_disable*/
        if (j.dm_sym[s]) begin
          dp = s;
          break;
        end
      end
      for (int s = l + 1; s < RFL_NSYM; s++) begin /*verilator unroll_disable*/
        if (j.dm_sym[s]) begin
          dn = s;
          break;
        end
      end
      if (dp < 0) return dn;
      if (dn < 0) return dp;
      for (int s = l; s <= dn; s++) run += j.pd_sym[s];
      if (dn - l < l - dp && run <= 3) return dn;
      return dp;
    endfunction

    static task build_expect(job_rec j);
      logic [RFL_D_W-1:0] d = j.desc;
      int nrb = fld(d, RFL_D_NRB_LSB, RFL_RB_W);
      bit any_dm = 0;
      int last_of[RFL_NSYM];
      rects_t rects = get_rects(d);
      j.re_sym.delete();
      j.re_sc.delete();
      j.re_setlast.delete();
      for (int l = 0; l < RFL_NSYM; l++) begin /*verilator unroll_disable*/
        j.pd_sym[l] = d[RFL_D_PDSCH_BIT] && d[RFL_D_PDSYM_LSB+l];
        j.dm_sym[l] = d[RFL_D_PDSCH_BIT] && d[RFL_D_DMSYM_LSB+l];
        any_dm |= j.dm_sym[l];
        j.used[l] = 0;
        j.re_count[l] = 0;
        j.dm_users[l] = 0;
        last_of[l] = -1;
      end
      if (!any_dm) begin
        for (int l = 0; l < RFL_NSYM; l++) j.pd_sym[l] = 0;
      end
      for (int l = 0; l < RFL_NSYM; l++) begin /*verilator unroll_disable*/
        j.dmrs_of[l] = j.pd_sym[l] ? nearest_dmrs(j, l) : -1;
        if (!j.pd_sym[l]) continue;
        for (int r = 0; r < nrb; r++) begin /*verilator unroll_disable*/
          if (!d[RFL_D_ALLOC_LSB+r] || rect_cut(rects, r, l)) continue;
          for (int i = 0; i < 12; i++) begin /*verilator unroll_disable*/
            if (j.dm_sym[l] && cdm_cut(d, i)) continue;
            j.re_sym.push_back(l);
            j.re_sc.push_back(12 * r + i);
            j.re_setlast.push_back(1'b0);
            j.re_count[l]++;
          end
        end
        if (j.re_count[l] > 0) begin
          j.used[l] = 1;
          j.dm_users[j.dmrs_of[l]] = 1;
        end
      end
      foreach (j.re_sym[n]) last_of[j.dmrs_of[j.re_sym[n]]] = n;
      for (int l = 0; l < RFL_NSYM; l++) begin /*verilator unroll_disable*/
        if (last_of[l] >= 0) j.re_setlast[last_of[l]] = 1'b1;
      end
    endtask

    // ---------------------------------------------------------------------------
    // Descriptor generation

    static task gen_rects(ref logic [RFL_D_W-1:0] d, input int nrb);
      int start;
      if (chance(p_rect)) begin
        put(d, RFL_D_SSB_RB0_LSB, RFL_RB_W, urand(0, nrb - 1));
        put(d, RFL_D_SSB_NRB_LSB, RFL_RB_W, urand(1, 40));
        start = urand(0, 10);
        put(d, RFL_D_SSB_SYM_LSB, RFL_NSYM, 4'hf << start);
      end
      if (chance(p_rect + 10)) begin
        if (chance(30)) begin
          put(d, RFL_D_CS0_RB0_LSB, RFL_RB_W, 0);
          put(d, RFL_D_CS0_NRB_LSB, RFL_RB_W, nrb);
        end else begin
          put(d, RFL_D_CS0_RB0_LSB, RFL_RB_W, urand(0, nrb - 1));
          put(d, RFL_D_CS0_NRB_LSB, RFL_RB_W, urand(1, nrb));
        end
        put(d, RFL_D_CS0_SYM_LSB, RFL_NSYM, (1 << urand(1, 3)) - 1);
      end
      if (chance(p_rect / 2)) begin
        put(d, RFL_D_CS1_RB0_LSB, RFL_RB_W, urand(0, nrb - 1));
        put(d, RFL_D_CS1_NRB_LSB, RFL_RB_W, urand(1, nrb));
        put(d, RFL_D_CS1_SYM_LSB, RFL_NSYM, urand(1, 3) << urand(0, 11));
      end
      if (chance(p_rect / 2)) begin
        put(d, RFL_D_RM0_RB0_LSB, RFL_RB_W, urand(0, nrb - 1));
        put(d, RFL_D_RM0_NRB_LSB, RFL_RB_W, urand(0, nrb));
        put(d, RFL_D_RM0_SYM_LSB, RFL_NSYM, urand(0, 16383));
      end
      if (chance(p_rect / 2)) begin
        put(d, RFL_D_RM1_RB0_LSB, RFL_RB_W, urand(0, nrb + 2));
        put(d, RFL_D_RM1_NRB_LSB, RFL_RB_W, urand(1, 4));
        put(d, RFL_D_RM1_SYM_LSB, RFL_NSYM, urand(0, 16383));
      end
    endtask

    // PDCCH output of either CORESET, with a rectangle inside the carrier. A
    // share of CORESETs sits in the PDSCH's DMRS symbols, so that the chest
    // and the PDCCH estimator read the same slot.
    static task gen_pdcch(ref logic [RFL_D_W-1:0] d, input int nrb, input int pct);
      int rb0;
      int len;
      int mask;
      int dm;
      for (int c = 0; c < 2; c++) begin
        d[RFL_D_PDCCH0_BIT+c] = 1'b0;
        if (!chance(pct)) continue;
        rb0 = chance(20) ? 0 : urand(0, nrb - 1);
        len = chance(20) ? nrb - rb0 : urand(1, nrb - rb0);
        if (chance(10)) rb0 = nrb - len;
        dm = fld(d, RFL_D_DMSYM_LSB, RFL_NSYM);
        if (d[RFL_D_PDSCH_BIT] && dm != 0 && chance(30)) mask = dm;
        else if (chance(70)) mask = ((1 << urand(1, 3)) - 1) << urand(0, 2);
        else mask = urand(1, 16383);
        d[RFL_D_PDCCH0_BIT+c] = 1'b1;
        put(d, c ? RFL_D_CS1_RB0_LSB : RFL_D_CS0_RB0_LSB, RFL_RB_W, rb0);
        put(d, c ? RFL_D_CS1_NRB_LSB : RFL_D_CS0_NRB_LSB, RFL_RB_W, len);
        put(d, c ? RFL_D_CS1_SYM_LSB : RFL_D_CS0_SYM_LSB, RFL_NSYM, mask);
        put(d, c ? RFL_D_CS1_NID_LSB : RFL_D_CS0_NID_LSB, RFL_PDC_NID_W, urand(0, 65535));
        put(d, c ? RFL_D_CS1_BUNDLE_LSB : RFL_D_CS0_BUNDLE_LSB, RFL_PDC_BUNDLE_W, urand(0, 3));
        d[c ? RFL_D_CS1_GRAN_BIT : RFL_D_CS0_GRAN_BIT] = chance(50);
      end
    endtask

    static task gen_pd(ref logic [RFL_D_W-1:0] d, input int nrb);
      int mode;
      int a;
      int b;
      int s;
      int e;
      int pos;
      int nadd;
      bit [RFL_NSYM-1:0] pd = '0;
      bit [RFL_NSYM-1:0] dm = '0;
      bit [RFL_RB_MAX-1:0] alloc = '0;

      // Allocation: full, one run, both edges with a gap, or scattered
      mode = urand(0, 3);
      case (mode)
        0: for (int r = 0; r < nrb; r++) alloc[r] = 1'b1;
        1: begin
          a = urand(0, nrb - 1);
          b = urand(a, nrb - 1);
          for (int r = a; r <= b; r++) alloc[r] = 1'b1;
        end
        2: begin
          a = urand(0, nrb / 2);
          b = urand(a + 1, nrb - 1);
          for (int r = 0; r < nrb; r++) alloc[r] = (r <= a) || (r >= b);
        end
        default: begin
          for (int r = 0; r < nrb; r++) alloc[r] = chance(50);
          alloc[0] = chance(70);
          alloc[nrb-1] = chance(70);
        end
      endcase
      if (alloc == '0) alloc[urand(0, nrb - 1)] = 1'b1;

      // Symbols: mapping type A, type B, or an arbitrary DMRS subset
      if (chance(p_weird)) begin
        s = urand(0, 8);
        e = urand(s + 1, 13);
        for (int l = s; l <= e; l++) pd[l] = 1'b1;
        for (int l = s; l <= e; l++) dm[l] = chance(30);
        if (dm == '0) dm[urand(s, e)] = 1'b1;
      end else if (chance(75)) begin
        s = urand(0, 2);
        e = chance(60) ? 13 : urand(s + 3, 13);
        pos = chance(50) ? 2 : 3;
        if (pos < s) pos = s;
        for (int l = s; l <= e; l++) pd[l] = 1'b1;
        dm[pos] = 1'b1;
        nadd = urand(0, 3);
        if (nadd == 1) dm[chance(50) ? 11 : 9] = 1'b1;
        if (nadd == 2) begin
          dm[7]  = 1'b1;
          dm[11] = 1'b1;
        end
        if (nadd == 3) begin
          dm[5]  = 1'b1;
          dm[8]  = 1'b1;
          dm[11] = 1'b1;
        end
        dm &= pd;
      end else begin
        s = urand(0, 12);
        e = s + (chance(40) ? 1 : chance(50) ? 3 : 6);
        if (e > 13) e = 13;
        for (int l = s; l <= e; l++) pd[l] = 1'b1;
        dm[s] = 1'b1;
        if (e - s >= 6 && chance(50)) dm[s+4] = 1'b1;
      end

      // Bits above the carrier are outside the descriptor's meaning and must be ignored
    if (chance(20)) begin
      for (int r = nrb; r < RFL_RB_MAX; r++) alloc[r] = chance(50);
    end
    for (int r = 0; r < RFL_RB_MAX; r++) d[RFL_D_ALLOC_LSB+r] = alloc[r];
      put(d, RFL_D_PDSYM_LSB, RFL_NSYM, int'(pd));
      put(d, RFL_D_DMSYM_LSB, RFL_NSYM, int'(dm));
      d[RFL_D_DMTYPE_BIT] = chance(50);
      put(d, RFL_D_CDM_LSB, 2, d[RFL_D_DMTYPE_BIT] ? urand(1, 3) : urand(1, 2));
      d[RFL_D_LAYERS_BIT] = 1'b0;
      put(d, RFL_D_NID_LSB, 16, urand(0, 65535));
      gen_rects(d, nrb);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Control model

  task automatic job_abort(job_rec j, string why);
    // A job whose data output has ended is still aborted while its PDCCH
    // output is outstanding
    if (j.aborted || j.freed || ((j.complete || j.expired) && pdc_over(j))) return;
    j.aborted = 1'b1;
    j.t_abort = cycle;
    n_aborted++;
    foreach (che_q[n]) if (che_q[n].job == j) n_abort_chest++;
    for (int s = 0; s < RFL_NBSLOT; s++) begin
      if (slot_occ[s] != null && slot_occ[s].job == j && slot_occ[s].t_written >= 0) begin
        n_abort_wait++;
        break;
      end
    end
    ctl_ctx_abort[j.ctx] <= 1'b1;
    if (test_name != "rate") $display("  [%0d] job %0d aborted (%s)", cycle, j.uid, why);
  endtask

  task automatic job_free(job_rec j);
    j.freed = 1'b1;
    ctx_freed_at[j.ctx] = cycle;
    ctx_job[j.ctx] = null;
    ctl_ctx_valid[j.ctx] <= 1'b0;
    ctl_ctx_abort[j.ctx] <= 1'b0;
  endtask

  task automatic start_job();
    job_rec j;
    int ctx = -1;
    int nrb;
    logic [RFL_D_W-1:0] d;
    for (int c = 0; c < RFL_NCTX; c++) begin /*verilator unroll_disable*/
      if (ctx_job[c] == null && ctx_freed_at[c] < slot_t0 && ctx < 0) ctx = c;
    end
    if (ctx < 0) return;
    j = new();
    j.uid = uid_next++;
    j.ctx = ctx;
    j.t_start = cycle;
    nrb = model::chance(80) ? cfg_nrb : model::urand(4, cfg_nrb);
    d = '0;
    for (int i = 0; i < RFL_D_W; i++) d[i] = model::chance(50);
    model::put(d, RFL_D_TAG_LSB, RFL_TAG_W, j.uid % 256);
    model::put(d, RFL_D_NRB_LSB, RFL_RB_W, nrb);
    for (int i = RFL_D_SSB_RB0_LSB; i < RFL_D_MU_BIT; i++) d[i] = 1'b0;
    for (int i = RFL_D_PD_LSB; i < RFL_D_W; i++) d[i] = 1'b0;
    d[RFL_D_PBCH_BIT] = 1'b0;
    if (rate_test) begin
      for (int r = 0; r < nrb; r++) d[RFL_D_ALLOC_LSB+r] = 1'b1;
      model::put(d, RFL_D_PDSYM_LSB, RFL_NSYM, 14'h3fff);
      model::put(d, RFL_D_DMSYM_LSB, RFL_NSYM, 14'h0004);
      model::put(d, RFL_D_CDM_LSB, 2, 1);
      d[RFL_D_PDSCH_BIT]   = 1'b1;
      d[RFL_D_PENDING_BIT] = 1'b0;
    end else if (lookahead_test) begin
      // Use two PDSCH symbols with DMRS 2, so that a held job leaves two slots for the next one
      for (int r = 0; r < nrb; r++) d[RFL_D_ALLOC_LSB+r] = 1'b1;
      model::put(d, RFL_D_PDSYM_LSB, RFL_NSYM, 14'h000c);
      model::put(d, RFL_D_DMSYM_LSB, RFL_NSYM, 14'h0004);
      d[RFL_D_DMTYPE_BIT] = model::chance(50);
      model::put(d, RFL_D_CDM_LSB, 2, 1);
      d[RFL_D_PDSCH_BIT]   = 1'b1;
      d[RFL_D_PENDING_BIT] = 1'b0;
      j.lookahead = (air_slot % 2 == 1);
      if (j.lookahead) n_lookahead_want++;
    end else if (model::chance(p_nopd)) begin
      model::gen_rects(d, nrb);
      d[RFL_D_PDSCH_BIT]   = 1'b0;
      d[RFL_D_PENDING_BIT] = 1'b0;
      model::gen_pdcch(d, nrb, p_pdcch);
    end else begin
      model::gen_rects(d, nrb);
      j.pd_desc = d;
      model::gen_pd(j.pd_desc, nrb);
      if (test_name == "directed") begin
        directed_pd(j.pd_desc, nrb, (j.uid - 1) % 8);
        d = j.pd_desc;
      end
      j.pd_desc[RFL_D_PDSCH_BIT] = 1'b1;
      j.pd_desc[RFL_D_PENDING_BIT] = 1'b0;
      model::gen_pdcch(j.pd_desc, nrb, p_pdcch);
      if (model::chance(p_pend)) begin
        // The PDSCH part of a pending job holds junk that must be ignored
        d = j.pd_desc;
        for (int i = RFL_D_PD_LSB; i < RFL_D_W; i++) d[i] = model::chance(50);
        d[RFL_D_PDSCH_BIT] = 1'b1;
        d[RFL_D_PENDING_BIT] = 1'b1;
        j.pending = 1'b1;
        if (!model::chance(p_expire)) j.plan_attach = slot_t0 + model::urand(2, 5 * sym_period - 2);
      end else begin
        d = j.pd_desc;
      end
    end
    if (!rate_test) gen_pd_check(d);
    j.desc = d;
    j.has_pd = d[RFL_D_PDSCH_BIT] || d[RFL_D_PENDING_BIT];
    for (int c = 0; c < 2; c++) begin /*verilator unroll_disable*/
      if (!d[RFL_D_PDCCH0_BIT+c]) continue;
      for (int l = 0; l < RFL_NSYM; l++) begin /*verilator unroll_disable*/
        if (d[(c ? RFL_D_CS1_SYM_LSB : RFL_D_CS0_SYM_LSB)+l]) begin
          j.pdc_item[c*RFL_NSYM+l] = 1'b1;
          j.has_pdcch = 1'b1;
        end
      end
    end
    if (j.has_pd && !j.pending) begin
      j.attached = 1'b1;
      j.t_attach = cycle;
      model::build_expect(j);
    end
    if (j.has_pd && model::chance(p_abort)) begin
      if (!j.pending && model::chance(40)) j.abort_on_dmrs = 1'b1;
      else j.plan_abort = slot_t0 + model::urand(0, (j.pending ? 6 : 16) * sym_period);
    end else if (j.has_pdcch && model::chance(p_abort)) begin
      if (model::chance(60)) j.abort_on_pdcch = 1'b1;
      else j.plan_abort = slot_t0 + model::urand(0, 8 * sym_period);
    end
    desc_ctx[ctx] <= d;
    ctl_ctx_valid[ctx] <= 1'b1;
    ctl_job_start <= 1'b1;
    ctl_job_ctx <= ctx[0];
    ctx_job[ctx] = j;
    slot_job = j;
    all_jobs.push_back(j);
    if (j.has_pd) expect_q.push_back(j);
    n_started++;
  endtask

  // Corner cases, one per job in turn
  task automatic directed_pd(ref logic [RFL_D_W-1:0] d, input int nrb, input int which);
    logic [RFL_D_W-1:0] keep = d;
    for (int i = RFL_D_SSB_RB0_LSB; i < RFL_D_MU_BIT; i++) d[i] = 1'b0;
    for (int i = RFL_D_PD_LSB; i < RFL_D_W; i++) d[i] = 1'b0;
    for (int r = 0; r < nrb; r++) d[RFL_D_ALLOC_LSB+r] = 1'b1;
    model::put(d, RFL_D_CDM_LSB, 2, 1);
    model::put(d, RFL_D_NID_LSB, 16, fld_nid(keep));
    case (which)
      0: begin
        // DMRS 5 loses its only users to a rate-matching pattern
        model::put(d, RFL_D_PDSYM_LSB, RFL_NSYM, 14'h3fff);
        model::put(d, RFL_D_DMSYM_LSB, RFL_NSYM, 14'h0924);
        model::put(d, RFL_D_CDM_LSB, 2, 2);
        model::put(d, RFL_D_RM0_NRB_LSB, RFL_RB_W, nrb);
        model::put(d, RFL_D_RM0_SYM_LSB, RFL_NSYM, 14'h0050);
      end
      1: begin
        // Every PDSCH RE falls under CORESET 1
        for (int r = 0; r < nrb; r++) d[RFL_D_ALLOC_LSB+r] = (r >= 2 && r <= 5);
        model::put(d, RFL_D_PDSYM_LSB, RFL_NSYM, 14'h03fc);
        model::put(d, RFL_D_DMSYM_LSB, RFL_NSYM, 14'h0004);
        model::put(d, RFL_D_CS1_NRB_LSB, RFL_RB_W, nrb);
        model::put(d, RFL_D_CS1_SYM_LSB, RFL_NSYM, 14'h03fc);
      end
      2: begin
        // Both carrier edges with a gap, SSB and CORESET 0 overlaps, data-free DMRS symbols
        for (int r = 0; r < nrb; r++) d[RFL_D_ALLOC_LSB+r] = (r < 3) || (r >= nrb - 3);
        model::put(d, RFL_D_PDSYM_LSB, RFL_NSYM, 14'h3fff);
        model::put(d, RFL_D_DMSYM_LSB, RFL_NSYM, 14'h0808);
        d[RFL_D_DMTYPE_BIT] = 1'b1;
        model::put(d, RFL_D_CDM_LSB, 2, 3);
        model::put(d, RFL_D_SSB_RB0_LSB, RFL_RB_W, 1);
        model::put(d, RFL_D_SSB_NRB_LSB, RFL_RB_W, 4);
        model::put(d, RFL_D_SSB_SYM_LSB, RFL_NSYM, 14'h00f0);
        model::put(d, RFL_D_CS0_NRB_LSB, RFL_RB_W, 2);
        model::put(d, RFL_D_CS0_SYM_LSB, RFL_NSYM, 14'h0003);
      end
      3: begin
        // Four stored symbols wait for the first DMRS
        model::put(d, RFL_D_PDSYM_LSB, RFL_NSYM, 14'h3fff);
        model::put(d, RFL_D_DMSYM_LSB, RFL_NSYM, 14'h0008);
      end
      4: begin
        // Mapping type B with an additional DMRS and a pattern past the carrier edge
        model::put(d, RFL_D_PDSYM_LSB, RFL_NSYM, 14'h0fe0);
        model::put(d, RFL_D_DMSYM_LSB, RFL_NSYM, 14'h0220);
        d[RFL_D_DMTYPE_BIT] = 1'b1;
        model::put(d, RFL_D_RM1_RB0_LSB, RFL_RB_W, nrb - 1);
        model::put(d, RFL_D_RM1_NRB_LSB, RFL_RB_W, 4);
        model::put(d, RFL_D_RM1_SYM_LSB, RFL_NSYM, 14'h0540);
      end
      5: begin
        // Symbols 9 and 10 wait for DMRS 11, symbols 7 and 8 take DMRS 3
        model::put(d, RFL_D_PDSYM_LSB, RFL_NSYM, 14'h3fff);
        model::put(d, RFL_D_DMSYM_LSB, RFL_NSYM, 14'h0808);
        d[RFL_D_DMTYPE_BIT] = 1'b1;
        model::put(d, RFL_D_CDM_LSB, 2, 2);
      end
      7: begin
        // DMRS 2 and 5 have no user, so only DMRS 8 needs its set past the job's data
        model::put(d, RFL_D_PDSYM_LSB, RFL_NSYM, 14'h3fff);
        model::put(d, RFL_D_DMSYM_LSB, RFL_NSYM, 14'h0124);
        model::put(d, RFL_D_CDM_LSB, 2, 2);
        model::put(d, RFL_D_RM0_NRB_LSB, RFL_RB_W, nrb);
        model::put(d, RFL_D_RM0_SYM_LSB, RFL_NSYM, 14'h001b);
        model::put(d, RFL_D_RM1_NRB_LSB, RFL_RB_W, nrb);
        model::put(d, RFL_D_RM1_SYM_LSB, RFL_NSYM, 14'h00c0);
      end
      default: begin
        // A DMRS in every PDSCH symbol
        model::put(d, RFL_D_PDSYM_LSB, RFL_NSYM, 14'h01f0);
        model::put(d, RFL_D_DMSYM_LSB, RFL_NSYM, 14'h01f0);
      end
    endcase
  endtask

  function automatic int fld_nid(logic [RFL_D_W-1:0] d);
    return model::fld(d, RFL_D_NID_LSB, 16);
  endfunction

  // A descriptor must keep the flags consistent with its kind
  task automatic gen_pd_check(logic [RFL_D_W-1:0] d);
    if (d[RFL_D_PENDING_BIT] && !d[RFL_D_PDSCH_BIT]) fail("generator made PENDING without PDSCH");
  endtask

  // CORESET symbols with PDCCH output until they have been read
  function automatic bit pdc_left(job_rec j, int l);
    for (int c = 0; c < 2; c++) begin
      if (j.pdc_item[c*RFL_NSYM+l] && j.pdc_done[c*RFL_NSYM+l] < 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A CORESET symbol that the PDCCH consumer has taken and not yet finished
  function automatic bit pdc_busy(job_rec j, int l);
    for (int c = 0; c < 2; c++) begin
      if (j.pdc_taken[c*RFL_NSYM+l] && j.pdc_done[c*RFL_NSYM+l] < 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic longint pdc_last_done(job_rec j, int l);
    longint t = -1;
    for (int c = 0; c < 2; c++) begin
      if (j.pdc_done[c*RFL_NSYM+l] > t) t = j.pdc_done[c*RFL_NSYM+l];
    end
    return t;
  endfunction

  // The PDCCH side of a job is over once every item is read or, after an
  // abort, once the consumer holds none of them
  function automatic bit pdc_over(job_rec j);
    if (!j.has_pdcch) return 1'b1;
    if (j.aborted) begin
      if (pdc_cur != null && pdc_cur.job == j) return 1'b0;
      if (buf_pdc_valid && buf_pdc_ctx == j.ctx[0]) return 1'b0;
      return 1'b1;
    end
    for (int l = 0; l < RFL_NSYM; l++) if (pdc_left(j, l)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit sym_needed(job_rec j, int l);
    if (j == null || j.aborted || j.freed) return 1'b0;
    if (pdc_left(j, l)) return 1'b1;
    if (j.expired) return 1'b0;
    if (!j.has_pd) return 1'b0;
    if (!j.attached) return 1'b1;
    return j.desc[RFL_D_PDSYM_LSB+l] || j.desc[RFL_D_DMSYM_LSB+l];
  endfunction

  task automatic control_step();
    ctl_job_start <= 1'b0;
    ctl_attach <= 1'b0;
    ctl_attach_expire <= 1'b0;

    // Slot boundary and symbol windows
    if (cycle == slot_t0 + 14 * sym_period || air_slot < 0) begin
      if (air_slot >= 0) slot_t0 = slot_t0 + 14 * sym_period;
      else slot_t0 = cycle;
      air_slot++;
      if (slot_job != null && !slot_job.has_pd && !slot_job.freed) slot_job.data_over = 1'b1;
      slot_job = null;
      if (air_slot >= n_slots) traffic_on = 1'b0;
      if (traffic_on && (rate_test ? (air_slot % 2 == 0) : model::chance(p_job))) start_job();
      if (air_slot % 10 == 0 || rate_test) begin
        $display("[%0d] slot %0d: jobs %0d started, %0d done, %0d aborted, %0d expired, %0d drops, %0d REs, %0d checks",
                 cycle, air_slot, n_started, n_complete, n_aborted, n_expired, n_drops, n_res, checks);
      end
    end
    for (int l = 0; l < RFL_NSYM; l++) begin /*verilator unroll_disable*/
      if (cycle == slot_t0 + l * sym_period && sym_needed(slot_job, l)) begin
        fft_item f = new();
        f.job = slot_job;
        f.l = l;
        f.t_ready = slot_t0 + (l + 1) * sym_period + xform;
        fft_q.push_back(f);
      end
    end

    // Attach, expiry and aborts
    for (int c = 0; c < RFL_NCTX; c++) begin
      job_rec j = ctx_job[c];
      /*verilator unroll_disable*/
      if (j == null) continue;
      if (j.pending && !j.attached && !j.expired && !j.aborted) begin
        if (j.plan_attach >= 0 && cycle == j.plan_attach) begin
          j.attached = 1'b1;
          j.t_attach = cycle;
          j.desc = j.pd_desc;
          model::build_expect(j);
          desc_ctx[c] <= j.pd_desc;
          ctl_attach <= 1'b1;
          ctl_attach_ctx <= c[0];
        end else if (cycle == j.t_start + 5 * sym_period) begin
          logic [RFL_D_W-1:0] d = j.desc;
          j.expired = 1'b1;
          j.t_expire = cycle;
          d[RFL_D_PDSCH_BIT] = 1'b0;
          d[RFL_D_PENDING_BIT] = 1'b0;
          j.desc = d;
          desc_ctx[c] <= d;
          ctl_attach_expire <= 1'b1;
          ctl_attach_expire_ctx <= c[0];
          n_expired++;
          foreach (expect_q[n]) begin
            if (expect_q[n] == j) begin
              expect_q.delete(n);
              break;
            end
          end
        end
      end
      // An aborted pending job may still see its expiry pulse, and keeps its abort marker
      if (j.pending && !j.attached && !j.expired && j.aborted && cycle == j.t_start + 5 * sym_period) begin
        logic [RFL_D_W-1:0] d = j.desc;
        d[RFL_D_PDSCH_BIT] = 1'b0;
        d[RFL_D_PENDING_BIT] = 1'b0;
        desc_ctx[c] <= d;
        ctl_attach_expire <= 1'b1;
        ctl_attach_expire_ctx <= c[0];
        n_abort_expire++;
      end
      if (j.plan_abort >= 0 && cycle == j.plan_abort) job_abort(j, "control");
      if (j.expired && cycle >= j.t_expire + 2 && pdc_over(j)) j.data_over = 1'b1;
      if (j.complete && cycle >= j.t_final + 6) j.data_over = 1'b1;
      if (j.data_over && !j.freed && pdc_over(j)) job_free(j);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Slot ownership rules of the reference model

  function automatic longint release_time(sym_rec s);
    job_rec j;
    longint t;
    if (s == null) return 0;
    j = s.job;
    if (s.t_written < 0) return -1;
    t = s.t_written;
    if (j.dm_taken[s.l] && j.dm_done[s.l] < 0) return -1;
    if (j.dm_taken[s.l] && j.dm_done[s.l] > t) t = j.dm_done[s.l];
    if (pdc_busy(j, s.l)) return -1;
    if (!j.aborted && !j.freed && pdc_left(j, s.l)) return -1;
    if (pdc_last_done(j, s.l) > t) t = pdc_last_done(j, s.l);
    if (j.aborted) return (j.t_abort > t) ? j.t_abort : t;
    if (j.expired) return (j.t_expire > t) ? j.t_expire : t;
    if (j.complete) return (j.t_final > t) ? j.t_final : t;
    if (!j.has_pd) return t;
    if (!j.attached) return -1;
    if (j.t_attach > t) t = j.t_attach;
    if (j.dm_sym[s.l] && !j.dm_taken[s.l]) return -1;
    if (j.used[s.l]) begin
      if (j.t_sym_last[s.l] < 0) return -1;
      if (j.t_sym_last[s.l] > t) t = j.t_sym_last[s.l];
    end
    return t;
  endfunction

  task automatic check_regrant(int slot);
    sym_rec s = slot_occ[slot];
    job_rec j;
    if (s == null) return;
    j = s.job;
    n_regrant++;
    `CHECK(s.t_written >= 0, $sformatf("slot %0d given again while the FFT still writes it", slot));
    `CHECK(!pdc_busy(j, s.l),
          $sformatf("slot %0d released while the PDCCH consumer reads it (job %0d sym %0d)", slot, j.uid, s.l));
    `CHECK(j.aborted || j.freed || !pdc_left(j, s.l),
          $sformatf("slot %0d released before its PDCCH was read (job %0d sym %0d)", slot, j.uid, s.l));
    if (!j.has_pd) return;
    if (j.aborted || j.expired || j.complete) begin
      `CHECK(!(j.dm_taken[s.l] && j.dm_done[s.l] < 0),
            $sformatf("slot %0d released while the chest reads it (job %0d sym %0d)", slot, j.uid, s.l));
      return;
    end
    `CHECK(j.attached, $sformatf("slot %0d of pending job %0d sym %0d released before attach", slot, j.uid, s.l));
    if (!j.attached) return;
    if (j.dm_sym[s.l]) begin
      `CHECK(j.dm_done[s.l] >= 0,
            $sformatf("DMRS slot %0d (job %0d sym %0d) released before the chest finished", slot, j.uid, s.l));
    end
    if (j.used[s.l]) begin
      `CHECK(j.re_count[s.l] - j.re_seen[s.l] <= INFLIGHT_MAX,
            $sformatf("slot %0d (job %0d sym %0d) released with %0d of %0d REs unread", slot, j.uid, s.l,
                      j.re_count[s.l] - j.re_seen[s.l], j.re_count[s.l]));
    end
  endtask

  task automatic check_held();
    longint t;
    if (!fft_slot_req || buf_slot_ready || fft_req_since < 0 || cycle - fft_req_since < 4) return;
    for (int s = 0; s < RFL_NBSLOT; s++) begin /*verilator unroll_disable*/
      if (slot_occ[s] == null) continue;
      t = release_time(slot_occ[s]);
      if (t >= 0 && cycle - t > HOLD_SLACK && cycle - fft_req_since > HOLD_SLACK) begin
        fail($sformatf("slot %0d (job %0d sym %0d) held %0d cycles after it was no longer needed", s,
                       slot_occ[s].job.uid, slot_occ[s].l, cycle - t));
        slot_occ[s] = null;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // FFT model

  task automatic fft_step();
    fft_wr_valid <= 1'b0;
    fft_sym_done <= 1'b0;
    case (fft_state)
      0: begin
        if (fft_q.size() > 0 && fft_q[0].t_ready <= cycle) begin
          fft_cur = fft_q.pop_front();
          if (fft_cur.job.aborted || fft_cur.job.freed
              || (fft_cur.job.expired && !pdc_left(fft_cur.job, fft_cur.l))) begin
            fft_cur = null;
          end else begin
            fft_slot_req <= 1'b1;
            fft_slot_ctx <= fft_cur.job.ctx[0];
            fft_slot_sym <= fft_cur.l[RFL_SYM_W-1:0];
            fft_req_since = cycle + 1;
            fft_state = 1;
          end
        end
      end
      1: begin
        if (fft_slot_req && buf_slot_ready) begin
          check_regrant(buf_slot_id);
          fft_rec = new();
          fft_rec.job = fft_cur.job;
          fft_rec.l = fft_cur.l;
          fft_rec.slot = buf_slot_id;
          fft_rec.nsc = 12 * model::fld(fft_cur.job.desc, RFL_D_NRB_LSB, RFL_RB_W);
          fft_rec.w0 = new[fft_rec.nsc];
          fft_rec.w1 = new[fft_rec.nsc];
          fft_rec.e0 = RFL_EXP_W'($urandom);
          fft_rec.e1 = RFL_EXP_W'($urandom);
          fft_rec.t_take = cycle;
          slot_occ[buf_slot_id] = fft_rec;
          fft_cur.job.syms[fft_cur.l] = fft_rec;
          fft_slot_req <= 1'b0;
          fft_req_since = -1;
          fft_ant = 0;
          fft_sc = 0;
          fft_state = 2;
        end else if (cycle >= fft_cur.t_ready + hold_max) begin
          fft_slot_req <= 1'b0;
          fft_req_since = -1;
          n_drops++;
          job_abort(fft_cur.job, $sformatf("no slot for symbol %0d", fft_cur.l));
          fft_state = 0;
        end else if (fft_cur.job.aborted && model::chance(5)) begin
          fft_slot_req <= 1'b0;
          fft_req_since = -1;
          fft_state = 0;
        end
      end
      2: begin
        if (fft_ant == 2) begin
          fft_sym_done <= 1'b1;
          fft_done_slot <= fft_rec.slot[RFL_BSLOT_W-1:0];
          fft_done_exp0 <= fft_rec.e0;
          fft_done_exp1 <= fft_rec.e1;
          fft_rec.t_written = cycle + 1;
          fft_state = 0;
        end else if (!model::chance(8)) begin
          bit [RFL_CPLX_W-1:0] w = RFL_CPLX_W'($urandom);
          if (fft_ant == 0) fft_rec.w0[fft_sc] = w;
          else fft_rec.w1[fft_sc] = w;
          fft_wr_valid <= 1'b1;
          fft_wr_slot <= fft_rec.slot[RFL_BSLOT_W-1:0];
          fft_wr_ant <= fft_ant[0];
          fft_wr_sc <= fft_sc[RFL_SC_W-1:0];
          fft_wr_data <= w;
          fft_sc++;
          if (fft_sc == fft_rec.nsc) begin
            fft_sc = 0;
            fft_ant++;
          end
        end
      end
      default: fft_state = 0;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Chest model: DMRS jobs

  task automatic expect_dmrs(job_rec j, int l, int slot, int set);
    sym_rec s = j.syms[l];
    n_dmrs++;
    `CHECK(j.attached && !j.expired, $sformatf("DMRS job for job %0d that is not attached", j.uid));
    `CHECK(j.dm_sym[l], $sformatf("DMRS job for job %0d sym %0d, not a DMRS symbol", j.uid, l));
    `CHECK(!j.dm_taken[l], $sformatf("DMRS job for job %0d sym %0d sent twice", j.uid, l));
    for (int e = 0; e < l; e++) begin /*verilator unroll_disable*/
      `CHECK(!j.dm_sym[e] || j.dm_taken[e] || j.aborted,
            $sformatf("DMRS job for job %0d sym %0d before sym %0d", j.uid, l, e));
    end
    foreach (expect_q[n]) begin
      job_rec o = expect_q[n];
      if (o == j) break;
      if (o.aborted || !o.attached) continue;
      for (int e = 0; e < RFL_NSYM; e++) begin /*verilator unroll_disable*/
        `CHECK(!o.dm_sym[e] || o.dm_taken[e] || o.complete,
              $sformatf("DMRS job of job %0d before DMRS %0d of earlier job %0d", j.uid, e, o.uid));
      end
    end
    `CHECK(s != null && s.slot == slot && s.t_written >= 0,
          $sformatf("DMRS job for job %0d sym %0d names slot %0d", j.uid, l, slot));
    if (s != null) begin
      `CHECK(buf_che_exp0 == s.e0 && buf_che_exp1 == s.e1,
            $sformatf("DMRS job exponents %0d %0d, expected %0d %0d", buf_che_exp0, buf_che_exp1, s.e0, s.e1));
    end
    if (set_owner_job[set] != null) begin
      job_rec o = set_owner_job[set];
      int d = set_owner_sym[set];
      bit ok = set_freed[set] || (o.dm_done[d] >= 0 && (!o.dm_users[d] || o.aborted) && !set_read[set]);
      `CHECK(ok, $sformatf("set %0d given to job %0d sym %0d while job %0d sym %0d still uses it", set, j.uid,
                          l, o.uid, d));
    end

    // Count DMRS jobs sent while an earlier job still has REs to deliver
    if (expect_q.size() > 0 && expect_q[0] != j) begin
      n_lookahead++;
      if (lookahead_test) begin
        $display("  [%0d] DMRS job of job %0d sym %0d sent ahead of job %0d", cycle, j.uid, l, expect_q[0].uid);
      end
    end
    if (j.lookahead) begin
      `CHECK(expect_q.size() > 0 && expect_q[0] != j,
            $sformatf("DMRS job of job %0d sym %0d held until the earlier job finished", j.uid, l));
    end

    set_owner_job[set] = j;
    set_owner_sym[set] = l;
    set_freed[set] = 1'b0;
    set_read[set] = 1'b0;
    j.dm_taken[l] = 1'b1;
    j.dm_set[l] = set;
  endtask

  // The next DMRS job due, in job order and symbol order
  function automatic bit dmrs_due();
    foreach (expect_q[n]) begin
      job_rec o = expect_q[n];
      if (o.aborted) continue;
      if (!o.attached) return 1'b0;
      for (int d = 0; d < RFL_NSYM; d++) begin
        if (o.dm_sym[d] && !o.dm_taken[d]) begin
          return o.syms[d] != null && o.syms[d].t_written >= 0 && cycle - o.t_attach > HOLD_SLACK / 2;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic bit set_idle();
    for (int k = 0; k < RFL_NESET; k++) begin
      job_rec o = set_owner_job[k];
      if (o == null || set_freed[k]) return 1'b1;
      if (o.dm_done[set_owner_sym[k]] >= 0 && !o.dm_users[set_owner_sym[k]] && !o.aborted) return 1'b1;
    end
    return 1'b0;
  endfunction

  int dmrs_starve = 0;
  int re_starve = 0;

  task automatic chest_step(output int es_wr_set, output int es_wr_addr, output bit [RFL_CPLX_W-1:0] es_wr_data);
    dmrs_item q;
    es_wr_set = -1;
    es_wr_addr = 0;
    es_wr_data = '0;
    che_buf_done <= 1'b0;
    che_rb_req <= 1'b0;

    // A DMRS job must follow once its symbol is stored and a set is free
    if (!buf_che_valid && dmrs_due() && set_idle()) dmrs_starve++;
    else dmrs_starve = 0;
    if (dmrs_starve == HOLD_SLACK) fail("DMRS job not sent although its symbol is stored and a set is free");

    // Accept a DMRS job
    if (buf_che_valid && che_buf_ready) begin
      job_rec j = ctx_job[buf_che_ctx];
      if (j == null) begin
        fail($sformatf("DMRS job for free context %0d", buf_che_ctx));
      end else begin
        dmrs_item it = new();
        expect_dmrs(j, buf_che_sym, buf_che_slot, buf_che_set);
        if (j.abort_on_dmrs && j.plan_abort < 0) j.plan_abort = cycle + model::urand(1, sym_period / 10);
        it.job = j;
        it.l = buf_che_sym;
        it.slot = buf_che_slot;
        it.set = buf_che_set;
        it.phase = 0;
        it.t_wait = cycle + model::urand(0, sym_period / 8);
        it.rd_ant = 0;
        it.rd_sc = 0;
        it.wr_idx = 0;
        che_q.push_back(it);
      end
    end
    che_buf_ready <= (che_q.size() + (buf_che_valid && che_buf_ready) < 2) && model::chance(chest_pct);

    // Returned words, two cycles after the grant
    if (buf_rb_rvalid) begin
      if (rd_pipe.size() == 0) begin
        fail("read data without a request");
      end else begin
        read_item r = rd_pipe.pop_front();
        bit [RFL_CPLX_W-1:0] want = r.ant ? r.rec.w1[r.sc] : r.rec.w0[r.sc];
        n_reads++;
        `CHECK(buf_rb_rdata == want, $sformatf("chest read slot %0d ant %0d sc %0d: %06h, expected %06h",
                                               r.rec.slot, r.ant, r.sc, buf_rb_rdata, want));
      end
    end
    if (che_rb_req && buf_rb_gnt) begin
      // The request taken at this edge was queued when it was driven
    end else if (che_rb_req) begin
      // Not granted: the same request stays queued and is driven again
    end

    if (che_q.size() == 0) return;
    q = che_q[0];
    case (q.phase)
      0: if (cycle >= q.t_wait) q.phase = 1;
      1: begin
        // Read both antennas of the slot, honouring the grant
        if (rd_q.size() > 0 && !(che_rb_req && buf_rb_gnt)) begin
          che_rb_req <= 1'b1;
        end else if (rd_q.size() > 0) begin
          rd_pipe.push_back(rd_q.pop_front());
        end
        if (rd_q.size() == 0 && (q.job.aborted && model::chance(2))) q.rd_ant = 2;
        if (rd_q.size() == 0 && q.rd_ant < 2 && model::chance(80)) begin
          read_item r = new();
          r.rec = q.job.syms[q.l];
          r.ant = q.rd_ant;
          r.sc = q.rd_sc;
          rd_q.push_back(r);
          che_rb_req <= 1'b1;
          che_rb_slot <= q.slot[RFL_BSLOT_W-1:0];
          che_rb_ant <= q.rd_ant[0];
          che_rb_sc <= q.rd_sc[RFL_SC_W-1:0];
          q.rd_sc += (r.rec.nsc > 64) ? model::urand(1, 3) : 1;
          if (q.rd_sc >= r.rec.nsc) begin
            q.rd_sc = 0;
            q.rd_ant++;
          end
        end
        if (q.rd_ant >= 2 && rd_q.size() == 0 && rd_pipe.size() == 0 && !che_rb_req) q.phase = 2;
      end
      2: begin
        // Write a recognisable pattern into the estimate set
        if (q.wr_idx < NPAT) begin
          es_wr_set = q.set;
          es_wr_addr = q.wr_idx * 97;
          es_wr_data = model::pattern(q.job.uid, q.l, q.wr_idx);
          q.wr_idx++;
        end else begin
          q.t_wait = cycle + model::urand(0, 40);
          q.phase = 3;
        end
      end
      default: begin
        if (cycle >= q.t_wait) begin
          che_buf_done <= 1'b1;
          q.job.dm_done[q.l] = cycle + 1;
          void'(che_q.pop_front());
        end
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // PDCCH consumer

  // The oldest live job with PDCCH items not yet taken, and its next item
  function automatic job_rec pdc_head(output int l_next, output int cs_next);
    l_next = -1;
    cs_next = -1;
    foreach (all_jobs[k]) begin
      job_rec j = all_jobs[k];
      if (!j.has_pdcch || j.aborted || j.freed) continue;
      for (int l = 0; l < RFL_NSYM; l++) begin
        for (int c = 0; c < 2; c++) begin
          if (j.pdc_item[c*RFL_NSYM+l] && !j.pdc_taken[c*RFL_NSYM+l]) begin
            l_next = l;
            cs_next = c;
            return j;
          end
        end
      end
    end
    return null;
  endfunction

  function automatic bit pdc_due();
    int l;
    int c;
    job_rec j = pdc_head(l, c);
    if (j == null || pdc_cur != null) return 1'b0;
    return j.syms[l] != null && j.syms[l].t_written >= 0 && slot_occ[j.syms[l].slot] == j.syms[l];
  endfunction

  task automatic pdc_step();
    pdc_buf_done <= 1'b0;
    pdc_rb_req <= 1'b0;

    // A job must be offered once its symbol is stored and the consumer is idle
    if (!buf_pdc_valid && pdc_due()) pdc_starve++;
    else pdc_starve = 0;
    if (pdc_starve == HOLD_SLACK) fail("PDCCH job not offered although its symbol is stored");
    if (buf_pdc_valid && pdc_offer_since < 0) pdc_offer_since = cycle;

    // Accept a job and check it against the expected order
    if (buf_pdc_valid && pdc_buf_ready) begin
      job_rec j = ctx_job[buf_pdc_ctx];
      int l_next;
      int cs_next;
      job_rec h = pdc_head(l_next, cs_next);
      if (j == null) begin
        fail($sformatf("PDCCH job for free context %0d", buf_pdc_ctx));
      end else begin
        pdc_item_t it = new();
        int idx = buf_pdc_cs * RFL_NSYM + buf_pdc_sym;
        bit more = 1'b0;
        n_pdc_jobs++;
        if (j.aborted) begin
          `CHECK(pdc_offer_since <= j.t_abort + 2,
                $sformatf("PDCCH job of job %0d offered %0d cycles after its abort", j.uid, pdc_offer_since - j.t_abort));
        end else begin
          `CHECK(h == j, $sformatf("PDCCH job of job %0d ahead of job %0d", j.uid, (h == null) ? -1 : h.uid));
          `CHECK(buf_pdc_sym == l_next && buf_pdc_cs == cs_next,
                $sformatf("PDCCH job %0d: symbol %0d CORESET %0d, expected symbol %0d CORESET %0d", j.uid,
                          buf_pdc_sym, buf_pdc_cs, l_next, cs_next));
        end
        `CHECK(j.pdc_item[idx] && !j.pdc_taken[idx],
              $sformatf("PDCCH job %0d symbol %0d CORESET %0d not due", j.uid, buf_pdc_sym, buf_pdc_cs));
        j.pdc_taken[idx] = 1'b1;
        for (int k = 0; k < 2 * RFL_NSYM; k++) if (j.pdc_item[k] && !j.pdc_taken[k]) more = 1'b1;
        `CHECK(buf_pdc_final == !more, $sformatf("PDCCH job %0d symbol %0d: final flag %0d", j.uid, buf_pdc_sym,
                                                 buf_pdc_final));
        if (buf_pdc_final) n_pdc_final++;
        it.job = j;
        it.l = buf_pdc_sym;
        it.cs = buf_pdc_cs;
        it.slot = buf_pdc_slot;
        it.rec = j.syms[buf_pdc_sym];
        if (it.rec == null) begin
          fail($sformatf("PDCCH job %0d symbol %0d was never stored", j.uid, buf_pdc_sym));
          it.rec = new();
          it.rec.nsc = 0;
        end else begin
          `CHECK(it.rec.slot == buf_pdc_slot && slot_occ[buf_pdc_slot] == it.rec,
                $sformatf("PDCCH job %0d symbol %0d in slot %0d, stored in slot %0d", j.uid, buf_pdc_sym,
                          buf_pdc_slot, it.rec.slot));
          `CHECK(buf_pdc_exp0 == it.rec.e0 && buf_pdc_exp1 == it.rec.e1,
                $sformatf("PDCCH job %0d symbol %0d exponents %0d %0d", j.uid, buf_pdc_sym, buf_pdc_exp0,
                          buf_pdc_exp1));
          if (j.dm_sym[buf_pdc_sym]) n_pdc_share++;
        end
        it.sc = 12 * model::fld(j.desc, buf_pdc_cs ? RFL_D_CS1_RB0_LSB : RFL_D_CS0_RB0_LSB, RFL_RB_W);
        it.sc_end = it.sc + 12 * model::fld(j.desc, buf_pdc_cs ? RFL_D_CS1_NRB_LSB : RFL_D_CS0_NRB_LSB, RFL_RB_W);
        if (it.sc_end > it.rec.nsc) it.sc_end = it.rec.nsc;
        it.phase = 0;
        it.t_wait = cycle + model::urand(0, sym_period / 16);
        if (j.abort_on_pdcch && j.plan_abort < 0) j.plan_abort = cycle + model::urand(1, 200);
        pdc_cur = it;
      end
      pdc_offer_since = -1;
    end

    // Returned words, two cycles after the grant, both antennas
    if (buf_pdc_rb_rvalid) begin
      if (pdc_pipe.size() == 0) begin
        fail("PDCCH read data without a request");
      end else begin
        pdc_read r = pdc_pipe.pop_front();
        n_pdc_reads++;
        `CHECK(buf_pdc_rb_y0 == r.rec.w0[r.sc] && buf_pdc_rb_y1 == r.rec.w1[r.sc],
              $sformatf("PDCCH read slot %0d sc %0d: %06h %06h, expected %06h %06h", r.rec.slot, r.sc,
                        buf_pdc_rb_y0, buf_pdc_rb_y1, r.rec.w0[r.sc], r.rec.w1[r.sc]));
      end
    end
    if (pdc_q.size() > 0 && pdc_rb_req && buf_pdc_rb_gnt) pdc_pipe.push_back(pdc_q.pop_front());

    // Stall now and then while holding a slot
    if (stall_pct > 0 && cycle >= pdc_stall_until && model::chance(1) && $urandom % 1000 < stall_pct / 2) begin
      pdc_stall_until = cycle + model::urand(2, 5) * sym_period;
    end
    pdc_buf_ready <= (pdc_cur == null) && !(buf_pdc_valid && pdc_buf_ready) && model::chance(pdc_pct);

    if (pdc_cur == null) return;
    case (pdc_cur.phase)
      0: if (cycle >= pdc_cur.t_wait && cycle >= pdc_stall_until) pdc_cur.phase = 1;
      1: begin
        // Read the CORESET's subcarriers, honouring the grant
        if (pdc_q.size() > 0) begin
          pdc_rb_req <= 1'b1;
        end else if (pdc_cur.job.aborted && model::chance(3)) begin
          pdc_cur.sc = pdc_cur.sc_end;
          n_pdc_abort++;
        end else if (pdc_cur.sc < pdc_cur.sc_end && cycle >= pdc_stall_until && model::chance(70)) begin
          pdc_read r = new();
          r.rec = pdc_cur.rec;
          r.sc = pdc_cur.sc;
          pdc_q.push_back(r);
          pdc_rb_req <= 1'b1;
          pdc_rb_slot <= pdc_cur.slot[RFL_BSLOT_W-1:0];
          pdc_rb_sc <= pdc_cur.sc[RFL_SC_W-1:0];
          pdc_cur.sc += (pdc_cur.sc_end - pdc_cur.sc > 96) ? model::urand(1, 3) : 1;
        end
        if (pdc_cur.sc >= pdc_cur.sc_end && pdc_q.size() == 0 && pdc_pipe.size() == 0) begin
          pdc_cur.t_wait = cycle + model::urand(0, 20);
          pdc_cur.phase = 2;
        end
      end
      default: begin
        if (cycle >= pdc_cur.t_wait) begin
          pdc_buf_done <= 1'b1;
          pdc_cur.job.pdc_done[pdc_cur.cs*RFL_NSYM+pdc_cur.l] = cycle + 1;
          pdc_cur = null;
        end
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Chest model: RE stream

  task automatic finish_job(job_rec j);
    j.complete = 1'b1;
    j.t_final = cycle;
    n_complete++;
    void'(expect_q.pop_front());
  endtask

  task automatic consume_item(output int es_rd_set, output int es_rd_addr);
    job_rec j;
    int n;
    int l;
    int d;
    sym_rec s;
    es_rd_set = -1;
    es_rd_addr = 0;
    if (expect_q.size() == 0) begin
      fail($sformatf("item for context %0d with no job expected", buf_re_ctx));
      return;
    end
    j = expect_q[0];
    `CHECK(buf_re_ctx == j.ctx[0], $sformatf("item for context %0d, expected job %0d in context %0d", buf_re_ctx,
                                           j.uid, j.ctx));
    if (j.aborted && j.t_abort < cycle) begin
      j.after_abort++;
      `CHECK(j.after_abort <= INFLIGHT_MAX + 1,
            $sformatf("job %0d still sends items %0d cycles after its abort", j.uid, cycle - j.t_abort));
    end
    if (buf_re_kind == RFL_RE_KIND_END[0]) begin
      n_markers++;
      `CHECK(!buf_re_last, "end marker with the last flag");
      `CHECK(!buf_re_set_last || buf_re_abort, "set release on an end marker without abort");
      if (buf_re_abort) begin
        `CHECK(j.aborted, $sformatf("abort marker for job %0d that was not aborted", j.uid));

        // Release the set that the job's REs before the abort still read
        if (buf_re_set_last) begin
          free_item f = new();
          f.set = buf_re_set;
          f.t_due = cycle + model::urand(1, 12);
          free_q.push_back(f);
        end
      end else begin
        `CHECK(j.attached && j.re_sym.size() == 0,
              $sformatf("end marker for job %0d that has %0d REs", j.uid, j.re_sym.size()));
      end
      finish_job(j);
      return;
    end
    n = j.next_re;
    if (!j.attached || n >= j.re_sym.size()) begin
      fail($sformatf("RE for job %0d beyond its %0d REs", j.uid, j.re_sym.size()));
      return;
    end
    l = j.re_sym[n];
    d = j.dmrs_of[l];
    s = j.syms[l];
    n_res++;
    `CHECK(buf_re_sym == l && buf_re_sc == j.re_sc[n],
          $sformatf("job %0d RE %0d: sym %0d sc %0d, expected sym %0d sc %0d", j.uid, n, buf_re_sym, buf_re_sc,
                    l, j.re_sc[n]));
    `CHECK(!buf_re_abort, "RE with the abort flag");
    `CHECK(buf_re_last == (n == j.re_sym.size() - 1), $sformatf("job %0d RE %0d: last flag %0d", j.uid, n,
                                                               buf_re_last));
    `CHECK(buf_re_set_last == j.re_setlast[n], $sformatf("job %0d RE %0d sym %0d: set_last %0d, expected %0d",
                                                        j.uid, n, l, buf_re_set_last, j.re_setlast[n]));
    `CHECK(j.dm_done[d] >= 0 && j.dm_done[d] <= cycle,
          $sformatf("job %0d sym %0d sent before the estimate of DMRS %0d", j.uid, l, d));
    `CHECK(buf_re_set == j.dm_set[d], $sformatf("job %0d sym %0d: set %0d, DMRS %0d has set %0d", j.uid, l,
                                               buf_re_set, d, j.dm_set[d]));
    if (!j.aborted) begin
      `CHECK(set_owner_job[buf_re_set] == j && set_owner_sym[buf_re_set] == d,
            $sformatf("job %0d sym %0d reads set %0d that now belongs to another DMRS", j.uid, l, buf_re_set));
    end
    set_read[buf_re_set] = 1'b1;
    if (s == null) begin
      fail($sformatf("RE of job %0d sym %0d that was never stored", j.uid, l));
    end else begin
      `CHECK(buf_re_y0 == s.w0[buf_re_sc] && buf_re_y1 == s.w1[buf_re_sc],
            $sformatf("job %0d sym %0d sc %0d: words %06h %06h, expected %06h %06h", j.uid, l, buf_re_sc,
                      buf_re_y0, buf_re_y1, s.w0[buf_re_sc], s.w1[buf_re_sc]));
      `CHECK(buf_re_exp0 == s.e0 && buf_re_exp1 == s.e1, $sformatf("job %0d sym %0d: exponents", j.uid, l));
    end
    j.re_seen[l]++;
    if (j.re_seen[l] == j.re_count[l]) j.t_sym_last[l] = cycle;
    if (buf_re_set_last) begin
      free_item f = new();
      f.set = buf_re_set;
      f.t_due = cycle + model::urand(1, 12);
      free_q.push_back(f);
    end
    if (!j.aborted && model::chance(50)) begin
      es_rd_set = buf_re_set;
      es_rd_addr = model::urand(0, NPAT - 1);
      begin
        est_check e = new();
        e.set = buf_re_set;
        e.addr = es_rd_addr;
        e.want = model::pattern(j.uid, d, es_rd_addr);
        e.uid = j.uid;
        e.l = l;
        est_pipe.push_back(e);
      end
      es_rd_addr = es_rd_addr * 97;
    end
    j.next_re++;
    if (rate_test) begin
      if (j.re_seen[l] == 1) rate_first[l] = cycle;
      if (j.re_seen[l] == j.re_count[l]) begin
        rate_cycles[l] += cycle - rate_first[l] + 1;
        rate_cnt[l] += j.re_count[l];
      end
    end
    if (buf_re_last) finish_job(j);
  endtask

  // Block the consumer for a whole even slot and the first seven symbols of
  // the next one, so that the second job's DMRS symbol is stored behind a
  // head job whose REs cannot leave
  function automatic bit lookahead_hold();
    if (!lookahead_test || !traffic_on) return 1'b0;
    return (air_slot % 2 == 0) || (cycle < slot_t0 + 7 * sym_period);
  endfunction

  function automatic bit item_due();
    job_rec j;
    int l;
    if (expect_q.size() == 0) return 1'b0;
    j = expect_q[0];
    if (j.aborted) return cycle - j.t_abort > 4;
    if (!j.attached || cycle - j.t_attach < HOLD_SLACK / 2) return 1'b0;
    if (j.re_sym.size() == 0) return 1'b1;
    if (j.next_re >= j.re_sym.size()) return 1'b0;
    l = j.re_sym[j.next_re];
    return j.syms[l] != null && j.syms[l].t_written >= 0 && j.dm_done[j.dmrs_of[l]] >= 0;
  endfunction

  // Estimate words read back one cycle after the request edge
  est_check est_wait[$];

  task automatic consumer_step(output int es_rd_set, output int es_rd_addr);
    es_rd_set = -1;
    es_rd_addr = 0;
    che_set_free <= 1'b0;

    // Check estimates read in the previous cycle
    while (est_wait.size() > 0) begin
      est_check e = est_wait.pop_front();
      bit [RFL_CPLX_W-1:0] got = buf_es_rdata[e.set*RFL_CPLX_W+:RFL_CPLX_W];
      n_est++;
      `CHECK(got == e.want, $sformatf("job %0d sym %0d: set %0d word %0d is %06h, expected %06h", e.uid, e.l,
                                     e.set, e.addr, got, e.want));
    end
    while (est_pipe.size() > 0) est_wait.push_back(est_pipe.pop_front());

    // The head job must make progress once its next item can be formed
    if (!buf_re_valid && item_due()) re_starve++;
    else re_starve = 0;
    if (re_starve == HOLD_SLACK) fail("RE stream idle although the next item can be sent");

    if (buf_re_valid && che_re_ready) consume_item(es_rd_set, es_rd_addr);

    // Set free pulses
    if (free_q.size() > 0 && free_q[0].t_due <= cycle) begin
      free_item f = free_q.pop_front();
      che_set_free <= 1'b1;
      che_set_free_id <= f.set[0];
      if (set_owner_job[f.set] != null) set_freed[f.set] = 1'b1;
    end

    // Backpressure and long stalls
    if (stall_pct > 0 && cycle >= stall_until && model::chance(1) && $urandom % 1000 < stall_pct) begin
      stall_until = cycle + model::urand(3, 6) * sym_period;
      n_stalls++;
      $display("  [%0d] consumer stalls for %0d cycles", cycle, stall_until - cycle);
    end
    che_re_ready <= (cycle >= stall_until) && !lookahead_hold() && model::chance(ready_pct);
  endtask

  // ---------------------------------------------------------------------------
  // Estimate port arbitration and the main loop

  task automatic drive_es(int wr_set, int wr_addr, bit [RFL_CPLX_W-1:0] wr_data, int rd_set, int rd_addr);
    bit [RFL_NESET-1:0] en = '0;
    bit [RFL_NESET-1:0] we = '0;
    bit [RFL_NESET*RFL_EST_AW-1:0] addr = che_es_addr;
    bit [RFL_NESET*RFL_CPLX_W-1:0] wdata = che_es_wdata;
    if (wr_set >= 0) begin
      en[wr_set] = 1'b1;
      we[wr_set] = 1'b1;
      addr[wr_set*RFL_EST_AW+:RFL_EST_AW] = RFL_EST_AW'(wr_addr);
      wdata[wr_set*RFL_CPLX_W+:RFL_CPLX_W] = wr_data;
    end
    if (rd_set >= 0) begin
      if (rd_set == wr_set) begin
        fail($sformatf("estimate set %0d read for an RE while a DMRS job writes it", rd_set));
        void'(est_pipe.pop_back());
      end else begin
        en[rd_set] = 1'b1;
        addr[rd_set*RFL_EST_AW+:RFL_EST_AW] = RFL_EST_AW'(rd_addr);
      end
    end
    che_es_en <= en;
    che_es_we <= we;
    che_es_addr <= addr;
    che_es_wdata <= wdata;
  endtask

  task automatic reset_models();
    fft_q.delete();
    che_q.delete();
    rd_q.delete();
    rd_pipe.delete();
    free_q.delete();
    est_pipe.delete();
    est_wait.delete();
    expect_q.delete();
    fft_state = 0;
    fft_req_since = -1;
    for (int c = 0; c < RFL_NCTX; c++) begin /*verilator unroll_disable*/
      if (ctx_job[c] != null) begin
        ctx_job[c].freed = 1'b1;
        ctx_job[c].complete = 1'b1;
        ctx_job[c].cut_by_reset = 1'b1;
        ctx_job[c] = null;
      end
      ctx_freed_at[c] = cycle;
    end
    slot_job = null;
    for (int s = 0; s < RFL_NBSLOT; s++) slot_occ[s] = null;
    for (int s = 0; s < RFL_NESET; s++) begin /*verilator unroll_disable*/
      set_owner_job[s] = null;
      set_freed[s] = 1'b1;
      set_read[s] = 1'b0;
    end
    ctl_ctx_valid <= '0;
    ctl_ctx_abort <= '0;
    ctl_job_start <= 1'b0;
    ctl_attach <= 1'b0;
    ctl_attach_expire <= 1'b0;
    fft_slot_req <= 1'b0;
    fft_wr_valid <= 1'b0;
    fft_sym_done <= 1'b0;
    che_buf_ready <= 1'b0;
    che_buf_done <= 1'b0;
    che_rb_req <= 1'b0;
    che_es_en <= '0;
    che_es_we <= '0;
    che_re_ready <= 1'b0;
    che_set_free <= 1'b0;
    pdc_cur = null;
    pdc_q.delete();
    pdc_pipe.delete();
    pdc_offer_since = -1;
    pdc_stall_until = 0;
    pdc_buf_ready <= 1'b0;
    pdc_buf_done <= 1'b0;
    pdc_rb_req <= 1'b0;
  endtask

  bit models_on = 1'b0;
  bit draining = 1'b0;

  always @(posedge clk) begin
    int wr_set;
    int wr_addr;
    bit [RFL_CPLX_W-1:0] wr_data;
    int rd_set;
    int rd_addr;
    seed_process(1);
    cycle++;
    if (models_on) begin
      control_step();
      fft_step();
      check_held();
      chest_step(wr_set, wr_addr, wr_data);
      pdc_step();
      consumer_step(rd_set, rd_addr);
      drive_es(wr_set, wr_addr, wr_data, rd_set, rd_addr);
    end
    if (cycle > watchdog) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

  // ---------------------------------------------------------------------------
  // Resets in mid-traffic

  // Slot handshakes driven from the test sequence, seen at the clock edge
  reg probe_take = 1'b0;
  reg [RFL_BSLOT_W-1:0] probe_id = '0;
  always @(posedge clk) begin
    probe_take <= fft_slot_req && buf_slot_ready;
    probe_id   <= buf_slot_id;
  end

  task automatic soft_reset();
    $display("[%0d] soft reset in mid-traffic", cycle);
    @(negedge clk);
    models_on = 1'b0;
    srst = 1'b1;
    reset_models();
    repeat (3) @(negedge clk);
    `CHECK(!buf_re_valid && !buf_che_valid && !buf_rb_rvalid && !buf_pdc_valid && !buf_pdc_rb_rvalid,
           "outputs active during the soft reset");
    `CHECK(!buf_slot_ready, "slot request accepted during the soft reset");
    srst = 1'b0;
    fft_slot_req = 1'b1;
    fft_slot_ctx = 1'b0;
    fft_slot_sym = 4'd0;
    @(negedge clk);
    `CHECK(probe_take, "slot request refused in the first cycle after the soft reset");
    fft_slot_req = 1'b0;
    fft_sym_done = 1'b1;
    fft_done_slot = probe_id;
    @(negedge clk);
    fft_sym_done = 1'b0;
    repeat (4) @(negedge clk);
    models_on = 1'b1;
  endtask

  task automatic hard_reset();
    $display("[%0d] hardware reset in mid-traffic", cycle);
    @(negedge clk);
    models_on = 1'b0;
    #0.5 rst_n = 1'b0;
    reset_models();
    repeat (3) @(negedge clk);
    `CHECK(!buf_re_valid && !buf_che_valid && !buf_rb_rvalid && !buf_slot_ready && !buf_pdc_valid
           && !buf_pdc_rb_rvalid, "outputs active in reset");
    rst_n = 1'b1;
    fft_slot_req = 1'b1;
    fft_slot_ctx = 1'b0;
    fft_slot_sym = 4'd0;
    @(negedge clk);
    `CHECK(!probe_take, "slot given in the first cycle after the hardware reset");
    @(negedge clk);
    `CHECK(probe_take, "slot request refused in the second cycle after the hardware reset");
    fft_slot_req = 1'b0;
    fft_sym_done = 1'b1;
    fft_done_slot = probe_id;
    @(negedge clk);
    fft_sym_done = 1'b0;
    repeat (4) @(negedge clk);
    models_on = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence

  task automatic leak_probe();
    int got[$];
    $display("[%0d] leak probe: taking every slot", cycle);
    models_on = 1'b0;
    @(negedge clk);
    // Hold the request high so that the takes come back to back
    fft_slot_req = 1'b1;
    fft_slot_ctx = 1'b1;
    fft_slot_sym = 4'd13;
    for (int k = 0; k < RFL_NBSLOT; k++) begin
      int waited = 0;
      @(negedge clk);
      while (!probe_take && waited < 8) begin
        waited++;
        @(negedge clk);
      end
      if (k == RFL_NBSLOT - 1) fft_slot_req = 1'b0;
      `CHECK(probe_take, $sformatf("slot %0d of 4 not free after the drain", k));
      foreach (got[n]) `CHECK(got[n] != probe_id, "the same slot given twice");
      got.push_back(probe_id);
    end
    fft_slot_req = 1'b0;
    @(negedge clk);
    foreach (got[n]) begin
      fft_sym_done = 1'b1;
      fft_done_slot = got[n][RFL_BSLOT_W-1:0];
      @(negedge clk);
    end
    fft_sym_done = 1'b0;
    repeat (4) @(negedge clk);
    `CHECK(buf_slot_ready, "probe slots not released");
    for (int s = 0; s < RFL_NESET; s++) begin /*verilator unroll_disable*/
      `CHECK(dut.u_jobs.set_state[s] == 2'd0, $sformatf("estimate set %0d not free after the drain", s));
    end
  endtask

  function automatic bit all_quiet();
    if (expect_q.size() != 0 || fft_q.size() != 0 || fft_state != 0 || che_q.size() != 0) return 1'b0;
    if (free_q.size() != 0 || buf_re_valid || buf_che_valid) return 1'b0;
    if (pdc_cur != null || buf_pdc_valid) return 1'b0;
    for (int c = 0; c < RFL_NCTX; c++) if (ctx_job[c] != null) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SLOTS=%d", n_slots));
    void'($value$plusargs("NRB=%d", cfg_nrb));
    void'($value$plusargs("READY=%d", ready_pct));
    void'($value$plusargs("PEND=%d", p_pend));
    void'($value$plusargs("EXPIRE=%d", p_expire));
    void'($value$plusargs("ABORT=%d", p_abort));
    void'($value$plusargs("WEIRD=%d", p_weird));
    void'($value$plusargs("RECT=%d", p_rect));
    void'($value$plusargs("STALL=%d", stall_pct));
    void'($value$plusargs("CHEST=%d", chest_pct));
    void'($value$plusargs("PDC=%d", p_pdcch));
    void'($value$plusargs("PDCREADY=%d", pdc_pct));
    void'($value$plusargs("SRST_SLOT=%d", srst_slot));
    void'($value$plusargs("RSTN_SLOT=%d", rstn_slot));
    seed_process(0);
    model::p_rect = p_rect;
    model::p_weird = p_weird;
    rate_test = (test_name == "rate");
    lookahead_test = (test_name == "lookahead");
    if (rate_test) begin
      ready_pct = 100;
      chest_pct = 100;
      p_abort = 0;
    end
    if (lookahead_test) begin
      p_job = 100;
      p_nopd = 0;
      p_pend = 0;
      p_abort = 0;
    end
    if (cfg_nrb < 4) cfg_nrb = 4;
    if (cfg_nrb > RFL_RB_MAX) cfg_nrb = RFL_RB_MAX;
    sym_period = 32880 * cfg_nrb / RFL_RB_MAX;
    if (sym_period < 1600) sym_period = 1600;
    void'($value$plusargs("SYMT=%d", sym_period));
    xform = sym_period * 69 / 100;
    hold_max = sym_period * 70 / 100;
    watchdog = longint'(n_slots + 8) * 14 * sym_period * 2 + 200000;
    for (int c = 0; c < RFL_NCTX; c++) begin /*verilator unroll_disable*/
      desc_ctx[c] = '0;
      ctx_job[c] = null;
      ctx_freed_at[c] = -1;
    end
    for (int s = 0; s < RFL_NESET; s++) begin /*verilator unroll_disable*/
      set_owner_job[s] = null;
      set_freed[s] = 1'b1;
      set_read[s] = 1'b0;
    end
    for (int l = 0; l < RFL_NSYM; l++) begin
      rate_cnt[l] = 0;
      rate_cycles[l] = 0;
    end
    $display("tb_buffers: test %s seed %0d, %0d slots, NRB %0d, symbol %0d cycles, ready %0d%%", test_name, seed,
             n_slots, cfg_nrb, sym_period, ready_pct);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    models_on = 1'b1;

    // Traffic, with resets where asked
    while (traffic_on) begin
      @(negedge clk);
      if (air_slot == srst_slot && cycle == slot_t0 + 6 * sym_period + 17) soft_reset();
      if (air_slot == rstn_slot && cycle == slot_t0 + 9 * sym_period + 5) hard_reset();
    end

    // Drain
    $display("[%0d] traffic stopped, draining", cycle);
    draining = 1'b1;
    while (!all_quiet()) begin
      @(negedge clk);
      if (cycle % 200000 == 0) begin
        $display("[%0d] draining: %0d jobs expected, FFT %0d queued state %0d, chest %0d, PDCCH %0d offer %0d",
                 cycle, expect_q.size(), fft_q.size(), fft_state, che_q.size(), pdc_cur != null, buf_pdc_valid);
        for (int c = 0; c < RFL_NCTX; c++) begin
          if (ctx_job[c] != null) begin
            $display("  context %0d: job %0d aborted %0d complete %0d data over %0d PDCCH over %0d", c,
                     ctx_job[c].uid, ctx_job[c].aborted, ctx_job[c].complete, ctx_job[c].data_over,
                     pdc_over(ctx_job[c]));
          end
        end
      end
    end
    repeat (50) @(negedge clk);
    leak_probe();

    if (rate_test) begin
      real cpr;
      for (int l = 0; l < RFL_NSYM; l++) begin
        if (rate_cnt[l] == 0) continue;
        cpr = real'(rate_cycles[l]) / real'(rate_cnt[l]);
        $display("rate: symbol %0d, %0d REs in %0d cycles, %.3f cycles per RE", l, rate_cnt[l], rate_cycles[l], cpr);
        `CHECK(cpr <= 2.0, $sformatf("symbol %0d took %.3f cycles per RE", l, cpr));
      end
    end

    foreach (all_jobs[k]) begin
      `CHECK(!all_jobs[k].has_pd || all_jobs[k].complete || all_jobs[k].expired,
             $sformatf("job %0d never finished", all_jobs[k].uid));
      if (all_jobs[k].has_pdcch && !all_jobs[k].aborted && !all_jobs[k].cut_by_reset) begin
        for (int i = 0; i < 2 * RFL_NSYM; i++) begin
          `CHECK(!all_jobs[k].pdc_item[i] || all_jobs[k].pdc_done[i] >= 0,
                 $sformatf("job %0d symbol %0d CORESET %0d never read for PDCCH", all_jobs[k].uid,
                           i % RFL_NSYM, i / RFL_NSYM));
        end
      end
    end
    $display("summary: %0d jobs, %0d done, %0d aborted, %0d expired, %0d drops, %0d REs, %0d markers, %0d DMRS jobs",
             n_started, n_complete, n_aborted, n_expired, n_drops, n_res, n_markers, n_dmrs);
    $display("summary: %0d chest reads, %0d estimate checks, %0d slot reuses, %0d stalls, %0d expiries after abort",
             n_reads, n_est, n_regrant, n_stalls, n_abort_expire);
    $display("summary: %0d aborts with stored symbols, %0d aborts while the chest works on the job",
             n_abort_wait, n_abort_chest);
    $display("summary: %0d DMRS jobs sent ahead of an earlier job's REs", n_lookahead);
    $display("summary: %0d PDCCH jobs (%0d final, %0d in DMRS symbols), %0d PDCCH reads, %0d PDCCH jobs cut by an abort",
             n_pdc_jobs, n_pdc_final, n_pdc_share, n_pdc_reads, n_pdc_abort);
    $display("summary: %0d checks, %0d errors", checks, errors);
    if (test_name == "abort") begin
      `CHECK(n_abort_wait > 0 && n_abort_chest > 0, "the abort test missed an abort case");
    end
    if (lookahead_test) begin
      `CHECK(n_lookahead_want > 0 && n_lookahead >= n_lookahead_want,
             $sformatf("%0d of %0d DMRS jobs went ahead of the earlier job's REs", n_lookahead, n_lookahead_want));
    end
    if (test_name == "stall") begin
      `CHECK(n_drops > 0, "the stall test never filled the RE buffer");
    end
    if (p_pdcch > 0) begin
      `CHECK(n_pdc_jobs > 0 && n_pdc_final > 0 && n_pdc_share > 0, "no PDCCH job, final job or shared DMRS symbol");
      if (test_name == "abort") `CHECK(n_pdc_abort > 0, "no abort reached a PDCCH job in progress");
    end
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    if (n_res == 0 && !rate_test) $fatal(1, "TEST FAILED: no RE was checked");
    $display("TEST PASSED %s seed %0d: %0d checks", test_name, seed, checks);
    $finish;
  end


endmodule
