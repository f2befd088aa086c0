// Residual power per RB group and noise store

module rfl_chest_noise (
    clk,
    rst_n,
    srst,
    che_fir_sq_valid,
    che_fir_sq_sum,
    che_fir_sq_group,
    che_fir_sq_rbfirst,
    che_sm_close,
    che_job_set,
    che_job_type,
    che_job_cdm,
    che_job_bias,
    che_job_pexp,
    che_nz_done,
    che_ip_nz_ren,
    che_ip_nz_addr,
    che_nz_rdata
);

  `include "rfl_defs.vh"

  localparam integer SQSUM_W = 25;
  localparam integer GRP_W = 6;
  localparam integer NRB_W = 5;
  localparam integer SUM_W = 32;
  localparam integer MSB_W = 5;
  localparam integer MANT_W = 16;
  localparam integer RECIP_W = 12;
  localparam integer RSH_W = 3;
  localparam integer PEXP_W = 5;
  localparam integer XP_W = 8;
  localparam integer NV_MANT_W = RFL_NVAR_W - 1;
  localparam integer NZ_W = RFL_NEXP_W + NV_MANT_W;
  localparam integer NZ_AW = RFL_ESET_W + GRP_W;
  localparam integer NZ_DEPTH = 1 << NZ_AW;
  localparam integer FIFO_W = SUM_W + NRB_W + GRP_W;
  localparam [3:0] STEP_LAST = 4'd15;
  localparam [MSB_W-1:0] MANT_TOP = 5'd15;
  localparam [MSB_W-1:0] NV_TOP = 5'd14;

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_NORM_POS = 3'd1;
  localparam [STATE_W-1:0] ST_NORM_SHIFT = 3'd2;
  localparam [STATE_W-1:0] ST_MUL_RECIP = 3'd3;
  localparam [STATE_W-1:0] ST_MUL_BIAS = 3'd4;
  localparam [STATE_W-1:0] ST_OUT_POS = 3'd5;
  localparam [STATE_W-1:0] ST_OUT_SHIFT = 3'd6;
  localparam [STATE_W-1:0] ST_WRITE = 3'd7;

  // Exponent offset: 15 and 14 from the two normalizations, 12 from the
  // fraction bits of the bias
  localparam signed [XP_W-1:0] XP_OFFSET = 8'sd41;
  localparam signed [XP_W-1:0] XP_MAX = 8'sd31;
  localparam signed [XP_W-1:0] XP_MIN = -8'sd32;
  localparam [1:0] CDM_TWO = 2'd2;
  localparam [1:0] CDM_THREE = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire che_fir_sq_valid;
  input wire [SQSUM_W-1:0] che_fir_sq_sum;
  input wire [GRP_W-1:0] che_fir_sq_group;
  input wire che_fir_sq_rbfirst;
  input wire che_sm_close;
  input wire che_job_set;
  input wire che_job_type;
  input wire [1:0] che_job_cdm;
  input wire [15:0] che_job_bias;
  input wire [PEXP_W-1:0] che_job_pexp;
  output reg che_nz_done;
  input wire che_ip_nz_ren;
  input wire [NZ_AW-1:0] che_ip_nz_addr;
  output wire [NZ_W-1:0] che_nz_rdata;

  // Find the leading one, halving the range each step. The lowest bit of
  // each half cannot move the result, so it is left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function [MSB_W-1:0] msb_of;
    input [SUM_W-1:0] value;
    reg [15:0] half16;
    reg [ 7:0] half8;
    reg [ 3:0] half4;
    begin
      msb_of[4] = |value[31:16];
      half16 = msb_of[4] ? value[31:16] : value[15:0];
      msb_of[3] = |half16[15:8];
      half8 = msb_of[3] ? half16[15:8] : half16[7:0];
      msb_of[2] = |half8[7:4];
      half4 = msb_of[2] ? half8[7:4] : half8[3:0];
      msb_of[1] = |half4[3:2];
      msb_of[0] = msb_of[1] ? half4[3] : half4[1];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Accumulate one group
  reg acc_open;
  reg [SUM_W-1:0] acc_sum;
  reg [NRB_W-1:0] acc_rbs;
  reg [GRP_W-1:0] acc_group;

  wire sq_new_group = acc_open && (che_fir_sq_group != acc_group);
  wire push = (che_fir_sq_valid && sq_new_group) || che_sm_close;
  wire fifo_valid;
  wire fifo_pop;
  wire [FIFO_W-1:0] fifo_data;
  // Ready and level are read only by the bound checker, because the
  // smoothing pass holds back a group until there is room for it
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_ready;
  wire [1:0] fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SQSUM_W-1:0] sq_ext = che_fir_sq_sum;
  wire [NRB_W-1:0] sq_rb = {{(NRB_W - 1) {1'b0}}, che_fir_sq_rbfirst};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_open <= 1'b0;
    end else if (srst) begin
      acc_open <= 1'b0;
    end else if (che_fir_sq_valid) begin
      acc_open <= 1'b1;
    end else if (che_sm_close) begin
      acc_open <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (che_fir_sq_valid) begin
      acc_group <= che_fir_sq_group;
      if (!acc_open || sq_new_group) begin
        acc_sum <= {{(SUM_W - SQSUM_W) {1'b0}}, sq_ext};
        acc_rbs <= sq_rb;
      end else begin
        acc_sum <= acc_sum + {{(SUM_W - SQSUM_W) {1'b0}}, sq_ext};
        acc_rbs <= acc_rbs + sq_rb;
      end
    end
  end

  rfl_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(2),
      .AW   (1)
  ) u_group_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .srst      (srst),
      .in_valid  (push),
      .in_ready  (fifo_ready),
      .in_data   ({acc_group, acc_rbs, acc_sum}),
      .out_valid (fifo_valid),
      .out_ready (fifo_pop),
      .out_data  (fifo_data),
      .fifo_level(fifo_level)
  );

  // Scale one group, one bit per cycle
  reg [STATE_W-1:0] fin_state;
  reg [3:0] fin_step;
  reg [SUM_W-1:0] fin_value;
  reg [SUM_W-1:0] fin_mcand;
  reg [MANT_W-1:0] fin_mplier;
  reg [MSB_W-1:0] fin_msb_in;
  reg [MSB_W-1:0] fin_msb_out;
  reg [RSH_W-1:0] fin_rsh;
  reg [GRP_W-1:0] fin_group;
  reg [NV_MANT_W-1:0] fin_mant;
  reg signed [XP_W-1:0] fin_exp;
  reg fin_zero;

  assign fifo_pop = (fin_state == ST_IDLE) && fifo_valid;

  // The mantissa keeps 15 bits from the leading one down, and a group of
  // 16 RBs reaches the table through the low four bits of its count
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] out_down = fin_value >> (fin_msb_out - NV_TOP);
  wire [SUM_W-1:0] out_up = fin_value << (NV_TOP - fin_msb_out);
  wire [NRB_W-1:0] pop_rbs = fifo_data[SUM_W+:NRB_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SUM_W-1:0] pop_sum = fifo_data[SUM_W-1:0];
  wire [GRP_W-1:0] pop_group = fifo_data[SUM_W+NRB_W+:GRP_W];
  wire [4:0] recip_index = {che_job_type, pop_rbs[3:0] - 4'd1};
  // Reciprocal of the pilots per antenna in a group, P*n for n RBs, as a
  // mantissa R in [2048, 4095] and a shift: 1/(P*n) = R * 2^-(11+shift)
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

  wire [SUM_W-1:0] fin_sum = fin_value + (fin_mplier[0] ? fin_mcand : {SUM_W{1'b0}});
  wire signed [XP_W-1:0] exp_raw = $signed(
      {3'b000, fin_msb_in}
  ) + $signed(
      {3'b000, fin_msb_out}
  ) + $signed(
      {2'b00, che_job_pexp, 1'b0}
  ) - $signed(
      {5'b00000, fin_rsh}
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
          if (fifo_valid) begin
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
          if (fin_step == STEP_LAST) begin
            fin_state <= ST_MUL_BIAS;
          end
        end
        ST_MUL_BIAS: begin
          fin_step <= fin_step + 1'b1;
          if (fin_step == STEP_LAST) begin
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
        if (fifo_valid) begin
          case (che_job_cdm)
            CDM_TWO:   fin_value <= pop_sum << 1;
            CDM_THREE: fin_value <= pop_sum + (pop_sum << 1);
            default:   fin_value <= pop_sum;
          endcase
          fin_rsh <= recip_sel[RSH_W+RECIP_W-1:RECIP_W];
          fin_mplier <= {{(MANT_W - RECIP_W) {1'b0}}, recip_sel[RECIP_W-1:0]};
          fin_group <= pop_group;
        end
      end
      ST_NORM_POS: begin
        fin_msb_in <= msb_of(fin_value);
        fin_zero   <= (fin_value == {SUM_W{1'b0}});
      end
      ST_NORM_SHIFT: begin
        fin_mcand <= (fin_msb_in >= MANT_TOP) ? (fin_value >> (fin_msb_in - MANT_TOP)) :
            (fin_value << (MANT_TOP - fin_msb_in));
        fin_value <= {SUM_W{1'b0}};
      end
      ST_MUL_RECIP: begin
        fin_value  <= fin_sum;
        fin_mcand  <= fin_mcand << 1;
        fin_mplier <= fin_mplier >> 1;
        if (fin_step == STEP_LAST) begin
          fin_mcand  <= {{(SUM_W - MANT_W) {1'b0}}, fin_sum[SUM_W-5:RECIP_W]};
          fin_mplier <= che_job_bias;
          fin_value  <= {SUM_W{1'b0}};
        end
      end
      ST_MUL_BIAS: begin
        fin_value  <= fin_sum;
        fin_mcand  <= fin_mcand << 1;
        fin_mplier <= fin_mplier >> 1;
      end
      ST_OUT_POS: begin
        fin_msb_out <= msb_of(fin_value);
        fin_zero <= fin_zero || (fin_value == {SUM_W{1'b0}});
      end
      ST_OUT_SHIFT: begin
        fin_mant <= (fin_msb_out >= NV_TOP) ? out_down[NV_MANT_W-1:0] : out_up[NV_MANT_W-1:0];
        fin_exp  <= exp_raw;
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
      nz_word = {XP_MAX[RFL_NEXP_W-1:0], {NV_MANT_W{1'b1}}};
    end else begin
      nz_word = {fin_exp[RFL_NEXP_W-1:0], fin_mant};
    end
  end

  rfl_ram_1r1w #(
      .DEPTH(NZ_DEPTH),
      .WIDTH(NZ_W),
      .AW   (NZ_AW)
  ) u_noise_ram (
      .clk      (clk),
      .ram_wen  (fin_state == ST_WRITE),
      .ram_waddr({che_job_set, fin_group}),
      .ram_wdata(nz_word),
      .ram_ren  (che_ip_nz_ren),
      .ram_raddr(che_ip_nz_addr),
      .ram_rdata(che_nz_rdata)
  );

endmodule
