// Tracking

module rfl_tracking (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        ctl_trk_freq_en,
    input  wire        ctl_trk_time_en,
    input  wire        ctl_trk_phase_en,
    input  wire [ 3:0] ctl_trk_kf_p,
    input  wire [ 3:0] ctl_trk_kf_i,
    input  wire [ 3:0] ctl_trk_kt_p,
    input  wire [ 3:0] ctl_trk_kt_i,
    input  wire [ 3:0] ctl_trk_kf_l,
    input  wire [ 3:0] ctl_trk_lock_th,
    input  wire [15:0] ctl_trk_hold,
    input  wire [15:0] ctl_trk_tlimit,
    input  wire [31:0] ctl_act_carrier_phase,
    input  wire        ctl_ssb_mu,
    input  wire        ing_smp_valid,
    input  wire        sym_grid_run,
    input  wire        sym_grid_started,
    input  wire        sym_mu,
    input  wire        sym_slot_start,
    input  wire [31:0] sym_slot_time,
    input  wire        sym_sym_end,
    input  wire [ 3:0] sym_slip_pending,
    input  wire        sym_slip_take,
    input  wire        sym_slip_take_late,
    input  wire        sym_cp_end,
    input  wire [ 3:0] sym_cp_end_sym,
    input  wire [ 0:0] sym_cp_end_ctx,
    input  wire        sym_cp_end_job,
    input  wire [15:0] sym_cp_end_carrier,
    input  wire        sym_cpc_valid,
    input  wire        sym_cpc_mu,
    input  wire [31:0] sym_cpc_value,
    input  wire        che_trk_valid,
    input  wire [31:0] che_trk_slope,
    input  wire        che_trk_dphase_valid,
    input  wire [31:0] che_trk_dphase,
    input  wire [ 0:0] che_trk_ctx,
    input  wire [ 3:0] che_trk_sym,
    input  wire [ 3:0] che_trk_dsym_prev,
    input  wire        ssb_trk_valid,
    input  wire [31:0] ssb_trk_phase,
    input  wire [31:0] ssb_trk_slope,
    input  wire [31:0] ssb_trk_time,
    input  wire        eq_trk_rd_en,
    input  wire [ 0:0] eq_trk_rd_ctx,
    input  wire [ 3:0] eq_trk_rd_sym,
    input  wire        che_trk_rec_req,
    input  wire [ 0:0] che_trk_rec_ctx,
    input  wire [ 3:0] che_trk_rec_sym,
    output wire        trk_che_rec_gnt,
    output wire [15:0] trk_che_rec_window,
    output wire [15:0] trk_rec_phase,
    output wire [15:0] trk_rec_window,
    output wire [31:0] trk_freq,
    output wire        trk_freq_update,
    output wire        trk_slip_req,
    output wire        trk_slip_late,
    output wire [31:0] trk_drift,
    output wire [31:0] trk_time,
    output wire [31:0] trk_tdrift,
    output wire        trk_hold,
    output wire        trk_lost,
    output wire        trk_unlock,
    output wire        trk_locked,
    output wire [15:0] trk_slips,
    output wire        trk_lost_ev,
    output wire        trk_unlock_ev
);

  `include "rfl_defs.vh"

  localparam integer TRK_REC_DEPTH = RFL_NCTX * RFL_NSYM;
  localparam integer TRK_REC_AW = 5;
  localparam integer TRK_OWN_W = 1 + RFL_TRK_PHASE_W + RFL_TRK_TIME_W;
  localparam integer TRK_WORD_W = TRK_OWN_W + RFL_TRK_TIME_W;
  localparam integer TRK_EQ_W = RFL_TRK_PHASE_W + RFL_TRK_TIME_W;
  localparam [TRK_REC_AW-1:0] TRK_CTX_STEP = RFL_NSYM[TRK_REC_AW-1:0];

  // Loops and measurements
  wire                 meas_freq_valid;
  wire                 meas_time_valid;
  wire                 meas_ref;
  wire [         31:0] meas_value;
  wire [         31:0] loop_rho;
  wire [         15:0] loop_phase16;
  wire [         15:0] loop_time16;
  wire [         15:0] loop_window16;
  wire                 rec_rd_en;
  wire                 rec_rd_wait;
  wire [          4:0] rec_rd_addr;
  wire [TRK_OWN_W-1:0] rec_rd_data;
  reg                  rec_rd_valid;
  reg  [ RFL_NCTX-1:0] rec_mu;
  // Busy is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 meas_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  rfl_trk_meas u_meas (
      .clk                  (clk),
      .rst_n                (rst_n),
      .srst                 (srst),
      .ctl_act_carrier_phase(ctl_act_carrier_phase),
      .ctl_ssb_mu           (ctl_ssb_mu),
      .sym_cpc_valid        (sym_cpc_valid),
      .sym_cpc_mu           (sym_cpc_mu),
      .sym_cpc_value        (sym_cpc_value),
      .sym_slot_start       (sym_slot_start),
      .sym_slot_time        (sym_slot_time),
      .che_trk_valid        (che_trk_valid),
      .che_trk_slope        (che_trk_slope),
      .che_trk_dphase_valid (che_trk_dphase_valid),
      .che_trk_dphase       (che_trk_dphase),
      .che_trk_ctx          (che_trk_ctx),
      .che_trk_sym          (che_trk_sym),
      .che_trk_dsym_prev    (che_trk_dsym_prev),
      .ssb_trk_valid        (ssb_trk_valid),
      .ssb_trk_phase        (ssb_trk_phase),
      .ssb_trk_slope        (ssb_trk_slope),
      .ssb_trk_time         (ssb_trk_time),
      .loop_rho             (loop_rho),
      .loop_time            (trk_time),
      .rec_rd_en            (rec_rd_en),
      .rec_rd_addr          (rec_rd_addr),
      .rec_rd_wait          (rec_rd_wait),
      .rec_rd_data          (rec_rd_data),
      .rec_rd_valid         (rec_rd_valid),
      .rec_mu               (rec_mu),
      .meas_freq_valid      (meas_freq_valid),
      .meas_time_valid      (meas_time_valid),
      .meas_ref             (meas_ref),
      .meas_value           (meas_value),
      .meas_busy            (meas_busy)
  );

  rfl_trk_loops u_loops (
      .clk               (clk),
      .rst_n             (rst_n),
      .srst              (srst),
      .ctl_trk_freq_en   (ctl_trk_freq_en),
      .ctl_trk_time_en   (ctl_trk_time_en),
      .ctl_trk_kf_p      (ctl_trk_kf_p),
      .ctl_trk_kf_i      (ctl_trk_kf_i),
      .ctl_trk_kt_p      (ctl_trk_kt_p),
      .ctl_trk_kt_i      (ctl_trk_kt_i),
      .ctl_trk_kf_l      (ctl_trk_kf_l),
      .ctl_trk_lock_th   (ctl_trk_lock_th),
      .ctl_trk_hold      (ctl_trk_hold),
      .ctl_trk_tlimit    (ctl_trk_tlimit),
      .ing_smp_valid     (ing_smp_valid),
      .sym_grid_run      (sym_grid_run),
      .sym_grid_started  (sym_grid_started),
      .sym_slot_start    (sym_slot_start),
      .sym_sym_end       (sym_sym_end),
      .sym_slip_pending  (sym_slip_pending),
      .sym_slip_take     (sym_slip_take),
      .sym_slip_take_late(sym_slip_take_late),
      .meas_freq_valid   (meas_freq_valid),
      .meas_time_valid   (meas_time_valid),
      .meas_ref          (meas_ref),
      .meas_value        (meas_value),
      .trk_freq          (trk_freq),
      .trk_freq_update   (trk_freq_update),
      .trk_drift         (trk_drift),
      .trk_time          (trk_time),
      .trk_tdrift        (trk_tdrift),
      .trk_hold          (trk_hold),
      .trk_lost          (trk_lost),
      .trk_unlock        (trk_unlock),
      .trk_locked        (trk_locked),
      .trk_slips         (trk_slips),
      .trk_lost_ev       (trk_lost_ev),
      .trk_unlock_ev     (trk_unlock_ev),
      .trk_slip_req      (trk_slip_req),
      .trk_slip_late     (trk_slip_late),
      .loop_rho          (loop_rho),
      .loop_phase16      (loop_phase16),
      .loop_time16       (loop_time16),
      .loop_window16     (loop_window16)
  );

  // A slip moves the grid but not the symbol on the air, so the carrier phase
  // of later CP ends is taken back by one word per late slip and forward by
  // one per early slip
  reg [31:0] rec_slip_carrier;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_slip_carrier <= 32'd0;
    end else if (srst) begin
      rec_slip_carrier <= 32'd0;
    end else if (sym_slip_take) begin
      rec_slip_carrier <= sym_slip_take_late ? rec_slip_carrier + ctl_act_carrier_phase
          : rec_slip_carrier - ctl_act_carrier_phase;
    end
  end

  // Per-symbol records of the job's slot: the residual phase less the carrier
  // phase at the CP end, the timing and the window timing
  wire rec_wr = sym_cp_end && sym_cp_end_job && !srst;
  wire [TRK_REC_AW-1:0] rec_wr_addr = {1'b0, sym_cp_end_sym} + (sym_cp_end_ctx[0] ? TRK_CTX_STEP : {TRK_REC_AW{1'b0}});
  wire [RFL_TRK_PHASE_W-1:0] rec_residual = ctl_trk_phase_en ? loop_phase16 : {RFL_TRK_PHASE_W{1'b0}};
  wire [RFL_TRK_PHASE_W-1:0] rec_phase = rec_residual - sym_cp_end_carrier + rec_slip_carrier[31:16];
  wire [TRK_REC_AW-1:0] eq_rd_addr = {1'b0, eq_trk_rd_sym} + (eq_trk_rd_ctx[0] ? TRK_CTX_STEP : {TRK_REC_AW{1'b0}});
  wire [TRK_REC_AW-1:0] che_rd_addr = {1'b0, che_trk_rec_sym} + (che_trk_rec_ctx[0] ? TRK_CTX_STEP : {TRK_REC_AW{1'b0}});
  reg [TRK_REC_DEPTH-1:0] rec_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= {TRK_REC_DEPTH{1'b0}};
      rec_mu    <= {RFL_NCTX{1'b0}};
    end else if (srst) begin
      rec_valid <= {TRK_REC_DEPTH{1'b0}};
      rec_mu    <= {RFL_NCTX{1'b0}};
    end else if (rec_wr) begin
      rec_valid[rec_wr_addr] <= 1'b1;
      rec_mu[sym_cp_end_ctx] <= sym_mu;
    end
  end

  // One copy of the records serves three readers. The equalizer has the
  // port whenever it reads, the engine's read waits for a free cycle, and
  // the chest's timing read, one per DMRS symbol, takes what both leave.
  wire che_rd_gnt = che_trk_rec_req && !eq_trk_rd_en && !rec_rd_en;
  wire rec_ram_ren = eq_trk_rd_en || rec_rd_en || che_rd_gnt;
  wire [TRK_REC_AW-1:0] rec_ram_raddr = eq_trk_rd_en ? eq_rd_addr : rec_rd_en ? rec_rd_addr : che_rd_addr;
  wire [TRK_WORD_W-1:0] rec_ram_rdata;

  assign rec_rd_wait = eq_trk_rd_en;
  assign rec_rd_data = rec_ram_rdata[TRK_OWN_W-1:0];

  rfl_ram_1r1w #(
      .DEPTH(TRK_REC_DEPTH),
      .WIDTH(TRK_WORD_W),
      .AW   (TRK_REC_AW)
  ) u_rec (
      .clk      (clk),
      .ram_wen  (rec_wr),
      .ram_waddr(rec_wr_addr),
      .ram_wdata({loop_window16, ctl_trk_phase_en, rec_phase, loop_time16}),
      .ram_ren  (rec_ram_ren),
      .ram_raddr(rec_ram_raddr),
      .ram_rdata(rec_ram_rdata)
  );

  // Fields of the array's output
  wire [RFL_TRK_PHASE_W-1:0] rec_out_phase = rec_ram_rdata[RFL_TRK_TIME_W+:RFL_TRK_PHASE_W];
  wire [RFL_TRK_TIME_W-1:0] rec_out_window = rec_ram_rdata[TRK_WORD_W-1-:RFL_TRK_TIME_W];

  // A record not written since the last reset reads as zero
  reg eq_rd_last;
  reg eq_rd_valid;
  reg che_rd_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_rd_last   <= 1'b0;
      eq_rd_valid  <= 1'b0;
      rec_rd_valid <= 1'b0;
      che_rd_valid <= 1'b0;
    end else if (srst) begin
      eq_rd_last   <= 1'b0;
      eq_rd_valid  <= 1'b0;
      rec_rd_valid <= 1'b0;
      che_rd_valid <= 1'b0;
    end else begin
      eq_rd_last <= eq_trk_rd_en;
      if (eq_trk_rd_en) begin
        eq_rd_valid <= rec_valid[eq_rd_addr];
      end else if (rec_rd_en) begin
        rec_rd_valid <= rec_valid[rec_rd_addr];
      end else if (che_rd_gnt) begin
        che_rd_valid <= rec_valid[che_rd_addr];
      end
    end
  end

  // The equalizer gets the window timing in place of the timing, because a
  // timing correction moves no window. Hold its word after the read cycle,
  // because an engine read may change the RAM output before the equalizer
  // reads again.
  wire [TRK_EQ_W-1:0] eq_rd_word = eq_rd_valid ? {rec_out_phase, rec_out_window} : {TRK_EQ_W{1'b0}};
  reg  [TRK_EQ_W-1:0] eq_rd_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_rd_hold <= {TRK_EQ_W{1'b0}};
    end else if (srst) begin
      eq_rd_hold <= {TRK_EQ_W{1'b0}};
    end else if (eq_rd_last) begin
      eq_rd_hold <= eq_rd_word;
    end
  end

  wire [TRK_EQ_W-1:0] eq_rec = eq_rd_last ? eq_rd_word : eq_rd_hold;

  assign trk_rec_phase = eq_rec[TRK_EQ_W-1:RFL_TRK_TIME_W];
  assign trk_rec_window = eq_rec[RFL_TRK_TIME_W-1:0];

  // The chest reads the window timing of its record, valid in the cycle
  // after its grant
  assign trk_che_rec_gnt = che_rd_gnt;
  assign trk_che_rec_window = che_rd_valid ? rec_out_window : {RFL_TRK_TIME_W{1'b0}};

endmodule
