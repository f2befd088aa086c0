// Tracking loops: frequency, timing, slips and hold-over

module rfl_trk_loops (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        ctl_trk_freq_en,
    input  wire        ctl_trk_time_en,
    input  wire [ 3:0] ctl_trk_kf_p,
    input  wire [ 3:0] ctl_trk_kf_i,
    input  wire [ 3:0] ctl_trk_kt_p,
    input  wire [ 3:0] ctl_trk_kt_i,
    input  wire [ 3:0] ctl_trk_kf_l,
    input  wire [ 3:0] ctl_trk_lock_th,
    input  wire [15:0] ctl_trk_hold,
    input  wire [15:0] ctl_trk_tlimit,
    input  wire        ing_smp_valid,
    input  wire        sym_grid_run,
    input  wire        sym_grid_started,
    input  wire        sym_slot_start,
    input  wire        sym_sym_end,
    input  wire [ 3:0] sym_slip_pending,
    input  wire        sym_slip_take,
    input  wire        sym_slip_take_late,
    input  wire        meas_freq_valid,
    input  wire        meas_time_valid,
    input  wire        meas_ref,
    input  wire [31:0] meas_value,
    output reg  [31:0] trk_freq,
    output reg         trk_freq_update,
    output reg  [31:0] trk_drift,
    output wire [31:0] trk_time,
    output reg  [31:0] trk_tdrift,
    output reg         trk_hold,
    output reg         trk_lost,
    output reg         trk_unlock,
    output reg         trk_locked,
    output reg  [15:0] trk_slips,
    output reg         trk_lost_ev,
    output reg         trk_unlock_ev,
    output reg         trk_slip_req,
    output reg         trk_slip_late,
    output reg  [31:0] loop_rho,
    output wire [15:0] loop_phase16,
    output wire [15:0] loop_time16,
    output wire [15:0] loop_window16
);

  localparam integer LP_W = 32;
  localparam integer LP_TIME_FRAC = 8;
  localparam integer LP_COUNT_W = 17;
  localparam integer LP_OUT16_W = 16;
  localparam integer LP_SHIFT_W = 5;
  localparam integer LP_LOCK_BASE = 8;
  localparam integer LP_LOCK_DRIFT = 3;
  localparam integer LP_WINDOW_W = 24;
  localparam [LP_W-1:0] LP_ONE_SAMPLE = 32'h0001_0000;
  localparam [LP_W-1:0] LP_SLIP_AT = 32'h0000_C000;
  localparam [LP_COUNT_W-1:0] LP_COUNT_MAX = {LP_COUNT_W{1'b1}};
  localparam [LP_COUNT_W-1:0] LP_HOLD_AFTER = 17'd2;

  // Loop state
  reg signed [LP_W-1:0] lp_freq;
  reg signed [LP_W-1:0] lp_tau;
  reg [LP_COUNT_W-1:0] lp_count;
  reg [LP_W-1:0] loop_phase;

  // Measurement terms, shifted by the gains one cycle after the measurement
  reg lp_f_valid;
  reg lp_t_valid;
  reg signed [LP_W-1:0] lp_f_prop;
  reg signed [LP_W-1:0] lp_f_int;
  reg signed [LP_W-1:0] lp_f_meas;
  reg [LP_SHIFT_W-1:0] lp_f_shift;
  reg lp_f_valid2;
  reg signed [LP_W-1:0] lp_rho_diff;
  reg signed [LP_W-1:0] lp_t_prop;
  reg signed [LP_W-1:0] lp_t_int;

  // Gains while locked. A CP correlation scatters far more than a DMRS or
  // SSB phase, so once a reference has confirmed the lock the CP errors are
  // shifted KF_L further and the references KF_L less, at most down to a
  // proportional gain of one.
  wire [3:0] ref_boost = (ctl_trk_kf_l > ctl_trk_kf_p) ? ctl_trk_kf_p : ctl_trk_kf_l;
  wire [3:0] ref_kf_i = (ctl_trk_kf_i > ref_boost) ? ctl_trk_kf_i - ref_boost : 4'd0;
  wire [LP_SHIFT_W-1:0] cp_shift_p = {1'b0, ctl_trk_kf_p} + {1'b0, ctl_trk_kf_l};
  wire [LP_SHIFT_W-1:0] cp_shift_i = {1'b0, ctl_trk_kf_i} + {1'b0, ctl_trk_kf_l};
  wire [LP_SHIFT_W-1:0] shift_p = !trk_locked ? {1'b0, ctl_trk_kf_p} :
      meas_ref ? {1'b0, ctl_trk_kf_p - ref_boost} : cp_shift_p;
  wire [LP_SHIFT_W-1:0] shift_i = !trk_locked ? {1'b0, ctl_trk_kf_i} :
      meas_ref ? {1'b0, ref_kf_i} : cp_shift_i;

  wire signed [LP_W-1:0] meas = meas_value;
  wire signed [LP_W-1:0] meas_time16 = meas_value << LP_TIME_FRAC;
  wire signed [LP_W-1:0] meas_fp = meas >>> shift_p;
  wire signed [LP_W-1:0] meas_fi = meas >>> shift_i;
  wire signed [LP_W-1:0] meas_tp = meas_time16 >>> ctl_trk_kt_p;

  // A timing error beyond the limit is mostly a jump, not drift, so the drift
  // term takes it clipped to the limit
  wire signed [LP_W-1:0] limit = {
    {(LP_W - LP_OUT16_W - LP_TIME_FRAC) {1'b0}}, ctl_trk_tlimit, {LP_TIME_FRAC{1'b0}}
  };
  wire signed [LP_W-1:0] meas_clipped = (meas_time16 > limit) ? limit : (meas_time16 < -limit) ? -limit : meas_time16;
  wire signed [LP_W-1:0] meas_ti = meas_clipped >>> ctl_trk_kt_i;


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_f_valid  <= 1'b0;
      lp_f_valid2 <= 1'b0;
      lp_t_valid  <= 1'b0;
    end else if (srst) begin
      lp_f_valid  <= 1'b0;
      lp_f_valid2 <= 1'b0;
      lp_t_valid  <= 1'b0;
    end else begin
      lp_f_valid  <= meas_freq_valid;
      lp_f_valid2 <= lp_f_valid;
      lp_t_valid  <= meas_time_valid;
    end
  end

  always @(posedge clk) begin
    if (meas_freq_valid) begin
      lp_f_shift <= shift_p;
      lp_f_prop  <= ctl_trk_freq_en ? meas_fp : {LP_W{1'b0}};
      lp_f_int   <= ctl_trk_freq_en ? meas_fi : {LP_W{1'b0}};
      lp_f_meas  <= meas;
    end
    if (lp_f_valid) begin
      lp_rho_diff <= lp_f_meas - lp_f_prop - $signed(loop_rho);
    end
    if (meas_time_valid) begin
      lp_t_prop <= ctl_trk_time_en ? meas_tp : {LP_W{1'b0}};
      lp_t_int  <= ctl_trk_time_en ? meas_ti : {LP_W{1'b0}};
    end
  end

  // Frequency loop: proportional and drift terms per measurement, and at
  // every symbol end the drift added and the NCO word published
  wire freq_sym = sym_sym_end && sym_grid_run && ctl_trk_freq_en;
  wire signed [LP_W-1:0] freq_step = lp_f_valid ? lp_f_prop : {LP_W{1'b0}};
  wire signed [LP_W-1:0] rho_step = lp_rho_diff >>> lp_f_shift;
  wire signed [LP_W-1:0] drift_step = freq_sym ? $signed(trk_drift) : {LP_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_freq         <= {LP_W{1'b0}};
      trk_drift       <= {LP_W{1'b0}};
      loop_rho        <= {LP_W{1'b0}};
      loop_phase      <= {LP_W{1'b0}};
      trk_freq        <= {LP_W{1'b0}};
      trk_freq_update <= 1'b0;
    end else if (srst) begin
      lp_freq         <= {LP_W{1'b0}};
      trk_drift       <= {LP_W{1'b0}};
      loop_rho        <= {LP_W{1'b0}};
      loop_phase      <= {LP_W{1'b0}};
      trk_freq        <= {LP_W{1'b0}};
      trk_freq_update <= 1'b0;
    end else begin
      lp_freq <= lp_freq + freq_step + drift_step;
      if (lp_f_valid) begin
        trk_drift <= trk_drift + lp_f_int;
      end
      // The residual left after each correction, smoothed with the
      // proportional gain so that measurement noise stays out of the records
      if (lp_f_valid2) begin
        loop_rho <= loop_rho + rho_step;
      end
      if (ing_smp_valid) begin
        loop_phase <= loop_phase + loop_rho;
      end
      trk_freq_update <= sym_sym_end && sym_grid_run;
      if (sym_sym_end && sym_grid_run) begin
        trk_freq <= lp_freq;
      end
    end
  end

  // Timing loop: the measurement terms, the drift once per symbol, one sample
  // for every slip taken by the grid, and a new start at every grid start
  wire time_sym = sym_sym_end && sym_grid_run && ctl_trk_time_en;
  wire signed [LP_W-1:0] tau_meas = lp_t_valid ? lp_t_prop : {LP_W{1'b0}};
  wire signed [LP_W-1:0] tau_drift = time_sym ? $signed(trk_tdrift) : {LP_W{1'b0}};
  wire signed [LP_W-1:0] tau_slip = !sym_slip_take ? {LP_W{1'b0}} : sym_slip_take_late ? $signed(
      LP_ONE_SAMPLE
  ) : -$signed(
      LP_ONE_SAMPLE
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_tau     <= {LP_W{1'b0}};
      trk_tdrift <= {LP_W{1'b0}};
    end else if (srst) begin
      lp_tau     <= {LP_W{1'b0}};
      trk_tdrift <= {LP_W{1'b0}};
    end else begin
      if (sym_grid_started) begin
        lp_tau <= {LP_W{1'b0}};
      end else begin
        lp_tau <= lp_tau + tau_meas + tau_drift + tau_slip;
      end
      if (lp_t_valid) begin
        trk_tdrift <= trk_tdrift + lp_t_int;
      end
    end
  end

  // Window timing: the same slips and drift steps as the timing, without its
  // measurements, so that it follows the windows alone. Only differences
  // within a slot are used, so it wraps.
  reg [LP_WINDOW_W-1:0] lp_window;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_window <= {LP_WINDOW_W{1'b0}};
    end else if (srst) begin
      lp_window <= {LP_WINDOW_W{1'b0}};
    end else if (sym_grid_started) begin
      lp_window <= {LP_WINDOW_W{1'b0}};
    end else begin
      lp_window <= lp_window + tau_drift[LP_WINDOW_W-1:0] + tau_slip[LP_WINDOW_W-1:0];
    end
  end

  assign loop_window16 = lp_window[LP_WINDOW_W-1:LP_TIME_FRAC];

  // Slips: one toward zero once the grid is three quarters of a sample off
  // and no other slip waits. Decide in the cycle after the symbol end, so
  // the timing compared already holds that symbol's drift step.
  reg time_sym_done;
  wire slip_late = (lp_tau < -$signed(LP_SLIP_AT));
  wire slip_early = (lp_tau > $signed(LP_SLIP_AT));
  wire slip_issue = time_sym_done && (sym_slip_pending == 4'd0) && (slip_late || slip_early);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_sym_done <= 1'b0;
      trk_slip_req  <= 1'b0;
      trk_slip_late <= 1'b0;
      trk_slips     <= {LP_OUT16_W{1'b0}};
    end else if (srst) begin
      time_sym_done <= 1'b0;
      trk_slip_req  <= 1'b0;
      trk_slip_late <= 1'b0;
      trk_slips     <= {LP_OUT16_W{1'b0}};
    end else begin
      time_sym_done <= time_sym;
      trk_slip_req <= slip_issue;
      if (slip_issue) begin
        trk_slip_late <= slip_late;
        trk_slips     <= trk_slips + 1'b1;
      end
    end
  end

  assign loop_phase16 = loop_phase[LP_W-1:LP_OUT16_W];

  // Timing in 1/256 sample pairs, and its 16-bit record
  assign trk_time = {{LP_TIME_FRAC{lp_tau[LP_W-1]}}, lp_tau[LP_W-1:LP_TIME_FRAC]};

  wire time16_fits = (trk_time[LP_W-1:LP_OUT16_W-1] == {(LP_W - LP_OUT16_W + 1) {1'b0}}) ||
      (trk_time[LP_W-1:LP_OUT16_W-1] == {(LP_W - LP_OUT16_W + 1) {1'b1}});
  assign loop_time16 = time16_fits ? trk_time[LP_OUT16_W-1:0] :
      trk_time[LP_W-1] ? {1'b1, {(LP_OUT16_W - 1) {1'b0}}} : {1'b0, {(LP_OUT16_W - 1) {1'b1}}};

  // Unlock beyond the timing limit, the magnitude registered first. Any
  // magnitude of 2^16 or more exceeds every limit, so it is kept as 2^16.
  wire [LP_W-1:0] time_mag = trk_time[LP_W-1] ? -trk_time : trk_time;
  reg [LP_OUT16_W:0] time_abs;
  wire unlock_now = time_abs > {1'b0, ctl_trk_tlimit};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_abs <= {(LP_OUT16_W + 1) {1'b0}};
    end else if (srst) begin
      time_abs <= {(LP_OUT16_W + 1) {1'b0}};
    end else begin
      time_abs <= (time_mag[LP_W-1:LP_OUT16_W] != {(LP_W - LP_OUT16_W) {1'b0}}) ?
          {1'b1, {LP_OUT16_W{1'b0}}} : {1'b0, time_mag[LP_OUT16_W-1:0]};
    end
  end

  // Slots since the last DMRS or SSB reference, for hold-over and loss
  wire ref_seen = (meas_freq_valid || meas_time_valid) && meas_ref;
  wire lost_now = lp_count > {1'b0, ctl_trk_hold};
  wire hold_now = (lp_count >= LP_HOLD_AFTER);

  // Lock: a DMRS or SSB frequency error within -2^k to 2^k - 1, k = LOCK_TH
  // + 8, and with KF_L above 0 also TRK_DRIFT within -2^(k-5) to 2^(k-5) -
  // 1. A pull-in leaves a drift that the CP correlation removes within a
  // slot, but the locked gains would take several slots over it, so the
  // gear waits for the drift to settle. The counter is already clear in the
  // cycle after a reference, so the hold-over clear never meets the
  // reference that set the lock.
  wire [LP_SHIFT_W-1:0] lock_k = {1'b0, ctl_trk_lock_th} + LP_LOCK_BASE[LP_SHIFT_W-1:0];
  wire [LP_SHIFT_W-1:0] lock_drift_k = {1'b0, ctl_trk_lock_th} + LP_LOCK_DRIFT[LP_SHIFT_W-1:0];
  wire signed [LP_W-1:0] meas_lock = meas >>> lock_k;
  wire signed [LP_W-1:0] drift_lock = $signed(trk_drift) >>> lock_drift_k;
  wire lock_in = ((meas_lock == {LP_W{1'b0}}) || (meas_lock == {LP_W{1'b1}})) &&
      ((drift_lock == {LP_W{1'b0}}) || (drift_lock == {LP_W{1'b1}}) || (ctl_trk_kf_l == 4'd0));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_count      <= {LP_COUNT_W{1'b0}};
      trk_hold      <= 1'b0;
      trk_lost      <= 1'b0;
      trk_lost_ev   <= 1'b0;
      trk_unlock    <= 1'b0;
      trk_unlock_ev <= 1'b0;
      trk_locked    <= 1'b0;
    end else if (srst) begin
      lp_count      <= {LP_COUNT_W{1'b0}};
      trk_hold      <= 1'b0;
      trk_lost      <= 1'b0;
      trk_lost_ev   <= 1'b0;
      trk_unlock    <= 1'b0;
      trk_unlock_ev <= 1'b0;
      trk_locked    <= 1'b0;
    end else begin
      if (meas_freq_valid && meas_ref) begin
        trk_locked <= lock_in;
      end else if (hold_now) begin
        trk_locked <= 1'b0;
      end
      if (ref_seen) begin
        lp_count <= {LP_COUNT_W{1'b0}};
      end else if (sym_slot_start && (lp_count != LP_COUNT_MAX)) begin
        lp_count <= lp_count + 1'b1;
      end
      trk_hold      <= hold_now;
      trk_lost      <= lost_now;
      trk_lost_ev   <= lost_now && !trk_lost;
      trk_unlock    <= unlock_now;
      trk_unlock_ev <= unlock_now && !trk_unlock;
    end
  end

endmodule
