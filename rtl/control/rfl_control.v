// Control: APB registers, jobs and status

module rfl_control (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq,
    ctl_srst,
    ctl_ing_dc_shift,
    ctl_ing_dc_freeze,
    ctl_ing_gain,
    ctl_ing_pwr_log2,
    ctl_ing_nco_freq,
    ctl_grid_start,
    ctl_grid_time,
    ctl_grid_frame,
    ctl_grid_slot,
    ctl_act_mu,
    ctl_act_win,
    ctl_act_carrier_phase,
    ctl_nbias,
    ctl_commit_req,
    ctl_prog_win,
    ctl_carrier_req,
    ctl_prog_mu,
    ctl_slip_req,
    ctl_slip_late,
    ctl_slot_job,
    ctl_slot_ctx,
    ctl_slot_need,
    ctl_ctx_desc,
    ctl_ctx_valid,
    ctl_ctx_abort,
    ctl_job_start,
    ctl_job_ctx,
    ctl_attach,
    ctl_attach_ctx,
    ctl_attach_expire,
    ctl_attach_expire_ctx,
    ctl_wcoef_we,
    ctl_wcoef_re,
    ctl_wcoef_addr,
    ctl_wcoef_wdata,
    che_wcoef_rvalid,
    che_wcoef_rdata,
    ing_time,
    ing_overrun,
    ing_drops,
    ing_dc_est0,
    ing_dc_est1,
    ing_pwr0,
    ing_pwr1,
    ing_clip0,
    ing_clip1,
    ing_pwr_ready,
    sym_slot_start,
    sym_frame,
    sym_slot,
    sym_sym,
    sym_sym_end,
    sym_end_sym,
    sym_slot_time,
    sym_grid_run,
    sym_grid_armed,
    sym_grid_started,
    sym_commit_take,
    sym_carrier_take,
    sym_mu,
    sym_slip_pending,
    fft_drop,
    fft_drop_ctx,
    eq_job_done,
    eq_job_ctx,
    eq_job_aborted,
    eq_job_beats,
    eq_out_idle,
    ctl_trk_freq_en,
    ctl_trk_time_en,
    ctl_trk_phase_en,
    ctl_trk_kf_p,
    ctl_trk_kf_i,
    ctl_trk_kt_p,
    ctl_trk_kt_i,
    ctl_trk_kf_l,
    ctl_trk_lock_th,
    ctl_trk_hold,
    ctl_trk_tlimit,
    trk_freq,
    trk_drift,
    trk_time,
    trk_tdrift,
    trk_hold,
    trk_lost,
    trk_unlock,
    trk_locked,
    trk_slips,
    trk_lost_ev,
    trk_unlock_ev,
    ctl_ssb_mu,
    ctl_ssb_case,
    ctl_ssb_l8,
    ctl_ssb_shift,
    ctl_search_start,
    ctl_search_len,
    ctl_search_thresh,
    ctl_search_spacing,
    ctl_search_det,
    ctl_serv_en,
    ctl_serv_nid,
    ctl_serv_index,
    ctl_serv_hf,
    ctl_serv_period,
    ctl_ssb_share,
    ctl_nbr_en,
    ctl_nbr_nid,
    ctl_nbr_offset,
    pss_peak_valid,
    pss_peak_time,
    pss_peak_nid2,
    pss_peak_ffo,
    ssb_res_ffo,
    pss_peak_metric,
    pss_search_busy,
    ssb_res_detected,
    ssb_res_nid,
    ssb_res_index,
    ssb_res_half,
    ssb_res_hf_time,
    ssb_res_rsrp,
    ssb_res_sinr,
    ssb_search_done,
    ssb_meas_valid,
    ssb_meas_time,
    ssb_meas_rsrp,
    ssb_meas_sinr,
    ssb_meas_count,
    ssb_meas_skipped,
    ssb_meas_post,
    ssb_skipped,
    ssb_pbch_drop,
    ssb_pbch_none,
    ssb_pbch_none_ctx,
    cs_final_done,
    cs_final_ctx,
    cs_final_kind,
    cs_out_idle,
    pdc_none,
    pdc_none_ctx,
    pdc_cs_beats
);

  `include "rfl_defs.vh"
  `include "rfl_regs.vh"

  localparam integer JOB_PART_W = RFL_D_MU_BIT;
  localparam integer CARRIER_W = RFL_D_PD_LSB - RFL_D_MU_BIT;
  localparam integer FIFO_W = JOB_PART_W + RFL_D_PD_W;
  localparam integer ENTRY_W = RFL_TAG_W + RFL_STAT_W + 2 * RFL_BEAT_CNT_W;
  localparam integer LEVEL_W = 3;
  localparam integer SRST_CNT_W = 3;
  localparam [SRST_CNT_W-1:0] SRST_LAST = 3'd7;

  // Defined bits of the general registers
  localparam [31:0] MASK_IRQ = 32'h0003_FFFF;
  localparam [31:0] MASK_CARRIER = 32'h0FFF_7F01;
  localparam [31:0] MASK_WINDOW = 32'h0000_007F;
  localparam [31:0] MASK_WORD = 32'hFFFF_FFFF;
  localparam [31:0] MASK_GRID_POS = 32'h03FF_001F;
  localparam [31:0] MASK_ING = 32'h001F_071F;

  // Reset values
  localparam [31:0] RESET_CARRIER = 32'h0000_6A00;
  localparam [31:0] RESET_WINDOW = 32'h0000_0010;
  localparam [31:0] RESET_ING = 32'h000C_040A;

  localparam [RFL_SLOT_W-1:0] SLOTS_15K = 5'd10;
  localparam [RFL_SLOT_W-1:0] SLOTS_30K = 5'd20;
  localparam integer WCOEF_LAST_INT = RFL_WCOEF_DEPTH - 1;
  localparam [RFL_WCOEF_AW-1:0] WCOEF_LAST = WCOEF_LAST_INT[RFL_WCOEF_AW-1:0];

  localparam integer COEF_W = 2;
  localparam [COEF_W-1:0] COEF_IDLE = 2'd0;
  localparam [COEF_W-1:0] COEF_WAIT = 2'd1;
  localparam [COEF_W-1:0] COEF_DONE = 2'd2;

  localparam integer NBIAS_W = 16;
  localparam integer NBIAS_AW = 3;
  localparam integer NBIAS_SPAN_INT = 4 * RFL_WSET_N;
  localparam [RFL_APB_AW-1:0] NBIAS_SPAN = NBIAS_SPAN_INT[RFL_APB_AW-1:0];

  input wire clk;
  input wire rst_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [RFL_APB_AW-1:0] apb_paddr;
  input wire [31:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  // PPROT is ignored by the specification
  input wire [2:0] apb_pprot;
  // The grid numerology equals the active bank's, which is used instead
  input wire sym_mu;
  // Only the bound checker looks at the search unit's busy flag
  input wire pss_search_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [31:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output reg irq;
  output reg ctl_srst;
  output wire [3:0] ctl_ing_dc_shift;
  output wire ctl_ing_dc_freeze;
  output wire [2:0] ctl_ing_gain;
  output wire [4:0] ctl_ing_pwr_log2;
  output wire [31:0] ctl_ing_nco_freq;
  output reg ctl_grid_start;
  output wire [RFL_TIME_W-1:0] ctl_grid_time;
  output wire [RFL_FRAME_W-1:0] ctl_grid_frame;
  output wire [RFL_SLOT_W-1:0] ctl_grid_slot;
  output wire ctl_act_mu;
  output wire [RFL_WIN_W-1:0] ctl_act_win;
  output wire [31:0] ctl_act_carrier_phase;
  output wire [RFL_WSET_N*NBIAS_W-1:0] ctl_nbias;
  output reg ctl_commit_req;
  output wire [RFL_WIN_W-1:0] ctl_prog_win;
  output reg ctl_carrier_req;
  output wire ctl_prog_mu;
  output reg ctl_slip_req;
  output reg ctl_slip_late;
  output wire ctl_slot_job;
  output wire [RFL_CTX_W-1:0] ctl_slot_ctx;
  output wire [RFL_NSYM-1:0] ctl_slot_need;
  output wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  output wire [RFL_NCTX-1:0] ctl_ctx_valid;
  output wire [RFL_NCTX-1:0] ctl_ctx_abort;
  output wire ctl_job_start;
  output wire [RFL_CTX_W-1:0] ctl_job_ctx;
  output wire ctl_attach;
  output wire [RFL_CTX_W-1:0] ctl_attach_ctx;
  output wire ctl_attach_expire;
  output wire [RFL_CTX_W-1:0] ctl_attach_expire_ctx;
  output reg ctl_wcoef_we;
  output reg ctl_wcoef_re;
  output reg [RFL_WCOEF_AW-1:0] ctl_wcoef_addr;
  output reg [RFL_WCOEF_W-1:0] ctl_wcoef_wdata;
  input wire che_wcoef_rvalid;
  input wire [RFL_WCOEF_W-1:0] che_wcoef_rdata;
  input wire [RFL_TIME_W-1:0] ing_time;
  input wire ing_overrun;
  input wire [31:0] ing_drops;
  input wire [31:0] ing_dc_est0;
  input wire [31:0] ing_dc_est1;
  input wire [31:0] ing_pwr0;
  input wire [31:0] ing_pwr1;
  input wire [15:0] ing_clip0;
  input wire [15:0] ing_clip1;
  input wire ing_pwr_ready;
  input wire sym_slot_start;
  input wire [RFL_FRAME_W-1:0] sym_frame;
  input wire [RFL_SLOT_W-1:0] sym_slot;
  input wire [RFL_SYM_W-1:0] sym_sym;
  input wire sym_sym_end;
  input wire [RFL_SYM_W-1:0] sym_end_sym;
  input wire [RFL_TIME_W-1:0] sym_slot_time;
  input wire sym_grid_run;
  input wire sym_grid_armed;
  input wire sym_grid_started;
  input wire sym_commit_take;
  input wire sym_carrier_take;
  input wire [3:0] sym_slip_pending;
  input wire fft_drop;
  input wire [RFL_CTX_W-1:0] fft_drop_ctx;
  input wire eq_job_done;
  input wire [RFL_CTX_W-1:0] eq_job_ctx;
  input wire eq_job_aborted;
  input wire [RFL_BEAT_CNT_W-1:0] eq_job_beats;
  input wire eq_out_idle;
  output wire ctl_trk_freq_en;
  output wire ctl_trk_time_en;
  output wire ctl_trk_phase_en;
  output wire [3:0] ctl_trk_kf_p;
  output wire [3:0] ctl_trk_kf_i;
  output wire [3:0] ctl_trk_kt_p;
  output wire [3:0] ctl_trk_kt_i;
  output wire [3:0] ctl_trk_kf_l;
  output wire [3:0] ctl_trk_lock_th;
  output wire [15:0] ctl_trk_hold;
  output wire [15:0] ctl_trk_tlimit;
  input wire [31:0] trk_freq;
  input wire [31:0] trk_drift;
  input wire [31:0] trk_time;
  input wire [31:0] trk_tdrift;
  input wire trk_hold;
  input wire trk_lost;
  input wire trk_unlock;
  input wire trk_locked;
  input wire [15:0] trk_slips;
  input wire trk_lost_ev;
  input wire trk_unlock_ev;
  output wire ctl_ssb_mu;
  output wire [1:0] ctl_ssb_case;
  output wire ctl_ssb_l8;
  output wire [15:0] ctl_ssb_shift;
  output wire ctl_search_start;
  output wire [23:0] ctl_search_len;
  output wire [15:0] ctl_search_thresh;
  output wire [7:0] ctl_search_spacing;
  output wire [15:0] ctl_search_det;
  output wire ctl_serv_en;
  output wire [RFL_NID_W-1:0] ctl_serv_nid;
  output wire [RFL_SSB_IDX_W-1:0] ctl_serv_index;
  output wire ctl_serv_hf;
  output wire [2:0] ctl_serv_period;
  output wire [3:0] ctl_ssb_share;
  output wire [RFL_NNBR-1:0] ctl_nbr_en;
  output wire [RFL_NNBR*RFL_NID_W-1:0] ctl_nbr_nid;
  output wire [RFL_NNBR*16-1:0] ctl_nbr_offset;
  input wire [RFL_NPEAK-1:0] pss_peak_valid;
  input wire [RFL_NPEAK*RFL_TIME_W-1:0] pss_peak_time;
  input wire [RFL_NPEAK*RFL_NID2_W-1:0] pss_peak_nid2;
  input wire [RFL_NPEAK*32-1:0] pss_peak_ffo;
  input wire [RFL_NPEAK*32-1:0] ssb_res_ffo;
  input wire [RFL_NPEAK*RFL_METRIC_W-1:0] pss_peak_metric;
  input wire [RFL_NPEAK-1:0] ssb_res_detected;
  input wire [RFL_NPEAK*RFL_NID_W-1:0] ssb_res_nid;
  input wire [RFL_NPEAK*RFL_SSB_IDX_W-1:0] ssb_res_index;
  input wire [RFL_NPEAK-1:0] ssb_res_half;
  input wire [RFL_NPEAK*RFL_TIME_W-1:0] ssb_res_hf_time;
  input wire [RFL_NPEAK*RFL_RSRP_W-1:0] ssb_res_rsrp;
  input wire [RFL_NPEAK*RFL_SSINR_W-1:0] ssb_res_sinr;
  input wire ssb_search_done;
  input wire [RFL_NMEAS-1:0] ssb_meas_valid;
  input wire [RFL_NMEAS*RFL_TIME_W-1:0] ssb_meas_time;
  input wire [RFL_NMEAS*RFL_RSRP_W-1:0] ssb_meas_rsrp;
  input wire [RFL_NMEAS*RFL_SSINR_W-1:0] ssb_meas_sinr;
  input wire [RFL_NMEAS*16-1:0] ssb_meas_count;
  input wire [RFL_NMEAS-1:0] ssb_meas_skipped;
  input wire ssb_meas_post;
  input wire ssb_skipped;
  input wire ssb_pbch_drop;
  input wire ssb_pbch_none;
  input wire [RFL_CTX_W-1:0] ssb_pbch_none_ctx;
  input wire cs_final_done;
  input wire [RFL_CTX_W-1:0] cs_final_ctx;
  input wire [1:0] cs_final_kind;
  input wire cs_out_idle;
  input wire pdc_none;
  input wire [RFL_CTX_W-1:0] pdc_none_ctx;
  input wire [RFL_NCTX*RFL_BEAT_CNT_W-1:0] pdc_cs_beats;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] byte_mask;
    input [31:0] field_mask;
    begin
      merge = ((old_value & ~byte_mask) | (new_value & byte_mask)) & field_mask;
    end
  endfunction

  // APB address phase
  reg [RFL_APB_AW-1:0] apb_addr_q;
  reg [31:0] apb_wdata_q;
  reg [3:0] apb_strb_q;
  reg apb_write_q;
  reg apb_addr_ok;
  reg [COEF_W-1:0] coef_state;
  reg [RFL_WCOEF_W-1:0] coef_rdata;

  wire apb_setup = apb_psel && !apb_penable;
  wire apb_access = apb_psel && apb_penable;
  wire coef_read = apb_access && apb_addr_ok && !apb_write_q && (apb_addr_q == RFL_REG_WCOEF_DATA);
  wire coef_stall = coef_read && (coef_state != COEF_DONE);
  wire apb_done = apb_access && apb_addr_ok && !coef_stall;
  wire reg_wr = apb_done && apb_write_q;
  wire reg_rd = apb_done && !apb_write_q;

  // Capture the transfer in its setup phase, or in its first access cycle
  // when the setup phase fell into reset.
  wire apb_capture = apb_setup || (apb_access && !apb_addr_ok);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_addr_q  <= {RFL_APB_AW{1'b0}};
      apb_wdata_q <= 32'd0;
      apb_strb_q  <= 4'd0;
      apb_write_q <= 1'b0;
      apb_addr_ok <= 1'b0;
    end else if (apb_capture) begin
      apb_addr_q  <= apb_paddr;
      apb_wdata_q <= apb_pwdata;
      apb_strb_q  <= apb_pstrb;
      apb_write_q <= apb_pwrite;
      apb_addr_ok <= 1'b1;
    end else if (apb_done) begin
      apb_addr_ok <= 1'b0;
    end
  end

  // Register PREADY from the next cycle's wait. The reset clears it, so the
  // access that follows a setup phase in reset waits one cycle, and no reset
  // net reaches the ready as data.
  wire coef_capture = apb_capture && !apb_pwrite && (apb_paddr == RFL_REG_WCOEF_DATA);
  wire coef_waiting = coef_stall && !((coef_state == COEF_WAIT) && che_wcoef_rvalid);
  reg  apb_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
    end else begin
      apb_ready_q <= !(coef_capture || coef_waiting);
    end
  end

  assign apb_pready = apb_ready_q;

  wire [31:0] wmask = {
    {8{apb_strb_q[3]}}, {8{apb_strb_q[2]}}, {8{apb_strb_q[1]}}, {8{apb_strb_q[0]}}
  };
  wire [31:0] wdata_m = apb_wdata_q & wmask;

  // Register decode
  wire aligned = (apb_addr_q[1:0] == 2'b00);
  wire hit_id = aligned && (apb_addr_q == RFL_REG_ID);
  wire hit_ctrl = aligned && (apb_addr_q == RFL_REG_CTRL);
  wire hit_state = aligned && (apb_addr_q == RFL_REG_STATE);
  wire hit_events = aligned && (apb_addr_q == RFL_REG_EVENTS);
  wire hit_irq_mask = aligned && (apb_addr_q == RFL_REG_IRQ_MASK);
  wire hit_sample_time = aligned && (apb_addr_q == RFL_REG_SAMPLE_TIME);
  wire hit_slot_time = aligned && (apb_addr_q == RFL_REG_SLOT_TIME);
  wire hit_position = aligned && (apb_addr_q == RFL_REG_POSITION);
  wire hit_input_drops = aligned && (apb_addr_q == RFL_REG_INPUT_DROPS);
  wire hit_carrier = aligned && (apb_addr_q == RFL_REG_CARRIER);
  wire hit_window = aligned && (apb_addr_q == RFL_REG_WINDOW);
  wire hit_carrier_phase = aligned && (apb_addr_q == RFL_REG_CARRIER_PHASE);
  wire hit_grid_time = aligned && (apb_addr_q == RFL_REG_GRID_TIME);
  wire hit_grid_pos = aligned && (apb_addr_q == RFL_REG_GRID_POS);
  wire hit_slip = aligned && (apb_addr_q == RFL_REG_SLIP);
  wire hit_carrier_act = aligned && (apb_addr_q == RFL_REG_CARRIER_ACT);
  wire hit_window_act = aligned && (apb_addr_q == RFL_REG_WINDOW_ACT);
  wire hit_carrier_phase_act = aligned && (apb_addr_q == RFL_REG_CARRIER_PHASE_ACT);
  wire hit_ing_ctrl = aligned && (apb_addr_q == RFL_REG_ING_CTRL);
  wire hit_nco_freq = aligned && (apb_addr_q == RFL_REG_NCO_FREQ);
  wire hit_dc_est0 = aligned && (apb_addr_q == RFL_REG_DC_EST0);
  wire hit_dc_est1 = aligned && (apb_addr_q == RFL_REG_DC_EST1);
  wire hit_pwr0 = aligned && (apb_addr_q == RFL_REG_PWR0);
  wire hit_pwr1 = aligned && (apb_addr_q == RFL_REG_PWR1);
  wire hit_clip = aligned && (apb_addr_q == RFL_REG_CLIP);
  wire hit_wcoef_addr = aligned && (apb_addr_q == RFL_REG_WCOEF_ADDR);
  wire hit_wcoef_data = aligned && (apb_addr_q == RFL_REG_WCOEF_DATA);
  wire hit_job_push = aligned && (apb_addr_q == RFL_REG_JOB_PUSH);
  wire hit_attach = aligned && (apb_addr_q == RFL_REG_ATTACH);
  wire hit_status = aligned && (apb_addr_q == RFL_REG_STATUS);
  wire hit_status_beats = aligned && (apb_addr_q == RFL_REG_STATUS_BEATS);
  wire hit_status_pop = aligned && (apb_addr_q == RFL_REG_STATUS_POP);
  wire [RFL_APB_AW-1:0] nbias_offset = apb_addr_q - RFL_REG_NBIAS_BASE;
  wire hit_nbias = aligned && (apb_addr_q >= RFL_REG_NBIAS_BASE) && (nbias_offset < NBIAS_SPAN);
  wire [NBIAS_AW-1:0] nbias_sel = nbias_offset[2+:NBIAS_AW];
  wire hit_stage;
  wire ssb_hit_rw;
  wire ssb_hit_ro;
  wire trk_hit_rw;
  wire trk_hit_ro;

  wire hit_read_only = hit_id || hit_state || hit_sample_time || hit_slot_time || hit_position
      || hit_input_drops || hit_carrier_act || hit_window_act || hit_carrier_phase_act
      || hit_dc_est0 || hit_dc_est1 || hit_pwr0 || hit_pwr1 || hit_clip || hit_status
      || hit_status_beats || ssb_hit_ro || trk_hit_ro;
  wire hit_writable = hit_ctrl || hit_events || hit_irq_mask || hit_carrier || hit_window
      || hit_carrier_phase || hit_grid_time || hit_grid_pos || hit_slip || hit_ing_ctrl
      || hit_nco_freq || hit_wcoef_addr || hit_wcoef_data || hit_job_push || hit_attach
      || hit_status_pop || hit_stage || hit_nbias || ssb_hit_rw || trk_hit_rw;
  wire hit_any = hit_read_only || hit_writable;

  // Register state
  reg [RFL_EV_N-1:0] events;
  reg [31:0] irq_mask;
  reg [31:0] prog_carrier;
  reg [31:0] prog_window;
  reg [31:0] prog_carrier_phase;
  reg [31:0] act_carrier;
  reg [31:0] act_window;
  reg [31:0] act_carrier_phase;
  reg [NBIAS_W-1:0] nbias[0:RFL_WSET_N-1];
  reg [31:0] grid_time;
  reg [31:0] grid_pos;
  reg [31:0] ing_ctrl;
  reg [31:0] nco_freq;
  reg [RFL_WCOEF_AW-1:0] wcoef_addr;
  reg [SRST_CNT_W-1:0] srst_count;

  // Staging registers and attach window
  wire [JOB_PART_W-1:0] stg_job;
  wire [RFL_D_PD_W-1:0] stg_pd;
  wire [RFL_SLOT_W-1:0] stg_slot;
  wire stg_pdsch;
  wire stg_pending;
  wire stg_cs_bad;
  wire [RFL_RB_W:0] stg_cs_top0;
  wire [RFL_RB_W:0] stg_cs_top1;
  wire stg_pd_static_bad;
  wire stg_pd_empty;
  wire [RFL_RB_W-1:0] stg_pd_top;
  wire [RFL_D_PD_W-1:0] att_pd;
  wire att_pd_static_bad;
  wire att_pd_empty;
  wire [RFL_RB_W-1:0] att_pd_top;
  wire [31:0] stg_rdata;

  rfl_control_stage u_stage (
      .clk              (clk),
      .rst_n            (rst_n),
      .stg_we           (reg_wr),
      .stg_addr         (apb_addr_q),
      .stg_wdata        (apb_wdata_q),
      .stg_wmask        (wmask),
      .stg_hit          (hit_stage),
      .stg_rdata        (stg_rdata),
      .stg_job          (stg_job),
      .stg_pd           (stg_pd),
      .stg_slot         (stg_slot),
      .stg_pdsch        (stg_pdsch),
      .stg_pending      (stg_pending),
      .stg_cs_bad       (stg_cs_bad),
      .stg_cs_top0      (stg_cs_top0),
      .stg_cs_top1      (stg_cs_top1),
      .stg_pd_static_bad(stg_pd_static_bad),
      .stg_pd_empty     (stg_pd_empty),
      .stg_pd_top       (stg_pd_top),
      .att_pd           (att_pd),
      .att_pd_static_bad(att_pd_static_bad),
      .att_pd_empty     (att_pd_empty),
      .att_pd_top       (att_pd_top)
  );

  // Descriptor checks against the active carrier
  wire act_mu = act_carrier[RFL_CARRIER_MU];
  wire [RFL_RB_W-1:0] act_nrb = act_carrier[RFL_CARRIER_NRB_LSB+:RFL_RB_W];
  wire [RFL_SLOT_W-1:0] act_slots = act_mu ? SLOTS_30K : SLOTS_15K;
  wire [CARRIER_W-1:0] act_carrier_desc = {
    act_carrier[RFL_CARRIER_CRB0_LSB+:RFL_CRB_W], act_nrb, act_mu
  };
  wire stg_pd_bad = stg_pd_static_bad || stg_pd_empty || (stg_pd_top >= act_nrb);
  wire att_pd_bad = att_pd_static_bad || att_pd_empty || (att_pd_top >= act_nrb);
  wire stg_cs_over = (stg_cs_top0 > {1'b0, act_nrb}) || (stg_cs_top1 > {1'b0, act_nrb});
  wire stg_bad = (stg_slot >= act_slots) || (stg_pending && !stg_pdsch)
      || (stg_pdsch && !stg_pending && stg_pd_bad) || stg_cs_bad || stg_cs_over;

  // Jobs and status
  wire [LEVEL_W-1:0] job_level;
  wire job_full;
  wire att_ok;
  wire [RFL_NCTX-1:0] st_end_req;
  wire [RFL_NCTX*ENTRY_W-1:0] st_end_entry;
  wire st_bnd_req;
  wire [ENTRY_W-1:0] st_bnd_entry;
  wire st_bnd_ready;
  wire ev_late;
  wire ev_no_ctx;
  wire ev_missed;
  wire ev_rebuf;
  wire st_head_valid;
  wire [ENTRY_W-1:0] st_head;
  wire [LEVEL_W-1:0] st_level;
  wire ev_posted;
  wire ev_lost;

  wire wr_push = reg_wr && hit_job_push;
  wire wr_attach = reg_wr && hit_attach;
  wire push_ok = !ctl_srst && !job_full && !stg_bad;
  wire attach_ok = !ctl_srst && att_ok && !att_pd_bad;
  wire job_push = wr_push && push_ok;

  rfl_control_jobs u_jobs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .srst                 (ctl_srst),
      .jb_push              (job_push),
      .jb_push_data         ({stg_pd, stg_job}),
      .jb_level             (job_level),
      .jb_full              (job_full),
      .jb_act_carrier       (act_carrier_desc),
      .jb_att_req           (wr_attach && attach_ok),
      .jb_att_tag           (wdata_m[RFL_TAG_W-1:0]),
      .jb_att_pd            (att_pd),
      .jb_att_ok            (att_ok),
      .sym_slot_start       (sym_slot_start),
      .sym_frame            (sym_frame),
      .sym_slot             (sym_slot),
      .sym_sym_end          (sym_sym_end),
      .sym_end_sym          (sym_end_sym),
      .fft_drop             (fft_drop),
      .fft_drop_ctx         (fft_drop_ctx),
      .eq_job_done          (eq_job_done),
      .eq_job_ctx           (eq_job_ctx),
      .eq_job_aborted       (eq_job_aborted),
      .eq_job_beats         (eq_job_beats),
      .cs_final_done        (cs_final_done),
      .cs_final_ctx         (cs_final_ctx),
      .cs_final_kind        (cs_final_kind),
      .ssb_pbch_none        (ssb_pbch_none),
      .ssb_pbch_none_ctx    (ssb_pbch_none_ctx),
      .pdc_none             (pdc_none),
      .pdc_none_ctx         (pdc_none_ctx),
      .pdc_cs_beats         (pdc_cs_beats),
      .st_end_req           (st_end_req),
      .st_end_entry         (st_end_entry),
      .st_bnd_req           (st_bnd_req),
      .st_bnd_entry         (st_bnd_entry),
      .st_bnd_ready         (st_bnd_ready),
      .jb_ev_late           (ev_late),
      .jb_ev_no_ctx         (ev_no_ctx),
      .jb_ev_missed         (ev_missed),
      .jb_ev_rebuf          (ev_rebuf),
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
      .ctl_attach_expire_ctx(ctl_attach_expire_ctx)
  );

  rfl_control_status u_status (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (ctl_srst),
      .st_end_req   (st_end_req),
      .st_end_entry (st_end_entry),
      .st_bnd_req   (st_bnd_req),
      .st_bnd_entry (st_bnd_entry),
      .st_bnd_ready (st_bnd_ready),
      .st_pop       (reg_wr && hit_status_pop),
      .st_head_valid(st_head_valid),
      .st_head      (st_head),
      .st_level     (st_level),
      .st_posted    (ev_posted),
      .st_lost      (ev_lost)
  );

  // SSB path and tracking registers
  wire [31:0] ssb_rdata;
  wire [31:0] trk_rdata;

  rfl_control_ssb u_ssb (
      .clk               (clk),
      .rst_n             (rst_n),
      .srst              (ctl_srst),
      .ssb_we            (reg_wr),
      .ssb_addr          (apb_addr_q),
      .ssb_wdata         (apb_wdata_q),
      .ssb_wmask         (wmask),
      .ssb_hit_rw        (ssb_hit_rw),
      .ssb_hit_ro        (ssb_hit_ro),
      .ssb_rdata         (ssb_rdata),
      .ctl_ssb_mu        (ctl_ssb_mu),
      .ctl_ssb_case      (ctl_ssb_case),
      .ctl_ssb_l8        (ctl_ssb_l8),
      .ctl_ssb_shift     (ctl_ssb_shift),
      .ctl_search_start  (ctl_search_start),
      .ctl_search_len    (ctl_search_len),
      .ctl_search_thresh (ctl_search_thresh),
      .ctl_search_spacing(ctl_search_spacing),
      .ctl_search_det    (ctl_search_det),
      .ctl_serv_en       (ctl_serv_en),
      .ctl_serv_nid      (ctl_serv_nid),
      .ctl_serv_index    (ctl_serv_index),
      .ctl_serv_hf       (ctl_serv_hf),
      .ctl_serv_period   (ctl_serv_period),
      .ctl_ssb_share     (ctl_ssb_share),
      .ctl_nbr_en        (ctl_nbr_en),
      .ctl_nbr_nid       (ctl_nbr_nid),
      .ctl_nbr_offset    (ctl_nbr_offset),
      .pss_peak_valid    (pss_peak_valid),
      .pss_peak_time     (pss_peak_time),
      .pss_peak_nid2     (pss_peak_nid2),
      .pss_peak_ffo      (pss_peak_ffo),
      .ssb_res_ffo       (ssb_res_ffo),
      .pss_peak_metric   (pss_peak_metric),
      .ssb_res_detected  (ssb_res_detected),
      .ssb_res_nid       (ssb_res_nid),
      .ssb_res_index     (ssb_res_index),
      .ssb_res_half      (ssb_res_half),
      .ssb_res_hf_time   (ssb_res_hf_time),
      .ssb_res_rsrp      (ssb_res_rsrp),
      .ssb_res_sinr      (ssb_res_sinr),
      .ssb_search_done   (ssb_search_done),
      .ssb_meas_valid    (ssb_meas_valid),
      .ssb_meas_time     (ssb_meas_time),
      .ssb_meas_rsrp     (ssb_meas_rsrp),
      .ssb_meas_sinr     (ssb_meas_sinr),
      .ssb_meas_count    (ssb_meas_count),
      .ssb_meas_skipped  (ssb_meas_skipped)
  );

  rfl_control_trk u_trk (
      .clk             (clk),
      .rst_n           (rst_n),
      .trk_we          (reg_wr),
      .trk_addr        (apb_addr_q),
      .trk_wdata       (apb_wdata_q),
      .trk_wmask       (wmask),
      .trk_hit_rw      (trk_hit_rw),
      .trk_hit_ro      (trk_hit_ro),
      .trk_rdata       (trk_rdata),
      .ctl_trk_freq_en (ctl_trk_freq_en),
      .ctl_trk_time_en (ctl_trk_time_en),
      .ctl_trk_phase_en(ctl_trk_phase_en),
      .ctl_trk_kf_p    (ctl_trk_kf_p),
      .ctl_trk_kf_i    (ctl_trk_kf_i),
      .ctl_trk_kt_p    (ctl_trk_kt_p),
      .ctl_trk_kt_i    (ctl_trk_kt_i),
      .ctl_trk_kf_l    (ctl_trk_kf_l),
      .ctl_trk_lock_th (ctl_trk_lock_th),
      .ctl_trk_hold    (ctl_trk_hold),
      .ctl_trk_tlimit  (ctl_trk_tlimit),
      .trk_freq        (trk_freq),
      .trk_drift       (trk_drift),
      .trk_time        (trk_time),
      .trk_tdrift      (trk_tdrift),
      .trk_hold        (trk_hold),
      .trk_lost        (trk_lost),
      .trk_unlock      (trk_unlock),
      .trk_locked      (trk_locked),
      .trk_slips       (trk_slips)
  );

  // Write checks
  wire [31:0] carrier_new = merge(prog_carrier, apb_wdata_q, wmask, MASK_CARRIER);
  wire [31:0] window_new = merge(prog_window, apb_wdata_q, wmask, MASK_WINDOW);
  wire [RFL_WCOEF_AW-1:0] wcoef_addr_new = (wcoef_addr & ~wmask[RFL_WCOEF_AW-1:0])
      | wdata_m[RFL_WCOEF_AW-1:0];
  wire [RFL_RB_W-1:0] carrier_new_nrb = carrier_new[RFL_CARRIER_NRB_LSB+:RFL_RB_W];
  wire [RFL_RB_W-1:0] carrier_new_max = carrier_new[RFL_CARRIER_MU] ? RFL_RB_MAX30[RFL_RB_W-1:0]
      : RFL_RB_MAX[RFL_RB_W-1:0];
  wire carrier_bad = (carrier_new_nrb == {RFL_RB_W{1'b0}}) || (carrier_new_nrb > carrier_new_max);
  wire [31:0] irq_mask_new = merge(irq_mask, apb_wdata_q, wmask, MASK_IRQ);
  wire [31:0] carrier_phase_new = merge(prog_carrier_phase, apb_wdata_q, wmask, MASK_WORD);
  wire [NBIAS_W-1:0] nbias_new = (nbias[nbias_sel] & ~wmask[NBIAS_W-1:0]) | wdata_m[NBIAS_W-1:0];
  wire window_bad = (window_new[RFL_WIN_W-1:0] > RFL_WIN_MAX[RFL_WIN_W-1:0]);
  wire wcoef_addr_bad = (wcoef_addr_new > WCOEF_LAST);

  wire ctrl_soft = wdata_m[RFL_CTRL_SOFT_RESET];
  wire ctrl_commit = wdata_m[RFL_CTRL_COMMIT];
  wire ctrl_grid = wdata_m[RFL_CTRL_GRID_START];
  wire ctrl_bad = !ctrl_soft && ctrl_grid && (ctl_srst || sym_grid_run);

  wire write_bad = !hit_writable
      || (hit_ctrl && ctrl_bad)
      || (hit_carrier && carrier_bad)
      || (hit_window && window_bad)
      || (hit_wcoef_addr && wcoef_addr_bad)
      || (hit_job_push && !push_ok)
      || (hit_attach && !attach_ok);

  assign apb_pslverr = apb_done && (apb_write_q ? write_bad : !hit_any);

  wire wr_ok = reg_wr && !write_bad;
  wire wr_ctrl = wr_ok && hit_ctrl;
  wire srst_start = wr_ctrl && ctrl_soft && !ctl_srst;
  wire commit_now = wr_ctrl && !ctrl_soft && ctrl_commit;
  wire grid_stopped = !sym_grid_run || ctl_srst;

  // Soft reset sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_srst   <= 1'b0;
      srst_count <= {SRST_CNT_W{1'b0}};
    end else if (srst_start) begin
      ctl_srst   <= 1'b1;
      srst_count <= {SRST_CNT_W{1'b0}};
    end else if (ctl_srst) begin
      if (srst_count == SRST_LAST) begin
        ctl_srst <= !(eq_out_idle && cs_out_idle);
      end else begin
        srst_count <= srst_count + 1'b1;
      end
    end
  end

  // Programmed and active banks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_carrier       <= RESET_CARRIER;
      prog_window        <= RESET_WINDOW;
      prog_carrier_phase <= 32'd0;
      act_carrier        <= RESET_CARRIER;
      act_window         <= RESET_WINDOW;
      act_carrier_phase  <= 32'd0;
      ctl_commit_req     <= 1'b0;
      ctl_carrier_req    <= 1'b0;
    end else begin
      // Copy at the slot and subframe boundaries
      if (sym_commit_take && ctl_commit_req) begin
        act_window     <= prog_window;
        ctl_commit_req <= 1'b0;
      end
      if (sym_carrier_take && ctl_carrier_req) begin
        act_carrier       <= prog_carrier;
        act_carrier_phase <= prog_carrier_phase;
        ctl_carrier_req   <= 1'b0;
      end

      // Apply a waiting commit when a soft reset starts
      if (srst_start) begin
        if (ctl_commit_req) begin
          act_window <= prog_window;
        end
        if (ctl_carrier_req) begin
          act_carrier       <= prog_carrier;
          act_carrier_phase <= prog_carrier_phase;
        end
        ctl_commit_req  <= 1'b0;
        ctl_carrier_req <= 1'b0;
      end

      if (commit_now) begin
        if (grid_stopped) begin
          act_carrier       <= prog_carrier;
          act_window        <= prog_window;
          act_carrier_phase <= prog_carrier_phase;
          ctl_commit_req    <= 1'b0;
          ctl_carrier_req   <= 1'b0;
        end else begin
          ctl_commit_req  <= 1'b1;
          ctl_carrier_req <= 1'b1;
        end
      end

      if (wr_ok && hit_carrier) prog_carrier <= carrier_new;
      if (wr_ok && hit_window) prog_window <= window_new;
      if (wr_ok && hit_carrier_phase) prog_carrier_phase <= carrier_phase_new;
    end
  end

  // Noise biases, not banked
  integer set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (set = 0; set < RFL_WSET_N; set = set + 1) begin
        nbias[set] <= RFL_NBIAS_RESET[NBIAS_W-1:0];
      end
    end else if (wr_ok && hit_nbias) begin
      nbias[nbias_sel] <= nbias_new;
    end
  end

  genvar gs;
  generate
    for (gs = 0; gs < RFL_WSET_N; gs = gs + 1) begin : g_nbias_out
      assign ctl_nbias[gs*NBIAS_W+:NBIAS_W] = nbias[gs];
    end
  endgenerate

  wire [31:0] grid_time_new = merge(grid_time, apb_wdata_q, wmask, MASK_WORD);
  wire [31:0] grid_pos_new = merge(grid_pos, apb_wdata_q, wmask, MASK_GRID_POS);
  wire [31:0] ing_ctrl_new = merge(ing_ctrl, apb_wdata_q, wmask, MASK_ING);
  wire [31:0] nco_freq_new = merge(nco_freq, apb_wdata_q, wmask, MASK_WORD);

  // Plain read-write registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_mask   <= 32'd0;
      grid_time  <= 32'd0;
      grid_pos   <= 32'd0;
      ing_ctrl   <= RESET_ING;
      nco_freq   <= 32'd0;
      wcoef_addr <= {RFL_WCOEF_AW{1'b0}};
    end else begin
      if (wr_ok && hit_irq_mask) irq_mask <= irq_mask_new;
      if (wr_ok && hit_grid_time) grid_time <= grid_time_new;
      if (wr_ok && hit_grid_pos) grid_pos <= grid_pos_new;
      if (wr_ok && hit_ing_ctrl) ing_ctrl <= ing_ctrl_new;
      if (wr_ok && hit_nco_freq) nco_freq <= nco_freq_new;
      if (wr_ok && hit_wcoef_addr) begin
        wcoef_addr <= wcoef_addr_new;
      end else if (wr_ok && hit_wcoef_data) begin
        wcoef_addr <= (wcoef_addr == WCOEF_LAST) ? {RFL_WCOEF_AW{1'b0}} : wcoef_addr + 1'b1;
      end
    end
  end

  // Pulses to the datapath
  wire slip_late = wdata_m[RFL_SLIP_LATE];
  wire slip_early = wdata_m[RFL_SLIP_EARLY];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_grid_start <= 1'b0;
      ctl_slip_req   <= 1'b0;
      ctl_slip_late  <= 1'b0;
    end else begin
      ctl_grid_start <= wr_ctrl && !ctrl_soft && ctrl_grid;
      ctl_slip_req   <= wr_ok && hit_slip && (slip_late != slip_early) && !ctl_srst;
      if (wr_ok && hit_slip) ctl_slip_late <= slip_late;
    end
  end

  // Coefficient port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_state      <= COEF_IDLE;
      coef_rdata      <= {RFL_WCOEF_W{1'b0}};
      ctl_wcoef_we    <= 1'b0;
      ctl_wcoef_re    <= 1'b0;
      ctl_wcoef_addr  <= {RFL_WCOEF_AW{1'b0}};
      ctl_wcoef_wdata <= {RFL_WCOEF_W{1'b0}};
    end else begin
      ctl_wcoef_we <= 1'b0;
      ctl_wcoef_re <= 1'b0;
      if (wr_ok && hit_wcoef_data) begin
        ctl_wcoef_we    <= 1'b1;
        ctl_wcoef_addr  <= wcoef_addr;
        ctl_wcoef_wdata <= wdata_m[RFL_WCOEF_W-1:0];
      end
      case (coef_state)
        COEF_IDLE: begin
          // A read waits for the end of a soft reset
          if (coef_read && !ctl_srst) begin
            ctl_wcoef_re   <= 1'b1;
            ctl_wcoef_addr <= wcoef_addr;
            coef_state     <= COEF_WAIT;
          end
        end
        COEF_WAIT: begin
          if (che_wcoef_rvalid) begin
            coef_rdata <= che_wcoef_rdata;
            coef_state <= COEF_DONE;
          end
        end
        default: coef_state <= COEF_IDLE;
      endcase
    end
  end

  // Events and interrupt
  wire [RFL_EV_N-1:0] event_set;
  assign event_set[RFL_EV_INPUT_OVERRUN] = ing_overrun;
  assign event_set[RFL_EV_REBUF_OVERRUN] = ev_rebuf;
  assign event_set[RFL_EV_JOB_LATE] = ev_late;
  assign event_set[RFL_EV_PUSH_REFUSED] = wr_push && !ctl_srst && job_full;
  assign event_set[RFL_EV_NO_CONTEXT] = ev_no_ctx;
  assign event_set[RFL_EV_INVALID_DESC] = wr_push && !ctl_srst && stg_bad;
  assign event_set[RFL_EV_ATTACH_REFUSED] = wr_attach && !attach_ok;
  assign event_set[RFL_EV_ATTACH_MISSED] = ev_missed;
  assign event_set[RFL_EV_STATUS_POSTED] = ev_posted;
  assign event_set[RFL_EV_STATUS_LOST] = ev_lost;
  assign event_set[RFL_EV_POWER_READY] = ing_pwr_ready;
  assign event_set[RFL_EV_GRID_STARTED] = sym_grid_started;
  assign event_set[RFL_EV_SEARCH_DONE] = ssb_search_done;
  assign event_set[RFL_EV_SSB_MEAS] = ssb_meas_post;
  assign event_set[RFL_EV_SSB_SKIPPED] = ssb_skipped;
  assign event_set[RFL_EV_PBCH_DROP] = ssb_pbch_drop;
  assign event_set[RFL_EV_TRACK_LOST] = trk_lost_ev;
  assign event_set[RFL_EV_TIMING_UNLOCK] = trk_unlock_ev;

  wire [RFL_EV_N-1:0] event_clear = (wr_ok && hit_events) ? wdata_m[RFL_EV_N-1:0] : {RFL_EV_N{1'b0}};
  wire [RFL_EV_N-1:0] events_next = (events & ~event_clear) | event_set;
  wire [RFL_EV_N-1:0] irq_mask_next = (wr_ok && hit_irq_mask)
      ? irq_mask_new[RFL_EV_N-1:0] : irq_mask[RFL_EV_N-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= {RFL_EV_N{1'b0}};
      irq    <= 1'b0;
    end else begin
      events <= events_next;
      irq    <= |(events_next & irq_mask_next);
    end
  end

  // Outputs from registers
  assign ctl_ing_dc_shift = ing_ctrl[RFL_ING_DC_SHIFT_LSB+:4];
  assign ctl_ing_dc_freeze = ing_ctrl[RFL_ING_DC_FREEZE];
  assign ctl_ing_gain = ing_ctrl[RFL_ING_GAIN_LSB+:3];
  assign ctl_ing_pwr_log2 = ing_ctrl[RFL_ING_PWR_LOG2_LSB+:5];
  assign ctl_ing_nco_freq = nco_freq;
  assign ctl_grid_time = grid_time;
  assign ctl_grid_frame = grid_pos[RFL_POS_FRAME_LSB+:RFL_FRAME_W];
  assign ctl_grid_slot = grid_pos[RFL_POS_SLOT_LSB+:RFL_SLOT_W];
  assign ctl_act_mu = act_mu;
  assign ctl_act_win = act_window[RFL_WIN_W-1:0];
  assign ctl_act_carrier_phase = act_carrier_phase;
  assign ctl_prog_win = prog_window[RFL_WIN_W-1:0];
  assign ctl_prog_mu = prog_carrier[RFL_CARRIER_MU];

  // Read data
  wire [31:0] ctrl_rdata = {
    29'd0, ctl_grid_start || sym_grid_armed, ctl_commit_req || ctl_carrier_req, ctl_srst
  };
  wire [31:0] state_rdata = {
    21'd0, ctl_carrier_req, ctl_ctx_valid, st_level, job_level, sym_grid_armed, sym_grid_run
  };
  wire [31:0] position_rdata = {6'd0, sym_frame, 4'd0, sym_sym, 3'd0, sym_slot};
  wire [31:0] status_rdata = st_head_valid ? {
    1'b1, 19'd0, st_head[RFL_TAG_W+:RFL_STAT_W], st_head[0+:RFL_TAG_W]
  } : 32'd0;
  wire [31:0] status_beats_rdata = st_head_valid ? {
    st_head[RFL_TAG_W+RFL_STAT_W+:2*RFL_BEAT_CNT_W]
  } : 32'd0;

  always @(*) begin
    apb_prdata = 32'd0;
    if (reg_rd) begin
      if (hit_id) apb_prdata = RFL_ID_VALUE;
      if (hit_ctrl) apb_prdata = ctrl_rdata;
      if (hit_state) apb_prdata = state_rdata;
      if (hit_events) apb_prdata = {{(32 - RFL_EV_N) {1'b0}}, events};
      if (hit_irq_mask) apb_prdata = irq_mask;
      if (hit_sample_time) apb_prdata = ing_time;
      if (hit_slot_time) apb_prdata = sym_slot_time;
      if (hit_position) apb_prdata = position_rdata;
      if (hit_input_drops) apb_prdata = ing_drops;
      if (hit_carrier) apb_prdata = prog_carrier;
      if (hit_window) apb_prdata = prog_window;
      if (hit_carrier_phase) apb_prdata = prog_carrier_phase;
      if (hit_grid_time) apb_prdata = grid_time;
      if (hit_grid_pos) apb_prdata = grid_pos;
      if (hit_slip) apb_prdata = {28'd0, sym_slip_pending};
      if (hit_carrier_act) apb_prdata = act_carrier;
      if (hit_window_act) apb_prdata = act_window;
      if (hit_carrier_phase_act) apb_prdata = act_carrier_phase;
      if (hit_ing_ctrl) apb_prdata = ing_ctrl;
      if (hit_nco_freq) apb_prdata = nco_freq;
      if (hit_dc_est0) apb_prdata = ing_dc_est0;
      if (hit_dc_est1) apb_prdata = ing_dc_est1;
      if (hit_pwr0) apb_prdata = ing_pwr0;
      if (hit_pwr1) apb_prdata = ing_pwr1;
      if (hit_clip) apb_prdata = {ing_clip1, ing_clip0};
      if (hit_wcoef_addr) apb_prdata = {22'd0, wcoef_addr};
      if (hit_wcoef_data)
        apb_prdata = {{(32 - RFL_WCOEF_W) {coef_rdata[RFL_WCOEF_W-1]}}, coef_rdata};
      if (hit_status) apb_prdata = status_rdata;
      if (hit_status_beats) apb_prdata = status_beats_rdata;
      if (hit_stage) apb_prdata = stg_rdata;
      if (hit_nbias) apb_prdata = {16'd0, nbias[nbias_sel]};
      if (ssb_hit_rw || ssb_hit_ro) apb_prdata = ssb_rdata;
      if (trk_hit_rw || trk_hit_ro) apb_prdata = trk_rdata;
    end
  end

endmodule
