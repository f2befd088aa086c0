// Serving-cell PBCH DMRS, PBCH store and PBCH output items

module rfl_ssb_pbch (
    clk,
    rst_n,
    srst,
    pb_occ_start,
    pb_bound,
    pb_ctx,
    pb_tag,
    pb_eref,
    pb_active,
    pb_skip,
    pb_occ_end,
    w_valid,
    w_ant,
    w_sym,
    w_y,
    w_dm,
    w_data,
    w_rb,
    w_m,
    w_di,
    w_last,
    w_first,
    dm_look_q,
    dm_look_bits,
    pb_v,
    pb_release,
    pb_store_busy,
    pb_a_wen,
    pb_a_waddr,
    pb_b_wen,
    pb_b_waddr,
    pb_wdata_a,
    pb_wdata_b,
    pb_ab_ren,
    pb_ab_raddr,
    ram_a_rdata,
    ram_b_rdata,
    pb_c_wen,
    pb_c_waddr,
    pb_c_wdata,
    pb_c_ren,
    pb_c_raddr,
    ram_c_rdata,
    pb_trk_re,
    pb_trk_im,
    pb_busy,
    ssb_pbch_drop,
    pb_none,
    pb_none_ctx,
    ssb_cs_valid,
    cs_ssb_ready,
    ssb_cs_kind,
    ssb_cs_tag,
    ssb_cs_ctx,
    ssb_cs_exp,
    ssb_cs_sym,
    ssb_cs_sc,
    ssb_cs_y0,
    ssb_cs_y1,
    ssb_cs_h0,
    ssb_cs_h1,
    ssb_cs_nvar,
    ssb_cs_last,
    ssb_cs_abort,
    ssb_cs_final
);

  `include "rfl_defs.vh"

  localparam integer IQ_W = RFL_SSB_IQ_W;
  localparam integer U_W = IQ_W + 1;
  localparam integer S_W = U_W + 2;
  localparam integer D_W = S_W + 2;
  localparam integer PROD_W = 2 * IQ_W;
  localparam integer TRK_W = 32;
  localparam integer NV_W = 26;
  localparam integer Q_W = 8;
  localparam [7:0] H_BASE = 8'd192;
  localparam signed [D_W-1:0] D_MAX = 15'sd511;
  localparam signed [D_W-1:0] D_MIN = -15'sd512;
  // 1 / (3 sqrt 2) in 2^-12 units: the RB mean of three LS estimates
  localparam [9:0] H_SCALE = 10'd965;
  // 1 / (72 NRB) in 2^-22 units for 20 and 8 RBs: the noise variance of the
  // packet in units of the store word squared, 2^(2E + 4)
  localparam [12:0] NV_SCALE_20 = 13'd2913;
  localparam [12:0] NV_SCALE_8 = 13'd7282;
  localparam integer NV_FRAC = 22;

  // Output items: {abort, last, final, nvar, h1, h0, y1, y0, sc, sym, exp,
  // ctx, tag, kind}
  localparam integer IT_W = RFL_TUSER_KIND_W + RFL_TAG_W + RFL_CTX_W + RFL_TUSER_EXP_W + RFL_SYM_W +
      RFL_SC_W + 4 * RFL_CPLX_W + RFL_CS_NVAR_W + 3;
  localparam integer IT_FINAL_BIT = IT_W - 3;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire pb_occ_start;
  input wire pb_bound;
  input wire [RFL_CTX_W-1:0] pb_ctx;
  input wire [RFL_TAG_W-1:0] pb_tag;
  input wire [RFL_EXP_W-1:0] pb_eref;
  input wire pb_active;
  input wire pb_skip;
  input wire pb_occ_end;
  input wire w_valid;
  input wire w_ant;
  input wire [1:0] w_sym;
  input wire [RFL_SSB_CPLX_W-1:0] w_y;
  input wire w_dm;
  input wire w_data;
  input wire [4:0] w_rb;
  input wire [5:0] w_m;
  input wire [7:0] w_di;
  input wire w_last;
  input wire w_first;
  output wire [Q_W-1:0] dm_look_q;
  input wire [1:0] dm_look_bits;
  input wire [1:0] pb_v;
  input wire pb_release;
  output wire pb_store_busy;
  output reg pb_a_wen;
  output reg [7:0] pb_a_waddr;
  output reg pb_b_wen;
  output reg [7:0] pb_b_waddr;
  output reg [RFL_SSB_CPLX_W-1:0] pb_wdata_a;
  output reg [RFL_SSB_CPLX_W-1:0] pb_wdata_b;
  output wire pb_ab_ren;
  output wire [7:0] pb_ab_raddr;
  input wire [RFL_SSB_CPLX_W-1:0] ram_a_rdata;
  input wire [RFL_SSB_CPLX_W-1:0] ram_b_rdata;
  output reg pb_c_wen;
  output reg [7:0] pb_c_waddr;
  output reg [RFL_SSB_CPLX_W-1:0] pb_c_wdata;
  output wire pb_c_ren;
  output wire [7:0] pb_c_raddr;
  input wire [RFL_SSB_CPLX_W-1:0] ram_c_rdata;
  output reg signed [TRK_W-1:0] pb_trk_re;
  output reg signed [TRK_W-1:0] pb_trk_im;
  output wire pb_busy;
  output reg ssb_pbch_drop;
  output reg pb_none;
  output reg [RFL_CTX_W-1:0] pb_none_ctx;
  output wire ssb_cs_valid;
  input wire cs_ssb_ready;
  output wire [RFL_TUSER_KIND_W-1:0] ssb_cs_kind;
  output wire [RFL_TAG_W-1:0] ssb_cs_tag;
  output wire [RFL_CTX_W-1:0] ssb_cs_ctx;
  output wire [RFL_TUSER_EXP_W-1:0] ssb_cs_exp;
  output wire [RFL_SYM_W-1:0] ssb_cs_sym;
  output wire [RFL_SC_W-1:0] ssb_cs_sc;
  output wire [RFL_CPLX_W-1:0] ssb_cs_y0;
  output wire [RFL_CPLX_W-1:0] ssb_cs_y1;
  output wire [RFL_CPLX_W-1:0] ssb_cs_h0;
  output wire [RFL_CPLX_W-1:0] ssb_cs_h1;
  output wire [RFL_CS_NVAR_W-1:0] ssb_cs_nvar;
  output wire ssb_cs_last;
  output wire ssb_cs_abort;
  output wire ssb_cs_final;

  // Occasion state: the PBCH of a bound occasion is live until it is
  // dropped; a final item ends the job's PBCH output
  reg live;
  reg dropped;
  reg final_sent;
  reg end_pend;
  reg [RFL_CTX_W-1:0] job_ctx;
  reg [RFL_TAG_W-1:0] job_tag;
  reg [RFL_TUSER_EXP_W-1:0] job_exp;
  reg [1:0] occ_v;

  // Stage 0: DMRS bits and, at symbol 3, the symbol 1 estimate are read
  wire in_pbch = pb_active && w_valid && (w_sym != 2'd0) && (w_dm || w_data);
  wire [Q_W-1:0] q_base = (w_sym == 2'd1) ? 8'd0 : (w_sym == 2'd2) ? 8'd60 : 8'd84;
  assign dm_look_q  = q_base + {2'b0, w_m};
  assign pb_c_ren   = in_pbch && w_dm && (w_sym == 2'd3);
  assign pb_c_raddr = {w_ant, 1'b0, w_m};

  reg p1_valid;
  reg p1_ant;
  reg [1:0] p1_sym;
  reg [RFL_SSB_CPLX_W-1:0] p1_y;
  reg p1_dm;
  reg p1_data;
  reg [4:0] p1_rb;
  reg [5:0] p1_m;
  reg [7:0] p1_di;
  reg p1_last;
  reg p1_first;
  reg p1_store;

  // The first PBCH word of a symbol overtakes a packet still being read
  reg p1_valid_sym;
  wire sym_first = in_pbch && !p1_valid_sym;
  wire ro_running;
  wire drop_now = live && sym_first && ro_running;

  always @(posedge clk) begin
    p1_ant <= w_ant;
    p1_sym <= w_sym;
    p1_y <= w_y;
    p1_dm <= w_dm;
    p1_data <= w_data;
    p1_rb <= w_rb;
    p1_m <= w_m;
    p1_di <= w_di;
    p1_last <= w_last;
    p1_first <= w_first;
  end

  // Saturation of an estimate to the 10-bit store
  function [IQ_W-1:0] sat_iq;
    input signed [S_W-1:0] value;
    begin
      if (value > $signed({{(S_W - IQ_W + 1) {1'b0}}, {(IQ_W - 1) {1'b1}}})) begin
        sat_iq = {1'b0, {(IQ_W - 1) {1'b1}}};
      end else if (value < $signed({{(S_W - IQ_W + 1) {1'b1}}, {(IQ_W - 1) {1'b0}}})) begin
        sat_iq = {1'b1, {(IQ_W - 1) {1'b0}}};
      end else begin
        sat_iq = value[IQ_W-1:0];
      end
    end
  endfunction

  // Stage 1: LS estimate, scaled by sqrt 2 (U), at every DMRS RE
  wire signed [IQ_W-1:0] y_i = p1_y[IQ_W-1:0];
  wire signed [IQ_W-1:0] y_q = p1_y[RFL_SSB_CPLX_W-1:IQ_W];
  wire signed [U_W-1:0] yi_w = {y_i[IQ_W-1], y_i};
  wire signed [U_W-1:0] yq_w = {y_q[IQ_W-1], y_q};
  wire signed [U_W-1:0] u_re = (dm_look_bits[0] ? -yi_w : yi_w) + (dm_look_bits[1] ? -yq_w : yq_w);
  wire signed [U_W-1:0] u_im = (dm_look_bits[0] ? -yq_w : yq_w) - (dm_look_bits[1] ? -yi_w : yi_w);
  // Quarter of U, rounded half to even
  wire signed [U_W:0] ls_re_round = {u_re[U_W-1], u_re} + 12'sd2;
  wire signed [U_W:0] ls_im_round = {u_im[U_W-1], u_im} + 12'sd2;
  wire ls_re_even = ls_re_round[2] & (ls_re_round[1:0] != 2'b00);
  wire ls_im_even = ls_im_round[2] & (ls_im_round[1:0] != 2'b00);
  wire [RFL_SSB_CPLX_W-1:0] ls = {
    sat_iq({{(S_W - U_W + 1) {ls_im_round[U_W]}}, ls_im_round[U_W:3], ls_im_even}),
    sat_iq({{(S_W - U_W + 1) {ls_re_round[U_W]}}, ls_re_round[U_W:3], ls_re_even})
  };

  // Tracking: LS of symbol 3 times the conjugate of symbol 1's
  wire signed [IQ_W-1:0] ls3_i = ls[IQ_W-1:0];
  wire signed [IQ_W-1:0] ls3_q = ls[RFL_SSB_CPLX_W-1:IQ_W];
  wire signed [IQ_W-1:0] ls1_i = ram_c_rdata[IQ_W-1:0];
  wire signed [IQ_W-1:0] ls1_q = ram_c_rdata[RFL_SSB_CPLX_W-1:IQ_W];
  reg trk_p_valid;
  reg signed [PROD_W-1:0] trk_ii;
  reg signed [PROD_W-1:0] trk_qq;
  reg signed [PROD_W-1:0] trk_qi;
  reg signed [PROD_W-1:0] trk_iq;
  reg trk_s_valid;
  reg signed [PROD_W:0] trk_s_re;
  reg signed [PROD_W:0] trk_s_im;

  always @(posedge clk) begin
    trk_ii   <= ls3_i * ls1_i;
    trk_qq   <= ls3_q * ls1_q;
    trk_qi   <= ls3_q * ls1_i;
    trk_iq   <= ls3_i * ls1_q;
    trk_s_re <= trk_ii + trk_qq;
    trk_s_im <= trk_qi - trk_iq;
  end

  // RB sums of U and the three U of the RB
  reg [1:0] rb_count;
  reg signed [S_W-1:0] rb_sum_re;
  reg signed [S_W-1:0] rb_sum_im;
  reg signed [U_W-1:0] rb_u_re[0:2];
  reg signed [U_W-1:0] rb_u_im[0:2];
  wire rb_done = p1_valid && p1_dm && (rb_count == 2'd2);

  // RB finish: h and the three squared deviations, one per cycle
  reg rbf_valid;
  reg [1:0] rbf_step;
  reg rbf_ant;
  reg [4:0] rbf_rb;
  // The finish reads the RB's sums in place: DMRS words are 4 subcarriers
  // apart, also across the antennas' boundary, so the next RB's first word
  // comes after the finish's three cycles
  wire signed [D_W-1:0] dev_re = 15'sd3 * {{(D_W - U_W) {rb_u_re[rbf_step][U_W-1]}}, rb_u_re[rbf_step]} -
      {{(D_W - S_W) {rb_sum_re[S_W-1]}}, rb_sum_re};
  wire signed [D_W-1:0] dev_im = 15'sd3 * {{(D_W - U_W) {rb_u_im[rbf_step][U_W-1]}}, rb_u_im[rbf_step]} -
      {{(D_W - S_W) {rb_sum_im[S_W-1]}}, rb_sum_im};

  function signed [IQ_W-1:0] sat_dev;
    input signed [D_W-1:0] value;
    begin
      if (value > D_MAX) sat_dev = D_MAX[IQ_W-1:0];
      else if (value < D_MIN) sat_dev = D_MIN[IQ_W-1:0];
      else sat_dev = value[IQ_W-1:0];
    end
  endfunction

  reg sq_valid;
  reg signed [IQ_W-1:0] sq_re;
  reg signed [IQ_W-1:0] sq_im;
  reg sq_p_valid;
  reg [PROD_W-1:0] sq_rr;
  reg [PROD_W-1:0] sq_ii;
  reg [NV_W-1:0] nv_sum;

  // h of the RB and its pending write
  wire signed [S_W+10:0] h_re_wide = rb_sum_re * $signed({1'b0, H_SCALE});
  wire signed [S_W+10:0] h_im_wide = rb_sum_im * $signed({1'b0, H_SCALE});
  reg h_pend;
  reg h_pend_ant;
  reg [4:0] h_pend_rb;
  reg [RFL_SSB_CPLX_W-1:0] h_pend_value;
  reg h_calc;
  reg h_calc_ant;
  reg [4:0] h_calc_rb;
  reg signed [S_W+10:0] h_calc_re;
  reg signed [S_W+10:0] h_calc_im;
  // The low 12 bits of the sums are the dropped fraction, and a tie rounds
  // to even
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [S_W+10:0] h_sum_re = h_calc_re + 24'sd2048;
  wire signed [S_W+10:0] h_sum_im = h_calc_im + 24'sd2048;
  /* verilator lint_on UNUSEDSIGNAL */
  wire h_re_even = h_sum_re[12] & (h_sum_re[11:0] != 12'd0);
  wire h_im_even = h_sum_im[12] & (h_sum_im[11:0] != 12'd0);
  wire signed [S_W-1:0] h_round_re = {h_sum_re[S_W+10], h_sum_re[S_W+10:13], h_re_even};
  wire signed [S_W-1:0] h_round_im = {h_sum_im[S_W+10], h_sum_im[S_W+10:13], h_im_even};

  // Symbol end and the packet's noise variance
  reg sym_end;
  reg [1:0] sym_end_sym;
  reg [2:0] sym_end_wait;
  reg pkt_ready;
  reg [RFL_CS_NVAR_W-1:0] nvar_floor_s1;
  reg nvar_up_s1;
  reg [RFL_CS_NVAR_W-1:0] pkt_nvar;
  // The low NV_FRAC bits of the product are the fraction
  wire [NV_W+12:0] nv_wide_8 = nv_sum * NV_SCALE_8;
  wire [NV_W+12:0] nv_wide_20 = nv_sum * NV_SCALE_20;
  wire [NV_W+12:0] nv_wide = (sym_end_sym == 2'd2) ? nv_wide_8 : nv_wide_20;
  wire nv_over = (nv_wide[NV_W+12:RFL_CS_NVAR_W+NV_FRAC] != 0);
  wire nv_half = nv_wide[NV_FRAC-1];
  wire nv_sticky = (nv_wide[NV_FRAC-2:0] != 0);
  wire nv_odd = nv_wide[NV_FRAC];

  // Packet steps after the symbol's last word, and the y writes
  wire nvar_split = sym_end && (sym_end_wait == 3'd6);
  wire pkt_nvar_load = sym_end && (sym_end_wait == 3'd7);
  wire pb_a_y_wen = p1_valid && p1_data && p1_store && !p1_ant;
  wire pb_b_y_wen = p1_valid && p1_data && p1_store && p1_ant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p1_store <= 1'b0;
      p1_valid_sym <= 1'b0;
      trk_p_valid <= 1'b0;
      trk_s_valid <= 1'b0;
      pb_trk_re <= {TRK_W{1'b0}};
      pb_trk_im <= {TRK_W{1'b0}};
      rb_count <= 2'd0;
      rbf_valid <= 1'b0;
      rbf_step <= 2'd0;
      sq_valid <= 1'b0;
      sq_p_valid <= 1'b0;
      nv_sum <= {NV_W{1'b0}};
      h_calc <= 1'b0;
      h_pend <= 1'b0;
      sym_end <= 1'b0;
      sym_end_sym <= 2'd0;
      sym_end_wait <= 3'd0;
      pkt_ready <= 1'b0;
    end else if (srst) begin
      p1_valid <= 1'b0;
      p1_store <= 1'b0;
      p1_valid_sym <= 1'b0;
      trk_p_valid <= 1'b0;
      trk_s_valid <= 1'b0;
      pb_trk_re <= {TRK_W{1'b0}};
      pb_trk_im <= {TRK_W{1'b0}};
      rb_count <= 2'd0;
      rbf_valid <= 1'b0;
      rbf_step <= 2'd0;
      sq_valid <= 1'b0;
      sq_p_valid <= 1'b0;
      nv_sum <= {NV_W{1'b0}};
      h_calc <= 1'b0;
      h_pend <= 1'b0;
      sym_end <= 1'b0;
      sym_end_sym <= 2'd0;
      sym_end_wait <= 3'd0;
      pkt_ready <= 1'b0;
    end else begin
      p1_valid <= in_pbch;
      if (sym_first) begin
        p1_store <= live && !ro_running;
      end else if (!live) begin
        p1_store <= 1'b0;
      end
      if (in_pbch) begin
        p1_valid_sym <= !w_last;
      end
      if (pb_occ_start) begin
        pb_trk_re <= {TRK_W{1'b0}};
        pb_trk_im <= {TRK_W{1'b0}};
      end

      // Tracking products of symbol 3
      trk_p_valid <= p1_valid && p1_dm && (p1_sym == 2'd3);
      trk_s_valid <= trk_p_valid;
      if (trk_s_valid) begin
        pb_trk_re <= pb_trk_re + {{(TRK_W - PROD_W - 1) {trk_s_re[PROD_W]}}, trk_s_re};
        pb_trk_im <= pb_trk_im + {{(TRK_W - PROD_W - 1) {trk_s_im[PROD_W]}}, trk_s_im};
      end

      // RB sums restart at every RB and antenna
      if (p1_valid && p1_dm) begin
        rb_count <= (rb_count == 2'd2) ? 2'd0 : rb_count + 1'b1;
      end else if (p1_valid && p1_first) begin
        rb_count <= 2'd0;
      end

      // RB finish over three cycles
      if (rb_done) begin
        rbf_valid <= 1'b1;
        rbf_step  <= 2'd0;
      end else if (rbf_valid) begin
        rbf_step <= rbf_step + 1'b1;
        if (rbf_step == 2'd2) begin
          rbf_valid <= 1'b0;
        end
      end
      sq_valid   <= rbf_valid;
      sq_p_valid <= sq_valid;
      if (sym_first) begin
        nv_sum <= {NV_W{1'b0}};
      end else if (sq_p_valid) begin
        nv_sum <= nv_sum + {{(NV_W - PROD_W - 1) {1'b0}}, {1'b0, sq_rr} + {1'b0, sq_ii}};
      end

      // h is written in the first cycle its RAM has no y write
      h_calc <= rbf_valid && (rbf_step == 2'd0);
      if (h_calc) begin
        h_pend <= 1'b1;
      end else if (h_pend && !(h_pend_ant ? pb_b_y_wen : pb_a_y_wen)) begin
        h_pend <= 1'b0;
      end

      // The packet is ready once the symbol's last RB is finished
      if (p1_valid && p1_last) begin
        sym_end <= 1'b1;
        sym_end_sym <= p1_sym;
        sym_end_wait <= 3'd0;
      end else if (sym_end) begin
        sym_end_wait <= sym_end_wait + 1'b1;
        if ((sym_end_wait == 3'd7) && !h_pend && !h_calc) begin
          sym_end <= 1'b0;
        end
      end
      pkt_ready <= sym_end && (sym_end_wait == 3'd7) && !h_pend && !h_calc && p1_store;
    end
  end

  always @(posedge clk) begin
    if (p1_valid && p1_dm) begin
      rb_u_re[rb_count] <= u_re;
      rb_u_im[rb_count] <= u_im;
      if (rb_count == 2'd0) begin
        rb_sum_re <= {{(S_W - U_W) {u_re[U_W-1]}}, u_re};
        rb_sum_im <= {{(S_W - U_W) {u_im[U_W-1]}}, u_im};
      end else begin
        rb_sum_re <= rb_sum_re + {{(S_W - U_W) {u_re[U_W-1]}}, u_re};
        rb_sum_im <= rb_sum_im + {{(S_W - U_W) {u_im[U_W-1]}}, u_im};
      end
    end
    if (rb_done) begin
      rbf_ant <= p1_ant;
      rbf_rb  <= p1_rb;
    end
    sq_re <= sat_dev(dev_re);
    sq_im <= sat_dev(dev_im);
    sq_rr <= sq_re * sq_re;
    sq_ii <= sq_im * sq_im;
    if (rbf_valid && (rbf_step == 2'd0)) begin
      h_calc_ant <= rbf_ant;
      h_calc_rb  <= rbf_rb;
    end
    if (h_calc) begin
      h_pend_ant <= h_calc_ant;
      h_pend_rb <= h_calc_rb;
      h_pend_value <= {sat_iq(h_round_im), sat_iq(h_round_re)};
    end
    if (rbf_valid && (rbf_step == 2'd0)) begin
      h_calc_re <= h_re_wide;
      h_calc_im <= h_im_wide;
    end
    // Split the noise variance one cycle ahead of its load, so that no adder
    // follows the multiply. The symbol's last squares are in nv_sum from
    // wait 5 on.
    if (nvar_split) begin
      nvar_floor_s1 <= nv_over ? {RFL_CS_NVAR_W{1'b1}} : nv_wide[RFL_CS_NVAR_W+NV_FRAC-1:NV_FRAC];
      nvar_up_s1 <= nv_half && (nv_sticky || nv_odd);
    end

    // Round half to even and saturate
    if (pkt_nvar_load) begin
      pkt_nvar <= (&nvar_floor_s1) ? nvar_floor_s1 :
          nvar_floor_s1 + {{(RFL_CS_NVAR_W - 1) {1'b0}}, nvar_up_s1};
    end
  end


  // RAM writes: y of data REs, h of finished RBs, symbol 1 LS for tracking

  always @(*) begin
    pb_a_wen   = pb_a_y_wen || (h_pend && !h_pend_ant && !pb_a_y_wen && p1_store);
    pb_b_wen   = pb_b_y_wen || (h_pend && h_pend_ant && !pb_b_y_wen && p1_store);
    pb_a_waddr = pb_a_y_wen ? p1_di : H_BASE + {3'b0, h_pend_rb};
    pb_b_waddr = pb_b_y_wen ? p1_di : H_BASE + {3'b0, h_pend_rb};
    pb_wdata_a = pb_a_y_wen ? p1_y : h_pend_value;
    pb_wdata_b = pb_b_y_wen ? p1_y : h_pend_value;
    pb_c_wen   = p1_valid && p1_dm && (p1_sym == 2'd1);
    pb_c_waddr = {p1_ant, 1'b0, p1_m};
    pb_c_wdata = ls;
  end

  // ---------------------------------------------------------------------
  // Readout: per RB one cycle for h, then its nine data REs
  localparam [1:0] RO_IDLE = 2'd0;
  localparam [1:0] RO_H = 2'd1;
  localparam [1:0] RO_RE = 2'd2;

  reg [1:0] ro_state;
  reg [1:0] ro_sym;
  reg [4:0] ro_rb;
  reg [3:0] ro_kin;
  reg [7:0] ro_di;
  reg [1:0] ro_inflight;
  reg ro_h_rd;
  reg ro_y_rd;
  reg [RFL_SSB_CPLX_W-1:0] ro_h0;
  reg [RFL_SSB_CPLX_W-1:0] ro_h1;
  reg [RFL_SC_W-1:0] ro_sc_rd;
  reg ro_last_rd;
  reg ro_pushed;
  reg abort_pend;

  wire fifo_ready;
  wire [1:0] fifo_level;
  wire fifo_valid;
  wire [IT_W-1:0] fifo_head;
  assign ro_running = (ro_state != RO_IDLE);

  wire [4:0] ro_rb_last = 5'd19;
  wire ro_kin_dm = (ro_kin[1:0] == occ_v);
  wire ro_kin_end = (ro_kin == 4'd11);
  wire ro_room = ({1'b0, fifo_level} + {1'b0, ro_inflight}) < 3'd2;
  wire ro_issue = (ro_state == RO_RE) && !ro_kin_dm && ro_room;
  wire [4:0] ro_rb_next = ((ro_sym == 2'd2) && (ro_rb == 5'd3)) ? 5'd16 : ro_rb + 1'b1;
  wire ro_rb_final = (ro_rb == ro_rb_last);
  wire ro_last_re = ro_rb_final && ((ro_kin == 4'd11) ? 1'b1 :
      ((ro_kin == 4'd10) && (occ_v == 2'd3)));
  assign pb_ab_ren   = (ro_state == RO_H) || ro_issue;
  assign pb_ab_raddr = (ro_state == RO_H) ? H_BASE + {3'b0, ro_rb} : ro_di;

  // Items: y and h at 12 bits are the stored 10-bit words shifted up by 2
  function [RFL_CPLX_W-1:0] widen;
    input [RFL_SSB_CPLX_W-1:0] value;
    begin
      widen = {value[RFL_SSB_CPLX_W-1:IQ_W], 2'b00, value[IQ_W-1:0], 2'b00};
    end
  endfunction

  wire push_re = ro_y_rd;
  wire push_abort = abort_pend && !ro_running && (ro_inflight == 2'd0) && fifo_ready;
  wire [IT_W-1:0] item_re = {
    1'b0,
    ro_last_rd,
    ro_sym == 2'd3,
    pkt_nvar,
    widen(ro_h1),
    widen(ro_h0),
    widen(ram_b_rdata),
    widen(ram_a_rdata),
    ro_sc_rd,
    {2'b00, ro_sym},
    job_exp,
    job_ctx,
    job_tag,
    RFL_CS_KIND_PBCH
  };
  wire [IT_W-1:0] item_abort = {
    1'b1,
    1'b0,
    1'b1,
    {RFL_CS_NVAR_W{1'b0}},
    {(4 * RFL_CPLX_W) {1'b0}},
    {RFL_SC_W{1'b0}},
    {RFL_SYM_W{1'b0}},
    {RFL_TUSER_EXP_W{1'b0}},
    job_ctx,
    job_tag,
    RFL_CS_KIND_PBCH
  };

  rfl_fifo #(
      .WIDTH(IT_W),
      .DEPTH(2),
      .AW   (1)
  ) u_items (
      .clk       (clk),
      .rst_n     (rst_n),
      .srst      (srst),
      .in_valid  (push_re || push_abort),
      .in_ready  (fifo_ready),
      .in_data   (push_re ? item_re : item_abort),
      .out_valid (fifo_valid),
      .out_ready (cs_ssb_ready),
      .out_data  (fifo_head),
      .fifo_level(fifo_level)
  );

  assign ssb_cs_valid = fifo_valid;
  assign {ssb_cs_abort, ssb_cs_last, ssb_cs_final, ssb_cs_nvar, ssb_cs_h1, ssb_cs_h0, ssb_cs_y1, ssb_cs_y0, ssb_cs_sc, ssb_cs_sym, ssb_cs_exp, ssb_cs_ctx, ssb_cs_tag, ssb_cs_kind} =
      fifo_head;

  wire drop_event = drop_now || (live && pb_skip) || (pb_release && ro_running);
  wire end_event = end_pend && !ro_running && (ro_inflight == 2'd0) && !abort_pend && !fifo_valid &&
      !pkt_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
      dropped <= 1'b0;
      final_sent <= 1'b0;
      end_pend <= 1'b0;
      job_ctx <= {RFL_CTX_W{1'b0}};
      job_tag <= {RFL_TAG_W{1'b0}};
      job_exp <= {RFL_TUSER_EXP_W{1'b0}};
      occ_v <= 2'd0;
      ro_state <= RO_IDLE;
      ro_sym <= 2'd0;
      ro_rb <= 5'd0;
      ro_kin <= 4'd0;
      ro_di <= 8'd0;
      ro_inflight <= 2'd0;
      ro_h_rd <= 1'b0;
      ro_y_rd <= 1'b0;
      ro_pushed <= 1'b0;
      abort_pend <= 1'b0;
      ssb_pbch_drop <= 1'b0;
      pb_none <= 1'b0;
      pb_none_ctx <= {RFL_CTX_W{1'b0}};
    end else if (srst) begin
      live <= 1'b0;
      dropped <= 1'b0;
      final_sent <= 1'b0;
      end_pend <= 1'b0;
      job_ctx <= {RFL_CTX_W{1'b0}};
      job_tag <= {RFL_TAG_W{1'b0}};
      job_exp <= {RFL_TUSER_EXP_W{1'b0}};
      occ_v <= 2'd0;
      ro_state <= RO_IDLE;
      ro_sym <= 2'd0;
      ro_rb <= 5'd0;
      ro_kin <= 4'd0;
      ro_di <= 8'd0;
      ro_inflight <= 2'd0;
      ro_h_rd <= 1'b0;
      ro_y_rd <= 1'b0;
      ro_pushed <= 1'b0;
      abort_pend <= 1'b0;
      ssb_pbch_drop <= 1'b0;
      pb_none <= 1'b0;
      pb_none_ctx <= {RFL_CTX_W{1'b0}};
    end else begin
      ssb_pbch_drop <= 1'b0;
      pb_none <= 1'b0;

      if (pb_occ_start) begin
        live <= pb_bound;
        dropped <= 1'b0;
        final_sent <= 1'b0;
        end_pend <= 1'b0;
        job_ctx <= pb_ctx;
        job_tag <= pb_tag;
        occ_v <= pb_v;
      end else begin
        if (drop_event) begin
          live <= 1'b0;
          dropped <= 1'b1;
          ssb_pbch_drop <= 1'b1;
        end
        if (pb_occ_end) begin
          end_pend <= 1'b1;
        end else if (end_event) begin
          end_pend <= 1'b0;
          if ((live || dropped) && !final_sent) begin
            pb_none <= 1'b1;
            pb_none_ctx <= job_ctx;
          end
          live <= 1'b0;
        end
      end
      if (push_abort || (push_re && item_re[IT_FINAL_BIT])) begin
        final_sent <= 1'b1;
      end
      if (push_abort) begin
        abort_pend <= 1'b0;
      end

      // Reads in flight return one cycle later
      ro_h_rd <= (ro_state == RO_H);
      ro_y_rd <= ro_issue;
      ro_inflight <= ro_inflight + {1'b0, ro_issue} - {1'b0, ro_y_rd};
      if (ro_y_rd) begin
        ro_pushed <= 1'b1;
      end

      // A drop stops the reads; an opened packet is closed by an abort item
      if (drop_event && ro_running) begin
        ro_state   <= RO_IDLE;
        abort_pend <= ro_pushed || ro_y_rd || ro_issue;
      end else begin
        case (ro_state)
          RO_IDLE: begin
            if (pkt_ready && live) begin
              ro_state <= RO_H;
              job_exp <= {1'b0, pb_eref} + 5'd3;
              ro_sym <= sym_end_sym;
              ro_rb <= 5'd0;
              ro_kin <= 4'd0;
              ro_di <= 8'd0;
              ro_pushed <= 1'b0;
            end
          end
          RO_H: begin
            ro_state <= RO_RE;
          end
          RO_RE: begin
            if (ro_kin_dm || ro_issue) begin
              if (ro_issue) begin
                ro_di <= ro_di + 1'b1;
              end
              ro_kin <= ro_kin_end ? 4'd0 : ro_kin + 1'b1;
              if (ro_kin_end) begin
                if (ro_rb_final) begin
                  ro_state <= RO_IDLE;
                end else begin
                  ro_rb <= ro_rb_next;
                  ro_state <= RO_H;
                end
              end
            end
          end
          default: ro_state <= RO_IDLE;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (ro_h_rd) begin
      ro_h0 <= ram_a_rdata;
      ro_h1 <= ram_b_rdata;
    end
    if (ro_issue) begin
      ro_sc_rd   <= {3'b0, ro_rb, 3'b0} + {4'b0, ro_rb, 2'b0} + {7'b0, ro_kin};
      ro_last_rd <= ro_last_re;
    end
  end

  assign pb_store_busy = ro_running || abort_pend || (ro_inflight != 2'd0) || ro_y_rd;
  assign pb_busy = p1_valid || rbf_valid || sq_valid || sq_p_valid || h_calc || h_pend || sym_end ||
      trk_p_valid || trk_s_valid;

endmodule
