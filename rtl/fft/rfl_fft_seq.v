// FFT transform sequencer

module rfl_fft_seq (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    // Transform requests
    input  wire        seq_req_valid,
    output wire        seq_req_ready,
    input  wire [ 1:0] seq_req_mem,
    input  wire [ 3:0] seq_req_log2n,
    input  wire [10:0] seq_req_base,
    input  wire [10:0] seq_req_peak,
    input  wire [ 5:0] seq_req_exp,
    // Copy with rotation from the capture buffer instead of a transform
    input  wire        seq_req_copy,
    input  wire [ 9:0] seq_req_pos,
    input  wire [15:0] seq_req_rot,
    input  wire [15:0] seq_req_phase,
    input  wire        seq_abort,
    output reg         seq_done,
    output reg  [ 5:0] seq_done_exp,
    // Memory lanes
    output reg  [ 1:0] seq_mem,
    output reg         seq_rd_en,
    output reg  [10:0] seq_rd_addr_a,
    output wire [10:0] seq_rd_addr_b,
    output wire        seq_wr_en,
    output wire [10:0] seq_wr_addr_a,
    output wire [10:0] seq_wr_addr_b,
    output reg         seq_copy,
    // Capture buffer reads and the copy operand stage
    output reg         seq_cap_rd_en,
    output reg  [ 9:0] seq_cap_rd_addr,
    output reg         seq_copy_s2,
    output reg         seq_copy_ant_s2,
    output reg         seq_copy_neg_s2,
    output reg  [10:0] seq_copy_peak0,
    output reg  [10:0] seq_copy_peak1,
    // Butterfly control
    output wire [ 9:0] seq_tw_idx,
    output reg  [ 3:0] seq_shift,
    input  wire [10:0] bf_out_mag,
    input  wire [10:0] bf_mag_b
);

  `include "rfl_defs.vh"

  localparam integer SEQ_AW = RFL_FFT_AW;
  localparam integer SEQ_CNT_W = SEQ_AW - 1;
  localparam integer SEQ_BIT_W = 4;
  localparam integer SEQ_MEM_W = 2;
  localparam integer SEQ_PEAK_W = RFL_IQ_W - 1;
  localparam integer SEQ_SHIFT_W = 4;
  localparam integer SEQ_EXP_W = 6;
  localparam integer SEQ_TW_W = 10;
  localparam [SEQ_BIT_W-1:0] SEQ_TW_TOP = 4'd10;
  // Issue to writeback, odd so that reads and writebacks use opposite bank pairs
  localparam integer SEQ_WB_LAT = 7;
  localparam integer SEQ_BUB_W = 3;
  localparam [SEQ_BUB_W-1:0] SEQ_BUB_LAST = 3'd6;
  localparam [SEQ_AW-1:0] EVEN_BITS = 11'b101_0101_0101;
  localparam [SEQ_AW-1:0] ODD_BITS = 11'b010_1010_1010;
  localparam integer SEQ_CAP_W = RFL_CAP_AW;
  localparam integer SEQ_ROT_W = RFL_SSB_ROT_W;
  localparam integer SEQ_ANGLE_W = SEQ_TW_W + 1;
  localparam integer SEQ_COPY_N_W = 8;
  localparam integer SEQ_CAP_LAST_I = RFL_CAP_DEPTH - 1;
  localparam integer SEQ_COPY_LAST_I = 2 * RFL_SSB_N - 1;
  localparam [SEQ_CAP_W-1:0] SEQ_CAP_LAST = SEQ_CAP_LAST_I[SEQ_CAP_W-1:0];
  localparam [SEQ_CNT_W-1:0] SEQ_COPY_LAST = SEQ_COPY_LAST_I[SEQ_CNT_W-1:0];
  // Round the 2^-16 turn phase to the table's 2^-11 turn
  localparam [SEQ_ROT_W-1:0] SEQ_ANGLE_HALF = 16'd16;
  // Copy words are twice the rotated 10-bit sample, kept exact by a left shift
  localparam [SEQ_SHIFT_W-1:0] SEQ_COPY_SHIFT = -4'sd1;

  // Counter state
  reg                    seq_busy;
  reg                    seq_bubble;
  reg  [  SEQ_BUB_W-1:0] seq_bub_cnt;
  reg  [  SEQ_BIT_W-1:0] seq_bit;
  reg  [  SEQ_CNT_W-1:0] seq_cnt;
  reg  [  SEQ_CNT_W-1:0] seq_cnt_last;
  reg  [     SEQ_AW-1:0] seq_base;
  reg  [ SEQ_PEAK_W-1:0] seq_peak;
  reg  [  SEQ_EXP_W-1:0] seq_exp;

  // Copy state: rotation phase, capture address and operand pipeline
  reg  [  SEQ_ROT_W-1:0] seq_rot;
  reg  [  SEQ_ROT_W-1:0] seq_angle;
  reg  [  SEQ_CAP_W-1:0] seq_cap_addr;
  reg  [SEQ_ANGLE_W-1:0] seq_angle_s1;
  reg                    seq_copy_ant_s1;

  // Issue stage
  reg                    seq_iss_first;
  reg  [  SEQ_BIT_W-1:0] seq_iss_bit;

  // Writeback delay line
  reg  [ SEQ_WB_LAT-1:0] seq_wb_valid;
  reg  [     SEQ_AW-1:0] seq_wb_addr                                 [0:SEQ_WB_LAT-1];

  wire                   seq_accept = seq_req_valid && seq_req_ready;
  wire                   seq_issue = seq_busy && !seq_bubble;

  assign seq_req_ready = !seq_busy && !seq_done;

  // Order butterflies so that the bank pair alternates
  //
  // The pair of a butterfly is fixed by the parity of its even address bits
  // when the stage bit is odd, and of its odd bits when it is even. Flipping
  // address bit 0 (odd stage bit) or bit 1 (even stage bit) flips that parity,
  // so the counter LSB is steered onto that bit and the pair follows cnt[0].
  wire [SEQ_AW-1:0] seq_low_mask = ~({SEQ_AW{1'b1}} << seq_bit);
  wire toggle_in_j1 = !seq_bit[0] && (seq_bit != {SEQ_BIT_W{1'b0}});
  wire toggle_in_x1 = !seq_bit[0];
  wire [SEQ_AW-1:0] class_mask = seq_bit[0] ? EVEN_BITS : ODD_BITS;
  wire [SEQ_CNT_W-1:0] cnt_swapped = toggle_in_j1 ?
      {seq_cnt[SEQ_CNT_W-1:2], seq_cnt[0], seq_cnt[1]} : seq_cnt;
  wire [SEQ_CNT_W-1:0] j_clear = toggle_in_j1 ?
      {cnt_swapped[SEQ_CNT_W-1:2], 1'b0, cnt_swapped[0]} :
      {cnt_swapped[SEQ_CNT_W-1:1], 1'b0};
  wire [SEQ_AW-1:0] j_wide = {1'b0, j_clear};
  wire [SEQ_AW-1:0] x_base = (j_wide & seq_low_mask) | ((j_wide & ~seq_low_mask) << 1);
  wire x_class = ^(x_base & class_mask);
  wire x_toggle = seq_cnt[0] ^ x_class;
  wire [SEQ_AW-1:0]    x_addr = toggle_in_x1 ? (x_base | {{(SEQ_AW - 2) {1'b0}}, x_toggle, 1'b0}) :
      (x_base | {{(SEQ_AW - 1) {1'b0}}, x_toggle});

  // Scale each stage from the peak of the previous one
  wire [SEQ_SHIFT_W-1:0] peak_shift = stage_shift(seq_peak);

  function [SEQ_SHIFT_W-1:0] stage_shift;
    input [SEQ_PEAK_W-1:0] peak;
    begin
      casez (peak)
        11'b1??_????_????: stage_shift = 4'sd2;
        11'b01?_????_????: stage_shift = 4'sd1;
        11'b001_????_????: stage_shift = 4'sd0;
        11'b000_1???_????: stage_shift = -4'sd1;
        11'b000_01??_????: stage_shift = -4'sd2;
        11'b000_001?_????: stage_shift = -4'sd3;
        11'b000_0001_????: stage_shift = -4'sd4;
        11'b000_0000_1???: stage_shift = -4'sd5;
        11'b000_0000_01??: stage_shift = -4'sd6;
        11'b000_0000_001?: stage_shift = -4'sd7;
        default:           stage_shift = -4'sd8;
      endcase
    end
  endfunction

  // Count butterflies, stages and bubbles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_busy    <= 1'b0;
      seq_bubble  <= 1'b0;
      seq_bub_cnt <= {SEQ_BUB_W{1'b0}};
      seq_bit     <= {SEQ_BIT_W{1'b0}};
      seq_cnt     <= {SEQ_CNT_W{1'b0}};
      seq_done    <= 1'b0;
    end else if (srst || seq_abort) begin
      seq_busy    <= 1'b0;
      seq_bubble  <= 1'b0;
      seq_bub_cnt <= {SEQ_BUB_W{1'b0}};
      seq_bit     <= {SEQ_BIT_W{1'b0}};
      seq_cnt     <= {SEQ_CNT_W{1'b0}};
      seq_done    <= 1'b0;
    end else begin
      seq_done <= 1'b0;
      if (seq_accept) begin
        seq_busy   <= 1'b1;
        seq_bubble <= 1'b0;
        seq_bit    <= seq_req_log2n - 1'b1;
        seq_cnt    <= {SEQ_CNT_W{1'b0}};
      end else if (seq_issue) begin
        seq_cnt <= seq_cnt + 1'b1;
        if (seq_cnt == seq_cnt_last) begin
          seq_bubble  <= 1'b1;
          seq_bub_cnt <= {SEQ_BUB_W{1'b0}};
        end
      end else if (seq_busy) begin
        seq_bub_cnt <= seq_bub_cnt + 1'b1;
        if (seq_bub_cnt == SEQ_BUB_LAST) begin
          seq_bubble <= 1'b0;
          seq_cnt    <= {SEQ_CNT_W{1'b0}};
          if (seq_bit == {SEQ_BIT_W{1'b0}}) begin
            seq_busy <= 1'b0;
            seq_done <= 1'b1;
          end else begin
            seq_bit <= seq_bit - 1'b1;
          end
        end
      end
    end
  end

  // Latch per-transform settings
  always @(posedge clk) begin
    if (seq_accept) begin
      seq_mem <= seq_req_mem;
      seq_base <= seq_req_base;
      seq_cnt_last <= seq_req_copy ? SEQ_COPY_LAST : ~({SEQ_CNT_W{1'b1}} << (seq_req_log2n - 1'b1));
      seq_rot <= seq_req_rot;
    end
  end

  // Issue a butterfly, or one antenna of a copy sample
  //
  // A copy item n of antenna a reads capture entry pos + n and is written to
  // address 256 a + n, so antenna 1 of an SSB job sits in the same memory.
  wire [SEQ_COPY_N_W-1:0] copy_n = seq_cnt[SEQ_COPY_N_W:1];
  wire copy_ant = seq_cnt[0];
  wire [SEQ_AW-1:0] copy_addr = {{(SEQ_AW - SEQ_COPY_N_W - 1) {1'b0}}, copy_ant, copy_n};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_copy      <= 1'b0;
      seq_rd_en     <= 1'b0;
      seq_cap_rd_en <= 1'b0;
      seq_copy_s2   <= 1'b0;
    end else if (srst || seq_abort) begin
      seq_copy      <= 1'b0;
      seq_rd_en     <= 1'b0;
      seq_cap_rd_en <= 1'b0;
      seq_copy_s2   <= 1'b0;
    end else begin
      if (seq_accept) begin
        seq_copy <= seq_req_copy;
      end
      seq_rd_en     <= seq_issue && !seq_copy;
      seq_cap_rd_en <= seq_issue && seq_copy;
      seq_copy_s2   <= seq_cap_rd_en;
    end
  end

  always @(posedge clk) begin
    if (seq_issue) begin
      seq_rd_addr_a   <= seq_copy ? copy_addr : (x_addr | seq_base);
      seq_iss_first   <= (seq_cnt == {SEQ_CNT_W{1'b0}});
      seq_iss_bit     <= seq_bit;
      seq_cap_rd_addr <= seq_cap_addr;
      seq_angle_s1    <= seq_angle[SEQ_ROT_W-1-:SEQ_ANGLE_W];
      seq_copy_ant_s1 <= copy_ant;
    end
    seq_copy_ant_s2 <= seq_copy_ant_s1;
    seq_copy_neg_s2 <= seq_angle_s1[SEQ_ANGLE_W-1];
  end

  // Step the rotation and the capture address after antenna 1 of each sample
  always @(posedge clk) begin
    if (seq_accept) begin
      seq_angle    <= seq_req_phase + SEQ_ANGLE_HALF;
      seq_cap_addr <= seq_req_pos;
    end else if (seq_issue && copy_ant) begin
      seq_angle    <= seq_angle + seq_rot;
      seq_cap_addr <= (seq_cap_addr == SEQ_CAP_LAST) ? {SEQ_CAP_W{1'b0}} : seq_cap_addr + 1'b1;
    end
  end

  assign seq_rd_addr_b = seq_rd_addr_a | ({{(SEQ_AW - 1) {1'b0}}, 1'b1} << seq_iss_bit);
  // Twiddle exponent is the address below the stage bit, scaled to 2048 points
  wire [SEQ_TW_W-1:0] tw_low = seq_rd_addr_a[SEQ_TW_W-1:0];

  // A copy takes the rotation angle, its upper half through a negated operand
  assign seq_tw_idx = seq_copy ? seq_angle_s1[SEQ_TW_W-1:0] : tw_low << (SEQ_TW_TOP - seq_iss_bit);

  // Track peak, shift and exponent
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_peak     <= {SEQ_PEAK_W{1'b0}};
      seq_shift    <= {SEQ_SHIFT_W{1'b0}};
      seq_exp      <= {SEQ_EXP_W{1'b0}};
      seq_done_exp <= {SEQ_EXP_W{1'b0}};
    end else if (srst) begin
      seq_peak     <= {SEQ_PEAK_W{1'b0}};
      seq_shift    <= {SEQ_SHIFT_W{1'b0}};
      seq_exp      <= {SEQ_EXP_W{1'b0}};
      seq_done_exp <= {SEQ_EXP_W{1'b0}};
    end else begin
      if (seq_accept) begin
        seq_peak <= seq_req_peak;
        seq_exp  <= seq_req_exp;
        if (seq_req_copy) begin
          seq_shift <= SEQ_COPY_SHIFT;
        end
      end else if (seq_rd_en && seq_iss_first) begin
        seq_peak <= {SEQ_PEAK_W{1'b0}};
        seq_shift <= peak_shift;
        seq_exp <= seq_exp + {{(SEQ_EXP_W - SEQ_SHIFT_W) {peak_shift[SEQ_SHIFT_W-1]}}, peak_shift};
      end else if (seq_wr_en) begin
        seq_peak <= seq_peak | bf_out_mag;
      end
      if (seq_busy && seq_bubble && (seq_bub_cnt == SEQ_BUB_LAST) &&
          (seq_bit == {SEQ_BIT_W{1'b0}})) begin
        seq_done_exp <= seq_exp;
      end
    end
  end

  // Gather the peak of each antenna's copy words for its first stage
  always @(posedge clk) begin
    if (seq_accept && seq_req_copy) begin
      seq_copy_peak0 <= {SEQ_PEAK_W{1'b0}};
      seq_copy_peak1 <= {SEQ_PEAK_W{1'b0}};
    end else if (seq_copy && seq_wr_en && !seq_wr_addr_a[SEQ_COPY_N_W]) begin
      seq_copy_peak0 <= seq_copy_peak0 | bf_mag_b;
    end else if (seq_copy && seq_wr_en) begin
      seq_copy_peak1 <= seq_copy_peak1 | bf_mag_b;
    end
  end

  // Delay writeback valid and address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wb_valid <= {SEQ_WB_LAT{1'b0}};
    end else if (srst || seq_abort) begin
      seq_wb_valid <= {SEQ_WB_LAT{1'b0}};
    end else begin
      seq_wb_valid <= {seq_wb_valid[SEQ_WB_LAT-2:0], seq_rd_en || seq_cap_rd_en};
    end
  end

  integer stage;
  always @(posedge clk) begin
    seq_wb_addr[0] <= seq_rd_addr_a;
    for (stage = 1; stage < SEQ_WB_LAT; stage = stage + 1) begin
      seq_wb_addr[stage] <= seq_wb_addr[stage-1];
    end
  end

  assign seq_wr_en = seq_wb_valid[SEQ_WB_LAT-1];
  assign seq_wr_addr_a = seq_wb_addr[SEQ_WB_LAT-1];
  assign seq_wr_addr_b = seq_copy ? seq_wr_addr_a :
      seq_wr_addr_a | ({{(SEQ_AW - 1) {1'b0}}, 1'b1} << seq_iss_bit);

endmodule
