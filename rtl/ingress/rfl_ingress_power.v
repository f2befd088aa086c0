// Ingress power and clip statistics

module rfl_ingress_power (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        pwr_acc,
    input  wire [31:0] pwr_square,
    input  wire [ 4:0] pwr_log2,
    input  wire        pwr_clip_in0,
    input  wire        pwr_clip_in1,
    output reg  [31:0] ing_pwr0,
    output reg  [31:0] ing_pwr1,
    output reg  [15:0] ing_clip0,
    output reg  [15:0] ing_clip1,
    output reg         ing_pwr_ready
);

  `include "rfl_defs.vh"

  localparam integer PWR_LOG2_W = 5;
  localparam integer PWR_LOG2_MIN = 4;
  localparam integer PWR_LOG2_MAX = 20;
  localparam integer PWR_LO_W = 32;
  localparam integer PWR_HI_W = PWR_LOG2_MAX;
  localparam integer PWR_ACC_W = PWR_LO_W + PWR_HI_W;
  localparam integer PWR_CNT_W = PWR_LOG2_MAX;
  localparam integer PWR_OUT_W = 32;
  localparam integer PWR_CLIP_W = 16;

  reg [PWR_LOG2_W-1:0] pwr_win_setting;
  reg [PWR_CNT_W-1:0] pwr_count;
  reg [PWR_LO_W-1:0] pwr_lo0;
  reg [PWR_LO_W-1:0] pwr_lo1;
  reg [PWR_HI_W-1:0] pwr_hi0;
  reg [PWR_HI_W-1:0] pwr_hi1;
  reg pwr_carry0;
  reg pwr_carry1;
  reg [PWR_CLIP_W-1:0] pwr_clip0;
  reg [PWR_CLIP_W-1:0] pwr_clip1;
  reg pwr_step_s1;
  reg pwr_step_s2;
  reg pwr_first_s1;
  reg pwr_first_s2;
  reg pwr_last_s1;
  reg pwr_last_s2;
  reg pwr_last_s3;

  // The window restarts on any change of the setting, including one between
  // two values that clamp to the same length
  wire [PWR_LOG2_W-1:0] pwr_win_log2 =
      (pwr_win_setting < PWR_LOG2_MIN[PWR_LOG2_W-1:0]) ? PWR_LOG2_MIN[PWR_LOG2_W-1:0] :
      (pwr_win_setting > PWR_LOG2_MAX[PWR_LOG2_W-1:0]) ? PWR_LOG2_MAX[PWR_LOG2_W-1:0] : pwr_win_setting;
  wire [PWR_CNT_W-1:0] pwr_mask = ~({PWR_CNT_W{1'b1}} << pwr_win_log2);
  wire pwr_first = (pwr_count == {PWR_CNT_W{1'b0}}) || (pwr_log2 != pwr_win_setting);
  wire pwr_last = !pwr_first && (pwr_count == pwr_mask);
  wire [PWR_ACC_W-1:0] pwr_sum0 = {pwr_hi0, pwr_lo0};
  wire [PWR_ACC_W-1:0] pwr_sum1 = {pwr_hi1, pwr_lo1};
  wire [PWR_OUT_W-1:0] pwr_mean0 = pwr_sum0[{1'b0, pwr_win_log2}+:PWR_OUT_W];
  wire [PWR_OUT_W-1:0] pwr_mean1 = pwr_sum1[{1'b0, pwr_win_log2}+:PWR_OUT_W];
  wire [PWR_CLIP_W-1:0] pwr_clip0_next = (&pwr_clip0) ? pwr_clip0 : pwr_clip0 + pwr_clip_in0;
  wire [PWR_CLIP_W-1:0] pwr_clip1_next = (&pwr_clip1) ? pwr_clip1 : pwr_clip1 + pwr_clip_in1;

  // Window count and clip counters, one step per pair
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_win_setting <= {PWR_LOG2_W{1'b0}};
      pwr_count       <= {PWR_CNT_W{1'b0}};
      pwr_clip0       <= {PWR_CLIP_W{1'b0}};
      pwr_clip1       <= {PWR_CLIP_W{1'b0}};
      pwr_step_s1     <= 1'b0;
      pwr_step_s2     <= 1'b0;
      pwr_first_s1    <= 1'b0;
      pwr_first_s2    <= 1'b0;
      pwr_last_s1     <= 1'b0;
      pwr_last_s2     <= 1'b0;
      pwr_last_s3     <= 1'b0;
    end else if (srst) begin
      pwr_win_setting <= {PWR_LOG2_W{1'b0}};
      pwr_count       <= {PWR_CNT_W{1'b0}};
      pwr_clip0       <= {PWR_CLIP_W{1'b0}};
      pwr_clip1       <= {PWR_CLIP_W{1'b0}};
      pwr_step_s1     <= 1'b0;
      pwr_step_s2     <= 1'b0;
      pwr_first_s1    <= 1'b0;
      pwr_first_s2    <= 1'b0;
      pwr_last_s1     <= 1'b0;
      pwr_last_s2     <= 1'b0;
      pwr_last_s3     <= 1'b0;
    end else begin
      if (pwr_acc) begin
        pwr_win_setting <= pwr_log2;
        pwr_count    <= pwr_last ? {PWR_CNT_W{1'b0}} : pwr_first ? {{(PWR_CNT_W - 1) {1'b0}}, 1'b1} : pwr_count + 1'b1;
        pwr_clip0 <= pwr_first ? {{(PWR_CLIP_W - 1) {1'b0}}, pwr_clip_in0} : pwr_clip0_next;
        pwr_clip1 <= pwr_first ? {{(PWR_CLIP_W - 1) {1'b0}}, pwr_clip_in1} : pwr_clip1_next;
      end
      pwr_step_s1  <= pwr_acc;
      pwr_step_s2  <= pwr_step_s1;
      pwr_first_s1 <= pwr_acc && pwr_first;
      pwr_first_s2 <= pwr_first_s1;
      pwr_last_s1  <= pwr_acc && pwr_last;
      pwr_last_s2  <= pwr_last_s1;
      pwr_last_s3  <= pwr_last_s2;
    end
  end

  // Accumulate antenna 0 then antenna 1, each carry into the upper part a cycle later
  always @(posedge clk) begin
    if (pwr_acc) begin
      {pwr_carry0, pwr_lo0} <= {1'b0, pwr_first ? {PWR_LO_W{1'b0}} : pwr_lo0} + {1'b0, pwr_square};
    end
    if (pwr_step_s1) begin
      pwr_hi0 <= (pwr_first_s1 ? {PWR_HI_W{1'b0}} : pwr_hi0) + pwr_carry0;
      {pwr_carry1, pwr_lo1} <= {1'b0, pwr_first_s1 ? {PWR_LO_W{1'b0}} : pwr_lo1} + {1'b0, pwr_square};
    end
    if (pwr_step_s2) begin
      pwr_hi1 <= (pwr_first_s2 ? {PWR_HI_W{1'b0}} : pwr_hi1) + pwr_carry1;
    end
  end

  // Publish the completed window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_pwr0      <= {PWR_OUT_W{1'b0}};
      ing_pwr1      <= {PWR_OUT_W{1'b0}};
      ing_clip0     <= {PWR_CLIP_W{1'b0}};
      ing_clip1     <= {PWR_CLIP_W{1'b0}};
      ing_pwr_ready <= 1'b0;
    end else if (srst) begin
      ing_pwr0      <= {PWR_OUT_W{1'b0}};
      ing_pwr1      <= {PWR_OUT_W{1'b0}};
      ing_clip0     <= {PWR_CLIP_W{1'b0}};
      ing_clip1     <= {PWR_CLIP_W{1'b0}};
      ing_pwr_ready <= 1'b0;
    end else begin
      ing_pwr_ready <= pwr_last_s3;
      if (pwr_last_s3) begin
        ing_pwr0  <= pwr_mean0;
        ing_pwr1  <= pwr_mean1;
        ing_clip0 <= pwr_clip0;
        ing_clip1 <= pwr_clip1;
      end
    end
  end

endmodule
