// Noise covariance per RB group and its store

module rfl_chest_noise (
    clk,
    rst_n,
    srst,
    che_fir_cov_valid,
    che_fir_cov_r00,
    che_fir_cov_r11,
    che_fir_cov_re,
    che_fir_cov_im,
    che_fir_cov_group,
    che_fir_cov_rbend,
    che_fir_cov_class,
    che_sm_close,
    che_job_set,
    che_job_type,
    che_job_cdm,
    che_job_layers,
    che_job_bias,
    che_job_pexp,
    che_nz_rb_done,
    che_nz_done,
    che_ip_nz_ren,
    che_ip_nz_addr,
    che_nz_rdata
);

  `include "rfl_defs.vh"

  localparam integer GRP_W = 6;
  localparam integer CLASS_W = 2;
  localparam integer NRB_W = 5;
  localparam integer IN_DW = 32;
  localparam integer IN_XW = 33;
  localparam integer COL_DW = 35;
  localparam integer COL_XW = 36;
  localparam integer BIAS_W = 16;
  localparam integer STEP_W = 3;
  localparam integer SER_DW = COL_DW + BIAS_W;
  localparam integer SER_XW = COL_XW + BIAS_W;
  localparam integer ACC_DW = SER_DW + 4;
  localparam integer ACC_XW = SER_XW + 4;
  localparam integer VAL_DW = ACC_DW + 2;
  localparam integer VAL_XW = ACC_XW + 2;
  localparam integer MSB_W = 6;
  localparam integer MANT_W = 16;
  localparam integer RECIP_W = 12;
  localparam integer RSH_W = 3;
  localparam integer PROD_DW = MANT_W + RECIP_W + 1;
  localparam integer PROD_XW = PROD_DW + 1;
  localparam integer PEXP_W = 5;
  localparam integer XP_W = 8;
  localparam integer DIAG_MW = 15;
  localparam integer CROSS_MW = 14;
  localparam integer NZ_W = 64;
  localparam integer NZ_AW = 7;
  localparam integer NZ_DEPTH = 106;
  localparam [STEP_W-1:0] SER_LAST = 3'd7;
  localparam [3:0] MUL_LAST = 4'd11;
  localparam [MSB_W-1:0] MANT_TOP = 6'd15;
  localparam [MSB_W-1:0] DIAG_TOP = 6'd14;
  localparam [NZ_AW-1:0] SET1_BASE = 7'd53;

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_NORM_POS = 3'd1;
  localparam [STATE_W-1:0] ST_NORM_SHIFT = 3'd2;
  localparam [STATE_W-1:0] ST_MUL_RECIP = 3'd3;
  localparam [STATE_W-1:0] ST_OUT_POS = 3'd4;
  localparam [STATE_W-1:0] ST_OUT_SHIFT = 3'd5;
  localparam [STATE_W-1:0] ST_WRITE = 3'd6;

  // Exponent offset: 15 and 14 from the two normalizations, 12 from the
  // fraction bits of the bias, 11 from the reciprocal mantissa and 8 from
  // the fraction bits of the residual products
  localparam signed [XP_W-1:0] XP_OFFSET = 8'sd60;
  localparam signed [XP_W-1:0] XP_MAX = 8'sd31;
  localparam signed [XP_W-1:0] XP_MIN = -8'sd32;
  localparam [1:0] CDM_TWO = 2'd2;
  localparam [1:0] CDM_THREE = 2'd3;
  localparam [CLASS_W-1:0] CLASS_LEFT = 2'd1;
  localparam [CLASS_W-1:0] CLASS_RIGHT = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire che_fir_cov_valid;
  input wire [IN_DW-1:0] che_fir_cov_r00;
  input wire [IN_DW-1:0] che_fir_cov_r11;
  input wire [IN_XW-1:0] che_fir_cov_re;
  input wire [IN_XW-1:0] che_fir_cov_im;
  input wire [GRP_W-1:0] che_fir_cov_group;
  input wire che_fir_cov_rbend;
  input wire [CLASS_W-1:0] che_fir_cov_class;
  input wire che_sm_close;
  input wire che_job_set;
  input wire che_job_type;
  input wire [1:0] che_job_cdm;
  input wire che_job_layers;
  input wire [3*BIAS_W-1:0] che_job_bias;
  input wire [PEXP_W-1:0] che_job_pexp;
  output reg che_nz_rb_done;
  output reg che_nz_done;
  input wire che_ip_nz_ren;
  input wire [NZ_AW-1:0] che_ip_nz_addr;
  output wire [NZ_W-1:0] che_nz_rdata;

  // Find the leading one, halving the range each step. The lowest bit of
  // each half cannot move the result, so it is left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function [MSB_W-1:0] msb_of;
    input [63:0] value;
    reg [31:0] half32;
    reg [15:0] half16;
    reg [ 7:0] half8;
    reg [ 3:0] half4;
    begin
      msb_of[5] = |value[63:32];
      half32 = msb_of[5] ? value[63:32] : value[31:0];
      msb_of[4] = |half32[31:16];
      half16 = msb_of[4] ? half32[31:16] : half32[15:0];
      msb_of[3] = |half16[15:8];
      half8 = msb_of[3] ? half16[15:8] : half16[7:0];
      msb_of[2] = |half8[7:4];
      half4 = msb_of[2] ? half8[7:4] : half8[3:0];
      msb_of[1] = |half4[3:2];
      msb_of[0] = msb_of[1] ? half4[3] : half4[1];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Collect one RB: the bias is that of the set which smoothed the RB, so
  // it is applied once per RB
  reg col_valid;
  reg col_full;
  reg [COL_DW-1:0] col_r00;
  reg [COL_DW-1:0] col_r11;
  reg signed [COL_XW-1:0] col_re;
  reg signed [COL_XW-1:0] col_im;
  reg [GRP_W-1:0] col_group;
  reg [CLASS_W-1:0] col_class;
  reg close_pend;

  wire [COL_DW-1:0] in_r00 = {{(COL_DW - IN_DW) {1'b0}}, che_fir_cov_r00};
  wire [COL_DW-1:0] in_r11 = {{(COL_DW - IN_DW) {1'b0}}, che_fir_cov_r11};
  wire signed [COL_XW-1:0] in_re = {{(COL_XW - IN_XW) {che_fir_cov_re[IN_XW-1]}}, che_fir_cov_re};
  wire signed [COL_XW-1:0] in_im = {{(COL_XW - IN_XW) {che_fir_cov_im[IN_XW-1]}}, che_fir_cov_im};

  // Multiply an RB by its bias, two bits per cycle
  reg ser_busy;
  reg [STEP_W-1:0] ser_step;
  reg [SER_DW-1:0] ser_r00;
  reg [SER_DW-1:0] ser_r11;
  reg signed [SER_XW-1:0] ser_re;
  reg signed [SER_XW-1:0] ser_im;
  reg [BIAS_W-1:0] ser_bias;

  // Keep three times each term beside it, so that a bias digit of 3 needs
  // no three-input add into the group sums
  reg [SER_DW-1:0] ser3_r00;
  reg [SER_DW-1:0] ser3_r11;
  reg signed [SER_XW-1:0] ser3_re;
  reg signed [SER_XW-1:0] ser3_im;

  // Sum the group
  reg [STATE_W-1:0] fin_state;
  reg grp_open;
  reg [GRP_W-1:0] grp_group;
  reg [NRB_W-1:0] grp_nrb;
  reg [ACC_DW-1:0] grp_r00;
  reg [ACC_DW-1:0] grp_r11;
  reg signed [ACC_XW-1:0] grp_re;
  reg signed [ACC_XW-1:0] grp_im;

  wire ser_start = col_full && !ser_busy;
  wire ser_end = ser_busy && (ser_step == SER_LAST);
  wire grp_new = !grp_open || (col_group != grp_group);
  wire close_push = close_pend && !col_valid && !ser_busy && grp_open && (fin_state == ST_IDLE);
  wire push = (ser_start && grp_open && grp_new) || close_push;

  reg [BIAS_W-1:0] col_bias;

  // Select a term by one bias digit
  function [ACC_DW-1:0] digit_u;
    input [1:0] digit;
    input [SER_DW-1:0] once;
    input [SER_DW-1:0] thrice;
    begin
      case (digit)
        2'd1:    digit_u = {4'b0000, once};
        2'd2:    digit_u = {3'b000, once, 1'b0};
        2'd3:    digit_u = {4'b0000, thrice};
        default: digit_u = {ACC_DW{1'b0}};
      endcase
    end
  endfunction

  function signed [ACC_XW-1:0] digit_s;
    input [1:0] digit;
    input signed [SER_XW-1:0] once;
    input signed [SER_XW-1:0] thrice;
    begin
      case (digit)
        2'd1:    digit_s = {{4{once[SER_XW-1]}}, once};
        2'd2:    digit_s = {{3{once[SER_XW-1]}}, once, 1'b0};
        2'd3:    digit_s = {{4{thrice[SER_XW-1]}}, thrice};
        default: digit_s = {ACC_XW{1'b0}};
      endcase
    end
  endfunction

  always @(*) begin
    case (col_class)
      CLASS_LEFT:  col_bias = che_job_bias[1*BIAS_W+:BIAS_W];
      CLASS_RIGHT: col_bias = che_job_bias[2*BIAS_W+:BIAS_W];
      default:     col_bias = che_job_bias[0*BIAS_W+:BIAS_W];
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_valid <= 1'b0;
      col_full <= 1'b0;
      close_pend <= 1'b0;
      ser_busy <= 1'b0;
      ser_step <= {STEP_W{1'b0}};
      grp_open <= 1'b0;
      che_nz_rb_done <= 1'b0;
    end else if (srst) begin
      col_valid <= 1'b0;
      col_full <= 1'b0;
      close_pend <= 1'b0;
      ser_busy <= 1'b0;
      ser_step <= {STEP_W{1'b0}};
      grp_open <= 1'b0;
      che_nz_rb_done <= 1'b0;
    end else begin
      che_nz_rb_done <= ser_end;

      // An aborted pass may leave an RB without its end, which the close
      // completes
      if (che_fir_cov_valid) begin
        col_valid <= 1'b1;
        col_full  <= che_fir_cov_rbend;
      end else if (ser_start) begin
        col_valid <= 1'b0;
        col_full  <= 1'b0;
      end else if (close_pend && col_valid) begin
        col_full <= 1'b1;
      end

      if (che_sm_close) begin
        close_pend <= 1'b1;
      end else if (close_push) begin
        close_pend <= 1'b0;
      end

      if (ser_start) begin
        ser_busy <= 1'b1;
        ser_step <= {STEP_W{1'b0}};
        grp_open <= 1'b1;
      end else if (ser_busy) begin
        ser_step <= ser_step + 1'b1;
        if (ser_end) begin
          ser_busy <= 1'b0;
        end
      end
      if (close_push) begin
        grp_open <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (che_fir_cov_valid) begin
      col_group <= che_fir_cov_group;
      col_class <= che_fir_cov_class;
      if (col_valid) begin
        col_r00 <= col_r00 + in_r00;
        col_r11 <= col_r11 + in_r11;
        col_re  <= col_re + in_re;
        col_im  <= col_im + in_im;
      end else begin
        col_r00 <= in_r00;
        col_r11 <= in_r11;
        col_re  <= in_re;
        col_im  <= in_im;
      end
    end

    if (ser_start) begin
      ser_r00  <= {{BIAS_W{1'b0}}, col_r00};
      ser_r11  <= {{BIAS_W{1'b0}}, col_r11};
      ser_re   <= {{BIAS_W{col_re[COL_XW-1]}}, col_re};
      ser_im   <= {{BIAS_W{col_im[COL_XW-1]}}, col_im};
      ser_bias <= col_bias;
      ser3_r00 <= {{(BIAS_W - 2) {1'b0}}, {2'b00, col_r00} + {1'b0, col_r00, 1'b0}};
      ser3_r11 <= {{(BIAS_W - 2) {1'b0}}, {2'b00, col_r11} + {1'b0, col_r11, 1'b0}};
      ser3_re  <= {{(BIAS_W - 2) {col_re[COL_XW-1]}}, {{2{col_re[COL_XW-1]}}, col_re} + {col_re[COL_XW-1], col_re, 1'b0}};
      ser3_im  <= {{(BIAS_W - 2) {col_im[COL_XW-1]}}, {{2{col_im[COL_XW-1]}}, col_im} + {col_im[COL_XW-1], col_im, 1'b0}};
      if (grp_new) begin
        grp_group <= col_group;
        grp_nrb <= {{(NRB_W - 1) {1'b0}}, 1'b1};
        grp_r00 <= {ACC_DW{1'b0}};
        grp_r11 <= {ACC_DW{1'b0}};
        grp_re <= {ACC_XW{1'b0}};
        grp_im <= {ACC_XW{1'b0}};
      end else begin
        grp_nrb <= grp_nrb + 1'b1;
      end
    end else if (ser_busy) begin
      grp_r00 <= grp_r00 + digit_u(ser_bias[1:0], ser_r00, ser3_r00);
      grp_r11 <= grp_r11 + digit_u(ser_bias[1:0], ser_r11, ser3_r11);
      grp_re <= grp_re + digit_s(ser_bias[1:0], ser_re, ser3_re);
      grp_im <= grp_im + digit_s(ser_bias[1:0], ser_im, ser3_im);
      ser_r00 <= ser_r00 << 2;
      ser_r11 <= ser_r11 << 2;
      ser_re <= ser_re <<< 2;
      ser_im <= ser_im <<< 2;
      ser3_r00 <= ser3_r00 << 2;
      ser3_r11 <= ser3_r11 << 2;
      ser3_re <= ser3_re <<< 2;
      ser3_im <= ser3_im <<< 2;
      ser_bias <= ser_bias >> 2;
    end
  end

  // Scale one group: restore the power offset, normalize on the larger
  // diagonal term, divide by the pilot count and normalize again
  reg [3:0] fin_step;
  reg [VAL_DW-1:0] fin_v00;
  reg [VAL_DW-1:0] fin_v11;
  reg signed [VAL_XW-1:0] fin_vre;
  reg signed [VAL_XW-1:0] fin_vim;
  reg [PROD_DW-1:0] fin_p00;
  reg [PROD_DW-1:0] fin_p11;
  reg signed [PROD_XW-1:0] fin_pre;
  reg signed [PROD_XW-1:0] fin_pim;
  reg [RECIP_W-1:0] fin_recip;
  reg [RSH_W-1:0] fin_rsh;
  reg [MSB_W-1:0] fin_msb_in;
  reg [MSB_W-1:0] fin_msb_out;
  reg [GRP_W-1:0] fin_group;
  reg [DIAG_MW-1:0] fin_m00;
  reg [DIAG_MW-1:0] fin_m11;
  reg [CROSS_MW-1:0] fin_mre;
  reg [CROSS_MW-1:0] fin_mim;
  reg signed [XP_W-1:0] fin_exp;
  reg fin_zero;

  // A group closed by the walk finds the finisher idle and loads it
  // directly, because the walk starts a new group only once every closed
  // group is written. The final close waits for the finisher instead.
  wire [VAL_DW-1:0] ext_r00 = {2'b00, grp_r00};
  wire [VAL_DW-1:0] ext_r11 = {2'b00, grp_r11};
  wire signed [VAL_XW-1:0] ext_re = {{2{grp_re[ACC_XW-1]}}, grp_re};
  wire signed [VAL_XW-1:0] ext_im = {{2{grp_im[ACC_XW-1]}}, grp_im};

  // Reciprocal of the pilots per antenna and layer in a group, P*n for n
  // RBs, as a mantissa R in [2048, 4095] and a shift:
  // 1/(P*n) = R * 2^-(11+shift)
  // A group of 16 RBs reaches the table through the low four bits of its
  // count
  wire [4:0] recip_index = {che_job_type, grp_nrb[3:0] - 4'd1};
  reg [RSH_W+RECIP_W-1:0] recip_sel;

  always @(*) begin
    case (recip_index)
      5'd0:  recip_sel = {3'd2, 12'd2731};
      5'd1:  recip_sel = {3'd3, 12'd2731};
      5'd2:  recip_sel = {3'd4, 12'd3641};
      5'd3:  recip_sel = {3'd4, 12'd2731};
      5'd4:  recip_sel = {3'd4, 12'd2185};
      5'd5:  recip_sel = {3'd5, 12'd3641};
      5'd6:  recip_sel = {3'd5, 12'd3121};
      5'd7:  recip_sel = {3'd5, 12'd2731};
      5'd8:  recip_sel = {3'd5, 12'd2427};
      5'd9:  recip_sel = {3'd5, 12'd2185};
      5'd10: recip_sel = {3'd6, 12'd3972};
      5'd11: recip_sel = {3'd6, 12'd3641};
      5'd12: recip_sel = {3'd6, 12'd3361};
      5'd13: recip_sel = {3'd6, 12'd3121};
      5'd14: recip_sel = {3'd6, 12'd2913};
      5'd15: recip_sel = {3'd6, 12'd2731};
      5'd16: recip_sel = {3'd1, 12'd2048};
      5'd17: recip_sel = {3'd2, 12'd2048};
      5'd18: recip_sel = {3'd3, 12'd2731};
      5'd19: recip_sel = {3'd3, 12'd2048};
      5'd20: recip_sel = {3'd4, 12'd3277};
      5'd21: recip_sel = {3'd4, 12'd2731};
      5'd22: recip_sel = {3'd4, 12'd2341};
      5'd23: recip_sel = {3'd4, 12'd2048};
      5'd24: recip_sel = {3'd5, 12'd3641};
      5'd25: recip_sel = {3'd5, 12'd3277};
      5'd26: recip_sel = {3'd5, 12'd2979};
      5'd27: recip_sel = {3'd5, 12'd2731};
      5'd28: recip_sel = {3'd5, 12'd2521};
      5'd29: recip_sel = {3'd5, 12'd2341};
      5'd30: recip_sel = {3'd5, 12'd2185};
      5'd31: recip_sel = {3'd5, 12'd2048};
    endcase
  end

  // Normalize on the larger diagonal term, whose leading one is that of
  // the OR of both
  wire [MSB_W-1:0] msb_in = msb_of({{(64 - VAL_DW) {1'b0}}, fin_v00 | fin_v11});
  wire [MSB_W-1:0] msb_out = msb_of({{(64 - PROD_DW) {1'b0}}, fin_p00 | fin_p11});
  wire norm_down = (fin_msb_in >= MANT_TOP);
  wire [MSB_W-1:0] norm_sh = norm_down ? fin_msb_in - MANT_TOP : MANT_TOP - fin_msb_in;
  // Only the bits below the normalized leading one are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VAL_DW-1:0] n00 = norm_down ? fin_v00 >> norm_sh : fin_v00 << norm_sh;
  wire [VAL_DW-1:0] n11 = norm_down ? fin_v11 >> norm_sh : fin_v11 << norm_sh;
  wire signed [VAL_XW-1:0] nre = norm_down ? fin_vre >>> norm_sh : fin_vre <<< norm_sh;
  wire signed [VAL_XW-1:0] nim = norm_down ? fin_vim >>> norm_sh : fin_vim <<< norm_sh;
  /* verilator lint_on UNUSEDSIGNAL */

  // Keep 15 bits of the diagonal and 14 of the cross term, whose LSB is
  // four diagonal LSBs
  wire [MSB_W-1:0] diag_sh = fin_msb_out - DIAG_TOP;
  wire [MSB_W-1:0] cross_sh = diag_sh + 6'd2;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_DW-1:0] m00_full = fin_p00 >> diag_sh;
  wire [PROD_DW-1:0] m11_full = fin_p11 >> diag_sh;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [PROD_XW-1:0] half_cross = $signed(
      {{(PROD_XW - 1) {1'b0}}, 1'b1} << (cross_sh - 1'b1)
  );
  wire signed [PROD_XW-1:0] mre_full = (fin_pre + half_cross) >>> cross_sh;
  wire signed [PROD_XW-1:0] mim_full = (fin_pim + half_cross) >>> cross_sh;

  function [CROSS_MW-1:0] sat_cross;
    input signed [PROD_XW-1:0] value;
    begin
      if (value > $signed({{(PROD_XW - CROSS_MW + 1) {1'b0}}, {(CROSS_MW - 1) {1'b1}}})) begin
        sat_cross = {1'b0, {(CROSS_MW - 1) {1'b1}}};
      end else if (value < $signed(
              {{(PROD_XW - CROSS_MW + 1) {1'b1}}, {(CROSS_MW - 1) {1'b0}}}
          )) begin
        sat_cross = {1'b1, {(CROSS_MW - 1) {1'b0}}};
      end else begin
        sat_cross = value[CROSS_MW-1:0];
      end
    end
  endfunction

  wire signed [XP_W-1:0] exp_raw = $signed(
      {2'b00, fin_msb_in}
  ) + $signed(
      {2'b00, fin_msb_out}
  ) + $signed(
      {2'b00, che_job_pexp, 1'b0}
  ) - $signed(
      {5'b00000, fin_rsh}
  ) - $signed(
      {7'b0000000, che_job_layers}
  ) - XP_OFFSET;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_state <= ST_IDLE;
      fin_step <= 4'd0;
      che_nz_done <= 1'b0;
    end else if (srst) begin
      fin_state <= ST_IDLE;
      fin_step <= 4'd0;
      che_nz_done <= 1'b0;
    end else begin
      che_nz_done <= 1'b0;
      case (fin_state)
        ST_IDLE: begin
          if (push) begin
            fin_state <= ST_NORM_POS;
          end
        end
        ST_NORM_POS:  fin_state <= ST_NORM_SHIFT;
        ST_NORM_SHIFT: begin
          fin_state <= ST_MUL_RECIP;
          fin_step  <= 4'd0;
        end
        ST_MUL_RECIP: begin
          fin_step <= fin_step + 1'b1;
          if (fin_step == MUL_LAST) begin
            fin_state <= ST_OUT_POS;
          end
        end
        ST_OUT_POS:   fin_state <= ST_OUT_SHIFT;
        ST_OUT_SHIFT: fin_state <= ST_WRITE;
        default: begin
          fin_state   <= ST_IDLE;
          che_nz_done <= 1'b1;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    case (fin_state)
      ST_IDLE: begin
        if (push) begin
          case (che_job_cdm)
            CDM_TWO: begin
              fin_v00 <= ext_r00 << 1;
              fin_v11 <= ext_r11 << 1;
              fin_vre <= ext_re <<< 1;
              fin_vim <= ext_im <<< 1;
            end
            CDM_THREE: begin
              fin_v00 <= ext_r00 + (ext_r00 << 1);
              fin_v11 <= ext_r11 + (ext_r11 << 1);
              fin_vre <= ext_re + (ext_re <<< 1);
              fin_vim <= ext_im + (ext_im <<< 1);
            end
            default: begin
              fin_v00 <= ext_r00;
              fin_v11 <= ext_r11;
              fin_vre <= ext_re;
              fin_vim <= ext_im;
            end
          endcase
          fin_rsh   <= recip_sel[RSH_W+RECIP_W-1:RECIP_W];
          fin_recip <= recip_sel[RECIP_W-1:0];
          fin_group <= grp_group;
        end
      end
      ST_NORM_POS: begin
        fin_msb_in <= msb_in;
        fin_zero   <= ((fin_v00 | fin_v11) == {VAL_DW{1'b0}});
      end
      ST_NORM_SHIFT: begin
        fin_v00 <= {{(VAL_DW - MANT_W) {1'b0}}, n00[MANT_W-1:0]};
        fin_v11 <= {{(VAL_DW - MANT_W) {1'b0}}, n11[MANT_W-1:0]};
        fin_vre <= {{(VAL_XW - MANT_W - 1) {nre[MANT_W]}}, nre[MANT_W:0]};
        fin_vim <= {{(VAL_XW - MANT_W - 1) {nim[MANT_W]}}, nim[MANT_W:0]};
        fin_p00 <= {PROD_DW{1'b0}};
        fin_p11 <= {PROD_DW{1'b0}};
        fin_pre <= {PROD_XW{1'b0}};
        fin_pim <= {PROD_XW{1'b0}};
      end
      ST_MUL_RECIP: begin
        if (fin_recip[0]) begin
          fin_p00 <= fin_p00 + fin_v00[PROD_DW-1:0];
          fin_p11 <= fin_p11 + fin_v11[PROD_DW-1:0];
          fin_pre <= fin_pre + fin_vre[PROD_XW-1:0];
          fin_pim <= fin_pim + fin_vim[PROD_XW-1:0];
        end
        fin_v00   <= fin_v00 << 1;
        fin_v11   <= fin_v11 << 1;
        fin_vre   <= fin_vre <<< 1;
        fin_vim   <= fin_vim <<< 1;
        fin_recip <= fin_recip >> 1;
      end
      ST_OUT_POS: begin
        fin_msb_out <= msb_out;
      end
      ST_OUT_SHIFT: begin
        fin_m00 <= m00_full[DIAG_MW-1:0];
        fin_m11 <= m11_full[DIAG_MW-1:0];
        fin_mre <= sat_cross(mre_full);
        fin_mim <= sat_cross(mim_full);
        fin_exp <= exp_raw;
      end
      default: begin
      end
    endcase
  end

  // Flush below the range, saturate above
  reg [NZ_W-1:0] nz_word;

  always @(*) begin
    if (fin_zero || (fin_exp < XP_MIN)) begin
      nz_word = {NZ_W{1'b0}};
    end else if (fin_exp > XP_MAX) begin
      nz_word = {XP_MAX[RFL_NEXP_W-1:0], {DIAG_MW{1'b1}}, {DIAG_MW{1'b1}}, {(2 * CROSS_MW) {1'b0}}};
    end else begin
      nz_word = {fin_exp[RFL_NEXP_W-1:0], fin_m00, fin_m11, fin_mre, fin_mim};
    end
  end

  rfl_ram_1r1w #(
      .DEPTH(NZ_DEPTH),
      .WIDTH(NZ_W),
      .AW   (NZ_AW)
  ) u_noise_ram (
      .clk      (clk),
      .ram_wen  (fin_state == ST_WRITE),
      .ram_waddr((che_job_set ? SET1_BASE : {NZ_AW{1'b0}}) + {1'b0, fin_group}),
      .ram_wdata(nz_word),
      .ram_ren  (che_ip_nz_ren),
      .ram_raddr(che_ip_nz_addr),
      .ram_rdata(che_nz_rdata)
  );

endmodule
