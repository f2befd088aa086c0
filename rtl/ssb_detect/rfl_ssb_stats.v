// SSB signal correlation, noise and phase slope

module rfl_ssb_stats #(
    parameter integer NCELL  = 5,
    parameter integer CELL_W = 3
) (
    clk,
    rst_n,
    srst,
    s_valid,
    s_cell,
    s_first,
    s_h,
    s_pow,
    s_noise,
    s_slope,
    s_down,
    s_lag,
    s_dc_q,
    stats_clear,
    stats_clear_all,
    stats_clear_cell,
    stats_clear_slope,
    stats_slope_shift,
    stats_busy,
    stats_cor_re,
    stats_cor_im,
    stats_noise,
    stats_slope_re,
    stats_slope_im
);

  `include "rfl_defs.vh"

  localparam integer IQ_W = RFL_SSB_IQ_W;
  localparam integer PROD_W = 2 * IQ_W;
  localparam integer NOISE_W = 29;
  localparam integer LAGS = 8;
  localparam integer BOX_W = IQ_W + 3;
  localparam integer COR_PROD_W = IQ_W + BOX_W;
  localparam integer COR_W = 32;
  localparam integer SLOPE_W = 30;
  localparam integer LINE_DEPTH = 32;
  localparam integer LINE_AW = 5;
  localparam integer N_W = 7;
  localparam integer DIFF_W = IQ_W + 2;
  localparam integer DC_W = 18;
  localparam integer SHIFT_W = 5;
  localparam signed [DIFF_W-1:0] DIFF_MAX = 12'sd511;
  localparam signed [DIFF_W-1:0] DIFF_MIN = -12'sd512;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire s_valid;
  input wire [CELL_W-1:0] s_cell;
  input wire s_first;
  input wire [RFL_SSB_CPLX_W-1:0] s_h;
  input wire s_pow;
  input wire s_noise;
  input wire s_slope;
  input wire s_down;
  input wire [5:0] s_lag;
  input wire signed [DC_W-1:0] s_dc_q;
  input wire stats_clear;
  input wire stats_clear_all;
  input wire [CELL_W-1:0] stats_clear_cell;
  input wire stats_clear_slope;
  input wire [SHIFT_W-1:0] stats_slope_shift;
  output wire stats_busy;
  output wire [NCELL*COR_W-1:0] stats_cor_re;
  output wire [NCELL*COR_W-1:0] stats_cor_im;
  output wire [NCELL*NOISE_W-1:0] stats_noise;
  output reg signed [SLOPE_W-1:0] stats_slope_re;
  output reg signed [SLOPE_W-1:0] stats_slope_im;

  // Stage 1: neighbours, second difference and delay-line read
  reg [N_W-1:0] in_n;
  reg [RFL_SSB_CPLX_W-1:0] h_prev1;
  reg [RFL_SSB_CPLX_W-1:0] h_prev2;
  wire [N_W-1:0] cur_n = s_first ? {N_W{1'b0}} : in_n;
  wire [N_W-1:0] cur_lag = {1'b0, s_lag};
  wire [LINE_AW-1:0] cur_back = cur_n[LINE_AW-1:0] - cur_lag[LINE_AW-1:0];

  function [IQ_W-1:0] second_diff;
    input [IQ_W-1:0] older;
    input [IQ_W-1:0] middle;
    input [IQ_W-1:0] newer;
    reg signed [DIFF_W-1:0] value;
    begin
      value = $signed({{2{older[IQ_W-1]}}, older}) - $signed({{1{middle[IQ_W-1]}}, middle, 1'b0}) +
          $signed({{2{newer[IQ_W-1]}}, newer});
      if (value > DIFF_MAX) begin
        second_diff = DIFF_MAX[IQ_W-1:0];
      end else if (value < DIFF_MIN) begin
        second_diff = DIFF_MIN[IQ_W-1:0];
      end else begin
        second_diff = value[IQ_W-1:0];
      end
    end
  endfunction

  // Leave out the second differences centred within one subcarrier of the
  // stream's DC. The ingress DC-offset removal notches the RE there and,
  // less, its neighbours, which would read as noise. s_dc_q is the DC's band
  // index in quarter subcarriers.
  wire signed [DC_W-1:0] centre_q = $signed({{(DC_W - N_W - 2) {1'b0}}, cur_n, 2'b00}) - 18'sd4;
  wire signed [DC_W-1:0] dc_dist = centre_q - s_dc_q;
  wire near_dc = (dc_dist >= -18'sd4) && (dc_dist <= 18'sd4);

  reg p1_valid;
  reg [CELL_W-1:0] p1_cell;
  reg p1_pow;
  reg p1_noise;
  reg p1_slope;
  reg p1_down;
  reg [RFL_SSB_CPLX_W-1:0] p1_h;
  reg [RFL_SSB_CPLX_W-1:0] p1_diff;

  wire line_wen = s_valid;
  wire line_ren = s_valid;
  wire [RFL_SSB_CPLX_W-1:0] line_rdata;

  rfl_ram_1r1w #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(RFL_SSB_CPLX_W),
      .AW   (LINE_AW)
  ) u_line (
      .clk      (clk),
      .ram_wen  (line_wen),
      .ram_waddr(cur_n[LINE_AW-1:0]),
      .ram_wdata(s_h),
      .ram_ren  (line_ren),
      .ram_raddr(cur_back),
      .ram_rdata(line_rdata)
  );

  // Sum of the previous eight words of the antenna, for the lag
  // correlation of the signal power
  reg [RFL_SSB_CPLX_W-1:0] lag_line[0:LAGS-1];
  reg signed [BOX_W-1:0] box_re;
  reg signed [BOX_W-1:0] box_im;
  wire signed [BOX_W-1:0] box_use_re = s_first ? {BOX_W{1'b0}} : box_re;
  wire signed [BOX_W-1:0] box_use_im = s_first ? {BOX_W{1'b0}} : box_im;
  wire box_drop = (cur_n >= LAGS[N_W-1:0]);
  wire [RFL_SSB_CPLX_W-1:0] box_old = box_drop ? lag_line[LAGS-1] : {RFL_SSB_CPLX_W{1'b0}};
  wire signed [BOX_W-1:0] s_hi_ext = {{(BOX_W - IQ_W) {s_h[IQ_W-1]}}, s_h[IQ_W-1:0]};
  wire signed [BOX_W-1:0] s_hq_ext = {
    {(BOX_W - IQ_W) {s_h[RFL_SSB_CPLX_W-1]}}, s_h[RFL_SSB_CPLX_W-1:IQ_W]
  };
  wire signed [BOX_W-1:0] old_i_ext = {{(BOX_W - IQ_W) {box_old[IQ_W-1]}}, box_old[IQ_W-1:0]};
  wire signed [BOX_W-1:0] old_q_ext = {
    {(BOX_W - IQ_W) {box_old[RFL_SSB_CPLX_W-1]}}, box_old[RFL_SSB_CPLX_W-1:IQ_W]
  };
  reg signed [BOX_W-1:0] p1_box_re;
  reg signed [BOX_W-1:0] p1_box_im;
  integer l;

  always @(posedge clk) begin
    if (s_valid) begin
      lag_line[0] <= s_h;
      for (l = 1; l < LAGS; l = l + 1) begin
        lag_line[l] <= lag_line[l-1];
      end
      box_re <= box_use_re + s_hi_ext - old_i_ext;
      box_im <= box_use_im + s_hq_ext - old_q_ext;
      p1_box_re <= box_use_re;
      p1_box_im <= box_use_im;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      in_n <= {N_W{1'b0}};
    end else if (srst) begin
      p1_valid <= 1'b0;
      in_n <= {N_W{1'b0}};
    end else begin
      p1_valid <= s_valid;
      if (s_valid) begin
        in_n <= cur_n + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      h_prev1 <= s_h;
      h_prev2 <= h_prev1;
      p1_cell <= s_cell;
      p1_pow <= s_pow;
      p1_noise <= s_noise && (cur_n >= 7'd2) && !near_dc;
      p1_slope <= s_slope && (cur_n >= cur_lag);
      p1_down <= s_down;
      p1_h <= s_h;
      p1_diff <= {
        second_diff(
            h_prev2[RFL_SSB_CPLX_W-1:IQ_W],
            h_prev1[RFL_SSB_CPLX_W-1:IQ_W],
            s_h[RFL_SSB_CPLX_W-1:IQ_W]
        ),
        second_diff(h_prev2[IQ_W-1:0], h_prev1[IQ_W-1:0], s_h[IQ_W-1:0])
      };
    end
  end

  // Stage 2: products, registered
  wire signed [IQ_W-1:0] p1_hi = p1_h[IQ_W-1:0];
  wire signed [IQ_W-1:0] p1_hq = p1_h[RFL_SSB_CPLX_W-1:IQ_W];
  wire signed [IQ_W-1:0] p1_di = p1_diff[IQ_W-1:0];
  wire signed [IQ_W-1:0] p1_dq = p1_diff[RFL_SSB_CPLX_W-1:IQ_W];
  wire signed [IQ_W-1:0] p1_li = line_rdata[IQ_W-1:0];
  wire signed [IQ_W-1:0] p1_lq = line_rdata[RFL_SSB_CPLX_W-1:IQ_W];

  reg p2_valid;
  reg [CELL_W-1:0] p2_cell;
  reg p2_pow;
  reg p2_noise;
  reg p2_slope;
  reg p2_down;
  reg signed [COR_PROD_W-1:0] p2_cor_a;
  reg signed [COR_PROD_W-1:0] p2_cor_b;
  reg signed [COR_PROD_W-1:0] p2_cor_c;
  reg signed [COR_PROD_W-1:0] p2_cor_d;
  reg signed [PROD_W-1:0] p2_diff_i;
  reg signed [PROD_W-1:0] p2_diff_q;
  reg signed [PROD_W-1:0] p2_ll;
  reg signed [PROD_W-1:0] p2_qq;
  reg signed [PROD_W-1:0] p2_ql;
  reg signed [PROD_W-1:0] p2_lq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
    end else if (srst) begin
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= p1_valid;
    end
  end

  // The slope term is h(n-D) conj(h(n)), whose angle grows with a later
  // arrival
  always @(posedge clk) begin
    if (p1_valid) begin
      p2_cell <= p1_cell;
      p2_pow <= p1_pow;
      p2_noise <= p1_noise;
      p2_slope <= p1_slope;
      p2_down <= p1_down;
      p2_cor_a <= p1_hi * p1_box_re;
      p2_cor_b <= p1_hq * p1_box_im;
      p2_cor_c <= p1_hq * p1_box_re;
      p2_cor_d <= p1_hi * p1_box_im;
      p2_diff_i <= p1_di * p1_di;
      p2_diff_q <= p1_dq * p1_dq;
      p2_ll <= p1_li * p1_hi;
      p2_qq <= p1_lq * p1_hq;
      p2_ql <= p1_lq * p1_hi;
      p2_lq <= p1_li * p1_hq;
    end
  end

  // Stage 3: sums, registered
  reg p3_valid;
  reg [CELL_W-1:0] p3_cell;
  reg p3_pow;
  reg p3_noise;
  reg p3_slope;
  reg p3_down;
  reg signed [COR_PROD_W:0] p3_cor_re;
  reg signed [COR_PROD_W:0] p3_cor_im;
  reg [PROD_W:0] p3_diff_sum;
  reg signed [PROD_W:0] p3_re;
  reg signed [PROD_W:0] p3_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid <= 1'b0;
    end else if (srst) begin
      p3_valid <= 1'b0;
    end else begin
      p3_valid <= p2_valid;
    end
  end

  always @(posedge clk) begin
    if (p2_valid) begin
      p3_cell <= p2_cell;
      p3_pow <= p2_pow;
      p3_noise <= p2_noise;
      p3_slope <= p2_slope;
      p3_down <= p2_down;
      p3_cor_re <= p2_cor_a + p2_cor_b;
      p3_cor_im <= p2_cor_c - p2_cor_d;
      p3_diff_sum <= $unsigned(p2_diff_i) + $unsigned(p2_diff_q);
      p3_re <= p2_ll + p2_qq;
      p3_im <= p2_ql - p2_lq;
    end
  end

  // Scale a slope term down by 2^-shift, rounded half to even
  function [SLOPE_W-1:0] slope_down;
    input signed [PROD_W:0] value;
    input [SHIFT_W-1:0] shift;
    reg signed [SLOPE_W-1:0] wide;
    reg signed [SLOPE_W-1:0] shifted;
    reg [SLOPE_W-1:0] below;
    reg guard;
    reg sticky;
    begin
      wide = {{(SLOPE_W - PROD_W - 1) {value[PROD_W]}}, value};
      shifted = wide >>> shift;
      below = ~({SLOPE_W{1'b1}} << shift);
      guard = |(wide & (below & ~(below >> 1)));
      sticky = |(wide & (below >> 1));
      slope_down = shifted + {{(SLOPE_W - 1) {1'b0}}, guard & (sticky | shifted[0])};
    end
  endfunction

  wire [SLOPE_W-1:0] p3_slope_re = p3_down ? slope_down(p3_re, stats_slope_shift) :
      {{(SLOPE_W - PROD_W - 1) {p3_re[PROD_W]}}, p3_re};
  wire [SLOPE_W-1:0] p3_slope_im = p3_down ? slope_down(p3_im, stats_slope_shift) :
      {{(SLOPE_W - PROD_W - 1) {p3_im[PROD_W]}}, p3_im};

  // Stage 4: per-cell sums, the lag correlation H(n) conj(sum of H(n-1) to
  // H(n-8)) for the signal power
  reg signed [COR_W-1:0] acc_cor_re[0:NCELL-1];
  reg signed [COR_W-1:0] acc_cor_im[0:NCELL-1];
  reg [NOISE_W-1:0] acc_noise[0:NCELL-1];
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NCELL; c = c + 1) begin
        acc_cor_re[c] <= {COR_W{1'b0}};
        acc_cor_im[c] <= {COR_W{1'b0}};
        acc_noise[c]  <= {NOISE_W{1'b0}};
      end
      stats_slope_re <= {SLOPE_W{1'b0}};
      stats_slope_im <= {SLOPE_W{1'b0}};
    end else if (srst) begin
      for (c = 0; c < NCELL; c = c + 1) begin
        acc_cor_re[c] <= {COR_W{1'b0}};
        acc_cor_im[c] <= {COR_W{1'b0}};
        acc_noise[c]  <= {NOISE_W{1'b0}};
      end
      stats_slope_re <= {SLOPE_W{1'b0}};
      stats_slope_im <= {SLOPE_W{1'b0}};
    end else begin
      for (c = 0; c < NCELL; c = c + 1) begin
        if (stats_clear && (stats_clear_all || (stats_clear_cell == c[CELL_W-1:0]))) begin
          acc_cor_re[c] <= {COR_W{1'b0}};
          acc_cor_im[c] <= {COR_W{1'b0}};
          acc_noise[c]  <= {NOISE_W{1'b0}};
        end else if (p3_valid && (p3_cell == c[CELL_W-1:0])) begin
          if (p3_pow) begin
            acc_cor_re[c] <= acc_cor_re[c] + {{(COR_W - COR_PROD_W - 1) {p3_cor_re[COR_PROD_W]}}, p3_cor_re};
            acc_cor_im[c] <= acc_cor_im[c] + {{(COR_W - COR_PROD_W - 1) {p3_cor_im[COR_PROD_W]}}, p3_cor_im};
          end
          if (p3_noise) begin
            acc_noise[c] <= acc_noise[c] + {{(NOISE_W - PROD_W - 1) {1'b0}}, p3_diff_sum};
          end
        end
      end
      if (stats_clear_slope) begin
        stats_slope_re <= {SLOPE_W{1'b0}};
        stats_slope_im <= {SLOPE_W{1'b0}};
      end else if (p3_valid && p3_slope) begin
        stats_slope_re <= stats_slope_re + p3_slope_re;
        stats_slope_im <= stats_slope_im + p3_slope_im;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NCELL; g = g + 1) begin : g_out
      assign stats_cor_re[g*COR_W+:COR_W] = acc_cor_re[g];
      assign stats_cor_im[g*COR_W+:COR_W] = acc_cor_im[g];
      assign stats_noise[g*NOISE_W+:NOISE_W] = acc_noise[g];
    end
  endgenerate

  assign stats_busy = p1_valid || p2_valid || p3_valid;

endmodule
