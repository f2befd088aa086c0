// Ingress

module rfl_ingress (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        in_valid,
    input  wire [15:0] in_a0_i,
    input  wire [15:0] in_a0_q,
    input  wire [15:0] in_a1_i,
    input  wire [15:0] in_a1_q,
    input  wire [ 3:0] ctl_ing_dc_shift,
    input  wire        ctl_ing_dc_freeze,
    input  wire [ 2:0] ctl_ing_gain,
    input  wire [ 4:0] ctl_ing_pwr_log2,
    input  wire [31:0] ctl_ing_nco_freq,
    input  wire [31:0] ctl_act_carrier_phase,
    input  wire [31:0] trk_freq,
    input  wire        trk_freq_update,
    output reg         ing_smp_valid,
    output reg  [23:0] ing_smp_a0,
    output wire [23:0] ing_smp_a1,
    output reg  [31:0] ing_smp_time,
    output reg  [15:0] ing_smp_carrier,
    output reg  [31:0] ing_time,
    output reg         ing_overrun,
    output reg  [31:0] ing_drops,
    output wire [31:0] ing_dc_est0,
    output wire [31:0] ing_dc_est1,
    output wire [31:0] ing_pwr0,
    output wire [31:0] ing_pwr1,
    output wire [15:0] ing_clip0,
    output wire [15:0] ing_clip1,
    output wire        ing_pwr_ready
);

  `include "rfl_defs.vh"

  localparam integer ING_FIFO_DEPTH = 16;
  localparam integer ING_FIFO_AW = 4;
  localparam integer ING_PAIR_W = 4 * RFL_IN_W;
  localparam integer ING_CARRIER_W = 16;
  localparam integer ING_STAMP_W = 8;
  localparam integer ING_FIFO_W = ING_PAIR_W + ING_STAMP_W + ING_CARRIER_W;
  localparam integer ING_DRAIN_GAP = 8;
  localparam integer ING_GAP_W = 3;
  localparam integer ING_SHIFT_W = 4;
  localparam integer ING_SHIFT_MIN = 4;
  localparam integer ING_LOG2_W = 5;
  localparam integer ING_GAIN_W = 3;
  localparam integer ING_DROPS_W = 32;
  localparam integer ING_FINE_W = RFL_IN_W + 4;
  localparam integer ING_SUM_W = RFL_IN_W + ING_FINE_W + 1;
  localparam [RFL_IN_W-1:0] ING_CLIP_HIGH = 16'h7FFF;
  localparam [RFL_IN_W-1:0] ING_CLIP_LOW = 16'h8000;

  // Cycle of each step after the pair leaves the FIFO
  localparam integer ING_ST_DC = 1;
  localparam integer ING_ST_PWR_LOAD0 = 2;
  localparam integer ING_ST_PWR_LOAD1 = 3;
  localparam integer ING_ST_PWR_ACC = 5;
  localparam integer ING_ST_ROT_LOAD0 = 6;
  localparam integer ING_ST_ROT_LOAD1 = 7;
  localparam integer ING_ST_LATE_CFG = 8;
  localparam integer ING_ST_OUT0 = 12;
  localparam integer ING_ST_LAST = 12;

  // Input FIFO
  wire ing_fifo_ready;
  wire ing_fifo_valid;
  wire [ING_FIFO_W-1:0] ing_fifo_data;
  // The level is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ING_FIFO_AW:0] ing_fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ing_push = in_valid && !srst;
  wire ing_drop = ing_push && !ing_fifo_ready;
  reg [ING_GAP_W-1:0] ing_gap;
  wire ing_drain = ing_fifo_valid && (ing_gap == {ING_GAP_W{1'b0}});

  // Pair pipeline
  reg [ING_ST_LAST:1] ing_stage;
  reg [RFL_IN_W-1:0] ing_a0_i_s1;
  reg [RFL_IN_W-1:0] ing_a0_q_s1;
  reg [RFL_IN_W-1:0] ing_a1_i_s1;
  reg [RFL_IN_W-1:0] ing_a1_q_s1;
  reg [ING_STAMP_W-1:0] ing_stamp_s1;
  reg [RFL_TIME_W-1:0] ing_time_s8;
  reg [ING_CARRIER_W-1:0] ing_carrier_s1;
  reg [ING_CARRIER_W-1:0] ing_carrier_s8;
  reg [ING_SHIFT_W-1:0] ing_shift_s1;
  reg ing_freeze_s1;
  reg [ING_LOG2_W-1:0] ing_log2_s1;
  reg [ING_GAIN_W-1:0] ing_gain_s1;
  reg [ING_GAIN_W-1:0] ing_gain_s8;

  wire [RFL_IN_W-1:0] ing_dcx_a0_i;
  wire [RFL_IN_W-1:0] ing_dcx_a0_q;
  wire [RFL_IN_W-1:0] ing_dcx_a1_i;
  wire [RFL_IN_W-1:0] ing_dcx_a1_q;
  wire [ING_FINE_W-1:0] ing_dcf_a0_i;
  wire [ING_FINE_W-1:0] ing_dcf_a0_q;
  wire [ING_FINE_W-1:0] ing_dcf_a1_i;
  wire [ING_FINE_W-1:0] ing_dcf_a1_q;

  // Integer parts of the differences, for the power squares
  assign ing_dcx_a0_i = ing_dcf_a0_i[ING_FINE_W-1-:RFL_IN_W];
  assign ing_dcx_a0_q = ing_dcf_a0_q[ING_FINE_W-1-:RFL_IN_W];
  assign ing_dcx_a1_i = ing_dcf_a1_i[ING_FINE_W-1-:RFL_IN_W];
  assign ing_dcx_a1_q = ing_dcf_a1_q[ING_FINE_W-1-:RFL_IN_W];
  wire [RFL_IN_W-1:0] ing_nco_sin;
  wire [RFL_IN_W-1:0] ing_nco_cos;
  reg ing_cm_load;
  reg [ING_FINE_W-1:0] ing_cm_a_re;
  reg [ING_FINE_W-1:0] ing_cm_a_im;
  reg [RFL_IN_W-1:0] ing_cm_b_re;
  reg [RFL_IN_W-1:0] ing_cm_b_im;
  wire [ING_SUM_W-1:0] ing_cm_re;
  wire [ING_SUM_W-1:0] ing_cm_im;
  wire [RFL_IQ_W-1:0] ing_gain_re;
  wire [RFL_IQ_W-1:0] ing_gain_im;

  wire [   ING_SHIFT_W-1:0] ing_shift_clamped =
      (ctl_ing_dc_shift < ING_SHIFT_MIN[ING_SHIFT_W-1:0]) ? ING_SHIFT_MIN[ING_SHIFT_W-1:0] : ctl_ing_dc_shift;
  wire                      ing_clip_a0 =
      (ing_a0_i_s1 == ING_CLIP_HIGH) || (ing_a0_i_s1 == ING_CLIP_LOW) ||
      (ing_a0_q_s1 == ING_CLIP_HIGH) || (ing_a0_q_s1 == ING_CLIP_LOW);
  wire                      ing_clip_a1 =
      (ing_a1_i_s1 == ING_CLIP_HIGH) || (ing_a1_i_s1 == ING_CLIP_LOW) ||
      (ing_a1_q_s1 == ING_CLIP_HIGH) || (ing_a1_q_s1 == ING_CLIP_LOW);

  // Sample time, overrun and drop count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_time <= {RFL_TIME_W{1'b0}};
    end else if (in_valid) begin
      ing_time <= ing_time + 1'b1;
    end
  end

  // Carrier phase, one step of the active word per sample time like the counter
  reg [RFL_TIME_W-1:0] ing_carrier;

  // A pair keeps only the low byte of its time. It leaves the FIFO and reaches
  // stage 8 within 16 drain periods plus 8 cycles (136 cycles), so fewer than
  // 256 pairs can arrive in between and the counter restores the rest.
  wire [ING_FIFO_W-1:0] ing_entry = {
    ing_carrier[RFL_TIME_W-1-:ING_CARRIER_W],
    ing_time[ING_STAMP_W-1:0],
    in_a1_q,
    in_a1_i,
    in_a0_q,
    in_a0_i
  };
  wire ing_stamp_wrap = ing_stamp_s1 > ing_time[ING_STAMP_W-1:0];
  wire [RFL_TIME_W-ING_STAMP_W-1:0] ing_time_high =
      ing_time[RFL_TIME_W-1:ING_STAMP_W] - {{(RFL_TIME_W - ING_STAMP_W - 1) {1'b0}}, ing_stamp_wrap};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_carrier <= {RFL_TIME_W{1'b0}};
    end else if (in_valid) begin
      ing_carrier <= ing_carrier + ctl_act_carrier_phase;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_overrun <= 1'b0;
      ing_drops   <= {ING_DROPS_W{1'b0}};
    end else if (srst) begin
      ing_overrun <= 1'b0;
      ing_drops   <= {ING_DROPS_W{1'b0}};
    end else begin
      ing_overrun <= ing_drop;
      if (ing_drop) begin
        ing_drops <= ing_drops + 1'b1;
      end
    end
  end

  rfl_fifo #(
      .WIDTH(ING_FIFO_W),
      .DEPTH(ING_FIFO_DEPTH),
      .AW   (ING_FIFO_AW)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .srst      (srst),
      .in_valid  (ing_push),
      .in_ready  (ing_fifo_ready),
      .in_data   (ing_entry),
      .out_valid (ing_fifo_valid),
      .out_ready (ing_drain),
      .out_data  (ing_fifo_data),
      .fifo_level(ing_fifo_level)
  );

  // Drain at most one pair every eight cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_gap <= {ING_GAP_W{1'b0}};
    end else if (srst) begin
      ing_gap <= {ING_GAP_W{1'b0}};
    end else if (ing_drain) begin
      ing_gap <= ING_DRAIN_GAP[ING_GAP_W-1:0] - 1'b1;
    end else if (ing_gap != {ING_GAP_W{1'b0}}) begin
      ing_gap <= ing_gap - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_stage     <= {ING_ST_LAST{1'b0}};
      ing_smp_valid <= 1'b0;
    end else if (srst) begin
      ing_stage     <= {ING_ST_LAST{1'b0}};
      ing_smp_valid <= 1'b0;
    end else begin
      ing_stage     <= {ing_stage[ING_ST_LAST-1:1], ing_drain};
      ing_smp_valid <= ing_stage[ING_ST_LAST];
    end
  end

  // Capture the pair and its settings
  always @(posedge clk) begin
    if (ing_drain) begin
      {ing_carrier_s1, ing_stamp_s1, ing_a1_q_s1, ing_a1_i_s1, ing_a0_q_s1, ing_a0_i_s1} <= ing_fifo_data;
      ing_shift_s1 <= ing_shift_clamped;
      ing_freeze_s1 <= ctl_ing_dc_freeze;
      ing_log2_s1 <= ctl_ing_pwr_log2;
      ing_gain_s1 <= ctl_ing_gain;
    end
    if (ing_stage[ING_ST_LATE_CFG]) begin
      ing_time_s8 <= {ing_time_high, ing_stamp_s1};
      ing_carrier_s8 <= ing_carrier_s1;
      ing_gain_s8 <= ing_gain_s1;
    end
  end

  // DC removal, one estimator per component
  rfl_ingress_dc u_dc_a0_i (
      .clk      (clk),
      .rst_n    (rst_n),
      .srst     (srst),
      .dc_start (ing_stage[ING_ST_DC]),
      .dc_x     (ing_a0_i_s1),
      .dc_shift (ing_shift_s1),
      .dc_freeze(ing_freeze_s1),
      .dc_fine  (ing_dcf_a0_i),
      .dc_int   (ing_dc_est0[RFL_IN_W-1:0])
  );

  rfl_ingress_dc u_dc_a0_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .srst     (srst),
      .dc_start (ing_stage[ING_ST_DC]),
      .dc_x     (ing_a0_q_s1),
      .dc_shift (ing_shift_s1),
      .dc_freeze(ing_freeze_s1),
      .dc_fine  (ing_dcf_a0_q),
      .dc_int   (ing_dc_est0[2*RFL_IN_W-1:RFL_IN_W])
  );

  rfl_ingress_dc u_dc_a1_i (
      .clk      (clk),
      .rst_n    (rst_n),
      .srst     (srst),
      .dc_start (ing_stage[ING_ST_DC]),
      .dc_x     (ing_a1_i_s1),
      .dc_shift (ing_shift_s1),
      .dc_freeze(ing_freeze_s1),
      .dc_fine  (ing_dcf_a1_i),
      .dc_int   (ing_dc_est1[RFL_IN_W-1:0])
  );

  rfl_ingress_dc u_dc_a1_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .srst     (srst),
      .dc_start (ing_stage[ING_ST_DC]),
      .dc_x     (ing_a1_q_s1),
      .dc_shift (ing_shift_s1),
      .dc_freeze(ing_freeze_s1),
      .dc_fine  (ing_dcf_a1_q),
      .dc_int   (ing_dc_est1[2*RFL_IN_W-1:RFL_IN_W])
  );

  // NCO, advanced when the pair leaves the FIFO, by NCO_FREQ plus the loop's word
  rfl_ingress_nco u_nco (
      .clk         (clk),
      .rst_n       (rst_n),
      .srst        (srst),
      .nco_step    (ing_drain),
      .nco_freq    (ctl_ing_nco_freq),
      .nco_trk_freq(trk_freq),
      .nco_trk_load(trk_freq_update),
      .nco_sin     (ing_nco_sin),
      .nco_cos     (ing_nco_cos)
  );

  // Complex multiplier slots: both power squares of the integer parts, then
  // both derotations of the differences with their four fraction bits
  wire [ING_FINE_W-1:0] ing_dcx_a0_i_wide = {
    {(ING_FINE_W - RFL_IN_W) {ing_dcx_a0_i[RFL_IN_W-1]}}, ing_dcx_a0_i
  };
  wire [ING_FINE_W-1:0] ing_dcx_a0_q_wide = {
    {(ING_FINE_W - RFL_IN_W) {ing_dcx_a0_q[RFL_IN_W-1]}}, ing_dcx_a0_q
  };
  wire [ING_FINE_W-1:0] ing_dcx_a1_i_wide = {
    {(ING_FINE_W - RFL_IN_W) {ing_dcx_a1_i[RFL_IN_W-1]}}, ing_dcx_a1_i
  };
  wire [ING_FINE_W-1:0] ing_dcx_a1_q_wide = {
    {(ING_FINE_W - RFL_IN_W) {ing_dcx_a1_q[RFL_IN_W-1]}}, ing_dcx_a1_q
  };

  always @(*) begin
    ing_cm_load = 1'b1;
    ing_cm_a_re = ing_dcx_a0_i_wide;
    ing_cm_a_im = ing_dcx_a0_q_wide;
    ing_cm_b_re = ing_dcx_a0_i;
    ing_cm_b_im = ing_dcx_a0_q;
    if (ing_stage[ING_ST_PWR_LOAD1]) begin
      ing_cm_a_re = ing_dcx_a1_i_wide;
      ing_cm_a_im = ing_dcx_a1_q_wide;
      ing_cm_b_re = ing_dcx_a1_i;
      ing_cm_b_im = ing_dcx_a1_q;
    end else if (ing_stage[ING_ST_ROT_LOAD0]) begin
      ing_cm_a_re = ing_dcf_a0_i;
      ing_cm_a_im = ing_dcf_a0_q;
      ing_cm_b_re = ing_nco_cos;
      ing_cm_b_im = ing_nco_sin;
    end else if (ing_stage[ING_ST_ROT_LOAD1]) begin
      ing_cm_a_re = ing_dcf_a1_i;
      ing_cm_a_im = ing_dcf_a1_q;
      ing_cm_b_re = ing_nco_cos;
      ing_cm_b_im = ing_nco_sin;
    end else if (!ing_stage[ING_ST_PWR_LOAD0]) begin
      ing_cm_load = 1'b0;
    end
  end

  rfl_ingress_cmul u_cmul (
      .clk    (clk),
      .cm_load(ing_cm_load),
      .cm_a_re(ing_cm_a_re),
      .cm_a_im(ing_cm_a_im),
      .cm_b_re(ing_cm_b_re),
      .cm_b_im(ing_cm_b_im),
      .cm_re  (ing_cm_re),
      .cm_im  (ing_cm_im)
  );

  // Power statistics from the squares
  rfl_ingress_power u_power (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .pwr_acc      (ing_stage[ING_ST_PWR_ACC]),
      .pwr_square   (ing_cm_re[2*RFL_IN_W-1:0]),
      .pwr_log2     (ing_log2_s1),
      .pwr_clip_in0 (ing_clip_a0),
      .pwr_clip_in1 (ing_clip_a1),
      .ing_pwr0     (ing_pwr0),
      .ing_pwr1     (ing_pwr1),
      .ing_clip0    (ing_clip0),
      .ing_clip1    (ing_clip1),
      .ing_pwr_ready(ing_pwr_ready)
  );

  // Gain, antenna 0 then antenna 1
  rfl_ingress_gain u_gain (
      .clk        (clk),
      .gain_shift (ing_gain_s8),
      .gain_re    (ing_cm_re),
      .gain_im    (ing_cm_im),
      .gain_out_re(ing_gain_re),
      .gain_out_im(ing_gain_im)
  );

  assign ing_smp_a1 = {ing_gain_im, ing_gain_re};

  always @(posedge clk) begin
    if (ing_stage[ING_ST_OUT0]) begin
      ing_smp_a0 <= {ing_gain_im, ing_gain_re};
      ing_smp_time <= ing_time_s8;
      ing_smp_carrier <= ing_carrier_s8;
    end
  end

endmodule
