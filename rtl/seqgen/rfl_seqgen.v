// Gold sequence generator with jump-ahead

module rfl_seqgen #(
    parameter integer NUSER = 2
) (
    clk,
    rst_n,
    srst,
    usr_req_valid,
    seq_req_ready,
    usr_req_cinit,
    usr_req_start,
    usr_req_words,
    seq_out_valid,
    usr_out_ready,
    seq_out_data,
    seq_out_last
);

  `include "rfl_defs.vh"

  localparam integer LFSR_W = 31;
  localparam integer CINIT_W = 31;
  localparam integer START_W = 17;
  localparam integer WORDS_W = 7;
  localparam integer WORD_W = 24;
  localparam integer PROD_W = 2 * LFSR_W - 1;
  localparam integer SEQ_W = 2 * LFSR_W - 1;
  localparam integer JUMP_N = START_W + 1;
  localparam integer DIGIT_W = 2;
  localparam integer STEP_W = 4;
  localparam [STEP_W-1:0] JUMP_STEPS = 4'd9;
  localparam [JUMP_N-1:0] NC = 18'd1600;
  localparam integer USER_W = (NUSER > 1) ? $clog2(NUSER) : 1;
  localparam integer USER_LAST_INT = NUSER - 1;
  localparam [USER_W-1:0] USER_LAST = USER_LAST_INT[USER_W-1:0];

  // Feedback taps below x^31 of each LFSR polynomial
  localparam [LFSR_W-1:0] TAPS_X1 = 31'h0000_0009;
  localparam [LFSR_W-1:0] TAPS_X2 = 31'h0000_000F;
  localparam [LFSR_W-1:0] X1_INIT = 31'h0000_0001;
  localparam [LFSR_W-1:0] POLY_ONE = 31'h0000_0001;

  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_JUMP = 2'd1;
  localparam [STATE_W-1:0] ST_CONV = 2'd2;
  localparam [STATE_W-1:0] ST_RUN = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [NUSER-1:0] usr_req_valid;
  output wire [NUSER-1:0] seq_req_ready;
  input wire [NUSER*CINIT_W-1:0] usr_req_cinit;
  input wire [NUSER*START_W-1:0] usr_req_start;
  input wire [NUSER*WORDS_W-1:0] usr_req_words;
  output wire [NUSER-1:0] seq_out_valid;
  input wire [NUSER-1:0] usr_out_ready;
  output reg [WORD_W-1:0] seq_out_data;
  output reg seq_out_last;

  // Product reduced modulo x^31 + taps
  function [LFSR_W-1:0] reduce;
    input [PROD_W-1:0] product;
    input [LFSR_W-1:0] taps;
    reg [PROD_W-1:0] rest;
    reg top;
    integer j;
    integer degree;
    begin
      rest = product;
      for (degree = PROD_W - 1; degree >= LFSR_W; degree = degree - 1) begin
        top = rest[degree];
        rest[degree] = 1'b0;
        for (j = 0; j < LFSR_W; j = j + 1) begin
          rest[degree-LFSR_W+j] = rest[degree-LFSR_W+j] ^ (top & taps[j]);
        end
      end
      reduce = rest[LFSR_W-1:0];
    end
  endfunction

  // Square modulo x^31 + taps, which over GF(2) only spreads the bits
  function [LFSR_W-1:0] square;
    input [LFSR_W-1:0] a;
    input [LFSR_W-1:0] taps;
    reg [PROD_W-1:0] spread;
    integer i;
    begin
      spread = {PROD_W{1'b0}};
      for (i = 0; i < LFSR_W; i = i + 1) begin
        spread[2*i] = a[i];
      end
      square = reduce(spread, taps);
    end
  endfunction

  // One ladder step for two exponent bits, r^4 x^digit modulo x^31 + taps
  function [LFSR_W-1:0] ladder;
    input [LFSR_W-1:0] r;
    input [DIGIT_W-1:0] digit;
    input [LFSR_W-1:0] taps;
    reg [PROD_W-1:0] shifted;
    begin
      shifted = {{(PROD_W - LFSR_W) {1'b0}}, square(square(r, taps), taps)} << digit;
      ladder  = reduce(shifted, taps);
    end
  endfunction

  // First 61 sequence bits from the 31 initial bits
  function [SEQ_W-1:0] extend;
    input [LFSR_W-1:0] init;
    input [LFSR_W-1:0] taps;
    reg [SEQ_W-1:0] bits;
    integer n;
    integer t;
    begin
      bits = {{(SEQ_W - LFSR_W) {1'b0}}, init};
      for (n = 0; n < SEQ_W - LFSR_W; n = n + 1) begin
        for (t = 0; t < LFSR_W; t = t + 1) begin
          bits[n+LFSR_W] = bits[n+LFSR_W] ^ (taps[t] & bits[n+t]);
        end
      end
      extend = bits;
    end
  endfunction

  // Window x(m..m+30) from r(x) = x^m mod p(x) and the first sequence bits
  function [LFSR_W-1:0] window;
    input [LFSR_W-1:0] poly;
    input [SEQ_W-1:0] bits;
    integer j;
    integer k;
    begin
      window = {LFSR_W{1'b0}};
      for (k = 0; k < LFSR_W; k = k + 1) begin
        for (j = 0; j < LFSR_W; j = j + 1) begin
          window[k] = window[k] ^ (poly[j] & bits[j+k]);
        end
      end
    end
  endfunction

  // Window moved on by one word, each new bit from the old window only
  function [LFSR_W-1:0] advance;
    input [LFSR_W-1:0] state;
    input [LFSR_W-1:0] taps;
    reg [WORD_W-1:0] fresh;
    integer i;
    integer t;
    begin
      fresh = {WORD_W{1'b0}};
      for (i = 0; i < WORD_W; i = i + 1) begin
        for (t = 0; t <= LFSR_W - WORD_W; t = t + 1) begin
          fresh[i] = fresh[i] ^ (taps[t] & state[i+t]);
        end
      end
      advance = {fresh, state[LFSR_W-1:WORD_W]};
    end
  endfunction

  reg [STATE_W-1:0] seq_state;
  reg [USER_W-1:0] seq_user;
  reg [USER_W-1:0] seq_rr_last;
  // The jump distance start + Nc, taken two bits per step from the top
  reg [JUMP_N-1:0] seq_jump_mask;
  reg [STEP_W-1:0] seq_jump_steps;
  reg [WORDS_W-1:0] seq_words_left;
  reg seq_out_pend;

  reg [CINIT_W-1:0] seq_cinit;
  // Each register holds the jump polynomial until the conversion, and the
  // generator window from then on
  reg [LFSR_W-1:0] seq_x1;
  reg [LFSR_W-1:0] seq_x2;

  reg seq_grant_any;
  reg [USER_W-1:0] seq_grant_user;
  reg [USER_W:0] seq_grant_scan;

  integer offset;

  // Round-robin grant, starting after the last user served
  always @(*) begin
    seq_grant_any  = 1'b0;
    seq_grant_user = seq_rr_last;
    seq_grant_scan = {(USER_W + 1) {1'b0}};
    for (offset = NUSER; offset >= 1; offset = offset - 1) begin
      seq_grant_scan = {1'b0, seq_rr_last} + offset[USER_W:0];
      if (seq_grant_scan >= NUSER[USER_W:0]) begin
        seq_grant_scan = seq_grant_scan - NUSER[USER_W:0];
      end
      if (usr_req_valid[seq_grant_scan[USER_W-1:0]]) begin
        seq_grant_any  = 1'b1;
        seq_grant_user = seq_grant_scan[USER_W-1:0];
      end
    end
  end

  wire seq_idle = (seq_state == ST_IDLE) && !srst;
  wire seq_accept = seq_idle && seq_grant_any;

  genvar g;
  generate
    for (g = 0; g < NUSER; g = g + 1) begin : g_user
      assign seq_req_ready[g] = seq_accept && (seq_grant_user == g);
      assign seq_out_valid[g] = seq_out_pend && (seq_user == g);
    end
  endgenerate

  wire seq_out_take = seq_out_pend && usr_out_ready[seq_user];
  wire seq_out_load = (seq_state == ST_RUN) && (seq_words_left != {WORDS_W{1'b0}}) &&
      (!seq_out_pend || seq_out_take);

  // Request sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state <= ST_IDLE;
      seq_user <= {USER_W{1'b0}};
      seq_rr_last <= USER_LAST;
      seq_jump_mask <= {JUMP_N{1'b0}};
      seq_jump_steps <= {STEP_W{1'b0}};
      seq_words_left <= {WORDS_W{1'b0}};
      seq_out_pend <= 1'b0;
      seq_out_last <= 1'b0;
    end else if (srst) begin
      seq_state <= ST_IDLE;
      seq_user <= {USER_W{1'b0}};
      seq_rr_last <= USER_LAST;
      seq_jump_mask <= {JUMP_N{1'b0}};
      seq_jump_steps <= {STEP_W{1'b0}};
      seq_words_left <= {WORDS_W{1'b0}};
      seq_out_pend <= 1'b0;
      seq_out_last <= 1'b0;
    end else begin
      case (seq_state)
        ST_IDLE: begin
          if (seq_accept) begin
            seq_state <= ST_JUMP;
            seq_user <= seq_grant_user;
            seq_rr_last <= seq_grant_user;
            seq_jump_mask <= {1'b0, usr_req_start[seq_grant_user*START_W+:START_W]} + NC;
            seq_jump_steps <= JUMP_STEPS;
            seq_words_left <= usr_req_words[seq_grant_user*WORDS_W+:WORDS_W];
          end
        end
        ST_JUMP: begin
          if (seq_jump_steps == {STEP_W{1'b0}}) begin
            seq_state <= ST_CONV;
          end else begin
            seq_jump_mask  <= seq_jump_mask << DIGIT_W;
            seq_jump_steps <= seq_jump_steps - 1'b1;
          end
        end
        ST_CONV: begin
          seq_state <= (seq_words_left == {WORDS_W{1'b0}}) ? ST_IDLE : ST_RUN;
        end
        default: begin
          if (seq_out_load) begin
            seq_out_pend   <= 1'b1;
            seq_out_last   <= (seq_words_left == {{(WORDS_W - 1) {1'b0}}, 1'b1});
            seq_words_left <= seq_words_left - 1'b1;
          end else if (seq_out_take) begin
            seq_out_pend <= 1'b0;
            seq_out_last <= 1'b0;
            if (seq_out_last) begin
              seq_state <= ST_IDLE;
            end
          end
        end
      endcase
    end
  end

  // Jump, window conversion and word output
  always @(posedge clk) begin
    if (seq_accept) begin
      seq_cinit <= usr_req_cinit[seq_grant_user*CINIT_W+:CINIT_W];
      seq_x1 <= POLY_ONE;
      seq_x2 <= POLY_ONE;
    end
    if ((seq_state == ST_JUMP) && (seq_jump_steps != {STEP_W{1'b0}})) begin
      seq_x1 <= ladder(seq_x1, seq_jump_mask[JUMP_N-1-:DIGIT_W], TAPS_X1);
      seq_x2 <= ladder(seq_x2, seq_jump_mask[JUMP_N-1-:DIGIT_W], TAPS_X2);
    end
    if (seq_state == ST_CONV) begin
      seq_x1 <= window(seq_x1, extend(X1_INIT, TAPS_X1));
      seq_x2 <= window(seq_x2, extend(seq_cinit, TAPS_X2));
    end
    if (seq_out_load) begin
      seq_out_data <= seq_x1[WORD_W-1:0] ^ seq_x2[WORD_W-1:0];
      seq_x1       <= advance(seq_x1, TAPS_X1);
      seq_x2       <= advance(seq_x2, TAPS_X2);
    end
  end

endmodule
