// SSB detection results: SSS test, timing, frequency, RSRP and SINR

module rfl_ssb_final (
    clk,
    rst_n,
    srst,
    fin_sss,
    fin_search,
    fin_meas,
    fin_coarse_take,
    ctl_search_det,
    ctl_carrier_phase,
    ssb_mu,
    ssb_case,
    ssb_l8,
    sss_best_corr,
    sss_norm,
    stats_cor_re,
    stats_cor_im,
    stats_noise,
    stats_slope_re,
    stats_slope_im,
    dm_best_i,
    dm_best_a1_re,
    dm_best_a1_im,
    dm_best_a3_re,
    dm_best_a3_im,
    dm_slope_re,
    dm_slope_im,
    fin_pair_ok,
    fin_eref,
    fin_t_win,
    fin_rot,
    fin_done,
    fin_detected,
    fin_index,
    fin_half,
    fin_hf_time,
    fin_ffo,
    fin_rot_refined,
    fin_rot_moved,
    fin_rsrp,
    fin_sinr
);

  `include "rfl_defs.vh"

  localparam integer SSS_W = 29;
  localparam integer COR_W = 32;
  localparam integer NOISE_W = 29;
  localparam integer SLOPE_W = 30;
  localparam integer ACC_W = 29;
  localparam integer CORDIC_W = 32;
  localparam integer DIV_NUM_W = 48;
  localparam integer DIV_DEN_W = 32;
  localparam integer ANG_W = 16;
  localparam integer TAU_W = 20;
  localparam integer PWR_W = 40;

  // Window advance of 4 SSB samples into the CP in 2^-11 SSB samples. The
  // derotator has already taken its ramp out of every word of a search.
  localparam signed [TAU_W-1:0] TAU_ADVANCE = 20'sd8192;

  // 2^24 / 1960 lag products and 2^24 / (6 * 250) second differences of
  // the SSS
  localparam [13:0] COR_SCALE = 14'd8560;
  localparam [16:0] NOISE_SCALE = 17'd11185;
  // 64 * 2^16 / 548, the phase over two SSB symbols to NCO_FREQ units
  localparam [12:0] FFO_SCALE = 13'd7654;
  // A refined rotation 4 steps (1/64 subcarrier) or more from the one the
  // symbols were taken with has the SSS symbol taken again. Below that the
  // leakage between subcarriers stays under -30 dB.
  localparam signed [RFL_SSB_ROT_W-1:0] ROT_MOVE_MIN = 16'sd4;

  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_SSS_DIV = 4'd1;
  localparam [STATE_W-1:0] ST_ANGLE = 4'd2;
  localparam [STATE_W-1:0] ST_TIME = 4'd3;
  localparam [STATE_W-1:0] ST_TIME2 = 4'd4;
  localparam [STATE_W-1:0] ST_POWER = 4'd5;
  localparam [STATE_W-1:0] ST_POWER2 = 4'd6;
  localparam [STATE_W-1:0] ST_POWER3 = 4'd7;
  localparam [STATE_W-1:0] ST_SINR = 4'd8;
  localparam [STATE_W-1:0] ST_POWER4 = 4'd9;
  localparam [STATE_W-1:0] ST_POWER5 = 4'd10;
  localparam [STATE_W-1:0] ST_BLEND = 4'd11;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire fin_sss;
  input wire fin_search;
  input wire fin_meas;
  input wire fin_coarse_take;
  input wire [15:0] ctl_search_det;
  input wire [31:0] ctl_carrier_phase;
  input wire ssb_mu;
  input wire [1:0] ssb_case;
  input wire ssb_l8;
  input wire [SSS_W-1:0] sss_best_corr;
  input wire [SSS_W-1:0] sss_norm;
  input wire [COR_W-1:0] stats_cor_re;
  input wire [COR_W-1:0] stats_cor_im;
  input wire [NOISE_W-1:0] stats_noise;
  input wire [SLOPE_W-1:0] stats_slope_re;
  input wire [SLOPE_W-1:0] stats_slope_im;
  input wire [RFL_SSB_IDX_W-1:0] dm_best_i;
  input wire [ACC_W-1:0] dm_best_a1_re;
  input wire [ACC_W-1:0] dm_best_a1_im;
  input wire [ACC_W-1:0] dm_best_a3_re;
  input wire [ACC_W-1:0] dm_best_a3_im;
  input wire [ACC_W-1:0] dm_slope_re;
  input wire [ACC_W-1:0] dm_slope_im;
  input wire fin_pair_ok;
  input wire [RFL_EXP_W-1:0] fin_eref;
  input wire [RFL_TIME_W-1:0] fin_t_win;
  input wire [RFL_SSB_ROT_W-1:0] fin_rot;
  output reg fin_done;
  output reg fin_detected;
  output wire [RFL_SSB_IDX_W-1:0] fin_index;
  output wire fin_half;
  output reg [RFL_TIME_W-1:0] fin_hf_time;
  output reg [RFL_TIME_W-1:0] fin_ffo;
  output reg [RFL_SSB_ROT_W-1:0] fin_rot_refined;
  output reg fin_rot_moved;
  output reg [RFL_RSRP_W-1:0] fin_rsrp;
  output reg [RFL_SSINR_W-1:0] fin_sinr;

  // Signed views of the sums
  wire signed [SSS_W-1:0] sss_best_corr_s = sss_best_corr;
  wire signed [SLOPE_W-1:0] stats_slope_re_s = stats_slope_re;
  wire signed [SLOPE_W-1:0] stats_slope_im_s = stats_slope_im;
  wire signed [ACC_W-1:0] dm_best_a1_re_s = dm_best_a1_re;
  wire signed [ACC_W-1:0] dm_best_a1_im_s = dm_best_a1_im;
  wire signed [ACC_W-1:0] dm_best_a3_re_s = dm_best_a3_re;
  wire signed [ACC_W-1:0] dm_best_a3_im_s = dm_best_a3_im;
  wire signed [ACC_W-1:0] dm_slope_re_s = dm_slope_re;
  wire signed [ACC_W-1:0] dm_slope_im_s = dm_slope_im;

  reg [STATE_W-1:0] fin_state;
  reg [2:0] fin_angle_idx;
  reg fin_angle_busy;
  reg coarse_busy;
  reg signed [ANG_W-1:0] ang_coarse;
  reg signed [ANG_W-1:0] ang_fine;
  reg signed [ANG_W-1:0] ang_sym1;
  reg signed [ANG_W-1:0] ang_sym3;

  // Shared serial units
  reg div_start;
  reg [DIV_NUM_W-1:0] div_num;
  reg [DIV_DEN_W-1:0] div_den;
  wire div_done;
  wire [RFL_SSINR_W-1:0] div_quot;

  rfl_ssb_div #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(DIV_DEN_W),
      .Q_W  (RFL_SSINR_W)
  ) u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .srst     (srst),
      .div_start(div_start),
      .div_num  (div_num),
      .div_den  (div_den),
      .div_done (div_done),
      .div_quot (div_quot)
  );

  reg cordic_start;
  wire cordic_go = cordic_start || fin_coarse_take;
  reg signed [CORDIC_W-1:0] cordic_x;
  reg signed [CORDIC_W-1:0] cordic_y;
  wire cordic_done;
  wire signed [ANG_W-1:0] cordic_angle;

  rfl_ssb_cordic #(
      .IN_W(CORDIC_W)
  ) u_cordic (
      .clk         (clk),
      .rst_n       (rst_n),
      .srst        (srst),
      .cordic_start(cordic_go),
      .cordic_x    (cordic_x),
      .cordic_y    (cordic_y),
      .cordic_done (cordic_done),
      .cordic_angle(cordic_angle)
  );

  // Operands of the angles: the slope sum (coarse when it is taken, fine in
  // the result step), symbol 1, symbol 3 and, with a 15 kHz SSB, the PBCH
  // DMRS slope. The coarse angle is formed while the fine pass runs, so the
  // coarse sum needs no register of its own.
  always @(*) begin
    case (fin_coarse_take ? 3'd1 : fin_angle_idx)
      3'd1: begin
        cordic_x = {{(CORDIC_W - SLOPE_W) {stats_slope_re_s[SLOPE_W-1]}}, stats_slope_re_s};
        cordic_y = {{(CORDIC_W - SLOPE_W) {stats_slope_im_s[SLOPE_W-1]}}, stats_slope_im_s};
      end
      3'd2: begin
        cordic_x = {{(CORDIC_W - ACC_W) {dm_best_a1_re_s[ACC_W-1]}}, dm_best_a1_re_s};
        cordic_y = {{(CORDIC_W - ACC_W) {dm_best_a1_im_s[ACC_W-1]}}, dm_best_a1_im_s};
      end
      3'd3: begin
        cordic_x = {{(CORDIC_W - ACC_W) {dm_best_a3_re_s[ACC_W-1]}}, dm_best_a3_re_s};
        cordic_y = {{(CORDIC_W - ACC_W) {dm_best_a3_im_s[ACC_W-1]}}, dm_best_a3_im_s};
      end
      default: begin
        cordic_x = {{(CORDIC_W - ACC_W) {dm_slope_re_s[ACC_W-1]}}, dm_slope_re_s};
        cordic_y = {{(CORDIC_W - ACC_W) {dm_slope_im_s[ACC_W-1]}}, dm_slope_im_s};
      end
    endcase
  end

  // Half the shorter arc from the fine angle to the CORDIC's angle. Taken
  // twice, it moves the fine angle three quarters of the way.
  wire signed [ANG_W-1:0] ang_wide_step = cordic_angle - ang_fine;
  wire signed [ANG_W-1:0] ang_half_step = ang_wide_step >>> 1;

  // Timing in 2^-11 SSB samples, ambiguity of the fine lag resolved by the
  // coarse one
  wire signed [ANG_W-1:0] res_coarse = ang_coarse;
  // The fine lag is 32 subcarriers at 15 kHz (8 SSB samples per turn) and
  // 16 at 30 kHz (16 per turn)
  wire signed [ANG_W-1:0] res_fine = ang_fine;
  wire signed [TAU_W-1:0] res_fine_q = ssb_mu ?
      {{(TAU_W - ANG_W + 1) {res_fine[ANG_W-1]}}, res_fine[ANG_W-1:1]} :
      {{(TAU_W - ANG_W + 2) {res_fine[ANG_W-1]}}, res_fine[ANG_W-1:2]};
  // Only the whole periods of the difference are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TAU_W-1:0] tau_diff = {{(TAU_W - ANG_W) {res_coarse[ANG_W-1]}}, res_coarse} -
      res_fine_q + (ssb_mu ? 20'sd16384 : 20'sd8192);
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [TAU_W-1:0] tau_period = ssb_mu ? {tau_diff[TAU_W-1:15], 15'b0} :
      {tau_diff[TAU_W-1:14], 14'b0};
  wire signed [TAU_W-1:0] tau_units = TAU_ADVANCE + res_fine_q + tau_period;
  reg signed [TAU_W-1:0] tau_reg;

  // Rounded to 30.72 Msps samples, 8 per SSB sample at 15 kHz and 4 at 30 kHz
  wire signed [TAU_W-1:0] tau_round = ssb_mu ? tau_reg + 20'sd256 : tau_reg + 20'sd128;
  wire signed [TAU_W-1:0] tau_full = ssb_mu ? (tau_round >>> 9) : (tau_round >>> 8);

  // SSB start symbol within the half frame, TS 38.213 section 4.1
  function [5:0] ssb_start_symbol;
    input [1:0] pattern;
    input [2:0] index;
    begin
      if (pattern == 2'd1) begin
        case (index)
          3'd0: ssb_start_symbol = 6'd4;
          3'd1: ssb_start_symbol = 6'd8;
          3'd2: ssb_start_symbol = 6'd16;
          3'd3: ssb_start_symbol = 6'd20;
          3'd4: ssb_start_symbol = 6'd32;
          3'd5: ssb_start_symbol = 6'd36;
          3'd6: ssb_start_symbol = 6'd44;
          default: ssb_start_symbol = 6'd48;
        endcase
      end else begin
        case (index)
          3'd0: ssb_start_symbol = 6'd2;
          3'd1: ssb_start_symbol = 6'd8;
          3'd2: ssb_start_symbol = 6'd16;
          3'd3: ssb_start_symbol = 6'd22;
          3'd4: ssb_start_symbol = 6'd30;
          3'd5: ssb_start_symbol = 6'd36;
          3'd6: ssb_start_symbol = 6'd44;
          default: ssb_start_symbol = 6'd50;
        endcase
      end
    end
  endfunction

  // Long CPs before the start symbol: one per 0.5 ms, so index + 1 for
  // case A and index / 2 + 1 at 30 kHz
  wire [RFL_SSB_IDX_W-1:0] res_index = ssb_l8 ? dm_best_i : {1'b0, dm_best_i[1:0]};
  wire [5:0] start_sym = ssb_start_symbol(ssb_case, res_index);
  wire [3:0] long_cps = ssb_mu ? {2'b0, res_index[2:1]} + 4'd1 : {1'b0, res_index} + 4'd1;

  // Samples from the half-frame start to the PSS's first useful sample
  wire [RFL_TIME_W-1:0] pss_offset = ssb_mu ?
      {26'd0, start_sym} * 32'd1096 + {24'd0, long_cps, 4'd0} + 32'd72 :
      {26'd0, start_sym} * 32'd2192 + {24'd0, long_cps, 4'd0} + 32'd144;

  // The best hypothesis is held until the next DMRS search, after the
  // result has been posted
  assign fin_index = res_index;
  assign fin_half  = !ssb_l8 && dm_best_i[2];

  // Carrier phase advance from symbol 1 to symbol 3, CARRIER_PHASE times
  // 4384 (15 kHz) or 2192 (30 kHz) sample times. Only the upper half of the
  // advance is a phase in 2^-16 turns.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] cph_base = ssb_mu ? ctl_carrier_phase : {ctl_carrier_phase[30:0], 1'b0};
  wire [31:0] cph_advance = {cph_base[20:0], 11'd0} + {cph_base[24:0], 7'd0} +
      {cph_base[27:0], 4'd0};
  /* verilator lint_on UNUSEDSIGNAL */

  // Frequency offset in NCO_FREQ units
  wire signed [ANG_W-1:0] ffo_phase = fin_pair_ok ? ang_sym3 - ang_sym1 : {ANG_W{1'b0}};
  wire signed [RFL_TIME_W-1:0] ffo_refine_wide = ffo_phase * $signed({1'b0, FFO_SCALE});
  wire signed [RFL_TIME_W-1:0] ffo_refine = ssb_mu ? (ffo_refine_wide >>> 8) :
      (ffo_refine_wide >>> 9);
  wire signed [RFL_TIME_W-1:0] ffo_rot = ssb_mu ? {{2{fin_rot[15]}}, fin_rot, 14'b0} :
      {{3{fin_rot[15]}}, fin_rot, 13'b0};

  // Refined offset as a rotation, rounded to 2^-16 turns per SSB sample
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RFL_TIME_W-1:0] ffo_round = fin_ffo + (ssb_mu ? 32'd8192 : 32'd4096);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RFL_SSB_ROT_W-1:0] rot_round = ssb_mu ? ffo_round[29:14] : ffo_round[28:13];
  wire signed [RFL_SSB_ROT_W-1:0] rot_move = fin_rot_refined - fin_rot;

  // Signal and noise per RE with 8 fractional bits, internal units. The
  // signal is the magnitude of the lag correlation, max(M, 7/8 M + 1/2 m)
  // of its larger and smaller parts, within 3 % below and 0.8 % above.
  // The two part registers hold the magnitudes, then the larger and the
  // smaller part. The signal register holds the magnitude before its scaling.
  reg [COR_W-1:0] cor_large;
  reg [COR_W-1:0] cor_small;
  reg [PWR_W-1:0] signal8;
  reg [DIV_DEN_W-1:0] noise8;
  wire [COR_W-1:0] cor_blend = cor_large - {3'd0, cor_large[COR_W-1:3]} + {1'd0, cor_small[COR_W-1:1]};
  wire cor_use_blend = (cor_small >= {2'd0, cor_large[COR_W-1:2]});
  // The low 16 bits of both products are the dropped fraction
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COR_W+13:0] signal_wide = signal8[COR_W-1:0] * COR_SCALE;
  wire [PWR_W+16:0] noise_wide = stats_noise * NOISE_SCALE;
  /* verilator lint_on UNUSEDSIGNAL */

  // RSRP register value S 2^(2 eref + 6) 16 / 2^8, saturated: the capture
  // words the FFT transforms are a quarter of the ingress samples
  wire [5:0] rsrp_shift = {1'b0, fin_eref, 1'b0};
  wire [PWR_W+31:0] rsrp_wide = {32'd0, signal8} << rsrp_shift;
  wire [PWR_W+31:0] rsrp_scaled = rsrp_wide << 2;
  wire rsrp_over = (rsrp_scaled[PWR_W+31:RFL_RSRP_W] != 0);

  wire [SSS_W+15:0] sss_num = sss_best_corr_s[SSS_W-1] ? {(SSS_W + 16) {1'b0}} :
      {sss_best_corr_s, 16'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_state <= ST_IDLE;
      fin_angle_idx <= 3'd1;
      fin_angle_busy <= 1'b0;
      coarse_busy <= 1'b0;
      fin_done <= 1'b0;
      div_start <= 1'b0;
      cordic_start <= 1'b0;
      fin_detected <= 1'b0;
      fin_rot_refined <= {RFL_SSB_ROT_W{1'b0}};
      fin_rot_moved <= 1'b0;
    end else if (srst) begin
      fin_state <= ST_IDLE;
      fin_angle_idx <= 3'd1;
      fin_angle_busy <= 1'b0;
      coarse_busy <= 1'b0;
      fin_done <= 1'b0;
      div_start <= 1'b0;
      cordic_start <= 1'b0;
      fin_detected <= 1'b0;
      fin_rot_refined <= {RFL_SSB_ROT_W{1'b0}};
      fin_rot_moved <= 1'b0;
    end else begin
      fin_done <= 1'b0;
      div_start <= 1'b0;
      cordic_start <= 1'b0;
      if (fin_state == ST_TIME2) begin
        fin_rot_refined <= rot_round;
      end
      if (fin_state == ST_POWER) begin
        fin_rot_moved <= (rot_move >= ROT_MOVE_MIN) || (rot_move <= -ROT_MOVE_MIN);
      end
      if (fin_coarse_take) begin
        coarse_busy <= 1'b1;
      end else if (cordic_done) begin
        coarse_busy <= 1'b0;
      end
      case (fin_state)
        ST_IDLE: begin
          if (fin_sss) begin
            fin_state <= ST_SSS_DIV;
            div_start <= 1'b1;
          end else if (fin_search) begin
            fin_state <= ST_ANGLE;
            fin_angle_idx <= 3'd1;
            fin_angle_busy <= 1'b0;
          end else if (fin_meas) begin
            fin_state <= ST_POWER;
          end
        end
        ST_SSS_DIV: begin
          if (div_done) begin
            fin_detected <= !sss_best_corr_s[SSS_W-1] && (div_quot >= ctl_search_det);
            fin_state <= ST_IDLE;
            fin_done <= 1'b1;
          end
        end
        ST_ANGLE: begin
          if (coarse_busy) begin
            fin_angle_busy <= 1'b0;
          end else if (!fin_angle_busy) begin
            cordic_start   <= 1'b1;
            fin_angle_busy <= 1'b1;
          end else if (cordic_done) begin
            fin_angle_busy <= 1'b0;
            fin_angle_idx  <= fin_angle_idx + 1'b1;
            if (fin_angle_idx == 3'd4) begin
              fin_state <= ST_BLEND;
            end else if (ssb_mu && (fin_angle_idx == 3'd3)) begin
              fin_state <= ST_TIME;
            end
          end
        end
        ST_BLEND:  fin_state <= ST_TIME;
        ST_TIME:   fin_state <= ST_TIME2;
        ST_TIME2:  fin_state <= ST_POWER;
        ST_POWER:  fin_state <= ST_POWER2;
        ST_POWER2: fin_state <= ST_POWER3;
        ST_POWER3: fin_state <= ST_POWER4;
        ST_POWER4: fin_state <= ST_POWER5;
        ST_POWER5: begin
          fin_state <= ST_SINR;
          div_start <= 1'b1;
        end
        ST_SINR: begin
          if (div_done) begin
            fin_state <= ST_IDLE;
            fin_done  <= 1'b1;
          end
        end
        default:   fin_state <= ST_IDLE;
      endcase
    end
  end

  // Result arithmetic
  always @(posedge clk) begin
    if (coarse_busy && cordic_done) begin
      ang_coarse <= cordic_angle;
    end
    // Symbol 3 is rotated by the carrier phase's advance before the phase
    // comparison. The advance is loaded while the CORDIC runs, to keep its
    // three-term sum apart from the angle's addition.
    if ((fin_state == ST_ANGLE) && !fin_angle_busy && (fin_angle_idx == 3'd3)) begin
      ang_sym3 <= cph_advance[31:16];
    end
    if ((fin_state == ST_ANGLE) && fin_angle_busy && cordic_done) begin
      case (fin_angle_idx)
        3'd1: ang_fine <= cordic_angle;
        3'd2: ang_sym1 <= cordic_angle;
        3'd3: ang_sym3 <= ang_sym3 + cordic_angle;
        // The PBCH DMRS slope has the fine lag and spans the whole SSB, so
        // it takes three quarters of the arc, in two halving steps
        default: ang_fine <= ang_fine + ang_half_step;
      endcase
    end
    if (fin_state == ST_BLEND) begin
      ang_fine <= ang_fine + ang_half_step;
    end
    if (fin_state == ST_TIME) begin
      tau_reg <= tau_units;
      fin_ffo <= ffo_rot + ffo_refine;
    end
    if (fin_state == ST_TIME2) begin
      fin_hf_time <= fin_t_win + {{(RFL_TIME_W - TAU_W) {tau_full[TAU_W-1]}}, tau_full} -
          pss_offset;
    end
    if (fin_state == ST_POWER) begin
      cor_large <= stats_cor_re[COR_W-1] ? -stats_cor_re : stats_cor_re;
      cor_small <= stats_cor_im[COR_W-1] ? -stats_cor_im : stats_cor_im;
      noise8 <= noise_wide[DIV_DEN_W+15:16];
    end
    if (fin_state == ST_POWER2) begin
      cor_large <= (cor_large >= cor_small) ? cor_large : cor_small;
      cor_small <= (cor_large >= cor_small) ? cor_small : cor_large;
    end
    if (fin_state == ST_POWER3) begin
      signal8 <= {{(PWR_W - COR_W) {1'b0}}, cor_use_blend ? cor_blend : cor_large};
    end
    if (fin_state == ST_POWER4) begin
      signal8 <= {{(PWR_W - COR_W + 2) {1'b0}}, signal_wide[COR_W+13:16]};
    end
    if (fin_state == ST_POWER5) begin
      fin_rsrp <= rsrp_over ? {RFL_RSRP_W{1'b1}} : rsrp_scaled[RFL_RSRP_W-1:0];
    end
    if ((fin_state == ST_SINR) && div_done) begin
      fin_sinr <= div_quot;
    end
  end

  always @(*) begin
    if (fin_state == ST_SSS_DIV) begin
      div_num = {{(DIV_NUM_W - SSS_W - 16) {1'b0}}, sss_num};
      div_den = {{(DIV_DEN_W - SSS_W) {1'b0}}, sss_norm};
    end else begin
      div_num = {2'b0, signal8, 6'd0};
      div_den = noise8;
    end
  end

endmodule
