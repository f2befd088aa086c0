// Smoothing pass over the pilots of one DMRS symbol

module rfl_chest_smooth (
    clk,
    rst_n,
    srst,
    che_sm_start,
    che_job_alloc,
    che_job_crb_lsb,
    che_job_prg,
    che_job_type,
    che_job_layers,
    che_job_lambda0,
    che_job_lambda1,
    che_job_rbg,
    che_job_wint,
    che_job_wleft,
    che_job_wright,
    che_job_set,
    che_job_abort,
    che_ls_last,
    che_sm_req_valid,
    che_fir_sm_ready,
    che_sm_req_set,
    che_sm_req_start,
    che_sm_req_taps,
    che_sm_req_coef,
    che_sm_req_self,
    che_sm_req_mask,
    che_sm_req_group,
    che_sm_req_rbend,
    che_sm_req_class,
    che_fir_cov_valid,
    che_nz_rb_done,
    che_nz_done,
    che_sm_close,
    che_sm_done
);

  `include "rfl_defs.vh"

  localparam integer PIL_W = 9;
  localparam integer TAPS_W = 4;
  localparam integer TAP_W = 3;
  localparam integer GRP_W = 6;
  localparam integer BACK_W = 3;
  localparam integer SEL_W = 2;
  localparam integer OUT_W = 4;
  localparam integer CREDIT_W = 2;
  localparam integer PAD_W = RFL_RB_MAX + 4;

  localparam [SEL_W-1:0] SEL_LEFT = 2'd1;
  localparam [SEL_W-1:0] SEL_RIGHT = 2'd2;
  localparam [CREDIT_W-1:0] RB_CREDITS = 2'd2;
  localparam [CREDIT_W-1:0] GROUP_CREDITS = 2'd1;
  localparam [CREDIT_W-1:0] CLOSE_CREDITS = 2'd2;

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_WALK = 3'd1;
  localparam [STATE_W-1:0] ST_SEG = 3'd2;
  localparam [STATE_W-1:0] ST_ISSUE = 3'd3;
  localparam [STATE_W-1:0] ST_FINISH = 3'd4;
  localparam [STATE_W-1:0] ST_WAIT = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire che_sm_start;
  input wire [RFL_RB_MAX-1:0] che_job_alloc;
  input wire [1:0] che_job_crb_lsb;
  input wire [1:0] che_job_prg;
  input wire che_job_type;
  input wire che_job_layers;
  input wire [1:0] che_job_lambda0;
  input wire [1:0] che_job_lambda1;
  input wire [RFL_D_RBG_W-1:0] che_job_rbg;
  input wire [RFL_WSET_W-1:0] che_job_wint;
  input wire [RFL_WSET_W-1:0] che_job_wleft;
  input wire [RFL_WSET_W-1:0] che_job_wright;
  input wire che_job_set;
  input wire che_job_abort;
  input wire [RFL_RB_W-1:0] che_ls_last;
  output wire che_sm_req_valid;
  input wire che_fir_sm_ready;
  output wire che_sm_req_set;
  output wire [PIL_W-1:0] che_sm_req_start;
  output wire [TAPS_W-1:0] che_sm_req_taps;
  output wire [RFL_WCOEF_AW-1:0] che_sm_req_coef;
  output wire [TAP_W-1:0] che_sm_req_self;
  output wire [1:0] che_sm_req_mask;
  output wire [GRP_W-1:0] che_sm_req_group;
  output wire che_sm_req_rbend;
  output wire [SEL_W-1:0] che_sm_req_class;
  input wire che_fir_cov_valid;
  input wire che_nz_rb_done;
  input wire che_nz_done;
  output reg che_sm_close;
  output reg che_sm_done;

  reg [STATE_W-1:0] sm_state;
  reg [RFL_RB_W-1:0] sm_rb;
  reg [GRP_W-1:0] sm_group;
  reg [RFL_D_RBG_W-1:0] sm_group_pos;
  reg [PIL_W-1:0] sm_pilot;
  reg [1:0] sm_pair;
  reg sm_sub;
  reg [SEL_W-1:0] sm_sel;
  reg [CREDIT_W-1:0] sm_rb_credits;
  reg [BACK_W-1:0] sm_back;
  reg [TAPS_W-1:0] sm_taps;
  reg [RFL_WSET_W-1:0] sm_wset;
  reg sm_has_group;
  reg [GRP_W-1:0] sm_last_group;
  reg [OUT_W-1:0] sm_outstanding;
  reg [CREDIT_W-1:0] sm_credits;

  // Pick neighbouring RBs
  wire [PAD_W-1:0] alloc_pad = {2'b00, che_job_alloc, 2'b00};
  wire [1:0] near_below = alloc_pad[sm_rb+:2];
  wire [1:0] near_above = alloc_pad[sm_rb+3+:2];
  wire [1:0] crb_lsb = che_job_crb_lsb + sm_rb[1:0];
  wire [BACK_W-1:0] seg_back;
  wire [TAPS_W-1:0] seg_taps;
  wire [SEL_W-1:0] seg_sel;

  rfl_chest_seg u_seg (
      .seg_type    (che_job_type),
      .seg_prg     (che_job_prg),
      .seg_crb_lsb (crb_lsb),
      .seg_alloc   ({near_above, near_below}),
      .che_seg_back(seg_back),
      .che_seg_taps(seg_taps),
      .che_seg_sel (seg_sel)
  );

  wire [1:0] pilots_rb = che_job_type ? 2'd2 : 2'd3;
  wire pair_last = (sm_pair == pilots_rb - 2'd1);
  wire rb_past = (sm_rb > che_ls_last);

  // Ports of two layers in two CDM groups sit at different subcarriers, so
  // each pilot takes one request per layer, each with its own row
  wire two_pass = che_job_layers && (che_job_lambda0 != che_job_lambda1);
  wire req_last = !two_pass || sm_sub;
  wire rb_start = (sm_pair == 2'd0) && !sm_sub;
  wire new_group = sm_has_group && (sm_group != sm_last_group) && rb_start;
  // A new group waits until every closed group is written, so the noise
  // unit's scaling step is idle when the group closes. The final close may
  // meet one closed group still waiting, because an aborted pass can leave
  // that group's push behind an RB that only the close completes.
  wire credit_ok = (sm_credits != GROUP_CREDITS);
  wire close_credit_ok = (sm_credits != CLOSE_CREDITS);
  wire rb_credit_ok = (sm_rb_credits != RB_CREDITS);
  wire issue_ok = (sm_state == ST_ISSUE) && !che_job_abort && (credit_ok || !new_group) &&
      (rb_credit_ok || !rb_start);
  wire issue_take = issue_ok && che_fir_sm_ready;
  wire close_now = (sm_state == ST_FINISH) && (sm_outstanding == {OUT_W{1'b0}}) && sm_has_group &&
      close_credit_ok;

  // Place the pilot: type 1 at 4n'+lambda, type 2 at 6n'+2*lambda
  wire [1:0] lambda = sm_sub ? che_job_lambda1 : che_job_lambda0;
  wire [3:0] pos = che_job_type ? ({sm_pair, 2'b00} + {1'b0, sm_pair, 1'b0} + {1'b0, lambda, 1'b0}) :
      ({sm_pair, 2'b00} + {2'b00, lambda});
  wire [1:0] req_mask = two_pass ? (sm_sub ? 2'b10 : 2'b01) : (che_job_layers ? 2'b11 : 2'b01);
  wire [OUT_W-1:0] req_ops = {
    {(OUT_W - 2) {1'b0}}, req_mask[0] && req_mask[1], req_mask[0] ^ req_mask[1]
  };

  assign che_sm_req_valid = issue_ok;
  assign che_sm_req_set = che_job_set;
  assign che_sm_req_start = sm_pilot - {{(PIL_W - BACK_W) {1'b0}}, sm_back};
  assign che_sm_req_taps = sm_taps;
  assign che_sm_req_coef = {sm_wset, 6'b000000} + {1'b0, sm_wset, 5'b00000} + {3'b000, pos, 3'b000};
  assign che_sm_req_self = sm_back + {1'b0, sm_pair};
  assign che_sm_req_mask = req_mask;
  assign che_sm_req_group = sm_group;
  assign che_sm_req_rbend = pair_last && req_last;
  assign che_sm_req_class = sm_sel;

  // Walk RBs and issue one request per pilot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm_state <= ST_IDLE;
      sm_rb <= {RFL_RB_W{1'b0}};
      sm_group <= {GRP_W{1'b0}};
      sm_group_pos <= {RFL_D_RBG_W{1'b0}};
      sm_pilot <= {PIL_W{1'b0}};
      sm_pair <= 2'd0;
      sm_sub <= 1'b0;
      sm_has_group <= 1'b0;
      sm_outstanding <= {OUT_W{1'b0}};
      sm_credits <= {CREDIT_W{1'b0}};
      sm_rb_credits <= {CREDIT_W{1'b0}};
      che_sm_close <= 1'b0;
      che_sm_done <= 1'b0;
    end else if (srst) begin
      sm_state <= ST_IDLE;
      sm_rb <= {RFL_RB_W{1'b0}};
      sm_group <= {GRP_W{1'b0}};
      sm_group_pos <= {RFL_D_RBG_W{1'b0}};
      sm_pilot <= {PIL_W{1'b0}};
      sm_pair <= 2'd0;
      sm_sub <= 1'b0;
      sm_has_group <= 1'b0;
      sm_outstanding <= {OUT_W{1'b0}};
      sm_credits <= {CREDIT_W{1'b0}};
      sm_rb_credits <= {CREDIT_W{1'b0}};
      che_sm_close <= 1'b0;
      che_sm_done <= 1'b0;
    end else begin
      che_sm_close <= close_now;
      che_sm_done <= 1'b0;
      sm_outstanding <= sm_outstanding + (issue_take ? req_ops : {OUT_W{1'b0}}) -
          (che_fir_cov_valid ? 4'd1 : 4'd0);
      sm_rb_credits <= sm_rb_credits + ((issue_take && rb_start) ? 2'd1 : 2'd0) -
          (che_nz_rb_done ? 2'd1 : 2'd0);
      sm_credits <= sm_credits + ((issue_take && new_group) || close_now ? 2'd1 : 2'd0) -
          (che_nz_done ? 2'd1 : 2'd0);
      case (sm_state)
        ST_IDLE: begin
          if (che_sm_start) begin
            sm_state <= ST_WALK;
            sm_rb <= {RFL_RB_W{1'b0}};
            sm_group <= {GRP_W{1'b0}};
            sm_group_pos <= {RFL_D_RBG_W{1'b0}};
            sm_pilot <= {PIL_W{1'b0}};
            sm_pair <= 2'd0;
            sm_sub <= 1'b0;
            sm_has_group <= 1'b0;
          end
        end
        ST_WALK: begin
          if (rb_past || che_job_abort) begin
            sm_state <= ST_FINISH;
          end else if (che_job_alloc[sm_rb]) begin
            sm_state <= ST_SEG;
          end else begin
            sm_rb <= sm_rb + 1'b1;
            if (sm_group_pos == che_job_rbg - 1'b1) begin
              sm_group_pos <= {RFL_D_RBG_W{1'b0}};
              sm_group <= sm_group + 1'b1;
            end else begin
              sm_group_pos <= sm_group_pos + 1'b1;
            end
          end
        end
        ST_SEG:  sm_state <= ST_ISSUE;
        ST_ISSUE: begin
          if (che_job_abort) begin
            sm_state <= ST_FINISH;
          end else if (issue_take) begin
            sm_has_group <= 1'b1;
            sm_sub <= !req_last;
            if (req_last && pair_last) begin
              sm_pair <= 2'd0;
              sm_pilot <= sm_pilot + {{(PIL_W - 2) {1'b0}}, pilots_rb};
              sm_rb <= sm_rb + 1'b1;
              if (sm_group_pos == che_job_rbg - 1'b1) begin
                sm_group_pos <= {RFL_D_RBG_W{1'b0}};
                sm_group <= sm_group + 1'b1;
              end else begin
                sm_group_pos <= sm_group_pos + 1'b1;
              end
              sm_state <= ST_WALK;
            end else if (req_last) begin
              sm_pair <= sm_pair + 1'b1;
            end
          end
        end
        ST_FINISH: begin
          if (sm_outstanding == {OUT_W{1'b0}} && (!sm_has_group || close_credit_ok)) begin
            sm_state <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (sm_credits == {CREDIT_W{1'b0}}) begin
            sm_state <= ST_IDLE;
            che_sm_done <= 1'b1;
          end
        end
        default: sm_state <= ST_IDLE;
      endcase
    end
  end

  // Latch the RB's window
  always @(posedge clk) begin
    if (sm_state == ST_SEG) begin
      sm_back <= seg_back;
      sm_taps <= seg_taps;
      case (seg_sel)
        SEL_LEFT:  sm_wset <= che_job_wleft;
        SEL_RIGHT: sm_wset <= che_job_wright;
        default:   sm_wset <= che_job_wint;
      endcase
      sm_sel <= seg_sel;
    end
    if (issue_take) begin
      sm_last_group <= sm_group;
    end
  end

endmodule
