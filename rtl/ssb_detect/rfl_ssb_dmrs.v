// PBCH DMRS sequence store and SSB index search

module rfl_ssb_dmrs (
    clk,
    rst_n,
    srst,
    dm_load,
    dm_load_cinit,
    dm_loaded,
    dm_idle,
    dm_search,
    dm_nid,
    dm_v,
    dm_wide,
    dm_sym1_ok,
    dm_sym3_ok,
    dm_done,
    dm_best_i,
    dm_best_a1_re,
    dm_best_a1_im,
    dm_best_a3_re,
    dm_best_a3_im,
    dm_slope_re,
    dm_slope_im,
    dm_ren,
    dm_raddr_a,
    dm_raddr_b,
    dm_raddr_c,
    ram_a_rdata,
    ram_b_rdata,
    ram_c_rdata,
    dm_look_q,
    dm_look_bits,
    ssb_seq_req_valid,
    seq_req_ready,
    ssb_seq_req_cinit,
    ssb_seq_req_start,
    ssb_seq_req_words,
    seq_out_valid,
    ssb_seq_out_ready,
    seq_out_data,
    seq_out_last
);

  `include "rfl_defs.vh"

  localparam integer IQ_W = RFL_SSB_IQ_W;
  localparam integer PROD_W = 2 * IQ_W;
  localparam integer TERM_W = PROD_W + 1;
  localparam integer ROT_W = TERM_W + 1;
  localparam integer ACC_W = 29;
  localparam integer MAG_W = ACC_W - 1;
  localparam integer MET_W = ACC_W + 1;
  localparam integer CINIT_W = 31;
  localparam integer START_W = 17;
  localparam integer WORDS_W = 7;
  localparam integer WORD_W = 24;
  localparam integer NWORDS = 12;
  localparam integer BITS_N = NWORDS * WORD_W;
  localparam integer Q_W = 8;
  localparam [WORDS_W-1:0] REQ_WORDS = 7'd12;
  localparam integer PIPE = 4;
  localparam integer LS_W = IQ_W + 2;
  localparam integer GROUP_SHIFT = 4;
  localparam integer PAIR_W = LS_W + 3;
  localparam integer STEP_W = 4;
  localparam [STEP_W-1:0] STEP_HIGH = 4'd7;
  localparam [STEP_W-1:0] STEP_LAST = 4'd13;
  localparam [5:0] SLOPE_LAST = 6'd45;
  localparam [Q_W-1:0] Q_SYM3_M0 = 8'd84;
  localparam [5:0] CENTRE_M0 = 6'd14;

  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_REQ = 4'd1;
  localparam [STATE_W-1:0] ST_WORDS = 4'd2;
  localparam [STATE_W-1:0] ST_RUN = 4'd3;
  localparam [STATE_W-1:0] ST_DRAIN = 4'd4;
  localparam [STATE_W-1:0] ST_CMP = 4'd5;
  localparam [STATE_W-1:0] ST_MAG = 4'd6;
  localparam [STATE_W-1:0] ST_MAG3 = 4'd7;
  localparam [STATE_W-1:0] ST_SLOPE = 4'd8;
  localparam [STATE_W-1:0] ST_SLOPE_DRAIN = 4'd9;
  localparam [STATE_W-1:0] ST_SUM = 4'd10;
  localparam [STATE_W-1:0] ST_BEST = 4'd11;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire dm_load;
  input wire [CINIT_W-1:0] dm_load_cinit;
  output reg dm_loaded;
  output wire dm_idle;
  input wire dm_search;
  input wire [RFL_NID_W-1:0] dm_nid;
  input wire [1:0] dm_v;
  input wire dm_wide;
  input wire dm_sym1_ok;
  input wire dm_sym3_ok;
  output reg dm_done;
  output reg [RFL_SSB_IDX_W-1:0] dm_best_i;
  output reg signed [ACC_W-1:0] dm_best_a1_re;
  output reg signed [ACC_W-1:0] dm_best_a1_im;
  output reg signed [ACC_W-1:0] dm_best_a3_re;
  output reg signed [ACC_W-1:0] dm_best_a3_im;
  output wire signed [ACC_W-1:0] dm_slope_re;
  output wire signed [ACC_W-1:0] dm_slope_im;
  output wire dm_ren;
  output wire [7:0] dm_raddr_a;
  output wire [7:0] dm_raddr_b;
  output wire [7:0] dm_raddr_c;
  input wire [RFL_SSB_CPLX_W-1:0] ram_a_rdata;
  input wire [RFL_SSB_CPLX_W-1:0] ram_b_rdata;
  input wire [RFL_SSB_CPLX_W-1:0] ram_c_rdata;
  input wire [Q_W-1:0] dm_look_q;
  output reg [1:0] dm_look_bits;
  output wire ssb_seq_req_valid;
  input wire seq_req_ready;
  output wire [CINIT_W-1:0] ssb_seq_req_cinit;
  output wire [START_W-1:0] ssb_seq_req_start;
  output wire [WORDS_W-1:0] ssb_seq_req_words;
  input wire seq_out_valid;
  output wire ssb_seq_out_ready;
  input wire [WORD_W-1:0] seq_out_data;
  input wire seq_out_last;

  reg [STATE_W-1:0] dm_state;
  reg dm_searching;
  reg dm_sloping;
  reg [CINIT_W-1:0] dm_cinit;
  reg [STEP_W-1:0] slope_step;
  reg [CINIT_W-1:0] dm_step;
  reg [RFL_SSB_IDX_W-1:0] dm_i;
  reg [3:0] dm_word;
  reg [5:0] dm_j;
  reg dm_ant;
  reg dm_best_valid;
  reg [BITS_N-1:0] dm_bits;

  assign dm_idle = (dm_state == ST_IDLE);

  // Sequence requests: one for a load, eight for a search
  assign ssb_seq_req_valid = (dm_state == ST_REQ);
  assign ssb_seq_req_cinit = dm_cinit;
  assign ssb_seq_req_start = {START_W{1'b0}};
  assign ssb_seq_req_words = REQ_WORDS;
  assign ssb_seq_out_ready = (dm_state == ST_WORDS) && !srst;

  // c_init of hypothesis i is 2^11 (i+1)(N_ID/4+1) + 2^6 (i+1) + N_ID mod 4
  wire [8:0] nid_quarter = {1'b0, dm_nid[9:2]} + 9'd1;
  wire [CINIT_W-1:0] cinit_step = {11'b0, nid_quarter, 11'b0} + 31'd64;
  wire [CINIT_W-1:0] cinit_first = cinit_step + {29'b0, dm_nid[1:0]};

  // Hypothesis run: RE j of the centre band, n = 4 j + v, DMRS RE m = j + 14
  // of the band. The slope run reads the DMRS REs m to m + 6, then m + 8 to
  // m + 14.
  wire [6:0] run_n = {dm_j[4:0], dm_v};
  wire [5:0] run_last = (dm_v == 2'd3) ? 6'd30 : 6'd31;
  wire run_active = (dm_state == ST_RUN);
  wire slope_active = (dm_state == ST_SLOPE);
  wire slope_high = (slope_step >= STEP_HIGH);
  wire [5:0] slope_m = dm_j + {2'd0, slope_step} + {5'd0, slope_high};
  wire [5:0] run_m = slope_active ? slope_m : dm_j + CENTRE_M0;
  assign dm_ren = run_active || slope_active;
  assign dm_raddr_b = {dm_ant, run_n};
  assign dm_raddr_a = {dm_ant, 1'b0, run_m};
  assign dm_raddr_c = dm_wide ? {dm_ant, 1'b0, run_m} : {dm_ant, run_n};

  // Sequence bits of the QPSK symbols of symbols 1 and 3
  wire [Q_W-1:0] q1 = {2'b0, run_m};
  wire [Q_W-1:0] q3 = Q_SYM3_M0 + {2'b0, run_m};
  localparam integer QPSK_N = BITS_N / 2;

  function [1:0] qpsk_bits;
    input [BITS_N-1:0] bits;
    input [Q_W-1:0] q;
    integer k;
    begin
      qpsk_bits = 2'b00;
      for (k = 0; k < QPSK_N; k = k + 1) begin
        if (q == k[Q_W-1:0]) begin
          qpsk_bits = bits[2*k+:2];
        end
      end
    end
  endfunction

  wire [1:0] bits_q1 = qpsk_bits(dm_bits, q1);
  wire [1:0] bits_q3 = qpsk_bits(dm_bits, q3);

  always @(posedge clk) begin
    dm_look_bits <= qpsk_bits(dm_bits, dm_look_q);
  end

  // Pipeline: read, products, sums, QPSK removal, accumulation
  reg [PIPE-1:0] pipe_valid;
  reg slope_rd;
  reg [STEP_W-1:0] slope_rd_step;
  reg slope_rot;
  reg [STEP_W-1:0] slope_rot_step;
  reg slope_pair;
  reg [1:0] r1_d1;
  reg [1:0] r3_d1;
  reg [1:0] r1_d2;
  reg [1:0] r3_d2;
  reg [1:0] r1_d3;
  reg [1:0] r3_d3;

  // LS estimate of a DMRS RE, y conj(r) sqrt(2)
  function [2*LS_W-1:0] ls_rotate;
    input [RFL_SSB_CPLX_W-1:0] y;
    input [1:0] c;
    reg signed [LS_W-1:0] y_re;
    reg signed [LS_W-1:0] y_im;
    reg signed [LS_W-1:0] a_re;
    reg signed [LS_W-1:0] a_im;
    begin
      y_re = {{2{y[IQ_W-1]}}, y[IQ_W-1:0]};
      y_im = {{2{y[RFL_SSB_CPLX_W-1]}}, y[RFL_SSB_CPLX_W-1:IQ_W]};
      a_re = c[0] ? -y_re : y_re;
      a_im = c[0] ? -y_im : y_im;
      ls_rotate = {c[1] ? a_im + y_re : a_im - y_re, c[1] ? a_re - y_im : a_re + y_im};
    end
  endfunction

  // Group sum over 16, saturated to the 10-bit multiplier operand
  function [IQ_W-1:0] pair_scale;
    input signed [PAIR_W-GROUP_SHIFT-1:0] scaled;
    begin
      if (scaled > $signed({{(PAIR_W - GROUP_SHIFT - IQ_W) {1'b0}}, {1'b0, {(IQ_W - 1) {1'b1}}}})) begin
        pair_scale = {1'b0, {(IQ_W - 1) {1'b1}}};
      end else if (scaled < $signed({{(PAIR_W - GROUP_SHIFT - IQ_W) {1'b1}}, {1'b1, {(IQ_W - 1) {1'b0}}}})) begin
        pair_scale = {1'b1, {(IQ_W - 1) {1'b0}}};
      end else begin
        pair_scale = scaled[IQ_W-1:0];
      end
    end
  endfunction

  // Slope run: LS of symbols 1 (RAM C) and 3 (RAM A), summed over groups of
  // seven DMRS REs, the lower group held while the upper one is formed
  reg signed [LS_W-1:0] ls1_re;
  reg signed [LS_W-1:0] ls1_im;
  reg signed [LS_W-1:0] ls3_re;
  reg signed [LS_W-1:0] ls3_im;
  reg signed [PAIR_W-1:0] pair1_re;
  reg signed [PAIR_W-1:0] pair1_im;
  reg signed [PAIR_W-1:0] pair3_re;
  reg signed [PAIR_W-1:0] pair3_im;
  reg [RFL_SSB_CPLX_W-1:0] low1;
  reg [RFL_SSB_CPLX_W-1:0] low3;
  wire [RFL_SSB_CPLX_W-1:0] high1 = {
    pair_scale(pair1_im[PAIR_W-1:GROUP_SHIFT]), pair_scale(pair1_re[PAIR_W-1:GROUP_SHIFT])
  };
  wire [RFL_SSB_CPLX_W-1:0] high3 = {
    pair_scale(pair3_im[PAIR_W-1:GROUP_SHIFT]), pair_scale(pair3_re[PAIR_W-1:GROUP_SHIFT])
  };

  // Multiplier operands: y conj(o), hypothesis run y = Y1 or Y3 and o = H2,
  // slope run y = lower pair and o = upper pair
  wire [RFL_SSB_CPLX_W-1:0] op_y1 = dm_sloping ? low1 : ram_c_rdata;
  wire [RFL_SSB_CPLX_W-1:0] op_y3 = dm_sloping ? low3 : ram_a_rdata;
  wire [RFL_SSB_CPLX_W-1:0] op_o1 = dm_sloping ? high1 : ram_b_rdata;
  wire [RFL_SSB_CPLX_W-1:0] op_o3 = dm_sloping ? high3 : ram_b_rdata;
  wire signed [IQ_W-1:0] y1_i = op_y1[IQ_W-1:0];
  wire signed [IQ_W-1:0] y1_q = op_y1[RFL_SSB_CPLX_W-1:IQ_W];
  wire signed [IQ_W-1:0] o1_i = op_o1[IQ_W-1:0];
  wire signed [IQ_W-1:0] o1_q = op_o1[RFL_SSB_CPLX_W-1:IQ_W];
  wire signed [IQ_W-1:0] y3_i = op_y3[IQ_W-1:0];
  wire signed [IQ_W-1:0] y3_q = op_y3[RFL_SSB_CPLX_W-1:IQ_W];
  wire signed [IQ_W-1:0] o3_i = op_o3[IQ_W-1:0];
  wire signed [IQ_W-1:0] o3_q = op_o3[RFL_SSB_CPLX_W-1:IQ_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slope_rd <= 1'b0;
      slope_rot <= 1'b0;
      slope_pair <= 1'b0;
    end else if (srst) begin
      slope_rd <= 1'b0;
      slope_rot <= 1'b0;
      slope_pair <= 1'b0;
    end else begin
      slope_rd <= slope_active;
      slope_rot <= slope_rd;
      slope_pair <= slope_rot && (slope_rot_step == STEP_LAST);
    end
  end

  always @(posedge clk) begin
    slope_rd_step  <= slope_step;
    slope_rot_step <= slope_rd_step;
    if (slope_rd) begin
      {ls1_im, ls1_re} <= ls_rotate(ram_c_rdata, r1_d1);
      {ls3_im, ls3_re} <= ls_rotate(ram_a_rdata, r3_d1);
    end
    if (slope_rot) begin
      if ((slope_rot_step != {STEP_W{1'b0}}) && (slope_rot_step != STEP_HIGH)) begin
        pair1_re <= pair1_re + {{3{ls1_re[LS_W-1]}}, ls1_re};
        pair1_im <= pair1_im + {{3{ls1_im[LS_W-1]}}, ls1_im};
        pair3_re <= pair3_re + {{3{ls3_re[LS_W-1]}}, ls3_re};
        pair3_im <= pair3_im + {{3{ls3_im[LS_W-1]}}, ls3_im};
      end else begin
        pair1_re <= {{3{ls1_re[LS_W-1]}}, ls1_re};
        pair1_im <= {{3{ls1_im[LS_W-1]}}, ls1_im};
        pair3_re <= {{3{ls3_re[LS_W-1]}}, ls3_re};
        pair3_im <= {{3{ls3_im[LS_W-1]}}, ls3_im};
      end
      if (slope_rot_step == STEP_HIGH) begin
        low1 <= high1;
        low3 <= high3;
      end
    end
  end

  reg signed [PROD_W-1:0] p1_ii;
  reg signed [PROD_W-1:0] p1_qq;
  reg signed [PROD_W-1:0] p1_qi;
  reg signed [PROD_W-1:0] p1_iq;
  reg signed [PROD_W-1:0] p3_ii;
  reg signed [PROD_W-1:0] p3_qq;
  reg signed [PROD_W-1:0] p3_qi;
  reg signed [PROD_W-1:0] p3_iq;

  // Y conj(H2), the stored SSS channel already carries d
  reg signed [TERM_W-1:0] t1_re;
  reg signed [TERM_W-1:0] t1_im;
  reg signed [TERM_W-1:0] t3_re;
  reg signed [TERM_W-1:0] t3_im;

  // Times conj(r) with r = ((1 - 2 c0) + j (1 - 2 c1)) / sqrt(2), scaled by sqrt(2)
  function [2*ROT_W-1:0] qpsk_rotate;
    input signed [TERM_W-1:0] t_re;
    input signed [TERM_W-1:0] t_im;
    input [1:0] c;
    reg signed [ROT_W-1:0] a_re;
    reg signed [ROT_W-1:0] a_im;
    reg signed [ROT_W-1:0] out_re;
    reg signed [ROT_W-1:0] out_im;
    begin
      a_re = c[0] ? -{t_re[TERM_W-1], t_re} : {t_re[TERM_W-1], t_re};
      a_im = c[0] ? -{t_im[TERM_W-1], t_im} : {t_im[TERM_W-1], t_im};
      out_re = c[1] ? a_re - {t_im[TERM_W-1], t_im} : a_re + {t_im[TERM_W-1], t_im};
      out_im = c[1] ? a_im + {t_re[TERM_W-1], t_re} : a_im - {t_re[TERM_W-1], t_re};
      qpsk_rotate = {out_im, out_re};
    end
  endfunction

  reg [2*ROT_W-1:0] u1;
  reg [2*ROT_W-1:0] u3;
  reg signed [ACC_W-1:0] a1_re;
  reg signed [ACC_W-1:0] a1_im;
  reg signed [ACC_W-1:0] a3_re;
  reg signed [ACC_W-1:0] a3_im;

  always @(posedge clk) begin
    r1_d1 <= bits_q1;
    r3_d1 <= bits_q3;
    r1_d2 <= r1_d1;
    r3_d2 <= r3_d1;
    r1_d3 <= r1_d2;
    r3_d3 <= r3_d2;
    p1_ii <= y1_i * o1_i;
    p1_qq <= y1_q * o1_q;
    p1_qi <= y1_q * o1_i;
    p1_iq <= y1_i * o1_q;
    p3_ii <= y3_i * o3_i;
    p3_qq <= y3_q * o3_q;
    p3_qi <= y3_q * o3_i;
    p3_iq <= y3_i * o3_q;
    t1_re <= p1_ii + p1_qq;
    t1_im <= p1_qi - p1_iq;
    t3_re <= p3_ii + p3_qq;
    t3_im <= p3_qi - p3_iq;
    if (dm_sloping) begin
      u1 <= {t1_im[TERM_W-1], t1_im, t1_re[TERM_W-1], t1_re};
      u3 <= {t3_im[TERM_W-1], t3_im, t3_re[TERM_W-1], t3_re};
    end else begin
      u1 <= qpsk_rotate(t1_re, t1_im, r1_d3);
      u3 <= qpsk_rotate(t3_re, t3_im, r3_d3);
    end
  end

  // Magnitude as in the SSS search, max(L, 7/8 L + S/2), over two cycles,
  // symbol 1's sum and then symbol 3's through one pair of registers. The
  // absolute values are one's complement, one LSB low for a negative part,
  // to keep the carry chain out of the first cycle.
  function [2*MAG_W-1:0] mag_sort;
    input signed [ACC_W-1:0] re;
    input signed [ACC_W-1:0] im;
    reg [MAG_W-1:0] abs_re;
    reg [MAG_W-1:0] abs_im;
    begin
      abs_re   = re[MAG_W-1:0] ^ {MAG_W{re[ACC_W-1]}};
      abs_im   = im[MAG_W-1:0] ^ {MAG_W{im[ACC_W-1]}};
      mag_sort = (abs_re > abs_im) ? {abs_re, abs_im} : {abs_im, abs_re};
    end
  endfunction

  // The blend exceeds L exactly when S exceeds L / 4
  function [MAG_W:0] mag_blend;
    input [MAG_W-1:0] larger;
    input [MAG_W-1:0] smaller;
    begin
      if (smaller > (larger >> 2)) begin
        mag_blend = {1'b0, larger} - {4'b0, larger[MAG_W-1:3]} + {2'b0, smaller[MAG_W-1:1]};
      end else begin
        mag_blend = {1'b0, larger};
      end
    end
  endfunction

  reg  [MAG_W-1:0] mag_larger;
  reg  [MAG_W-1:0] mag_smaller;
  reg  [  MAG_W:0] mag1;
  reg  [  MAG_W:0] mag3;
  reg  [MET_W-1:0] best_metric;
  wire [MET_W-1:0] cur_metric = {1'b0, mag1} + {1'b0, mag3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_state <= ST_IDLE;
      dm_searching <= 1'b0;
      dm_sloping <= 1'b0;
      dm_loaded <= 1'b0;
      dm_done <= 1'b0;
      dm_cinit <= {CINIT_W{1'b0}};
      dm_step <= {CINIT_W{1'b0}};
      slope_step <= {STEP_W{1'b0}};
      dm_i <= {RFL_SSB_IDX_W{1'b0}};
      dm_word <= 4'd0;
      dm_j <= 6'd0;
      dm_ant <= 1'b0;
      dm_best_valid <= 1'b0;
      dm_best_i <= {RFL_SSB_IDX_W{1'b0}};
      best_metric <= {MET_W{1'b0}};
      pipe_valid <= {PIPE{1'b0}};
    end else if (srst) begin
      dm_state <= ST_IDLE;
      dm_searching <= 1'b0;
      dm_sloping <= 1'b0;
      dm_loaded <= 1'b0;
      dm_done <= 1'b0;
      dm_cinit <= {CINIT_W{1'b0}};
      dm_step <= {CINIT_W{1'b0}};
      slope_step <= {STEP_W{1'b0}};
      dm_i <= {RFL_SSB_IDX_W{1'b0}};
      dm_word <= 4'd0;
      dm_j <= 6'd0;
      dm_ant <= 1'b0;
      dm_best_valid <= 1'b0;
      dm_best_i <= {RFL_SSB_IDX_W{1'b0}};
      best_metric <= {MET_W{1'b0}};
      pipe_valid <= {PIPE{1'b0}};
    end else begin
      dm_done <= 1'b0;
      pipe_valid <= {pipe_valid[PIPE-2:1], pipe_valid[0] || slope_pair, run_active};

      case (dm_state)
        ST_IDLE: begin
          if (dm_load) begin
            dm_state <= ST_REQ;
            dm_searching <= 1'b0;
            dm_sloping <= 1'b0;
            dm_loaded <= 1'b0;
            dm_cinit <= dm_load_cinit;
          end else if (dm_search) begin
            dm_state <= ST_REQ;
            dm_searching <= 1'b1;
            dm_sloping <= 1'b0;
            dm_loaded <= 1'b0;
            dm_cinit <= cinit_first;
            dm_step <= cinit_step;
            dm_i <= {RFL_SSB_IDX_W{1'b0}};
            dm_best_valid <= 1'b0;
          end
        end
        ST_REQ: begin
          if (seq_req_ready) begin
            dm_state <= ST_WORDS;
            dm_word  <= 4'd0;
          end
        end
        ST_WORDS: begin
          if (seq_out_valid) begin
            dm_word <= dm_word + 1'b1;
            if (seq_out_last) begin
              dm_j <= 6'd0;
              dm_ant <= 1'b0;
              slope_step <= {STEP_W{1'b0}};
              if (dm_sloping) begin
                dm_state <= ST_SLOPE;
              end else if (dm_searching) begin
                dm_state <= ST_RUN;
              end else begin
                dm_state  <= ST_IDLE;
                dm_loaded <= 1'b1;
              end
            end
          end
        end
        ST_RUN: begin
          dm_ant <= !dm_ant;
          if (dm_ant) begin
            dm_j <= dm_j + 1'b1;
            if (dm_j == run_last) begin
              dm_state <= ST_DRAIN;
            end
          end
        end
        ST_DRAIN: begin
          if (pipe_valid == {PIPE{1'b0}}) begin
            dm_state <= ST_MAG;
          end
        end
        ST_MAG:  dm_state <= ST_MAG3;
        ST_MAG3: dm_state <= ST_CMP;
        ST_CMP: begin
          if (!dm_best_valid || (cur_metric > best_metric)) begin
            dm_best_valid <= 1'b1;
            best_metric <= cur_metric;
            dm_best_i <= dm_i;
          end
          if ((dm_i == {RFL_SSB_IDX_W{1'b1}}) && dm_wide) begin
            // Fetch the best hypothesis's sequence again for the slope run,
            // its c_init stepped up from the first one's
            dm_state <= ST_BEST;
            dm_searching <= 1'b0;
            dm_sloping <= 1'b1;
            dm_cinit <= cinit_first;
            dm_i <= {RFL_SSB_IDX_W{1'b0}};
          end else if (dm_i == {RFL_SSB_IDX_W{1'b1}}) begin
            dm_state <= ST_IDLE;
            dm_done  <= 1'b1;
          end else begin
            dm_state <= ST_REQ;
            dm_i <= dm_i + 1'b1;
            dm_cinit <= dm_cinit + dm_step;
          end
        end
        ST_BEST: begin
          if (dm_i == dm_best_i) begin
            dm_state <= ST_REQ;
          end else begin
            dm_i <= dm_i + 1'b1;
            dm_cinit <= dm_cinit + dm_step;
          end
        end
        ST_SLOPE: begin
          slope_step <= slope_step + 1'b1;
          if (slope_step == STEP_LAST) begin
            slope_step <= {STEP_W{1'b0}};
            dm_j <= dm_j + 1'b1;
            if (dm_j == SLOPE_LAST) begin
              dm_j   <= 6'd0;
              dm_ant <= !dm_ant;
              if (dm_ant) begin
                dm_state <= ST_SLOPE_DRAIN;
              end
            end
          end
        end
        ST_SLOPE_DRAIN: begin
          if (!slope_rd && !slope_rot && !slope_pair && (pipe_valid == {PIPE{1'b0}})) begin
            dm_state <= ST_SUM;
          end
        end
        ST_SUM: begin
          dm_state <= ST_IDLE;
          dm_sloping <= 1'b0;
          dm_done <= 1'b1;
        end
        default: dm_state <= ST_IDLE;
      endcase
    end
  end

  // Sequence words and the sums of the running hypothesis
  always @(posedge clk) begin
    if ((dm_state == ST_WORDS) && seq_out_valid) begin
      dm_bits[dm_word*WORD_W+:WORD_W] <= seq_out_data;
    end
    if (dm_state == ST_REQ) begin
      a1_re <= {ACC_W{1'b0}};
      a1_im <= {ACC_W{1'b0}};
      a3_re <= {ACC_W{1'b0}};
      a3_im <= {ACC_W{1'b0}};
    end else if (dm_state == ST_SUM) begin
      a1_re <= a1_re + a3_re;
      a1_im <= a1_im + a3_im;
    end else if (pipe_valid[PIPE-1]) begin
      // A lost symbol leaves stale words in RAM C or A
      if (dm_sym1_ok) begin
        a1_re <= a1_re + {{(ACC_W - ROT_W) {u1[ROT_W-1]}}, u1[ROT_W-1:0]};
        a1_im <= a1_im + {{(ACC_W - ROT_W) {u1[2*ROT_W-1]}}, u1[2*ROT_W-1:ROT_W]};
      end
      if (dm_sym3_ok) begin
        a3_re <= a3_re + {{(ACC_W - ROT_W) {u3[ROT_W-1]}}, u3[ROT_W-1:0]};
        a3_im <= a3_im + {{(ACC_W - ROT_W) {u3[2*ROT_W-1]}}, u3[2*ROT_W-1:ROT_W]};
      end
    end
    if (dm_state == ST_DRAIN) begin
      {mag_larger, mag_smaller} <= mag_sort(a1_re, a1_im);
    end
    if (dm_state == ST_MAG) begin
      mag1 <= mag_blend(mag_larger, mag_smaller);
      {mag_larger, mag_smaller} <= mag_sort(a3_re, a3_im);
    end
    if (dm_state == ST_MAG3) begin
      mag3 <= mag_blend(mag_larger, mag_smaller);
    end
    if ((dm_state == ST_CMP) && (!dm_best_valid || (cur_metric > best_metric))) begin
      dm_best_a1_re <= a1_re;
      dm_best_a1_im <= a1_im;
      dm_best_a3_re <= a3_re;
      dm_best_a3_im <= a3_im;
    end
  end

  // Symbols 1 and 3 summed after the slope run
  assign dm_slope_re = a1_re;
  assign dm_slope_im = a1_im;

endmodule
