// FFT unit testbench

module tb_fft;

  import tb_fft_ref_pkg::*;

  `include "rfl_defs.vh"

  // Sample pacing and plan figures
  localparam int PAIR_CYCLES = 15;
  localparam int PAIR_GAP_MIN = 8;
  localparam int SYMS_PER_SLOT = 14;
  localparam int PLAN_BUSY_15K = 23900;
  localparam int PLAN_BUSY_30K = 11000;
  localparam int SYMBOL_15K = 32880;
  localparam int SYMBOL_30K = 16440;
  localparam int NBSLOT = RFL_NBSLOT;
  localparam int REQUEST_SLACK = 32;

  // Accuracy limits: every component within 2^-7 of full scale 2^(11+e),
  // RMS error within 2^-6 of the RMS output plus one output LSB
  localparam real MAX_ERR_FS = 1.0 / 128.0;
  localparam real RMS_ERR_REL = 1.0 / 64.0;
  localparam real RMS_ERR_LSB = 1.0;

  typedef enum int {
    WANT_ANY,
    WANT_WRITTEN,
    WANT_DROPPED,
    WANT_DISCARDED
  } want_t;

  typedef enum int {
    OUT_NONE,
    OUT_WRITTEN,
    OUT_DROPPED,
    OUT_DISCARDED,
    OUT_FLUSHED
  } outcome_t;

  typedef enum int {
    K_RANDOM,
    K_GAUSS,
    K_TINY,
    K_TONE,
    K_IMPULSE,
    K_CONST,
    K_ZERO
  } kind_t;

  // One OFDM symbol of the plan, needed or not
  class tb_symbol;
    int       id;
    int       mu;
    int       log2n;
    int       n;
    int       cp;
    int       sym;
    int       slot;
    int       ctx;
    int       nrb;
    int       k;
    bit       needed;
    int       advance;
    string    what;
    int       in_re        [];
    int       in_im        [];
    longint   t            [];
    longint   t_first;
    longint   t_last;
    longint   t_write_last;
    longint   t_ant0_last;
    bit       in_one;
    longint   t_request;
    longint   t_grant;
    longint   t_resolve;
    tb_symbol prev;
    longint   unblock;
    bit       edge_timed;
    bit       edge_ant0;
    int       edge_offset;
    longint   deadline;
    want_t    want;
    outcome_t outcome;
    bit       granted;
    int       bslot;
    int       out_re       [];
    int       out_im       [];
    bit       seen         [];
    int       words        [2 ];
    int       exp_got      [2 ];

    function new(int id, int mu, int cp, int sym, int slot, int ctx, int nrb, bit needed);
      this.id = id;
      this.mu = mu;
      this.log2n = (mu == 0) ? 11 : 10;
      this.n = 1 << this.log2n;
      this.cp = cp;
      this.sym = sym;
      this.slot = slot;
      this.ctx = ctx;
      this.nrb = nrb;
      this.k = 12 * nrb;
      this.needed = needed;
      this.advance = 0;
      this.want = needed ? WANT_WRITTEN : WANT_ANY;
      this.outcome = OUT_NONE;
      this.unblock = 0;
      this.t_request = 0;
      this.edge_timed = 1'b0;
      this.edge_ant0 = 1'b0;
      this.edge_offset = 0;
      this.deadline = 0;
      this.t_grant = 0;
      this.in_re = new[2 * this.n];
      this.in_im = new[2 * this.n];
      this.out_re = new[2 * this.k];
      this.out_im = new[2 * this.k];
      this.seen = new[2 * this.k];
      this.words[0] = 0;
      this.t_ant0_last = 0;
      this.in_one = 1'b0;
      this.words[1] = 0;
    endfunction

    // Compare one antenna with the exact DFT and with the bit-exact model
    function void check(int ant, int e, ref string problems[$], output real max_fs,
                        output real rms_rel);
      int ref_re[];
      int ref_im[];
      int sub_re[];
      int sub_im[];
      real dft_re[];
      real dft_im[];
      int exact_e;
      int overflows;
      real scale = real'(longint'(1) << e);
      real full_scale = scale * 2048.0;
      real err_sq = 0.0;
      real out_sq = 0.0;
      real err_max = 0.0;
      int half = k / 2;
      int mismatches = 0;
      string head = $sformatf("symbol %0d ant %0d", id, ant);

      // Transform of the useful part: window sample n counts from n - w
      sub_re = new[n];
      sub_im = new[n];
      for (int i = 0; i < n; i++) begin
        sub_re[i] = in_re[ant*n+(i+advance)%n];
        sub_im[i] = in_im[ant*n+(i+advance)%n];
      end
      dft_real(log2n, sub_re, sub_im, dft_re, dft_im);
      fft_exact(log2n, sub_re, sub_im, ref_re, ref_im, exact_e, overflows);

      if (words[ant] != k)
        problems.push_back($sformatf("%s: %0d words, expected %0d", head, words[ant], k));
      if (overflows != 0) problems.push_back($sformatf("%s: model overflowed", head));
      if (e != exact_e)
        problems.push_back($sformatf("%s: exponent %0d, model %0d", head, e, exact_e));

      for (int sc = 0; sc < k; sc++) begin
        int  bin = (sc - half + n) % n;
        int  got_re = out_re[ant*k+sc];
        int  got_im = out_im[ant*k+sc];
        real er = real'(got_re) * scale - dft_re[bin];
        real ei = real'(got_im) * scale - dft_im[bin];
        if (!seen[ant*k+sc]) begin
          problems.push_back($sformatf("%s: subcarrier %0d never written", head, sc));
          continue;
        end
        if (got_re != ref_re[bin] || got_im != ref_im[bin]) begin
          mismatches++;
          if (mismatches <= 3) begin
            problems.push_back($sformatf(
                               "%s sc %0d: word (%0d, %0d), model (%0d, %0d)",
                               head,
                               sc,
                               got_re,
                               got_im,
                               ref_re[bin],
                               ref_im[bin]
                               ));
          end
        end
        err_sq += er * er + ei * ei;
        out_sq += dft_re[bin] * dft_re[bin] + dft_im[bin] * dft_im[bin];
        if (er < 0.0) er = -er;
        if (ei < 0.0) ei = -ei;
        if (er > err_max) err_max = er;
        if (ei > err_max) err_max = ei;
      end

      // Accuracy against the exact DFT
      begin
        real rms_err = $sqrt(err_sq / real'(2 * k));
        real rms_out = $sqrt(out_sq / real'(2 * k));
        real rms_limit = RMS_ERR_REL * rms_out + RMS_ERR_LSB * scale;
        if (err_max > MAX_ERR_FS * full_scale) begin
          problems.push_back(
              $sformatf("%s: error %f is %e of full scale", head, err_max, err_max / full_scale));
        end
        if (rms_err > rms_limit) begin
          problems.push_back(
              $sformatf(
              "%s: RMS error %f above %f (output RMS %f)", head, rms_err, rms_limit, rms_out));
        end
        max_fs  = err_max / full_scale;
        rms_rel = rms_err / rms_limit;
      end
    endfunction
  endclass

  // Clock, reset and DUT
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        srst = 1'b0;
  logic                        sym_win_valid = 1'b0;
  logic [      RFL_CPLX_W-1:0] sym_win_a0 = '0;
  logic [      RFL_CPLX_W-1:0] sym_win_a1 = '0;
  logic [      RFL_FFT_AW-1:0] sym_win_idx = '0;
  logic                        sym_win_first = 1'b0;
  logic                        sym_win_last = 1'b0;
  logic [       RFL_SYM_W-1:0] sym_win_sym = '0;
  logic [      RFL_SLOT_W-1:0] sym_win_slot = '0;
  logic [       RFL_CTX_W-1:0] sym_win_ctx = '0;
  logic                        sym_win_mu = 1'b0;
  logic [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc = '0;
  logic [        RFL_NCTX-1:0] ctl_ctx_abort = '0;
  logic                        buf_slot_ready = 1'b0;
  logic [     RFL_BSLOT_W-1:0] buf_slot_id = '0;

  wire                         fft_slot_req;
  wire  [       RFL_CTX_W-1:0] fft_slot_ctx;
  wire  [       RFL_SYM_W-1:0] fft_slot_sym;
  wire                         fft_wr_valid;
  wire  [     RFL_BSLOT_W-1:0] fft_wr_slot;
  wire                         fft_wr_ant;
  wire  [        RFL_SC_W-1:0] fft_wr_sc;
  wire  [      RFL_CPLX_W-1:0] fft_wr_data;
  wire                         fft_sym_done;
  wire  [     RFL_BSLOT_W-1:0] fft_done_slot;
  wire  [       RFL_EXP_W-1:0] fft_done_exp0;
  wire  [       RFL_EXP_W-1:0] fft_done_exp1;
  wire                         fft_drop;
  wire  [       RFL_CTX_W-1:0] fft_drop_ctx;
  logic                          pss_cap_wr = 1'b0;
  logic [      RFL_CAP_AW-1:0]   pss_cap_wr_addr = '0;
  logic [2*RFL_SSB_CPLX_W-1:0]   pss_cap_rd_data = '0;
  logic                          ssb_fft_req_valid = 1'b0;
  logic [      RFL_CAP_AW-1:0]   ssb_fft_req_pos = '0;
  logic [   RFL_SSB_ROT_W-1:0]   ssb_fft_req_rot = '0;
  logic [   RFL_SSB_ROT_W-1:0]   ssb_fft_req_phase = '0;
  wire                         fft_cap_rd_en;
  wire  [      RFL_CAP_AW-1:0] fft_cap_rd_addr;
  wire                         fft_ssb_req_ready;
  wire                         fft_ssb_skip;
  wire                         fft_ssb_valid;
  wire                         fft_ssb_ant;
  wire  [    RFL_SSB_SC_W-1:0] fft_ssb_sc;
  wire  [      RFL_CPLX_W-1:0] fft_ssb_data;
  wire  [       RFL_EXP_W-1:0] fft_ssb_exp;
  wire                         fft_ssb_last;

  always #1 clk = ~clk;

  rfl_fft u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (srst),
      .sym_win_valid (sym_win_valid),
      .sym_win_a0    (sym_win_a0),
      .sym_win_a1    (sym_win_a1),
      .sym_win_idx   (sym_win_idx),
      .sym_win_first (sym_win_first),
      .sym_win_last  (sym_win_last),
      .sym_win_sym   (sym_win_sym),
      .sym_win_slot  (sym_win_slot),
      .sym_win_ctx   (sym_win_ctx),
      .sym_win_mu    (sym_win_mu),
      .ctl_ctx_desc  (ctl_ctx_desc),
      .ctl_ctx_abort (ctl_ctx_abort),
      .fft_slot_req  (fft_slot_req),
      .fft_slot_ctx  (fft_slot_ctx),
      .fft_slot_sym  (fft_slot_sym),
      .buf_slot_ready(buf_slot_ready),
      .buf_slot_id   (buf_slot_id),
      .fft_wr_valid  (fft_wr_valid),
      .fft_wr_slot   (fft_wr_slot),
      .fft_wr_ant    (fft_wr_ant),
      .fft_wr_sc     (fft_wr_sc),
      .fft_wr_data   (fft_wr_data),
      .fft_sym_done  (fft_sym_done),
      .fft_done_slot (fft_done_slot),
      .fft_done_exp0 (fft_done_exp0),
      .fft_done_exp1 (fft_done_exp1),
      .fft_drop      (fft_drop),
      .fft_drop_ctx  (fft_drop_ctx),
      .pss_cap_wr       (pss_cap_wr),
      .pss_cap_wr_addr  (pss_cap_wr_addr),
      .fft_cap_rd_en    (fft_cap_rd_en),
      .fft_cap_rd_addr  (fft_cap_rd_addr),
      .pss_cap_rd_data  (pss_cap_rd_data),
      .ssb_fft_req_valid(ssb_fft_req_valid),
      .fft_ssb_req_ready(fft_ssb_req_ready),
      .ssb_fft_req_pos  (ssb_fft_req_pos),
      .ssb_fft_req_rot  (ssb_fft_req_rot),
      .ssb_fft_req_phase(ssb_fft_req_phase),
      .fft_ssb_skip     (fft_ssb_skip),
      .fft_ssb_valid    (fft_ssb_valid),
      .fft_ssb_ant      (fft_ssb_ant),
      .fft_ssb_sc       (fft_ssb_sc),
      .fft_ssb_data     (fft_ssb_data),
      .fft_ssb_exp      (fft_ssb_exp),
      .fft_ssb_last     (fft_ssb_last)
  );

  // Run state and bookkeeping
  string    test_name;
  int       seed;
  longint   cycle = 0;
  longint   checks = 0;
  int       errors = 0;
  longint   run_limit;
  bit       driver_done = 1'b0;
  bit       ready_random = 1'b0;
  int       release_max = 200;
  int       jitter_max = 40;
  int       pair_period = PAIR_CYCLES;
  longint   rng_state;

  tb_symbol plan                [$];
  tb_symbol inflight            [$];

  // Timed actions on the context inputs
  typedef enum int {
    ACT_ABORT,
    ACT_UNABORT,
    ACT_DESC,
    ACT_SRST,
    ACT_RESET
  } act_kind_t;

  typedef struct {
    longint    at;
    act_kind_t kind;
    int        ctx;
    int        slot;
    int        nrb;
    int        length;
  } action_t;

  action_t actions[$];

  task automatic fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 10) $fatal(1, "TEST FAILED: too many errors");
  endtask

  function automatic longint rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state & 64'h7FFF_FFFF_FFFF_FFFF;
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % longint'(high - low + 1));
  endfunction

  // Input generation
  function automatic int clip12(int value);
    if (value > WORD_MAX) return WORD_MAX;
    if (value < WORD_MIN) return WORD_MIN;
    return value;
  endfunction

  function automatic void fill(tb_symbol s, int ant, kind_t kind, int param, int amplitude);
    int base = ant * s.n;
    for (int i = 0; i < s.n; i++) begin
      int re = 0;
      int im = 0;
      case (kind)
        K_RANDOM: begin
          re = rnd_range(WORD_MIN, WORD_MAX);
          im = rnd_range(WORD_MIN, WORD_MAX);
        end
        K_GAUSS: begin
          for (int j = 0; j < 4; j++) begin
            re += rnd_range(-amplitude, amplitude);
            im += rnd_range(-amplitude, amplitude);
          end
          re = clip12(re / 2);
          im = clip12(im / 2);
        end
        K_TINY: begin
          re = rnd_range(-amplitude, amplitude);
          im = rnd_range(-amplitude, amplitude);
        end
        K_TONE: begin
          real angle = TWO_PI * real'(param) * real'(i) / real'(s.n);
          re = clip12(int'(real'(amplitude) * $cos(angle)));
          im = clip12(int'(real'(amplitude) * $sin(angle)));
        end
        K_IMPULSE: begin
          if (i == param) begin
            re = amplitude;
            im = -amplitude - 1;
          end
        end
        K_CONST: begin
          re = amplitude;
          im = amplitude;
        end
        default: begin
        end
      endcase
      s.in_re[base+i] = re;
      s.in_im[base+i] = im;
    end
  endfunction

  function automatic string kind_name(kind_t kind, int param, int amplitude);
    case (kind)
      K_RANDOM: return "full-scale random";
      K_GAUSS: return $sformatf("random rms %0d", amplitude);
      K_TINY: return $sformatf("tiny +-%0d", amplitude);
      K_TONE: return $sformatf("tone bin %0d amp %0d", param, amplitude);
      K_IMPULSE: return $sformatf("impulse at %0d amp %0d", param, amplitude);
      K_CONST: return $sformatf("constant %0d", amplitude);
      default: return "zero";
    endcase
  endfunction

  // Pick an input for one antenna, from the set the test names
  function automatic void fill_random_kind(tb_symbol s, int ant, bit directed);
    int choice = directed ? rnd_range(0, 9) : rnd_range(0, 3);
    int half = s.k / 2;
    kind_t kind;
    int param = 0;
    int amplitude = 0;
    case (choice)
      0: kind = K_RANDOM;
      1: begin
        kind = K_GAUSS;
        amplitude = rnd_range(20, 900);
      end
      2: begin
        kind = K_TINY;
        amplitude = rnd_range(1, 3);
      end
      3: begin
        kind = K_TONE;
        param = (s.n - half + rnd_range(0, s.k - 1)) % s.n;
        amplitude = rnd_range(1000, 2047);
      end
      4: begin
        kind = K_TONE;
        param = (rnd_range(0, 1) == 1) ? (s.n - half) : (half - 1);
        amplitude = 2047;
      end
      5: begin
        kind = K_TONE;
        param = 0;
        amplitude = rnd_range(1, 2047);
      end
      6: begin
        kind = K_IMPULSE;
        param = (rnd_range(0, 1) == 1) ? 0 : rnd_range(0, s.n - 1);
        amplitude = (rnd_range(0, 1) == 1) ? 2047 : rnd_range(1, 5);
      end
      7: begin
        kind = K_CONST;
        amplitude = -2048;
      end
      8: begin
        kind = K_TONE;
        param = s.n / 2;
        amplitude = 2047;
      end
      default: kind = K_ZERO;
    endcase
    fill(s, ant, kind, param, amplitude);
    s.what = {s.what, (ant == 0) ? "" : ", ", kind_name(kind, param, amplitude)};
  endfunction

  // Plan construction
  int plan_ids = 0;

  function automatic int cp_length(int mu, int sym, bit slip);
    int cp;
    if (mu == 0) cp = (sym == 0 || sym == 7) ? RFL_CP15_LONG : RFL_CP15;
    else cp = (sym == 0) ? RFL_CP30_LONG : RFL_CP30;
    return slip ? cp - 1 : cp;
  endfunction

  // Add the first symbols of a slot; need is a mask of the symbols that get a window
  function automatic void add_slot(int mu, int slot, int nrb, int need, bit directed,
                                   int symbols = SYMS_PER_SLOT);
    int ctx = slot % RFL_NCTX;
    int advance = (rnd_range(0, 3) == 0) ? RFL_WIN_MAX * rnd_range(0, 1) : rnd_range(0, RFL_WIN_MAX);
    for (int sym = 0; sym < symbols; sym++) begin
      bit window = ((need >> sym) & 1) == 1;
      tb_symbol s = new(plan_ids, mu, cp_length(mu, sym, 1'b0), sym, slot, ctx, nrb, window);
      s.advance = advance;
      plan_ids++;
      if (s.needed) begin
        fill_random_kind(s, 0, directed);
        fill_random_kind(s, 1, directed);
      end
      plan.push_back(s);
    end
  endfunction

  // Sample times: arrivals every 15 cycles, delivered with jitter, 8 cycles apart at least
  longint arrival;
  longint last_out;

  function automatic longint next_sample_time();
    longint t;
    arrival += pair_period;
    t = arrival + longint'(rnd_range(0, jitter_max));
    if (t < last_out + PAIR_GAP_MIN) t = last_out + PAIR_GAP_MIN;
    last_out = t;
    return t;
  endfunction

  function automatic void schedule(longint start);
    arrival  = start;
    last_out = start;
    foreach (plan[i]) begin
      tb_symbol s = plan[i];
      for (int j = 0; j < s.cp; j++) void'(next_sample_time());
      s.t = new[s.n];
      for (int j = 0; j < s.n; j++) s.t[j] = next_sample_time();
      s.t_first = s.t[0];
      s.t_last  = s.t[s.n-1];
    end
  endfunction

  // Context descriptors: set each slot's context ahead of its first window
  function automatic void schedule_contexts();
    int last_slot = -1;
    foreach (plan[i]) begin
      if (plan[i].slot != last_slot) begin
        action_t a;
        last_slot = plan[i].slot;
        a.at = plan[i].t_first - longint'(plan[i].cp * pair_period) - 10;
        a.kind = ACT_DESC;
        a.ctx = plan[i].ctx;
        a.slot = plan[i].slot;
        a.nrb = plan[i].nrb;
        a.length = 0;
        actions.push_back(a);
        a.kind = ACT_UNABORT;
        actions.push_back(a);
      end
    end
  endfunction

  function automatic void add_action(longint at, act_kind_t kind, int ctx, int slot, int nrb);
    action_t a;
    a.at = at;
    a.kind = kind;
    a.ctx = ctx;
    a.slot = slot;
    a.nrb = nrb;
    a.length = 3;
    actions.push_back(a);
  endfunction

  function automatic tb_symbol needed_after(int index, int count);
    int seen = 0;
    for (int i = index + 1; i < plan.size(); i++) begin
      if (plan[i].needed) begin
        seen++;
        if (seen == count) return plan[i];
      end
    end
    return null;
  endfunction

  // Drive the window samples
  task automatic drive_windows();
    foreach (plan[i]) begin
      tb_symbol s = plan[i];
      if (s.needed) begin
        for (int j = 0; j < s.n; j++) begin
          while (cycle < s.t[j]) @(negedge clk);
          if (j == 0) driving_first = s;
          begin
            sym_win_valid = 1'b1;
            sym_win_idx   = RFL_FFT_AW'((j - s.advance + s.n) % s.n);
            sym_win_first = (j == 0);
            sym_win_last  = (j == s.n - 1);
            sym_win_sym   = RFL_SYM_W'(s.sym);
            sym_win_slot  = RFL_SLOT_W'(s.slot);
            sym_win_ctx   = RFL_CTX_W'(s.ctx);
            sym_win_mu    = s.mu[0];
            sym_win_a0    = {12'(s.in_im[j]), 12'(s.in_re[j])};
            sym_win_a1    = {12'(s.in_im[s.n+j]), 12'(s.in_re[s.n+j])};
          end
          @(negedge clk);
          sym_win_valid = 1'b0;
          sym_win_first = 1'b0;
          sym_win_last  = 1'b0;
        end
      end
    end
    driver_done = 1'b1;
  endtask

  // Context actions and resets, applied between clock edges
  longint actions_end = 0;

  always @(negedge clk) begin
    for (int i = 0; i < actions.size() && cycle <= actions_end; i++) begin
      if (actions[i].at == cycle) begin
        case (actions[i].kind)
          ACT_ABORT: ctl_ctx_abort[actions[i].ctx] = 1'b1;
          ACT_UNABORT: ctl_ctx_abort[actions[i].ctx] = 1'b0;
          ACT_DESC: begin
            ctl_ctx_desc[actions[i].ctx*RFL_D_W+RFL_D_SLOT_LSB+:RFL_SLOT_W] = RFL_SLOT_W'(actions[i].slot);
            ctl_ctx_desc[actions[i].ctx*RFL_D_W+RFL_D_NRB_LSB+:RFL_RB_W] = RFL_RB_W'(actions[i].nrb);
          end
          ACT_SRST: srst = 1'b1;
          default: rst_n = 1'b0;
        endcase
      end
      if (actions[i].at + actions[i].length == cycle) begin
        if (actions[i].kind == ACT_SRST) srst = 1'b0;
        if (actions[i].kind == ACT_RESET) rst_n = 1'b1;
      end
    end
  end

  // Buffer model: free slots, optional hold, random readiness, release after use
  bit     slot_busy      [NBSLOT];
  longint slot_release_at[NBSLOT];

  function automatic longint oldest_unblock();
    foreach (inflight[i]) begin
      if (!inflight[i].granted) return inflight[i].unblock;
    end
    return 0;
  endfunction

  always @(negedge clk) begin
    int free_slot;
    free_slot = -1;
    for (int i = 0; i < NBSLOT; i++) begin
      if (slot_busy[i] && slot_release_at[i] != 0 && cycle >= slot_release_at[i]) begin
        slot_busy[i] = 1'b0;
        slot_release_at[i] = 0;
      end
    end
    for (int i = NBSLOT - 1; i >= 0; i--) begin
      if (!slot_busy[i]) free_slot = i;
    end
    buf_slot_ready = (free_slot >= 0) && (cycle >= oldest_unblock()) && rst_n && !srst &&
        (!ready_random || (rnd_range(0, 3) != 0));
    buf_slot_id = (free_slot >= 0) ? RFL_BSLOT_W'(free_slot) : '0;
  end

  // Reference model of the symbol flow, one cycle behind the DUT
  //
  // Cycle d is judged at the next edge, where fft_sym_done and fft_drop show
  // what the DUT decided in cycle d.
  bit                      p_valid = 1'b0;
  bit                      p_reset;
  bit       [RFL_NCTX-1:0] p_abort;
  int                      p_desc_slot     [RFL_NCTX];
  bit                      p_req;
  int                      p_req_ctx;
  int                      p_req_sym;
  bit                      p_ready;
  int                      p_ready_id;
  tb_symbol                p_first;
  bit                      pp_valid = 1'b0;
  tb_symbol                pp_first;
  tb_symbol                driving_first;
  tb_symbol                last_collected;

  function automatic bit stale(tb_symbol s);
    return p_abort[s.ctx] || (p_desc_slot[s.ctx] != s.slot);
  endfunction

  function automatic bit any_stale();
    foreach (inflight[i]) begin
      if (stale(inflight[i])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Transforms of one symbol, in cycles
  function automatic longint transform_cycles(tb_symbol s);
    return longint'(s.log2n * (s.n / 2 + 7));
  endfunction

  // Latest cycle at which the engine is done with a symbol and those before it
  function automatic longint engine_end(tb_symbol s);
    longint done_at;
    if (s == null) return 0;
    if (s.t_request != 0) begin
      done_at = s.t_request + transform_cycles(s);
      if (s.outcome != OUT_NONE && s.outcome != OUT_WRITTEN && s.t_resolve < done_at) begin
        done_at = s.t_resolve;
      end
      return done_at;
    end
    done_at = engine_end(s.prev);
    if (s.outcome != OUT_NONE && s.t_resolve > done_at) done_at = s.t_resolve;
    return done_at;
  endfunction

  // A symbol asks for its slot once its antenna 0 is transformed and every
  // older symbol holds a slot or is gone
  task automatic check_request_latency(tb_symbol s);
    longint start = s.t_last;
    longint limit;
    tb_symbol older = s.prev;
    if (engine_end(older) > start) start = engine_end(older);
    limit = start + transform_cycles(s) + REQUEST_SLACK;
    if (older != null) begin
      if (older.granted && older.t_grant + 2 > limit) limit = older.t_grant + 2;
      if (older.outcome != OUT_NONE && older.outcome != OUT_WRITTEN && older.t_resolve + 2 > limit) begin
        limit = older.t_resolve + 2;
      end
    end
    checks++;
    if (s.t_request > limit) begin
      fail($sformatf("slot request for symbol %0d at cycle %0d, expected by %0d", s.id,
                     s.t_request, limit));
    end
  endtask

  function automatic int oldest_ungranted();
    foreach (inflight[i]) begin
      if (!inflight[i].granted) return i;
    end
    return -1;
  endfunction

  function automatic void resolve(tb_symbol s, outcome_t outcome);
    s.outcome = outcome;
    s.t_resolve = cycle - 1;
    foreach (inflight[i]) begin
      if (inflight[i] == s) begin
        inflight.delete(i);
        break;
      end
    end
  endfunction

  task automatic judge_cycle(bit done_now, bit drop_now, int drop_ctx_now);
    if (p_req || pp_first != null || done_now || drop_now || any_stale()) begin
      judge_events(done_now, drop_now, drop_ctx_now);
    end
  endtask

  task automatic judge_events(bit done_now, bit drop_now, int drop_ctx_now);
    bit       expect_drop = 1'b0;
    int       expect_ctx = 0;
    tb_symbol replaced = null;
    tb_symbol fresh = null;
    tb_symbol granted_now = null;
    tb_symbol finishing = null;
    tb_symbol pre                [4];
    int       pre_n;
    int       g;

    pre_n = inflight.size();
    for (int i = 0; i < 4; i++) pre[i] = (i < pre_n) ? inflight[i] : null;
    g = oldest_ungranted();
    if (p_req && p_ready && g >= 0) granted_now = inflight[g];
    if (done_now && inflight.size() > 0) finishing = inflight[0];

    // Slot request names the oldest symbol without a slot, after its window
    if (p_req) begin
      checks++;
      if (g < 0) begin
        fail("slot request with no symbol waiting");
      end else if (inflight[g].ctx != p_req_ctx || inflight[g].sym != p_req_sym) begin
        fail($sformatf(
             "slot request for ctx %0d sym %0d, expected ctx %0d sym %0d",
             p_req_ctx,
             p_req_sym,
             inflight[g].ctx,
             inflight[g].sym
             ));
      end else if (cycle - 1 - inflight[g].t_last < longint'(inflight[g].n / 2 * inflight[g].log2n)) begin
        fail($sformatf("slot request for symbol %0d before its antenna 0 transform could end",
                       inflight[g].id));
      end else if (inflight[g].t_request == 0) begin
        inflight[g].t_request = cycle - 1;
        check_request_latency(inflight[g]);
      end
    end

    // Window start: free memories, packing, or a drop
    if (pp_first != null) begin
      tb_symbol s = pp_first;
      if (stale(s)) begin
        s.outcome = OUT_DISCARDED;
      end else begin
        int free_mems = 4;
        bit big_busy = 1'b0;
        bit pack;
        tb_symbol victim = null;
        for (int i = 0; i < pre_n; i++) begin
          tb_symbol x = pre[i];
          bit gone = (x == finishing) || (!x.granted && x != granted_now && stale(x));
          if (gone) continue;
          if (victim == null) victim = x;
          if (x.n == 2048) big_busy = 1'b1;
          if (x.in_one || (x.t_ant0_last != 0 && x.t_ant0_last <= cycle - 1)) free_mems -= 1;
          else free_mems -= 2;
        end
        pack = (s.n == 1024) && (big_busy || free_mems < 2);
        if (free_mems >= (pack ? 1 : 2)) begin
          s.in_one = pack;
          fresh = s;
        end else if (victim == null || victim.granted || victim == granted_now ||
                     (s.n == 2048 && victim.in_one)) begin
          expect_drop = 1'b1;
          expect_ctx  = s.ctx;
          s.outcome   = OUT_DROPPED;
        end else begin
          expect_drop = 1'b1;
          expect_ctx = victim.ctx;
          replaced = victim;
          s.in_one = (s.n == 1024);
          fresh = s;
        end
      end
    end

    // Discards of aborted or stale symbols without a slot
    for (int i = 0; i < pre_n; i++) begin
      if (!pre[i].granted && pre[i] != granted_now && stale(pre[i])) begin
        resolve(pre[i], OUT_DISCARDED);
      end
    end
    if (replaced != null) resolve(replaced, OUT_DROPPED);

    // Slot taken
    if (granted_now != null && granted_now.outcome == OUT_NONE) begin
      granted_now.granted = 1'b1;
      granted_now.bslot   = p_ready_id;
      granted_now.t_grant = cycle - 1;
    end

    // Symbol complete
    if (finishing != null) begin
      finish_symbol(finishing);
    end else if (done_now) begin
      fail("symbol done with no symbol in flight");
    end
    if (fresh != null) begin
      fresh.prev = last_collected;
      last_collected = fresh;
      inflight.push_back(fresh);
    end

    // Drop pulse
    checks++;
    if (drop_now != expect_drop) begin
      fail($sformatf("fft_drop %0d, expected %0d", drop_now, expect_drop));
    end else if (expect_drop && drop_ctx_now != expect_ctx) begin
      fail($sformatf("fft_drop_ctx %0d, expected %0d", drop_ctx_now, expect_ctx));
    end
  endtask

  // Results of a completed symbol
  real    worst_max_fs = 0.0;
  real    worst_rms_rel = 0.0;
  longint busy_15k = 0;
  longint busy_30k = 0;
  longint busy_packed = 0;
  int     written = 0;

  // Time held slots from the measured slot-to-done latency of one symbol
  bit edge_calibrated = 1'b0;

  task automatic calibrate_edges(tb_symbol s);
    longint extra = (cycle - 1 - s.t_grant) - longint'(2 * s.k);
    longint extra0 = (s.t_ant0_last - s.t_grant) - longint'(s.k);
    edge_calibrated = 1'b1;
    foreach (plan[i]) begin
      if (plan[i].edge_timed && !plan[i].edge_ant0) begin
        plan[i].unblock = plan[i].deadline - longint'(2 * plan[i].k) - extra + plan[i].edge_offset;
      end else if (plan[i].edge_timed) begin
        // A 1024-point window is packed into the memory of antenna 0 once it is read out
        plan[i].unblock = plan[i].deadline - longint'(plan[i].k) - extra0 + plan[i].edge_offset;
      end
    end
    $display("  slot taken to last write: 2K + %0d cycles, to last antenna-0 write: K + %0d",
             extra, extra0);
  endtask

  task automatic finish_symbol(tb_symbol s);
    int exps[2];
    exps[0] = int'(fft_done_exp0);
    exps[1] = int'(fft_done_exp1);
    checks++;
    if (!s.granted) begin
      fail($sformatf("symbol %0d done without a slot", s.id));
      resolve(s, OUT_WRITTEN);
      return;
    end
    if (int'(fft_done_slot) != s.bslot) begin
      fail($sformatf("symbol %0d done on slot %0d, taken slot %0d", s.id, fft_done_slot, s.bslot));
    end
    for (int ant = 0; ant < 2; ant++) begin
      check_antenna(s, ant, exps[ant]);
    end
    slot_release_at[s.bslot] = cycle + longint'(rnd_range(1, release_max));
    // Time only a symbol that had the unit to itself from its last sample
    if ((s.prev == null || (s.prev.outcome != OUT_NONE && s.prev.t_resolve < s.t_last)) &&
        s.t_grant == s.t_request) begin
      longint busy = s.t_write_last - s.t_last;
      if (s.in_one && busy > busy_packed) busy_packed = busy;
      if (!s.in_one && s.mu == 0 && busy > busy_15k) busy_15k = busy;
      if (!s.in_one && s.mu == 1 && busy > busy_30k) busy_30k = busy;
    end
    written++;
    if (s.unblock != 0 && !edge_calibrated) calibrate_edges(s);
    $display(
        "  cycle %0d: symbol %0d (slot %0d sym %0d, %0d points, NRB %0d) written, e %0d/%0d: %s",
        cycle, s.id, s.slot, s.sym, s.n, s.nrb, exps[0], exps[1], s.what);
    resolve(s, OUT_WRITTEN);
  endtask

  task automatic check_antenna(tb_symbol s, int ant, int e);
    string problems[$];
    real   max_fs;
    real   rms_rel;
    checks += 2 * s.k + 5;
    s.check(ant, e, problems, max_fs, rms_rel);
    foreach (problems[i]) fail(problems[i]);
    if (max_fs > worst_max_fs) worst_max_fs = max_fs;
    if (rms_rel > worst_rms_rel) worst_rms_rel = rms_rel;
  endtask

  // Monitor: writes, handshake history and judgement
  always @(posedge clk) begin
    bit reset_now;
    reset_now = !rst_n || srst;
    if (reset_now) begin
      foreach (inflight[i]) begin
        inflight[i].outcome = OUT_FLUSHED;
        inflight[i].t_resolve = cycle;
      end
      last_collected = null;
      inflight.delete();
      for (int i = 0; i < NBSLOT; i++) slot_busy[i] = 1'b0;
      if (rst_n && p_valid && p_reset && (fft_slot_req || fft_wr_valid || fft_sym_done || fft_drop)) begin
        fail("output active during reset");
      end
    end else begin
      // Slot taken and writes of this cycle
      if (fft_slot_req && buf_slot_ready) begin
        slot_busy[buf_slot_id] = 1'b1;
        slot_release_at[buf_slot_id] = 0;
      end
      if (fft_wr_valid) record_write();

      // Judge the previous cycle
      if (p_valid && !p_reset && pp_valid) begin
        judge_cycle(fft_sym_done, fft_drop, int'(fft_drop_ctx));
      end else if (fft_sym_done || fft_drop) begin
        fail("done or drop right after reset");
      end
    end

    pp_valid = p_valid && !p_reset;
    pp_first = p_first;
    p_valid  = 1'b1;
    p_reset  = reset_now;
    p_abort  = ctl_ctx_abort;
    for (int c = 0; c < RFL_NCTX; c++) begin
      p_desc_slot[c] = int'(ctl_ctx_desc[c*RFL_D_W+RFL_D_SLOT_LSB+:RFL_SLOT_W]);
    end
    p_req = fft_slot_req;
    p_req_ctx = int'(fft_slot_ctx);
    p_req_sym = int'(fft_slot_sym);
    p_ready = buf_slot_ready;
    p_ready_id = int'(buf_slot_id);
    p_first = (sym_win_valid && sym_win_first) ? driving_first : null;
  end

  task automatic record_write();
    tb_symbol s = null;
    int ant = int'(fft_wr_ant);
    int sc = int'(fft_wr_sc);
    foreach (inflight[i]) begin
      if (inflight[i].granted && inflight[i].bslot == int'(fft_wr_slot)) s = inflight[i];
    end
    checks++;
    if (s == null) begin
      fail($sformatf("write to slot %0d, which no symbol holds", fft_wr_slot));
      return;
    end
    if (sc >= s.k) begin
      fail($sformatf("symbol %0d: write to subcarrier %0d of %0d", s.id, sc, s.k));
      return;
    end
    if (s.seen[ant*s.k+sc]) begin
      fail($sformatf("symbol %0d ant %0d: subcarrier %0d written twice", s.id, ant, sc));
    end
    s.seen[ant*s.k+sc]   = 1'b1;
    s.out_re[ant*s.k+sc] = int'($signed(fft_wr_data[11:0]));
    s.out_im[ant*s.k+sc] = int'($signed(fft_wr_data[23:12]));
    s.words[ant]++;
    s.t_write_last = cycle;
    if (ant == 0 && s.words[0] == s.k) s.t_ant0_last = cycle;
  endtask

  // SSB capture buffer, requests and results

  localparam int CAP_DEPTH = RFL_CAP_DEPTH;
  localparam int SSB_N = RFL_SSB_N;
  localparam int SSB_NSC = RFL_SSB_NSC;
  localparam int SSB_MARGIN = 10;
  localparam int SSB_DEADLINE_SLACK = 2;
  // Job lengths that the start rule of the specification allows for
  localparam int SSB_JOB_BOUND = 3200;
  localparam int SSB_ENGINE_BOUND = 2700;
  // RMS of the copy's rounding to a quarter of the input LSB, through 256 points
  localparam real SSB_COPY_RMS = 2.5;

  class tb_ssb_job;
    int     id;
    int     pos;
    int     rot;
    int     phase;
    int     lag;
    string  what;
    int     s_re         [2][];
    int     s_im         [2][];
    longint widx         [];
    longint t_accept;
    longint t_start;
    longint t_last_word;
    longint writes_at_accept;
    int     margin;
    int     reads;
    int     words;
    int     exps         [2];
    int     out_re       [2][];
    int     out_im       [2][];
    bit     skipped;
    bit     after_reset;
    bit     intact;
    bit     done;
    bit     flushed;

    function new(int id);
      this.id = id;
      for (int a = 0; a < 2; a++) begin
        this.s_re[a] = new[SSB_N];
        this.s_im[a] = new[SSB_N];
        this.out_re[a] = new[SSB_NSC];
        this.out_im[a] = new[SSB_NSC];
      end
      this.widx = new[SSB_N];
      this.reads = 0;
      this.words = 0;
      this.skipped = 1'b0;
      this.done = 1'b0;
      this.flushed = 1'b0;
      this.t_start = 0;
    endfunction
  endclass


  // Capture writes at the SSB rate, with a kind of signal per stretch
  bit                            cap_on = 1'b0;
  int                            cap_period = 60;
  longint                        cap_next = 0;
  int                            cap_ptr = 0;
  longint                        cap_writes = 0;
  logic [2*RFL_SSB_CPLX_W-1:0]   cap_mem         [CAP_DEPTH];
  longint                        cap_widx        [CAP_DEPTH];
  int                            cap_amp = 200;
  int                            cap_kind = 0;
  int                            cap_tone = 0;

  function automatic int clip10(int value);
    if (value > 511) return 511;
    if (value < -512) return -512;
    return value;
  endfunction

  function automatic logic [RFL_SSB_CPLX_W-1:0] cap_part(int re, int im);
    return {10'(clip10(im)), 10'(clip10(re))};
  endfunction

  function automatic logic [2*RFL_SSB_CPLX_W-1:0] cap_word(longint index);
    int re[2];
    int im[2];
    for (int a = 0; a < 2; a++) begin
      case (cap_kind)
        1: begin
          real angle = TWO_PI * real'(cap_tone + a) * real'(index) / real'(SSB_N);
          re[a] = int'(real'(cap_amp) * $cos(angle));
          im[a] = int'(real'(cap_amp) * $sin(angle));
        end
        2: begin
          re[a] = rnd_range(-cap_amp, cap_amp);
          im[a] = rnd_range(-cap_amp, cap_amp);
        end
        default: begin
          re[a] = 0;
          im[a] = 0;
          for (int j = 0; j < 4; j++) begin
            re[a] += rnd_range(-cap_amp, cap_amp);
            im[a] += rnd_range(-cap_amp, cap_amp);
          end
          re[a] = re[a] / 2;
          im[a] = im[a] / 2;
        end
      endcase
    end
    return {cap_part(re[1], im[1]), cap_part(re[0], im[0])};
  endfunction

  always @(negedge clk) begin
    pss_cap_wr = 1'b0;
    if (cap_on && cycle >= cap_next) begin
      cap_mem[cap_ptr] = cap_word(cap_writes);
      cap_widx[cap_ptr] = cap_writes;
      pss_cap_wr = 1'b1;
      pss_cap_wr_addr = RFL_CAP_AW'(cap_ptr);
      cap_ptr = (cap_ptr + 1) % CAP_DEPTH;
      cap_writes++;
      cap_next = cycle + cap_period;
    end
  end

  always @(posedge clk) begin
    if (fft_cap_rd_en) pss_cap_rd_data <= cap_mem[fft_cap_rd_addr];
  end

  // Planned requests: time and how many entries behind the newest symbol
  typedef struct {
    longint at;
    int     lag;
    int     amp;
    int     kind;
  } ssb_plan_t;

  ssb_plan_t ssb_plan    [$];
  tb_ssb_job ssb_out     [$];
  tb_ssb_job ssb_all     [$];
  bit        ssb_accepted = 1'b0;
  bit        ssb_driver_done = 1'b1;
  int        ssb_ids = 0;
  int        ssb_skips = 0;
  int        ssb_done = 0;
  int        ssb_flushed = 0;
  longint    ssb_cycles_min = 0;
  longint    ssb_cycles_max = 0;
  longint    ssb_wait_max = 0;
  longint    ssb_engine_max = 0;
  int        ssb_exp_max = 0;
  longint    ssb_engine_from = 0;
  logic [2:0] ssb_state_q = '0;
  real       ssb_worst_fs = 0.0;
  real       ssb_worst_rms = 0.0;
  longint    ssb_first_reset_end = 0;
  bit        ssb_expect_no_skip = 1'b0;
  tb_ssb_job ssb_pending = null;
  bit        ssb_prev_reset = 1'b0;

  task automatic drive_ssb();
    foreach (ssb_plan[i]) begin
      tb_ssb_job job;
      while (cycle < ssb_plan[i].at || !rst_n || cap_writes < SSB_N + ssb_plan[i].lag) begin
        @(negedge clk);
      end
      job = new(ssb_ids++);
      job.lag = ssb_plan[i].lag;
      job.pos = (cap_ptr - SSB_N - ssb_plan[i].lag + 2 * CAP_DEPTH) % CAP_DEPTH;
      job.rot = rnd_range(0, 65535);
      job.phase = rnd_range(0, 65535);
      job.what = $sformatf("amp %0d kind %0d", cap_amp, cap_kind);
      ssb_pending = job;
      ssb_fft_req_valid = 1'b1;
      ssb_fft_req_pos = RFL_CAP_AW'(job.pos);
      ssb_fft_req_rot = RFL_SSB_ROT_W'(job.rot);
      ssb_fft_req_phase = RFL_SSB_ROT_W'(job.phase);
      ssb_accepted = 1'b0;
      @(negedge clk);
      while (!ssb_accepted) @(negedge clk);
      ssb_fft_req_valid = 1'b0;
      ssb_pending = null;
      if (i + 1 < ssb_plan.size()) begin
        cap_amp  = ssb_plan[i+1].amp;
        cap_kind = ssb_plan[i+1].kind;
        cap_tone = rnd_range(0, SSB_N - 1);
      end
    end
    ssb_driver_done = 1'b1;
  endtask

  // Writes still to come before entry pos of a job is written again
  function automatic longint ssb_writes_left(tb_ssb_job job);
    return job.widx[0] + longint'(CAP_DEPTH) - cap_writes;
  endfunction

  // A request names a complete symbol that has not been overwritten
  function automatic bit ssb_intact(tb_ssb_job job);
    for (int n = 1; n < SSB_N; n++) begin
      if (job.widx[n] != job.widx[0] + n) return 1'b0;
    end
    return ssb_writes_left(job) > 0;
  endfunction

  task automatic ssb_accept(tb_ssb_job job);
    job.t_accept = cycle;
    job.writes_at_accept = cap_writes;
    for (int n = 0; n < SSB_N; n++) begin
      int addr = (job.pos + n) % CAP_DEPTH;
      for (int a = 0; a < 2; a++) begin
        logic [RFL_SSB_CPLX_W-1:0] part = cap_mem[addr][a*RFL_SSB_CPLX_W+:RFL_SSB_CPLX_W];
        job.s_re[a][n] = int'($signed(part[9:0]));
        job.s_im[a][n] = int'($signed(part[19:10]));
      end
      job.widx[n] = cap_widx[addr];
    end
    job.intact = ssb_intact(job);
    job.margin = int'(ssb_writes_left(job));
    ssb_out.push_back(job);
    ssb_all.push_back(job);
  endtask

  function automatic tb_ssb_job ssb_reading();
    foreach (ssb_out[i]) begin
      if (!ssb_out[i].skipped && ssb_out[i].reads < 2 * SSB_N) return ssb_out[i];
    end
    return null;
  endfunction

  function automatic tb_ssb_job ssb_writing();
    foreach (ssb_out[i]) begin
      if (!ssb_out[i].skipped && ssb_out[i].words < 2 * SSB_NSC) return ssb_out[i];
    end
    return null;
  endfunction

  task automatic ssb_retire();
    while (ssb_out.size() > 0 && (ssb_out[0].skipped || ssb_out[0].done)) void'(ssb_out.pop_front());
  endtask

  // Measure the engine's part of a job, from its first capture read to the
  // end of the antenna-1 transform, on the job's internal state
  always @(posedge clk) begin
    if (fft_cap_rd_en && ssb_engine_from == 0) ssb_engine_from = cycle;
    if (u_dut.u_ssb.ssb_state == 3'd4 && ssb_state_q != 3'd4 && ssb_engine_from != 0) begin
      if (cycle - ssb_engine_from > ssb_engine_max) ssb_engine_max = cycle - ssb_engine_from;
      ssb_engine_from = 0;
    end
    if (!rst_n || srst) ssb_engine_from = 0;
    ssb_state_q = u_dut.u_ssb.ssb_state;
  end

  // Check the copy source, skips and every result word
  always @(posedge clk) begin
    if (!rst_n || srst) begin
      foreach (ssb_out[i]) begin
        ssb_out[i].flushed = 1'b1;
        ssb_flushed++;
      end
      ssb_out.delete();
      if (rst_n && ssb_prev_reset && (fft_ssb_valid || fft_ssb_skip || fft_cap_rd_en ||
                                      fft_ssb_req_ready)) begin
        fail("SSB output active during reset");
      end
      ssb_prev_reset = 1'b1;
    end else begin
      // Mark a request that waits in the first cycle after a reset
      if (ssb_prev_reset && ssb_fft_req_valid && ssb_pending != null) begin
        ssb_pending.after_reset = 1'b1;
      end
      ssb_prev_reset = 1'b0;
      if (fft_cap_rd_en) begin
        tb_ssb_job job;
        int addr;
        job  = ssb_reading();
        addr = int'(fft_cap_rd_addr);
        checks++;
        if (job == null) begin
          fail("capture read with no SSB job");
        end else begin
          int n;
          n = (addr - job.pos + CAP_DEPTH) % CAP_DEPTH;
          if (job.reads == 0) begin
            job.t_start = cycle;
            if (cycle - job.t_accept > ssb_wait_max) ssb_wait_max = cycle - job.t_accept;
          end
          if (n != job.reads / 2) begin
            fail($sformatf("SSB job %0d reads entry %0d as copy item %0d", job.id, addr,
                           job.reads));
          end else if (cap_widx[addr] != job.widx[n]) begin
            fail($sformatf("SSB job %0d reads entry %0d after it was written again", job.id,
                           addr));
          end
          job.reads++;
        end
      end
      if (fft_ssb_skip) ssb_skip_seen();
      if (fft_ssb_valid) ssb_word();
      if (ssb_fft_req_valid && fft_ssb_req_ready && ssb_pending != null && !ssb_accepted) begin
        ssb_accept(ssb_pending);
        ssb_accepted = 1'b1;
      end
    end
  end

  task automatic ssb_skip_seen();
    tb_ssb_job job = null;
    foreach (ssb_out[i]) begin
      if (!ssb_out[i].skipped && ssb_out[i].reads == 0) job = ssb_out[i];
    end
    checks++;
    ssb_skips++;
    if (job == null) begin
      fail("fft_ssb_skip with no waiting request");
      return;
    end
    job.skipped = 1'b1;
    if (job.intact && ssb_writes_left(job) >= SSB_MARGIN + SSB_DEADLINE_SLACK) begin
      fail($sformatf("SSB job %0d skipped with %0d writes left before its entry is overwritten",
                     job.id, ssb_writes_left(job)));
    end
    if (ssb_expect_no_skip) fail($sformatf("SSB job %0d skipped", job.id));
    $display("  cycle %0d: SSB request %0d skipped, %0d writes left", cycle, job.id,
             ssb_writes_left(job));
    ssb_retire();
  endtask

  task automatic ssb_word();
    tb_ssb_job job = ssb_writing();
    int ant = int'(fft_ssb_ant);
    int sc = int'(fft_ssb_sc);
    int expect_ant;
    int expect_sc;
    checks++;
    if (job == null) begin
      fail("SSB word with no SSB job");
      return;
    end
    expect_ant = job.words / SSB_NSC;
    expect_sc  = job.words % SSB_NSC;
    if (ant != expect_ant || sc != expect_sc) begin
      fail($sformatf("SSB job %0d word %0d: ant %0d sc %0d, expected ant %0d sc %0d", job.id,
                     job.words, ant, sc, expect_ant, expect_sc));
    end
    if (fft_ssb_last != (job.words == 2 * SSB_NSC - 1)) begin
      fail($sformatf("SSB job %0d word %0d: last %0d", job.id, job.words, fft_ssb_last));
    end
    if (sc == 0) begin
      job.exps[expect_ant] = int'(fft_ssb_exp);
      if (int'(fft_ssb_exp) > ssb_exp_max) ssb_exp_max = int'(fft_ssb_exp);
    end
    else if (int'(fft_ssb_exp) != job.exps[expect_ant])
      fail($sformatf("SSB job %0d: exponent changes within antenna %0d", job.id, expect_ant));
    job.out_re[expect_ant][expect_sc] = int'($signed(fft_ssb_data[11:0]));
    job.out_im[expect_ant][expect_sc] = int'($signed(fft_ssb_data[23:12]));
    job.words++;
    if (job.words == 2 * SSB_NSC) begin
      job.t_last_word = cycle;
      ssb_finish(job);
      ssb_retire();
    end
  endtask

  task automatic ssb_finish(tb_ssb_job job);
    longint span = job.t_last_word - job.t_start;
    job.done = 1'b1;
    checks++;
    if (!job.intact) fail($sformatf("SSB job %0d done, but its symbol was overwritten", job.id));
    if (job.margin < SSB_MARGIN) begin
      fail($sformatf("SSB job %0d done, with %0d writes left at its request", job.id, job.margin));
    end
    ssb_done++;
    if (ssb_cycles_min == 0 || span < ssb_cycles_min) ssb_cycles_min = span;
    if (span > ssb_cycles_max) ssb_cycles_max = span;
    for (int a = 0; a < 2; a++) ssb_check_antenna(job, a);
    $display("  cycle %0d: SSB job %0d done in %0d cycles after %0d waiting, e %0d/%0d, %s",
             cycle, job.id, span, job.t_start - job.t_accept, job.exps[0], job.exps[1], job.what);
  endtask

  // Compare with the bit-exact model and with the exact rotated DFT
  task automatic ssb_check_antenna(tb_ssb_job job, int ant);
    int   w_re[];
    int   w_im[];
    int   ref_re[];
    int   ref_im[];
    int   ref_e;
    int   overflows;
    real  r_re[];
    real  r_im[];
    real  d_re[];
    real  d_im[];
    int   e = job.exps[ant];
    real  scale = real'(longint'(1) << e);
    real  full_scale = scale * 2048.0;
    real  err_sq = 0.0;
    real  out_sq = 0.0;
    real  err_max = 0.0;
    int   mismatches = 0;
    string head = $sformatf("SSB job %0d ant %0d", job.id, ant);

    ssb_copy_exact(job.s_re[ant], job.s_im[ant], job.phase, job.rot, w_re, w_im);
    fft_exact(8, w_re, w_im, ref_re, ref_im, ref_e, overflows, -1);
    ssb_rotate(job.s_re[ant], job.s_im[ant], job.phase, job.rot, r_re, r_im);
    dft_of_reals(8, r_re, r_im, d_re, d_im);
    checks += 2 * SSB_NSC + 3;
    if (overflows != 0) fail($sformatf("%s: model overflowed", head));
    if (e != ref_e) fail($sformatf("%s: exponent %0d, model %0d", head, e, ref_e));
    for (int k = 0; k < SSB_NSC; k++) begin
      int  bin = (k - SSB_NSC / 2 + SSB_N) % SSB_N;
      real er = real'(job.out_re[ant][k]) * scale - d_re[bin];
      real ei = real'(job.out_im[ant][k]) * scale - d_im[bin];
      if (job.out_re[ant][k] != ref_re[bin] || job.out_im[ant][k] != ref_im[bin]) begin
        mismatches++;
        if (mismatches <= 3) begin
          fail($sformatf("%s sc %0d: word (%0d, %0d), model (%0d, %0d)", head, k,
                         job.out_re[ant][k], job.out_im[ant][k], ref_re[bin], ref_im[bin]));
        end
      end
      err_sq += er * er + ei * ei;
      out_sq += d_re[bin] * d_re[bin] + d_im[bin] * d_im[bin];
      if (er < 0.0) er = -er;
      if (ei < 0.0) ei = -ei;
      if (er > err_max) err_max = er;
      if (ei > err_max) err_max = ei;
    end
    begin
      real rms_err = $sqrt(err_sq / real'(2 * SSB_NSC));
      real rms_out = $sqrt(out_sq / real'(2 * SSB_NSC));
      real rms_limit = RMS_ERR_REL * rms_out + RMS_ERR_LSB * scale + SSB_COPY_RMS;
      if (err_max > MAX_ERR_FS * full_scale) begin
        fail($sformatf("%s: error %f is %e of full scale", head, err_max, err_max / full_scale));
      end
      if (rms_err > rms_limit) begin
        fail($sformatf("%s: RMS error %f above %f (output RMS %f)", head, rms_err, rms_limit,
                       rms_out));
      end
      if (err_max / full_scale > ssb_worst_fs) ssb_worst_fs = err_max / full_scale;
      if (rms_err / rms_limit > ssb_worst_rms) ssb_worst_rms = rms_err / rms_limit;
    end
  endtask

  // Requests spaced by a period, or back to back when it is 0
  function automatic void plan_ssb(longint first, int count, longint period, int lag_max);
    for (int i = 0; i < count; i++) begin
      ssb_plan_t p;
      int choice = rnd_range(0, 9);
      p.at = first + longint'(i) * period;
      p.lag = rnd_range(0, lag_max);
      p.kind = (choice < 6) ? 0 : (choice < 8) ? 1 : 2;
      p.amp = (choice == 9) ? rnd_range(1, 3) : rnd_range(20, 500);
      ssb_plan.push_back(p);
    end
  endfunction

  // Test plans
  task automatic build_plan();
    case (test_name)
      "random15":   add_slot(0, 4, 106, 14'h3FFF, 1'b0);
      "random30": begin
        add_slot(1, 8, 51, 14'h3FFF, 1'b0);
        add_slot(1, 9, 24, 14'h3FFF, 1'b0);
      end
      "directed15": add_slot(0, 2, 106, 14'h3FFF, 1'b1);
      "directed30": begin
        add_slot(1, 6, 51, 14'h3FFF, 1'b1);
        add_slot(1, 7, 1, 14'h3FFF, 1'b1);
      end
      "nrb": begin
        add_slot(0, 10, 1, 14'h000F, 1'b1, 4);
        add_slot(1, 11, 24, 14'h000E, 1'b1, 4);
        add_slot(0, 12, 51, 14'h000F, 1'b1, 4);
        add_slot(0, 13, 106, 14'h0183, 1'b1, 9);
      end
      "sizes": begin
        // Both sizes back to back; no 30 kHz symbol 0 right after a needed 15 kHz symbol
        add_slot(1, 8, 51, 14'h3FFF, 1'b1);
        add_slot(0, 9, 106, 14'h000F, 1'b1, 4);
        add_slot(1, 10, 24, 14'h3FFE, 1'b1);
        add_slot(0, 11, 1, 14'h0183, 1'b1, 9);
      end
      "change", "change_hold": begin
        // Last 15 kHz symbol and the first 30 kHz symbols all needed
        add_slot(0, 1, 106, 14'h3003, 1'b1);
        add_slot(1, 4, 51, 14'h3FFF, 1'b1);
      end
      "change_back", "change_back_hold": begin
        // Last 30 kHz symbols and the first 15 kHz symbols all needed
        add_slot(1, 3, 51, 14'h3FFF, 1'b1);
        add_slot(0, 2, 106, 14'h3FFF, 1'b1, 5);
      end
      "fast": begin
        // Pairs every 8 cycles throughout: transforms fall behind the windows
        pair_period = PAIR_GAP_MIN;
        jitter_max  = 0;
        add_slot(0, 4, 106, 14'h3FFF, 1'b0, 7);
        add_slot(1, 5, 51, 14'h3FFF, 1'b0, 7);
        add_slot(0, 6, 24, 14'h3FFF, 1'b0, 7);
      end
      "abort", "stale": begin
        add_slot(0, 4, 106, 14'h1111, 1'b0);
        add_slot(1, 7, 51, 14'h1111, 1'b0);
      end
      "hold_ok", "hold_late", "hold_edge": begin
        add_slot(1, 5, 51, 14'h3FFF, 1'b0);
        add_slot(0, 4, 106, 14'h3FFF, 1'b0);
        add_slot(1, 7, 24, 14'h3FFE, 1'b0);
      end
      "ssb_rot": add_slot(0, 4, 106, 14'h0000, 1'b0, 5);
      "ssb_phase15", "ssb_skip": add_slot(0, 4, 106, 14'h3FFF, 1'b0);
      "ssb_phase30": begin
        add_slot(1, 8, 51, 14'h3FFF, 1'b0);
        add_slot(1, 9, 51, 14'h3FFF, 1'b0);
      end
      "ssb_load15": begin
        add_slot(0, 4, 106, 14'h3FFF, 1'b0);
        add_slot(0, 5, 106, 14'h0000, 1'b0, 4);
      end
      "ssb_load30": begin
        add_slot(1, 8, 51, 14'h3FFF, 1'b0);
        add_slot(1, 9, 51, 14'h3FFF, 1'b0);
        add_slot(1, 10, 51, 14'h0000, 1'b0, 8);
      end
      "ssb_srst", "ssb_reset": begin
        add_slot(1, 8, 51, 14'h0F0F, 1'b0);
        add_slot(0, 5, 106, 14'h0000, 1'b0, 3);
      end
      default: begin
        add_slot(0, 4, 106, 14'h3FFF, 1'b0);
        add_slot(1, 5, 24, 14'h3FFF, 1'b0);
      end
    endcase
  endtask

  // SSB requests on top of the plan
  longint ssb_capacity_need = 0;

  task automatic build_ssb();
    longint first = plan[0].t_first;
    longint last = plan[plan.size()-1].t_last;
    case (test_name)
      "ssb_rot": begin
        cap_on = 1'b1;
        plan_ssb(first, 40, 0, 3);
      end
      "ssb_phase15", "ssb_phase30": begin
        // A little under the capacity, at phases that sweep the main schedule
        cap_on = 1'b1;
        ssb_expect_no_skip = 1'b1;
        plan_ssb(first, int'((last - first) / 17700), 17700, 3);
      end
      "ssb_load15", "ssb_load30": begin
        cap_on = 1'b1;
        ssb_capacity_need = (test_name == "ssb_load15") ? 2 : 1;
        plan_ssb(first, (test_name == "ssb_load15") ? 60 : 70, 0, 0);
      end
      "ssb_skip": begin
        // Requests whose first entry is about to be written again, some at once
        cap_on = 1'b1;
        plan_ssb(first, 24, 17700, 3);
        foreach (ssb_plan[i]) begin
          if (i % 3 == 1) ssb_plan[i].lag = CAP_DEPTH - SSB_N - rnd_range(1, 8);
          if (i % 3 == 2) ssb_plan[i].lag = CAP_DEPTH - SSB_N - rnd_range(20, 80);
        end
      end
      "ssb_srst", "ssb_reset": begin
        // Back-to-back jobs, resets in their middle, the next request waiting
        cap_on = 1'b1;
        plan_ssb(first, 45, 0, 3);
        for (int i = 0; i < 8; i++) begin
          action_t a;
          a.kind = (test_name == "ssb_srst") ? ACT_SRST : ACT_RESET;
          a.ctx = 0;
          a.slot = 0;
          a.nrb = 0;
          a.length = rnd_range(1, 6);
          a.at = first + 20000 + longint'(i) * 13331 + longint'(rnd_range(0, 3000));
          actions.push_back(a);
        end
        foreach (plan[j]) plan[j].want = WANT_ANY;
      end
      default: begin
      end
    endcase
  endtask

  // Directed scenarios on top of the plan
  task automatic build_scenario();
    case (test_name)
      "hold_ok": begin
        // Ready withheld for a while, yet the slot comes before the deadline
        for (int i = 0; i < plan.size(); i++) begin
          tb_symbol late = needed_after(i, 2);
          if (!plan[i].needed || late == null) continue;
          if (plan[i+1].ctx != plan[i].ctx && plan[i+1].needed) begin
            // The next symbol is discarded in collection, so the window after
            // it takes the freed memories and the held symbol keeps its own
            tb_symbol next = plan[i+1];
            tb_symbol third = needed_after(i, 3);
            add_action(next.t[next.n/2], ACT_ABORT, next.ctx, 0, 0);
            add_action(next.t[next.n/2] + 200, ACT_UNABORT, next.ctx, 0, 0);
            next.want = WANT_DISCARDED;
            plan[i].unblock = third.t_first - 4000;
            i++;
          end else if ((i % 3) == 1) begin
            plan[i].unblock = late.t_first - 4000;
          end
        end
      end
      "hold_late": begin
        // No slot before the window that needs the memories: dropped
        bit aborted_once = 1'b0;
        for (int i = 0; i < plan.size(); i++) begin
          tb_symbol late = needed_after(i, 2);
          if (!plan[i].needed || late == null || plan[i].want != WANT_WRITTEN) continue;
          if (!aborted_once && late.ctx != plan[i].ctx && plan[i+1].ctx == plan[i].ctx &&
              plan[i+1].needed) begin
            // Job aborted in the very cycle the deadline is decided: discarded, no drop
            plan[i].unblock = late.t_first + 500;
            add_action(late.t_first + 1, ACT_ABORT, plan[i].ctx, 0, 0);
            add_action(late.t_first + 200, ACT_UNABORT, plan[i].ctx, 0, 0);
            plan[i].want = WANT_DISCARDED;
            plan[i+1].want = WANT_DISCARDED;
            aborted_once = 1'b1;
            i++;
          end else if (late.ctx != plan[i].ctx && plan[i+1].ctx == plan[i].ctx) begin
            // The window at the deadline belongs to an aborted job: no drop, and
            // the held symbol gets its slot before the next deadline
            plan[i].unblock = late.t_first + 500;
            add_action(late.t_first - 20, ACT_ABORT, late.ctx, 0, 0);
            add_action(late.t_first + 180, ACT_UNABORT, late.ctx, 0, 0);
            late.want = WANT_DISCARDED;
            i++;
          end else if ((i % 4) == 1 || late.ctx != plan[i].ctx) begin
            plan[i].unblock = late.t_first + 500;
            plan[i].want = WANT_DROPPED;
          end
        end
      end
      "hold_edge": begin
        // Slot taken shortly before the deadline: written, the new window dropped.
        // After the first, the slot is timed so that the last write ends one
        // cycle before, in or one cycle after the cycle the deadline is decided.
        int timed = 0;
        int last = -10;
        for (int i = 0; i < plan.size(); i++) begin
          tb_symbol late = needed_after(i, 2);
          if (!plan[i].needed || late == null || i < last + 4) continue;
          if (late.ctx != plan[i].ctx) begin
            // New window of another, aborted job while the memories are written
            plan[i].unblock = late.t_first - 300;
            add_action(late.t_first - 20, ACT_ABORT, late.ctx, 0, 0);
            add_action(late.t_first + 180, ACT_UNABORT, late.ctx, 0, 0);
            late.want = WANT_DISCARDED;
            last = i;
          end else if ((i % 5) == 1) begin
            int offset = (timed % 3) - 1;
            last = i;
            // A 1024-point window packs into the memory of antenna 0 once it is
            // read out, so there the slot comes before antenna 0 can be done
            plan[i].unblock = late.t_first - ((late.n == 1024) ? plan[i].k / 2 : 300);
            late.want = WANT_DROPPED;
            if (timed >= 1 && timed <= 3) begin
              // Last write, of antenna 0 before a 1024-point window, one cycle
              // before, in or after the deadline cycle
              plan[i].edge_timed = 1'b1;
              plan[i].edge_ant0 = (late.n == 1024);
              plan[i].edge_offset = offset;
              plan[i].deadline = late.t_first + 1;
              late.want = (offset > 0) ? WANT_DROPPED : WANT_WRITTEN;
            end else if (timed > 3) begin
              // Slot taken one cycle before, in or after the deadline cycle
              plan[i].unblock = late.t_first + 1 + offset;
              if (offset > 0) begin
                plan[i].want = WANT_DROPPED;
                late.want = WANT_WRITTEN;
              end
            end
            timed++;
          end
        end
      end
      "abort": begin
        // Abort at window start, in collection, in the transform, while holding, after the slot
        // and in the cycle the slot is taken
        int step = 0;
        foreach (plan[i]) begin
          if (plan[i].needed) begin
            tb_symbol s = plan[i];
            longint   at = 0;
            case (step % 7)
              1: at = s.t_first - 20;
              2: at = s.t[s.n/2];
              3: at = s.t_last + 4000;
              4: begin
                s.unblock = s.t_last + 30000;
                at = s.t_last + 20000;
              end
              5: at = s.t_last + ((s.mu == 0) ? 15000 : 8000);
              6: begin
                s.unblock = s.t_last + 20000;
                at = s.t_last + 20000;
              end
              default: at = 0;
            endcase
            if (at != 0) begin
              add_action(at, ACT_ABORT, s.ctx, 0, 0);
              add_action(at + 200, ACT_UNABORT, s.ctx, 0, 0);
              s.want = (step % 7 >= 5) ? WANT_WRITTEN : WANT_DISCARDED;
            end
            step++;
          end
        end
      end
      "stale": begin
        // Context given to another slot at window start, in the transform and while holding
        int step = 0;
        foreach (plan[i]) begin
          if (plan[i].needed) begin
            tb_symbol s = plan[i];
            longint   at = 0;
            case (step % 4)
              1: at = s.t_first - 20;
              2: at = s.t_last + 4000;
              3: begin
                s.unblock = s.t_last + 30000;
                at = s.t_last + 20000;
              end
              default: at = 0;
            endcase
            if (at != 0) begin
              add_action(at, ACT_DESC, s.ctx, (s.slot + 17) % 32, s.nrb);
              add_action(at + 300, ACT_DESC, s.ctx, s.slot, s.nrb);
              s.want = WANT_DISCARDED;
            end
            step++;
          end
        end
      end
      "srst", "reset": begin
        // Resets in mid-traffic: before a window, in collection and in the transform
        int step = 0;
        foreach (plan[i]) begin
          if (plan[i].needed) begin
            tb_symbol s = plan[i];
            action_t  a;
            a.kind = (test_name == "srst") ? ACT_SRST : ACT_RESET;
            a.ctx = 0;
            a.slot = 0;
            a.nrb = 0;
            a.length = 4;
            case (step % 8)
              2: a.at = s.t_first - a.length;
              5: a.at = s.t[rnd_range(1, s.n-2)];
              7: a.at = s.t_last + longint'(rnd_range(100, 20000));
              default: a.at = 0;
            endcase
            if (a.at != 0) begin
              actions.push_back(a);
              // Symbols that may still be in flight at the reset
              foreach (plan[j]) begin
                if (plan[j].t_first < a.at && plan[j].t_last > a.at - 40000)
                  plan[j].want = WANT_ANY;
              end
            end
            step++;
          end
        end
      end
      "fast": begin
        foreach (plan[i]) plan[i].want = WANT_ANY;
      end
      "change_hold", "change_back_hold": begin
        // RE buffer held for about two thirds of what a steady stream of
        // either numerology tolerates; nothing may be lost at the change
        foreach (plan[i]) begin
          if (plan[i].needed) plan[i].unblock = plan[i].t_last + ((plan[i].mu == 0) ? 22000 : 10500);
        end
      end
      "random_ready": begin
        // Random readiness, long slot use and random holds
        ready_random = 1'b1;
        release_max  = 40000;
        foreach (plan[i]) begin
          plan[i].want = WANT_ANY;
          if (plan[i].needed && rnd_range(0, 2) == 0)
            plan[i].unblock = plan[i].t_last + rnd_range(0, 40000);
        end
      end
      default: begin
      end
    endcase
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random15";
    rng_state = 64'h9E3779B97F4A7C15 ^ longint'(seed);
    void'(rnd());

    build_plan();
    schedule(200);
    schedule_contexts();
    build_scenario();
    build_ssb();
    foreach (actions[i]) begin
      if (actions[i].at + actions[i].length > actions_end)
        actions_end = actions[i].at + actions[i].length;
    end
    run_limit = plan[plan.size()-1].t_last + 200000;
    $display("tb_fft: test %s seed %0d, %0d symbols, %0d windows, %0d cycles", test_name, seed,
             plan.size(), count_needed(), run_limit);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    if (ssb_plan.size() != 0) ssb_driver_done = 1'b0;
    fork
      drive_windows();
      drive_ssb();
    join_none

    // Run until every window and SSB request is resolved and the unit is quiet
    wait (driver_done);
    while (inflight.size() != 0) @(negedge clk);
    wait (ssb_driver_done);
    while (ssb_out.size() != 0) @(negedge clk);
    repeat (200) @(negedge clk);
    final_checks();
  end

  // SSB results, job cycles and capacity per data symbol
  task automatic ssb_report();
    longint ends[$];
    int worst_capacity = 1000;
    foreach (plan[i]) begin
      if (plan[i].needed) ends.push_back(plan[i].t_last);
    end
    foreach (ssb_all[i]) begin
      checks++;
      if (!ssb_all[i].done && !ssb_all[i].skipped && !ssb_all[i].flushed)
        fail($sformatf("SSB job %0d never finished", ssb_all[i].id));
    end
    $display("tb_fft: SSB requests %0d: %0d done, %0d skipped, %0d flushed by resets",
             ssb_all.size(), ssb_done, ssb_skips, ssb_flushed);
    begin
      int after = 0;
      foreach (ssb_all[i]) begin
        if (ssb_all[i].after_reset) begin
          after++;
          checks++;
          if (!ssb_all[i].done && !ssb_all[i].flushed)
            fail($sformatf("SSB request %0d, waiting as a reset ended, was not served",
                           ssb_all[i].id));
        end
      end
      if (after != 0) $display("tb_fft: SSB requests waiting in the first cycle after a reset: %0d",
                               after);
      if (test_name == "ssb_srst" || test_name == "ssb_reset") begin
        checks++;
        if (after == 0) fail("no SSB request waited in the first cycle after a reset");
      end
    end
    $display("tb_fft: SSB job cycles, first capture read to last word, %0d to %0d", ssb_cycles_min,
             ssb_cycles_max);
    $display("tb_fft: SSB engine cycles, first capture read to the end of antenna 1, up to %0d",
             ssb_engine_max);
    // The job starts two cycles before its first capture read
    checks++;
    if (ssb_cycles_max + 2 > SSB_JOB_BOUND || ssb_engine_max + 2 > SSB_ENGINE_BOUND) begin
      fail($sformatf("SSB job longer than %0d cycles, or engine part longer than %0d",
                     SSB_JOB_BOUND, SSB_ENGINE_BOUND));
    end
    $display("tb_fft: longest SSB wait from request to copy %0d cycles", ssb_wait_max);
    $display("tb_fft: SSB worst error %e of full scale, worst RMS error %.3f of its limit",
             ssb_worst_fs, ssb_worst_rms);
    $display("tb_fft: largest SSB exponent %0d", ssb_exp_max);
    // Jobs started between the last samples of consecutive data symbols
    for (int i = 1; i + 1 < ends.size(); i++) begin
      int started = 0;
      foreach (ssb_all[j]) begin
        if (ssb_all[j].t_start >= ends[i] && ssb_all[j].t_start < ends[i+1]) started++;
      end
      if (started < worst_capacity) worst_capacity = started;
    end
    if (ends.size() > 2) begin
      $display("tb_fft: SSB jobs per data symbol, fewest over %0d symbols: %0d",
               ends.size() - 2, worst_capacity);
      if (ssb_capacity_need != 0) begin
        checks++;
        if (worst_capacity < ssb_capacity_need)
          fail($sformatf("SSB capacity %0d per data symbol, need %0d", worst_capacity,
                         ssb_capacity_need));
      end
    end
    if (ssb_capacity_need != 0 && ends.size() > 0) begin
      int started = 0;
      longint from = ends[ends.size()-1] + 40000;
      longint upto = 0;
      foreach (ssb_all[j]) begin
        if (ssb_all[j].t_start >= from) begin
          started++;
          if (ssb_all[j].t_start > upto) upto = ssb_all[j].t_start;
        end
      end
      if (started > 1) begin
        $display("tb_fft: SSB jobs without main symbols: %0d in %0d cycles, %.1f cycles each",
                 started, upto - from, real'(upto - from) / real'(started - 1));
      end
    end
  endtask

  function automatic int count_packed();
    int count = 0;
    foreach (plan[i]) count += plan[i].in_one;
    return count;
  endfunction

  function automatic int count_needed();
    int count = 0;
    foreach (plan[i]) count += plan[i].needed;
    return count;
  endfunction

  task automatic final_checks();
    int counts[OUT_FLUSHED+1];
    foreach (counts[i]) counts[i] = 0;
    foreach (plan[i]) begin
      tb_symbol s = plan[i];
      if (!s.needed) continue;
      counts[s.outcome]++;
      checks++;
      case (s.want)
        WANT_WRITTEN: begin
          if (s.outcome != OUT_WRITTEN) begin
            fail($sformatf("symbol %0d: %s, expected written", s.id, s.outcome.name()));
          end
        end
        WANT_DROPPED: begin
          if (s.outcome != OUT_DROPPED) begin
            fail($sformatf("symbol %0d: %s, expected dropped", s.id, s.outcome.name()));
          end
        end
        WANT_DISCARDED: begin
          if (s.outcome != OUT_DISCARDED) begin
            fail($sformatf("symbol %0d: %s, expected discarded", s.id, s.outcome.name()));
          end
        end
        default: begin
          if (s.outcome == OUT_NONE) fail($sformatf("symbol %0d never resolved", s.id));
        end
      endcase
    end
    $display("tb_fft: %0d written, %0d dropped, %0d discarded, %0d flushed, %0d packed",
             counts[OUT_WRITTEN], counts[OUT_DROPPED], counts[OUT_DISCARDED], counts[OUT_FLUSHED],
             count_packed());
    $display("tb_fft: worst error %e of full scale (limit %e), worst RMS error %.3f of its limit",
             worst_max_fs, MAX_ERR_FS, worst_rms_rel);
    if (busy_15k != 0) begin
      $display("tb_fft: busy cycles per 15 kHz symbol %0d (plan about %0d, symbol %0d)", busy_15k,
               PLAN_BUSY_15K, SYMBOL_15K);
      checks++;
      if (busy_15k >= SYMBOL_15K) fail("15 kHz symbol does not fit its period");
    end
    if (busy_30k != 0) begin
      $display("tb_fft: busy cycles per 30 kHz symbol %0d (plan about %0d, symbol %0d)", busy_30k,
               PLAN_BUSY_30K, SYMBOL_30K);
      checks++;
      if (busy_30k >= SYMBOL_30K) fail("30 kHz symbol does not fit its period");
    end
    if (ssb_all.size() != 0) ssb_report();
    if (busy_packed != 0) begin
      $display("tb_fft: busy cycles per packed 30 kHz symbol %0d", busy_packed);
    end
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED %s seed %0d: %0d checks", test_name, seed, checks);
    $finish;
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (run_limit != 0 && cycle > run_limit) begin
      $fatal(1, "TEST FAILED: watchdog at cycle %0d, %0d symbols in flight", cycle,
             inflight.size());
    end
  end

endmodule
