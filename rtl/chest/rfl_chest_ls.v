// DMRS read-back, descrambling and OCC despreading

module rfl_chest_ls (
    clk,
    rst_n,
    srst,
    che_ls_start,
    che_job_alloc,
    che_job_nrb,
    che_job_crb0,
    che_job_type,
    che_job_port0,
    che_job_port1,
    che_job_layers,
    che_job_cdm,
    che_job_prg,
    che_job_nscid,
    che_job_nid,
    che_job_slot,
    che_job_sym,
    che_job_bslot,
    che_job_abort,
    che_ls_done,
    che_ls_any,
    che_ls_last,
    che_seq_req_valid,
    seq_req_ready,
    che_seq_req_cinit,
    che_seq_req_start,
    che_seq_req_words,
    seq_out_valid,
    che_seq_out_ready,
    seq_out_data,
    seq_out_last,
    che_rb_req,
    che_rb_slot,
    che_rb_ant,
    che_rb_sc,
    buf_rb_gnt,
    buf_rb_rvalid,
    buf_rb_rdata,
    che_ls_we,
    che_ls_addr,
    che_ls_wdata,
    che_ls_trk_value,
    che_ls_trk_segf,
    che_ls_trk_place
);

  `include "rfl_defs.vh"

  localparam integer CINIT_W = 31;
  localparam integer START_W = 17;
  localparam integer WORDS_W = 7;
  localparam integer WORD_W = 24;
  localparam integer BITS_W = 36;
  localparam integer BCNT_W = 6;
  localparam integer PROD_W = 14;
  localparam integer CA_W = 9;
  localparam integer PIL_W = 9;
  localparam integer U_W = RFL_IQ_W + 1;
  localparam integer S_W = RFL_IQ_W + 3;
  localparam integer K_W = S_W + 9;
  localparam integer ROUND_SH = 10;
  localparam integer PLACE_W = RFL_RB_W + 2;

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_SCAN = 3'd1;
  localparam [STATE_W-1:0] ST_PREP = 3'd2;
  localparam [STATE_W-1:0] ST_REQ = 3'd3;
  localparam [STATE_W-1:0] ST_RUN = 3'd4;
  localparam [STATE_W-1:0] ST_DRAIN = 3'd5;

  localparam integer SCAN_LAST = RFL_RB_MAX - 1;
  localparam [RFL_RB_W-1:0] SCAN_END = SCAN_LAST[RFL_RB_W-1:0];
  localparam [RFL_RB_W-1:0] CINIT_STEPS = CA_W[RFL_RB_W-1:0];
  localparam [BCNT_W-1:0] BITS_PAIR = 6'd4;
  localparam [BCNT_W-1:0] BITS_WORD = 6'd24;
  localparam [BCNT_W-1:0] ROOM_LIMIT = 6'd12;
  // Estimate set layout, (rx*2 + layer)*318 + pilot
  localparam [RFL_EST_AW-1:0] BASE_RX0_L0 = 11'd0;
  localparam [RFL_EST_AW-1:0] BASE_RX0_L1 = 11'd318;
  localparam [RFL_EST_AW-1:0] BASE_RX1_L0 = 11'd636;
  localparam [RFL_EST_AW-1:0] BASE_RX1_L1 = 11'd954;
  localparam [1:0] CDM_ONE = 2'd1;
  localparam [1:0] CDM_TWO = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire che_ls_start;
  input wire [RFL_RB_MAX-1:0] che_job_alloc;
  input wire [RFL_RB_W-1:0] che_job_nrb;
  input wire [RFL_CRB_W-1:0] che_job_crb0;
  input wire che_job_type;
  input wire [2:0] che_job_port0;
  input wire [2:0] che_job_port1;
  input wire che_job_layers;
  input wire [1:0] che_job_cdm;
  input wire [1:0] che_job_prg;
  input wire che_job_nscid;
  input wire [15:0] che_job_nid;
  input wire [RFL_SLOT_W-1:0] che_job_slot;
  input wire [RFL_SYM_W-1:0] che_job_sym;
  input wire [RFL_BSLOT_W-1:0] che_job_bslot;
  input wire che_job_abort;
  output reg che_ls_done;
  output reg che_ls_any;
  output reg [RFL_RB_W-1:0] che_ls_last;
  output wire che_seq_req_valid;
  input wire seq_req_ready;
  output wire [CINIT_W-1:0] che_seq_req_cinit;
  output reg [START_W-1:0] che_seq_req_start;
  output reg [WORDS_W-1:0] che_seq_req_words;
  input wire seq_out_valid;
  output wire che_seq_out_ready;
  input wire [WORD_W-1:0] seq_out_data;
  input wire seq_out_last;
  output reg che_rb_req;
  output reg [RFL_BSLOT_W-1:0] che_rb_slot;
  output reg che_rb_ant;
  output reg [RFL_SC_W-1:0] che_rb_sc;
  input wire buf_rb_gnt;
  input wire buf_rb_rvalid;
  input wire [RFL_CPLX_W-1:0] buf_rb_rdata;
  output reg che_ls_we;
  output reg [RFL_EST_AW-1:0] che_ls_addr;
  output reg [RFL_CPLX_W-1:0] che_ls_wdata;
  output reg [1:0] che_ls_trk_value;
  output reg che_ls_trk_segf;
  output reg [PLACE_W-1:0] che_ls_trk_place;

  // Divide by three bit by bit
  function [RFL_RB_W-1:0] div3;
    input [RFL_RB_W:0] value;
    reg [1:0] rem;
    reg [2:0] trial;
    integer i;
    begin
      rem  = 2'd0;
      div3 = {RFL_RB_W{1'b0}};
      for (i = RFL_RB_W; i >= 0; i = i - 1) begin
        trial = {rem, value[i]};
        if (trial >= 3'd3) begin
          rem = trial[1:0] - 2'd3;
          if (i < RFL_RB_W) begin
            div3[i] = 1'b1;
          end
        end else begin
          rem = trial[1:0];
        end
      end
    end
  endfunction

  function [RFL_IQ_W-1:0] sat_m;
    input signed [K_W-ROUND_SH-1:0] value;
    begin
      if (value > $signed(
              {{(K_W - ROUND_SH - RFL_IQ_W + 1) {1'b0}}, {(RFL_IQ_W - 1) {1'b1}}}
          )) begin
        sat_m = {1'b0, {(RFL_IQ_W - 1) {1'b1}}};
      end else if (value < $signed(
              {{(K_W - ROUND_SH - RFL_IQ_W + 1) {1'b1}}, {(RFL_IQ_W - 1) {1'b0}}}
          )) begin
        sat_m = {1'b1, {(RFL_IQ_W - 1) {1'b0}}};
      end else begin
        sat_m = value[RFL_IQ_W-1:0];
      end
    end
  endfunction

  reg [STATE_W-1:0] ls_state;
  reg [RFL_RB_W-1:0] ls_first;
  reg [RFL_RB_W-1:0] scan_rb;
  reg scan_found;
  reg [CA_W-1:0] cinit_a;
  reg [PROD_W-1:0] cinit_b;
  reg [PROD_W-1:0] cinit_prod;
  reg [RFL_RB_W-1:0] rb_count;
  reg [RFL_CRB_W:0] crb_first;

  // Walk pairs and reads
  reg [RFL_RB_W-1:0] walk_rb;
  reg [RFL_SC_W-1:0] walk_sc;
  reg [1:0] walk_pair;
  reg [1:0] walk_sub;
  reg walk_pass;
  reg walk_break;
  reg [PIL_W-1:0] walk_pilot;
  reg [BITS_W-1:0] bit_buf;
  reg [BCNT_W-1:0] bit_cnt;
  reg seq_done;

  // Tag the read request
  reg rq_rx;
  reg rq_kp;
  reg rq_ca;
  reg rq_cb;
  reg rq_diff0;
  reg rq_layer0;
  reg rq_take1;
  reg rq_diff1;
  reg rq_segf;
  reg [PLACE_W-1:0] rq_place;
  reg [PIL_W-1:0] rq_pilot;

  wire [1:0] pilots_rb = che_job_type ? 2'd2 : 2'd3;
  // Ports of both layers in one CDM group share their reads: the sum over
  // k' gives the even port, the difference the odd one. Ports in two
  // groups read the pair twice, once per group.
  wire [1:0] lambda0 = che_job_port0[2:1];
  wire [1:0] lambda1 = che_job_port1[2:1];
  wire two_pass = che_job_layers && (lambda0 != lambda1);
  wire [1:0] lambda = walk_pass ? lambda1 : lambda0;
  wire rb_alloc = che_job_alloc[walk_rb];
  wire pair_last = (walk_pair == pilots_rb - 2'd1);
  wire rb_is_last = (walk_rb == che_ls_last);
  wire bits_ok = (bit_cnt >= BITS_PAIR);
  wire rq_take = che_rb_req && buf_rb_gnt;
  wire rq_free = !che_rb_req || rq_take;
  wire walking = (ls_state == ST_RUN) && !che_job_abort && bits_ok;
  wire read_fire = walking && rb_alloc && rq_free;
  wire skip_fire = walking && !rb_alloc;
  wire read_last = (walk_sub == 2'd3) && (walk_pass || !two_pass);

  // Mark the first pilot of a segment: after an RB gap, at the first RB and
  // at a PRG boundary
  wire [1:0] crb_lsb = che_job_crb0[1:0] + walk_rb[1:0];
  wire prg_bound = (che_job_prg == RFL_PRG_2RB) ? !crb_lsb[0] :
      (che_job_prg == RFL_PRG_4RB) ? (crb_lsb == 2'd0) : 1'b0;
  wire seg_first = (walk_pair == 2'd0) && (walk_break || prg_bound);
  wire pair_done = (read_fire && read_last) || skip_fire;
  wire walk_end = pair_done && pair_last && rb_is_last;

  wire seq_take = seq_out_valid && che_seq_out_ready;
  assign che_seq_out_ready = !seq_done &&
      (((ls_state == ST_RUN) && (bit_cnt <= ROOM_LIMIT)) || (ls_state == ST_DRAIN));
  assign che_seq_req_valid = (ls_state == ST_REQ);
  assign che_seq_req_cinit = {cinit_prod, che_job_nid, che_job_nscid};

  // Place the read: type 1 at 4n'+2k'+lambda, type 2 at 6n'+k'+2*lambda
  reg [3:0] pair_offset;

  always @(*) begin
    if (che_job_type) begin
      pair_offset = {walk_pair, 2'b00} + {1'b0, walk_pair, 1'b0} + {3'b000, walk_sub[0]} +
          {1'b0, lambda, 1'b0};
    end else begin
      pair_offset = {walk_pair, 2'b00} + {2'b00, walk_sub[0], 1'b0} + {2'b00, lambda};
    end
  end

  // Track the stages in flight
  reg desp_v_s1;
  reg desp_v_s2;
  reg tag_v_s1;
  reg tag_v_s2;
  reg sc_v_s1;
  reg sc_v_s2;
  reg sc_v_s3;
  reg second_pend;
  wire pipe_busy = che_rb_req || tag_v_s1 || tag_v_s2 || desp_v_s1 || desp_v_s2 || sc_v_s1 ||
      sc_v_s2 || sc_v_s3 || second_pend || che_ls_we;

  // Sequence the job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_state <= ST_IDLE;
      scan_rb <= {RFL_RB_W{1'b0}};
      scan_found <= 1'b0;
      che_ls_done <= 1'b0;
      che_ls_any <= 1'b0;
      seq_done <= 1'b0;
      bit_cnt <= {BCNT_W{1'b0}};
      walk_rb <= {RFL_RB_W{1'b0}};
      walk_pair <= 2'd0;
      walk_sub <= 2'd0;
      walk_pass <= 1'b0;
      walk_break <= 1'b0;
      che_rb_req <= 1'b0;
    end else if (srst) begin
      ls_state <= ST_IDLE;
      scan_rb <= {RFL_RB_W{1'b0}};
      scan_found <= 1'b0;
      che_ls_done <= 1'b0;
      che_ls_any <= 1'b0;
      seq_done <= 1'b0;
      bit_cnt <= {BCNT_W{1'b0}};
      walk_rb <= {RFL_RB_W{1'b0}};
      walk_pair <= 2'd0;
      walk_sub <= 2'd0;
      walk_pass <= 1'b0;
      walk_break <= 1'b0;
      che_rb_req <= 1'b0;
    end else begin
      che_ls_done <= 1'b0;
      case (ls_state)
        ST_IDLE: begin
          if (che_ls_start) begin
            ls_state <= ST_SCAN;
            scan_rb <= {RFL_RB_W{1'b0}};
            scan_found <= 1'b0;
          end
        end
        ST_SCAN: begin
          if ((scan_rb < che_job_nrb) && che_job_alloc[scan_rb]) begin
            scan_found <= 1'b1;
          end
          if (scan_rb == SCAN_END) begin
            ls_state <= ST_PREP;
          end else begin
            scan_rb <= scan_rb + 1'b1;
          end
        end
        ST_PREP: begin
          che_ls_any <= scan_found;
          if (!scan_found || che_job_abort) begin
            ls_state <= ST_IDLE;
            che_ls_done <= 1'b1;
          end else begin
            ls_state <= ST_REQ;
          end
        end
        ST_REQ: begin
          if (seq_req_ready) begin
            ls_state <= ST_RUN;
            seq_done <= 1'b0;
            bit_cnt <= {BCNT_W{1'b0}};
            walk_rb <= ls_first;
            walk_pair <= 2'd0;
            walk_sub <= 2'd0;
            walk_pass <= 1'b0;
            walk_break <= 1'b1;
          end
        end
        ST_RUN: begin
          if (walk_end || che_job_abort) begin
            ls_state <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (seq_done && !pipe_busy) begin
            ls_state <= ST_IDLE;
            che_ls_done <= 1'b1;
          end
        end
        default: ls_state <= ST_IDLE;
      endcase

      // Count sequence bits, four per pair
      if (seq_take && seq_out_last) begin
        seq_done <= 1'b1;
      end
      if (ls_state == ST_RUN) begin
        bit_cnt <= bit_cnt - (pair_done ? BITS_PAIR : 6'd0) + (seq_take ? BITS_WORD : 6'd0);
      end

      // Advance the pair walk
      if (read_fire) begin
        walk_sub <= walk_sub + 1'b1;
        if (walk_sub == 2'd3) begin
          walk_pass <= two_pass && !walk_pass;
        end
      end
      if (skip_fire) begin
        walk_break <= 1'b1;
      end else if (pair_done) begin
        walk_break <= 1'b0;
      end
      if (pair_done) begin
        if (pair_last) begin
          walk_pair <= 2'd0;
          walk_rb   <= walk_rb + 1'b1;
        end else begin
          walk_pair <= walk_pair + 1'b1;
        end
      end

      // Hold the read until granted
      if (read_fire) begin
        che_rb_req <= 1'b1;
      end else if (rq_take) begin
        che_rb_req <= 1'b0;
      end
    end
  end

  // Scan the allocation, form c_init
  always @(posedge clk) begin
    if (che_ls_start) begin
      cinit_a <= {che_job_slot, 4'b0000} - {3'b000, che_job_slot, 1'b0} +
          {{(CA_W - RFL_SYM_W) {1'b0}}, che_job_sym} + 1'b1;
      cinit_b <= {che_job_nid[PROD_W-2:0], 1'b1};
      cinit_prod <= {PROD_W{1'b0}};
    end else if (ls_state == ST_SCAN) begin
      if ((scan_rb < che_job_nrb) && che_job_alloc[scan_rb]) begin
        if (!scan_found) begin
          ls_first <= scan_rb;
        end
        che_ls_last <= scan_rb;
      end
      if (scan_rb < CINIT_STEPS) begin
        if (cinit_a[scan_rb[3:0]]) begin
          cinit_prod <= cinit_prod + cinit_b;
        end
        cinit_b <= {cinit_b[PROD_W-2:0], 1'b0};
      end
    end
    if (ls_state == ST_PREP) begin
      rb_count  <= che_ls_last - ls_first + 1'b1;
      crb_first <= {1'b0, che_job_crb0} + {{(RFL_CRB_W - RFL_RB_W + 1) {1'b0}}, ls_first};
    end
  end

  // Request 12 bits per RB (type 1) or 8 (type 2)
  wire [START_W-1:0] crb_wide = {{(START_W - RFL_CRB_W - 1) {1'b0}}, crb_first};
  wire [RFL_RB_W-1:0] words_t1 = {1'b0, rb_count[RFL_RB_W-1:1]} + {{(RFL_RB_W - 1) {1'b0}}, rb_count[0]};

  always @(*) begin
    if (che_job_type) begin
      che_seq_req_start = crb_wide << 3;
      che_seq_req_words = div3({1'b0, rb_count} + 8'd2);
    end else begin
      che_seq_req_start = (crb_wide << 3) + (crb_wide << 2);
      che_seq_req_words = words_t1[WORDS_W-1:0];
    end
  end

  // Append words above the kept bits
  wire [BITS_W-1:0] bits_kept = pair_done ? (bit_buf >> BITS_PAIR) : bit_buf;
  wire [BCNT_W-1:0] cnt_kept = pair_done ? bit_cnt - BITS_PAIR : bit_cnt;

  always @(posedge clk) begin
    if (ls_state == ST_REQ) begin
      bit_buf <= {BITS_W{1'b0}};
      walk_sc <= {ls_first, 3'b000} + {1'b0, ls_first, 2'b00};
      walk_pilot <= {PIL_W{1'b0}};
    end else if (ls_state == ST_RUN) begin
      if (seq_take) begin
        bit_buf <= bits_kept | ({{(BITS_W - WORD_W) {1'b0}}, seq_out_data} << cnt_kept);
      end else begin
        bit_buf <= bits_kept;
      end
      if (pair_done && pair_last) begin
        walk_sc <= walk_sc + 11'd12;
      end
      if (pair_done && rb_alloc) begin
        walk_pilot <= walk_pilot + 1'b1;
      end
    end
  end

  // Load the read request
  always @(posedge clk) begin
    if (read_fire) begin
      che_rb_slot <= che_job_bslot;
      che_rb_ant <= walk_sub[1];
      che_rb_sc <= walk_sc + {{(RFL_SC_W - 4) {1'b0}}, pair_offset};
      rq_rx <= walk_sub[1];
      rq_kp <= walk_sub[0];
      rq_ca <= walk_sub[0] ? bit_buf[2] : bit_buf[0];
      rq_cb <= walk_sub[0] ? bit_buf[3] : bit_buf[1];
      rq_diff0 <= walk_pass ? che_job_port1[0] : che_job_port0[0];
      rq_layer0 <= walk_pass;
      rq_take1 <= che_job_layers && !two_pass;
      rq_diff1 <= che_job_port1[0];
      rq_segf <= seg_first;
      rq_place <= {walk_rb, walk_pair};
      rq_pilot <= walk_pilot;
    end
  end

  // Delay tags by the read latency
  reg tag_rx_s1;
  reg tag_kp_s1;
  reg tag_ca_s1;
  reg tag_cb_s1;
  reg tag_diff0_s1;
  reg tag_layer0_s1;
  reg tag_take1_s1;
  reg tag_diff1_s1;
  reg [PIL_W-1:0] tag_pilot_s1;
  reg tag_segf_s1;
  reg [PLACE_W-1:0] tag_place_s1;
  reg tag_rx_s2;
  reg tag_kp_s2;
  reg tag_ca_s2;
  reg tag_cb_s2;
  reg tag_diff0_s2;
  reg tag_layer0_s2;
  reg tag_take1_s2;
  reg tag_diff1_s2;
  reg [PIL_W-1:0] tag_pilot_s2;
  reg tag_segf_s2;
  reg [PLACE_W-1:0] tag_place_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_v_s1 <= 1'b0;
      tag_v_s2 <= 1'b0;
    end else if (srst) begin
      tag_v_s1 <= 1'b0;
      tag_v_s2 <= 1'b0;
    end else begin
      tag_v_s1 <= rq_take;
      tag_v_s2 <= tag_v_s1;
    end
  end

  always @(posedge clk) begin
    tag_rx_s1 <= rq_rx;
    tag_kp_s1 <= rq_kp;
    tag_ca_s1 <= rq_ca;
    tag_cb_s1 <= rq_cb;
    tag_diff0_s1 <= rq_diff0;
    tag_layer0_s1 <= rq_layer0;
    tag_take1_s1 <= rq_take1;
    tag_diff1_s1 <= rq_diff1;
    tag_pilot_s1 <= rq_pilot;
    tag_segf_s1 <= rq_segf;
    tag_place_s1 <= rq_place;
    tag_rx_s2 <= tag_rx_s1;
    tag_kp_s2 <= tag_kp_s1;
    tag_ca_s2 <= tag_ca_s1;
    tag_cb_s2 <= tag_cb_s1;
    tag_diff0_s2 <= tag_diff0_s1;
    tag_layer0_s2 <= tag_layer0_s1;
    tag_take1_s2 <= tag_take1_s1;
    tag_diff1_s2 <= tag_diff1_s1;
    tag_pilot_s2 <= tag_pilot_s1;
    tag_segf_s2 <= tag_segf_s1;
    tag_place_s2 <= tag_place_s1;
  end

  // Descramble: conj(r)*y*sqrt(2) = s_a*((yI + ab*yQ) + j(yQ - ab*yI))
  wire signed [RFL_IQ_W-1:0] y_i = buf_rb_rdata[RFL_IQ_W-1:0];
  wire signed [RFL_IQ_W-1:0] y_q = buf_rb_rdata[RFL_CPLX_W-1:RFL_IQ_W];
  wire sign_ab = tag_ca_s2 ^ tag_cb_s2;

  reg signed [U_W-1:0] desp_re_s1;
  reg signed [U_W-1:0] desp_im_s1;
  reg desp_neg_s1;
  reg desp_kp_s1;
  reg desp_rx_s1;
  reg desp_diff0_s1;
  reg desp_layer0_s1;
  reg desp_take1_s1;
  reg desp_diff1_s1;
  reg [PIL_W-1:0] desp_pilot_s1;
  reg desp_segf_s1;
  reg [PLACE_W-1:0] desp_place_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desp_v_s1 <= 1'b0;
    end else if (srst) begin
      desp_v_s1 <= 1'b0;
    end else begin
      desp_v_s1 <= buf_rb_rvalid;
    end
  end

  always @(posedge clk) begin
    if (buf_rb_rvalid) begin
      desp_re_s1 <= sign_ab ? y_i - y_q : y_i + y_q;
      desp_im_s1 <= sign_ab ? y_q + y_i : y_q - y_i;
      desp_neg_s1 <= tag_ca_s2;
      desp_kp_s1 <= tag_kp_s2;
      desp_rx_s1 <= tag_rx_s2;
      desp_diff0_s1 <= tag_diff0_s2;
      desp_layer0_s1 <= tag_layer0_s2;
      desp_take1_s1 <= tag_take1_s2;
      desp_diff1_s1 <= tag_diff1_s2;
      desp_pilot_s1 <= tag_pilot_s2;
      desp_segf_s1 <= tag_segf_s2;
      desp_place_s1 <= tag_place_s2;
    end
  end

  // Sum and difference of the two REs of a pair, one per OCC
  reg signed [S_W-1:0] sum_re_s2;
  reg signed [S_W-1:0] sum_im_s2;
  reg signed [S_W-1:0] dif_re_s2;
  reg signed [S_W-1:0] dif_im_s2;
  reg desp_rx_s2;
  reg desp_diff0_s2;
  reg desp_layer0_s2;
  reg desp_take1_s2;
  reg desp_diff1_s2;
  reg [PIL_W-1:0] desp_pilot_s2;
  reg desp_segf_s2;
  reg [PLACE_W-1:0] desp_place_s2;

  wire signed [S_W-1:0] term_re = desp_neg_s1 ? -{{2{desp_re_s1[U_W-1]}}, desp_re_s1} :
      {{2{desp_re_s1[U_W-1]}}, desp_re_s1};
  wire signed [S_W-1:0] term_im = desp_neg_s1 ? -{{2{desp_im_s1[U_W-1]}}, desp_im_s1} :
      {{2{desp_im_s1[U_W-1]}}, desp_im_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desp_v_s2 <= 1'b0;
    end else if (srst) begin
      desp_v_s2 <= 1'b0;
    end else begin
      desp_v_s2 <= desp_v_s1 && desp_kp_s1;
    end
  end

  always @(posedge clk) begin
    if (desp_v_s1) begin
      if (desp_kp_s1) begin
        sum_re_s2 <= sum_re_s2 + term_re;
        sum_im_s2 <= sum_im_s2 + term_im;
        dif_re_s2 <= sum_re_s2 - term_re;
        dif_im_s2 <= sum_im_s2 - term_im;
      end else begin
        sum_re_s2 <= term_re;
        sum_im_s2 <= term_im;
      end
      desp_rx_s2 <= desp_rx_s1;
      desp_diff0_s2 <= desp_diff0_s1;
      desp_layer0_s2 <= desp_layer0_s1;
      desp_take1_s2 <= desp_take1_s1;
      desp_diff1_s2 <= desp_diff1_s1;
      desp_pilot_s2 <= desp_pilot_s1;
      desp_segf_s2 <= desp_segf_s1;
      desp_place_s2 <= desp_place_s1;
    end
  end

  // Pick the OCC of each layer taken from this read
  wire signed [S_W-1:0] pick0_re = desp_diff0_s2 ? dif_re_s2 : sum_re_s2;
  wire signed [S_W-1:0] pick0_im = desp_diff0_s2 ? dif_im_s2 : sum_im_s2;
  wire signed [S_W-1:0] pick1_re = desp_diff1_s2 ? dif_re_s2 : sum_re_s2;
  wire signed [S_W-1:0] pick1_im = desp_diff1_s2 ? dif_im_s2 : sum_im_s2;

  // Remove the power offset: m = K*S/4 with K = 1/sqrt(2), 1 or sqrt(2/3)
  // and the rest of 1/sqrt(2n) in the block exponent
  wire [4*S_W-1:0] sc_in = {pick1_im, pick1_re, pick0_im, pick0_re};
  wire [4*RFL_IQ_W-1:0] sc_out;

  // Select 256 K as a narrow operand
  reg [8:0] k_scaled;

  always @(*) begin
    case (che_job_cdm)
      CDM_ONE: k_scaled = 9'd181;
      CDM_TWO: k_scaled = 9'd256;
      default: k_scaled = 9'd209;
    endcase
  end

  genvar gv;
  generate
    for (gv = 0; gv < 4; gv = gv + 1) begin : g_scale
      reg signed [K_W-1:0] sc_p_s1;
      reg signed [K_W-ROUND_SH-1:0] sc_r_s2;
      reg signed [K_W-ROUND_SH-1:0] sc_s3;

      wire signed [S_W-1:0] value = sc_in[gv*S_W+:S_W];
      wire signed [K_W-1:0] half_lsb = 24'sd512;
      // Bits below the pilot LSB are dropped once the rounding half is added
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [K_W-1:0] sc_sum = sc_p_s1 + half_lsb;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (desp_v_s2) begin
          sc_p_s1 <= value * $signed({1'b0, k_scaled});
        end
        if (sc_v_s1) begin
          sc_r_s2 <= sc_sum[K_W-1:ROUND_SH];
        end
        if (sc_v_s2) begin
          sc_s3 <= sc_r_s2;
        end
      end

      assign sc_out[gv*RFL_IQ_W+:RFL_IQ_W] = sat_m(sc_s3);
    end
  endgenerate

  reg sc_rx_s1;
  reg sc_rx_s2;
  reg sc_rx_s3;
  reg sc_layer0_s1;
  reg sc_layer0_s2;
  reg sc_layer0_s3;
  reg sc_take1_s1;
  reg sc_take1_s2;
  reg sc_take1_s3;
  reg [PIL_W-1:0] sc_pilot_s1;
  reg sc_segf_s1;
  reg [PLACE_W-1:0] sc_place_s1;
  reg [PIL_W-1:0] sc_pilot_s2;
  reg sc_segf_s2;
  reg [PLACE_W-1:0] sc_place_s2;
  reg [PIL_W-1:0] sc_pilot_s3;
  reg sc_segf_s3;
  reg [PLACE_W-1:0] sc_place_s3;
  reg [RFL_EST_AW-1:0] second_addr;
  reg [RFL_CPLX_W-1:0] second_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_v_s1 <= 1'b0;
      sc_v_s2 <= 1'b0;
      sc_v_s3 <= 1'b0;
      second_pend <= 1'b0;
      che_ls_we <= 1'b0;
    end else if (srst) begin
      sc_v_s1 <= 1'b0;
      sc_v_s2 <= 1'b0;
      sc_v_s3 <= 1'b0;
      second_pend <= 1'b0;
      che_ls_we <= 1'b0;
    end else begin
      sc_v_s1 <= desp_v_s2;
      sc_v_s2 <= sc_v_s1;
      sc_v_s3 <= sc_v_s2;
      second_pend <= sc_v_s3 && sc_take1_s3;
      che_ls_we <= sc_v_s3 || second_pend;
    end
  end

  always @(posedge clk) begin
    if (desp_v_s2) begin
      sc_rx_s1 <= desp_rx_s2;
      sc_layer0_s1 <= desp_layer0_s2;
      sc_take1_s1 <= desp_take1_s2;
      sc_pilot_s1 <= desp_pilot_s2;
      sc_segf_s1 <= desp_segf_s2;
      sc_place_s1 <= desp_place_s2;
    end
    if (sc_v_s1) begin
      sc_rx_s2 <= sc_rx_s1;
      sc_layer0_s2 <= sc_layer0_s1;
      sc_take1_s2 <= sc_take1_s1;
      sc_pilot_s2 <= sc_pilot_s1;
      sc_segf_s2 <= sc_segf_s1;
      sc_place_s2 <= sc_place_s1;
    end
    if (sc_v_s2) begin
      sc_rx_s3 <= sc_rx_s2;
      sc_layer0_s3 <= sc_layer0_s2;
      sc_take1_s3 <= sc_take1_s2;
      sc_pilot_s3 <= sc_pilot_s2;
      sc_segf_s3 <= sc_segf_s2;
      sc_place_s3 <= sc_place_s2;
    end
  end

  // Write the first layer's pilot, then the second one a cycle later. A
  // pair's results are at least two cycles apart, so the second write never
  // meets the next first one.
  reg [RFL_EST_AW-1:0] base_first;
  reg [RFL_EST_AW-1:0] base_second;

  always @(*) begin
    case ({
      sc_rx_s3, sc_layer0_s3
    })
      2'b00:   base_first = BASE_RX0_L0;
      2'b01:   base_first = BASE_RX0_L1;
      2'b10:   base_first = BASE_RX1_L0;
      default: base_first = BASE_RX1_L1;
    endcase
    base_second = sc_rx_s3 ? BASE_RX1_L1 : BASE_RX0_L1;
  end

  wire [RFL_EST_AW-1:0] pilot_wide = {{(RFL_EST_AW - PIL_W) {1'b0}}, sc_pilot_s3};

  always @(posedge clk) begin
    if (sc_v_s3) begin
      che_ls_addr <= base_first + pilot_wide;
      che_ls_wdata <= sc_out[0+:2*RFL_IQ_W];
      che_ls_trk_value <= {sc_rx_s3, sc_layer0_s3};
      che_ls_trk_segf <= sc_segf_s3;
      che_ls_trk_place <= sc_place_s3;
      second_addr <= base_second + pilot_wide;
      second_data <= sc_out[2*RFL_IQ_W+:2*RFL_IQ_W];
    end else if (second_pend) begin
      che_ls_addr <= second_addr;
      che_ls_wdata <= second_data;
      che_ls_trk_value[0] <= 1'b1;
    end
  end

endmodule
