// SSB detection input stage

module rfl_ssb_front (
    clk,
    rst_n,
    srst,
    fft_ssb_valid,
    fft_ssb_ant,
    fft_ssb_sc,
    fft_ssb_data,
    fft_ssb_exp,
    fft_ssb_half,
    fft_ssb_last,
    job_sym,
    job_conn,
    job_cell,
    job_v,
    job_pss_shift,
    look_x0_bit,
    look_x1_bit,
    look_front,
    look_front_n,
    job_eref_set,
    job_eref,
    front_eref_take,
    front_eref,
    front_pss_exp,
    front_busy,
    w_valid,
    w_ant,
    w_first,
    w_last,
    w_sym,
    w_y,
    w_band,
    w_n,
    w_pss_neg,
    w_sss_neg,
    w_dm,
    w_data,
    w_rb,
    w_m,
    w_di
);

  `include "rfl_defs.vh"

  localparam integer SHIFT_W = 5;
  localparam integer WIDE_W = 26;
  localparam integer SHIFT_MAX = 25;
  localparam integer FRAC_W = 12;
  localparam integer HEADROOM = 3;
  localparam integer KIN_W = 4;
  localparam integer RB_W = 5;
  localparam integer M_W = 6;
  localparam integer DI_W = 8;
  localparam [7:0] BAND_LO = 8'd56;
  localparam [7:0] BAND_HI = 8'd182;
  localparam [7:0] EDGE_LO = 8'd48;
  localparam [7:0] EDGE_HI = 8'd192;
  localparam [KIN_W-1:0] KIN_LAST = 4'd11;
  localparam signed [RFL_SSB_IQ_W-1:0] IQ_MAX = 10'sd511;
  localparam signed [RFL_SSB_IQ_W-1:0] IQ_MIN = -10'sd512;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire fft_ssb_valid;
  input wire fft_ssb_ant;
  input wire [RFL_SSB_SC_W-1:0] fft_ssb_sc;
  input wire [RFL_CPLX_W-1:0] fft_ssb_data;
  input wire [RFL_EXP_W-1:0] fft_ssb_exp;
  input wire fft_ssb_half;
  input wire fft_ssb_last;
  input wire [1:0] job_sym;
  input wire job_conn;
  input wire [2:0] job_cell;
  input wire [1:0] job_v;
  input wire [6:0] job_pss_shift;
  input wire look_x0_bit;
  input wire look_x1_bit;
  output wire look_front;
  output wire [6:0] look_front_n;
  input wire job_eref_set;
  input wire [RFL_EXP_W-1:0] job_eref;
  output wire front_eref_take;
  output wire [RFL_EXP_W-1:0] front_eref;
  output wire [RFL_EXP_W-1:0] front_pss_exp;
  output wire front_busy;
  output reg w_valid;
  output reg w_ant;
  output reg w_first;
  output reg w_last;
  output reg [1:0] w_sym;
  output reg [RFL_SSB_CPLX_W-1:0] w_y;
  output reg w_band;
  output reg [6:0] w_n;
  output reg w_pss_neg;
  output reg w_sss_neg;
  output reg w_dm;
  output reg w_data;
  output reg [RB_W-1:0] w_rb;
  output reg [M_W-1:0] w_m;
  output reg [DI_W-1:0] w_di;

  // Reference exponent. A candidate or a neighbour sets it at the first word
  // of its SSS symbol, because another cell's symbol over the PSS raises the
  // PSS symbol's exponent and would coarsen the SSS that the statistics come
  // from. A candidate takes the smaller of its SSS and PSS exponents, and the
  // slope passes scale its SSS terms to the PSS scale. The serving cell keeps
  // its first word's exponent, or the one from its RSRP, because its PSS
  // feeds the tracking slope before any later symbol arrives. A halved word
  // counts with its exponent before the halving, so the halving costs no
  // resolution.
  wire [RFL_EXP_W-1:0] in_exp_unhalved = fft_ssb_exp - {{(RFL_EXP_W - 1) {1'b0}}, fft_ssb_half};
  wire in_sym_first = (fft_ssb_sc == {RFL_SSB_SC_W{1'b0}}) && !fft_ssb_ant;
  wire in_pss_first = in_sym_first && (job_sym == 2'd0);
  wire in_serving = job_conn && (job_cell == 3'd0);
  wire in_takes = in_sym_first && (in_serving || (job_sym == 2'd2));
  reg [RFL_EXP_W-1:0] pss_exp;
  wire [RFL_EXP_W-1:0] in_take_exp = (!job_conn && (pss_exp < in_exp_unhalved)) ? pss_exp :
      in_exp_unhalved;
  wire [RFL_EXP_W-1:0] in_eref = job_eref_set ? job_eref : in_pss_first ? in_exp_unhalved :
      in_takes ? in_take_exp : pss_exp;
  assign front_eref_take = fft_ssb_valid && !job_eref_set && in_takes;
  assign front_eref = in_take_exp;
  assign front_pss_exp = pss_exp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_exp <= {RFL_EXP_W{1'b0}};
    end else if (srst) begin
      pss_exp <= {RFL_EXP_W{1'b0}};
    end else if (fft_ssb_valid && in_pss_first) begin
      pss_exp <= in_exp_unhalved;
    end
  end

  // Total right shift of the word scaled by 2^12, 12 + eref + 3 - exp
  wire signed [SHIFT_W+1:0] in_shift = $signed(
      {3'b0, in_eref}
  ) + $signed(
      7'd15
  ) - $signed(
      {3'b0, fft_ssb_exp}
  );
  wire [SHIFT_W-1:0] in_shift_clip = (in_shift > $signed(
      SHIFT_MAX[SHIFT_W+1:0]
  )) ? SHIFT_MAX[SHIFT_W-1:0] : in_shift[SHIFT_W-1:0];

  // Position counters of the antenna's subcarriers
  wire in_first = (fft_ssb_sc == {RFL_SSB_SC_W{1'b0}});
  reg [KIN_W-1:0] a_kin;
  reg [RB_W-1:0] a_rb;
  reg [M_W-1:0] a_mcount;
  reg [DI_W-1:0] a_dcount;
  wire [KIN_W-1:0] in_kin = in_first ? {KIN_W{1'b0}} :
      (a_kin == KIN_LAST) ? {KIN_W{1'b0}} : a_kin + 1'b1;
  wire [RB_W-1:0] in_rb = in_first ? {RB_W{1'b0}} : a_rb + (a_kin == KIN_LAST);
  wire in_region = (job_sym == 2'd1) || (job_sym == 2'd3) ||
      ((job_sym == 2'd2) && ((fft_ssb_sc < EDGE_LO) || (fft_ssb_sc >= EDGE_HI)));
  wire in_dm = in_region && (in_kin[1:0] == job_v);
  wire in_data = in_region && !in_dm;
  wire [M_W-1:0] in_m = in_first ? {M_W{1'b0}} : a_mcount;
  wire [DI_W-1:0] in_di = in_first ? {DI_W{1'b0}} : a_dcount;

  // Stage A: word, shift and position
  reg a_valid;
  reg a_ant;
  reg [RFL_SSB_SC_W-1:0] a_sc;
  reg a_first;
  reg a_last;
  reg [1:0] a_sym;
  reg [RFL_CPLX_W-1:0] a_data;
  reg [SHIFT_W-1:0] a_shift;
  reg a_dm;
  reg a_data_re;
  reg [M_W-1:0] a_m;
  reg [DI_W-1:0] a_di;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      a_kin <= {KIN_W{1'b0}};
      a_rb <= {RB_W{1'b0}};
      a_mcount <= {M_W{1'b0}};
      a_dcount <= {DI_W{1'b0}};
    end else if (srst) begin
      a_valid <= 1'b0;
      a_kin <= {KIN_W{1'b0}};
      a_rb <= {RB_W{1'b0}};
      a_mcount <= {M_W{1'b0}};
      a_dcount <= {DI_W{1'b0}};
    end else begin
      a_valid <= fft_ssb_valid;
      if (fft_ssb_valid) begin
        a_kin <= in_kin;
        a_rb <= in_rb;
        a_mcount <= in_m + in_dm;
        a_dcount <= in_di + in_data;
      end
    end
  end

  always @(posedge clk) begin
    if (fft_ssb_valid) begin
      a_ant <= fft_ssb_ant;
      a_sc <= fft_ssb_sc;
      a_first <= in_first;
      a_last <= fft_ssb_last;
      a_sym <= job_sym;
      a_data <= fft_ssb_data;
      a_shift <= in_shift_clip;
      a_dm <= in_dm;
      a_data_re <= in_data;
      a_m <= in_m;
      a_di <= in_di;
    end
  end

  // Stage B: rounding constant added
  wire signed [WIDE_W-1:0] a_re_wide = {
    {(WIDE_W - FRAC_W - RFL_IQ_W) {a_data[RFL_IQ_W-1]}}, a_data[RFL_IQ_W-1:0], {FRAC_W{1'b0}}
  };
  wire signed [WIDE_W-1:0] a_im_wide = {
    {(WIDE_W - FRAC_W - RFL_IQ_W) {a_data[RFL_CPLX_W-1]}},
    a_data[RFL_CPLX_W-1:RFL_IQ_W],
    {FRAC_W{1'b0}}
  };
  wire [WIDE_W-1:0] a_half = (a_shift == {SHIFT_W{1'b0}}) ? {WIDE_W{1'b0}} :
      ({{(WIDE_W - 1) {1'b0}}, 1'b1} << (a_shift - 1'b1));

  reg b_valid;
  reg b_ant;
  reg [RFL_SSB_SC_W-1:0] b_sc;
  reg b_first;
  reg b_last;
  reg [1:0] b_sym;
  reg signed [WIDE_W-1:0] b_re;
  reg signed [WIDE_W-1:0] b_im;
  reg [SHIFT_W-1:0] b_shift;
  reg b_dm;
  reg b_data_re;
  reg [M_W-1:0] b_m;
  reg [DI_W-1:0] b_di;
  reg [RB_W-1:0] b_rb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else if (srst) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= a_valid;
    end
  end

  always @(posedge clk) begin
    if (a_valid) begin
      b_ant <= a_ant;
      b_sc <= a_sc;
      b_first <= a_first;
      b_last <= a_last;
      b_sym <= a_sym;
      b_re <= a_re_wide + $signed(a_half);
      b_im <= a_im_wide + $signed(a_half);
      b_shift <= a_shift;
      b_dm <= a_dm;
      b_data_re <= a_data_re;
      b_m <= a_m;
      b_di <= a_di;
      b_rb <= a_rb;
    end
  end

  // Stage C: shift, saturate and classify
  function [RFL_SSB_IQ_W-1:0] sat_iq;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > $signed({{(WIDE_W - RFL_SSB_IQ_W) {1'b0}}, IQ_MAX})) begin
        sat_iq = IQ_MAX;
      end else if (value < $signed({{(WIDE_W - RFL_SSB_IQ_W) {1'b1}}, IQ_MIN})) begin
        sat_iq = IQ_MIN;
      end else begin
        sat_iq = value[RFL_SSB_IQ_W-1:0];
      end
    end
  endfunction

  // Round half to even: the half is already added, so a tie leaves no
  // dropped bit set
  wire [WIDE_W-1:0] b_dropped = ~({WIDE_W{1'b1}} << b_shift);
  wire b_re_tie = ((b_re & b_dropped) == {WIDE_W{1'b0}}) && (b_shift != {SHIFT_W{1'b0}});
  wire b_im_tie = ((b_im & b_dropped) == {WIDE_W{1'b0}}) && (b_shift != {SHIFT_W{1'b0}});
  wire signed [WIDE_W-1:0] b_re_half_up = b_re >>> b_shift;
  wire signed [WIDE_W-1:0] b_im_half_up = b_im >>> b_shift;
  wire signed [WIDE_W-1:0] b_re_sh = {b_re_half_up[WIDE_W-1:1], b_re_half_up[0] & !b_re_tie};
  wire signed [WIDE_W-1:0] b_im_sh = {b_im_half_up[WIDE_W-1:1], b_im_half_up[0] & !b_im_tie};
  wire b_band = (b_sc >= BAND_LO) && (b_sc <= BAND_HI);
  wire [6:0] b_n_full = b_sc[6:0] - BAND_LO[6:0];
  wire b_pss_bit;

  rfl_ssb_mseq #(
      .KIND(0)
  ) u_pss_seq (
      .mseq_n    (b_n_full),
      .mseq_shift(job_pss_shift),
      .mseq_bit  (b_pss_bit)
  );

  // x0 and x1 of the SSS come from the shared lookup
  assign look_front   = b_valid;
  assign look_front_n = b_n_full;
  wire b_x0_bit = look_x0_bit;
  wire b_x1_bit = look_x1_bit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
    end else if (srst) begin
      w_valid <= 1'b0;
    end else begin
      w_valid <= b_valid;
    end
  end

  always @(posedge clk) begin
    if (b_valid) begin
      w_ant <= b_ant;
      w_first <= b_first;
      w_last <= b_last;
      w_sym <= b_sym;
      w_y <= {sat_iq(b_im_sh), sat_iq(b_re_sh)};
      w_band <= b_band;
      w_n <= b_n_full;
      w_pss_neg <= b_pss_bit;
      w_sss_neg <= b_x0_bit ^ b_x1_bit;
      w_dm <= b_dm;
      w_data <= b_data_re;
      w_rb <= b_rb;
      w_m <= b_m;
      w_di <= b_di;
    end
  end

  assign front_busy = a_valid || b_valid || w_valid;

endmodule
