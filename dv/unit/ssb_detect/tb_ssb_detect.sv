// SSB detection unit testbench

module tb_ssb_detect;
  // Kept out of the root, so that the test program has files of its own
  /*verilator no_inline_module*/

  import rfl_model_pkg::*;

  `include "rfl_defs.vh"

  localparam int CAP_N = 768;
  localparam int SYM_LEN = 274;
  localparam int CONN_ADVANCE = 0;
  localparam int CP_LEN = 18;
  localparam int SEARCH_ADVANCE = 4;
  localparam int SMOOTH_HALF = 7;
  localparam int MODEL_TOL = 1;
  localparam int MODEL_MISS_PERCENT = 2;
  localparam int NFFT = 256;
  localparam int NSC = 240;
  localparam int IQ_MAX = 511;
  localparam int WORD_MAX = 2047;
  localparam int WATCHDOG = 400000;
  localparam real TWO_PI = 6.283185307179586;
  localparam real SIG_RMS = 40.0;
  // The capture holds a quarter of the ingress samples, so SSB transform
  // units are four capture units
  localparam real CAP_GAIN = 4.0;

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
  logic [31:0] carrier_phase;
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
  logic sym_win_valid;
  logic sym_win_first;
  logic sym_win_last;
  logic sym_win_mu;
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
      .ctl_act_carrier_phase(carrier_phase),
      .ctl_ssb_mu       (ctl_ssb_mu),
      .ctl_ssb_shift    (16'd0),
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
      .sym_win_valid    (sym_win_valid),
      .sym_win_first    (sym_win_first),
      .sym_win_last     (sym_win_last),
      .sym_win_mu       (sym_win_mu),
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
    if (debug && u_dut.u_seq.seq_state != $past(u_dut.u_seq.seq_state))
      $display("%0d: seq state %0d sym %0d replace %0d pending %0d", cycle, u_dut.u_seq.seq_state,
               u_dut.u_seq.job_sym, u_dut.u_seq.job_replace, u_dut.u_seq.job_pending);
    if (debug && fft_ssb_valid && fft_ssb_last) $display("%0d: fft last word", cycle);
    if (debug && ssb_fft_req_valid && fft_ssb_req_ready)
      $display("%0d: fft request pos %0d rot %0d phase %0d cell %0d symbol %0d", cycle,
               ssb_fft_req_pos, $signed(ssb_fft_req_rot), ssb_fft_req_phase, u_dut.u_seq.job_cell,
               u_dut.u_seq.job_sym);
  end

  // ---------------------------------------------------------------------
  // Test settings and bookkeeping
  string test_name;
  string out_dir;
  int seed;
  int trials;
  int cap_period;
  bit cap_period_arg;
  int force_taps;
  bit decay_profile;
  int paths_floor;
  bit ffo_check;
  int fft_min;
  int fft_max;
  real fft_peak;  // largest word part of the FFT model after its exponent
  real max_delay_full;
  real snr_db_arg;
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
    if (!rst_n || srst) reset_gen <= reset_gen + 1;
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
  // Main symbols of the connected-mode jobs, on the carrier's grid, for the
  // FFT model that starts SSB jobs only where they leave room
  localparam int FFT_JOB_LEFT = 393;  // 3,200 cycles at a pair per 8, less a gap of 7
  localparam int FFT_JOB_ENGINE = 2500;  // a job's 3,177 cycles less its 480 words

  bit carrier30;
  bit fft_main;  // the FFT model follows the main symbols
  int main_mask;  // symbols of every occasion's job, -1 for no windows
  int main_need[int];  // by slot count from the first boundary
  int win_advance;
  int pair_period;
  longint win_start[$];
  int win_next;
  bit win_open;
  int win_left;
  longint win_done_cycle;

  // ---------------------------------------------------------------------
  // FFT model: one-entry queue, random start delay, skip when overwritten
  bit fft_busy;
  int reset_gen;
  typedef struct {
    int re[2][NSC];
    int im[2][NSC];
    int e[2];
  } sent_t;
  sent_t sent[longint];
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
    int gen = reset_gen;
    last_abs = cap_count - 1;
    a0 = last_abs - ((longint'(last_abs % CAP_N) - pos + CAP_N) % CAP_N);
    if (a0 + 255 > last_abs) fail($sformatf("SSB request at pos %0d before its last sample", pos));
    if (fft_main) begin
      // Start where no main transform runs and the window in collection
      // leaves the job room to end before the next window
      while (cycle < win_done_cycle || (win_open && win_left < FFT_JOB_LEFT)) @(negedge clk);
    end else begin
      delay = rng.range(fft_min, fft_max);
      repeat (delay) @(negedge clk);
    end
    if (gen != reset_gen) return;
    last_abs = cap_count - 1;
    // The main-symbol model keeps the FFT's own margin of 10 writes
    if (a0 <= last_abs - CAP_N + (fft_main ? 10 : (300 / cap_period) + 1) ||
        my_number == fft_force_skip) begin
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
    // Transform time, then the words of antenna 0 and 1 with random gaps;
    // the words are kept for the PBCH checks
    repeat (fft_main ? FFT_JOB_ENGINE : rng.range(200, 600)) @(negedge clk);
    if (gen != reset_gen) return;
    for (int a = 0; a < 2; a++) begin
      peak = 0.0;
      for (int k = 0; k < NSC; k++) begin
        int bin = (k - 120 + NFFT) % NFFT;
        if (fabs(re[a][bin]) > peak) peak = fabs(re[a][bin]);
        if (fabs(im[a][bin]) > peak) peak = fabs(im[a][bin]);
      end
      exp_a = 0;
      while (peak / (2.0 ** exp_a) > fft_peak) exp_a++;
      if (rng.chance(30) && peak / (2.0 ** (exp_a + 1)) > 256.0) exp_a++;
      sent[a0].e[a] = exp_a;
      for (int k = 0; k < NSC; k++) begin
        int bin = (k - 120 + NFFT) % NFFT;
        int wr = int'($floor(re[a][bin] / (2.0 ** exp_a) + 0.5));
        int wi = int'($floor(im[a][bin] / (2.0 ** exp_a) + 0.5));
        sent[a0].re[a][k] = wr;
        sent[a0].im[a][k] = wi;
        if (gen != reset_gen) begin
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
        last_progress = cycle;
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
  // Control-stream stage: fed by the DUT, or by two testbench sources in
  // the cstream tests
  typedef struct packed {
    logic final_pkt;
    logic abort;
    logic last;
    logic [14:0] nvar;
    logic [23:0] h1;
    logic [23:0] h0;
    logic [23:0] y1;
    logic [23:0] y0;
    logic [10:0] sc;
    logic [3:0] sym;
    logic [4:0] exp;
    logic [0:0] ctx;
    logic [7:0] tag;
    logic [1:0] kind;
  } cs_item_t;

  bit cs_tb_mode;
  cs_item_t src_item[2];
  logic src_valid[2];
  logic cs_che_ready;
  logic cs_ssb_in_ready;
  logic m_ctrl_tvalid;
  logic m_ctrl_tready;
  logic [63:0] m_ctrl_tdata;
  logic m_ctrl_tlast;
  logic [15:0] m_ctrl_tuser;
  logic cs_final_done;
  logic [0:0] cs_final_ctx;
  logic [1:0] cs_final_kind;
  logic cs_out_idle;

  wire cs_item_t dut_item = '{
      final_pkt: ssb_cs_final,
      abort: ssb_cs_abort,
      last: ssb_cs_last,
      nvar: ssb_cs_nvar,
      h1: ssb_cs_h1,
      h0: ssb_cs_h0,
      y1: ssb_cs_y1,
      y0: ssb_cs_y0,
      sc: ssb_cs_sc,
      sym: ssb_cs_sym,
      exp: ssb_cs_exp,
      ctx: ssb_cs_ctx,
      tag: ssb_cs_tag,
      kind: ssb_cs_kind
  };
  wire cs_item_t ssb_side = cs_tb_mode ? src_item[0] : dut_item;
  wire ssb_side_valid = cs_tb_mode ? src_valid[0] : ssb_cs_valid;
  assign cs_ssb_ready = cs_ssb_in_ready && !cs_tb_mode;

  rfl_buffers_cstream u_cs (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .ssb_cs_valid (ssb_side_valid),
      .cs_ssb_ready (cs_ssb_in_ready),
      .ssb_cs_kind  (ssb_side.kind),
      .ssb_cs_tag   (ssb_side.tag),
      .ssb_cs_ctx   (ssb_side.ctx),
      .ssb_cs_exp   (ssb_side.exp),
      .ssb_cs_sym   (ssb_side.sym),
      .ssb_cs_sc    (ssb_side.sc),
      .ssb_cs_y0    (ssb_side.y0),
      .ssb_cs_y1    (ssb_side.y1),
      .ssb_cs_h0    (ssb_side.h0),
      .ssb_cs_h1    (ssb_side.h1),
      .ssb_cs_nvar  (ssb_side.nvar),
      .ssb_cs_last  (ssb_side.last),
      .ssb_cs_abort (ssb_side.abort),
      .ssb_cs_final (ssb_side.final_pkt),
      .che_cs_valid (src_valid[1]),
      .cs_che_ready (cs_che_ready),
      .che_cs_kind  (src_item[1].kind),
      .che_cs_tag   (src_item[1].tag),
      .che_cs_ctx   (src_item[1].ctx),
      .che_cs_exp   (src_item[1].exp),
      .che_cs_sym   (src_item[1].sym),
      .che_cs_sc    (src_item[1].sc),
      .che_cs_y0    (src_item[1].y0),
      .che_cs_y1    (src_item[1].y1),
      .che_cs_h0    (src_item[1].h0),
      .che_cs_h1    (src_item[1].h1),
      .che_cs_nvar  (src_item[1].nvar),
      .che_cs_last  (src_item[1].last),
      .che_cs_abort (src_item[1].abort),
      .che_cs_final (src_item[1].final_pkt),
      .m_ctrl_tvalid(m_ctrl_tvalid),
      .m_ctrl_tready(m_ctrl_tready),
      .m_ctrl_tdata (m_ctrl_tdata),
      .m_ctrl_tlast (m_ctrl_tlast),
      .m_ctrl_tuser (m_ctrl_tuser),
      .cs_final_done(cs_final_done),
      .cs_final_ctx (cs_final_ctx),
      .cs_final_kind(cs_final_kind),
      .cs_out_idle  (cs_out_idle)
  );

  // Expected beats per source, in order
  typedef struct {
    logic [63:0] data;
    logic last;
    logic [15:0] user;
    bit final_pkt;
    int ctx;
  } beat_exp_t;

  beat_exp_t cs_expect[2][$];
  int cs_ready_percent;
  int cs_beats;
  int cs_packets;
  int cs_aborts;
  int cs_finals_expected;
  int cs_finals_seen;
  int cs_cur_src;  // source of the open output packet, -1 at a boundary
  bit cs_flush;  // soft reset: the queued beats are gone
  bit cs_stop;  // sources abandon their packets
  int cs_gen;

  function automatic beat_exp_t beat_of(input cs_item_t it, input bit second);
    beat_exp_t b;
    b.user = {it.abort ? 5'd0 : it.exp, it.kind, it.abort, it.tag};
    b.final_pkt = it.final_pkt;
    b.ctx = int'(it.ctx);
    if (it.abort) begin
      b.data = 64'd0;
      b.last = 1'b1;
    end else if (!second) begin
      b.data = {1'b0, it.sc, it.sym, it.y1, it.y0};
      b.last = 1'b0;
    end else begin
      b.data = {1'b1, it.nvar, it.h1, it.h0};
      b.last = it.last;
    end
    return b;
  endfunction

  // Output monitor: every beat must be the next one of the packet's source.
  // During a soft reset only the beat presented when it started and one
  // closing abort beat may follow.
  bit cs_open;
  logic [7:0] cs_open_tag;
  logic [1:0] cs_open_kind;
  bit flush_pres;
  logic [63:0] flush_data;
  logic [15:0] flush_user;
  logic flush_last;
  int flush_closes;

  always @(posedge clk) begin
    if (rst_n && cs_tb_mode && m_ctrl_tvalid && m_ctrl_tready) begin
      int src;
      beat_exp_t e;
      cs_beats++;
      if (cs_flush) begin
        if (flush_pres && m_ctrl_tdata == flush_data && m_ctrl_tuser == flush_user &&
            m_ctrl_tlast == flush_last) begin
          flush_pres = 1'b0;
        end else if (cs_open && m_ctrl_tlast && m_ctrl_tdata == 64'd0 &&
                     m_ctrl_tuser == {5'd0, cs_open_kind, 1'b1, cs_open_tag}) begin
          flush_closes++;
        end else begin
          fail($sformatf("control beat %h/%h during the soft reset", m_ctrl_tdata, m_ctrl_tuser));
        end
      end else begin
        src = cs_cur_src;
        if (src < 0) begin
          for (int q = 0; q < 2; q++) begin
            if (cs_expect[q].size() > 0 && cs_expect[q][0].data == m_ctrl_tdata &&
                cs_expect[q][0].user == m_ctrl_tuser && cs_expect[q][0].last == m_ctrl_tlast)
              src = q;
          end
        end
        if (src < 0 || cs_expect[src].size() == 0) begin
          fail($sformatf("control beat %h/%h matches no source", m_ctrl_tdata, m_ctrl_tuser));
        end else begin
          e = cs_expect[src].pop_front();
          if (e.data != m_ctrl_tdata || e.user != m_ctrl_tuser || e.last != m_ctrl_tlast)
            fail($sformatf("control beat %h/%h/%0d, expected %h/%h/%0d", m_ctrl_tdata,
                           m_ctrl_tuser, m_ctrl_tlast, e.data, e.user, e.last));
          if (m_ctrl_tlast && e.final_pkt) begin
            cs_finals_expected++;
            if (!cs_final_done || cs_final_ctx != e.ctx[0] || cs_final_kind != e.user[10:9])
              fail("final packet not reported with its context and kind");
          end else if (cs_final_done) begin
            fail("final report without a final packet");
          end
        end
        cs_cur_src = m_ctrl_tlast ? -1 : src;
      end
      if (m_ctrl_tuser[8]) cs_aborts++;
      if (m_ctrl_tlast) cs_packets++;
      cs_open = !m_ctrl_tlast;
      cs_open_tag = m_ctrl_tuser[7:0];
      cs_open_kind = m_ctrl_tuser[10:9];
      last_progress <= cycle;
    end
    if (rst_n && cs_tb_mode && cs_final_done) begin
      cs_finals_seen++;
      if (srst) fail("final packet reported during a soft reset");
    end
    if (rst_n && srst && (cs_ssb_in_ready || cs_che_ready)) fail("control stage ready during soft reset");
  end

  // Stability of a presented beat
  logic [63:0] cs_hold_data;
  logic [15:0] cs_hold_user;
  logic cs_hold_last;
  logic cs_hold;
  always @(posedge clk) begin
    if (rst_n && cs_hold) begin
      if (!m_ctrl_tvalid) fail("TVALID dropped without a handshake");
      else if (m_ctrl_tdata != cs_hold_data || m_ctrl_tuser != cs_hold_user ||
               m_ctrl_tlast != cs_hold_last)
        fail("control beat changed while waiting");
    end
    cs_hold <= rst_n && m_ctrl_tvalid && !m_ctrl_tready;
    cs_hold_data <= m_ctrl_tdata;
    cs_hold_user <= m_ctrl_tuser;
    cs_hold_last <= m_ctrl_tlast;
  end

  // Handshakes of the testbench sources as the stage saw them
  logic src_took[2];
  always @(posedge clk) begin
    src_took[0] <= src_valid[0] && cs_ssb_in_ready;
    src_took[1] <= src_valid[1] && cs_che_ready;
  end

  // TREADY with stalls
  bit cs_hold_low;
  always @(negedge clk) begin
    m_ctrl_tready = cs_hold_low ? 1'b0 :
        (cs_ready_percent >= 100) ? 1'b1 : rng.chance(cs_ready_percent);
  end

  // One testbench source: packets of random REs, some aborted after their
  // first RE
  task automatic cs_source(input int s, input int packets);
    int gen = cs_gen;
    for (int p = 0; p < packets; p++) begin
      int n = rng.range(1, 12);
      int abort_at = rng.chance(15) ? rng.range(1, n) : -1;
      cs_item_t it;
      if (gen != cs_gen) return;
      it.kind = (s == 0) ? 2'd2 : 2'(rng.range(0, 1));
      it.tag = 8'(rng.range(0, 255));
      it.ctx = 1'(rng.range(0, 1));
      it.exp = 5'(rng.range(0, 31));
      it.sym = 4'(rng.range(0, 13));
      it.nvar = 15'(rng.next32());
      it.final_pkt = rng.chance(30);
      for (int r = 0; r < n; r++) begin
        it.abort = (r == abort_at);
        it.last = (r == n - 1) && !it.abort;
        it.sc = 11'(rng.range(0, 1271));
        it.y0 = 24'(rng.next32());
        it.y1 = 24'(rng.next32());
        it.h0 = 24'(rng.next32());
        it.h1 = 24'(rng.next32());
        src_item[s] = it;
        src_valid[s] = 1'b1;
        do @(negedge clk); while (!src_took[s] && !cs_stop);
        if (!src_took[s] || gen != cs_gen) begin
          src_valid[s] = 1'b0;
          return;
        end
        cs_expect[s].push_back(beat_of(it, 1'b0));
        if (!it.abort) cs_expect[s].push_back(beat_of(it, 1'b1));
        src_valid[s] = 1'b0;
        if (rng.chance(30)) repeat (rng.range(1, 4)) @(negedge clk);
        if (it.abort) break;
      end
    end
  endtask


  // Soft reset of the control stage in mid-traffic
  task automatic cs_soft_reset();
    @(negedge clk);
    cs_stop = 1'b1;
    cs_flush = 1'b1;
    flush_pres = m_ctrl_tvalid;
    flush_data = m_ctrl_tdata;
    flush_user = m_ctrl_tuser;
    flush_last = m_ctrl_tlast;
    flush_closes = 0;
    cs_expect[0].delete();
    cs_expect[1].delete();
    cs_cur_src = -1;
    srst = 1'b1;
    if (debug) $display("%0d: control soft reset, beat presented %0d, open %0d", cycle, flush_pres, cs_open);
    repeat (8) @(negedge clk);
    while (!cs_out_idle) @(negedge clk);
    srst = 1'b0;
    if (flush_pres) fail("beat presented at the soft reset was not completed");
    if (cs_open) fail("packet left open by the soft reset");
    cs_flush = 1'b0;
    cs_stop = 1'b0;
    cs_gen++;
    checks++;

    // An item presented in the first cycle after the reset is taken
    if (cs_tb_mode) begin
      cs_item_t it;
      it = '0;
      it.kind = 2'd2;
      it.tag = 8'(rng.range(0, 255));
      it.last = 1'b1;
      it.sc = 11'(rng.range(0, 239));
      src_item[0] = it;
      src_valid[0] = 1'b1;
      @(negedge clk);
      src_valid[0] = 1'b0;
      if (!src_took[0]) fail("item in the first cycle after the reset was refused");
      else begin
        cs_expect[0].push_back(beat_of(it, 1'b0));
        cs_expect[0].push_back(beat_of(it, 1'b1));
      end
    end
  endtask

  task automatic cs_drain_wait();
    int waited = 0;
    while (cs_expect[0].size() > 0 || cs_expect[1].size() > 0 || m_ctrl_tvalid) begin
      @(negedge clk);
      if (++waited > 20000) begin
        fail("control stream did not drain");
        return;
      end
    end
  endtask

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

  // What add_ssb puts on the SSS REs; every test but sss_reject keeps the
  // cell's own SSS
  typedef enum int {
    SSS_OWN,
    SSS_QPSK,
    SSS_OTHER,
    SSS_EMPTY
  } sss_fill_t;
  sss_fill_t sss_fill;
  int sss_other_nid1;
  int sss_other_nid2;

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
      case (sss_fill)
        SSS_QPSK:
        for (int n = 0; n < 127; n++) rfl_qpsk(rng.chance(50), rng.chance(50), xr[56+n], xi[56+n]);
        SSS_OTHER: begin
          rfl_sss(sss_other_nid1, sss_other_nid2, d);
          for (int n = 0; n < 127; n++) xr[56+n] = real'(d[n]);
        end
        SSS_EMPTY: ;
        default: begin
          rfl_sss(cl.nid / 3, cl.nid % 3, d);
          for (int n = 0; n < 127; n++) xr[56+n] = real'(d[n]);
        end
      endcase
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
          real ang = TWO_PI * (cl.cfo_hz / ssb_rate_hz() * t + phase0 - carrier_turns(cl, s));
          real vr = amp_scale * tr[src] / real'(NFFT);
          real vi = amp_scale * ti[src] / real'(NFFT);
          if (rel < 0 || rel >= sig_re[a].size()) continue;
          sig_re[a][rel] += vr * $cos(ang) - vi * $sin(ang);
          sig_im[a][rel] += vr * $sin(ang) + vi * $cos(ang);
        end
      end
    end
  endtask

  // Carrier phase restarted at the useful part of SSB symbol s: the block
  // takes back CARRIER_PHASE times the sample time of that part
  function automatic real carrier_turns(input cell_t cl, input int s);
    bit [31:0] theta = carrier_phase * entry_time(cl.pss_abs + longint'(s * SYM_LEN));
    return real'(theta) / 4294967296.0;
  endfunction

  function automatic real ssb_rate_hz();
    return ctl_ssb_mu ? 7.68e6 : 3.84e6;
  endfunction

  // Random fading channel: up to four taps over max_delay SSB samples
  function automatic cell_t random_channel(input cell_t cl_in, input real max_delay);
    cell_t cl = cl_in;
    real total = 0.0;
    real profile = 0.0;
    cl.ntaps = (max_delay <= 0.0) ? 1 : (force_taps > 0) ? force_taps : rng.range(1, 4);
    for (int l = 0; l < cl.ntaps; l++) begin
      real pw = (l == 0) ? 1.0 : $exp(-2.0 * rng.uniform());
      cl.tap_delay[l] = (l == 0) ? 0.0 : max_delay * rng.uniform();
      // The top-level channel's profile: power falling with delay over
      // max_delay / 2 + 1 samples
      if (decay_profile) pw = $exp(-cl.tap_delay[l] * cap_rate / (max_delay * cap_rate / 2.0 + 1.0));
      profile += pw;
      for (int a = 0; a < 2; a++) begin
        cl.tap_re[a][l] = $sqrt(pw / 2.0) * rng.gauss();
        cl.tap_im[a][l] = $sqrt(pw / 2.0) * rng.gauss();
      end
    end
    // Unit mean gain per antenna over the profile, faded per realization
    for (int l = 0; l < cl.ntaps; l++) total += (l == 0) ? 1.0 : 0.5;
    if (decay_profile) total = profile;
    for (int l = 0; l < cl.ntaps; l++) begin
      for (int a = 0; a < 2; a++) begin
        cl.tap_re[a][l] /= $sqrt(total);
        cl.tap_im[a][l] /= $sqrt(total);
      end
    end
    return cl;
  endfunction

  // Mean |H|^2 over the SSS REs of both antennas, in SSB transform units
  function automatic real true_rsrp_reg(input cell_t cl);
    real sum = 0.0;
    real hr, hi;
    for (int a = 0; a < 2; a++) begin
      for (int k = 56; k <= 182; k++) begin
        chan(cl, a, k, hr, hi);
        sum += (hr * hr + hi * hi) * amp_scale * amp_scale * CAP_GAIN * CAP_GAIN;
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

  // Occupied entries of the peak list, cleared with every new search
  logic [3:0] list_valid;
  always @(posedge pss_search_busy) list_valid = 4'b0000;

  // Offer a peak at an entry. As in the peak list, the entries from there on
  // move down one place and the last one falls out.
  task automatic offer(input int entry, input longint pos_abs, input int nid2, input int rot,
                       input int metric);
    logic [3:0] moved = 4'b0000;
    while (cap_count <= pos_abs + 256 + 24) @(negedge clk);
    for (int e = entry + 1; e < 4; e++) moved[e] = list_valid[e-1];
    pss_cand_valid = 1'b1;
    pss_cand_entry = entry[1:0];
    pss_cand_pos = 10'(pos_abs % CAP_N);
    pss_cand_time = entry_time(pos_abs);
    pss_cand_nid2 = nid2[1:0];
    pss_cand_rot = rot[15:0];
    pss_cand_metric = metric[15:0];
    pss_peak_new = (4'b0001 << entry) | moved;
    list_valid = list_valid | pss_peak_new;
    @(negedge clk);
    pss_cand_valid = 1'b0;
    pss_peak_new = 4'b0000;
  endtask

  task automatic wait_idle(input int limit);
    int waited = 0;
    while (u_dut.u_cand.cand_active) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail("the candidate never finished");
        return;
      end
    end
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
  real rot_err_low;
  real rot_err_high;
  int time_ok;
  real rsrp_err_max;
  real sinr_err_sum;
  int sinr_count;

  // Compare one peak entry with the truth of its cell
  task automatic check_entry(input int trial, input int entry, input cell_t cl, input real sigma,
                             input real snr_db, input bit strict);
    bit [31:0] hf_expect;
    int hf_err;
    int got_nid, got_idx, got_half;
    bit got_det;
    real rsrp_true, rsrp_got, sinr_true, sinr_got;
    real ffo_err, ffo_bound;
    string why;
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
    sinr_true = rsrp_true / (256.0 * sigma * sigma * CAP_GAIN * CAP_GAIN);
    sinr_got = real'(ssb_res_sinr[entry*16+:16]) / 64.0;
    // FFO in NCO_FREQ units against the specification's bound, 4 sigma_f
    // plus one LSB over the 548 SSB samples from symbol 1 to symbol 3
    ffo_err = real'($signed(ssb_res_ffo[entry*32+:32])) * 30.72e6 / 4294967296.0 - cl.cfo_hz;
    ffo_bound = 4.0 / (TWO_PI * (548.0 * real'(cap_rate) / 30.72e6) * $sqrt(64.0 * sinr_true)) +
        30.72e6 / 4294967296.0;

    det_total++;
    why = "";
    if (!got_det) why = "not detected";
    else if (got_nid != cl.nid) why = $sformatf("N_ID %0d", got_nid);
    else if (got_idx != (ctl_ssb_l8 ? cl.ibar : cl.ibar % 4)) why = $sformatf("index %0d", got_idx);
    else if (!ctl_ssb_l8 && got_half != cl.ibar / 4) why = "half frame";
    else if (hf_err > 2 || hf_err < -2) why = $sformatf("timing error %0d samples", hf_err);
    else if (ffo_check && fabs(ffo_err) > ffo_bound)
      why = $sformatf("FFO error %.0f Hz beyond %.0f Hz", ffo_err, ffo_bound);
    if (why == "") begin
      det_ok++;
      time_ok++;
      rsrp_err_max = (fabs(10.0 * $log10((rsrp_got + 1.0) / rsrp_true)) > rsrp_err_max) ?
          fabs(10.0 * $log10((rsrp_got + 1.0) / rsrp_true)) : rsrp_err_max;
      sinr_err_sum += 10.0 * $log10((sinr_got + 0.02) / sinr_true);
      sinr_count++;
    end
    $display("trial %0d: mu %0d nid %0d ibar %0d snr %.1f cfo %.0f taps %0d spread %.2f: %s (timing %0d, ffo error %.0f Hz, rsrp %.0f/%.0f, sinr %.2f/%.2f, fft skips %0d)",
             trial, ctl_ssb_mu, cl.nid, cl.ibar, snr_db, cl.cfo_hz, cl.ntaps, mean_delay(cl), (why == "") ? "ok" : why,
             hf_err, ffo_err, rsrp_got, rsrp_true, sinr_got, sinr_true, fft_skips);
    if (strict && why != "") fail($sformatf("trial %0d: %s", trial, why));
    checks++;
  endtask

  // Half-frame timing of the specification's estimator in real arithmetic,
  // from the words the FFT model sent for the windows at win_abs
  int model_checks;
  int model_misses;
  real model_diff_max;

  // Known value of an SSB RE of the cell, zero where it carries data
  function automatic void pilot(input cell_t cl, input int sym, input int k, output real re,
                                output real im);
    int d[];
    bit c[];
    int v = cl.nid % 4;
    int m;
    re = 0.0;
    im = 0.0;
    if (sym == 0 || sym == 2) begin
      if (k >= 56 && k <= 182) begin
        if (sym == 0) rfl_pss(cl.nid % 3, d);
        else rfl_sss(cl.nid / 3, cl.nid % 3, d);
        re = real'(d[k-56]);
        return;
      end
      if (sym == 0) return;
    end
    if (k % 4 != v) return;
    rfl_gold(rfl_pbch_dmrs_cinit(cl.nid, cl.ibar), 0, 288, c);
    m = (sym == 1) ? k / 4 : (sym == 3) ? 84 + k / 4 : 60 + ((k < 48) ? k / 4 : k / 4 - 36);
    rfl_qpsk(c[2*m], c[2*m+1], re, im);
  endfunction

  // LS estimate of the window's RE k, the search advance's ramp removed
  function automatic void model_ls(input cell_t cl, input longint a0, input int sym, input int a,
                                   input int k, output real re, output real im);
    real pr, pi, yr, yi, ang;
    real unit = 2.0 ** sent[a0].e[a];
    pilot(cl, sym, k, pr, pi);
    ang = TWO_PI * real'((k - 120) * SEARCH_ADVANCE) / real'(NFFT);
    yr = unit * (real'(sent[a0].re[a][k]) * $cos(ang) - real'(sent[a0].im[a][k]) * $sin(ang));
    yi = unit * (real'(sent[a0].re[a][k]) * $sin(ang) + real'(sent[a0].im[a][k]) * $cos(ang));
    re = yr * pr + yi * pi;
    im = yi * pr - yr * pi;
  endfunction

  // Sum of h(n - lag) conj(h(n)) over one reference
  function automatic void lag_sum(input real hr[], input real hi[], input int lag, inout real sr,
                                  inout real si);
    for (int n = lag; n < hr.size(); n++) begin
      sr += hr[n-lag] * hr[n] + hi[n-lag] * hi[n];
      si += hi[n-lag] * hr[n] - hr[n-lag] * hi[n];
    end
  endfunction

  task automatic check_timing_model(input int trial, input int entry, input cell_t cl,
                                    input longint win_abs, input bit strict);
    real cr = 0.0, ci = 0.0, fr = 0.0, fi = 0.0, qr = 0.0, qi = 0.0;
    real fine_turns, coarse_samples, period, tau, diff;
    int fine = ctl_ssb_mu ? 16 : 32;
    bit [31:0] hf_model;
    for (int j = 0; j < 4; j++)
      if (!sent.exists(win_abs + longint'(j * SYM_LEN))) begin
        $display("trial %0d: symbol %0d not sent, timing not compared with the model", trial, j);
        return;
      end

    // PSS and SSS references smoothed over 15 subcarriers, coarse and fine lags
    for (int j = 0; j < 4; j += 2)
      for (int a = 0; a < 2; a++) begin
        real lr[], li[], hr[], hi[];
        lr = new[127];
        li = new[127];
        for (int n = 0; n < 127; n++)
          model_ls(cl, win_abs + longint'(j * SYM_LEN), j, a, 56 + n, lr[n], li[n]);
        hr = new[127](lr);
        hi = new[127](li);
        for (int n = SMOOTH_HALF; n < 127 - SMOOTH_HALF; n++) begin
          hr[n] = 0.0;
          hi[n] = 0.0;
          for (int t = -SMOOTH_HALF; t <= SMOOTH_HALF; t++) begin
            hr[n] += lr[n+t] / 16.0;
            hi[n] += li[n+t] / 16.0;
          end
        end
        lag_sum(hr, hi, 8, cr, ci);
        lag_sum(hr, hi, fine, fr, fi);
      end

    // PBCH DMRS of symbols 1 and 3 in groups of seven, at the fine lag
    if (!ctl_ssb_mu)
      for (int j = 1; j < 4; j += 2)
        for (int a = 0; a < 2; a++) begin
          real ur[], ui[];
          ur = new[54];
          ui = new[54];
          for (int m = 0; m < 54; m++) begin
            ur[m] = 0.0;
            ui[m] = 0.0;
            for (int t = 0; t < 7; t++) begin
              real re, im;
              model_ls(cl, win_abs + longint'(j * SYM_LEN), j, a, 4 * (m + t) + cl.nid % 4, re, im);
              ur[m] += re;
              ui[m] += im;
            end
          end
          lag_sum(ur, ui, 8, qr, qi);
        end

    // Fine angle with three quarters of the arc to the DMRS angle, its
    // period from the coarse one, the advance added back
    fine_turns = $atan2(fi, fr) / TWO_PI;
    if (!ctl_ssb_mu) begin
      real arc = $atan2(qi, qr) / TWO_PI - fine_turns;
      arc -= $floor(arc + 0.5);
      fine_turns += 0.75 * arc;
      fine_turns -= $floor(fine_turns + 0.5);
    end
    period = real'(NFFT) / real'(fine);
    coarse_samples = $atan2(ci, cr) / TWO_PI * real'(NFFT) / 8.0;
    tau = period * fine_turns;
    tau += period * $floor((coarse_samples - tau) / period + 0.5) + real'(SEARCH_ADVANCE);
    hf_model = entry_time(win_abs) + 32'(int'($floor(tau * real'(cap_rate) + 0.5))) -
        32'(pss_offset(cl.ibar));
    diff = real'(int'($signed(ssb_res_hf_time[entry*32+:32] - hf_model)));
    model_checks++;
    if (fabs(diff) > model_diff_max) model_diff_max = fabs(diff);
    $display("trial %0d: HF_TIME %0d, model estimator %0d (%.2f SSB samples after the window)",
             trial, ssb_res_hf_time[entry*32+:32], hf_model, tau);
    if (fabs(diff) > MODEL_TOL) begin
      model_misses++;
      if (strict) fail($sformatf("trial %0d: HF_TIME %0d samples from the model estimator", trial,
                                 int'(diff)));
    end
  endtask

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

    cl.nid = rng.range(0, 1007);
    cl.ibar = rng.range(0, 7);
    cl.snr_db = snr_db;
    cl.cfo_hz = cfo_hz;
    cl.gain = 1.0;
    cl.frac = rng.uniform();
    cl = random_channel(cl, max_delay);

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
    // its estimation error, or off by a drawn magnitude
    err_pos = rng.range(-2, 2);
    if (rot_err_high > 0.0) begin
      rot_err = (rng.chance(50) ? 1.0 : -1.0) * (rot_err_low + rng.uniform() * (rot_err_high - rot_err_low));
      $display("trial %0d: rotation %.0f Hz off the offset", trial, rot_err);
    end else begin
      rot_err = rng.gauss() * 300.0;
    end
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

    check_entry(trial, entry, cl, sigma, snr_db, strict);
    if (ssb_res_detected[entry] && ssb_res_nid[entry*10+:10] == 10'(cl.nid) &&
        ssb_res_index[entry*3+:3] == 3'(ctl_ssb_l8 ? cl.ibar : cl.ibar % 4))
      check_timing_model(trial, entry, cl, cl.pss_abs + err_pos - SEARCH_ADVANCE, strict);
  endtask


  // Two cells: the first candidate is offered, then the second while the
  // first is being detected. With replace set the second has the larger
  // metric, goes to entry 0 and must replace the first, which moves to
  // entry 1 without a result. Otherwise the second goes to entry 1 and is
  // refused.
  task automatic two_cell_trial(input int trial, input bit replace);
    cell_t cl[2];
    real sig_re[2][];
    real sig_im[2][];
    longint first;
    int len = 2200;
    real sigma;
    int entry[2];
    int metric[2];
    real snr[2];
    int keep;

    snr[0] = replace ? 3.0 : 15.0;
    snr[1] = replace ? 15.0 : 3.0;
    sigma = amp_scale / $sqrt(real'(NFFT)) / $sqrt(10.0 ** (3.0 / 10.0));
    first = cap_count + 50;
    for (int c = 0; c < 2; c++) begin
      cl[c].nid = rng.range(0, 1007);
      cl[c].ibar = rng.range(0, 7);
      cl[c].cfo_hz = real'(rng.range(-5000, 5000));
      cl[c].gain = $sqrt(10.0 ** ((snr[c] - 3.0) / 10.0));
      cl[c].frac = 0.0;
      cl[c] = random_channel(cl[c], 0.0);
      cl[c].pss_abs = first + 100 + c * rng.range(150, 400);
    end
    if (cl[1].nid % 3 == cl[0].nid % 3) cl[1].nid = (cl[1].nid + 1) % 1008;
    entry[0] = replace ? 1 : 0;
    entry[1] = replace ? 0 : 1;
    metric[0] = replace ? 2000 : 40000;
    metric[1] = replace ? 30000 : 1000;
    for (int a = 0; a < 2; a++) begin
      sig_re[a] = new[len];
      sig_im[a] = new[len];
      for (int i = 0; i < len; i++) begin
        sig_re[a][i] = sigma * rng.gauss() / $sqrt(2.0);
        sig_im[a][i] = sigma * rng.gauss() / $sqrt(2.0);
      end
    end
    add_ssb(cl[0], first, sig_re, sig_im);
    add_ssb(cl[1], first, sig_re, sig_im);
    load_source(first, len, sig_re, sig_im);
    idle_sigma = sigma / $sqrt(2.0);

    @(negedge clk);
    pss_search_busy = 1'b1;
    offer(0, cl[0].pss_abs, cl[0].nid % 3, int'($floor(cl[0].cfo_hz / ssb_rate_hz() * 65536.0 + 0.5)),
          metric[0]);
    offer(entry[1], cl[1].pss_abs, cl[1].nid % 3,
          int'($floor(cl[1].cfo_hz / ssb_rate_hz() * 65536.0 + 0.5)), metric[1]);
    while (cap_count < first + len) @(negedge clk);
    pss_search_end = 1'b1;
    pss_search_busy = 1'b0;
    @(negedge clk);
    pss_search_end = 1'b0;
    wait_done(600000);

    keep = replace ? 1 : 0;
    if (ssb_res_detected[entry[1-keep]])
      fail($sformatf("trial %0d: the %s candidate has a result", trial,
                     replace ? "replaced" : "refused"));
    check_entry(trial, entry[keep], cl[keep], sigma, snr[keep], 1'b1);
  endtask

  // Another cell's SSB symbol 3 over the candidate's PSS. Cell A is +ADB dB
  // (4.3 by default) above cell B and starts 855.625 SSB samples (6,845 samples at 30.72
  // Msps) ahead of it, so A's last symbol covers B's PSS window while B's
  // SSS is clear of A. Both cells have index 0, one offset and a flat
  // channel of random phase per antenna. B is offered with its window 3 SSB
  // samples ahead of its useful part and must meet the specification's
  // SS-SINR and SS-RSRP bounds with noise as the only interference.
  // +ROT_OFF offers B with its rotation that many Hz off the offset, above
  // on even trials and below on odd ones, as A's symbol over B's PSS leaves
  // the PSS estimate.
  real overlap_db;
  real overlap_rot_off;

  task automatic overlap_trial(input int trial, input bit with_a);
    cell_t cl[2];
    real sig_re[2][];
    real sig_im[2][];
    longint first;
    int len = 2400;
    real snr_db = 20.0;
    real sigma;
    real cfo_hz = real'(rng.range(-5000, 5000));
    real noise_reg;
    real rsrp_got;
    real sinr_got;
    real rot_off = (trial % 2) ? -overlap_rot_off : overlap_rot_off;
    int entry = 0;

    sigma = amp_scale / $sqrt(real'(NFFT)) / $sqrt(10.0 ** (snr_db / 10.0));
    first = cap_count + 50;
    for (int c = 0; c < 2; c++) begin
      real phase;
      cl[c].nid = (c == 0) ? 400 : 710;
      cl[c].ibar = 0;
      cl[c].snr_db = snr_db;
      cl[c].cfo_hz = cfo_hz;
      cl[c].gain = (c == 0) ? $pow(10.0, overlap_db / 20.0) : 1.0;
      cl[c].ntaps = 1;
      cl[c].tap_delay[0] = 0.0;
      for (int a = 0; a < 2; a++) begin
        phase = TWO_PI * rng.uniform();
        cl[c].tap_re[a][0] = $cos(phase);
        cl[c].tap_im[a][0] = $sin(phase);
      end
    end
    cl[0].pss_abs = first + 60;
    cl[0].frac = 0.0;
    cl[1].pss_abs = cl[0].pss_abs + 855;
    cl[1].frac = 0.625;
    for (int a = 0; a < 2; a++) begin
      sig_re[a] = new[len];
      sig_im[a] = new[len];
      for (int i = 0; i < len; i++) begin
        sig_re[a][i] = sigma * rng.gauss() / $sqrt(2.0);
        sig_im[a][i] = sigma * rng.gauss() / $sqrt(2.0);
      end
    end
    if (with_a) add_ssb(cl[0], first, sig_re, sig_im);
    add_ssb(cl[1], first, sig_re, sig_im);
    load_source(first, len, sig_re, sig_im);
    idle_sigma = sigma / $sqrt(2.0);
    $display("trial %0d: cell A %s, cell B N_ID %0d at %.1f dB, offset %.0f Hz, rotation %.0f Hz off",
             trial, with_a ? $sformatf("%.1f dB above B over B's PSS", overlap_db) : "silent",
             cl[1].nid, snr_db, cfo_hz, rot_off);

    @(negedge clk);
    pss_search_busy = 1'b1;
    offer(entry, cl[1].pss_abs + 1, cl[1].nid % 3,
          int'($floor((cfo_hz + rot_off) / ssb_rate_hz() * 65536.0 + 0.5)), 30000);
    while (cap_count < first + len) @(negedge clk);
    pss_search_end = 1'b1;
    pss_search_busy = 1'b0;
    @(negedge clk);
    pss_search_end = 1'b0;
    wait_done(600000);

    check_entry(trial, entry, cl[1], sigma, snr_db, 1'b1);
    if (ssb_res_detected[entry] && ssb_res_nid[entry*10+:10] == 10'(cl[1].nid)) begin
      noise_reg = 256.0 * sigma * sigma * CAP_GAIN * CAP_GAIN;
      rsrp_got = real'(ssb_res_rsrp[entry*32+:32]);
      sinr_got = real'(ssb_res_sinr[entry*16+:16]) / 64.0;
      check_meas_bound(trial, 1, true_rsrp_reg(cl[1]), noise_reg, rsrp_got, sinr_got);
    end
  endtask

  // Results move with their peaks. Five cells are detected one after the
  // other at ranks that move the earlier results down, then a peak whose
  // PSS is no longer captured is ranked first. The cell under detection
  // then moves from entry 2 to 3 and keeps its detection (keep set), or
  // falls out of entry 3 and is abandoned, which leaves detection free for
  // the new peak, whose symbols are lost.
  task automatic move_trial(input int trial, input bit keep);
    cell_t cl[5];
    real sig_re[2][];
    real sig_im[2][];
    longint first;
    int spacing = 1400;
    int len;
    real sigma;
    int rank[5];
    int metric[5];
    int expect_cell[4];

    // Offer order, rank at the offer and the list afterwards
    metric = '{20000, 30000, 25000, 5000, keep ? 22000 : 4000};
    rank = '{0, 0, 1, 3, keep ? 2 : 3};
    expect_cell = keep ? '{-1, 1, 2, 4} : '{-1, 1, 2, 0};

    sigma = amp_scale / $sqrt(real'(NFFT)) / $sqrt(10.0);
    first = cap_count + 50;
    len = 5 * spacing + 1300;
    for (int c = 0; c < 5; c++) begin
      cl[c].nid = rng.range(0, 1007);
      cl[c].ibar = rng.range(0, 7);
      cl[c].cfo_hz = real'(rng.range(-5000, 5000));
      cl[c].gain = 1.0;
      cl[c].frac = 0.0;
      cl[c] = random_channel(cl[c], 0.0);
      cl[c].pss_abs = first + 100 + c * spacing;
    end
    for (int a = 0; a < 2; a++) begin
      sig_re[a] = new[len];
      sig_im[a] = new[len];
      for (int i = 0; i < len; i++) begin
        sig_re[a][i] = sigma * rng.gauss() / $sqrt(2.0);
        sig_im[a][i] = sigma * rng.gauss() / $sqrt(2.0);
      end
    end
    for (int c = 0; c < 5; c++) add_ssb(cl[c], first, sig_re, sig_im);
    load_source(first, len, sig_re, sig_im);
    idle_sigma = sigma / $sqrt(2.0);

    @(negedge clk);
    pss_search_busy = 1'b1;
    for (int c = 0; c < 5; c++) begin
      offer(rank[c], cl[c].pss_abs, cl[c].nid % 3,
            int'($floor(cl[c].cfo_hz / ssb_rate_hz() * 65536.0 + 0.5)), metric[c]);
      if (c < 4) wait_idle(600000);
    end

    // Rank an overwritten peak first while the last cell is detected
    repeat (2000) @(negedge clk);
    if (!u_dut.u_cand.cand_active) fail($sformatf("trial %0d: the last cell finished too early", trial));
    offer(0, cap_count - 767, 0, 0, 60000);
    repeat (4) @(negedge clk);
    if (u_dut.u_cand.cur_entry != (keep ? 2'd3 : 2'd0))
      fail($sformatf("trial %0d: detection works on entry %0d", trial, u_dut.u_cand.cur_entry));
    while (cap_count < first + len) @(negedge clk);
    pss_search_end = 1'b1;
    pss_search_busy = 1'b0;
    @(negedge clk);
    pss_search_end = 1'b0;
    wait_done(600000);

    if (ssb_res_detected[0]) fail($sformatf("trial %0d: the overwritten peak has a result", trial));
    for (int e = 1; e < 4; e++) check_entry(trial, e, cl[expect_cell[e]], sigma, 10.0, 1'b1);
  endtask

  // Soft or hardware reset at a random point of a detection; the next
  // search must run normally
  task automatic reset_trial(input int trial, input bit hard);
    cell_t cl;
    real sig_re[2][];
    real sig_im[2][];
    longint first;
    int len = 1700;
    real sigma;
    int wait_cycles;
    bit done_seen;

    cl.nid = rng.range(0, 1007);
    cl.ibar = rng.range(0, 7);
    cl.cfo_hz = 0.0;
    cl.gain = 1.0;
    cl.frac = 0.0;
    cl = random_channel(cl, 0.0);
    sigma = amp_scale / $sqrt(real'(NFFT)) / $sqrt(10.0);
    first = cap_count + 50;
    cl.pss_abs = first + 150;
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

    @(negedge clk);
    pss_search_busy = 1'b1;
    offer(0, cl.pss_abs, cl.nid % 3, 0, 20000);
    wait_cycles = rng.range(10, 30000);
    done_seen = 1'b0;
    repeat (wait_cycles) begin
      @(negedge clk);
      if (ssb_search_done) done_seen = 1'b1;
    end
    if (debug) $display("%0d: reset in state %0d", cycle, u_dut.u_seq.seq_state);
    if (hard) begin
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
    end else begin
      srst = 1'b1;
      repeat (rng.range(1, 12)) begin
        @(negedge clk);
        if (ssb_search_done) fail("search done during a soft reset");
      end
      srst = 1'b0;
    end
    pss_search_busy = 1'b0;
    if (ssb_res_detected != 4'd0) fail("results survive the reset");
    if (ssb_fft_req_valid || ssb_seq_req_valid) fail("request pending after the reset");
    // Let the testbench's own FFT and sequence traffic of the old search end
    repeat (4000) begin
      @(negedge clk);
      if (ssb_search_done) fail("search done after the reset");
    end
    checks++;
  endtask

  // ---------------------------------------------------------------------
  // SSS test: peaks without a valid SSS offered among real cells, each
  // judged by the normalized SSS correlation of the words the FFT model sent
  typedef enum int {
    CAND_NEAR,
    CAND_CELL,
    CAND_WEAK,
    CAND_NOISE,
    CAND_QPSK,
    CAND_OTHER_NID2,
    CAND_EMPTY
  } cand_kind_t;

  localparam int REJECT_SPACING = 1200;
  localparam real REJECT_REF_SNR = 6.0;
  localparam real MAG_LOW = 0.97;
  localparam real MAG_HIGH = 1.03;

  int judged_reject;
  int judged_detect;
  int unjudged;

  function automatic string kind_name(input cand_kind_t kind);
    case (kind)
      CAND_NEAR: return "cell near the threshold";
      CAND_CELL: return "cell";
      CAND_WEAK: return "weak cell";
      CAND_NOISE: return "noise";
      CAND_QPSK: return "QPSK on the SSS";
      CAND_OTHER_NID2: return "SSS of another N_ID2";
      default: return "PSS with empty SSS";
    endcase
  endfunction

  function automatic bit is_cell(input cand_kind_t kind);
    return kind == CAND_NEAR || kind == CAND_CELL || kind == CAND_WEAK;
  endfunction

  // (13/16) |sum z_k d(k)| / sum |z_k| over the 336 N_ID1, with z_k from the
  // words sent for the PSS window at a0 and the SSS window 548 samples later.
  // With smooth set, the PSS reference is first smoothed over 15 subcarriers
  // after the window ramp is removed, as the unit document describes; that
  // value is printed, never judged.
  function automatic real sss_correlation(input longint a0, input int nid2, input bit smooth,
                                          output int best_nid1);
    longint a2 = a0 + longint'(2 * SYM_LEN);
    int dp[];
    int ds[];
    real pr[2][127];
    real pi[2][127];
    real yr[2][127];
    real yi[2][127];
    real zr[127];
    real zi[127];
    real norm = 0.0;
    real best = 0.0;

    // Scale the words and remove the PSS
    rfl_pss(nid2, dp);
    for (int a = 0; a < 2; a++) begin
      real u0 = 2.0 ** sent[a0].e[a];
      real u2 = 2.0 ** sent[a2].e[a];
      for (int n = 0; n < 127; n++) begin
        real ang = smooth ? TWO_PI * real'((n - 64) * SEARCH_ADVANCE) / real'(NFFT) : 0.0;
        real r0 = u0 * real'(dp[n] * sent[a0].re[a][56+n]);
        real i0 = u0 * real'(dp[n] * sent[a0].im[a][56+n]);
        real r2 = u2 * real'(sent[a2].re[a][56+n]);
        real i2 = u2 * real'(sent[a2].im[a][56+n]);
        pr[a][n] = r0 * $cos(ang) - i0 * $sin(ang);
        pi[a][n] = r0 * $sin(ang) + i0 * $cos(ang);
        yr[a][n] = r2 * $cos(ang) - i2 * $sin(ang);
        yi[a][n] = r2 * $sin(ang) + i2 * $cos(ang);
      end
    end

    // Smooth the reference, edges kept
    if (smooth)
      for (int a = 0; a < 2; a++) begin
        real sr[127];
        real si[127];
        sr = pr[a];
        si = pi[a];
        for (int n = SMOOTH_HALF; n < 127 - SMOOTH_HALF; n++) begin
          sr[n] = 0.0;
          si[n] = 0.0;
          for (int t = -SMOOTH_HALF; t <= SMOOTH_HALF; t++) begin
            sr[n] += pr[a][n+t] / 16.0;
            si[n] += pi[a][n+t] / 16.0;
          end
        end
        pr[a] = sr;
        pi[a] = si;
      end

    // Form z_k on both antennas
    for (int n = 0; n < 127; n++) begin
      zr[n] = 0.0;
      zi[n] = 0.0;
      for (int a = 0; a < 2; a++) begin
        zr[n] += yr[a][n] * pr[a][n] + yi[a][n] * pi[a][n];
        zi[n] += yi[a][n] * pr[a][n] - yr[a][n] * pi[a][n];
      end
      norm += $sqrt(zr[n] * zr[n] + zi[n] * zi[n]);
    end

    // Take the best hypothesis
    best_nid1 = 0;
    for (int nid1 = 0; nid1 < 336; nid1++) begin
      real cr = 0.0;
      real ci = 0.0;
      rfl_sss(nid1, nid2, ds);
      for (int n = 0; n < 127; n++) begin
        cr += real'(ds[n]) * zr[n];
        ci += real'(ds[n]) * zi[n];
      end
      if ($sqrt(cr * cr + ci * ci) > best) begin
        best = $sqrt(cr * cr + ci * ci);
        best_nid1 = nid1;
      end
    end
    return (norm > 0.0) ? 13.0 / 16.0 * best / norm : 0.0;
  endfunction

  // Expected DETECTED: 1 or 0 when the correlation clears DET_THRESH by the
  // margin, -1 inside it. Both magnitudes may be 3 % off, which moves the
  // ratio by up to 1.03 / 0.97, and the divider's floor by one LSB.
  function automatic int sss_expect(input real correlation, input real thresh);
    if (correlation * MAG_LOW / MAG_HIGH > thresh + 1.0 / 65536.0) return 1;
    if (correlation * MAG_HIGH / MAG_LOW < thresh - 1.0 / 65536.0) return 0;
    return -1;
  endfunction

  // One search window with four candidates, offered at entries 0 to 3 in
  // turn, each once detection is idle again
  task automatic reject_window(input int trial, input cand_kind_t kind[4]);
    cell_t cl[4];
    longint pos[4];
    int rot[4];
    real snr[4];
    real sig_re[2][];
    real sig_im[2][];
    longint first;
    int len = 4 * REJECT_SPACING + 400;
    real sigma;
    real thresh = real'(ctl_search_det) / 65536.0;
    logic [3:0] det_last;
    logic [39:0] nid_last;

    // Build the noise of the window and the SSBs of the candidates
    sigma = amp_scale / $sqrt(real'(NFFT)) / $sqrt(10.0 ** (REJECT_REF_SNR / 10.0));
    first = cap_count + 50;
    for (int a = 0; a < 2; a++) begin
      sig_re[a] = new[len];
      sig_im[a] = new[len];
      for (int i = 0; i < len; i++) begin
        sig_re[a][i] = sigma * rng.gauss() / $sqrt(2.0);
        sig_im[a][i] = sigma * rng.gauss() / $sqrt(2.0);
      end
    end
    for (int c = 0; c < 4; c++) begin
      case (kind[c])
        CAND_NEAR: snr[c] = -1.5 + 1.5 * rng.uniform();
        CAND_CELL: snr[c] = 4.0 + 6.0 * rng.uniform();
        CAND_WEAK: snr[c] = -7.0 + 3.0 * rng.uniform();
        default: snr[c] = 15.0 * rng.uniform();
      endcase
      cl[c].nid = rng.range(0, 1007);
      cl[c].ibar = rng.range(0, 7);
      cl[c].snr_db = snr[c];
      cl[c].cfo_hz = real'(rng.range(-20000, 20000));
      cl[c].gain = $pow(10.0, (snr[c] - REJECT_REF_SNR) / 20.0);
      cl[c].frac = rng.uniform();
      cl[c].ntaps = 1;
      cl[c].tap_delay[0] = 0.0;
      for (int a = 0; a < 2; a++) begin
        real phase = TWO_PI * rng.uniform();
        cl[c].tap_re[a][0] = $cos(phase);
        cl[c].tap_im[a][0] = $sin(phase);
      end
      cl[c].pss_abs = first + 100 + longint'(c * REJECT_SPACING);
      pos[c] = cl[c].pss_abs + longint'(rng.range(-2, 2));
      rot[c] = int'($floor((cl[c].cfo_hz + rng.gauss() * 300.0) / ssb_rate_hz() * 65536.0 + 0.5));
      sss_other_nid1 = rng.range(0, 335);
      sss_other_nid2 = (cl[c].nid % 3 + rng.range(1, 2)) % 3;
      sss_fill = (kind[c] == CAND_QPSK) ? SSS_QPSK : (kind[c] == CAND_OTHER_NID2) ? SSS_OTHER :
          (kind[c] == CAND_EMPTY) ? SSS_EMPTY : SSS_OWN;
      if (kind[c] != CAND_NOISE) add_ssb(cl[c], first, sig_re, sig_im);
      sss_fill = SSS_OWN;
    end
    load_source(first, len, sig_re, sig_im);
    idle_sigma = sigma / $sqrt(2.0);

    @(negedge clk);
    pss_search_busy = 1'b1;
    det_last = 4'b0000;
    nid_last = '0;
    for (int c = 0; c < 4; c++) begin
      longint a0 = pos[c] - longint'(SEARCH_ADVANCE);
      int requests = fft_requests;
      int best_nid1;
      int smooth_nid1;
      int expect_det;
      real correlation;
      real smoothed;
      bit got_det;
      int got_nid;
      string tag = $sformatf("trial %0d entry %0d (%s)", trial, c, kind_name(kind[c]));
      string verdict;
      string seen;

      // Offer, then wait for the candidate to end
      offer(c, pos[c], cl[c].nid % 3, rot[c], 50000 - 10000 * c);
      repeat (4) @(negedge clk);
      wait_idle(600000);
      last_progress = cycle;
      got_det = ssb_res_detected[c];
      got_nid = int'(ssb_res_nid[c*10+:10]);

      // Check that the other entries keep their results
      for (int e = 0; e < 4; e++) begin
        if (e == c) continue;
        if (ssb_res_detected[e] != det_last[e] ||
            (det_last[e] && ssb_res_nid[e*10+:10] != nid_last[e*10+:10]))
          fail($sformatf("%s: entry %0d changed from DETECTED %0d N_ID %0d to %0d %0d", tag, e,
                         det_last[e], nid_last[e*10+:10], ssb_res_detected[e],
                         ssb_res_nid[e*10+:10]));
      end
      det_last = ssb_res_detected;
      nid_last = ssb_res_nid;

      // Judge the SSS test on the words sent for the candidate's windows
      if (!sent.exists(a0) || !sent.exists(a0 + longint'(2 * SYM_LEN))) begin
        fail($sformatf("%s: the PSS or SSS window was not sent", tag));
        continue;
      end
      correlation = sss_correlation(a0, cl[c].nid % 3, 1'b0, best_nid1);
      smoothed = sss_correlation(a0, cl[c].nid % 3, 1'b1, smooth_nid1);
      expect_det = sss_expect(correlation, thresh);
      verdict = (expect_det == 1) ? "detect" : (expect_det == 0) ? "reject" : "within the margin";
      seen = got_det ? $sformatf("detected as N_ID %0d", got_nid) : "not detected";
      $display("%s: N_ID %0d at %.1f dB, SSS correlation %.3f (N_ID1 %0d, %.3f smoothed) against %.3f, %s; %s after %0d FFT requests",
               tag, cl[c].nid, snr[c], correlation, best_nid1, smoothed, thresh, verdict, seen,
               fft_requests - requests);
      case (expect_det)
        0: begin
          judged_reject++;
          if (got_det)
            fail($sformatf("%s: detected with N_ID %0d, SSS correlation %.3f against DET_THRESH %.3f",
                           tag, got_nid, correlation, thresh));
        end
        1: begin
          judged_detect++;
          if (!got_det)
            fail($sformatf("%s: not detected, SSS correlation %.3f against DET_THRESH %.3f", tag,
                           correlation, thresh));
          else if (is_cell(kind[c]) && best_nid1 == cl[c].nid / 3 && got_nid != cl[c].nid)
            fail($sformatf("%s: N_ID %0d, %0d expected", tag, got_nid, cl[c].nid));
        end
        default: unjudged++;
      endcase
      checks++;
    end

    // End the window and check that the results stay
    while (cap_count < first + len) @(negedge clk);
    pss_search_end = 1'b1;
    pss_search_busy = 1'b0;
    @(negedge clk);
    pss_search_end = 1'b0;
    wait_done(600000);
    for (int e = 0; e < 4; e++)
      if (ssb_res_detected[e] != det_last[e] ||
          (det_last[e] && ssb_res_nid[e*10+:10] != nid_last[e*10+:10]))
        fail($sformatf("trial %0d: entry %0d changed at the end of the window", trial, e));
  endtask

  // ---------------------------------------------------------------------
  // Connected mode: a running grid, the serving cell and neighbours in every
  // occasion, PBCH jobs, and the records of everything the unit reports
  localparam int NOCC_MAX = 16;

  bit grid_on;
  longint grid_first;  // absolute entry of the first slot boundary
  int slot_entries;
  int slots_per_frame;
  int grid_frame0;
  longint grid_next;
  int grid_count;

  // Jobs by slot count from the first boundary
  bit job_pbch[int];
  int job_tag[int];
  int job_ctx[int];

  always @(negedge clk) begin
    sym_slot_start = 1'b0;
    if (grid_on && cap_count > grid_first + longint'(grid_count) * slot_entries) begin
      int frame_n;
      int slot_n;
      frame_n = (grid_frame0 + grid_count / slots_per_frame) % 1024;
      slot_n = grid_count % slots_per_frame;
      sym_slot_start = 1'b1;
      sym_frame = 10'(frame_n);
      sym_slot = 5'(slot_n);
      sym_slot_time = entry_time(grid_first + longint'(grid_count) * slot_entries);
      ctl_slot_job = job_pbch.exists(grid_count);
      if (job_pbch.exists(grid_count)) begin
        ctl_slot_ctx = 1'(job_ctx[grid_count]);
        ctl_ctx_desc = '0;
        ctl_ctx_desc[job_ctx[grid_count]*RFL_D_W+RFL_D_PBCH_BIT] = job_pbch[grid_count];
        ctl_ctx_desc[job_ctx[grid_count]*RFL_D_W+RFL_D_TAG_LSB+:8] = 8'(job_tag[grid_count]);
      end
      grid_count++;
    end
  end

  // Main symbols: the windows that symbol timing sends the FFT for the job
  // slots' needed symbols, one sample per pair, on the carrier's grid
  task automatic plan_windows();
    win_start.delete();
    win_next = 0;
    win_open = 1'b0;
    foreach (main_need[slot]) begin
      longint t = (grid_first + longint'(slot) * slot_entries) * cap_rate;
      for (int l = 0; l < 14; l++) begin
        int cp = carrier30 ? ((l == 0) ? 88 : 72) : ((l % 7 == 0) ? 160 : 144);
        if ((main_need[slot] >> l) & 1) win_start.push_back(t + cp - win_advance);
        t += cp + (carrier30 ? 1024 : 2048);
      end
    end
    if (win_start.size() != 0 && cap_period % cap_rate != 0)
      $fatal(1, "TEST FAILED: main windows need a capture period of whole pairs");
    pair_period = cap_period / cap_rate;
  endtask

  // Send a window's sample as its pair arrives, and time the two transforms
  // of log2(N) (N/2 + 7) cycles each that follow its last sample
  always @(negedge clk) begin
    sym_win_valid = 1'b0;
    if (cap_run && win_next < win_start.size() && cap_tick % pair_period == pair_period - 1) begin
      int n;
      longint pair;
      longint first;
      n = carrier30 ? 1024 : 2048;
      pair = cap_count * cap_rate + cap_tick / pair_period;
      first = win_start[win_next];
      if (pair >= first && pair < first + n) begin
        sym_win_valid = 1'b1;
        sym_win_first = (pair == first);
        sym_win_last = (pair == first + n - 1);
        sym_win_mu = carrier30;
        win_open = (pair != first + n - 1);
        win_left = int'(first + n - 1 - pair);
        if (debug && (pair == first || pair == first + n - 1))
          $display("%0d: main window %0d pair %0d %s", cycle, win_next, pair,
                   (pair == first) ? "first" : "last");
        if (pair == first + n - 1) begin
          win_next++;
          win_done_cycle = cycle + 2 * (carrier30 ? 10 : 11) * (n / 2 + 7) + 16;
        end
      end else if (pair >= first + n) begin
        win_next++;
      end
    end
  end

  // Records
  typedef struct {
    int cidx;
    bit skip;
    bit [31:0] time_v;
    real rsrp;
    real sinr;
  } meas_rec_t;
  meas_rec_t meas_log[$];
  typedef struct {
    bit [31:0] time_v;
    real phase;
    real slope;
  } trk_rec_t;
  trk_rec_t trk_log[$];
  typedef struct {
    logic [15:0] first_user;
    logic [15:0] user;
    logic [63:0] data[$];
  } pkt_t;
  pkt_t pkt_log[$];
  pkt_t pkt_cur;
  int none_log[$];
  int drop_count;
  int nv_saturated;
  int aborted_pkts;
  bit skip_values;
  int final_ctx_log[$];

  function automatic real angle_of(input logic [31:0] v);
    real re = real'($signed(v[15:0]));
    real im = real'($signed(v[31:16]));
    return $atan2(im, re);
  endfunction

  // PBCH exponent of each occasion by the specification's rule, from
  // MEAS0_RSRP when the occasion starts: E = floor(p / 2) - 6, at least 3,
  // with p the highest set bit. Without a serving result E is not checked.
  int occ_exp_rule[$];
  bit spec_bounds;
  real spec_sinr_err_max;
  always @(posedge clk) begin
    if (rst_n && !srst && u_dut.pb_occ_start) begin
      logic [31:0] r;
      int top;
      int e;
      r = ssb_meas_rsrp[31:0];
      top = -1;
      for (int b = 0; b < 32; b++) if (r[b]) top = b;
      e = top / 2 - 6;
      if (e < 3) e = 3;
      if (e > 15) e = 15;
      occ_exp_rule.push_back((ssb_meas_valid[0] && top >= 0) ? e : -100);
    end
  end

  // The cell of a posted result, one cycle ahead of the result strobes
  int post_cell;
  always @(posedge clk) begin
    if (u_dut.meas_post) post_cell <= int'(u_dut.job_cell);
  end

  always @(posedge clk) begin
    if (rst_n && !srst && !cs_tb_mode) begin
      if (ssb_meas_post || ssb_skipped) begin
        meas_rec_t m;
        m.cidx = post_cell;
        m.skip = ssb_skipped;
        m.time_v = ssb_meas_time[m.cidx*32+:32];
        m.rsrp = real'(ssb_meas_rsrp[m.cidx*32+:32]);
        m.sinr = real'(ssb_meas_sinr[m.cidx*16+:16]) / 64.0;
        meas_log.push_back(m);
        last_progress <= cycle;
      end
      if (ssb_trk_valid) begin
        trk_rec_t t;
        t.time_v = ssb_trk_time;
        t.phase = angle_of(ssb_trk_phase);
        t.slope = angle_of(ssb_trk_slope);
        trk_log.push_back(t);
      end
      if (m_ctrl_tvalid && m_ctrl_tready) begin
        if (pkt_cur.data.size() == 0) pkt_cur.first_user = m_ctrl_tuser;
        pkt_cur.user = m_ctrl_tuser;
        pkt_cur.data.push_back(m_ctrl_tdata);
        if (m_ctrl_tlast) begin
          pkt_log.push_back(pkt_cur);
          pkt_cur.data.delete();
        end
        last_progress <= cycle;
      end
      if (ssb_pbch_none) none_log.push_back(int'(ssb_pbch_none_ctx));
      if (ssb_pbch_drop) drop_count++;
      if (cs_final_done) begin
        final_ctx_log.push_back(int'(cs_final_ctx));
        if (cs_final_kind != 2'd2) fail("final report of another kind");
      end
    end
  end

  // One connected-mode run: nocc occasions of the serving cell (every half
  // frame), nnbr neighbours, PBCH jobs in the PSS slots of pbch_mask
  cell_t occ_cell[NOCC_MAX][5];
  int occ_nbr_off[4];
  // Offset of neighbour 0 in samples, or the largest int for a random one
  int force_nbr_off = 32'h7FFF_FFFF;

  task automatic connected_run(input int nocc, input int nnbr, input int share,
                               input int pbch_mask, input real snr_db, input int serv_index,
                               input real nbr_db, input int hold_mask);
    longint first;
    int len;
    real sig_re[2][];
    real sig_im[2][];
    real sigma;
    int half_entries;
    int off_entries;
    int slot_q;
    int nid_serv;
    int nids[5];
    real gains[5];
    cell_t cl;

    meas_log.delete();
    trk_log.delete();
    pkt_log.delete();
    occ_exp_rule.delete();
    none_log.delete();
    final_ctx_log.delete();
    drop_count = 0;
    job_pbch.delete();
    job_tag.delete();
    job_ctx.delete();
    main_need.delete();

    // Grid: the first slot boundary a little after now, frame 4 slot 0
    slot_entries = (carrier30 ? 15360 : 30720) / cap_rate;
    slots_per_frame = carrier30 ? 20 : 10;
    half_entries = 153600 / cap_rate;
    grid_first = cap_count + 400;
    grid_frame0 = 4;
    grid_count = 0;
    off_entries = pss_offset(serv_index) / cap_rate;
    slot_q = pss_offset(serv_index) / (carrier30 ? 15360 : 30720);

    // Cells: serving plus neighbours at offsets of whole entries
    nid_serv = rng.range(0, 1007);
    nids[0] = nid_serv;
    gains[0] = 1.0;
    for (int j = 0; j < 4; j++) begin
      nids[j+1] = (nid_serv + 1 + rng.range(0, 300) + 301 * j) % 1008;
      gains[j+1] = $sqrt(10.0 ** ((nbr_db - real'(rng.range(0, 4))) / 10.0));
      occ_nbr_off[j] = rng.range(-1024 / cap_rate, 1024 / cap_rate) * cap_rate;
      if (j == 0 && force_nbr_off != 32'h7FFF_FFFF) occ_nbr_off[j] = force_nbr_off;
    end
    sigma = amp_scale / $sqrt(real'(NFFT)) / $sqrt(10.0 ** (snr_db / 10.0));
    first = grid_first - 100;
    len = (nocc - 1) * half_entries + off_entries + 2 * 1024 / cap_rate + 1600;
    for (int a = 0; a < 2; a++) begin
      sig_re[a] = new[len];
      sig_im[a] = new[len];
      for (int i = 0; i < len; i++) begin
        sig_re[a][i] = sigma * rng.gauss() / $sqrt(2.0);
        sig_im[a][i] = sigma * rng.gauss() / $sqrt(2.0);
      end
    end
    for (int o = 0; o < nocc; o++) begin
      for (int c = 0; c <= nnbr; c++) begin
        cl.nid = nids[c];
        cl.ibar = (serv_index % 4) + 4 * (o % 2);
        cl.cfo_hz = (c == 0) ? real'(rng.range(-150, 150)) : real'(rng.range(-400, 400));
        cl.gain = gains[c];
        cl.frac = 0.0;
        cl = random_channel(cl, 0.0);
        cl.pss_abs = grid_first + longint'(o) * half_entries + off_entries +
            ((c == 0) ? 0 : occ_nbr_off[c-1] / cap_rate);
        occ_cell[o][c] = cl;
        add_ssb(cl, first, sig_re, sig_im);
      end
      if ((pbch_mask >> o) & 1) begin
        int slot_count = o * slots_per_frame / 2 + slot_q;
        job_pbch[slot_count] = 1'b1;
        job_tag[slot_count] = 16 + o;
        job_ctx[slot_count] = o % 2;
        if (main_mask >= 0) main_need[slot_count] = main_mask;
      end
    end
    plan_windows();
    // A PBCH job in a slot without an occasion ends without a packet
    job_pbch[2] = 1'b1;
    job_tag[2] = 200;
    job_ctx[2] = 1;
    load_source(first, len, sig_re, sig_im);
    idle_sigma = sigma / $sqrt(2.0);

    // Registers
    @(negedge clk);
    ctl_serv_nid = 10'(nid_serv);
    ctl_serv_index = 3'(serv_index);
    ctl_serv_hf = 1'b0;
    ctl_serv_period = 3'd0;
    ctl_nbr_en = 4'((1 << nnbr) - 1);
    for (int j = 0; j < 4; j++) begin
      ctl_nbr_nid[j*10+:10] = 10'(nids[j+1]);
      ctl_nbr_offset[j*16+:16] = 16'(occ_nbr_off[j]);
    end
    ctl_ssb_share = 4'(share);
    ctl_serv_en = 1'b1;
    sym_mu = carrier30;
    grid_on = 1'b1;
    // The run has a fixed length; missing results show up in the checks.
    // The control stream is held low from the slot before a held occasion's
    // PSS until after its SSB.
    while (cap_count < first + len) begin
      int o_now;
      longint rel;
      @(negedge clk);
      last_progress = cycle;
      rel = cap_count - grid_first;
      o_now = (rel < 0) ? -1 : int'(rel / half_entries);
      cs_hold_low = (o_now >= 0) && ((hold_mask >> o_now) & 1) &&
          (rel % half_entries < longint'(off_entries + 1400));
    end
    cs_hold_low = 1'b0;
    repeat (20000) @(negedge clk);
    grid_on = 1'b0;
    ctl_serv_en = 1'b0;
    win_start.delete();
    win_next = 0;
  endtask

  // RSRP and SINR against the bounds of the Interface specification, section
  // Result bounds, in register units: the signal estimate's deviation
  // sigma_S, 0.89 and 1.01 for the passband and the magnitude, 0.64 and 1.36
  // for the noise estimate, one LSB
  task automatic check_meas_bound(input int o, input int cidx, input real s, input real n,
                                  input real rsrp, input real sinr);
    real rho = s / n;
    real sigma_s = s * $sqrt(2.0 / (254.0 * rho) + 1.0 / (4064.0 * rho * rho));
    real rsrp_lo = 0.89 * s - 4.0 * sigma_s - 1.0;
    real rsrp_hi = 1.01 * (s + 4.0 * sigma_s) + 1.0;
    real sinr_lo = (0.89 * s - 4.0 * sigma_s) / (1.36 * n) - 1.0 / 64.0;
    real sinr_hi = 1.01 * (s + 4.0 * sigma_s) / (0.64 * n) + 1.0 / 64.0;
    real err_db = 10.0 * $log10((sinr + 1.0e-3) / rho);
    if (sinr_hi > 1023.98) sinr_hi = 1023.98;
    if (fabs(err_db) > spec_sinr_err_max) spec_sinr_err_max = fabs(err_db);
    $display("occasion %0d cell %0d: SINR %.2f dB against %.2f dB (bound %.2f to %.2f dB), RSRP %.0f against %.0f",
             o, cidx, 10.0 * $log10(sinr + 1.0e-3), 10.0 * $log10(rho),
             10.0 * $log10((sinr_lo > 1.0e-3) ? sinr_lo : 1.0e-3), 10.0 * $log10(sinr_hi), rsrp, s);
    if (rsrp < rsrp_lo || rsrp > rsrp_hi)
      fail($sformatf("occasion %0d cell %0d RSRP %.0f outside %.0f to %.0f", o, cidx, rsrp, rsrp_lo,
                     rsrp_hi));
    if (sinr < sinr_lo || sinr > sinr_hi)
      fail($sformatf("occasion %0d cell %0d SINR %.3f outside %.3f to %.3f (model %.4f)", o, cidx,
                     sinr, sinr_lo, sinr_hi, rho));
    checks++;
  endtask

  // Checks of a connected run against the truth
  task automatic connected_check(input int nocc, input int nnbr, input int pbch_mask,
                                 input bit expect_all, input real snr_db, input int hold_mask,
                                 input bit strict);
    real sigma = amp_scale / $sqrt(real'(NFFT)) / $sqrt(10.0 ** (snr_db / 10.0));
    int pk = 0;
    int seen[5];
    real serv_sinr[NOCC_MAX];
    for (int c = 0; c < 5; c++) seen[c] = 0;
    for (int o = 0; o < NOCC_MAX; o++) serv_sinr[o] = 1.0e9;
    foreach (meas_log[i]) begin
      meas_rec_t m = meas_log[i];
      int o = -1;
      for (int q = 0; q < nocc; q++) begin
        if (m.time_v == entry_time(occ_cell[q][m.cidx].pss_abs)) o = q;
      end
      if (o < 0) begin
        if (!m.skip) fail($sformatf("cell %0d result with a PSS time of no occasion", m.cidx));
        continue;
      end
      if (!m.skip) begin
        real rsrp_true = true_rsrp_reg(occ_cell[o][m.cidx]);
        real interf = 256.0 * sigma * sigma * CAP_GAIN * CAP_GAIN;
        real sinr_true;
        real err = 10.0 * $log10((m.rsrp + 1.0) / rsrp_true);
        real rsrp_tol;
        real sinr_tol;
        // The other cells' SSBs overlap in time and count as interference
        for (int c = 0; c <= nnbr; c++) if (c != m.cidx) interf += true_rsrp_reg(occ_cell[o][c]);
        sinr_true = rsrp_true / interf;
        seen[m.cidx]++;
        // The tight tolerances hold for a serving cell above the others; a
        // faded one gets those of the neighbours
        if (m.cidx == 0) serv_sinr[o] = sinr_true;
        rsrp_tol = (m.cidx == 0 && strict && sinr_true >= 1.0) ? 1.0 : 3.0;
        sinr_tol = (m.cidx == 0 && strict && sinr_true >= 1.0) ? 1.6 : 2.5;
        if (debug)
          $display("occasion %0d cell %0d: RSRP %.0f, true %.0f, SINR %.2f, true %.2f", o, m.cidx,
                   m.rsrp, rsrp_true, m.sinr, sinr_true);
        if (spec_bounds) begin
          check_meas_bound(o, m.cidx, rsrp_true, interf, m.rsrp, m.sinr);
          continue;
        end
        // A cell far below the others is counted, its values are not checked
        if (sinr_true < 0.25 || skip_values) continue;
        if (err > rsrp_tol || err < -rsrp_tol)
          fail($sformatf("occasion %0d cell %0d RSRP %.0f, true %.0f", o, m.cidx, m.rsrp, rsrp_true));
        if (sinr_true < 300.0 && (m.sinr < sinr_true / sinr_tol || m.sinr > sinr_true * sinr_tol))
          fail($sformatf("occasion %0d cell %0d SINR %.2f, true %.2f", o, m.cidx, m.sinr, sinr_true));
        checks++;
      end
    end
    for (int c = 0; c <= nnbr; c++) begin
      $display("cell %0d: %0d results over %0d occasions", c, seen[c], nocc);
      if (expect_all && seen[c] != nocc) fail($sformatf("cell %0d measured %0d times", c, seen[c]));
    end

    // Tracking references: phase over two symbols of the serving CFO, and
    // the slope of the window advance (4 SSB samples at lag D)
    foreach (trk_log[i]) begin
      int o = -1;
      real dphi;
      real slope_exp;
      for (int q = 0; q < nocc; q++) if (trk_log[i].time_v == entry_time(occ_cell[q][0].pss_abs)) o = q;
      if (o < 0) begin
        fail("tracking reference with a PSS time of no occasion");
        continue;
      end
      dphi = TWO_PI * occ_cell[o][0].cfo_hz * 548.0 / ssb_rate_hz();
      // Connected-mode windows start at the useful part
      slope_exp = 0.0;
      if (!strict) continue;
      if ($cos(trk_log[i].phase - dphi) < 0.97)
        fail($sformatf("occasion %0d tracking phase %.3f, expected %.3f", o, trk_log[i].phase, dphi));
      // The slope sums the PSS channel too, over which a neighbour with the
      // same N_ID2 looks like channel at its own delay, so it is checked only
      // while the serving cell is above the others
      if (serv_sinr[o] < 1.0)
        $display("occasion %0d: serving cell %.1f dB below the others, tracking slope %.3f not checked",
                 o, -10.0 * $log10(serv_sinr[o]), trk_log[i].slope);
      else if ($cos(trk_log[i].slope - slope_exp) < 0.97)
        fail($sformatf("occasion %0d tracking slope %.3f, expected %.3f", o, trk_log[i].slope, slope_exp));
      checks++;
    end
    if (expect_all && trk_log.size() != nocc) fail($sformatf("%0d tracking references", trk_log.size()));

    // PBCH packets: three per occasion with a job, checked against the words
    // the FFT model sent
    for (int o = 0; o < nocc; o++) begin
      if (!((pbch_mask >> o) & 1)) continue;
      for (int sym = 1; sym <= 3; sym++) begin
        if (pk >= pkt_log.size()) begin
          if (expect_all) fail($sformatf("occasion %0d: PBCH packet of symbol %0d missing", o, sym));
          break;
        end
        check_pbch_packet(o, sym, pkt_log[pk]);
        pk++;
        // A held occasion loses its PBCH from symbol 2 on; symbol 1's packet
        // ends with one abort beat
        if ((hold_mask >> o) & 1) begin
          if (!pkt_log[pk-1].user[8]) fail($sformatf("occasion %0d: PBCH not dropped", o));
          break;
        end
      end
    end
    if (pk != pkt_log.size()) fail($sformatf("%0d PBCH packets, %0d expected", pkt_log.size(), pk));
    foreach (none_log[i]) begin
      if (none_log[i] != 1) fail("PBCH none for a job with an occasion");
    end
    if (none_log.size() != 1) fail($sformatf("%0d PBCH none reports, 1 expected", none_log.size()));
  endtask

  // A word the FFT model sent, with the ramp of the connected-mode advance
  // taken back: exp(+j 2 pi (k - 120) CONN_ADVANCE / 256)
  task automatic sent_word(input longint a0, input int a, input int k, output real yr,
                           output real yi);
    real wr = CAP_GAIN * real'(sent[a0].re[a][k]) * 2.0 ** sent[a0].e[a];
    real wi = CAP_GAIN * real'(sent[a0].im[a][k]) * 2.0 ** sent[a0].e[a];
    real ang = TWO_PI * real'((k - 120) * CONN_ADVANCE) / 256.0;
    yr = wr * $cos(ang) - wi * $sin(ang);
    yi = wr * $sin(ang) + wi * $cos(ang);
  endtask

  // One PBCH packet: header, RE set and order, y, h and the noise variance
  task automatic check_pbch_packet(input int o, input int sym, input pkt_t pkt);
    cell_t cl = occ_cell[o][0];
    // Connected-mode windows start CONN_ADVANCE entries ahead of the useful
    // part, here at its entry, and the unit takes back the ramp of any advance
    longint a0 = cl.pss_abs + longint'(sym * SYM_LEN - CONN_ADVANCE);
    int v = cl.nid % 4;
    // An aborted packet carries no exponent in its closing beat; its beats
    // before it are checked with the exponent the unit used
    int e_pkt = int'($signed(pkt.first_user[15:11]));
    real unit = 2.0 ** e_pkt;
    bit c[];
    int m0;
    int beat = 0;
    real ls_re[2][20][3];
    real ls_im[2][20][3];
    real h_re[2][20];
    real h_im[2][20];
    real nv_sum = 0.0;
    int nv_n = 0;
    real nvar_true;
    int nrb = 0;
    if (!sent.exists(a0)) begin
      fail($sformatf("occasion %0d symbol %0d was not transformed", o, sym));
      return;
    end
    if (o < occ_exp_rule.size() && occ_exp_rule[o] != -100) begin
      if (e_pkt != occ_exp_rule[o])
        fail($sformatf("occasion %0d symbol %0d exponent %0d, rule %0d", o, sym, e_pkt,
                       occ_exp_rule[o]));
      checks++;
    end
    if (pkt.first_user[10:9] != 2'd2 || pkt.first_user[7:0] != 8'(16 + o) || pkt.first_user[8] ||
        pkt.user[10:9] != 2'd2 || pkt.user[7:0] != 8'(16 + o))
      fail($sformatf("occasion %0d symbol %0d packet user %h %h", o, sym, pkt.first_user, pkt.user));
    rfl_gold(rfl_pbch_dmrs_cinit(cl.nid, cl.ibar), 0, 288, c);
    m0 = (sym == 1) ? 0 : (sym == 2) ? 60 : 84;

    // LS estimates at the DMRS REs, their RB means and the noise variance
    for (int a = 0; a < 2; a++) begin
      int m = m0;
      for (int k = 0; k < NSC; k++) begin
        if (sym == 2 && k >= 48 && k < 192) continue;
        if (k % 4 == v) begin
          real yr, yi;
          real rr, ri;
          sent_word(a0, a, k, yr, yi);
          rfl_qpsk(c[2*m], c[2*m+1], rr, ri);
          ls_re[a][k/12][(k%12)/4] = yr * rr + yi * ri;
          ls_im[a][k/12][(k%12)/4] = yi * rr - yr * ri;
          m++;
        end
      end
      for (int rb = 0; rb < 20; rb++) begin
        if (sym == 2 && rb >= 4 && rb < 16) continue;
        h_re[a][rb] = (ls_re[a][rb][0] + ls_re[a][rb][1] + ls_re[a][rb][2]) / 3.0;
        h_im[a][rb] = (ls_im[a][rb][0] + ls_im[a][rb][1] + ls_im[a][rb][2]) / 3.0;
        for (int i = 0; i < 3; i++) begin
          nv_sum += (ls_re[a][rb][i] - h_re[a][rb]) ** 2 + (ls_im[a][rb][i] - h_im[a][rb]) ** 2;
          nv_n++;
        end
      end
    end
    nvar_true = 1.5 * nv_sum / nv_n;

    // An aborted packet: its last beat is the closing abort beat, zero data
    if (pkt.user[8]) begin
      if (pkt.data[pkt.data.size()-1] != 64'd0 || pkt.user[15:11] != 5'd0 ||
          pkt.data.size() % 2 != 1)
        fail($sformatf("occasion %0d symbol %0d abort beat %h user %h", o, sym,
                       pkt.data[pkt.data.size()-1], pkt.user));
      aborted_pkts++;
    end

    // Beats: two per data RE, subcarriers ascending
    for (int k = 0; k < NSC; k++) begin
      logic [63:0] b1, b2;
      real tol_y;
      real tol_h;
      if (sym == 2 && k >= 48 && k < 192) continue;
      if (k % 4 == v) continue;
      if (pkt.user[8] && beat + 1 >= pkt.data.size()) begin
        checks++;
        return;
      end
      if (beat + 1 >= pkt.data.size()) begin
        fail($sformatf("occasion %0d symbol %0d packet too short", o, sym));
        return;
      end
      b1 = pkt.data[beat];
      b2 = pkt.data[beat+1];
      beat += 2;
      if (b1[63] || !b2[63] || b1[51:48] != 4'(sym) || b1[62:52] != 11'(k))
        fail($sformatf("occasion %0d symbol %0d beat of subcarrier %0d: %h %h", o, sym, k, b1, b2));
      for (int a = 0; a < 2; a++) begin
        real yr, yi;
        real gr = real'($signed(b1[a*24+:12])) * unit;
        real gi = real'($signed(b1[a*24+12+:12])) * unit;
        real hr = real'($signed(b2[a*24+:12])) * unit;
        real hi = real'($signed(b2[a*24+12+:12])) * unit;
        sent_word(a0, a, k, yr, yi);
        // The unit's ramp table is 256 phases per turn, and the rotated word
        // is rounded once more at the FFT's scale
        tol_y = 1.05 * 2.0 * unit + 0.013 * $sqrt(yr * yr + yi * yi) +
            CAP_GAIN * 2.0 ** sent[a0].e[a];
        tol_h = 2.0 * 1.05 * 2.0 * unit +
            0.013 * $sqrt(h_re[a][k/12] ** 2 + h_im[a][k/12] ** 2);
        if (fabs(gr - yr) > tol_y || fabs(gi - yi) > tol_y)
          fail($sformatf("occasion %0d symbol %0d sc %0d antenna %0d y (%.0f,%.0f), sent (%.0f,%.0f)",
                         o, sym, k, a, gr, gi, yr, yi));
        if (fabs(hr - h_re[a][k/12]) > tol_h || fabs(hi - h_im[a][k/12]) > tol_h)
          fail($sformatf("occasion %0d symbol %0d sc %0d antenna %0d h (%.0f,%.0f), expected (%.0f,%.0f)",
                         o, sym, k, a, hr, hi, h_re[a][k/12], h_im[a][k/12]));
      end
      if (k == 0 || k == 1) begin
        // A PBCH noise variance is in units of 2^(2E + 4)
        real nv = real'(b2[62:48]) * (2.0 ** (2 * e_pkt + 4));
        real nv_max = 32767.0 * (2.0 ** (2 * e_pkt + 4));
        // The field saturates for a noise variance above its range
        if (nvar_true > nv_max) begin
          if (b2[62:48] != 15'h7FFF)
            fail($sformatf("occasion %0d symbol %0d noise variance %.1f not saturated", o, sym, nv));
          nv_saturated++;
        end else if (fabs(nv - nvar_true) > 0.1 * nvar_true + 32.0 * unit * unit) begin
          fail($sformatf("occasion %0d symbol %0d noise variance %.1f, expected %.1f", o, sym, nv,
                         nvar_true));
        end
      end
    end
    if (beat != pkt.data.size())
      fail($sformatf("occasion %0d symbol %0d packet of %0d beats, %0d expected", o, sym,
                     pkt.data.size(), beat));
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

  bit search_pacing;

  task automatic setup(input bit mu, input int pattern, input bit l8);
    @(negedge clk);
    ctl_ssb_mu = mu;
    ctl_ssb_case = pattern[1:0];
    ctl_ssb_l8 = l8;
    cap_rate = mu ? 4 : 8;
    // Search tests capture at the real rate, 15 cycles per sample pair,
    // because a 15 kHz SSB requests symbol 1 only after the SSS
    if (!cap_period_arg && search_pacing) cap_period = mu ? 60 : 120;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "search";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TRIALS=%d", trials)) trials = 10;
    cap_period_arg = $value$plusargs("CAP_PERIOD=%d", cap_period);
    if (!cap_period_arg) cap_period = 24;
    if (!$value$plusargs("TAPS=%d", force_taps)) force_taps = 0;
    decay_profile = $test$plusargs("DECAY");
    if (!$value$plusargs("FLOOR=%d", paths_floor)) paths_floor = 92;
    if (!$value$plusargs("FFT_MIN=%d", fft_min)) fft_min = 20;
    if (!$value$plusargs("FFT_MAX=%d", fft_max)) fft_max = 2000;
    if (!$value$plusargs("FFT_PEAK=%f", fft_peak)) fft_peak = 1449.0;
    if (!$value$plusargs("ADB=%f", overlap_db)) overlap_db = 4.3;
    if (!$value$plusargs("ROT_OFF=%f", overlap_rot_off)) overlap_rot_off = 0.0;
    if (!$value$plusargs("SEQ0=%d", seq0_percent)) seq0_percent = 5;
    if (!$value$plusargs("MAXDELAY=%f", max_delay_full)) max_delay_full = 8.0;
    if (!$value$plusargs("SNR=%f", snr_db_arg)) snr_db_arg = -3.0;
    if (!$value$plusargs("READY=%d", cs_ready_percent)) cs_ready_percent = 70;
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
    reset_gen = 0;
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
    sss_fill = SSS_OWN;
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
    sym_win_valid = 1'b0;
    sym_win_first = 1'b0;
    sym_win_last = 1'b0;
    sym_win_mu = 1'b0;
    carrier30 = 1'b0;
    fft_main = 1'b0;
    main_mask = -1;
    win_advance = 0;
    pair_period = 1;
    win_next = 0;
    win_open = 1'b0;
    win_left = 0;
    win_done_cycle = 0;
    usr_req_cinit[30:0] = 31'd0;
    usr_req_start[16:0] = 17'd0;
    usr_req_words[6:0] = 7'd1;
    cap_rate = 8;
    cs_tb_mode = 1'b0;
    grid_on = 1'b0;
    cs_hold_low = 1'b0;
    cs_stop = 1'b0;
    cs_gen = 0;
    cs_flush = 1'b0;
    cs_cur_src = -1;
    cs_open = 1'b0;
    src_valid[0] = 1'b0;
    src_valid[1] = 1'b0;
    src_item[0] = '0;
    src_item[1] = '0;

    hw_reset();
    cap_run = 1'b1;
    repeat (CAP_N * cap_period + 100) @(posedge clk);
    $display("test %s seed %0d", test_name, seed);

    search_pacing = (test_name == "search") || (test_name == "sensitivity") ||
        (test_name == "paths") || (test_name == "replace") || (test_name == "offset") ||
        (test_name == "move") || (test_name == "skip") || (test_name == "reset") ||
        (test_name == "carrier") || (test_name == "overlap") || (test_name == "sss_reject");

    // Only the search test keeps the rotation error inside the range of the
    // frequency refinement
    ffo_check = (test_name == "search") || (test_name == "carrier");
    carrier_phase = 32'h0;

    case (test_name)
      "search": begin
        setup(rng.range(0, 1), 0, 0);
        if (ctl_ssb_mu) ctl_ssb_case = rng.chance(50) ? 2'd1 : 2'd2;
        ctl_ssb_l8 = rng.chance(50);
        // A single path, so that the arrival time is exact
        for (int t = 0; t < trials; t++) begin
          search_trial(t, 10.0, real'(rng.range(-20000, 20000)), 0.0, 1'b1);
        end
      end
      "carrier": begin
        // A CARRIER_PHASE word of a carrier between 0.4 and 6 GHz, so the
        // symbols of an SSB are rotated against each other
        setup(rng.range(0, 1), 0, 0);
        if (ctl_ssb_mu) ctl_ssb_case = rng.chance(50) ? 2'd1 : 2'd2;
        ctl_ssb_l8 = rng.chance(50);
        for (int t = 0; t < trials; t++) begin
          real carrier_hz;
          carrier_hz = 0.4e9 + rng.uniform() * 5.6e9;
          carrier_phase = 32'(longint'($floor(carrier_hz / 30.72e6 * 4294967296.0)) % 64'd4294967296);
          if ($value$plusargs("CPH=%h", carrier_phase)) carrier_hz = 0.0;
          $display("trial %0d: carrier %.4f GHz, CARRIER_PHASE 0x%08h", t, carrier_hz / 1.0e9,
                   carrier_phase);
          search_trial(t, 10.0, real'(rng.range(-20000, 20000)), 0.0, 1'b1);
        end
      end
      "sensitivity": begin
        setup(0, 0, 0);
        for (int t = 0; t < trials; t++) begin
          search_trial(t, snr_db_arg, real'(rng.range(-20000, 20000)), max_delay_full / cap_rate,
                       1'b0);
        end
        $display("sensitivity: %0d of %0d detected with N_ID, index and timing within 2 samples", det_ok,
                 det_total);
        // Regression floor of this unit-level run, not the cell-search target
        if (det_ok * 100 < det_total * 85) fail("detection rate below the 85 % floor of this test");
      end
      "paths": begin
        // Close paths at high SNR with a 15 kHz SSB. The floor is above what the
        // slope over the 1.9 MHz of PSS and SSS alone reaches in deep fades.
        setup(0, 0, 0);
        for (int t = 0; t < trials; t++) begin
          search_trial(t, snr_db_arg, real'(rng.range(-20000, 20000)), max_delay_full / cap_rate,
                       1'b0);
        end
        $display("paths: %0d of %0d with N_ID, index and timing within 2 samples", det_ok, det_total);
        if (det_ok * 100 < det_total * paths_floor)
          fail($sformatf("below the %0d %% floor of this test", paths_floor));
      end
      "replace": begin
        setup(0, 0, 0);
        for (int t = 0; t < trials; t++) two_cell_trial(t, (t % 2) == 0);
      end
      "overlap": begin
        setup(0, 0, 0);
        for (int t = 0; t < trials; t++) overlap_trial(t, !$test$plusargs("ALONE"));
      end
      "offset": begin
        // Rotation errors that the PSS estimate leaves at -3 dB, 1 to 4 kHz
        // for a 15 kHz SSB and 1 to 5.5 kHz for 30 kHz
        for (int t = 0; t < trials; t++) begin
          setup(t % 2, (t % 2) ? 1 + (t / 2) % 2 : 0, rng.chance(50));
          rot_err_low = 1000.0;
          rot_err_high = (t % 2) ? 5500.0 : 4000.0;
          search_trial(t, 10.0, real'(rng.range(-20000, 20000)), 0.0, 1'b1);
        end
      end
      "sss_reject": begin
        // Two cells and two peaks without a valid SSS per window, or with
        // WEAK a cell below the threshold in place of one of the peaks
        cand_kind_t others[4];
        int det;
        int need;
        bit weak_cells;
        others = '{CAND_NOISE, CAND_QPSK, CAND_OTHER_NID2, CAND_EMPTY};
        weak_cells = $test$plusargs("WEAK");
        if (!$value$plusargs("DET=%h", det)) det = 'h8000;
        if (!$value$plusargs("MIN=%d", need)) need = 8;
        ctl_search_det = det[15:0];
        for (int t = 0; t < trials; t++) begin
          cand_kind_t kind[4];
          setup(t % 2, (t % 2) ? 1 + (t / 2) % 2 : 0, rng.chance(50));
          kind = '{CAND_NEAR, CAND_CELL, weak_cells ? CAND_WEAK : others[(2*t+1)%4],
                  others[weak_cells ? t % 4 : (2*t)%4]};

          // Shuffle the offer order
          for (int i = 3; i > 0; i--) begin
            int j;
            cand_kind_t swap;
            j = rng.range(0, i);
            swap = kind[i];
            kind[i] = kind[j];
            kind[j] = swap;
          end
          reject_window(t, kind);
        end
        $display("sss_reject: %0d candidates rejected and %0d detected by the specification's SSS test, %0d within the margin and not judged",
                 judged_reject, judged_detect, unjudged);
        if (judged_reject < need || judged_detect < need)
          fail($sformatf("fewer than %0d judged rejections or detections", need));
      end
      "move": begin
        setup(rng.range(0, 1), 0, 0);
        if (ctl_ssb_mu) ctl_ssb_case = 2'd1;
        for (int t = 0; t < trials; t++) move_trial(t, (t % 2) == 0);
      end
      "skip": begin
        // Lose each request of the SSB in turn. A 15 kHz SSB requests symbols
        // 0, 2, 1 and 3 in that order. Losing symbol 0 or 2 ends the detection
        // without a result; losing symbol 1 or 3 leaves the other for the index.
        setup(0, 0, 0);
        for (int t = 0; t < trials; t++) begin
          int lost;
          lost = t % 4;
          fft_force_skip = fft_requests + 1 + lost;
          search_trial(t, 10.0, 0.0, 0.0, lost >= 2);
          if (lost < 2 && ssb_res_detected != 4'd0) fail("detected without both PSS and SSS");
          fft_force_skip = -1;
        end
        if (fft_skips < trials) fail("skips were not made");
      end
      "reset": begin
        setup(rng.range(0, 1), 0, 0);
        if (ctl_ssb_mu) ctl_ssb_case = 2'd2;
        for (int t = 0; t < trials; t++) begin
          reset_trial(t, (t % 3) == 2);
          // In the first cycle after the reset a candidate is taken
          search_trial(t, 10.0, real'(rng.range(-20000, 20000)), 0.0, 1'b1);
        end
      end
      "connected": begin
        int nocc;
        nocc = (trials > NOCC_MAX) ? NOCC_MAX : trials;
        setup(0, 0, 0);
        connected_run(nocc, 2, 0, (1 << nocc) - 1, 20.0, 1, -12.0, 0);
        connected_check(nocc, 2, (1 << nocc) - 1, 1'b1, 20.0, 0, 1'b1);
        $display("connected: %0d noise variances saturated, %0d drops, %0d packets", nv_saturated,
                 drop_count, pkt_log.size());
        if (final_ctx_log.size() != nocc) fail($sformatf("%0d final PBCH packets", final_ctx_log.size()));
      end
      "pbch_drop": begin
        int nocc;
        nocc = 3;
        setup(0, 0, 0);
        connected_run(nocc, 0, 0, 7, 20.0, 0, -12.0, 2);
        connected_check(nocc, 0, 7, 1'b1, 20.0, 2, 1'b1);
        if (drop_count != 1) fail($sformatf("%0d PBCH drops, 1 expected", drop_count));
        if (aborted_pkts != 1) fail($sformatf("%0d aborted packets, 1 expected", aborted_pkts));
        if (final_ctx_log.size() != nocc) fail($sformatf("%0d final PBCH packets", final_ctx_log.size()));
        $display("pbch_drop: %0d packets, %0d aborted", pkt_log.size(), aborted_pkts);
      end
      "neighbours": begin
        // Four neighbours close to the serving cell's level and a slow FFT,
        // so that not every cell fits an occasion; the share rule must reach
        // each neighbour within 4 SHARE occasions
        int nocc;
        int share;
        int last_seen[4];
        nocc = (trials > NOCC_MAX) ? NOCC_MAX : trials;
        share = 2;
        setup(0, 0, 0);
        connected_run(nocc, 4, share, 0, 20.0, 1, -2.0, 0);
        if ($test$plusargs("NOVALUES")) skip_values = 1'b1;
        connected_check(nocc, 4, 0, 1'b0, 20.0, 0, 1'b0);
        skip_values = 1'b0;
        for (int j = 0; j < 4; j++) last_seen[j] = -1;
        foreach (meas_log[i]) begin
          int o = -1;
          for (int q = 0; q < nocc; q++)
            if (meas_log[i].time_v == entry_time(occ_cell[q][meas_log[i].cidx].pss_abs)) o = q;
          if (meas_log[i].cidx > 0 && !meas_log[i].skip && o >= 0) begin
            if (o - last_seen[meas_log[i].cidx-1] > 4 * share)
              fail($sformatf("neighbour %0d not measured in occasions %0d to %0d",
                             meas_log[i].cidx - 1, last_seen[meas_log[i].cidx-1] + 1, o - 1));
            last_seen[meas_log[i].cidx-1] = o;
          end
        end
        for (int j = 0; j < 4; j++) begin
          if (nocc - 1 - last_seen[j] >= 4 * share)
            fail($sformatf("neighbour %0d not measured after occasion %0d", j, last_seen[j]));
        end
        checks++;
      end
      "interference": begin
        // Neighbours NBRDB below or above the serving cell on the same SSS
        // REs; every result is held to the specification's bounds, with the
        // other cells counted as interference
        int nocc;
        int nnbr;
        real nbr_db;
        nocc = (trials > NOCC_MAX) ? NOCC_MAX : trials;
        if (!$value$plusargs("NBRS=%d", nnbr)) nnbr = 1;
        if (!$value$plusargs("NBRDB=%f", nbr_db)) nbr_db = 10.0;
        setup(0, 0, 0);
        spec_bounds = 1'b1;
        spec_sinr_err_max = 0.0;
        connected_run(nocc, nnbr, 0, (1 << nocc) - 1, 20.0, 1, nbr_db, 0);
        connected_check(nocc, nnbr, (1 << nocc) - 1, 1'b1, 20.0, 0, 1'b0);
        spec_bounds = 1'b0;
        $display("interference: %0d neighbours at %.1f dB, largest SINR error %.2f dB", nnbr, nbr_db,
                 spec_sinr_err_max);
      end
      "share_early": begin
        // One neighbour whose SSB ends 600 samples before the serving cell's,
        // first on every occasion, and an FFT that takes one SSB symbol per
        // symbol time; its SSS must be taken before the serving cell's
        // symbol 1, or the capture buffer overwrites it
        int nocc;
        int measured[NOCC_MAX];
        nocc = (trials > NOCC_MAX) ? NOCC_MAX : trials;
        setup(0, 0, 0);
        force_nbr_off = -600;
        connected_run(nocc, 1, 1, 0, 20.0, 1, -2.0, 0);
        force_nbr_off = 32'h7FFF_FFFF;
        skip_values = 1'b1;
        connected_check(nocc, 1, 0, 1'b0, 20.0, 0, 1'b0);
        skip_values = 1'b0;
        for (int o = 0; o < nocc; o++) measured[o] = 0;
        foreach (meas_log[i]) begin
          for (int o = 0; o < nocc; o++)
            if (meas_log[i].cidx == 1 && !meas_log[i].skip &&
                meas_log[i].time_v == entry_time(occ_cell[o][1].pss_abs))
              measured[o]++;
        end
        for (int o = 0; o < nocc; o++) begin
          $display("share_early: occasion %0d, neighbour measured %0d times", o, measured[o]);
          if (measured[o] != 1) fail($sformatf("occasion %0d: neighbour measured %0d times", o, measured[o]));
        end
        $display("share_early: %0d FFT requests, %0d skipped", fft_requests, fft_skips);
        checks++;
      end
      "order_load": begin
        order_load_run();
      end
      "cstream": begin
        cs_tb_mode = 1'b1;
        fork
          cs_source(0, trials);
          cs_source(1, trials);
        join
        cs_drain_wait();
        if (cs_finals_seen != cs_finals_expected)
          fail($sformatf("%0d final reports, %0d expected", cs_finals_seen, cs_finals_expected));
        $display("cstream: %0d packets, %0d beats, %0d abort beats, %0d final reports", cs_packets,
                 cs_beats, cs_aborts, cs_finals_seen);
        checks += cs_packets;
      end
      "cstream_srst": begin
        cs_tb_mode = 1'b1;
        for (int r = 0; r < trials; r++) begin
          int saved;
          saved = cs_ready_percent;
          fork
            cs_source(0, 1000);
            cs_source(1, 1000);
            begin
              repeat (rng.range(20, 400)) @(negedge clk);
              if (rng.chance(50)) cs_ready_percent = 0;
              repeat (rng.range(0, 20)) @(negedge clk);
              fork
                begin
                  repeat (rng.range(2, 30)) @(negedge clk);
                  cs_ready_percent = saved;
                end
              join_none
              cs_soft_reset();
            end
          join
          cs_ready_percent = saved;
        end
        fork
          cs_source(0, 20);
          cs_source(1, 20);
        join
        cs_drain_wait();
        $display("cstream_srst: %0d packets, %0d abort beats after %0d resets", cs_packets,
                 cs_aborts, trials);
      end
      "pbch_nvar": begin
        pbch_nvar_run();
      end
      default: $fatal(1, "TEST FAILED: unknown test %s", test_name);
    endcase
    if (model_checks != 0) begin
      $display("timing model: %0d of %0d half-frame times more than %0d sample from the model estimator, largest %.0f",
               model_misses, model_checks, MODEL_TOL, model_diff_max);
      if (model_misses * 100 > model_checks * MODEL_MISS_PERCENT)
        fail($sformatf("more than %0d %% of the half-frame times off the model estimator",
                       MODEL_MISS_PERCENT));
    end

    if (sinr_count > 0)
      $display("rsrp error max %.2f dB, sinr error mean %.2f dB over %0d", rsrp_err_max,
               sinr_err_sum / sinr_count, sinr_count);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    if (checks == 0) $fatal(1, "TEST FAILED: nothing checked");
    $display("TEST PASSED %s seed %0d (%0d checks)", test_name, seed, checks);
    $finish;
  end

  // One neighbour at each of the offsets below, one occasion run per offset,
  // with a PBCH job in every occasion's slot unless IDLE is given. With
  // FFT_MIN near 15,000 cycles the FFT model takes one SSB symbol per 16,440
  // cycles, the rate of a loaded FFT, and the jobs send the FFT every symbol.
  // With MAIN the jobs send the FFT the symbols of that mask instead, and
  // the FFT model starts an SSB symbol only where they leave room for it.
  // The serving cell must be measured with its three PBCH packets on every
  // occasion of a run without SSB_SHARE; the neighbour is measured or
  // reported skipped, and measured on every occasion when NBR_ALL is given
  // or SSB_SHARE is set.
  task automatic order_load_run();
    int offsets[6] = '{936, 800, 1024, -600, 200, -1024};
    int nocc;
    int share;
    int pattern;
    int index;
    int pbch_mask;
    bit idle;
    bit nbr_all;
    string model;
    nocc = (trials > NOCC_MAX) ? NOCC_MAX : trials;
    if (!$value$plusargs("SHARE=%d", share)) share = 0;
    if (!$value$plusargs("CASE=%d", pattern)) pattern = 1;
    if (!$value$plusargs("INDEX=%d", index)) index = 1;
    idle = $test$plusargs("IDLE");
    nbr_all = $test$plusargs("NBR_ALL") || (share > 0);
    pbch_mask = idle ? 0 : (1 << nocc) - 1;
    carrier30 = $test$plusargs("CARRIER30");
    fft_main = $value$plusargs("MAIN=%h", main_mask);
    if (!fft_main) main_mask = idle ? -1 : 16'h3FFF;
    win_advance = fft_main ? rng.range(0, 64) : 0;
    model = fft_main ? "main-symbol" : "random-delay";
    setup($test$plusargs("MU30"), pattern, 0);
    $display("order_load: %0d kHz carrier, %0d kHz SSB case %0d index %0d, job symbols %0h, window advance %0d, %s FFT model",
             carrier30 ? 30 : 15, ctl_ssb_mu ? 30 : 15, pattern, index, main_mask, win_advance, model);
    foreach (offsets[r]) begin
      int serv_ok;
      int serv_skips;
      int nbr_ok;
      int nbr_skips;
      int errors_before;
      errors_before = errors;
      force_nbr_off = offsets[r];
      fft_requests = 0;
      fft_skips = 0;
      connected_run(nocc, 1, share, pbch_mask, 20.0, index, -12.0, 0);
      force_nbr_off = 32'h7FFF_FFFF;

      // Check values, times, tracking and PBCH contents against the truth,
      // except on share occasions, which may skip the serving cell
      if (share == 0) connected_check(nocc, 1, pbch_mask, 1'b0, 20.0, 0, 1'b1);

      // Count each cell's results and skips per occasion
      serv_ok = 0;
      serv_skips = 0;
      nbr_ok = 0;
      nbr_skips = 0;
      foreach (meas_log[i]) begin
        bit matched = 0;
        for (int o = 0; o < nocc; o++)
          if (meas_log[i].time_v == entry_time(occ_cell[o][meas_log[i].cidx].pss_abs)) matched = 1;
        if (meas_log[i].cidx == 0) begin
          if (meas_log[i].skip) serv_skips++;
          else if (matched) serv_ok++;
        end else begin
          if (meas_log[i].skip) nbr_skips++;
          else if (matched) nbr_ok++;
        end
      end
      $display("order_load: offset %0d, serving N_ID %0d %0d measured %0d skipped, neighbour N_ID %0d %0d measured %0d skipped, %0d FFT requests %0d skipped by the FFT",
               offsets[r], ctl_serv_nid, serv_ok, serv_skips, ctl_nbr_nid[9:0], nbr_ok, nbr_skips,
               fft_requests, fft_skips);
      if (share == 0 && (serv_ok != nocc || serv_skips != 0))
        fail($sformatf("offset %0d: serving cell measured %0d of %0d occasions, skipped %0d",
                       offsets[r], serv_ok, nocc, serv_skips));
      if (share == 0 && trk_log.size() != nocc)
        fail($sformatf("offset %0d: %0d tracking references", offsets[r], trk_log.size()));
      if (share == 0 && pkt_log.size() != 3 * popcount(pbch_mask))
        fail($sformatf("offset %0d: %0d PBCH packets", offsets[r], pkt_log.size()));
      if (share == 0 && drop_count != 0)
        fail($sformatf("offset %0d: %0d PBCH drops", offsets[r], drop_count));
      if (nbr_ok + nbr_skips != nocc)
        fail($sformatf("offset %0d: neighbour measured %0d and skipped %0d times in %0d occasions",
                       offsets[r], nbr_ok, nbr_skips, nocc));
      if (nbr_all && nbr_ok != nocc)
        fail($sformatf("offset %0d: neighbour measured in %0d of %0d occasions", offsets[r],
                       nbr_ok, nocc));
      if (errors == errors_before) checks++;
    end
  endtask

  function automatic int popcount(input int v);
    int n = 0;
    for (int b = 0; b < 32; b++) if ((v >> b) & 1) n++;
    return n;
  endfunction

  // PBCH noise variance rounding. The serving cell's noise sum is forced to
  // values whose product with the scale has a fraction of exactly one half,
  // just above or below it, or reaches the field's top, and every packet's
  // field must equal the sum times 2913 / 2^22 (20 RBs) or 7282 / 2^22
  // (8 RBs), rounded half to even and saturated at 32767.
  localparam int NV_SUM_W = 26;
  localparam int NV_FRAC = 22;
  localparam longint NV_SUMS_20[8] = '{
      64'd2097152, 64'd6291456, 64'd3145728, 64'd2097151, 64'd44040192, 64'd47180521,
      64'd48234496, 64'd0
  };
  localparam longint NV_SUMS_8[6] = '{
      64'd1048576, 64'd3145728, 64'd5242880, 64'd1048577, 64'd18873505, 64'd18872929
  };
  bit nvar_forcing;
  logic [NV_SUM_W-1:0] nvar_forced;
  int nvar_next_20;
  int nvar_next_8;
  int nvar_late_squares;
  typedef struct {
    int sym;
    longint sum;
  } nvar_rec_t;
  nvar_rec_t nvar_log[$];

  // Pick the next forced sum at each PBCH symbol's last word and log the
  // stored symbols. A square that reaches the sum after the split at wait 6
  // would be lost to the packet.
  always @(posedge clk) begin
    if (nvar_forcing && rst_n && !srst) begin
      if (u_dut.u_pbch.p1_valid && u_dut.u_pbch.p1_last) begin
        nvar_rec_t r;
        r.sym = int'(u_dut.u_pbch.p1_sym);
        if (r.sym == 2) begin
          r.sum = NV_SUMS_8[nvar_next_8%6];
          nvar_next_8++;
        end else begin
          r.sum = NV_SUMS_20[nvar_next_20%8];
          nvar_next_20++;
        end
        nvar_forced = NV_SUM_W'(r.sum);
        if (u_dut.u_pbch.p1_store) nvar_log.push_back(r);
      end
      if (u_dut.u_pbch.sym_end && u_dut.u_pbch.sym_end_wait >= 3'd6 && u_dut.u_pbch.sq_p_valid)
        nvar_late_squares++;
    end
  end

  function automatic int nvar_field(input longint sum, input int sym);
    longint prod = sum * ((sym == 2) ? 64'd7282 : 64'd2913);
    longint q = prod >>> NV_FRAC;
    longint frac = prod - (q <<< NV_FRAC);
    longint half = 64'd1 <<< (NV_FRAC - 1);
    if (frac > half || (frac == half && q[0])) q++;
    return (q > 32767) ? 32767 : int'(q);
  endfunction

  task automatic pbch_nvar_run();
    int nocc;
    int ties = 0;
    nocc = (trials > NOCC_MAX) ? NOCC_MAX : trials;
    setup(0, 0, 0);
    nvar_log.delete();
    nvar_next_20 = 0;
    nvar_next_8 = 0;
    nvar_late_squares = 0;
    nvar_forced = '0;
    force u_dut.u_pbch.nv_sum = nvar_forced;
    nvar_forcing = 1'b1;
    connected_run(nocc, 0, 0, (1 << nocc) - 1, 20.0, 1, -12.0, 0);
    nvar_forcing = 1'b0;
    release u_dut.u_pbch.nv_sum;

    // Compare every packet with the symbol logged in its place
    if (pkt_log.size() != 3 * nocc) fail($sformatf("%0d PBCH packets, %0d expected", pkt_log.size(), 3 * nocc));
    if (nvar_log.size() != pkt_log.size())
      fail($sformatf("%0d stored PBCH symbols, %0d packets", nvar_log.size(), pkt_log.size()));
    if (nvar_late_squares != 0) fail($sformatf("%0d squares reached the noise sum after the split", nvar_late_squares));
    for (int i = 0; i < pkt_log.size() && i < nvar_log.size(); i++) begin
      int want = nvar_field(nvar_log[i].sum, nvar_log[i].sym);
      longint prod = nvar_log[i].sum * ((nvar_log[i].sym == 2) ? 64'd7282 : 64'd2913);
      if (pkt_log[i].user[8] || pkt_log[i].data.size() < 2) begin
        fail($sformatf("packet %0d aborted or empty", i));
        continue;
      end
      if (int'(pkt_log[i].data[0][51:48]) != nvar_log[i].sym)
        fail($sformatf("packet %0d of symbol %0d, symbol %0d logged", i, pkt_log[i].data[0][51:48],
                       nvar_log[i].sym));
      if (prod % (64'd1 <<< NV_FRAC) == (64'd1 <<< (NV_FRAC - 1))) ties++;
      for (int b = 1; b < pkt_log[i].data.size(); b += 2) begin
        int got = int'(pkt_log[i].data[b][62:48]);
        if (got != want) begin
          fail($sformatf("packet %0d symbol %0d beat %0d: noise variance %0d, sum %0d gives %0d", i,
                         nvar_log[i].sym, b, got, nvar_log[i].sum, want));
          break;
        end
        checks++;
      end
      $display("pbch_nvar: packet %0d symbol %0d sum %0d field %0d", i, nvar_log[i].sym,
               nvar_log[i].sum, want);
    end
    $display("pbch_nvar: %0d packets, %0d with a tie", pkt_log.size(), ties);
    if (ties == 0) fail("no tie was sent");
  endtask

endmodule
