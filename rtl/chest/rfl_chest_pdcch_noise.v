// PDCCH noise variance and packet exponent

module rfl_chest_pdcch_noise (
    clk,
    rst_n,
    srst,
    pdc_nz_clear,
    pdc_ls_valid,
    pdc_ls_res_ok,
    pdc_ls_l0,
    pdc_ls_l1,
    pdc_nz_go,
    pdc_nz_exp0,
    pdc_nz_busy,
    pdc_nz_done,
    pdc_nz_exp,
    pdc_nz_sexp,
    pdc_nz_var
);

  `include "rfl_defs.vh"

  localparam integer LS_W = 13;
  localparam integer LS_CPLX_W = 2 * LS_W;
  localparam integer RES_W = 15;
  localparam integer MAG_W = 14;
  localparam integer MANT_W = 11;
  localparam integer NSH_W = 2;
  localparam integer SQ_W = 2 * MANT_W;
  localparam integer SUM_W = 29;
  localparam integer ACC_W = 40;
  localparam integer CNT_W = 10;
  localparam integer DIV_W = 12;
  localparam integer QUO_W = ACC_W + 4;
  localparam integer STEP_W = 6;
  localparam integer BITS_W = 6;
  localparam [RFL_TUSER_EXP_W-1:0] EXP_MAX = 5'd15;
  localparam [RFL_CS_NVAR_W-1:0] VAR_MAX = 15'h7FFF;

  localparam integer ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_DIV = 3'd1;
  localparam [ST_W-1:0] ST_BITS = 3'd2;
  localparam [ST_W-1:0] ST_EXP = 3'd3;
  localparam [ST_W-1:0] ST_VAR = 3'd4;
  localparam [ST_W-1:0] ST_DONE = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire pdc_nz_clear;
  input wire pdc_ls_valid;
  input wire pdc_ls_res_ok;
  input wire [LS_CPLX_W-1:0] pdc_ls_l0;
  input wire [LS_CPLX_W-1:0] pdc_ls_l1;
  input wire pdc_nz_go;
  input wire [RFL_TUSER_EXP_W-1:0] pdc_nz_exp0;
  output wire pdc_nz_busy;
  output wire pdc_nz_done;
  output reg [RFL_TUSER_EXP_W-1:0] pdc_nz_exp;
  output reg [RFL_EXP_W-1:0] pdc_nz_sexp;
  output reg [RFL_CS_NVAR_W-1:0] pdc_nz_var;

  // Second difference of one part: 2 L(n-1) - L(n-2) - L(n)
  function automatic [RES_W-1:0] second_diff;
    input [LS_W-1:0] mid;
    input [LS_W-1:0] left;
    input [LS_W-1:0] right;
    reg signed [RES_W-1:0] m;
    reg signed [RES_W-1:0] l;
    reg signed [RES_W-1:0] r;
    begin
      m = {{(RES_W - LS_W) {mid[LS_W-1]}}, mid};
      l = {{(RES_W - LS_W) {left[LS_W-1]}}, left};
      r = {{(RES_W - LS_W) {right[LS_W-1]}}, right};
      second_diff = (m <<< 1) - l - r;
    end
  endfunction

  // Magnitude cut to an 11-bit mantissa and its shift
  function automatic [NSH_W+MANT_W-1:0] normalize;
    input [RES_W-1:0] part;
    reg [MAG_W-1:0] mag;
    begin
      mag = part[RES_W-1] ? ~part[MAG_W-1:0] + 1'b1 : part[MAG_W-1:0];
      if (mag[13]) normalize = {2'd3, mag[13:3]};
      else if (mag[12]) normalize = {2'd2, mag[12:2]};
      else if (mag[11]) normalize = {2'd1, mag[11:1]};
      else normalize = {2'd0, mag[10:0]};
    end
  endfunction

  // Residual window
  reg [2*LS_CPLX_W-1:0] win_m1;
  reg [2*LS_CPLX_W-1:0] win_m2;
  wire [2*LS_CPLX_W-1:0] win_n = {pdc_ls_l1, pdc_ls_l0};

  reg r1_valid;
  reg [4*RES_W-1:0] r1_res;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
    end else if (srst || pdc_nz_clear) begin
      r1_valid <= 1'b0;
    end else begin
      r1_valid <= pdc_ls_valid && pdc_ls_res_ok;
    end
  end

  always @(posedge clk) begin : residual
    integer part;
    if (pdc_ls_valid) begin
      win_m2 <= win_m1;
      win_m1 <= win_n;
      for (part = 0; part < 4; part = part + 1) begin
        r1_res[part*RES_W+:RES_W] <=
            second_diff(win_m1[part*LS_W+:LS_W], win_m2[part*LS_W+:LS_W], win_n[part*LS_W+:LS_W]);
      end
    end
  end

  // One antenna per cycle into the squarers: antenna 0, then antenna 1
  reg r2_hold;
  reg [2*RES_W-1:0] r2_ant1;
  wire sq_valid = r1_valid || r2_hold;
  wire [2*RES_W-1:0] sq_in = r1_valid ? r1_res[0+:2*RES_W] : r2_ant1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_hold <= 1'b0;
    end else if (srst || pdc_nz_clear) begin
      r2_hold <= 1'b0;
    end else begin
      r2_hold <= r1_valid;
    end
  end

  always @(posedge clk) begin
    if (r1_valid) begin
      r2_ant1 <= r1_res[2*RES_W+:2*RES_W];
    end
  end

  // Normalize, square, align and accumulate
  reg n_valid;
  reg [NSH_W+MANT_W-1:0] n_i;
  reg [NSH_W+MANT_W-1:0] n_q;
  reg p_valid;
  reg [SQ_W-1:0] p_i;
  reg [SQ_W-1:0] p_q;
  reg [NSH_W-1:0] p_sh_i;
  reg [NSH_W-1:0] p_sh_q;
  reg a_valid;
  reg [SUM_W-1:0] a_sum;
  reg [ACC_W-1:0] acc;
  reg [CNT_W-1:0] cnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_valid <= 1'b0;
      p_valid <= 1'b0;
      a_valid <= 1'b0;
      acc <= {ACC_W{1'b0}};
      cnt <= {CNT_W{1'b0}};
    end else if (srst || pdc_nz_clear) begin
      n_valid <= 1'b0;
      p_valid <= 1'b0;
      a_valid <= 1'b0;
      acc <= {ACC_W{1'b0}};
      cnt <= {CNT_W{1'b0}};
    end else begin
      n_valid <= sq_valid;
      p_valid <= n_valid;
      a_valid <= p_valid;
      if (a_valid) begin
        acc <= acc + {{(ACC_W - SUM_W) {1'b0}}, a_sum};
        cnt <= cnt + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sq_valid) begin
      n_i <= normalize(sq_in[0+:RES_W]);
      n_q <= normalize(sq_in[RES_W+:RES_W]);
    end
    if (n_valid) begin
      p_i <= n_i[MANT_W-1:0] * n_i[MANT_W-1:0];
      p_q <= n_q[MANT_W-1:0] * n_q[MANT_W-1:0];
      p_sh_i <= n_i[MANT_W+:NSH_W];
      p_sh_q <= n_q[MANT_W+:NSH_W];
    end
    if (p_valid) begin
      a_sum <= ({{(SUM_W - SQ_W) {1'b0}}, p_i} << {p_sh_i, 1'b0})
          + ({{(SUM_W - SQ_W) {1'b0}}, p_q} << {p_sh_q, 1'b0});
    end
  end

  assign pdc_nz_busy = r1_valid || r2_hold || n_valid || p_valid || a_valid;

  // Divide 16 S by 3 n one quotient bit per cycle: 64 sigma^2 / 2^(2 E0)
  reg [ST_W-1:0] state;
  reg [STEP_W-1:0] step;
  reg [DIV_W-1:0] divisor;
  reg [DIV_W-1:0] rem;
  reg [QUO_W-1:0] quo;
  reg [BITS_W-1:0] bits;

  wire [DIV_W:0] rem_try = {rem, quo[QUO_W-1]};
  wire rem_fit = (rem_try >= {1'b0, divisor});
  wire [DIV_W-1:0] rem_sub = rem_try[DIV_W-1:0] - divisor;
  wire [DIV_W-1:0] rem_next = rem_fit ? rem_sub : rem_try[DIV_W-1:0];

  // Leading one of the quotient
  reg [BITS_W-1:0] lead;
  always @(*) begin : leading_one
    integer bit_index;
    lead = {BITS_W{1'b0}};
    for (bit_index = 0; bit_index < QUO_W; bit_index = bit_index + 1) begin
      if (quo[bit_index]) begin
        lead = bit_index[BITS_W-1:0] + 1'b1;
      end
    end
  end

  // Packet exponent: the least step of 4 in the variance that fits 15 bits
  wire [BITS_W-1:0] lift = (bits > 6'd15) ? (bits - 6'd14) >> 1 : {BITS_W{1'b0}};
  wire [BITS_W-1:0] exp_want = {1'b0, pdc_nz_exp0} + lift;
  wire [ QUO_W-1:0] var_wide = quo >> {pdc_nz_sexp, 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      step <= {STEP_W{1'b0}};
      divisor <= {DIV_W{1'b0}};
      rem <= {DIV_W{1'b0}};
      quo <= {QUO_W{1'b0}};
      bits <= {BITS_W{1'b0}};
      pdc_nz_exp <= {RFL_TUSER_EXP_W{1'b0}};
      pdc_nz_sexp <= {RFL_EXP_W{1'b0}};
      pdc_nz_var <= {RFL_CS_NVAR_W{1'b0}};
    end else if (srst || pdc_nz_clear) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE: begin
          if (pdc_nz_go) begin
            divisor <= {{(DIV_W - CNT_W) {1'b0}}, cnt} + {{(DIV_W - CNT_W - 1) {1'b0}}, cnt, 1'b0};
            rem <= {DIV_W{1'b0}};
            quo <= {acc, 4'b0000};
            step <= {STEP_W{1'b0}};
            state <= ST_DIV;
          end
        end
        ST_DIV: begin
          // A symbol without residuals has no noise estimate and reads 0
          if (divisor == {DIV_W{1'b0}}) begin
            quo   <= {QUO_W{1'b0}};
            state <= ST_BITS;
          end else begin
            rem  <= rem_next;
            quo  <= {quo[QUO_W-2:0], rem_fit};
            step <= step + 1'b1;
            if (step == QUO_W[STEP_W-1:0] - 1'b1) begin
              state <= ST_BITS;
            end
          end
        end
        ST_BITS: begin
          bits  <= lead;
          state <= ST_EXP;
        end
        ST_EXP: begin
          if (exp_want > {1'b0, EXP_MAX}) begin
            pdc_nz_exp  <= EXP_MAX;
            pdc_nz_sexp <= EXP_MAX[RFL_EXP_W-1:0] - pdc_nz_exp0[RFL_EXP_W-1:0];
          end else begin
            pdc_nz_exp  <= exp_want[RFL_TUSER_EXP_W-1:0];
            pdc_nz_sexp <= lift[RFL_EXP_W-1:0];
          end
          state <= ST_VAR;
        end
        ST_VAR: begin
          pdc_nz_var <= (var_wide > {{(QUO_W - RFL_CS_NVAR_W) {1'b0}}, VAR_MAX}) ? VAR_MAX :
              var_wide[RFL_CS_NVAR_W-1:0];
          state <= ST_DONE;
        end
        default: begin
          state <= ST_DONE;
        end
      endcase
    end
  end

  assign pdc_nz_done = (state == ST_DONE);

endmodule
