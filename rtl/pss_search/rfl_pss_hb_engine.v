// Shared half-band engine for the three 47-tap stages

module rfl_pss_hb_engine (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        eng_flush,
    input  wire        eng_mu,
    input  wire        hb1_valid,
    input  wire [51:0] hb1_word,
    input  wire [31:0] hb1_time,
    output reg         ssb_valid,
    output reg  [55:0] ssb_word,
    output reg  [31:0] ssb_time,
    output reg  [ 9:0] ssb_addr,
    output reg         pss_valid,
    output reg  [55:0] pss_word,
    output reg  [31:0] pss_time,
    output reg  [ 9:0] pss_pos
);

  `include "rfl_defs.vh"

  localparam integer ENG_LANES = 4;
  localparam integer ENG_HB1_W = RFL_IQ_W + 1;
  localparam integer ENG_IN_W = RFL_IQ_W + 2;
  localparam integer ENG_WORD_W = ENG_LANES * ENG_IN_W;
  localparam integer ENG_STAGES = 3;
  localparam integer ENG_STAGE_W = 2;
  localparam integer ENG_PAIRS = 12;
  localparam integer ENG_PAIR_W = 4;
  localparam integer ENG_TAPS = 4 * ENG_PAIRS - 1;
  localparam integer ENG_CENTRE = 2 * ENG_PAIRS - 1;
  localparam integer ENG_COUNT_W = 6;
  localparam integer ENG_EVEN_W = 5;
  localparam integer ENG_ODD_W = 4;
  localparam integer ENG_ENTRY_W = 4;
  localparam integer ENG_RAM_AW = ENG_STAGE_W + ENG_ENTRY_W;
  localparam integer ENG_RAM_DEPTH = ENG_STAGES << ENG_ENTRY_W;
  localparam integer ENG_DIGITS = 4;
  localparam integer ENG_SHIFT_W = 4;
  localparam integer ENG_DIGIT_W = ENG_SHIFT_W + 2;
  localparam integer ENG_GUARD = 6;
  localparam integer ENG_PRE_W = ENG_IN_W + 1;
  localparam integer ENG_TERM_W = ENG_PRE_W + ENG_GUARD;
  localparam integer ENG_SUM_W = ENG_TERM_W + 2;
  localparam integer ENG_ACC_W = ENG_SUM_W;
  localparam integer ENG_OUT_W = ENG_ACC_W - ENG_GUARD;
  localparam signed [ENG_ACC_W-1:0] ENG_HALF = 1 <<< (ENG_GUARD - 1);
  localparam [ENG_STAGE_W-1:0] ENG_HB2 = 2'd0;
  localparam [ENG_STAGE_W-1:0] ENG_HB3 = 2'd1;
  localparam [ENG_STAGE_W-1:0] ENG_HB4 = 2'd2;
  localparam [RFL_CAP_AW-1:0] ENG_CAP_LAST = 10'd767;
  localparam [RFL_CAP_AW-1:0] ENG_POS_BACK = 10'd23;
  localparam [RFL_CAP_AW-1:0] ENG_POS_WRAP = 10'd745;
  localparam [ENG_COUNT_W-1:0] ENG_FILL_READY = 6'd46;
  localparam [ENG_PAIR_W-1:0] ENG_PAIR_LAST = 4'd11;
  localparam [ENG_EVEN_W-1:0] ENG_FAR_BACK = 5'd23;
  localparam [ENG_EVEN_W-1:0] ENG_CENTRE_BACK = 5'd12;

  // Chain delay of each stage in 30.72 Msps samples
  function automatic [RFL_TIME_W-1:0] stage_delay;
    input [ENG_STAGE_W-1:0] stage;
    begin
      case (stage)
        ENG_HB2: stage_delay = ENG_CENTRE * 2;
        ENG_HB3: stage_delay = ENG_CENTRE * 4;
        default: stage_delay = ENG_CENTRE * 8;
      endcase
    end
  endfunction

  // Sign-extend the first stage's parts to the delay-line width
  function automatic [ENG_WORD_W-1:0] widen;
    input [ENG_LANES*ENG_HB1_W-1:0] word;
    integer lane;
    begin
      for (lane = 0; lane < ENG_LANES; lane = lane + 1) begin
        widen[lane*ENG_IN_W+:ENG_IN_W] = {
          word[lane*ENG_HB1_W+ENG_HB1_W-1], word[lane*ENG_HB1_W+:ENG_HB1_W]
        };
      end
    end
  endfunction

  // Write holding registers, one per source
  reg eng_wq1_valid;
  reg [ENG_WORD_W-1:0] eng_wq1_word;
  reg [RFL_TIME_W-1:0] eng_wq1_time;
  reg eng_wq2_valid;
  reg [ENG_STAGE_W-1:0] eng_wq2_stage;
  reg [ENG_WORD_W-1:0] eng_wq2_word;
  reg [RFL_TIME_W-1:0] eng_wq2_time;
  reg [RFL_CAP_AW-1:0] eng_wq2_addr;

  // Write selection, the engine's own outputs first
  wire eng_wr = eng_wq1_valid || eng_wq2_valid;
  wire eng_wr_from2 = eng_wq2_valid;
  wire [ENG_STAGE_W-1:0] eng_wr_stage = eng_wr_from2 ? eng_wq2_stage : ENG_HB2;
  wire [ENG_WORD_W-1:0] eng_wr_word = eng_wr_from2 ? eng_wq2_word : eng_wq1_word;
  wire [RFL_TIME_W-1:0] eng_wr_time = eng_wr_from2 ? eng_wq2_time : eng_wq1_time;
  wire [RFL_CAP_AW-1:0] eng_wr_addr = eng_wr_from2 ? eng_wq2_addr : {RFL_CAP_AW{1'b0}};

  // Per-stage input counts and pending jobs
  reg [ENG_COUNT_W-1:0] eng_count[0:ENG_STAGES-1];
  reg [ENG_COUNT_W-1:0] eng_fill[0:ENG_STAGES-1];
  reg [ENG_STAGES-1:0] eng_pending;
  reg [ENG_EVEN_W-1:0] eng_pend_even[0:ENG_STAGES-1];
  reg [RFL_TIME_W-1:0] eng_pend_time[0:ENG_STAGES-1];
  reg [RFL_CAP_AW-1:0] eng_pend_pos[0:ENG_STAGES-1];

  wire [ENG_COUNT_W-1:0] eng_wr_count = eng_count[eng_wr_stage];
  wire eng_wr_even = !eng_wr_count[0];
  wire [ENG_COUNT_W-1:0] eng_wr_fill = eng_fill[eng_wr_stage];
  wire eng_wr_ready = (eng_wr_fill >= ENG_FILL_READY);
  wire eng_wr_trigger = eng_wr && eng_wr_even && eng_wr_ready;
  wire [  RFL_CAP_AW-1:0] eng_wr_pos = (eng_wr_addr < ENG_POS_BACK) ? eng_wr_addr + ENG_POS_WRAP :
      eng_wr_addr - ENG_POS_BACK;

  // Job in progress
  reg eng_job;
  reg [ENG_STAGE_W-1:0] eng_job_stage;
  reg [ENG_EVEN_W-1:0] eng_job_even;
  reg [ENG_PAIR_W-1:0] eng_job_pair;
  reg [RFL_TIME_W-1:0] eng_job_time;
  reg [RFL_CAP_AW-1:0] eng_job_pos;
  wire eng_job_last = (eng_job_pair == ENG_PAIR_LAST);
  wire eng_can_start = !eng_job || eng_job_last;
  wire eng_start = eng_can_start && (eng_pending != {ENG_STAGES{1'b0}});
  wire [ ENG_STAGE_W-1:0] eng_next_stage = eng_pending[0] ? ENG_HB2 : eng_pending[1] ? ENG_HB3 : ENG_HB4;

  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_pending <= {ENG_STAGES{1'b0}};
      eng_job <= 1'b0;
      eng_job_pair <= {ENG_PAIR_W{1'b0}};
      for (s = 0; s < ENG_STAGES; s = s + 1) begin
        eng_count[s] <= {ENG_COUNT_W{1'b0}};
        eng_fill[s]  <= {ENG_COUNT_W{1'b0}};
      end
    end else if (srst || eng_flush) begin
      eng_pending <= {ENG_STAGES{1'b0}};
      eng_job <= 1'b0;
      eng_job_pair <= {ENG_PAIR_W{1'b0}};
      for (s = 0; s < ENG_STAGES; s = s + 1) begin
        eng_count[s] <= {ENG_COUNT_W{1'b0}};
        eng_fill[s]  <= {ENG_COUNT_W{1'b0}};
      end
    end else begin
      // Count the stage input and raise its job
      if (eng_wr) begin
        eng_count[eng_wr_stage] <= eng_wr_count + 1'b1;
        if (!eng_wr_ready) begin
          eng_fill[eng_wr_stage] <= eng_wr_fill + 1'b1;
        end
      end

      // Start the next job as the last pair of the current one issues
      if (eng_start) begin
        eng_job <= 1'b1;
        eng_job_pair <= {ENG_PAIR_W{1'b0}};
      end else if (eng_job) begin
        eng_job_pair <= eng_job_pair + 1'b1;
        if (eng_job_last) begin
          eng_job <= 1'b0;
        end
      end

      for (s = 0; s < ENG_STAGES; s = s + 1) begin
        if (eng_wr_trigger && (eng_wr_stage == s[ENG_STAGE_W-1:0])) begin
          eng_pending[s] <= 1'b1;
        end else if (eng_start && (eng_next_stage == s[ENG_STAGE_W-1:0])) begin
          eng_pending[s] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (eng_wr_trigger) begin
      eng_pend_even[eng_wr_stage] <= eng_wr_count[ENG_COUNT_W-1:1];
      eng_pend_time[eng_wr_stage] <= eng_wr_time - stage_delay(eng_wr_stage);
      eng_pend_pos[eng_wr_stage]  <= eng_wr_pos;
    end
    if (eng_start) begin
      eng_job_stage <= eng_next_stage;
      eng_job_even  <= eng_pend_even[eng_next_stage];
      eng_job_time  <= eng_pend_time[eng_next_stage];
      eng_job_pos   <= eng_pend_pos[eng_next_stage];
    end
  end

  // Delay-line RAMs: even samples in two banks by bit 1 of the index, odd
  // samples in a third, sixteen words per stage in each
  wire [ENG_RAM_AW-1:0] eng_even_waddr = {eng_wr_stage, eng_wr_count[ENG_COUNT_W-1:2]};
  wire [ENG_RAM_AW-1:0] eng_odd_waddr = {eng_wr_stage, eng_wr_count[ENG_ODD_W:1]};
  wire eng_wen_bank0 = eng_wr && eng_wr_even && !eng_wr_count[1];
  wire eng_wen_bank1 = eng_wr && eng_wr_even && eng_wr_count[1];
  wire eng_wen_odd = eng_wr && !eng_wr_even;

  // Read addresses of pair j: even samples e - j and e - 23 + j, and the odd
  // centre sample e - 12 with the first pair
  wire [ENG_EVEN_W-1:0] eng_rd_near = eng_job_even - {1'b0, eng_job_pair};
  wire [ENG_EVEN_W-1:0] eng_rd_far = eng_job_even - ENG_FAR_BACK + {1'b0, eng_job_pair};
  // Bit 0 of an even index names the bank, bit 4 of the centre index wraps
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENG_EVEN_W-1:0] eng_rd_bank0 = eng_rd_near[0] ? eng_rd_far : eng_rd_near;
  wire [ENG_EVEN_W-1:0] eng_rd_bank1 = eng_rd_near[0] ? eng_rd_near : eng_rd_far;
  wire [ENG_EVEN_W-1:0] eng_rd_centre = eng_job_even - ENG_CENTRE_BACK;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ENG_RAM_AW-1:0] eng_raddr0 = {eng_job_stage, eng_rd_bank0[ENG_EVEN_W-1:1]};
  wire [ENG_RAM_AW-1:0] eng_raddr1 = {eng_job_stage, eng_rd_bank1[ENG_EVEN_W-1:1]};
  wire [ENG_RAM_AW-1:0] eng_raddr_odd = {eng_job_stage, eng_rd_centre[ENG_ODD_W-1:0]};
  wire eng_ren_odd = eng_job && (eng_job_pair == {ENG_PAIR_W{1'b0}});
  wire [ENG_WORD_W-1:0] eng_rdata0;
  wire [ENG_WORD_W-1:0] eng_rdata1;
  wire [ENG_WORD_W-1:0] eng_rdata_odd;

  rfl_ram_1r1w #(
      .DEPTH(ENG_RAM_DEPTH),
      .WIDTH(ENG_WORD_W),
      .AW   (ENG_RAM_AW)
  ) u_bank0 (
      .clk      (clk),
      .ram_wen  (eng_wen_bank0),
      .ram_waddr(eng_even_waddr),
      .ram_wdata(eng_wr_word),
      .ram_ren  (eng_job),
      .ram_raddr(eng_raddr0),
      .ram_rdata(eng_rdata0)
  );

  rfl_ram_1r1w #(
      .DEPTH(ENG_RAM_DEPTH),
      .WIDTH(ENG_WORD_W),
      .AW   (ENG_RAM_AW)
  ) u_bank1 (
      .clk      (clk),
      .ram_wen  (eng_wen_bank1),
      .ram_waddr(eng_even_waddr),
      .ram_wdata(eng_wr_word),
      .ram_ren  (eng_job),
      .ram_raddr(eng_raddr1),
      .ram_rdata(eng_rdata1)
  );

  rfl_ram_1r1w #(
      .DEPTH(ENG_RAM_DEPTH),
      .WIDTH(ENG_WORD_W),
      .AW   (ENG_RAM_AW)
  ) u_odd (
      .clk      (clk),
      .ram_wen  (eng_wen_odd),
      .ram_waddr(eng_odd_waddr),
      .ram_wdata(eng_wr_word),
      .ram_ren  (eng_ren_odd),
      .ram_raddr(eng_raddr_odd),
      .ram_rdata(eng_rdata_odd)
  );

  // Item control through the pipeline: read data, pre-add, terms, sum
  reg eng_valid_r;
  reg eng_valid_p;
  reg eng_valid_t;
  reg eng_valid_a;
  reg eng_first_r;
  reg eng_first_p;
  reg eng_first_t;
  reg eng_first_a;
  reg eng_last_r;
  reg eng_last_p;
  reg eng_last_t;
  reg eng_last_a;
  reg eng_done;
  reg [ENG_PAIR_W-1:0] eng_pair_r;
  reg [ENG_PAIR_W-1:0] eng_pair_p;
  reg [ENG_STAGE_W-1:0] eng_stage_r;
  reg [ENG_STAGE_W-1:0] eng_stage_p;
  reg [ENG_STAGE_W-1:0] eng_stage_t;
  reg [ENG_STAGE_W-1:0] eng_stage_a;
  reg [ENG_STAGE_W-1:0] eng_stage_done;
  reg [RFL_TIME_W-1:0] eng_time_r;
  reg [RFL_TIME_W-1:0] eng_time_p;
  reg [RFL_TIME_W-1:0] eng_time_t;
  reg [RFL_TIME_W-1:0] eng_time_a;
  reg [RFL_TIME_W-1:0] eng_time_done;
  reg [RFL_CAP_AW-1:0] eng_pos_r;
  reg [RFL_CAP_AW-1:0] eng_pos_p;
  reg [RFL_CAP_AW-1:0] eng_pos_t;
  reg [RFL_CAP_AW-1:0] eng_pos_a;
  reg [RFL_CAP_AW-1:0] eng_pos_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_valid_r <= 1'b0;
      eng_valid_p <= 1'b0;
      eng_valid_t <= 1'b0;
      eng_valid_a <= 1'b0;
      eng_done <= 1'b0;
    end else if (srst || eng_flush) begin
      eng_valid_r <= 1'b0;
      eng_valid_p <= 1'b0;
      eng_valid_t <= 1'b0;
      eng_valid_a <= 1'b0;
      eng_done <= 1'b0;
    end else begin
      eng_valid_r <= eng_job;
      eng_valid_p <= eng_valid_r;
      eng_valid_t <= eng_valid_p;
      eng_valid_a <= eng_valid_t;
      eng_done <= eng_valid_a && eng_last_a;
    end
  end

  always @(posedge clk) begin
    eng_first_r <= (eng_job_pair == {ENG_PAIR_W{1'b0}});
    eng_last_r  <= eng_job_last;
    eng_pair_r  <= eng_job_pair;
    eng_stage_r <= eng_job_stage;
    eng_time_r  <= eng_job_time;
    eng_pos_r   <= eng_job_pos;
    eng_first_p <= eng_first_r;
    eng_last_p  <= eng_last_r;
    eng_pair_p  <= eng_pair_r;
    eng_stage_p <= eng_stage_r;
    eng_time_p  <= eng_time_r;
    eng_pos_p   <= eng_pos_r;
    eng_first_t <= eng_first_p;
    eng_last_t  <= eng_last_p;
    eng_stage_t <= eng_stage_p;
    eng_time_t  <= eng_time_p;
    eng_pos_t   <= eng_pos_p;
    eng_first_a <= eng_first_t;
    eng_last_a  <= eng_last_t;
    eng_stage_a <= eng_stage_t;
    eng_time_a  <= eng_time_t;
    eng_pos_a   <= eng_pos_t;
    if (eng_valid_a && eng_last_a) begin
      eng_stage_done <= eng_stage_a;
      eng_time_done  <= eng_time_a;
      eng_pos_done   <= eng_pos_a;
    end
  end

  // Coefficient digits of the pair in the term stage
  wire [ENG_DIGITS*ENG_DIGIT_W-1:0] eng_digits;
  wire [7:0] eng_bias;
  wire signed [ENG_ACC_W-1:0] eng_bias_ext = $signed(
      {{(ENG_ACC_W - 8) {1'b0}}, eng_bias}
  ) + ENG_HALF;

  rfl_pss_hb_coef u_coef (
      .coef_pair  (eng_pair_p),
      .coef_digits(eng_digits),
      .coef_bias  (eng_bias)
  );

  // Signed-digit term of one lane: 2^-shift of the pre-added pair
  function automatic [ENG_TERM_W-1:0] digit_term;
    input [ENG_PRE_W-1:0] pair_sum;
    input [ENG_DIGIT_W-1:0] digit;
    reg signed [ENG_TERM_W-1:0] scaled;
    reg signed [ENG_TERM_W-1:0] shifted;
    begin
      scaled  = $signed({{ENG_GUARD{pair_sum[ENG_PRE_W-1]}}, pair_sum}) <<< ENG_GUARD;
      shifted = scaled >>> digit[ENG_SHIFT_W-1:0];
      if (!digit[ENG_SHIFT_W+1]) begin
        digit_term = {ENG_TERM_W{1'b0}};
      end else if (digit[ENG_SHIFT_W]) begin
        digit_term = ~shifted;
      end else begin
        digit_term = shifted;
      end
    end
  endfunction

  genvar l;
  generate
    for (l = 0; l < ENG_LANES; l = l + 1) begin : g_lane
      // Pre-add
      reg signed [ENG_PRE_W-1:0] eng_pre_p;
      always @(posedge clk) begin
        eng_pre_p <= $signed(eng_rdata0[l*ENG_IN_W+:ENG_IN_W]) +
            $signed(eng_rdata1[l*ENG_IN_W+:ENG_IN_W]);
      end

      // Terms
      reg signed [ENG_TERM_W-1:0] eng_term0_t;
      reg signed [ENG_TERM_W-1:0] eng_term1_t;
      reg signed [ENG_TERM_W-1:0] eng_term2_t;
      reg signed [ENG_TERM_W-1:0] eng_term3_t;
      always @(posedge clk) begin
        eng_term0_t <= digit_term(eng_pre_p, eng_digits[0*ENG_DIGIT_W+:ENG_DIGIT_W]);
        eng_term1_t <= digit_term(eng_pre_p, eng_digits[1*ENG_DIGIT_W+:ENG_DIGIT_W]);
        eng_term2_t <= digit_term(eng_pre_p, eng_digits[2*ENG_DIGIT_W+:ENG_DIGIT_W]);
        eng_term3_t <= digit_term(eng_pre_p, eng_digits[3*ENG_DIGIT_W+:ENG_DIGIT_W]);
      end

      // Sum of the digits
      reg signed [ENG_SUM_W-1:0] eng_sum_a;
      always @(posedge clk) begin
        eng_sum_a <= {{2{eng_term0_t[ENG_TERM_W-1]}}, eng_term0_t} +
            {{2{eng_term1_t[ENG_TERM_W-1]}}, eng_term1_t} +
            {{2{eng_term2_t[ENG_TERM_W-1]}}, eng_term2_t} +
            {{2{eng_term3_t[ENG_TERM_W-1]}}, eng_term3_t};
      end

      // Accumulate, the first pair adds the half-weight centre and the bias.
      // The odd RAM keeps the centre on its output until the next job reads it.
      wire signed [ENG_IN_W-1:0] eng_centre_raw = eng_rdata_odd[l*ENG_IN_W+:ENG_IN_W];
      wire signed [ENG_ACC_W-1:0] eng_centre = {
        {(ENG_ACC_W - ENG_IN_W) {eng_centre_raw[ENG_IN_W-1]}}, eng_centre_raw
      };
      wire signed [ENG_ACC_W-1:0] eng_init = (eng_centre <<< (ENG_GUARD - 1)) + eng_bias_ext;
      reg signed [ENG_ACC_W-1:0] eng_acc;
      always @(posedge clk) begin
        if (eng_valid_a) begin
          eng_acc <= (eng_first_a ? eng_init : eng_acc) + eng_sum_a;
        end
      end

      // Round the finished output half to even. The half is in the
      // accumulator from its first pair, so no guard bit left means a tie.
      // A part stays within 5,708 for mixer parts up to 2,897 (the absolute
      // sum of the cascade's taps is at most 1.965), so 14 bits hold it
      // without saturation.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ENG_OUT_W-1:0] eng_shifted = eng_acc[ENG_ACC_W-1:ENG_GUARD];
      /* verilator lint_on UNUSEDSIGNAL */
      wire eng_tie = (eng_acc[ENG_GUARD-1:0] == {ENG_GUARD{1'b0}});
      reg [ENG_IN_W-1:0] eng_out;
      always @(posedge clk) begin
        if (eng_done) begin
          eng_out <= {eng_shifted[ENG_IN_W-1:1], eng_shifted[0] & !eng_tie};
        end
      end
    end
  endgenerate

  wire [ENG_WORD_W-1:0] eng_out_word = {
    g_lane[3].eng_out, g_lane[2].eng_out, g_lane[1].eng_out, g_lane[0].eng_out
  };

  // Routing of a finished output
  reg eng_out_valid;
  reg [ENG_STAGE_W-1:0] eng_out_stage;
  reg [RFL_TIME_W-1:0] eng_out_time;
  reg [RFL_CAP_AW-1:0] eng_out_pos;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_out_valid <= 1'b0;
    end else if (srst || eng_flush) begin
      eng_out_valid <= 1'b0;
    end else begin
      eng_out_valid <= eng_done;
    end
  end

  always @(posedge clk) begin
    if (eng_done) begin
      eng_out_stage <= eng_stage_done;
      eng_out_time  <= eng_time_done;
      eng_out_pos   <= eng_pos_done;
    end
  end

  wire eng_is_ssb = eng_out_valid && (eng_out_stage == (eng_mu ? ENG_HB2 : ENG_HB3));
  wire eng_is_pss = eng_out_valid && (eng_out_stage == (eng_mu ? ENG_HB3 : ENG_HB4));
  wire eng_feed = eng_out_valid && ((eng_out_stage == ENG_HB2) || ((eng_out_stage == ENG_HB3) && !eng_mu));
  reg [RFL_CAP_AW-1:0] eng_cap_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssb_valid <= 1'b0;
      pss_valid <= 1'b0;
      eng_cap_addr <= {RFL_CAP_AW{1'b0}};
      eng_wq1_valid <= 1'b0;
      eng_wq2_valid <= 1'b0;
    end else if (srst) begin
      ssb_valid <= 1'b0;
      pss_valid <= 1'b0;
      eng_cap_addr <= {RFL_CAP_AW{1'b0}};
      eng_wq1_valid <= 1'b0;
      eng_wq2_valid <= 1'b0;
    end else if (eng_flush) begin
      ssb_valid <= 1'b0;
      pss_valid <= 1'b0;
      eng_wq1_valid <= 1'b0;
      eng_wq2_valid <= 1'b0;
    end else begin
      ssb_valid <= eng_is_ssb;
      pss_valid <= eng_is_pss;
      if (eng_is_ssb) begin
        eng_cap_addr <= (eng_cap_addr == ENG_CAP_LAST) ? {RFL_CAP_AW{1'b0}} : eng_cap_addr + 1'b1;
      end

      // Holding registers: a word waits at most one cycle for the write port
      if (hb1_valid) begin
        eng_wq1_valid <= 1'b1;
      end else if (eng_wr && !eng_wr_from2) begin
        eng_wq1_valid <= 1'b0;
      end
      if (eng_feed) begin
        eng_wq2_valid <= 1'b1;
      end else if (eng_wr_from2) begin
        eng_wq2_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (eng_is_ssb) begin
      ssb_word <= eng_out_word;
      ssb_time <= eng_out_time;
      ssb_addr <= eng_cap_addr;
    end
    if (eng_is_pss) begin
      pss_word <= eng_out_word;
      pss_time <= eng_out_time;
      pss_pos  <= eng_out_pos;
    end
    if (hb1_valid) begin
      eng_wq1_word <= widen(hb1_word);
      eng_wq1_time <= hb1_time;
    end
    if (eng_feed) begin
      eng_wq2_stage <= eng_out_stage + 1'b1;
      eng_wq2_word  <= eng_out_word;
      eng_wq2_time  <= eng_out_time;
      eng_wq2_addr  <= eng_cap_addr;
    end
  end

endmodule
