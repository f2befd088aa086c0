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
    dm_done,
    dm_best_i,
    dm_best_a1_re,
    dm_best_a1_im,
    dm_best_a3_re,
    dm_best_a3_im,
    dm_ren,
    dm_raddr_a,
    dm_raddr_bc,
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
  localparam [Q_W-1:0] Q_SYM1_FIRST = 8'd14;
  localparam [Q_W-1:0] Q_SYM3_FIRST = 8'd98;
  localparam integer PIPE = 4;

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_REQ = 3'd1;
  localparam [STATE_W-1:0] ST_WORDS = 3'd2;
  localparam [STATE_W-1:0] ST_RUN = 3'd3;
  localparam [STATE_W-1:0] ST_DRAIN = 3'd4;
  localparam [STATE_W-1:0] ST_CMP = 3'd5;
  localparam [STATE_W-1:0] ST_MAG = 3'd6;
  localparam [STATE_W-1:0] ST_MAG3 = 3'd7;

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
  output reg dm_done;
  output reg [RFL_SSB_IDX_W-1:0] dm_best_i;
  output reg signed [ACC_W-1:0] dm_best_a1_re;
  output reg signed [ACC_W-1:0] dm_best_a1_im;
  output reg signed [ACC_W-1:0] dm_best_a3_re;
  output reg signed [ACC_W-1:0] dm_best_a3_im;
  output wire dm_ren;
  output wire [7:0] dm_raddr_a;
  output wire [7:0] dm_raddr_bc;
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
  reg [CINIT_W-1:0] dm_cinit;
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

  // Hypothesis run: RE j of the centre band, n = 4 j + v
  wire [6:0] run_n = {dm_j[4:0], dm_v};
  wire [5:0] run_last = (dm_v == 2'd3) ? 6'd30 : 6'd31;
  wire run_active = (dm_state == ST_RUN);
  assign dm_ren = run_active;
  assign dm_raddr_bc = {dm_ant, run_n};
  assign dm_raddr_a = {dm_ant, 2'b00, dm_j[4:0]};

  // Sequence bits of the QPSK symbols of symbols 1 and 3
  wire [Q_W-1:0] q1 = Q_SYM1_FIRST + {2'b0, dm_j};
  wire [Q_W-1:0] q3 = Q_SYM3_FIRST + {2'b0, dm_j};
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
  reg [1:0] r1_d1;
  reg [1:0] r3_d1;
  reg [1:0] r1_d2;
  reg [1:0] r3_d2;
  reg [1:0] r1_d3;
  reg [1:0] r3_d3;

  wire signed [IQ_W-1:0] y1_i = ram_c_rdata[IQ_W-1:0];
  wire signed [IQ_W-1:0] y1_q = ram_c_rdata[RFL_SSB_CPLX_W-1:IQ_W];
  wire signed [IQ_W-1:0] y2_i = ram_b_rdata[IQ_W-1:0];
  wire signed [IQ_W-1:0] y2_q = ram_b_rdata[RFL_SSB_CPLX_W-1:IQ_W];
  wire signed [IQ_W-1:0] y3_i = ram_a_rdata[IQ_W-1:0];
  wire signed [IQ_W-1:0] y3_q = ram_a_rdata[RFL_SSB_CPLX_W-1:IQ_W];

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
    p1_ii <= y1_i * y2_i;
    p1_qq <= y1_q * y2_q;
    p1_qi <= y1_q * y2_i;
    p1_iq <= y1_i * y2_q;
    p3_ii <= y3_i * y2_i;
    p3_qq <= y3_q * y2_q;
    p3_qi <= y3_q * y2_i;
    p3_iq <= y3_i * y2_q;
    t1_re <= p1_ii + p1_qq;
    t1_im <= p1_qi - p1_iq;
    t3_re <= p3_ii + p3_qq;
    t3_im <= p3_qi - p3_iq;
    u1 <= qpsk_rotate(t1_re, t1_im, r1_d3);
    u3 <= qpsk_rotate(t3_re, t3_im, r3_d3);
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
      dm_loaded <= 1'b0;
      dm_done <= 1'b0;
      dm_cinit <= {CINIT_W{1'b0}};
      dm_step <= {CINIT_W{1'b0}};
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
      dm_loaded <= 1'b0;
      dm_done <= 1'b0;
      dm_cinit <= {CINIT_W{1'b0}};
      dm_step <= {CINIT_W{1'b0}};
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
      pipe_valid <= {pipe_valid[PIPE-2:0], run_active};

      case (dm_state)
        ST_IDLE: begin
          if (dm_load) begin
            dm_state <= ST_REQ;
            dm_searching <= 1'b0;
            dm_loaded <= 1'b0;
            dm_cinit <= dm_load_cinit;
          end else if (dm_search) begin
            dm_state <= ST_REQ;
            dm_searching <= 1'b1;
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
              if (dm_searching) begin
                dm_state <= ST_RUN;
                dm_j <= 6'd0;
                dm_ant <= 1'b0;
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
          if (dm_i == {RFL_SSB_IDX_W{1'b1}}) begin
            dm_state <= ST_IDLE;
            dm_done  <= 1'b1;
          end else begin
            dm_state <= ST_REQ;
            dm_i <= dm_i + 1'b1;
            dm_cinit <= dm_cinit + dm_step;
          end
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
    end else if (pipe_valid[PIPE-1]) begin
      a1_re <= a1_re + {{(ACC_W - ROT_W) {u1[ROT_W-1]}}, u1[ROT_W-1:0]};
      a1_im <= a1_im + {{(ACC_W - ROT_W) {u1[2*ROT_W-1]}}, u1[2*ROT_W-1:ROT_W]};
      a3_re <= a3_re + {{(ACC_W - ROT_W) {u3[ROT_W-1]}}, u3[ROT_W-1:0]};
      a3_im <= a3_im + {{(ACC_W - ROT_W) {u3[2*ROT_W-1]}}, u3[2*ROT_W-1:ROT_W]};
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

endmodule
