// Control unit testbench


module tb_control;
  // Kept out of the root, so that the test program has files of its own
  /*verilator no_inline_module*/

  import control_model_pkg::*;
  import tb_control_pkg::*;

  `include "rfl_defs.vh"
  `include "rfl_regs.vh"
  `include "tb_seed.svh"

  localparam int WATCHDOG_CYCLES = 2_000_000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT inputs
  logic apb_psel = 0;
  logic apb_penable = 0;
  logic apb_pwrite = 0;
  logic [11:0] apb_paddr = 0;
  logic [31:0] apb_pwdata = 0;
  logic [3:0] apb_pstrb = 0;
  logic [2:0] apb_pprot = 0;
  logic che_wcoef_rvalid = 0;
  logic [11:0] che_wcoef_rdata = 0;
  logic [31:0] ing_time = 0;
  logic ing_overrun = 0;
  logic [31:0] ing_drops = 0;
  logic [31:0] ing_dc_est0 = 0;
  logic [31:0] ing_dc_est1 = 0;
  logic [31:0] ing_pwr0 = 0;
  logic [31:0] ing_pwr1 = 0;
  logic [15:0] ing_clip0 = 0;
  logic [15:0] ing_clip1 = 0;
  logic ing_pwr_ready = 0;
  logic sym_slot_start = 0;
  logic [9:0] sym_frame = 0;
  logic [4:0] sym_slot = 0;
  logic [3:0] sym_sym = 0;
  logic sym_sym_end = 0;
  logic [3:0] sym_end_sym = 0;
  logic [31:0] sym_slot_time = 0;
  logic sym_grid_run = 0;
  logic sym_grid_armed = 0;
  logic sym_grid_started = 0;
  logic sym_commit_take = 0;
  logic sym_carrier_take = 0;
  logic sym_mu = 0;
  logic [3:0] sym_slip_pending = 0;
  logic fft_drop = 0;
  logic fft_drop_ctx = 0;
  logic eq_job_done = 0;
  logic eq_job_ctx = 0;
  logic eq_job_aborted = 0;
  logic [15:0] eq_job_beats = 0;
  logic eq_out_idle = 1;
  logic [31:0] trk_freq = 0;
  logic [31:0] trk_drift = 0;
  logic [31:0] trk_time = 0;
  logic [31:0] trk_tdrift = 0;
  logic trk_hold = 0;
  logic trk_lost = 0;
  logic trk_unlock = 0;
  logic trk_locked = 0;
  logic [15:0] trk_slips = 0;
  logic trk_lost_ev = 0;
  logic trk_unlock_ev = 0;
  logic [3:0] pss_peak_valid = 0;
  logic [127:0] pss_peak_time = 0;
  logic [7:0] pss_peak_nid2 = 0;
  logic [127:0] pss_peak_ffo = 0;
  logic [127:0] ssb_res_ffo = 0;
  logic [63:0] pss_peak_metric = 0;
  logic pss_search_busy = 0;
  logic [3:0] ssb_res_detected = 0;
  logic [39:0] ssb_res_nid = 0;
  logic [11:0] ssb_res_index = 0;
  logic [3:0] ssb_res_half = 0;
  logic [127:0] ssb_res_hf_time = 0;
  logic [127:0] ssb_res_rsrp = 0;
  logic [63:0] ssb_res_sinr = 0;
  logic ssb_search_done = 0;
  logic [4:0] ssb_meas_valid = 0;
  logic [159:0] ssb_meas_time = 0;
  logic [159:0] ssb_meas_rsrp = 0;
  logic [79:0] ssb_meas_sinr = 0;
  logic [79:0] ssb_meas_count = 0;
  logic [4:0] ssb_meas_skipped = 0;
  logic ssb_meas_post = 0;
  logic ssb_skipped = 0;
  logic ssb_pbch_drop = 0;
  logic ssb_pbch_none = 0;
  logic ssb_pbch_none_ctx = 0;
  logic cs_final_done = 0;
  logic cs_final_ctx = 0;
  logic [1:0] cs_final_kind = 0;
  logic cs_out_idle = 1;
  logic pdc_none = 0;
  logic pdc_none_ctx = 0;
  logic [31:0] pdc_cs_beats = 0;

  // DUT outputs
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;
  wire ctl_srst;
  wire [3:0] ctl_ing_dc_shift;
  wire ctl_ing_dc_freeze;
  wire [2:0] ctl_ing_gain;
  wire [4:0] ctl_ing_pwr_log2;
  wire [31:0] ctl_ing_nco_freq;
  wire ctl_grid_start;
  wire [31:0] ctl_grid_time;
  wire [9:0] ctl_grid_frame;
  wire [4:0] ctl_grid_slot;
  wire ctl_act_mu;
  wire [6:0] ctl_act_win;
  wire [31:0] ctl_act_carrier_phase;
  wire [127:0] ctl_nbias;
  wire ctl_trk_freq_en;
  wire ctl_trk_time_en;
  wire ctl_trk_phase_en;
  wire [3:0] ctl_trk_kf_p;
  wire [3:0] ctl_trk_kf_i;
  wire [3:0] ctl_trk_kt_p;
  wire [3:0] ctl_trk_kt_i;
  wire [3:0] ctl_trk_kf_l;
  wire [3:0] ctl_trk_lock_th;
  wire [15:0] ctl_trk_hold;
  wire [15:0] ctl_trk_tlimit;
  wire ctl_ssb_mu;
  wire [1:0] ctl_ssb_case;
  wire ctl_ssb_l8;
  wire [15:0] ctl_ssb_shift;
  wire ctl_search_start;
  wire [23:0] ctl_search_len;
  wire [15:0] ctl_search_thresh;
  wire [7:0] ctl_search_spacing;
  wire [15:0] ctl_search_det;
  wire ctl_serv_en;
  wire [9:0] ctl_serv_nid;
  wire [2:0] ctl_serv_index;
  wire ctl_serv_hf;
  wire [2:0] ctl_serv_period;
  wire [3:0] ctl_ssb_share;
  wire [3:0] ctl_nbr_en;
  wire [39:0] ctl_nbr_nid;
  wire [63:0] ctl_nbr_offset;
  wire ctl_commit_req;
  wire [6:0] ctl_prog_win;
  wire ctl_carrier_req;
  wire ctl_prog_mu;
  wire ctl_slip_req;
  wire ctl_slip_late;
  wire ctl_slot_job;
  wire ctl_slot_ctx;
  wire [13:0] ctl_slot_need;
  wire [2*RFL_D_W-1:0] ctl_ctx_desc;
  wire [1:0] ctl_ctx_valid;
  wire [1:0] ctl_ctx_abort;
  wire ctl_job_start;
  wire ctl_job_ctx;
  wire ctl_attach;
  wire ctl_attach_ctx;
  wire ctl_attach_expire;
  wire ctl_attach_expire_ctx;
  wire ctl_wcoef_we;
  wire ctl_wcoef_re;
  wire [9:0] ctl_wcoef_addr;
  wire [11:0] ctl_wcoef_wdata;

  rfl_control dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_pprot            (apb_pprot),
      .apb_prdata           (apb_prdata),
      .apb_pready           (apb_pready),
      .apb_pslverr          (apb_pslverr),
      .irq                  (irq),
      .ctl_srst             (ctl_srst),
      .ctl_ing_dc_shift     (ctl_ing_dc_shift),
      .ctl_ing_dc_freeze    (ctl_ing_dc_freeze),
      .ctl_ing_gain         (ctl_ing_gain),
      .ctl_ing_pwr_log2     (ctl_ing_pwr_log2),
      .ctl_ing_nco_freq     (ctl_ing_nco_freq),
      .ctl_grid_start       (ctl_grid_start),
      .ctl_grid_time        (ctl_grid_time),
      .ctl_grid_frame       (ctl_grid_frame),
      .ctl_grid_slot        (ctl_grid_slot),
      .ctl_act_mu           (ctl_act_mu),
      .ctl_act_win          (ctl_act_win),
      .ctl_act_carrier_phase(ctl_act_carrier_phase),
      .ctl_nbias            (ctl_nbias),
      .ctl_commit_req       (ctl_commit_req),
      .ctl_prog_win         (ctl_prog_win),
      .ctl_carrier_req      (ctl_carrier_req),
      .ctl_prog_mu          (ctl_prog_mu),
      .ctl_slip_req         (ctl_slip_req),
      .ctl_slip_late        (ctl_slip_late),
      .ctl_slot_job         (ctl_slot_job),
      .ctl_slot_ctx         (ctl_slot_ctx),
      .ctl_slot_need        (ctl_slot_need),
      .ctl_ctx_desc         (ctl_ctx_desc),
      .ctl_ctx_valid        (ctl_ctx_valid),
      .ctl_ctx_abort        (ctl_ctx_abort),
      .ctl_job_start        (ctl_job_start),
      .ctl_job_ctx          (ctl_job_ctx),
      .ctl_attach           (ctl_attach),
      .ctl_attach_ctx       (ctl_attach_ctx),
      .ctl_attach_expire    (ctl_attach_expire),
      .ctl_attach_expire_ctx(ctl_attach_expire_ctx),
      .ctl_wcoef_we         (ctl_wcoef_we),
      .ctl_wcoef_re         (ctl_wcoef_re),
      .ctl_wcoef_addr       (ctl_wcoef_addr),
      .ctl_wcoef_wdata      (ctl_wcoef_wdata),
      .che_wcoef_rvalid     (che_wcoef_rvalid),
      .che_wcoef_rdata      (che_wcoef_rdata),
      .ing_time             (ing_time),
      .ing_overrun          (ing_overrun),
      .ing_drops            (ing_drops),
      .ing_dc_est0          (ing_dc_est0),
      .ing_dc_est1          (ing_dc_est1),
      .ing_pwr0             (ing_pwr0),
      .ing_pwr1             (ing_pwr1),
      .ing_clip0            (ing_clip0),
      .ing_clip1            (ing_clip1),
      .ing_pwr_ready        (ing_pwr_ready),
      .sym_slot_start       (sym_slot_start),
      .sym_frame            (sym_frame),
      .sym_slot             (sym_slot),
      .sym_sym              (sym_sym),
      .sym_sym_end          (sym_sym_end),
      .sym_end_sym          (sym_end_sym),
      .sym_slot_time        (sym_slot_time),
      .sym_grid_run         (sym_grid_run),
      .sym_grid_armed       (sym_grid_armed),
      .sym_grid_started     (sym_grid_started),
      .sym_commit_take      (sym_commit_take),
      .sym_carrier_take     (sym_carrier_take),
      .sym_mu               (sym_mu),
      .sym_slip_pending     (sym_slip_pending),
      .fft_drop             (fft_drop),
      .fft_drop_ctx         (fft_drop_ctx),
      .eq_job_done          (eq_job_done),
      .eq_job_ctx           (eq_job_ctx),
      .eq_job_aborted       (eq_job_aborted),
      .eq_job_beats         (eq_job_beats),
      .eq_out_idle          (eq_out_idle),
      .ctl_trk_freq_en      (ctl_trk_freq_en),
      .ctl_trk_time_en      (ctl_trk_time_en),
      .ctl_trk_phase_en     (ctl_trk_phase_en),
      .ctl_trk_kf_p         (ctl_trk_kf_p),
      .ctl_trk_kf_i         (ctl_trk_kf_i),
      .ctl_trk_kt_p         (ctl_trk_kt_p),
      .ctl_trk_kt_i         (ctl_trk_kt_i),
      .ctl_trk_kf_l         (ctl_trk_kf_l),
      .ctl_trk_lock_th      (ctl_trk_lock_th),
      .ctl_trk_hold         (ctl_trk_hold),
      .ctl_trk_tlimit       (ctl_trk_tlimit),
      .trk_freq             (trk_freq),
      .trk_drift            (trk_drift),
      .trk_time             (trk_time),
      .trk_tdrift           (trk_tdrift),
      .trk_hold             (trk_hold),
      .trk_lost             (trk_lost),
      .trk_unlock           (trk_unlock),
      .trk_locked           (trk_locked),
      .trk_slips            (trk_slips),
      .trk_lost_ev          (trk_lost_ev),
      .trk_unlock_ev        (trk_unlock_ev),
      .ctl_ssb_mu           (ctl_ssb_mu),
      .ctl_ssb_case         (ctl_ssb_case),
      .ctl_ssb_l8           (ctl_ssb_l8),
      .ctl_ssb_shift        (ctl_ssb_shift),
      .ctl_search_start     (ctl_search_start),
      .ctl_search_len       (ctl_search_len),
      .ctl_search_thresh    (ctl_search_thresh),
      .ctl_search_spacing   (ctl_search_spacing),
      .ctl_search_det       (ctl_search_det),
      .ctl_serv_en          (ctl_serv_en),
      .ctl_serv_nid         (ctl_serv_nid),
      .ctl_serv_index       (ctl_serv_index),
      .ctl_serv_hf          (ctl_serv_hf),
      .ctl_serv_period      (ctl_serv_period),
      .ctl_ssb_share        (ctl_ssb_share),
      .ctl_nbr_en           (ctl_nbr_en),
      .ctl_nbr_nid          (ctl_nbr_nid),
      .ctl_nbr_offset       (ctl_nbr_offset),
      .pss_peak_valid       (pss_peak_valid),
      .pss_peak_time        (pss_peak_time),
      .pss_peak_nid2        (pss_peak_nid2),
      .pss_peak_ffo         (pss_peak_ffo),
      .ssb_res_ffo          (ssb_res_ffo),
      .pss_peak_metric      (pss_peak_metric),
      .pss_search_busy      (pss_search_busy),
      .ssb_res_detected     (ssb_res_detected),
      .ssb_res_nid          (ssb_res_nid),
      .ssb_res_index        (ssb_res_index),
      .ssb_res_half         (ssb_res_half),
      .ssb_res_hf_time      (ssb_res_hf_time),
      .ssb_res_rsrp         (ssb_res_rsrp),
      .ssb_res_sinr         (ssb_res_sinr),
      .ssb_search_done      (ssb_search_done),
      .ssb_meas_valid       (ssb_meas_valid),
      .ssb_meas_time        (ssb_meas_time),
      .ssb_meas_rsrp        (ssb_meas_rsrp),
      .ssb_meas_sinr        (ssb_meas_sinr),
      .ssb_meas_count       (ssb_meas_count),
      .ssb_meas_skipped     (ssb_meas_skipped),
      .ssb_meas_post        (ssb_meas_post),
      .ssb_skipped          (ssb_skipped),
      .ssb_pbch_drop        (ssb_pbch_drop),
      .ssb_pbch_none        (ssb_pbch_none),
      .ssb_pbch_none_ctx    (ssb_pbch_none_ctx),
      .cs_final_done        (cs_final_done),
      .cs_final_ctx         (cs_final_ctx),
      .cs_final_kind        (cs_final_kind),
      .cs_out_idle          (cs_out_idle),
      .pdc_none             (pdc_none),
      .pdc_none_ctx         (pdc_none_ctx),
      .pdc_cs_beats         (pdc_cs_beats)
  );

  control_model model;

  // Run state
  string test_name;
  int seed;
  longint cyc = 0;
  int hw_reset_req = 0;
  int n_slot_starts = 0;

  // ---------------------------------------------------------------------
  // Environment: symbol grid
  // ---------------------------------------------------------------------
  int sym_len = 20;
  bit g_run = 0;
  bit g_armed = 0;
  int g_arm_delay = 0;
  int g_arm_min = 2;
  int g_arm_max = 40;
  bit [9:0] g_arm_frame;
  bit [4:0] g_arm_slot;
  bit [9:0] g_frame = 0;
  bit [4:0] g_slot = 0;
  int g_sym = 0;
  int g_cnt = 0;
  int g_len = 20;
  bit g_mu = 0;
  int g_slip = 0;
  bit g_start_next = 0;
  bit g_started_next = 0;
  longint g_sample = 0;

  function automatic int g_slots(bit mu);
    return mu ? 20 : 10;
  endfunction

  // The next slot begins a subframe of the running numerology
  function automatic bit g_next_subframe();
    int next_slot = int'(g_slot) + 1;
    if (next_slot >= g_slots(g_mu)) next_slot = 0;
    return next_slot % (1 << g_mu) == 0;
  endfunction

  // This step's update ends the slot, as the symbol timing unit's first sample
  // of the next slot does
  function automatic bit g_slot_ends();
    if (!rst_n || !g_run || g_start_next || ctl_srst || ctl_grid_start) return 0;
    if (g_armed && g_arm_delay <= 1) return 0;
    return g_sym == 13 && g_cnt == g_len - 1;
  endfunction

  // Steps until the next slot start is driven (1 = the next step)
  function automatic int g_to_slot_start();
    int n;
    if (!g_run) return -1;
    if (g_start_next) return 1;
    n = (g_len - g_cnt) + (13 - g_sym) * sym_len;
    return n + 1;
  endfunction

  // Steps until the end of symbol s of the current slot is driven
  function automatic int g_to_sym_end(int s);
    if (!g_run || g_sym > s) return -1;
    return (g_len - 1 - g_cnt) + (s - g_sym) * sym_len + 1 + (g_start_next ? 1 : 0);
  endfunction

  function automatic void grid_drive();
    sym_slot_start   = g_run && g_start_next;
    sym_grid_started = g_started_next;
    sym_carrier_take = g_slot_ends() && g_next_subframe() && ctl_carrier_req;
    sym_commit_take  = g_slot_ends() && ctl_commit_req;
    sym_grid_run     = g_run;
    sym_grid_armed   = g_armed;
    sym_frame        = g_frame;
    sym_slot         = g_slot;
    sym_sym          = 4'(g_sym);
    sym_sym_end      = g_run && !g_start_next && (g_cnt == g_len - 1);
    sym_end_sym      = 4'(g_sym);
    sym_mu           = g_mu;
    sym_slip_pending = 4'(g_slip);
    if (sym_slot_start) sym_slot_time = 32'(g_sample);
  endfunction

  function automatic void grid_update();
    int subframe;
    bit [4:0] next_slot;
    bit [9:0] next_frame;
    g_sample += 1;
    g_started_next = 0;
    if (ctl_srst) begin
      g_run = 0;
      g_armed = 0;
      g_slip = 0;
      g_start_next = 0;
      return;
    end
    if (ctl_slip_req) begin
      if (ctl_slip_late && g_slip < 7) g_slip++;
      if (!ctl_slip_late && g_slip > -7) g_slip--;
    end
    if (ctl_grid_start) begin
      g_armed = 1;
      g_arm_delay = $urandom_range(g_arm_max, g_arm_min);
      g_arm_frame = ctl_grid_frame;
      g_arm_slot = ctl_grid_slot;
    end else if (g_armed) begin
      g_arm_delay--;
      if (g_arm_delay <= 0) begin
        g_armed = 0;
        g_run = 1;
        g_started_next = 1;
        g_mu = ctl_act_mu;
        g_frame = g_arm_frame;
        g_slot = g_arm_slot;
        g_sym = 0;
        g_cnt = 0;
        g_len = sym_len;
        g_start_next = 1;
        return;
      end
    end
    if (!g_run) return;
    if (g_start_next) begin
      g_start_next = 0;
      return;
    end
    g_cnt++;
    if (g_cnt < g_len) return;
    g_cnt = 0;
    g_sym++;
    g_len = sym_len;
    if (g_slip != 0 && g_sym < 14) begin
      g_len = sym_len + (g_slip > 0 ? 1 : -1);
      g_slip += (g_slip > 0) ? -1 : 1;
    end
    if (g_sym < 14) return;

    // Next slot, renumbered with the MU sampled in the carrier take cycle
    g_sym = 0;
    next_slot = g_slot + 1;
    next_frame = g_frame;
    if (int'(next_slot) >= g_slots(g_mu)) begin
      next_slot = 0;
      next_frame = g_frame + 1;
    end
    if (sym_carrier_take) begin
      subframe = int'(next_slot) >> g_mu;
      next_slot = 5'(subframe << ctl_prog_mu);
      g_mu = ctl_prog_mu;
    end
    g_slot = next_slot;
    g_frame = next_frame;
    g_start_next = 1;
  endfunction

  // ---------------------------------------------------------------------
  // Environment: equalizer, FFT drops, coefficient store, ingress
  // ---------------------------------------------------------------------
  bit eq_auto = 1;
  int eq_min = 30;
  int eq_max = 600;
  longint eq_due[2] = '{-1, -1};
  bit eq_due_abort[2];
  longint eq_sched_cycle[$];
  bit eq_sched_ctx[$];
  bit eq_sched_abort[$];
  int drop_rate = 0;
  longint drop_sched_cycle[$];
  bit drop_sched_ctx[$];
  int pulse_rate = 0;
  longint ovr_sched_cycle[$];
  int idle_low = 0;
  int coef_lat_min = 1;
  int coef_lat_max = 5;
  bit [11:0] coef_ram[768];
  longint coef_due = -1;
  bit [9:0] coef_raddr;
  bit eq_sent[2];
  bit pbch_auto = 1;
  int pbch_min = 20;
  int pbch_max = 900;
  longint pbch_due[2] = '{-1, -1};
  bit pbch_sent[2];
  longint pbch_sched_cycle[$];
  bit pbch_sched_ctx[$];
  int pbch_sched_kind[$];
  bit pdcch_auto = 1;
  bit pdc_beats_auto = 1;
  int pdcch_min = 20;
  int pdcch_max = 1200;
  longint pdcch_due[2] = '{-1, -1};
  bit pdcch_sent[2];
  int cs_idle_low = 0;
  bit search_busy = 0;
  longint search_due = -1;
  int search_min = 5;
  int search_max = 400;
  int result_rate = 8;
  longint strobe_sched_cycle[$];
  int strobe_sched_bit[$];

  localparam int PBCH_FINAL = 0;
  localparam int PBCH_NONE = 1;
  localparam int PDCCH0_FINAL = 2;
  localparam int PDCCH1_FINAL = 3;
  localparam int PDCCH_NONE = 4;

  function automatic bit [RFL_D_W-1:0] dut_desc(int c);
    return ctl_ctx_desc[c*RFL_D_W+:RFL_D_W];
  endfunction

  function automatic void env_drive();
    int k;
    eq_job_done = 0;
    eq_job_ctx = 0;
    eq_job_aborted = 0;
    eq_job_beats = 0;
    fft_drop = 0;
    fft_drop_ctx = 0;
    cs_final_done = 0;
    cs_final_ctx = 0;
    cs_final_kind = 0;
    ssb_pbch_none = 0;
    ssb_pbch_none_ctx = 0;
    pdc_none = 0;
    pdc_none_ctx = 0;
    ssb_search_done = 0;
    ssb_meas_post = 0;
    ssb_skipped = 0;
    ssb_pbch_drop = 0;
    trk_lost_ev = 0;
    trk_unlock_ev = 0;
    ing_overrun = 0;
    ing_pwr_ready = 0;
    che_wcoef_rvalid = 0;

    // Scheduled equalizer completions take priority
    for (k = 0; k < eq_sched_cycle.size(); k++) begin
      if (eq_sched_cycle[k] == cyc) begin
        eq_job_done = 1;
        eq_job_ctx = eq_sched_ctx[k];
        eq_job_aborted = eq_sched_abort[k];
        eq_job_beats = 16'($urandom);
        eq_sent[eq_sched_ctx[k]] = 1;
        eq_sched_cycle.delete(k);
        eq_sched_ctx.delete(k);
        eq_sched_abort.delete(k);
        break;
      end
    end
    if (!eq_job_done && eq_auto) begin
      for (int c = 0; c < 2; c++) begin
        if (!eq_job_done && eq_due[c] >= 0 && eq_due[c] <= cyc) begin
          eq_job_done = 1;
          eq_job_ctx = c[0];
          eq_job_aborted = eq_due_abort[c];
          eq_job_beats = 16'($urandom);
          eq_due[c] = -1;
          eq_sent[c] = 1;
        end
      end
    end

    // FFT drops
    for (k = 0; k < drop_sched_cycle.size(); k++) begin
      if (drop_sched_cycle[k] == cyc) begin
        fft_drop = 1;
        fft_drop_ctx = drop_sched_ctx[k];
        drop_sched_cycle.delete(k);
        drop_sched_ctx.delete(k);
        break;
      end
    end
    if (!fft_drop && drop_rate > 0 && $urandom_range(drop_rate - 1, 0) == 0) begin
      k = $urandom_range(1, 0);
      if (ctl_ctx_valid[k] && !ctl_ctx_abort[k] && (dut_desc(k)[RFL_D_PDSCH_BIT]
          || dut_desc(k)[RFL_D_PDCCH0_BIT] || dut_desc(k)[RFL_D_PDCCH1_BIT])) begin
        fft_drop = 1;
        fft_drop_ctx = k[0];
      end
    end

    // Ingress figures and event pulses
    ing_time = 32'(g_sample);
    if ($urandom_range(7, 0) == 0) begin
      ing_drops = $urandom;
      ing_dc_est0 = $urandom;
      ing_dc_est1 = $urandom;
      ing_pwr0 = $urandom;
      ing_pwr1 = $urandom;
      ing_clip0 = 16'($urandom);
      ing_clip1 = 16'($urandom);
    end
    foreach (ovr_sched_cycle[i]) if (ovr_sched_cycle[i] == cyc) ing_overrun = 1;
    if (pulse_rate > 0) begin
      if ($urandom_range(pulse_rate - 1, 0) == 0) ing_overrun = 1;
      if ($urandom_range(pulse_rate - 1, 0) == 0) ing_pwr_ready = 1;
    end

    // PBCH ends, scheduled ones first
    for (k = pbch_sched_cycle.size() - 1; k >= 0; k--) begin
      if (pbch_sched_cycle[k] == cyc) begin
        pbch_drive(pbch_sched_ctx[k], pbch_sched_kind[k]);
        pbch_sched_cycle.delete(k);
        pbch_sched_ctx.delete(k);
        pbch_sched_kind.delete(k);
      end
    end
    if (pbch_auto) begin
      for (int c = 0; c < 2; c++) begin
        if (pbch_due[c] >= 0 && pbch_due[c] <= cyc && !cs_final_done && !ssb_pbch_none) begin
          pbch_drive(c[0], $urandom_range(1, 0) ? PBCH_FINAL : PBCH_NONE);
          pbch_due[c] = -1;
          pbch_sent[c] = 1;
        end
      end
    end

    // PDCCH output of jobs with a PDCCH flag: a final packet of either kind,
    // or the end without one that follows an abort
    if (pdcch_auto) begin
      for (int c = 0; c < 2; c++) begin
        if (pdcch_due[c] >= 0 && pdcch_due[c] <= cyc && !cs_final_done && !pdc_none) begin
          if (ctl_ctx_abort[c] && $urandom_range(1, 0)) begin
            pbch_drive(c[0], PDCCH_NONE);
          end else begin
            pbch_drive(c[0], $urandom_range(1, 0) ? PDCCH0_FINAL : PDCCH1_FINAL);
          end
          pdcch_due[c] = -1;
          pdcch_sent[c] = 1;
        end
      end
    end
    if (pdc_beats_auto && $urandom_range(15, 0) == 0) pdc_cs_beats = $urandom;

    // PDCCH finals and ends at random, which control ignores unless the
    // context waits for one
    if (pulse_rate > 0 && !cs_final_done && $urandom_range(pulse_rate - 1, 0) == 0) begin
      pbch_drive(1'($urandom), $urandom_range(1, 0) ? PDCCH0_FINAL : PDCCH1_FINAL);
    end
    if (pulse_rate > 0 && !pdc_none && $urandom_range(pulse_rate - 1, 0) == 0) begin
      pbch_drive(1'($urandom), PDCCH_NONE);
    end
    if (pulse_rate > 0 && !ssb_pbch_none && $urandom_range(pulse_rate - 1, 0) == 0) begin
      k = $urandom_range(1, 0);
      if (!ctl_ctx_valid[k]) pbch_drive(k[0], PBCH_NONE);
    end

    // SSB path and tracking results
    if (result_rate > 0 && $urandom_range(result_rate - 1, 0) == 0) begin
      trk_freq = $urandom;
      trk_drift = $urandom;
      trk_time = $urandom;
      trk_tdrift = $urandom;
      {trk_hold, trk_lost, trk_unlock, trk_locked} = 4'($urandom);
      trk_slips = 16'($urandom);
      pss_peak_valid = 4'($urandom);
      for (int i = 0; i < 4; i++) begin
        pss_peak_time[32*i+:32] = $urandom;
        pss_peak_ffo[32*i+:32] = $urandom;
        ssb_res_ffo[32*i+:32] = $urandom;
        ssb_res_hf_time[32*i+:32] = $urandom;
        ssb_res_rsrp[32*i+:32] = $urandom;
      end
      pss_peak_nid2 = 8'($urandom);
      pss_peak_metric = {$urandom, $urandom};
      ssb_res_detected = 4'($urandom);
      ssb_res_nid = {8'($urandom), $urandom};
      ssb_res_index = 12'($urandom);
      ssb_res_half = 4'($urandom);
      ssb_res_sinr = {$urandom, $urandom};
      ssb_meas_valid = 5'($urandom);
      for (int i = 0; i < 5; i++) begin
        ssb_meas_time[32*i+:32] = $urandom;
        ssb_meas_rsrp[32*i+:32] = $urandom;
        ssb_meas_sinr[16*i+:16] = 16'($urandom);
        ssb_meas_count[16*i+:16] = 16'($urandom);
      end
      ssb_meas_skipped = 5'($urandom);
    end
    if (pulse_rate > 0) begin
      if ($urandom_range(pulse_rate - 1, 0) == 0) ssb_meas_post = 1;
      if ($urandom_range(pulse_rate - 1, 0) == 0) ssb_skipped = 1;
      if ($urandom_range(pulse_rate - 1, 0) == 0) ssb_pbch_drop = 1;
      if ($urandom_range(pulse_rate - 1, 0) == 0) trk_lost_ev = 1;
      if ($urandom_range(pulse_rate - 1, 0) == 0) trk_unlock_ev = 1;
    end

    // Search unit
    pss_search_busy = search_busy;
    if (search_due >= 0 && search_due == cyc) begin
      ssb_search_done = 1;
      search_due = -1;
    end

    // Scheduled event strobes of the SSB path and tracking
    foreach (strobe_sched_cycle[i]) begin
      if (strobe_sched_cycle[i] == cyc) begin
        case (strobe_sched_bit[i])
          RFL_EV_SEARCH_DONE: begin
            ssb_search_done = 1;
            search_due = -1;
          end
          RFL_EV_SSB_MEAS: ssb_meas_post = 1;
          RFL_EV_SSB_SKIPPED: ssb_skipped = 1;
          RFL_EV_PBCH_DROP: ssb_pbch_drop = 1;
          RFL_EV_TRACK_LOST: trk_lost_ev = 1;
          default: trk_unlock_ev = 1;
        endcase
      end
    end

    // Output stage idle flags
    if (idle_low > 0) begin
      eq_out_idle = 0;
      idle_low--;
    end else begin
      eq_out_idle = 1;
    end
    if (cs_idle_low > 0) begin
      cs_out_idle = 0;
      cs_idle_low--;
    end else begin
      cs_out_idle = 1;
    end

    // Coefficient store reads
    if (coef_due >= 0 && coef_due == cyc) begin
      che_wcoef_rvalid = 1;
      che_wcoef_rdata = coef_ram[coef_raddr];
      coef_due = -1;
    end else begin
      che_wcoef_rdata = 12'($urandom);
    end
  endfunction

  // Drive one PBCH end or PDCCH final on the control-stream inputs
  function automatic void pbch_drive(bit ctx, int kind);
    if (kind == PBCH_NONE) begin
      ssb_pbch_none = 1;
      ssb_pbch_none_ctx = ctx;
    end else if (kind == PDCCH_NONE) begin
      pdc_none = 1;
      pdc_none_ctx = ctx;
    end else begin
      cs_final_done = 1;
      cs_final_ctx = ctx;
      cs_final_kind = (kind == PBCH_FINAL) ? 2'd2 : (kind == PDCCH0_FINAL ? 2'd0 : 2'd1);
    end
  endfunction

  function automatic void env_update();
    bit [RFL_D_W-1:0] d;
    if (ctl_wcoef_we) coef_ram[ctl_wcoef_addr] = ctl_wcoef_wdata;
    if (ctl_wcoef_re) begin
      coef_raddr = ctl_wcoef_addr;
      coef_due = cyc + $urandom_range(coef_lat_max, coef_lat_min);
    end

    // Equalizer: attached jobs end after a while, aborted ones soon
    for (int c = 0; c < 2; c++) begin
      d = dut_desc(c);
      if (!ctl_ctx_valid[c] || ctl_srst) begin
        eq_due[c] = -1;
        eq_sent[c] = 0;
      end else if (d[RFL_D_PDSCH_BIT] && !d[RFL_D_PENDING_BIT] && !eq_sent[c]) begin
        if (ctl_ctx_abort[c] && !eq_due_abort[c]) begin
          eq_due[c] = cyc + $urandom_range(40, 2);
          eq_due_abort[c] = 1;
        end else if (eq_due[c] < 0) begin
          eq_due[c] = cyc + $urandom_range(eq_max, eq_min);
          eq_due_abort[c] = ctl_ctx_abort[c];
        end
      end
    end

    // PBCH output of jobs with the flag, once per job
    for (int c = 0; c < 2; c++) begin
      d = dut_desc(c);
      if (!ctl_ctx_valid[c] || ctl_srst) begin
        pbch_due[c] = -1;
        pbch_sent[c] = 0;
      end else if (d[RFL_D_PBCH_BIT] && !pbch_sent[c] && pbch_due[c] < 0) begin
        pbch_due[c] = cyc + $urandom_range(pbch_max, pbch_min);
      end
    end

    // PDCCH output of jobs with a flag, once per job
    for (int c = 0; c < 2; c++) begin
      d = dut_desc(c);
      if (!ctl_ctx_valid[c] || ctl_srst) begin
        pdcch_due[c] = -1;
        pdcch_sent[c] = 0;
      end else if ((d[RFL_D_PDCCH0_BIT] || d[RFL_D_PDCCH1_BIT]) && !pdcch_sent[c]
                   && pdcch_due[c] < 0) begin
        pdcch_due[c] = cyc + $urandom_range(pdcch_max, pdcch_min);
      end
    end

    // Search unit busy from the start pulse to its end
    if (ctl_srst) begin
      search_busy = 0;
      search_due = -1;
    end else if (ctl_search_start) begin
      search_busy = 1;
      search_due = cyc + $urandom_range(search_max, search_min);
    end else if (ssb_search_done) begin
      search_busy = 0;
    end
    grid_update();
  endfunction

  // ---------------------------------------------------------------------
  // APB driver: one request at a time, served by the cycle engine
  // ---------------------------------------------------------------------
  bit req_busy = 0;
  bit [31:0] req_rdata;
  bit req_err;
  int req_wait;
  event apb_done;
  bit last_done;
  bit [31:0] last_rdata;
  bit last_err;
  int last_wait;
  bit last_slot_start;
  longint last_done_cyc = -1;
  longint slot_start_cyc = -1;
  bit last_sym_end4;
  bit last_search_done;
  int n_search_done = 0;

  function automatic void apb_drive();
    apb_pprot = 3'($urandom);
    if (req_busy && apb_psel && !apb_penable) begin
      apb_penable = 1;
    end else if (req_busy && apb_psel) begin
      // access continues until PREADY
    end else if (apb_queue::size() > 0) begin
      apb_req_t r = apb_queue::pop();
      req_busy = 1;
      req_wait = 0;
      apb_psel = 1;
      apb_penable = 0;
      apb_pwrite = r.write;
      apb_paddr = r.addr;
      apb_pwdata = r.write ? r.data : $urandom;
      apb_pstrb = r.write ? r.strb : 4'($urandom);
    end else begin
      apb_psel = 0;
      apb_penable = 0;
      apb_pwrite = 1'($urandom);
      apb_paddr = 12'($urandom);
      apb_pwdata = $urandom;
      apb_pstrb = 4'($urandom);
    end
  endfunction

  // ---------------------------------------------------------------------
  // Comparison
  // ---------------------------------------------------------------------
  function automatic void chk(string what, logic [63:0] got, logic [63:0] exp);
    tb_check::equal(what, got, exp);
  endfunction

  function automatic void compare(ctl_out_t o);
    tb_check::equal("apb_pready", apb_pready, o.pready);
    tb_check::equal("apb_pslverr", apb_pslverr, o.pslverr);
    tb_check::equal("apb_prdata", apb_prdata, o.prdata);
    tb_check::equal("irq", irq, o.irq);
    tb_check::equal("ctl_srst", ctl_srst, o.srst);
    tb_check::equal("ctl_ing_dc_shift", ctl_ing_dc_shift, o.dc_shift);
    tb_check::equal("ctl_ing_dc_freeze", ctl_ing_dc_freeze, o.dc_freeze);
    tb_check::equal("ctl_ing_gain", ctl_ing_gain, o.gain);
    tb_check::equal("ctl_ing_pwr_log2", ctl_ing_pwr_log2, o.pwr_log2);
    tb_check::equal("ctl_ing_nco_freq", ctl_ing_nco_freq, o.nco);
    tb_check::equal("ctl_grid_start", ctl_grid_start, o.grid_start);
    tb_check::equal("ctl_grid_time", ctl_grid_time, o.grid_time);
    tb_check::equal("ctl_grid_frame", ctl_grid_frame, o.grid_frame);
    tb_check::equal("ctl_grid_slot", ctl_grid_slot, o.grid_slot);
    tb_check::equal("ctl_act_mu", ctl_act_mu, o.act_mu);
    tb_check::equal("ctl_act_win", ctl_act_win, o.act_win);
    tb_check::equal("ctl_act_carrier_phase", ctl_act_carrier_phase, o.act_cphase);
    tb_check::equal_wide("ctl_nbias", 512'(ctl_nbias), 512'(o.nbias));
    tb_check::equal("ctl_trk_freq_en", ctl_trk_freq_en, o.trk_freq_en);
    tb_check::equal("ctl_trk_time_en", ctl_trk_time_en, o.trk_time_en);
    tb_check::equal("ctl_trk_phase_en", ctl_trk_phase_en, o.trk_phase_en);
    tb_check::equal("ctl_trk_kf_p", ctl_trk_kf_p, o.trk_kf_p);
    tb_check::equal("ctl_trk_kf_i", ctl_trk_kf_i, o.trk_kf_i);
    tb_check::equal("ctl_trk_kt_p", ctl_trk_kt_p, o.trk_kt_p);
    tb_check::equal("ctl_trk_kt_i", ctl_trk_kt_i, o.trk_kt_i);
    tb_check::equal("ctl_trk_kf_l", ctl_trk_kf_l, o.trk_kf_l);
    tb_check::equal("ctl_trk_lock_th", ctl_trk_lock_th, o.trk_lock_th);
    tb_check::equal("ctl_trk_hold", ctl_trk_hold, o.trk_hold);
    tb_check::equal("ctl_trk_tlimit", ctl_trk_tlimit, o.trk_tlimit);
    tb_check::equal("ctl_ssb_mu", ctl_ssb_mu, o.ssb_mu);
    tb_check::equal("ctl_ssb_case", ctl_ssb_case, o.ssb_case);
    tb_check::equal("ctl_ssb_l8", ctl_ssb_l8, o.ssb_l8);
    tb_check::equal("ctl_ssb_shift", ctl_ssb_shift, o.ssb_shift);
    tb_check::equal("ctl_search_start", ctl_search_start, o.search_start);
    tb_check::equal("ctl_search_len", ctl_search_len, o.search_len);
    tb_check::equal("ctl_search_thresh", ctl_search_thresh, o.search_thresh);
    tb_check::equal("ctl_search_spacing", ctl_search_spacing, o.search_spacing);
    tb_check::equal("ctl_search_det", ctl_search_det, o.search_det);
    tb_check::equal("ctl_serv_en", ctl_serv_en, o.serv_en);
    tb_check::equal("ctl_serv_nid", ctl_serv_nid, o.serv_nid);
    tb_check::equal("ctl_serv_index", ctl_serv_index, o.serv_index);
    tb_check::equal("ctl_serv_hf", ctl_serv_hf, o.serv_hf);
    tb_check::equal("ctl_serv_period", ctl_serv_period, o.serv_period);
    tb_check::equal("ctl_ssb_share", ctl_ssb_share, o.ssb_share);
    tb_check::equal("ctl_nbr_en", ctl_nbr_en, o.nbr_en);
    tb_check::equal("ctl_nbr_nid", ctl_nbr_nid, o.nbr_nid);
    tb_check::equal("ctl_nbr_offset", ctl_nbr_offset, o.nbr_offset);
    tb_check::equal("ctl_commit_req", ctl_commit_req, o.commit_req);
    tb_check::equal("ctl_prog_win", ctl_prog_win, o.prog_win);
    tb_check::equal("ctl_carrier_req", ctl_carrier_req, o.carrier_req);
    tb_check::equal("ctl_prog_mu", ctl_prog_mu, o.prog_mu);
    tb_check::equal("ctl_slip_req", ctl_slip_req, o.slip_req);
    if (o.slip_req) tb_check::equal("ctl_slip_late", ctl_slip_late, o.slip_late);
    tb_check::equal("ctl_slot_job", ctl_slot_job, o.slot_job);
    if (o.slot_job) tb_check::equal("ctl_slot_ctx", ctl_slot_ctx, o.slot_ctx);
    tb_check::equal("ctl_slot_need", ctl_slot_need, o.slot_need);
    tb_check::equal("ctl_ctx_valid", ctl_ctx_valid, o.ctx_valid);
    tb_check::equal("ctl_ctx_abort", ctl_ctx_abort, o.ctx_abort);
    for (int c = 0; c < 2; c++) begin
      if (o.ctx_valid[c]) tb_check::equal_wide("ctl_ctx_desc", 512'(dut_desc(c)), 512'(o.ctx_desc[c]));
    end
    tb_check::equal("ctl_job_start", ctl_job_start, o.job_start);
    if (o.job_start) tb_check::equal("ctl_job_ctx", ctl_job_ctx, o.job_ctx);
    tb_check::equal("ctl_attach", ctl_attach, o.attach);
    if (o.attach) tb_check::equal("ctl_attach_ctx", ctl_attach_ctx, o.attach_ctx);
    tb_check::equal("ctl_attach_expire", ctl_attach_expire, o.expire);
    if (o.expire) tb_check::equal("ctl_attach_expire_ctx", ctl_attach_expire_ctx, o.expire_ctx);
    tb_check::equal("ctl_wcoef_we", ctl_wcoef_we, o.wcoef_we);
    tb_check::equal("ctl_wcoef_re", ctl_wcoef_re, o.wcoef_re);
    if (o.wcoef_we || o.wcoef_re) tb_check::equal("ctl_wcoef_addr", ctl_wcoef_addr, o.wcoef_addr);
    if (o.wcoef_we) tb_check::equal("ctl_wcoef_wdata", ctl_wcoef_wdata, o.wcoef_wdata);
  endfunction

  function automatic ctl_in_t sample_inputs();
    ctl_in_t in;
    in.rst_n = rst_n;
    in.psel = apb_psel;
    in.penable = apb_penable;
    in.pwrite = apb_pwrite;
    in.paddr = apb_paddr;
    in.pwdata = apb_pwdata;
    in.pstrb = apb_pstrb;
    in.coef_rvalid = che_wcoef_rvalid;
    in.coef_rdata = che_wcoef_rdata;
    in.ing_time = ing_time;
    in.ing_overrun = ing_overrun;
    in.ing_drops = ing_drops;
    in.ing_dc_est0 = ing_dc_est0;
    in.ing_dc_est1 = ing_dc_est1;
    in.ing_pwr0 = ing_pwr0;
    in.ing_pwr1 = ing_pwr1;
    in.ing_clip0 = ing_clip0;
    in.ing_clip1 = ing_clip1;
    in.ing_pwr_ready = ing_pwr_ready;
    in.slot_start = sym_slot_start;
    in.frame = sym_frame;
    in.slot = sym_slot;
    in.sym = sym_sym;
    in.sym_end = sym_sym_end;
    in.end_sym = sym_end_sym;
    in.slot_time = sym_slot_time;
    in.grid_run = sym_grid_run;
    in.grid_armed = sym_grid_armed;
    in.grid_started = sym_grid_started;
    in.commit_take = sym_commit_take;
    in.carrier_take = sym_carrier_take;
    in.slip_pending = sym_slip_pending;
    in.fft_drop = fft_drop;
    in.fft_drop_ctx = fft_drop_ctx;
    in.eq_done = eq_job_done;
    in.eq_ctx = eq_job_ctx;
    in.eq_aborted = eq_job_aborted;
    in.eq_beats = eq_job_beats;
    in.eq_idle = eq_out_idle;
    in.trk_freq = trk_freq;
    in.trk_drift = trk_drift;
    in.trk_time = trk_time;
    in.trk_tdrift = trk_tdrift;
    in.trk_hold = trk_hold;
    in.trk_lost = trk_lost;
    in.trk_unlock = trk_unlock;
    in.trk_locked = trk_locked;
    in.trk_slips = trk_slips;
    in.trk_lost_ev = trk_lost_ev;
    in.trk_unlock_ev = trk_unlock_ev;
    in.peak_valid = pss_peak_valid;
    in.peak_time = pss_peak_time;
    in.peak_nid2 = pss_peak_nid2;
    in.peak_ffo = pss_peak_ffo;
    in.res_ffo = ssb_res_ffo;
    in.peak_metric = pss_peak_metric;
    in.res_detected = ssb_res_detected;
    in.res_nid = ssb_res_nid;
    in.res_index = ssb_res_index;
    in.res_half = ssb_res_half;
    in.res_hf_time = ssb_res_hf_time;
    in.res_rsrp = ssb_res_rsrp;
    in.res_sinr = ssb_res_sinr;
    in.search_done = ssb_search_done;
    in.meas_valid = ssb_meas_valid;
    in.meas_time = ssb_meas_time;
    in.meas_rsrp = ssb_meas_rsrp;
    in.meas_sinr = ssb_meas_sinr;
    in.meas_count = ssb_meas_count;
    in.meas_skipped = ssb_meas_skipped;
    in.meas_post = ssb_meas_post;
    in.ssb_skipped = ssb_skipped;
    in.pbch_drop = ssb_pbch_drop;
    in.pbch_none = ssb_pbch_none;
    in.pbch_none_ctx = ssb_pbch_none_ctx;
    in.cs_final_done = cs_final_done;
    in.cs_final_ctx = cs_final_ctx;
    in.pdc_none = pdc_none;
    in.pdc_none_ctx = pdc_none_ctx;
    in.pdc_beats = pdc_cs_beats;
    in.cs_final_kind = cs_final_kind;
    in.cs_idle = cs_out_idle;
    return in;
  endfunction

  // Cycle engine: drive, let the logic settle, compare, advance the model
  event cycle_done;

  always @(negedge clk) begin
    ctl_in_t in;
    ctl_out_t o;
    seed_process(1);
    cyc++;
    tb_check::cycle = cyc;
    if (cyc > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog: %0d cycles", cyc);
      $fatal(1, "TEST FAILED %s: watchdog", test_name);
    end
    if (hw_reset_req > 0) begin
      rst_n = 0;
      hw_reset_req--;
    end else begin
      rst_n = 1;
    end
    apb_drive();
    env_drive();
    grid_drive();
    #1;
    in = sample_inputs();
    model.cycle(in, o);
    compare(o);
    last_done = apb_psel && apb_penable && apb_pready;
    last_rdata = apb_prdata;
    last_err = apb_pslverr;
    last_slot_start = sym_slot_start;
    if (last_done) last_done_cyc = cyc;
    if (sym_slot_start) begin
      n_slot_starts++;
      slot_start_cyc = cyc;
    end
    last_sym_end4 = sym_sym_end && sym_end_sym == 4;
    last_search_done = ssb_search_done;
    if (ssb_search_done) n_search_done++;
    if (apb_psel && apb_penable && !last_done) req_wait++;
    if (last_done && req_busy) begin
      req_busy = 0;
      req_rdata = last_rdata;
      req_err = last_err;
      last_wait = req_wait;
      ->apb_done;
    end
    if (!rst_n) begin
      g_run = 0;
      g_armed = 0;
      g_start_next = 0;
      g_slip = 0;
      eq_due = '{-1, -1};
      eq_sent = '{0, 0};
      pbch_due = '{-1, -1};
      pbch_sent = '{0, 0};
      search_busy = 0;
      search_due = -1;
      coef_due = -1;
      foreach (coef_ram[i]) coef_ram[i] = 0;
    end else begin
      env_update();
    end
    ->cycle_done;
  end

  task automatic step();
    @(cycle_done);
  endtask

  task automatic steps(int n);
    repeat (n) step();
  endtask

  // ---------------------------------------------------------------------
  // APB driver
  // ---------------------------------------------------------------------
  task automatic apb_flush();
    while (apb_queue::size() > 0 || req_busy) @(apb_done);
  endtask

  task automatic apb_xfer(input bit write, input bit [11:0] addr, input bit [31:0] data,
                          input bit [3:0] strb, output bit [31:0] rdata, output bit err);
    apb_queue::push(write, addr, data, strb);
    apb_flush();
    rdata = req_rdata;
    err = req_err;
  endtask

  task automatic wr(bit [11:0] addr, bit [31:0] data);
    bit [31:0] r;
    bit e;
    apb_xfer(1, addr, data, 4'hF, r, e);
  endtask

  task automatic wr_strb(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [31:0] r;
    bit e;
    apb_xfer(1, addr, data, strb, r, e);
  endtask

  task automatic rd(bit [11:0] addr, output bit [31:0] data);
    bit e;
    apb_xfer(0, addr, 0, 0, data, e);
  endtask

  task automatic wr_expect(bit [11:0] addr, bit [31:0] data, bit exp_err, string what);
    bit [31:0] r;
    bit e;
    apb_xfer(1, addr, data, 4'hF, r, e);
    chk({"directed ", what}, e, exp_err);
  endtask

  task automatic rd_expect(bit [11:0] addr, bit [31:0] exp, string what);
    bit [31:0] r;
    bit e;
    apb_xfer(0, addr, 0, 0, r, e);
    chk({"directed ", what}, r, exp);
  endtask

  // ---------------------------------------------------------------------
  // Common sequences
  // ---------------------------------------------------------------------
  task automatic hw_reset(int cycles);
    hw_reset_req = cycles;
    steps(cycles);
  endtask

  task automatic grid_go(bit [9:0] frame, bit [4:0] slot);
    bit [31:0] r;
    bit e;
    e = 1;
    while (e) begin
      while (ctl_srst || model.srst || g_armed) step();
      wr(RFL_REG_GRID_POS, {6'd0, frame, 11'd0, slot});
      apb_xfer(1, RFL_REG_CTRL, 32'h4, 4'hF, r, e);
      if (g_run) return;
    end
    while (!g_run) step();
  endtask

  // Step until a slot start is n steps ahead
  task automatic align_slot_start(int n);
    while (g_to_slot_start() < 0 || g_to_slot_start() > n) step();
  endtask

  task automatic align_sym_end(int s, int n);
    while (g_to_sym_end(s) < 0 || g_to_sym_end(s) > n) step();
  endtask

  // Current slot as the grid will show at the next slot start
  function automatic void next_slot_pos(int ahead, output bit [9:0] frame, output bit [4:0] slot);
    int s = g_slots(g_mu);
    int abs_slot = (int'(g_frame) * s + int'(g_slot) + ahead) % (1024 * s);
    if (abs_slot < 0) abs_slot += 1024 * s;
    frame = 10'(abs_slot / s);
    slot = 5'(abs_slot % s);
  endfunction

  // PDSCH part faults, each one a rule of the descriptor checks
  localparam int PD_OK = -1;
  localparam int PD_ALLOC_EMPTY = 0;
  localparam int PD_ALLOC_ABOVE = 1;
  localparam int PD_PDSYM_EMPTY = 2;
  localparam int PD_DMSYM_EMPTY = 3;
  localparam int PD_DMSYM_OUTSIDE = 4;
  localparam int PD_CDM_ZERO = 5;
  localparam int PD_CDM3_TYPE1 = 6;
  localparam int PD_PORT0_MAX = 7;
  localparam int PD_PORT0_GROUP = 8;
  localparam int PD_PORT1_MAX = 9;
  localparam int PD_PORT1_GROUP = 10;
  localparam int PD_PORT1_SAME = 11;
  localparam int PD_PRG = 12;
  localparam int PD_RBG_LOW = 13;
  localparam int PD_RBG_HIGH = 14;
  localparam int PD_FAULTS = 15;

  int pd_layers = -1;

  // Stage a PDSCH part, valid or with the given fault. pd_layers forces the
  // layer count when it is 0 or 1.
  task automatic stage_pd_fault(bit [11:0] base, int nrb, int fault);
    bit [105:0] alloc = '0;
    int first = $urandom_range(nrb - 1, 0);
    int last = $urandom_range(nrb - 1, first);
    int pdsym_first = $urandom_range(3, 0);
    bit [13:0] pdsym = 14'h3FFF << pdsym_first;
    bit [13:0] dmsym = 14'(1) << $urandom_range(13, pdsym_first);
    bit typ = $urandom_range(1, 0);
    int cdm;
    int nports;
    int port0;
    int port1;
    bit layers = (pd_layers >= 0) ? pd_layers[0] : 1'($urandom_range(1, 0));
    int prg = $urandom_range(2, 0);
    int rbg = $urandom_range(16, 2);
    if (fault == PD_CDM3_TYPE1) typ = 0;
    cdm = typ ? $urandom_range(3, 1) : $urandom_range(2, 1);
    nports = 2 * cdm;
    port0 = $urandom_range(nports - 1, 0);
    port1 = (port0 + $urandom_range(nports - 1, 1)) % nports;
    for (int r = first; r <= last; r++) alloc[r] = 1;
    if (fault >= PD_PORT1_MAX && fault <= PD_PORT1_SAME) layers = 1;
    if (fault == PD_ALLOC_ABOVE && nrb >= 106) fault = PD_ALLOC_EMPTY;
    case (fault)
      PD_ALLOC_EMPTY: alloc = '0;
      PD_ALLOC_ABOVE: alloc[$urandom_range(105, nrb)] = 1;
      PD_PDSYM_EMPTY: pdsym = 0;
      PD_DMSYM_EMPTY: dmsym = 0;
      PD_DMSYM_OUTSIDE: begin
        if (pdsym_first == 0) pdsym[13] = 0;
        dmsym |= (pdsym_first == 0) ? 14'h2000 : 14'(1) << (pdsym_first - 1);
      end
      PD_CDM_ZERO: cdm = 0;
      PD_CDM3_TYPE1: cdm = 3;
      PD_PORT0_MAX: port0 = typ ? $urandom_range(7, 6) : $urandom_range(7, 4);
      PD_PORT0_GROUP: if (nports < 8) port0 = $urandom_range(7, nports);
      PD_PORT1_MAX: port1 = typ ? $urandom_range(7, 6) : $urandom_range(7, 4);
      PD_PORT1_GROUP: if (nports < 8) port1 = $urandom_range(7, nports);
      PD_PORT1_SAME: port1 = port0;
      PD_PRG: prg = 3;
      PD_RBG_LOW: rbg = $urandom_range(1, 0);
      PD_RBG_HIGH: rbg = $urandom_range(31, 17);
      default: ;
    endcase
    apb_queue::push(1, base + 12'h00, alloc[31:0], 4'hF);
    apb_queue::push(1, base + 12'h04, alloc[63:32], 4'hF);
    apb_queue::push(1, base + 12'h08, alloc[95:64], 4'hF);
    apb_queue::push(1, base + 12'h0C, {22'd0, alloc[105:96]}, 4'hF);
    apb_queue::push(1, base + 12'h10, {2'd0, dmsym, 2'd0, pdsym}, 4'hF);
    apb_queue::push(1, base + 12'h14, {3'd0, 5'(rbg), 2'd0, 2'(prg), 3'd0, 1'($urandom), 2'd0,
                                       2'(cdm), 1'd0, 3'(port1), 1'd0, 3'(port0), 2'd0, layers,
                                       typ}, 4'hF);
    apb_queue::push(1, base + 12'h18, $urandom, 4'hF);
    apb_queue::push(1, base + 12'h1C, $urandom, 4'hF);
    apb_queue::push(1, base + 12'h20, $urandom, 4'hF);
    apb_queue::push(1, base + 12'h24, $urandom, 4'hF);
    apb_flush();
  endtask

  task automatic stage_pd(bit [11:0] base, int nrb, bit valid);
    stage_pd_fault(base, nrb, valid ? PD_OK : $urandom_range(PD_FAULTS - 1, 0));
  endtask

  // Stage a job. kind 0: no PDSCH, 1: pending, 2: PDSCH given at push
  // PBCH is also set on a share of jobs given by job_pbch_pct
  // PDCCH0 and PDCCH1 are each set on a share given by job_pdcch_pct, with a
  // CORESET inside the active carrier
  int job_pbch_pct = 0;
  int job_pdcch_pct = 0;

  function automatic bit [31:0] valid_coreset();
    int nrb = int'(model.act_carrier[14:8]);
    int rb0 = $urandom_range(nrb - 1, 0);
    int len = $urandom_range(nrb - rb0, 1);
    bit [13:0] mask = 14'($urandom);
    if (mask == 0) mask = 14'h1;
    return {2'd0, mask, 1'b0, 7'(len), 1'b0, 7'(rb0)};
  endfunction

  task automatic stage_job(bit [7:0] tag, bit [9:0] frame, bit [4:0] slot, int kind,
                           bit pbch = 0, bit [1:0] pdcch = 2'b00);
    bit [31:0] flags = kind == 0 ? 32'h0 : (kind == 1 ? 32'h3 : 32'h1);
    if (pbch || $urandom_range(99, 0) < job_pbch_pct) flags[RFL_JF_PBCH] = 1;
    for (int c = 0; c < 2; c++) begin
      if (pdcch[c] || $urandom_range(99, 0) < job_pdcch_pct) flags[RFL_JF_PDCCH0+c] = 1;
    end
    apb_queue::push(1, RFL_REG_JOB_TARGET, {6'd0, frame, 3'd0, slot, tag}, 4'hF);
    apb_queue::push(1, RFL_REG_JOB_FLAGS, flags, 4'hF);
    if ($urandom_range(3, 0) == 0) begin
      apb_queue::push(1, RFL_REG_JOB_SSB, $urandom, 4'hF);
      if (!flags[RFL_JF_PDCCH0]) apb_queue::push(1, RFL_REG_JOB_CORESET0, $urandom, 4'hF);
      if (!flags[RFL_JF_PDCCH1]) apb_queue::push(1, RFL_REG_JOB_CORESET1, $urandom, 4'hF);
    end
    for (int c = 0; c < 2; c++) begin
      if (flags[RFL_JF_PDCCH0+c]) begin
        apb_queue::push(1, RFL_REG_JOB_CORESET0 + 12'(4 * c), valid_coreset(), 4'hF);
        apb_queue::push(1, RFL_REG_JOB_CS0_PDCCH + 12'(4 * c), $urandom, 4'hF);
      end
    end
    apb_flush();
  endtask

  task automatic eq_at(longint when, bit ctx, bit abort);
    eq_sched_cycle.push_back(when);
    eq_sched_ctx.push_back(ctx);
    eq_sched_abort.push_back(abort);
  endtask

  task automatic pbch_at(longint when, bit ctx, int kind);
    pbch_sched_cycle.push_back(when);
    pbch_sched_ctx.push_back(ctx);
    pbch_sched_kind.push_back(kind);
  endtask

  task automatic strobe_at(longint when, int ev_bit);
    strobe_sched_cycle.push_back(when);
    strobe_sched_bit.push_back(ev_bit);
  endtask

  task automatic push_expect(bit exp_err, string what);
    wr_expect(RFL_REG_JOB_PUSH, 0, exp_err, what);
  endtask

  task automatic status_expect(bit [7:0] tag, int code, string what);
    bit [31:0] r;
    rd(RFL_REG_STATUS, r);
    chk({"directed status valid ", what}, r[31], 1'b1);
    chk({"directed status tag ", what}, r[7:0], tag);
    chk({"directed status code ", what}, r[11:8], 4'(code));
    wr(RFL_REG_STATUS_POP, 0);
  endtask

  task automatic status_drain();
    bit [31:0] r;
    rd(RFL_REG_STATUS, r);
    while (r[31]) begin
      wr(RFL_REG_STATUS_POP, 0);
      rd(RFL_REG_STATUS, r);
    end
  endtask

  task automatic start_clean(bit mu, int nrb);
    hw_reset(3);
    steps(2);
    wr(RFL_REG_CARRIER, {4'd0, 12'($urandom_range(200, 0)), 1'b0, 7'(nrb), 7'd0, mu});
    wr(RFL_REG_CTRL, 32'h2);
    wr(RFL_REG_IRQ_MASK, 32'h3_FFFF);
  endtask

  `include "tb_control_tests.svh"

  // ---------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    seed_process(0);
    model = new();
    $display("control test %s seed %0d", test_name, seed);
    hw_reset(4);
    steps(2);
    case (test_name)
      "regs": test_regs();
      "strobes": test_strobes();
      "jobs": test_jobs();
      "late": test_late();
      "no_context": test_no_context();
      "attach": test_attach();
      "abort": test_abort();
      "commit": test_commit();
      "soft_reset": test_soft_reset();
      "hw_reset": test_hw_reset();
      "status": test_status();
      "irq": test_irq();
      "wcoef": test_wcoef();
      "grid": test_grid();
      "concurrent": test_concurrent();
      "random": test_random();
      "nbias": test_nbias();
      "carrier_phase": test_carrier_phase();
      "search": test_search();
      "ssb_regs": test_ssb_regs();
      "events": test_events();
      "pbch": test_pbch();
      "pdcch": test_pdcch();
      "two_layers": test_two_layers();
      "expiry_end": test_expiry_end();
      "bank_race": test_bank_race();
      default: begin
        tb_check::fail({"unknown test ", test_name});
      end
    endcase
    steps(20);
    $display("statistics: starts %0d attaches %0d refused attaches %0d expiries %0d late %0d",
             model.n_start, model.n_attach, model.n_attach_err, model.n_expire, model.n_late);
    $display("statistics: no-context %0d posted %0d lost %0d aborted %0d done %0d pushes %0d",
             model.n_no_ctx, model.n_posted, model.n_lost, model.n_abort_post, model.n_done_post,
             model.n_push);
    $display("statistics: refused pushes %0d soft resets %0d commit takes %0d carrier takes %0d",
             model.n_push_err, model.n_srst, model.n_commit_take, model.n_carrier_take);
    $display("statistics: coefficient reads %0d PBCH waits %0d PBCH first %0d searches %0d",
             model.n_coef_read, model.n_pbch_wait, model.n_pbch_first, model.n_searches);
    $display("statistics: PDCCH waits %0d aborts after the data end %0d",
             model.n_pdcch_wait, model.n_pdcch_late_abort);
    $display("statistics: kept status at a slot start %0d at a deadline %0d",
             model.n_kept_slot, model.n_kept_deadline);
    if (tb_check::errors > 0) begin
      $display("%0d errors in %0d checks over %0d cycles", tb_check::errors, tb_check::checks, cyc);
      $fatal(1, "TEST FAILED %s: %0d errors", test_name, tb_check::errors);
    end
    $display("TEST PASSED %s: %0d checks over %0d cycles", test_name, tb_check::checks, cyc);
    $finish;
  end

endmodule
