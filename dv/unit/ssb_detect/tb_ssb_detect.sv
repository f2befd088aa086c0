// SSB detection unit testbench

module tb_ssb_detect;

  import rfl_model_pkg::*;

  `include "rfl_defs.vh"

  localparam int CAP_N = 768;
  localparam int SYM_LEN = 274;
  localparam int CP_LEN = 18;
  localparam int NFFT = 256;
  localparam int NSC = 240;
  localparam int IQ_MAX = 511;
  localparam int WORD_MAX = 2047;
  localparam int WATCHDOG = 400000;
  localparam real TWO_PI = 6.283185307179586;
  localparam real SIG_RMS = 40.0;

  // ---------------------------------------------------------------------
  // DUT and its neighbours
  logic clk = 1'b0;
  logic rst_n;
  logic srst;

  logic pss_cand_valid;
  logic [1:0] pss_cand_entry;
  logic [31:0] pss_cand_time;
  logic [9:0] pss_cand_pos;
  logic [1:0] pss_cand_nid2;
  logic [15:0] pss_cand_rot;
  logic [15:0] pss_cand_metric;
  logic [3:0] pss_peak_new;
  logic pss_cap_wr;
  logic [9:0] pss_cap_wr_addr;
  logic [31:0] pss_cap_wr_time;
  logic pss_search_busy;
  logic pss_search_end;
  logic [15:0] ctl_search_det;
  logic ctl_ssb_mu;
  logic [1:0] ctl_ssb_case;
  logic ctl_ssb_l8;
  logic ctl_serv_en;
  logic [9:0] ctl_serv_nid;
  logic [2:0] ctl_serv_index;
  logic ctl_serv_hf;
  logic [2:0] ctl_serv_period;
  logic [3:0] ctl_nbr_en;
  logic [39:0] ctl_nbr_nid;
  logic [63:0] ctl_nbr_offset;
  logic [3:0] ctl_ssb_share;
  logic ctl_slot_job;
  logic [0:0] ctl_slot_ctx;
  logic [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  logic sym_slot_start;
  logic [9:0] sym_frame;
  logic [4:0] sym_slot;
  logic [31:0] sym_slot_time;
  logic sym_mu;
  logic ssb_fft_req_valid;
  logic fft_ssb_req_ready;
  logic [9:0] ssb_fft_req_pos;
  logic [15:0] ssb_fft_req_rot;
  logic [15:0] ssb_fft_req_phase;
  logic fft_ssb_skip;
  logic fft_ssb_valid;
  logic fft_ssb_ant;
  logic [7:0] fft_ssb_sc;
  logic [23:0] fft_ssb_data;
  logic [3:0] fft_ssb_exp;
  logic fft_ssb_last;
  logic [1:0] usr_req_valid;
  logic [1:0] seq_req_ready;
  logic [61:0] usr_req_cinit;
  logic [33:0] usr_req_start;
  logic [13:0] usr_req_words;
  logic [1:0] seq_out_valid;
  logic [1:0] usr_out_ready;
  logic [23:0] seq_out_data;
  logic seq_out_last;
  logic ssb_seq_req_valid;
  logic [30:0] ssb_seq_req_cinit;
  logic [16:0] ssb_seq_req_start;
  logic [6:0] ssb_seq_req_words;
  logic ssb_seq_out_ready;
  logic [3:0] ssb_res_detected;
  logic [39:0] ssb_res_nid;
  logic [11:0] ssb_res_index;
  logic [3:0] ssb_res_half;
  logic [127:0] ssb_res_hf_time;
  logic [127:0] ssb_res_rsrp;
  logic [63:0] ssb_res_sinr;
  logic [127:0] ssb_res_ffo;
  logic ssb_search_done;
  logic [4:0] ssb_meas_valid;
  logic [159:0] ssb_meas_time;
  logic [159:0] ssb_meas_rsrp;
  logic [79:0] ssb_meas_sinr;
  logic [79:0] ssb_meas_count;
  logic [4:0] ssb_meas_skipped;
  logic ssb_meas_post;
  logic ssb_skipped;
  logic ssb_trk_valid;
  logic [31:0] ssb_trk_phase;
  logic [31:0] ssb_trk_slope;
  logic [31:0] ssb_trk_time;
  logic ssb_pbch_drop;
  logic ssb_pbch_none;
  logic [0:0] ssb_pbch_none_ctx;
  logic ssb_cs_valid;
  logic cs_ssb_ready;
  logic [1:0] ssb_cs_kind;
  logic [7:0] ssb_cs_tag;
  logic [0:0] ssb_cs_ctx;
  logic [4:0] ssb_cs_exp;
  logic [3:0] ssb_cs_sym;
  logic [10:0] ssb_cs_sc;
  logic [23:0] ssb_cs_y0;
  logic [23:0] ssb_cs_y1;
  logic [23:0] ssb_cs_h0;
  logic [23:0] ssb_cs_h1;
  logic [14:0] ssb_cs_nvar;
  logic ssb_cs_last;
  logic ssb_cs_abort;
  logic ssb_cs_final;

  rfl_ssb_detect u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .pss_cand_valid   (pss_cand_valid),
      .pss_cand_entry   (pss_cand_entry),
      .pss_cand_time    (pss_cand_time),
      .pss_cand_pos     (pss_cand_pos),
      .pss_cand_nid2    (pss_cand_nid2),
      .pss_cand_rot     (pss_cand_rot),
      .pss_cand_metric  (pss_cand_metric),
      .pss_peak_new     (pss_peak_new),
      .pss_cap_wr       (pss_cap_wr),
      .pss_cap_wr_addr  (pss_cap_wr_addr),
      .pss_cap_wr_time  (pss_cap_wr_time),
      .pss_search_busy  (pss_search_busy),
      .pss_search_end   (pss_search_end),
      .ctl_search_det   (ctl_search_det),
      .ctl_ssb_mu       (ctl_ssb_mu),
      .ctl_ssb_case     (ctl_ssb_case),
      .ctl_ssb_l8       (ctl_ssb_l8),
      .ctl_serv_en      (ctl_serv_en),
      .ctl_serv_nid     (ctl_serv_nid),
      .ctl_serv_index   (ctl_serv_index),
      .ctl_serv_hf      (ctl_serv_hf),
      .ctl_serv_period  (ctl_serv_period),
      .ctl_nbr_en       (ctl_nbr_en),
      .ctl_nbr_nid      (ctl_nbr_nid),
      .ctl_nbr_offset   (ctl_nbr_offset),
      .ctl_ssb_share    (ctl_ssb_share),
      .ctl_slot_job     (ctl_slot_job),
      .ctl_slot_ctx     (ctl_slot_ctx),
      .ctl_ctx_desc     (ctl_ctx_desc),
      .sym_slot_start   (sym_slot_start),
      .sym_frame        (sym_frame),
      .sym_slot         (sym_slot),
      .sym_slot_time    (sym_slot_time),
      .sym_mu           (sym_mu),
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
      .fft_ssb_last     (fft_ssb_last),
      .ssb_seq_req_valid(ssb_seq_req_valid),
      .seq_req_ready    (seq_req_ready[1]),
      .ssb_seq_req_cinit(ssb_seq_req_cinit),
      .ssb_seq_req_start(ssb_seq_req_start),
      .ssb_seq_req_words(ssb_seq_req_words),
      .seq_out_valid    (seq_out_valid[1]),
      .ssb_seq_out_ready(ssb_seq_out_ready),
      .seq_out_data     (seq_out_data),
      .seq_out_last     (seq_out_last),
      .ssb_res_detected (ssb_res_detected),
      .ssb_res_nid      (ssb_res_nid),
      .ssb_res_index    (ssb_res_index),
      .ssb_res_half     (ssb_res_half),
      .ssb_res_hf_time  (ssb_res_hf_time),
      .ssb_res_rsrp     (ssb_res_rsrp),
      .ssb_res_sinr     (ssb_res_sinr),
      .ssb_res_ffo      (ssb_res_ffo),
      .ssb_search_done  (ssb_search_done),
      .ssb_meas_valid   (ssb_meas_valid),
      .ssb_meas_time    (ssb_meas_time),
      .ssb_meas_rsrp    (ssb_meas_rsrp),
      .ssb_meas_sinr    (ssb_meas_sinr),
      .ssb_meas_count   (ssb_meas_count),
      .ssb_meas_skipped (ssb_meas_skipped),
      .ssb_meas_post    (ssb_meas_post),
      .ssb_skipped      (ssb_skipped),
      .ssb_trk_valid    (ssb_trk_valid),
      .ssb_trk_phase    (ssb_trk_phase),
      .ssb_trk_slope    (ssb_trk_slope),
      .ssb_trk_time     (ssb_trk_time),
      .ssb_pbch_drop    (ssb_pbch_drop),
      .ssb_pbch_none    (ssb_pbch_none),
      .ssb_pbch_none_ctx(ssb_pbch_none_ctx),
      .ssb_cs_valid     (ssb_cs_valid),
      .cs_ssb_ready     (cs_ssb_ready),
      .ssb_cs_kind      (ssb_cs_kind),
      .ssb_cs_tag       (ssb_cs_tag),
      .ssb_cs_ctx       (ssb_cs_ctx),
      .ssb_cs_exp       (ssb_cs_exp),
      .ssb_cs_sym       (ssb_cs_sym),
      .ssb_cs_sc        (ssb_cs_sc),
      .ssb_cs_y0        (ssb_cs_y0),
      .ssb_cs_y1        (ssb_cs_y1),
      .ssb_cs_h0        (ssb_cs_h0),
      .ssb_cs_h1        (ssb_cs_h1),
      .ssb_cs_nvar      (ssb_cs_nvar),
      .ssb_cs_last      (ssb_cs_last),
      .ssb_cs_abort     (ssb_cs_abort),
      .ssb_cs_final     (ssb_cs_final)
  );

  // The sequence generator is the real one; user 0 makes competing traffic
  rfl_seqgen #(
      .NUSER(2)
  ) u_seqgen (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .usr_req_valid(usr_req_valid),
      .seq_req_ready(seq_req_ready),
      .usr_req_cinit(usr_req_cinit),
      .usr_req_start(usr_req_start),
      .usr_req_words(usr_req_words),
      .seq_out_valid(seq_out_valid),
      .usr_out_ready(usr_out_ready),
      .seq_out_data (seq_out_data),
      .seq_out_last (seq_out_last)
  );

  assign usr_req_valid[1] = ssb_seq_req_valid;
  assign usr_req_cinit[61:31] = ssb_seq_req_cinit;
  assign usr_req_start[33:17] = ssb_seq_req_start;
  assign usr_req_words[13:7] = ssb_seq_req_words;
  assign usr_out_ready[1] = ssb_seq_out_ready;

  always #1 clk = ~clk;

  bit debug;
  always @(posedge clk) begin
    if (debug && u_dut.seq_state != $past(u_dut.seq_state))
      $display("%0d: seq state %0d sym %0d replace %0d pending %0d", cycle, u_dut.seq_state,
               u_dut.job_sym, u_dut.job_replace, u_dut.job_pending);
    if (debug && fft_ssb_valid && fft_ssb_last) $display("%0d: fft last word", cycle);
    if (debug && ssb_fft_req_valid && fft_ssb_req_ready)
      $display("%0d: fft request pos %0d rot %0d phase %0d", cycle, ssb_fft_req_pos,
               $signed(ssb_fft_req_rot), ssb_fft_req_phase);
  end

  // ---------------------------------------------------------------------
  // Test settings and bookkeeping
  string test_name;
  string out_dir;
  int seed;
  int trials;
  int cap_period;
  int fft_min;
  int fft_max;
  int errors;
  int checks;
  longint cycle;
  longint last_progress;
  rfl_rng rng;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR: %s", msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > WATCHDOG) begin
      $display("ERROR: watchdog, no progress for %0d cycles", WATCHDOG);
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  // ---------------------------------------------------------------------
  // Capture buffer model: one entry per cap_period cycles
  int cap_rate;  // full-rate samples per entry, 8 at 15 kHz and 4 at 30 kHz
  longint cap_count;  // absolute index of the next entry
  bit [31:0] time_base;
  int cap_re[2][CAP_N];
  int cap_im[2][CAP_N];
  longint cap_abs[CAP_N];
  int src_len;
  int src_re0[];
  int src_im0[];
  int src_re1[];
  int src_im1[];
  longint src_first;  // absolute index of src_*[0]
  int cap_tick;
  bit cap_run;
  real idle_sigma;

  function automatic bit [31:0] entry_time(longint abs_index);
    longint t = longint'(time_base) + longint'(cap_rate) * abs_index;
    return t[31:0];
  endfunction

  always @(posedge clk) begin
    pss_cap_wr <= 1'b0;
    if (cap_run) begin
      if (cap_tick >= cap_period - 1) begin
        int addr;
        longint rel;
        cap_tick <= 0;
        addr = int'(cap_count % CAP_N);
        rel = cap_count - src_first;
        if (rel >= 0 && rel < longint'(src_len)) begin
          int r;
          r = int'(rel);
          cap_re[0][addr] = src_re0[r];
          cap_im[0][addr] = src_im0[r];
          cap_re[1][addr] = src_re1[r];
          cap_im[1][addr] = src_im1[r];
        end else begin
          for (int a = 0; a < 2; a++) begin
            cap_re[a][addr] = quant(idle_sigma * rng.gauss());
            cap_im[a][addr] = quant(idle_sigma * rng.gauss());
          end
        end
        cap_abs[addr] = cap_count;
        pss_cap_wr <= 1'b1;
        pss_cap_wr_addr <= addr[9:0];
        pss_cap_wr_time <= entry_time(cap_count);
        cap_count <= cap_count + 1;
      end else begin
        cap_tick <= cap_tick + 1;
      end
    end
  end

  function automatic real fabs(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic int quant(real value);
    int q = int'($floor(value + 0.5));
    if (q > IQ_MAX) q = IQ_MAX;
    if (q < -IQ_MAX - 1) q = -IQ_MAX - 1;
    return q;
  endfunction

  // ---------------------------------------------------------------------
  // FFT model: one-entry queue, random start delay, skip when overwritten
  bit fft_busy;
  int fft_requests;
  int fft_skips;
  int fft_force_skip;  // skip the request with this number, -1 for none

  assign fft_ssb_req_ready = !fft_busy && !srst && rst_n;

  task automatic fft_serve(input int pos, input int rot, input int phase);
    longint last_abs;
    longint a0;
    int delay;
    real re[2][];
    real im[2][];
    real peak;
    int exp_a;
    int my_number = fft_requests;
    last_abs = cap_count - 1;
    a0 = last_abs - ((longint'(last_abs % CAP_N) - pos + CAP_N) % CAP_N);
    if (a0 + 255 > last_abs) fail($sformatf("SSB request at pos %0d before its last sample", pos));
    delay = rng.range(fft_min, fft_max);
    repeat (delay) @(negedge clk);
    if (srst || !rst_n) return;
    last_abs = cap_count - 1;
    if (a0 <= last_abs - CAP_N + (300 / cap_period) + 1 || my_number == fft_force_skip) begin
      fft_skips++;
      if (debug) $display("%0d: fft skip a0 %0d last %0d", cycle, a0, last_abs);
      fft_ssb_skip = 1'b1;
      @(negedge clk);
      fft_ssb_skip = 1'b0;
      return;
    end
    for (int a = 0; a < 2; a++) begin
      re[a] = new[NFFT];
      im[a] = new[NFFT];
      for (int n = 0; n < NFFT; n++) begin
        int addr = int'((a0 + n) % CAP_N);
        real ang = -TWO_PI * (real'(phase) + real'(n) * real'(rot)) / 65536.0;
        re[a][n] = cap_re[a][addr] * $cos(ang) - cap_im[a][addr] * $sin(ang);
        im[a][n] = cap_re[a][addr] * $sin(ang) + cap_im[a][addr] * $cos(ang);
      end
      rfl_fft::run(re[a], im[a], 1'b0);
    end
    if (debug) $display("%0d: fft start a0 %0d last %0d", cycle, a0, last_abs);
    // Transform time, then the words of antenna 0 and 1 with random gaps
    repeat (rng.range(200, 600)) @(negedge clk);
    for (int a = 0; a < 2; a++) begin
      peak = 0.0;
      for (int k = 0; k < NSC; k++) begin
        int bin = (k - 120 + NFFT) % NFFT;
        if (fabs(re[a][bin]) > peak) peak = fabs(re[a][bin]);
        if (fabs(im[a][bin]) > peak) peak = fabs(im[a][bin]);
      end
      exp_a = 0;
      while (peak / (2.0 ** exp_a) > 1449.0) exp_a++;
      if (rng.chance(30) && peak / (2.0 ** (exp_a + 1)) > 256.0) exp_a++;
      for (int k = 0; k < NSC; k++) begin
        int bin = (k - 120 + NFFT) % NFFT;
        int wr = int'($floor(re[a][bin] / (2.0 ** exp_a) + 0.5));
        int wi = int'($floor(im[a][bin] / (2.0 ** exp_a) + 0.5));
        if (srst || !rst_n) begin
          fft_ssb_valid = 1'b0;
          return;
        end
        fft_ssb_valid = 1'b1;
        fft_ssb_ant = a[0];
        fft_ssb_sc = k[7:0];
        fft_ssb_data = {wi[11:0], wr[11:0]};
        fft_ssb_exp = exp_a[3:0];
        fft_ssb_last = (a == 1) && (k == NSC - 1);
        @(negedge clk);
        fft_ssb_valid = 1'b0;
        fft_ssb_last = 1'b0;
        if (rng.chance(20)) repeat (rng.range(1, 3)) @(negedge clk);
      end
    end
  endtask

  initial begin
    fft_busy = 1'b0;
    fft_ssb_skip = 1'b0;
    fft_ssb_valid = 1'b0;
    fft_ssb_last = 1'b0;
    fft_ssb_ant = 1'b0;
    fft_ssb_sc = 8'd0;
    fft_ssb_data = 24'd0;
    fft_ssb_exp = 4'd0;
    // Requests are sampled away from the clock edge; the handshake is the
    // next rising edge
    forever begin
      @(negedge clk);
      if (ssb_fft_req_valid && fft_ssb_req_ready) begin
        int pos;
        int rot;
        int phase;
        pos = int'(ssb_fft_req_pos);
        rot = int'($signed(ssb_fft_req_rot));
        phase = int'(ssb_fft_req_phase);
        @(negedge clk);
        fft_busy = 1'b1;
        fft_requests++;
        fft_serve(pos, rot, phase);
        fft_busy = 1'b0;
      end
    end
  end

  // Competing sequence requests from user 0
  int seq0_percent;
  always @(posedge clk) begin
    if (!rst_n || srst) begin
      usr_req_valid[0] <= 1'b0;
    end else if (usr_req_valid[0] && seq_req_ready[0]) begin
      usr_req_valid[0] <= 1'b0;
    end else if (!usr_req_valid[0] && rng.chance(seq0_percent)) begin
      usr_req_valid[0] <= 1'b1;
      usr_req_cinit[30:0] <= rng.next32();
      usr_req_start[16:0] <= rng.range(0, 2000);
      usr_req_words[6:0] <= rng.range(1, 60);
    end
  end
  assign usr_out_ready[0] = 1'b1;

  // ---------------------------------------------------------------------
  // SSB reference of TS 38.211 sections 7.4.2, 7.4.1.4 and 7.4.3
  typedef struct {
    int nid;
    int ibar;  // DMRS hypothesis, SSB index plus 4 times the half frame with L = 4
    real snr_db;
    real cfo_hz;
    real gain;  // amplitude relative to the reference cl
    longint pss_abs;  // absolute entry of the PSS's first useful sample
    real frac;  // fractional part of the PSS start, in SSB samples
    int ntaps;
    real tap_delay[4];  // SSB samples
    real tap_re[2][4];
    real tap_im[2][4];
  } cell_t;

  function automatic void ssb_grid(input cell_t cl, input int sym, output real xr[NSC],
                                   output real xi[NSC]);
    int d[];
    bit c[];
    int v = cl.nid % 4;
    int m;
    for (int k = 0; k < NSC; k++) begin
      xr[k] = 0.0;
      xi[k] = 0.0;
    end
    if (sym == 0) begin
      rfl_pss(cl.nid % 3, d);
      for (int n = 0; n < 127; n++) xr[56+n] = real'(d[n]);
      return;
    end
    if (sym == 2) begin
      rfl_sss(cl.nid / 3, cl.nid % 3, d);
      for (int n = 0; n < 127; n++) xr[56+n] = real'(d[n]);
    end
    rfl_gold(rfl_pbch_dmrs_cinit(cl.nid, cl.ibar), 0, 288, c);
    m = (sym == 1) ? 0 : (sym == 2) ? 60 : 84;
    for (int k = 0; k < NSC; k++) begin
      if (sym == 2 && k >= 48 && k < 192) continue;
      if (k % 4 == v) begin
        rfl_qpsk(c[2*m], c[2*m+1], xr[k], xi[k]);
        m++;
      end else begin
        rfl_qpsk(rng.chance(50), rng.chance(50), xr[k], xi[k]);
      end
    end
  endfunction

  // Channel of antenna a at SSB subcarrier k, fractional start included
  function automatic void chan(input cell_t cl, input int a, input int k, output real hr,
                               output real hi);
    hr = 0.0;
    hi = 0.0;
    for (int l = 0; l < cl.ntaps; l++) begin
      real ang = -TWO_PI * real'(k - 120) * (cl.tap_delay[l] + cl.frac) / real'(NFFT);
      hr += cl.gain * (cl.tap_re[a][l] * $cos(ang) - cl.tap_im[a][l] * $sin(ang));
      hi += cl.gain * (cl.tap_re[a][l] * $sin(ang) + cl.tap_im[a][l] * $cos(ang));
    end
  endfunction

  function automatic real mean_delay(input cell_t cl);
    real num = 0.0;
    real den = 0.0;
    for (int l = 0; l < cl.ntaps; l++) begin
      for (int a = 0; a < 2; a++) begin
        real p = cl.tap_re[a][l] ** 2 + cl.tap_im[a][l] ** 2;
        num += p * cl.tap_delay[l];
        den += p;
      end
    end
    return num / den;
  endfunction

  // Time-domain scale: unit RE power gives SIG_RMS LSBs per sample
  real amp_scale;

  // Add one SSB to the real-valued capture signal starting at absolute
  // entry sig_first
  task automatic add_ssb(input cell_t cl, input longint sig_first, ref real sig_re[2][],
                         ref real sig_im[2][]);
    real xr[NSC];
    real xi[NSC];
    real tr[];
    real ti[];
    real hr, hi;
    real phase0 = rng.uniform();
    for (int s = 0; s < 4; s++) begin
      ssb_grid(cl, s, xr, xi);
      for (int a = 0; a < 2; a++) begin
        tr = new[NFFT];
        ti = new[NFFT];
        for (int n = 0; n < NFFT; n++) begin
          tr[n] = 0.0;
          ti[n] = 0.0;
        end
        for (int k = 0; k < NSC; k++) begin
          int bin = (k - 120 + NFFT) % NFFT;
          chan(cl, a, k, hr, hi);
          tr[bin] = hr * xr[k] - hi * xi[k];
          ti[bin] = hr * xi[k] + hi * xr[k];
        end
        rfl_fft::run(tr, ti, 1'b1);
        for (int n = -CP_LEN; n < NFFT; n++) begin
          longint abs_i = cl.pss_abs + longint'(s * SYM_LEN + n);
          int rel = int'(abs_i - sig_first);
          int src = (n + NFFT) % NFFT;
          real t = real'(s * SYM_LEN + n);
          real ang = TWO_PI * (cl.cfo_hz / ssb_rate_hz() * t + phase0);
          real vr = amp_scale * tr[src] / real'(NFFT);
          real vi = amp_scale * ti[src] / real'(NFFT);
          if (rel < 0 || rel >= sig_re[a].size()) continue;
          sig_re[a][rel] += vr * $cos(ang) - vi * $sin(ang);
          sig_im[a][rel] += vr * $sin(ang) + vi * $cos(ang);
        end
      end
    end
  endtask

  function automatic real ssb_rate_hz();
    return ctl_ssb_mu ? 7.68e6 : 3.84e6;
  endfunction

  // Random fading channel: up to four taps over max_delay SSB samples
  function automatic void random_channel(ref cell_t cl, input real max_delay);
    real total = 0.0;
    cl.ntaps = (max_delay > 0.0) ? rng.range(1, 4) : 1;
    for (int l = 0; l < cl.ntaps; l++) begin
      real pw = (l == 0) ? 1.0 : $exp(-2.0 * rng.uniform());
      cl.tap_delay[l] = (l == 0) ? 0.0 : max_delay * rng.uniform();
      for (int a = 0; a < 2; a++) begin
        cl.tap_re[a][l] = $sqrt(pw / 2.0) * rng.gauss();
        cl.tap_im[a][l] = $sqrt(pw / 2.0) * rng.gauss();
      end
    end
    // Unit mean gain per antenna over the profile, faded per realization
    for (int l = 0; l < cl.ntaps; l++) total += (l == 0) ? 1.0 : 0.5;
    for (int l = 0; l < cl.ntaps; l++) begin
      for (int a = 0; a < 2; a++) begin
        cl.tap_re[a][l] /= $sqrt(total);
        cl.tap_im[a][l] /= $sqrt(total);
      end
    end
  endfunction

  // Mean |H|^2 over the SSS REs of both antennas, in SSB transform units
  function automatic real true_rsrp_reg(input cell_t cl);
    real sum = 0.0;
    real hr, hi;
    for (int a = 0; a < 2; a++) begin
      for (int k = 56; k <= 182; k++) begin
        chan(cl, a, k, hr, hi);
        sum += (hr * hr + hi * hi) * amp_scale * amp_scale;
      end
    end
    return sum / 254.0;
  endfunction

  // Quantize a built signal into the capture source
  task automatic load_source(input longint first, input int len, ref real sig_re[2][],
                             ref real sig_im[2][]);
    int r0[] = new[len];
    int i0[] = new[len];
    int r1[] = new[len];
    int i1[] = new[len];
    for (int i = 0; i < len; i++) begin
      r0[i] = quant(sig_re[0][i]);
      i0[i] = quant(sig_im[0][i]);
      r1[i] = quant(sig_re[1][i]);
      i1[i] = quant(sig_im[1][i]);
    end
    src_len = 0;
    src_re0 = r0;
    src_im0 = i0;
    src_re1 = r1;
    src_im1 = i1;
    src_first = first;
    src_len = len;
  endtask

  // ---------------------------------------------------------------------
  // Candidate offers and search window
  task automatic offer(input int entry, input longint pos_abs, input int nid2, input int rot,
                       input int metric);
    while (cap_count <= pos_abs + 256 + 24) @(negedge clk);
    pss_cand_valid = 1'b1;
    pss_cand_entry = entry[1:0];
    pss_cand_pos = 10'(pos_abs % CAP_N);
    pss_cand_time = entry_time(pos_abs);
    pss_cand_nid2 = nid2[1:0];
    pss_cand_rot = rot[15:0];
    pss_cand_metric = metric[15:0];
    pss_peak_new = 4'b0001 << entry;
    @(negedge clk);
    pss_cand_valid = 1'b0;
    pss_peak_new = 4'b0000;
  endtask

  task automatic wait_done(input int limit);
    int waited = 0;
    while (!ssb_search_done) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail("search done never came");
        return;
      end
    end
    last_progress = cycle;
  endtask

  // ---------------------------------------------------------------------
  // Search trial: one cl in noise, its candidate, and the check of the
  // entry's result against the truth
  int det_ok;
  int det_total;
  int time_ok;
  real rsrp_err_max;
  real sinr_err_sum;
  int sinr_count;

  task automatic search_trial(input int trial, input real snr_db, input real cfo_hz,
                              input real max_delay, input bit strict);
    cell_t cl;
    real sig_re[2][];
    real sig_im[2][];
    longint first;
    int len = 1700;
    int pre;
    int err_pos;
    int rot;
    real rot_err;
    real sigma;
    int entry = rng.range(0, 3);
    bit [31:0] hf_expect;
    int hf_err;
    int got_nid, got_idx, got_half;
    bit got_det;
    real rsrp_true, rsrp_got, sinr_true, sinr_got;
    string why;

    cl.nid = rng.range(0, 1007);
    cl.ibar = rng.range(0, 7);
    cl.snr_db = snr_db;
    cl.cfo_hz = cfo_hz;
    cl.gain = 1.0;
    cl.frac = rng.uniform();
    random_channel(cl, max_delay);

    // Noise per sample for the SNR per RE of a unit-gain channel
    sigma = amp_scale / $sqrt(real'(NFFT)) / $sqrt(10.0 ** (snr_db / 10.0));

    first = cap_count + 50;
    pre = rng.range(100, 300);
    cl.pss_abs = first + pre;
    for (int a = 0; a < 2; a++) begin
      sig_re[a] = new[len];
      sig_im[a] = new[len];
      for (int i = 0; i < len; i++) begin
        sig_re[a][i] = sigma * rng.gauss() / $sqrt(2.0);
        sig_im[a][i] = sigma * rng.gauss() / $sqrt(2.0);
      end
    end
    add_ssb(cl, first, sig_re, sig_im);
    load_source(first, len, sig_re, sig_im);
    idle_sigma = sigma / $sqrt(2.0);

    // The correlator's peak is within two SSB samples, its rotation within
    // its estimation error
    err_pos = rng.range(-2, 2);
    rot_err = rng.gauss() * 300.0;
    rot = int'($floor((cfo_hz + rot_err) / ssb_rate_hz() * 65536.0 + 0.5));

    @(negedge clk);
    pss_search_busy = 1'b1;
    offer(entry, cl.pss_abs + err_pos, cl.nid % 3, rot, rng.range(1000, 60000));
    while (cap_count < first + len) @(negedge clk);
    pss_search_end = 1'b1;
    pss_search_busy = 1'b0;
    @(negedge clk);
    pss_search_end = 1'b0;
    wait_done(600000);

    // Expected results
    got_det = ssb_res_detected[entry];
    got_nid = int'(ssb_res_nid[entry*10+:10]);
    got_idx = int'(ssb_res_index[entry*3+:3]);
    got_half = int'(ssb_res_half[entry]);
    hf_expect = entry_time(cl.pss_abs) + 32'(int'($floor((cl.frac + mean_delay(cl)) * cap_rate + 0.5))) -
        32'(pss_offset(cl.ibar));
    hf_err = int'($signed(ssb_res_hf_time[entry*32+:32] - hf_expect));
    rsrp_true = true_rsrp_reg(cl);
    rsrp_got = real'(ssb_res_rsrp[entry*32+:32]);
    sinr_true = rsrp_true / (256.0 * sigma * sigma);
    sinr_got = real'(ssb_res_sinr[entry*16+:16]) / 64.0;

    det_total++;
    why = "";
    if (!got_det) why = "not detected";
    else if (got_nid != cl.nid) why = $sformatf("N_ID %0d", got_nid);
    else if (got_idx != (ctl_ssb_l8 ? cl.ibar : cl.ibar % 4)) why = $sformatf("index %0d", got_idx);
    else if (!ctl_ssb_l8 && got_half != cl.ibar / 4) why = "half frame";
    else if (hf_err > 2 || hf_err < -2) why = $sformatf("timing error %0d samples", hf_err);
    if (why == "") begin
      det_ok++;
      time_ok++;
      rsrp_err_max = (fabs(10.0 * $log10((rsrp_got + 1.0) / rsrp_true)) > rsrp_err_max) ?
          fabs(10.0 * $log10((rsrp_got + 1.0) / rsrp_true)) : rsrp_err_max;
      sinr_err_sum += 10.0 * $log10((sinr_got + 0.02) / sinr_true);
      sinr_count++;
    end
    $display("trial %0d: nid %0d ibar %0d snr %.1f cfo %.0f taps %0d: %s (timing %0d, rsrp %.0f/%.0f, sinr %.2f/%.2f, fft skips %0d)",
             trial, cl.nid, cl.ibar, snr_db, cfo_hz, cl.ntaps, (why == "") ? "ok" : why,
             hf_err, rsrp_got, rsrp_true, sinr_got, sinr_true, fft_skips);
    if (strict && why != "") fail($sformatf("trial %0d: %s", trial, why));
    checks++;
  endtask

  // Samples from the half-frame start to the PSS, TS 38.213 section 4.1,
  // counted independently of the design
  function automatic int pss_offset(input int ibar);
    int start_a[8] = '{2, 8, 16, 22, 30, 36, 44, 50};
    int start_b[8] = '{4, 8, 16, 20, 32, 36, 44, 48};
    int index = ctl_ssb_l8 ? ibar : ibar % 4;
    int sym = (ctl_ssb_case == 2'd1) ? start_b[index] : start_a[index];
    int half = ctl_ssb_mu ? 14 : 7;
    int nfft = ctl_ssb_mu ? 1024 : 2048;
    int cp = ctl_ssb_mu ? 72 : 144;
    int t = 0;
    for (int l = 0; l < sym; l++) t += nfft + cp + ((l % half == 0) ? 16 : 0);
    return t + cp + ((sym % half == 0) ? 16 : 0);
  endfunction

  // ---------------------------------------------------------------------
  // Resets and setup
  task automatic hw_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic setup(input bit mu, input int pattern, input bit l8);
    @(negedge clk);
    ctl_ssb_mu = mu;
    ctl_ssb_case = pattern[1:0];
    ctl_ssb_l8 = l8;
    cap_rate = mu ? 4 : 8;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "search";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TRIALS=%d", trials)) trials = 10;
    if (!$value$plusargs("CAP_PERIOD=%d", cap_period)) cap_period = 24;
    if (!$value$plusargs("FFT_MIN=%d", fft_min)) fft_min = 20;
    if (!$value$plusargs("FFT_MAX=%d", fft_max)) fft_max = 2000;
    if (!$value$plusargs("SEQ0=%d", seq0_percent)) seq0_percent = 5;
    if (!$value$plusargs("OUTDIR=%s", out_dir)) out_dir = ".";
    debug = $test$plusargs("DEBUG");
    rng = new(seed);
    errors = 0;
    checks = 0;
    cycle = 0;
    last_progress = 0;
    fft_requests = 0;
    fft_skips = 0;
    fft_force_skip = -1;
    amp_scale = SIG_RMS * real'(NFFT) / $sqrt(real'(NSC));
    time_base = rng.next32();
    cap_count = 0;
    cap_tick = 0;
    cap_run = 1'b0;
    idle_sigma = 10.0;
    src_first = 0;
    src_len = 0;

    srst = 1'b0;
    rst_n = 1'b0;
    pss_cand_valid = 1'b0;
    pss_cand_entry = 2'd0;
    pss_cand_time = 32'd0;
    pss_cand_pos = 10'd0;
    pss_cand_nid2 = 2'd0;
    pss_cand_rot = 16'd0;
    pss_cand_metric = 16'd0;
    pss_peak_new = 4'd0;
    pss_search_busy = 1'b0;
    pss_search_end = 1'b0;
    ctl_search_det = 16'h2000;
    ctl_ssb_mu = 1'b0;
    ctl_ssb_case = 2'd0;
    ctl_ssb_l8 = 1'b0;
    ctl_serv_en = 1'b0;
    ctl_serv_nid = 10'd0;
    ctl_serv_index = 3'd0;
    ctl_serv_hf = 1'b0;
    ctl_serv_period = 3'd0;
    ctl_nbr_en = 4'd0;
    ctl_nbr_nid = 40'd0;
    ctl_nbr_offset = 64'd0;
    ctl_ssb_share = 4'd0;
    ctl_slot_job = 1'b0;
    ctl_slot_ctx = 1'b0;
    ctl_ctx_desc = '0;
    sym_slot_start = 1'b0;
    sym_frame = 10'd0;
    sym_slot = 5'd0;
    sym_slot_time = 32'd0;
    sym_mu = 1'b0;
    cs_ssb_ready = 1'b1;
    usr_req_cinit[30:0] = 31'd0;
    usr_req_start[16:0] = 17'd0;
    usr_req_words[6:0] = 7'd1;
    cap_rate = 8;

    hw_reset();
    cap_run = 1'b1;
    repeat (CAP_N * cap_period + 100) @(posedge clk);
    $display("test %s seed %0d", test_name, seed);

    case (test_name)
      "search": begin
        setup(rng.range(0, 1), 0, 0);
        if (ctl_ssb_mu) ctl_ssb_case = rng.chance(50) ? 2'd1 : 2'd2;
        ctl_ssb_l8 = rng.chance(50);
        for (int t = 0; t < trials; t++) begin
          search_trial(t, 10.0, real'(rng.range(-20000, 20000)), 3.0, 1'b1);
        end
      end
      "sensitivity": begin
        setup(0, 0, 0);
        for (int t = 0; t < trials; t++) begin
          search_trial(t, -3.0, real'(rng.range(-20000, 20000)), 3.0, 1'b0);
        end
        $display("sensitivity: %0d of %0d detected with N_ID, index and timing within 2 samples", det_ok,
                 det_total);
      end
      default: $fatal(1, "TEST FAILED: unknown test %s", test_name);
    endcase

    if (sinr_count > 0)
      $display("rsrp error max %.2f dB, sinr error mean %.2f dB over %0d", rsrp_err_max,
               sinr_err_sum / sinr_count, sinr_count);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    if (checks == 0) $fatal(1, "TEST FAILED: nothing checked");
    $display("TEST PASSED %s seed %0d (%0d checks)", test_name, seed, checks);
    $finish;
  end

endmodule
