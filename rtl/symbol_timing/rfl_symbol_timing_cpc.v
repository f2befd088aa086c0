// CP buffer and CP correlation

module rfl_symbol_timing_cpc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        cpc_sample,
    input  wire [11:0] cpc_pos,
    input  wire [ 7:0] cpc_cp,
    input  wire [ 6:0] cpc_win,
    input  wire        cpc_param,
    input  wire        cpc_mu,
    input  wire [ 3:0] cpc_sym,
    input  wire        cpc_send,
    input  wire [23:0] cpc_a0,
    input  wire [23:0] cpc_a1,
    output reg         sym_cpc_valid,
    output reg  [ 3:0] sym_cpc_sym,
    output reg         sym_cpc_mu,
    output reg  [31:0] sym_cpc_value
);

  `include "rfl_defs.vh"

  localparam integer CPC_POS_W = RFL_FFT_AW + 1;
  localparam integer CPC_CP_W = 8;
  localparam integer CPC_DEPTH = 96;
  localparam integer CPC_AW = 7;
  localparam integer CPC_Q_W = 8;
  localparam integer CPC_WORD_W = 4 * CPC_Q_W;
  localparam integer CPC_PROD_W = 2 * CPC_Q_W;
  localparam integer CPC_SUM_W = CPC_PROD_W + 1;
  localparam integer CPC_ACC_W = 25;
  localparam integer CPC_OUT_W = 16;
  localparam integer CPC_SPAN15 = 96;
  localparam integer CPC_SPAN30 = 48;
  localparam [CPC_POS_W-1:0] CPC_N15 = RFL_FFT_N15[CPC_POS_W-1:0];
  localparam [CPC_POS_W-1:0] CPC_N30 = RFL_FFT_N30[CPC_POS_W-1:0];

  // Quantize a 12-bit part to 8 bits, rounded and saturated
  function [CPC_Q_W-1:0] quantize;
    input [RFL_IQ_W-1:0] value;
    reg [RFL_IQ_W:0] rounded;
    begin
      rounded = {value[RFL_IQ_W-1], value} + 13'd8;
      if (!rounded[RFL_IQ_W] && rounded[RFL_IQ_W-1]) begin
        quantize = 8'h7F;
      end else begin
        quantize = rounded[RFL_IQ_W-1:4];
      end
    end
  endfunction

  // Correlation span: up to span CP samples that end where the window
  // starts, never the first CP sample, and their copies N samples later
  reg [CPC_CP_W-1:0] cpc_cstart;
  reg [CPC_CP_W-1:0] cpc_cend;
  reg [CPC_POS_W-1:0] cpc_tstart;
  reg [CPC_POS_W-1:0] cpc_tend;
  reg [RFL_SYM_W-1:0] cpc_sym_l;
  reg cpc_mu_l;
  reg cpc_param_s2;

  wire [CPC_CP_W-1:0] cpc_span = cpc_mu ? CPC_SPAN30[CPC_CP_W-1:0] : CPC_SPAN15[CPC_CP_W-1:0];
  wire [CPC_CP_W-1:0] cpc_wstart = cpc_cp - {1'b0, cpc_win};
  wire [CPC_POS_W-1:0] cpc_n = cpc_mu_l ? CPC_N30 : CPC_N15;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpc_param_s2 <= 1'b0;
    end else if (srst) begin
      cpc_param_s2 <= 1'b0;
    end else begin
      cpc_param_s2 <= cpc_param;
    end
  end

  always @(posedge clk) begin
    if (cpc_param) begin
      cpc_cend <= cpc_wstart;
      cpc_cstart <= (cpc_wstart > cpc_span) ? cpc_wstart - cpc_span : {{(CPC_CP_W - 1) {1'b0}}, 1'b1};
      cpc_sym_l <= cpc_sym;
      cpc_mu_l <= cpc_mu;
    end
    if (cpc_param_s2) begin
      cpc_tstart <= {{(CPC_POS_W - CPC_CP_W) {1'b0}}, cpc_cstart} + cpc_n;
      cpc_tend   <= {{(CPC_POS_W - CPC_CP_W) {1'b0}}, cpc_cend} + cpc_n - 1'b1;
    end
  end

  wire [CPC_POS_W-1:0] cpc_cstart_pos = {{(CPC_POS_W - CPC_CP_W) {1'b0}}, cpc_cstart};
  wire [CPC_POS_W-1:0] cpc_cend_pos = {{(CPC_POS_W - CPC_CP_W) {1'b0}}, cpc_cend};
  wire cpc_in_cp = cpc_sample && (cpc_pos >= cpc_cstart_pos) && (cpc_pos < cpc_cend_pos);
  wire cpc_in_tail = cpc_sample && cpc_send && (cpc_pos >= cpc_tstart) && (cpc_pos <= cpc_tend);
  wire [CPC_AW-1:0] cpc_waddr = cpc_pos[CPC_AW-1:0] - cpc_cstart[CPC_AW-1:0];
  wire [CPC_AW-1:0] cpc_raddr = cpc_pos[CPC_AW-1:0] - cpc_tstart[CPC_AW-1:0];
  wire [CPC_WORD_W-1:0] cpc_word = {
    quantize(cpc_a1[2*RFL_IQ_W-1:RFL_IQ_W]),
    quantize(cpc_a1[RFL_IQ_W-1:0]),
    quantize(cpc_a0[2*RFL_IQ_W-1:RFL_IQ_W]),
    quantize(cpc_a0[RFL_IQ_W-1:0])
  };
  wire [CPC_WORD_W-1:0] cpc_stored;

  rfl_ram_1r1w #(
      .DEPTH(CPC_DEPTH),
      .WIDTH(CPC_WORD_W),
      .AW   (CPC_AW)
  ) u_buffer (
      .clk      (clk),
      .ram_wen  (cpc_in_cp),
      .ram_waddr(cpc_waddr),
      .ram_wdata(cpc_word),
      .ram_ren  (cpc_in_tail),
      .ram_raddr(cpc_raddr),
      .ram_rdata(cpc_stored)
  );

  // Read stage: the tail sample waits for its CP copy
  reg cpc_rd_valid;
  reg cpc_rd_first;
  reg cpc_rd_last;
  reg [CPC_WORD_W-1:0] cpc_tail;

  // Operand stage, antenna 0 then antenna 1 through one complex multiply
  reg cpc_op_valid;
  reg cpc_op_ant;
  reg cpc_op_first;
  reg cpc_op_last;
  reg cpc_op_hold;
  reg [2*CPC_Q_W-1:0] cpc_hold_cp;
  reg [2*CPC_Q_W-1:0] cpc_hold_tail;
  reg signed [CPC_Q_W-1:0] cpc_a_re;
  reg signed [CPC_Q_W-1:0] cpc_a_im;
  reg signed [CPC_Q_W-1:0] cpc_b_re;
  reg signed [CPC_Q_W-1:0] cpc_b_im;

  // Product and sum stages of a * conj(b)
  reg cpc_pr_valid;
  reg cpc_pr_ant;
  reg cpc_pr_first;
  reg cpc_pr_last;
  reg signed [CPC_PROD_W-1:0] cpc_pr_rr;
  reg signed [CPC_PROD_W-1:0] cpc_pr_ii;
  reg signed [CPC_PROD_W-1:0] cpc_pr_ir;
  reg signed [CPC_PROD_W-1:0] cpc_pr_ri;
  reg cpc_sm_valid;
  reg cpc_sm_ant;
  reg cpc_sm_first;
  reg cpc_sm_last;
  reg signed [CPC_SUM_W-1:0] cpc_sm_re;
  reg signed [CPC_SUM_W-1:0] cpc_sm_im;

  // Accumulators and result
  reg signed [CPC_ACC_W-1:0] cpc_acc_re;
  reg signed [CPC_ACC_W-1:0] cpc_acc_im;
  reg cpc_done;
  reg cpc_fit_busy;
  reg signed [CPC_ACC_W-1:0] cpc_fit_re;
  reg signed [CPC_ACC_W-1:0] cpc_fit_im;

  wire cpc_fits_re = (cpc_fit_re[CPC_ACC_W-1:CPC_OUT_W-1] == {(CPC_ACC_W - CPC_OUT_W + 1) {1'b0}})
      || (cpc_fit_re[CPC_ACC_W-1:CPC_OUT_W-1] == {(CPC_ACC_W - CPC_OUT_W + 1) {1'b1}});
  wire cpc_fits_im = (cpc_fit_im[CPC_ACC_W-1:CPC_OUT_W-1] == {(CPC_ACC_W - CPC_OUT_W + 1) {1'b0}})
      || (cpc_fit_im[CPC_ACC_W-1:CPC_OUT_W-1] == {(CPC_ACC_W - CPC_OUT_W + 1) {1'b1}});
  wire cpc_fits = cpc_fits_re && cpc_fits_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpc_rd_valid  <= 1'b0;
      cpc_op_valid  <= 1'b0;
      cpc_op_hold   <= 1'b0;
      cpc_pr_valid  <= 1'b0;
      cpc_sm_valid  <= 1'b0;
      cpc_done      <= 1'b0;
      cpc_fit_busy  <= 1'b0;
      sym_cpc_valid <= 1'b0;
    end else if (srst) begin
      cpc_rd_valid  <= 1'b0;
      cpc_op_valid  <= 1'b0;
      cpc_op_hold   <= 1'b0;
      cpc_pr_valid  <= 1'b0;
      cpc_sm_valid  <= 1'b0;
      cpc_done      <= 1'b0;
      cpc_fit_busy  <= 1'b0;
      sym_cpc_valid <= 1'b0;
    end else begin
      cpc_rd_valid  <= cpc_in_tail;
      cpc_op_valid  <= cpc_rd_valid || cpc_op_hold;
      cpc_op_hold   <= cpc_rd_valid;
      cpc_pr_valid  <= cpc_op_valid;
      cpc_sm_valid  <= cpc_pr_valid;
      cpc_done      <= cpc_sm_valid && cpc_sm_ant && cpc_sm_last;
      cpc_fit_busy  <= cpc_done || (cpc_fit_busy && !cpc_fits);
      sym_cpc_valid <= cpc_fit_busy && cpc_fits;
    end
  end

  always @(posedge clk) begin
    if (cpc_in_tail) begin
      cpc_tail     <= cpc_word;
      cpc_rd_first <= (cpc_pos == cpc_tstart);
      cpc_rd_last  <= (cpc_pos == cpc_tend);
    end

    // Load antenna 0 from the read stage and keep antenna 1 for the next cycle
    if (cpc_rd_valid) begin
      cpc_a_re      <= cpc_stored[CPC_Q_W-1:0];
      cpc_a_im      <= cpc_stored[2*CPC_Q_W-1:CPC_Q_W];
      cpc_b_re      <= cpc_tail[CPC_Q_W-1:0];
      cpc_b_im      <= cpc_tail[2*CPC_Q_W-1:CPC_Q_W];
      cpc_hold_cp   <= cpc_stored[CPC_WORD_W-1:2*CPC_Q_W];
      cpc_hold_tail <= cpc_tail[CPC_WORD_W-1:2*CPC_Q_W];
      cpc_op_ant    <= 1'b0;
      cpc_op_first  <= cpc_rd_first;
      cpc_op_last   <= cpc_rd_last;
    end else if (cpc_op_hold) begin
      cpc_a_re   <= cpc_hold_cp[CPC_Q_W-1:0];
      cpc_a_im   <= cpc_hold_cp[2*CPC_Q_W-1:CPC_Q_W];
      cpc_b_re   <= cpc_hold_tail[CPC_Q_W-1:0];
      cpc_b_im   <= cpc_hold_tail[2*CPC_Q_W-1:CPC_Q_W];
      cpc_op_ant <= 1'b1;
    end

    // Products alone in their stage
    if (cpc_op_valid) begin
      cpc_pr_rr    <= cpc_a_re * cpc_b_re;
      cpc_pr_ii    <= cpc_a_im * cpc_b_im;
      cpc_pr_ir    <= cpc_a_im * cpc_b_re;
      cpc_pr_ri    <= cpc_a_re * cpc_b_im;
      cpc_pr_ant   <= cpc_op_ant;
      cpc_pr_first <= cpc_op_first;
      cpc_pr_last  <= cpc_op_last;
    end

    if (cpc_pr_valid) begin
      cpc_sm_re    <= {cpc_pr_rr[CPC_PROD_W-1], cpc_pr_rr} + {cpc_pr_ii[CPC_PROD_W-1], cpc_pr_ii};
      cpc_sm_im    <= {cpc_pr_ir[CPC_PROD_W-1], cpc_pr_ir} - {cpc_pr_ri[CPC_PROD_W-1], cpc_pr_ri};
      cpc_sm_ant   <= cpc_pr_ant;
      cpc_sm_first <= cpc_pr_first;
      cpc_sm_last  <= cpc_pr_last;
    end

    // Accumulate, starting over with antenna 0 of the first tail sample
    if (cpc_sm_valid) begin
      if (cpc_sm_first && !cpc_sm_ant) begin
        cpc_acc_re <= {{(CPC_ACC_W - CPC_SUM_W) {cpc_sm_re[CPC_SUM_W-1]}}, cpc_sm_re};
        cpc_acc_im <= {{(CPC_ACC_W - CPC_SUM_W) {cpc_sm_im[CPC_SUM_W-1]}}, cpc_sm_im};
      end else begin
        cpc_acc_re <= cpc_acc_re + {{(CPC_ACC_W - CPC_SUM_W) {cpc_sm_re[CPC_SUM_W-1]}}, cpc_sm_re};
        cpc_acc_im <= cpc_acc_im + {{(CPC_ACC_W - CPC_SUM_W) {cpc_sm_im[CPC_SUM_W-1]}}, cpc_sm_im};
      end
    end

    // Halve the sum until both parts fit 16 bits; only its angle is used
    if (cpc_done || (cpc_fit_busy && !cpc_fits)) begin
      cpc_fit_re <= cpc_done ? cpc_acc_re : cpc_fit_re >>> 1;
      cpc_fit_im <= cpc_done ? cpc_acc_im : cpc_fit_im >>> 1;
    end
    if (cpc_done) begin
      sym_cpc_sym <= cpc_sym_l;
      sym_cpc_mu  <= cpc_mu_l;
    end
    if (cpc_fit_busy && cpc_fits) begin
      sym_cpc_value <= {cpc_fit_im[CPC_OUT_W-1:0], cpc_fit_re[CPC_OUT_W-1:0]};
    end
  end



endmodule
