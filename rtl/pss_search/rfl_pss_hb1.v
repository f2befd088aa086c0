// First half-band stage, 30.72 to 15.36 Msps

module rfl_pss_hb1 (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        hb1_flush,
    input  wire        mix_valid,
    input  wire [51:0] mix_word,
    input  wire [31:0] mix_time,
    output reg         hb1_valid,
    output reg  [51:0] hb1_word,
    output reg  [31:0] hb1_time
);

  `include "rfl_defs.vh"

  // Taps 75/256 at offsets 1 and -12/256 at offsets 3 around a centre of 1/2,
  // from scripts/gen_pss_tables.py --report
  localparam integer HB1_FRAC = 8;
  localparam integer HB1_DELAY = 3;
  localparam integer HB1_TAPS = 7;
  localparam integer HB1_FILL_W = 3;
  localparam integer HB1_LANES = 4;
  localparam integer HB1_LANE_W = 2;
  localparam integer HB1_IN_W = RFL_IQ_W + 1;
  localparam integer HB1_WORD_W = HB1_LANES * HB1_IN_W;
  localparam integer HB1_PAIR_W = HB1_IN_W + 1;
  localparam integer HB1_ACC_W = HB1_IN_W + HB1_FRAC + 2;

  // Delay lines: even samples newest first, odd samples newest first
  reg [HB1_WORD_W-1:0] hb1_even0;
  reg [HB1_WORD_W-1:0] hb1_even1;
  reg [HB1_WORD_W-1:0] hb1_even2;
  reg [HB1_WORD_W-1:0] hb1_even3;
  reg [HB1_WORD_W-1:0] hb1_odd0;
  reg [HB1_WORD_W-1:0] hb1_odd1;

  // Input parity, fill count and lane sequencer
  reg hb1_odd_next;
  reg [HB1_FILL_W-1:0] hb1_fill;
  reg hb1_busy;
  reg [HB1_LANE_W-1:0] hb1_lane;
  reg [RFL_TIME_W-1:0] hb1_time_even;
  wire hb1_full = (hb1_fill == HB1_TAPS[HB1_FILL_W-1:0]);
  wire [HB1_FILL_W-1:0] hb1_fill_next = hb1_full ? hb1_fill : hb1_fill + 1'b1;
  wire hb1_trigger = mix_valid && !hb1_odd_next && (hb1_fill_next == HB1_TAPS[HB1_FILL_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb1_odd_next <= 1'b0;
      hb1_fill <= {HB1_FILL_W{1'b0}};
      hb1_busy <= 1'b0;
      hb1_lane <= {HB1_LANE_W{1'b0}};
    end else if (srst || hb1_flush) begin
      hb1_odd_next <= 1'b0;
      hb1_fill <= {HB1_FILL_W{1'b0}};
      hb1_busy <= 1'b0;
      hb1_lane <= {HB1_LANE_W{1'b0}};
    end else begin
      if (mix_valid) begin
        hb1_odd_next <= !hb1_odd_next;
        hb1_fill <= hb1_fill_next;
      end
      if (hb1_trigger) begin
        hb1_busy <= 1'b1;
        hb1_lane <= {HB1_LANE_W{1'b0}};
      end else if (hb1_busy) begin
        hb1_lane <= hb1_lane + 1'b1;
        if (hb1_lane == HB1_LANES[HB1_LANE_W-1:0] - 1'b1) begin
          hb1_busy <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (mix_valid && !hb1_odd_next) begin
      hb1_even0 <= mix_word;
      hb1_even1 <= hb1_even0;
      hb1_even2 <= hb1_even1;
      hb1_even3 <= hb1_even2;
      hb1_time_even <= mix_time - HB1_DELAY;
    end
    if (mix_valid && hb1_odd_next) begin
      hb1_odd0 <= mix_word;
      hb1_odd1 <= hb1_odd0;
    end
  end

  // Stage 1: pick the lane and pre-add the symmetric pairs
  function automatic signed [HB1_IN_W-1:0] lane_of;
    input [HB1_WORD_W-1:0] word;
    input [HB1_LANE_W-1:0] lane;
    begin
      lane_of = word[lane*HB1_IN_W+:HB1_IN_W];
    end
  endfunction

  reg hb1_valid_s1;
  reg hb1_last_s1;
  reg signed [HB1_PAIR_W-1:0] hb1_inner_s1;
  reg signed [HB1_PAIR_W-1:0] hb1_outer_s1;
  reg signed [HB1_IN_W-1:0] hb1_centre_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb1_valid_s1 <= 1'b0;
      hb1_last_s1  <= 1'b0;
    end else if (srst || hb1_flush) begin
      hb1_valid_s1 <= 1'b0;
      hb1_last_s1  <= 1'b0;
    end else begin
      hb1_valid_s1 <= hb1_busy;
      hb1_last_s1  <= hb1_busy && (hb1_lane == HB1_LANES[HB1_LANE_W-1:0] - 1'b1);
    end
  end

  always @(posedge clk) begin
    if (hb1_busy) begin
      hb1_inner_s1  <= lane_of(hb1_even1, hb1_lane) + lane_of(hb1_even2, hb1_lane);
      hb1_outer_s1  <= lane_of(hb1_even0, hb1_lane) + lane_of(hb1_even3, hb1_lane);
      hb1_centre_s1 <= lane_of(hb1_odd1, hb1_lane);
    end
  end

  // Stage 2: constant multiples, 75 = 64 + 8 + 4 - 1 and -12 = -(8 + 4)
  reg hb1_valid_s2;
  reg hb1_last_s2;
  reg signed [HB1_ACC_W-1:0] hb1_inner_s2;
  reg signed [HB1_ACC_W-1:0] hb1_outer_s2;
  reg signed [HB1_ACC_W-1:0] hb1_centre_s2;
  wire signed [HB1_ACC_W-1:0] hb1_inner_ext = {
    {(HB1_ACC_W - HB1_PAIR_W) {hb1_inner_s1[HB1_PAIR_W-1]}}, hb1_inner_s1
  };
  wire signed [HB1_ACC_W-1:0] hb1_outer_ext = {
    {(HB1_ACC_W - HB1_PAIR_W) {hb1_outer_s1[HB1_PAIR_W-1]}}, hb1_outer_s1
  };
  wire signed [HB1_ACC_W-1:0] hb1_centre_ext = {
    {(HB1_ACC_W - HB1_IN_W) {hb1_centre_s1[HB1_IN_W-1]}}, hb1_centre_s1
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb1_valid_s2 <= 1'b0;
      hb1_last_s2  <= 1'b0;
    end else if (srst || hb1_flush) begin
      hb1_valid_s2 <= 1'b0;
      hb1_last_s2  <= 1'b0;
    end else begin
      hb1_valid_s2 <= hb1_valid_s1;
      hb1_last_s2  <= hb1_last_s1;
    end
  end

  always @(posedge clk) begin
    if (hb1_valid_s1) begin
      hb1_inner_s2 <= (hb1_inner_ext <<< 6) + (hb1_inner_ext <<< 3) + (hb1_inner_ext <<< 2) - hb1_inner_ext;
      hb1_outer_s2 <= -((hb1_outer_ext <<< 3) + (hb1_outer_ext <<< 2));
      hb1_centre_s2 <= (hb1_centre_ext <<< (HB1_FRAC - 1)) + (1 <<< (HB1_FRAC - 1));
    end
  end

  // Stage 3: sum and round half to even, lanes collected into the word. The
  // centre term carries the half, so a sum with no fraction left was a tie.
  // A part stays within 3,427 for mixer parts up to 2,897, so 13 bits hold
  // it without saturation.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [HB1_ACC_W-1:0] hb1_sum = hb1_inner_s2 + hb1_outer_s2 + hb1_centre_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire hb1_tie = (hb1_sum[HB1_FRAC-1:0] == {HB1_FRAC{1'b0}});
  wire [HB1_IN_W-1:0] hb1_round = {
    hb1_sum[HB1_FRAC+HB1_IN_W-1:HB1_FRAC+1], hb1_sum[HB1_FRAC] & !hb1_tie
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb1_valid <= 1'b0;
    end else if (srst || hb1_flush) begin
      hb1_valid <= 1'b0;
    end else begin
      hb1_valid <= hb1_valid_s2 && hb1_last_s2;
    end
  end

  always @(posedge clk) begin
    if (hb1_valid_s2) begin
      hb1_word <= {hb1_round, hb1_word[HB1_WORD_W-1:HB1_IN_W]};
    end
    if (hb1_valid_s2 && hb1_last_s2) begin
      hb1_time <= hb1_time_even;
    end
  end

endmodule
