// Control unit testbench


module tb_control;

  import control_model_pkg::*;
  import tb_control_pkg::*;

  `include "rfl_defs.vh"
  `include "rfl_regs.vh"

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
  wire [15:0] ctl_act_noise_bias;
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
      .ctl_act_noise_bias   (ctl_act_noise_bias),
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
      .eq_out_idle          (eq_out_idle)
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
  bit g_carrier_next = 0;
  longint g_sample = 0;

  function automatic int g_slots(bit mu);
    return mu ? 20 : 10;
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
    sym_carrier_take = sym_slot_start && g_carrier_next;
    sym_commit_take  = sym_slot_start && ctl_commit_req;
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
        g_carrier_next = 0;
        return;
      end
    end
    if (!g_run) return;
    if (g_start_next) begin
      g_start_next = 0;
      if (sym_carrier_take) g_mu = ctl_prog_mu;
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

    // Next slot, with a carrier change at a subframe boundary
    g_sym = 0;
    next_slot = g_slot + 1;
    next_frame = g_frame;
    if (int'(next_slot) >= g_slots(g_mu)) begin
      next_slot = 0;
      next_frame = g_frame + 1;
    end
    g_carrier_next = 0;
    if (ctl_carrier_req && (next_slot % (1 << g_mu)) == 0) begin
      g_carrier_next = 1;
      subframe = int'(next_slot) >> g_mu;
      next_slot = 5'(subframe << ctl_prog_mu);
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
      if (ctl_ctx_valid[k] && dut_desc(k)[RFL_D_PDSCH_BIT] && !ctl_ctx_abort[k]) begin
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

    // Output stage idle flag
    if (idle_low > 0) begin
      eq_out_idle = 0;
      idle_low--;
    end else begin
      eq_out_idle = 1;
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
      end else if (d[RFL_D_PDSCH_BIT] && !d[RFL_D_PENDING_BIT]) begin
        if (ctl_ctx_abort[c] && !eq_due_abort[c]) begin
          eq_due[c] = cyc + $urandom_range(40, 2);
          eq_due_abort[c] = 1;
        end else if (eq_due[c] < 0) begin
          eq_due[c] = cyc + $urandom_range(eq_max, eq_min);
          eq_due_abort[c] = ctl_ctx_abort[c];
        end
      end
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
  bit last_sym_end4;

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
    tb_check::equal("ctl_act_noise_bias", ctl_act_noise_bias, o.act_nb);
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
    return in;
  endfunction

  // Cycle engine: drive, let the logic settle, compare, advance the model
  event cycle_done;

  always @(negedge clk) begin
    ctl_in_t in;
    ctl_out_t o;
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
    if (sym_slot_start) n_slot_starts++;
    last_sym_end4 = sym_sym_end && sym_end_sym == 4;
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

  task automatic stage_pd(bit [11:0] base, int nrb, bit valid);
    bit [105:0] alloc = '0;
    int first = $urandom_range(nrb - 1, 0);
    int last = $urandom_range(nrb - 1, first);
    int pdsym_first = $urandom_range(3, 0);
    bit [13:0] pdsym = 14'h3FFF << pdsym_first;
    bit [13:0] dmsym = 14'(1) << $urandom_range(13, pdsym_first);
    bit typ = $urandom_range(1, 0);
    int cdm = typ ? $urandom_range(3, 1) : $urandom_range(2, 1);
    int port = $urandom_range(2 * cdm - 1, 0);
    for (int r = first; r <= last; r++) alloc[r] = 1;
    if (!valid) begin
      case ($urandom_range(8, 0))
        0: alloc = '0;
        1: alloc[nrb+$urandom_range(105-nrb, 0)] = 1;
        2: dmsym = 0;
        3: dmsym = dmsym | 14'(1) << (pdsym_first == 0 ? 13 : pdsym_first - 1);
        4: cdm = 0;
        5: port = typ ? 6 : 4;
        6: port = 2 * cdm + (cdm < 3 ? 0 : -1);
        default: ;
      endcase
    end
    apb_queue::push(1, base + 12'h00, alloc[31:0], 4'hF);
    apb_queue::push(1, base + 12'h04, alloc[63:32], 4'hF);
    apb_queue::push(1, base + 12'h08, alloc[95:64], 4'hF);
    apb_queue::push(1, base + 12'h0C, {22'd0, alloc[105:96]}, 4'hF);
    apb_queue::push(1, base + 12'h10, {2'd0, dmsym, 2'd0, pdsym}, 4'hF);
    apb_queue::push(1, base + 12'h14, {3'd0, 5'($urandom_range(16, 2)), 2'd0, 2'($urandom_range(2, 0)), 3'd0,
                       1'($urandom), 2'd0, 2'(cdm), 1'd0, 3'($urandom), 1'd0, 3'(port), 2'd0,
                       (!valid && $urandom_range(8, 0) == 7), typ}, 4'hF);
    if (!valid && $urandom_range(8, 0) == 8) begin
      apb_queue::push(1, base + 12'h14, 32'h0230_1010, 4'hF);
    end
    apb_queue::push(1, base + 12'h18, $urandom, 4'hF);
    apb_queue::push(1, base + 12'h1C, $urandom, 4'hF);
    apb_queue::push(1, base + 12'h20, $urandom, 4'hF);
    apb_queue::push(1, base + 12'h24, $urandom, 4'hF);
    apb_flush();
  endtask

  // Stage a job. kind 0: no PDSCH, 1: pending, 2: PDSCH given at push
  task automatic stage_job(bit [7:0] tag, bit [9:0] frame, bit [4:0] slot, int kind);
    apb_queue::push(1, RFL_REG_JOB_TARGET, {6'd0, frame, 3'd0, slot, tag}, 4'hF);
    apb_queue::push(1, RFL_REG_JOB_FLAGS, kind == 0 ? 32'h0 : (kind == 1 ? 32'h3 : 32'h1), 4'hF);
    if ($urandom_range(3, 0) == 0) begin
      apb_queue::push(1, RFL_REG_JOB_SSB, $urandom, 4'hF);
      apb_queue::push(1, RFL_REG_JOB_CORESET0, $urandom, 4'hF);
      apb_queue::push(1, RFL_REG_JOB_CORESET1, $urandom, 4'hF);
    end
    apb_flush();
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
    wr(RFL_REG_IRQ_MASK, 32'hFFF);
  endtask

  `include "tb_control_tests.svh"

  // ---------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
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
    $display("statistics: coefficient reads %0d", model.n_coef_read);
    if (tb_check::errors > 0) begin
      $display("%0d errors in %0d checks over %0d cycles", tb_check::errors, tb_check::checks, cyc);
      $fatal(1, "TEST FAILED %s", test_name);
    end
    $display("TEST PASSED %s: %0d checks over %0d cycles", test_name, tb_check::checks, cyc);
    $finish;
  end

endmodule
