// CORESET read order

module rfl_chest_pdcch_walk (
    clk,
    rst_n,
    srst,
    pdc_walk_load,
    pdc_walk_full,
    pdc_walk_rb0,
    pdc_walk_nrb,
    pdc_walk_bundle,
    pdc_walk_gran,
    pdc_walk_step,
    pdc_walk_valid,
    pdc_walk_sc,
    pdc_walk_pilot,
    pdc_walk_j,
    pdc_walk_kp,
    pdc_walk_rb_first,
    pdc_walk_prev_ok,
    pdc_walk_next_ok,
    pdc_walk_last,
    pdc_walk_word,
    pdc_walk_pos
);

  `include "rfl_defs.vh"

  localparam integer STEP_W = 4;
  localparam integer J_W = 4;
  localparam integer WORD_W = 5;
  localparam integer POS_W = 4;
  localparam [STEP_W-1:0] STEP_P1 = 4'd0;
  localparam [STEP_W-1:0] STEP_P5 = 4'd2;
  localparam [STEP_W-1:0] STEP_P9 = 4'd6;
  localparam [STEP_W-1:0] STEP_D8 = 4'd9;
  localparam [STEP_W-1:0] STEP_AHEAD = 4'd10;
  localparam [STEP_W-1:0] STEP_D10 = 4'd11;
  localparam [STEP_W-1:0] STEP_D11 = 4'd12;
  localparam [STEP_W-1:0] STEP_RB = 4'd1;
  localparam [STEP_W-1:0] STEP_P9_PASS1 = 4'd2;
  localparam [POS_W-1:0] POS_LAST = 4'd11;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire pdc_walk_load;
  input wire pdc_walk_full;
  input wire [RFL_RB_W-1:0] pdc_walk_rb0;
  input wire [RFL_RB_W-1:0] pdc_walk_nrb;
  input wire [RFL_PDC_BUNDLE_W-1:0] pdc_walk_bundle;
  input wire pdc_walk_gran;
  input wire pdc_walk_step;
  output reg pdc_walk_valid;
  output wire [RFL_SC_W-1:0] pdc_walk_sc;
  output wire pdc_walk_pilot;
  output reg [J_W-1:0] pdc_walk_j;
  output reg [1:0] pdc_walk_kp;
  output wire pdc_walk_rb_first;
  output wire pdc_walk_prev_ok;
  output wire pdc_walk_next_ok;
  output wire pdc_walk_last;
  output reg [WORD_W-1:0] pdc_walk_word;
  output reg [POS_W-1:0] pdc_walk_pos;

  reg full;
  reg [RFL_RB_W-1:0] nrb;
  reg [RFL_RB_W-1:0] width;
  reg gran;
  reg [RFL_RB_W-1:0] rb;
  reg [RFL_RB_W-1:0] rb_in_seg;
  reg [RFL_SC_W-1:0] base;
  reg [STEP_W-1:0] step;

  // Bundle width in RBs
  reg [RFL_RB_W-1:0] bundle_rbs;
  always @(*) begin
    case (pdc_walk_bundle)
      RFL_PDC_BUNDLE_1RB: bundle_rbs = 7'd1;
      RFL_PDC_BUNDLE_2RB: bundle_rbs = 7'd2;
      RFL_PDC_BUNDLE_3RB: bundle_rbs = 7'd3;
      default: bundle_rbs = 7'd6;
    endcase
  end

  // Position in the CORESET and in its segment
  wire rb_last = (rb == nrb - 1'b1);
  wire seg_first = gran ? (rb == {RFL_RB_W{1'b0}}) : (rb_in_seg == {RFL_RB_W{1'b0}});
  wire seg_last = rb_last || (!gran && (rb_in_seg == width - 1'b1));

  // Subcarrier within the RB of each step, and the pilot's k'. Pass 2
  // reads pilot 1 of the first RB, then per RB the data REs with pilot 5,
  // pilot 9 and pilot 1 of the next RB each read just ahead of the first
  // data RE that needs it, in the gaps between data reads.
  always @(*) begin
    pdc_walk_kp = 2'd0;
    if (!full) begin
      pdc_walk_j  = {step[1:0], 2'b01};
      pdc_walk_kp = step[1:0];
    end else begin
      case (step)
        STEP_P1: pdc_walk_j = 4'd1;
        4'd1: pdc_walk_j = 4'd0;
        STEP_P5: pdc_walk_j = 4'd5;
        4'd3: pdc_walk_j = 4'd2;
        4'd4: pdc_walk_j = 4'd3;
        4'd5: pdc_walk_j = 4'd4;
        STEP_P9: pdc_walk_j = 4'd9;
        4'd7: pdc_walk_j = 4'd6;
        4'd8: pdc_walk_j = 4'd7;
        STEP_D8: pdc_walk_j = 4'd8;
        STEP_AHEAD: pdc_walk_j = 4'd1;
        STEP_D10: pdc_walk_j = 4'd10;
        default: pdc_walk_j = 4'd11;
      endcase
      case (step)
        STEP_P5: pdc_walk_kp = 2'd1;
        STEP_P9: pdc_walk_kp = 2'd2;
        default: pdc_walk_kp = 2'd0;
      endcase
    end
  end

  assign pdc_walk_pilot = !full || (step == STEP_P1) || (step == STEP_P5) || (step == STEP_P9)
      || (step == STEP_AHEAD);
  wire ahead = full && (step == STEP_AHEAD);
  assign pdc_walk_sc = base + {{(RFL_SC_W - J_W) {1'b0}}, pdc_walk_j} + (ahead ? 11'd12 : 11'd0);
  assign pdc_walk_rb_first = seg_first;
  assign pdc_walk_prev_ok = !seg_first;
  assign pdc_walk_next_ok = !seg_last;
  assign pdc_walk_last = rb_last && (full ? (step == STEP_D11) : (step == STEP_P9_PASS1));

  // Step to the next read
  reg [STEP_W-1:0] step_next;
  always @(*) begin
    if (!full) begin
      step_next = (step == STEP_P9_PASS1) ? STEP_P1 : step + 1'b1;
    end else if (step == STEP_D8) begin
      step_next = rb_last ? STEP_D10 : STEP_AHEAD;
    end else if (step == STEP_D11) begin
      step_next = STEP_RB;
    end else begin
      step_next = step + 1'b1;
    end
  end
  wire rb_wrap = full ? (step == STEP_D11) : (step == STEP_P9_PASS1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pdc_walk_valid <= 1'b0;
      full <= 1'b0;
      nrb <= {RFL_RB_W{1'b0}};
      width <= {RFL_RB_W{1'b0}};
      gran <= 1'b0;
      rb <= {RFL_RB_W{1'b0}};
      rb_in_seg <= {RFL_RB_W{1'b0}};
      base <= {RFL_SC_W{1'b0}};
      step <= STEP_P1;
      pdc_walk_word <= {WORD_W{1'b0}};
      pdc_walk_pos <= {POS_W{1'b0}};
    end else if (srst) begin
      pdc_walk_valid <= 1'b0;
      step <= STEP_P1;
    end else if (pdc_walk_load) begin
      pdc_walk_valid <= 1'b1;
      full <= pdc_walk_full;
      nrb <= pdc_walk_nrb;
      width <= bundle_rbs;
      gran <= pdc_walk_gran;
      rb <= {RFL_RB_W{1'b0}};
      rb_in_seg <= {RFL_RB_W{1'b0}};
      base <= {pdc_walk_rb0, 3'b000} + {1'b0, pdc_walk_rb0, 2'b00};
      step <= STEP_P1;
      pdc_walk_word <= {WORD_W{1'b0}};
      pdc_walk_pos <= {POS_W{1'b0}};
    end else if (pdc_walk_step && pdc_walk_valid) begin
      step <= step_next;
      if (pdc_walk_last) begin
        pdc_walk_valid <= 1'b0;
      end
      if (rb_wrap) begin
        rb <= rb + 1'b1;
        base <= base + 11'd12;
        rb_in_seg <= seg_last ? {RFL_RB_W{1'b0}} : rb_in_seg + 1'b1;
      end

      // Pilots come in ascending order, two sequence bits each
      if (pdc_walk_pilot) begin
        if (pdc_walk_pos == POS_LAST) begin
          pdc_walk_pos  <= {POS_W{1'b0}};
          pdc_walk_word <= pdc_walk_word + 1'b1;
        end else begin
          pdc_walk_pos <= pdc_walk_pos + 1'b1;
        end
      end
    end
  end

endmodule
