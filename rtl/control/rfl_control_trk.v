// Tracking registers

module rfl_control_trk (
    clk,
    rst_n,
    trk_we,
    trk_addr,
    trk_wdata,
    trk_wmask,
    trk_hit_rw,
    trk_hit_ro,
    trk_rdata,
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
    trk_slips
);

  `include "rfl_regs.vh"

  localparam integer SHIFT_W = 4;
  localparam integer LIMIT_W = 16;
  localparam integer SLIPS_W = 16;

  localparam [31:0] MASK_TRK_CTRL = 32'hFFFF_FF07;
  localparam [31:0] MASK_LIMIT = 32'h0000_FFFF;

  input wire clk;
  input wire rst_n;
  input wire trk_we;
  input wire [RFL_APB_AW-1:0] trk_addr;
  input wire [31:0] trk_wdata;
  input wire [31:0] trk_wmask;
  output wire trk_hit_rw;
  output wire trk_hit_ro;
  output reg [31:0] trk_rdata;
  output reg ctl_trk_freq_en;
  output reg ctl_trk_time_en;
  output reg ctl_trk_phase_en;
  output reg [SHIFT_W-1:0] ctl_trk_kf_p;
  output reg [SHIFT_W-1:0] ctl_trk_kf_i;
  output reg [SHIFT_W-1:0] ctl_trk_kt_p;
  output reg [SHIFT_W-1:0] ctl_trk_kt_i;
  output reg [SHIFT_W-1:0] ctl_trk_kf_l;
  output reg [SHIFT_W-1:0] ctl_trk_lock_th;
  output reg [LIMIT_W-1:0] ctl_trk_hold;
  output reg [LIMIT_W-1:0] ctl_trk_tlimit;
  input wire [31:0] trk_freq;
  input wire [31:0] trk_drift;
  input wire [31:0] trk_time;
  input wire [31:0] trk_tdrift;
  input wire trk_hold;
  input wire trk_lost;
  input wire trk_unlock;
  input wire trk_locked;
  input wire [SLIPS_W-1:0] trk_slips;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] byte_mask;
    input [31:0] field_mask;
    begin
      merge = ((old_value & ~byte_mask) | (new_value & byte_mask)) & field_mask;
    end
  endfunction

  // Decode
  wire aligned = (trk_addr[1:0] == 2'b00);
  wire hit_ctrl = aligned && (trk_addr == RFL_REG_TRK_CTRL);
  wire hit_hold = aligned && (trk_addr == RFL_REG_TRK_HOLD);
  wire hit_tlimit = aligned && (trk_addr == RFL_REG_TRK_TLIMIT);
  wire hit_freq = aligned && (trk_addr == RFL_REG_TRK_FREQ);
  wire hit_drift = aligned && (trk_addr == RFL_REG_TRK_DRIFT);
  wire hit_time = aligned && (trk_addr == RFL_REG_TRK_TIME);
  wire hit_tdrift = aligned && (trk_addr == RFL_REG_TRK_TDRIFT);
  wire hit_state = aligned && (trk_addr == RFL_REG_TRK_STATE);

  assign trk_hit_rw = hit_ctrl || hit_hold || hit_tlimit;
  assign trk_hit_ro = hit_freq || hit_drift || hit_time || hit_tdrift || hit_state;

  wire [31:0] ctrl_word = {
    ctl_trk_lock_th,
    ctl_trk_kf_l,
    ctl_trk_kt_i,
    ctl_trk_kt_p,
    ctl_trk_kf_i,
    ctl_trk_kf_p,
    5'd0,
    ctl_trk_phase_en,
    ctl_trk_time_en,
    ctl_trk_freq_en
  };
  wire [31:0] hold_word = {16'd0, ctl_trk_hold};
  wire [31:0] tlimit_word = {16'd0, ctl_trk_tlimit};
  wire [31:0] state_word = {trk_slips, 12'd0, trk_unlock, trk_lost, trk_hold, trk_locked};

  // Merge the strobed bytes. Only the defined fields are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ctrl_new = merge(ctrl_word, trk_wdata, trk_wmask, MASK_TRK_CTRL);
  wire [31:0] hold_new = merge(hold_word, trk_wdata, trk_wmask, MASK_LIMIT);
  wire [31:0] tlimit_new = merge(tlimit_word, trk_wdata, trk_wmask, MASK_LIMIT);
  /* verilator lint_on UNUSEDSIGNAL */

  // Loop settings, applied at once
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_trk_freq_en  <= RFL_TRK_CTRL_RESET[RFL_TRC_FREQ_EN];
      ctl_trk_time_en  <= RFL_TRK_CTRL_RESET[RFL_TRC_TIME_EN];
      ctl_trk_phase_en <= RFL_TRK_CTRL_RESET[RFL_TRC_PHASE_EN];
      ctl_trk_kf_p     <= RFL_TRK_CTRL_RESET[RFL_TRC_KF_P_LSB+:SHIFT_W];
      ctl_trk_kf_i     <= RFL_TRK_CTRL_RESET[RFL_TRC_KF_I_LSB+:SHIFT_W];
      ctl_trk_kt_p     <= RFL_TRK_CTRL_RESET[RFL_TRC_KT_P_LSB+:SHIFT_W];
      ctl_trk_kt_i     <= RFL_TRK_CTRL_RESET[RFL_TRC_KT_I_LSB+:SHIFT_W];
      ctl_trk_kf_l     <= RFL_TRK_CTRL_RESET[RFL_TRC_KF_L_LSB+:SHIFT_W];
      ctl_trk_lock_th  <= RFL_TRK_CTRL_RESET[RFL_TRC_LOCK_TH_LSB+:SHIFT_W];
      ctl_trk_hold     <= RFL_TRK_HOLD_RESET[LIMIT_W-1:0];
      ctl_trk_tlimit   <= RFL_TRK_TLIMIT_RESET[LIMIT_W-1:0];
    end else if (trk_we) begin
      if (hit_ctrl) begin
        ctl_trk_freq_en  <= ctrl_new[RFL_TRC_FREQ_EN];
        ctl_trk_time_en  <= ctrl_new[RFL_TRC_TIME_EN];
        ctl_trk_phase_en <= ctrl_new[RFL_TRC_PHASE_EN];
        ctl_trk_kf_p     <= ctrl_new[RFL_TRC_KF_P_LSB+:SHIFT_W];
        ctl_trk_kf_i     <= ctrl_new[RFL_TRC_KF_I_LSB+:SHIFT_W];
        ctl_trk_kt_p     <= ctrl_new[RFL_TRC_KT_P_LSB+:SHIFT_W];
        ctl_trk_kt_i     <= ctrl_new[RFL_TRC_KT_I_LSB+:SHIFT_W];
        ctl_trk_kf_l     <= ctrl_new[RFL_TRC_KF_L_LSB+:SHIFT_W];
        ctl_trk_lock_th  <= ctrl_new[RFL_TRC_LOCK_TH_LSB+:SHIFT_W];
      end
      if (hit_hold) ctl_trk_hold <= hold_new[LIMIT_W-1:0];
      if (hit_tlimit) ctl_trk_tlimit <= tlimit_new[LIMIT_W-1:0];
    end
  end

  // Read back
  always @(*) begin
    trk_rdata = 32'd0;
    if (hit_ctrl) trk_rdata = ctrl_word;
    if (hit_hold) trk_rdata = hold_word;
    if (hit_tlimit) trk_rdata = tlimit_word;
    if (hit_freq) trk_rdata = trk_freq;
    if (hit_drift) trk_rdata = trk_drift;
    if (hit_time) trk_rdata = trk_time;
    if (hit_tdrift) trk_rdata = trk_tdrift;
    if (hit_state) trk_rdata = state_word;
  end

endmodule
