// PSS correlator lanes

module rfl_pss_corr (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         srst,
    input  wire         srch_clear,
    input  wire         srch_run,
    input  wire [ 31:0] srch_time,
    input  wire [ 23:0] srch_len,
    input  wire         pss_valid,
    input  wire [ 55:0] pss_word,
    input  wire [ 31:0] pss_time,
    input  wire [  9:0] pss_pos,
    output reg  [ 31:0] corr_time0,
    output reg          corr_dump_valid,
    output reg  [175:0] corr_dump_data,
    output reg  [  1:0] corr_dump_nid2,
    output reg  [  1:0] corr_dump_seg,
    output reg  [ 21:0] corr_dump_batch,
    output reg  [  9:0] corr_dump_pos,
    output reg  [  3:0] corr_dump_wmask,
    output reg  [ 95:0] corr_energy,
    output wire         corr_done
);

  `include "rfl_defs.vh"

  localparam integer CORR_LANES = 8;
  localparam integer CORR_WINDOWS = 4;
  localparam integer CORR_D_W = 8;
  localparam integer CORR_P_W = 4;
  localparam integer CORR_SMP_W = 4 * CORR_D_W;
  localparam integer CORR_DEPTH = 144;
  localparam integer CORR_AW = 8;
  localparam integer CORR_IDX_W = 22;
  localparam integer CORR_NSEG = 4;
  localparam integer CORR_SEG_LEN = 32;
  localparam integer CORR_PSS_N = 128;
  localparam integer CORR_PRIME = CORR_WINDOWS - 1;
  localparam integer CORR_PASS = CORR_PSS_N + CORR_PRIME;
  localparam integer CORR_SPAN = CORR_PSS_N + CORR_PRIME;
  localparam integer CORR_CYC_W = 8;
  localparam integer CORR_PROD_W = CORR_D_W + CORR_P_W;
  localparam integer CORR_CSUM_W = CORR_PROD_W + 1;
  localparam integer CORR_ACC_W = CORR_CSUM_W + 5;
  localparam integer CORR_SEG_SHIFT = 4;
  localparam integer CORR_SEG_W = 11;
  localparam integer CORR_ROUND_W = CORR_ACC_W - CORR_SEG_SHIFT;
  localparam integer CORR_SQ_W = 2 * CORR_D_W;
  localparam integer CORR_E_W = CORR_SQ_W + 2;
  localparam integer CORR_EACC_W = 24;
  localparam integer CORR_IN_SHIFT = 3;
  localparam integer CORR_IN_W = RFL_IQ_W + 2;
  localparam integer CORR_IN_ROUND_W = CORR_IN_W + 1 - CORR_IN_SHIFT;
  localparam signed [CORR_IN_ROUND_W-1:0] CORR_IN_MAX = (1 <<< (CORR_D_W - 1)) - 1;
  localparam signed [CORR_IN_ROUND_W-1:0] CORR_IN_MIN = -(1 <<< (CORR_D_W - 1));
  localparam signed [CORR_ROUND_W-1:0] CORR_SEG_MAX = (1 <<< (CORR_SEG_W - 1)) - 1;
  localparam signed [CORR_ROUND_W-1:0] CORR_SEG_MIN = -(1 <<< (CORR_SEG_W - 1));
  localparam signed [CORR_ACC_W-1:0] CORR_ACC_ZERO = 0;
  localparam [1:0] CORR_LAST_NID2 = 2'd2;
  localparam [RFL_CAP_AW-1:0] CORR_POS_STEP = 10'd8;
  localparam [RFL_CAP_AW-1:0] CORR_POS_WRAP = 10'd760;
  localparam [CORR_AW-1:0] CORR_LAST_ADDR = 8'd143;
  localparam [CORR_AW-1:0] CORR_BASE_WRAP = 8'd140;
  localparam [CORR_AW-1:0] CORR_BASE_STEP = 8'd4;
  localparam [CORR_CYC_W-1:0] CORR_PASS_LAST = 8'd130;
  localparam [CORR_CYC_W-1:0] CORR_PRIME_CYC = 8'd3;
  localparam [CORR_IDX_W-1:0] CORR_BATCH_STEP = 22'd4;
  localparam [CORR_IDX_W-1:0] CORR_SPAN_IDX = 22'd131;
  localparam [4:0] CORR_SEG_LAST = 5'd31;
  localparam [6:0] CORR_J_LAST = 7'd127;
  localparam [6:0] CORR_J_MIRROR = 7'd64;

  // Scale one component to 8 bits: an eighth of the ingress value, rounded
  // and saturated
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [CORR_D_W-1:0] scale;
    input [CORR_IN_W-1:0] value;
    reg signed [CORR_IN_W:0] biased;
    reg signed [CORR_IN_ROUND_W-1:0] shifted;
    begin
      biased  = $signed(value) + (1 <<< (CORR_IN_SHIFT - 1));
      shifted = biased[CORR_IN_W:CORR_IN_SHIFT];
      if (shifted > CORR_IN_MAX) begin
        scale = CORR_IN_MAX[CORR_D_W-1:0];
      end else if (shifted < CORR_IN_MIN) begin
        scale = CORR_IN_MIN[CORR_D_W-1:0];
      end else begin
        scale = shifted[CORR_D_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Intake: samples from the first one at or after the window start
  reg corr_started;
  wire [RFL_TIME_W-1:0] corr_offset = pss_time - srch_time;
  wire corr_in_window = !corr_offset[RFL_TIME_W-1];
  wire corr_past_end = (corr_offset >= {8'd0, srch_len});
  wire corr_take = srch_run && pss_valid && (corr_started || corr_in_window);
  reg [CORR_AW-1:0] corr_wptr;
  reg [CORR_IDX_W-1:0] corr_count;
  reg corr_nwin_known;
  reg [CORR_IDX_W-1:0] corr_nwin;

  // Batch state
  reg corr_busy;
  reg [1:0] corr_nid2;
  reg [CORR_CYC_W-1:0] corr_cycle;
  reg [CORR_IDX_W-1:0] corr_batch;
  reg [CORR_AW-1:0] corr_base;
  reg [CORR_AW-1:0] corr_rptr;
  reg [RFL_CAP_AW-1:0] corr_bpos;
  wire corr_pass_end = (corr_cycle == CORR_PASS_LAST);
  wire corr_batch_end = corr_busy && corr_pass_end && (corr_nid2 == CORR_LAST_NID2);
  wire [CORR_IDX_W-1:0] corr_next_batch = corr_batch + CORR_BATCH_STEP;
  wire [CORR_IDX_W-1:0] corr_cand = corr_batch_end ? corr_next_batch : corr_batch;
  wire corr_have_data = (corr_count >= corr_cand + CORR_SPAN_IDX);
  wire corr_more = !corr_nwin_known || (corr_cand < corr_nwin);
  wire corr_ready = corr_started && corr_have_data && corr_more;
  wire corr_start_batch = srch_run && corr_ready && (!corr_busy || corr_batch_end);
  wire [CORR_AW-1:0] corr_base_step = (corr_base >= CORR_BASE_WRAP) ? corr_base - CORR_BASE_WRAP :
      corr_base + CORR_BASE_STEP;
  wire [CORR_AW-1:0] corr_rptr_next = (corr_rptr == CORR_LAST_ADDR) ? {CORR_AW{1'b0}} : corr_rptr + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_started <= 1'b0;
      corr_wptr <= {CORR_AW{1'b0}};
      corr_count <= {CORR_IDX_W{1'b0}};
      corr_nwin_known <= 1'b0;
      corr_nwin <= {CORR_IDX_W{1'b0}};
      corr_busy <= 1'b0;
      corr_nid2 <= 2'd0;
      corr_cycle <= {CORR_CYC_W{1'b0}};
      corr_batch <= {CORR_IDX_W{1'b0}};
      corr_base <= {CORR_AW{1'b0}};
      corr_rptr <= {CORR_AW{1'b0}};
      corr_bpos <= {RFL_CAP_AW{1'b0}};
    end else if (srst || srch_clear) begin
      corr_started <= 1'b0;
      corr_wptr <= {CORR_AW{1'b0}};
      corr_count <= {CORR_IDX_W{1'b0}};
      corr_nwin_known <= 1'b0;
      corr_nwin <= {CORR_IDX_W{1'b0}};
      corr_busy <= 1'b0;
      corr_nid2 <= 2'd0;
      corr_cycle <= {CORR_CYC_W{1'b0}};
      corr_batch <= {CORR_IDX_W{1'b0}};
      corr_base <= {CORR_AW{1'b0}};
      corr_rptr <= {CORR_AW{1'b0}};
      corr_bpos <= {RFL_CAP_AW{1'b0}};
    end else begin
      // Write every sample of the search into the delay line
      if (corr_take) begin
        corr_wptr  <= (corr_wptr == CORR_LAST_ADDR) ? {CORR_AW{1'b0}} : corr_wptr + 1'b1;
        corr_count <= corr_count + 1'b1;
        if (!corr_started) begin
          corr_started <= 1'b1;
          corr_base <= corr_wptr;
          corr_bpos <= pss_pos;
        end
        if (!corr_nwin_known && corr_past_end) begin
          corr_nwin_known <= 1'b1;
          corr_nwin <= corr_count;
        end
      end

      // Three passes per batch, one per N_ID2, over 131 samples each
      if (corr_start_batch) begin
        corr_busy  <= 1'b1;
        corr_nid2  <= 2'd0;
        corr_cycle <= {CORR_CYC_W{1'b0}};
        corr_rptr  <= corr_batch_end ? corr_base_step : corr_base;
        if (corr_batch_end) begin
          corr_batch <= corr_next_batch;
          corr_base <= corr_base_step;
          corr_bpos <= (corr_bpos >= CORR_POS_WRAP) ? corr_bpos - CORR_POS_WRAP : corr_bpos + CORR_POS_STEP;
        end
      end else if (corr_busy) begin
        if (corr_pass_end) begin
          corr_cycle <= {CORR_CYC_W{1'b0}};
          corr_rptr  <= corr_base;
          if (corr_nid2 == CORR_LAST_NID2) begin
            corr_busy <= 1'b0;
            corr_batch <= corr_next_batch;
            corr_base <= corr_base_step;
            corr_bpos  <= (corr_bpos >= CORR_POS_WRAP) ? corr_bpos - CORR_POS_WRAP : corr_bpos + CORR_POS_STEP;
          end else begin
            corr_nid2 <= corr_nid2 + 1'b1;
          end
        end else begin
          corr_cycle <= corr_cycle + 1'b1;
          corr_rptr  <= corr_rptr_next;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (corr_take && !corr_started) begin
      corr_time0 <= pss_time;
    end
  end

  // Delay line, one word per PSS-rate sample with both antennas
  wire [CORR_SMP_W-1:0] corr_wdata = {
    scale(pss_word[3*CORR_IN_W+:CORR_IN_W]),
    scale(pss_word[2*CORR_IN_W+:CORR_IN_W]),
    scale(pss_word[1*CORR_IN_W+:CORR_IN_W]),
    scale(pss_word[0*CORR_IN_W+:CORR_IN_W])
  };
  wire [CORR_SMP_W-1:0] corr_rdata;

  rfl_ram_1r1w #(
      .DEPTH(CORR_DEPTH),
      .WIDTH(CORR_SMP_W),
      .AW   (CORR_AW)
  ) u_line (
      .clk      (clk),
      .ram_wen  (corr_take),
      .ram_waddr(corr_wptr),
      .ram_wdata(corr_wdata),
      .ram_ren  (corr_busy),
      .ram_raddr(corr_rptr),
      .ram_rdata(corr_rdata)
  );

  // Item control: R read data, X products, Y sums, Z accumulate, D dump
  reg corr_valid_r;
  reg corr_valid_x;
  reg corr_valid_y;
  reg corr_valid_z;
  reg corr_mac_r;
  reg corr_mac_x;
  reg corr_mac_y;
  reg corr_mac_z;
  reg [CORR_CYC_W-1:0] corr_cycle_r;
  reg [1:0] corr_nid2_r;
  reg [1:0] corr_nid2_x;
  reg [1:0] corr_nid2_y;
  reg [1:0] corr_nid2_z;
  reg [1:0] corr_nid2_d;
  reg [6:0] corr_j_x;
  reg [6:0] corr_j_y;
  reg [6:0] corr_j_z;
  reg [6:0] corr_j_d;
  reg [CORR_IDX_W-1:0] corr_batch_r;
  reg [CORR_IDX_W-1:0] corr_batch_x;
  reg [CORR_IDX_W-1:0] corr_batch_y;
  reg [CORR_IDX_W-1:0] corr_batch_z;
  reg [CORR_IDX_W-1:0] corr_batch_d;
  reg [RFL_CAP_AW-1:0] corr_bpos_r;
  reg [RFL_CAP_AW-1:0] corr_bpos_x;
  reg [RFL_CAP_AW-1:0] corr_bpos_y;
  reg [RFL_CAP_AW-1:0] corr_bpos_z;
  reg [RFL_CAP_AW-1:0] corr_bpos_d;
  reg corr_dump_go;
  // Pair j of the pass is read in cycle j + 3, the top bit only wraps
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CORR_CYC_W-1:0] corr_j_full_r = corr_cycle_r - CORR_PRIME_CYC;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [6:0] corr_j_r = corr_j_full_r[6:0];

  // Replica word of the next cycle's pair. The ROM holds p[1] to p[63] and
  // the real p[0] and p[64] packed in word 0, and p[128 - j] = conj(p[j])
  // gives the rest.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CORR_CYC_W-1:0] corr_j_full = corr_cycle - CORR_PRIME_CYC;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [6:0] corr_j_next = corr_j_full[6:0];
  wire corr_j_mirror = (corr_j_next > CORR_J_MIRROR);
  wire [6:0] corr_j_fold = corr_j_mirror ? 7'd0 - corr_j_next : corr_j_next;
  reg [5:0] corr_rom_index_r;
  reg corr_rom_conj_r;
  reg corr_rom_real_r;
  reg corr_rom_high_r;
  reg corr_rom_conj_x;
  reg corr_rom_real_x;
  reg corr_rom_high_x;

  always @(posedge clk) begin
    corr_rom_index_r <= corr_j_fold[5:0];
    corr_rom_conj_r  <= corr_j_mirror;
    corr_rom_real_r  <= (corr_j_fold[5:0] == 6'd0);
    corr_rom_high_r  <= corr_j_fold[6];
    corr_rom_conj_x  <= corr_rom_conj_r;
    corr_rom_real_x  <= corr_rom_real_r;
    corr_rom_high_x  <= corr_rom_high_r;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid_r <= 1'b0;
      corr_valid_x <= 1'b0;
      corr_valid_y <= 1'b0;
      corr_valid_z <= 1'b0;
      corr_mac_r <= 1'b0;
      corr_mac_x <= 1'b0;
      corr_mac_y <= 1'b0;
      corr_mac_z <= 1'b0;
      corr_dump_go <= 1'b0;
      corr_dump_valid <= 1'b0;
    end else if (srst || srch_clear) begin
      corr_valid_r <= 1'b0;
      corr_valid_x <= 1'b0;
      corr_valid_y <= 1'b0;
      corr_valid_z <= 1'b0;
      corr_mac_r <= 1'b0;
      corr_mac_x <= 1'b0;
      corr_mac_y <= 1'b0;
      corr_mac_z <= 1'b0;
      corr_dump_go <= 1'b0;
      corr_dump_valid <= 1'b0;
    end else begin
      corr_valid_r <= corr_busy;
      corr_mac_r <= corr_busy && (corr_cycle >= CORR_PRIME_CYC);
      corr_valid_x <= corr_valid_r;
      corr_mac_x <= corr_mac_r;
      corr_valid_y <= corr_valid_x;
      corr_mac_y <= corr_mac_x;
      corr_valid_z <= corr_valid_y;
      corr_mac_z <= corr_mac_y;
      corr_dump_go <= corr_mac_z && (corr_j_z[4:0] == CORR_SEG_LAST);
      corr_dump_valid <= corr_dump_go;
    end
  end

  always @(posedge clk) begin
    corr_cycle_r <= corr_cycle;
    corr_nid2_r <= corr_nid2;
    corr_batch_r <= corr_batch;
    corr_bpos_r <= corr_bpos;
    corr_nid2_x <= corr_nid2_r;
    corr_j_x <= corr_j_r;
    corr_batch_x <= corr_batch_r;
    corr_bpos_x <= corr_bpos_r;
    corr_nid2_y <= corr_nid2_x;
    corr_j_y <= corr_j_x;
    corr_batch_y <= corr_batch_x;
    corr_bpos_y <= corr_bpos_x;
    corr_nid2_z <= corr_nid2_y;
    corr_j_z <= corr_j_y;
    corr_batch_z <= corr_batch_y;
    corr_bpos_z <= corr_bpos_y;
    if (corr_mac_z) begin
      corr_nid2_d  <= corr_nid2_z;
      corr_j_d     <= corr_j_z;
      corr_batch_d <= corr_batch_z;
      corr_bpos_d  <= corr_bpos_z;
    end
  end

  // Replica of the pass, read one cycle after the sample
  wire [2*CORR_P_W-1:0] corr_rom_x;

  rfl_pss_replica_rom u_replica (
      .clk      (clk),
      .rom_nid2 (corr_nid2_r),
      .rom_index(corr_rom_index_r),
      .rom_data (corr_rom_x)
  );

  // Unpack the real entries, conjugate the mirrored half (its Q is never -8)
  wire [CORR_P_W-1:0] corr_rom_low = corr_rom_x[0+:CORR_P_W];
  wire [CORR_P_W-1:0] corr_rom_high = corr_rom_x[CORR_P_W+:CORR_P_W];
  wire [CORR_P_W-1:0] corr_rep_i = corr_rom_high_x ? corr_rom_high : corr_rom_low;
  wire [CORR_P_W-1:0] corr_rep_q = corr_rom_real_x ? {CORR_P_W{1'b0}} :
      corr_rom_conj_x ? {CORR_P_W{1'b0}} - corr_rom_high : corr_rom_high;
  wire [2*CORR_P_W-1:0] corr_replica_x = {corr_rep_q, corr_rep_i};

  // Sliding window of four samples, window w takes slot w
  reg [CORR_SMP_W-1:0] corr_slot[0:CORR_WINDOWS-1];
  integer k;

  always @(posedge clk) begin
    if (corr_valid_r) begin
      for (k = 0; k < CORR_WINDOWS - 1; k = k + 1) begin
        corr_slot[k] <= corr_slot[k+1];
      end
      corr_slot[CORR_WINDOWS-1] <= corr_rdata;
    end
  end

  // Sample energies follow the slots one cycle later
  function automatic [CORR_SQ_W-1:0] square;
    input [CORR_D_W-1:0] value;
    begin
      square = $signed(value) * $signed(value);
    end
  endfunction

  reg [CORR_E_W-1:0] corr_slot_energy[0:CORR_WINDOWS-1];
  wire [CORR_SMP_W-1:0] corr_newest = corr_slot[CORR_WINDOWS-1];
  wire [CORR_E_W-1:0] corr_energy_new = {2'b00, square(
      corr_newest[0+:CORR_D_W]
  )} + {2'b00, square(
      corr_newest[CORR_D_W+:CORR_D_W]
  )} + {2'b00, square(
      corr_newest[2*CORR_D_W+:CORR_D_W]
  )} + {2'b00, square(
      corr_newest[3*CORR_D_W+:CORR_D_W]
  )};

  always @(posedge clk) begin
    if (corr_valid_x) begin
      for (k = 0; k < CORR_WINDOWS - 1; k = k + 1) begin
        corr_slot_energy[k] <= corr_slot_energy[k+1];
      end
      corr_slot_energy[CORR_WINDOWS-1] <= corr_energy_new;
    end
  end

  // Window energies over the first pass, held for the batch
  reg [CORR_EACC_W-1:0] corr_energy_acc[0:CORR_WINDOWS-1];

  always @(posedge clk) begin
    if (corr_mac_y && (corr_nid2_y == 2'd0)) begin
      for (k = 0; k < CORR_WINDOWS; k = k + 1) begin
        corr_energy_acc[k] <= ((corr_j_y == 7'd0) ? {CORR_EACC_W{1'b0}} : corr_energy_acc[k]) +
            {{(CORR_EACC_W - CORR_E_W) {1'b0}}, corr_slot_energy[k]};
      end
    end
    if (corr_dump_go && (corr_nid2_d == 2'd0) && (corr_j_d == CORR_J_LAST)) begin
      for (k = 0; k < CORR_WINDOWS; k = k + 1) begin
        corr_energy[k*CORR_EACC_W+:CORR_EACC_W] <= corr_energy_acc[k];
      end
    end
  end

  // Lanes: lane 2w + a correlates window w of antenna a
  genvar l;
  generate
    for (l = 0; l < CORR_LANES; l = l + 1) begin : g_lane
      // Lane 2w + a takes antenna a of slot w
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CORR_SMP_W-1:0] corr_sample = corr_slot[l/2];
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [CORR_D_W-1:0] corr_d_i = corr_sample[(l%2)*2*CORR_D_W+:CORR_D_W];
      wire signed [CORR_D_W-1:0] corr_d_q = corr_sample[(l%2)*2*CORR_D_W+CORR_D_W+:CORR_D_W];
      wire signed [CORR_P_W-1:0] corr_p_i = corr_replica_x[0+:CORR_P_W];
      wire signed [CORR_P_W-1:0] corr_p_q = corr_replica_x[CORR_P_W+:CORR_P_W];

      // Products of r conj(p)
      reg signed [CORR_PROD_W-1:0] corr_ii_y;
      reg signed [CORR_PROD_W-1:0] corr_qq_y;
      reg signed [CORR_PROD_W-1:0] corr_qi_y;
      reg signed [CORR_PROD_W-1:0] corr_iq_y;
      always @(posedge clk) begin
        corr_ii_y <= corr_d_i * corr_p_i;
        corr_qq_y <= corr_d_q * corr_p_q;
        corr_qi_y <= corr_d_q * corr_p_i;
        corr_iq_y <= corr_d_i * corr_p_q;
      end

      // Sums
      reg signed [CORR_CSUM_W-1:0] corr_re_z;
      reg signed [CORR_CSUM_W-1:0] corr_im_z;
      always @(posedge clk) begin
        corr_re_z <= corr_ii_y + corr_qq_y;
        corr_im_z <= corr_qi_y - corr_iq_y;
      end

      // Segment accumulation
      reg signed [CORR_ACC_W-1:0] corr_acc_re;
      reg signed [CORR_ACC_W-1:0] corr_acc_im;
      wire corr_seg_first = (corr_j_z[4:0] == 5'd0);
      wire signed [CORR_ACC_W-1:0] corr_base_re = corr_seg_first ? CORR_ACC_ZERO : corr_acc_re;
      wire signed [CORR_ACC_W-1:0] corr_base_im = corr_seg_first ? CORR_ACC_ZERO : corr_acc_im;
      always @(posedge clk) begin
        if (corr_mac_z) begin
          corr_acc_re <= corr_base_re + {{(CORR_ACC_W - CORR_CSUM_W) {corr_re_z[CORR_CSUM_W-1]}}, corr_re_z};
          corr_acc_im <= corr_base_im + {{(CORR_ACC_W - CORR_CSUM_W) {corr_im_z[CORR_CSUM_W-1]}}, corr_im_z};
        end
      end

      // Segment sum rounded to 11 bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [CORR_ACC_W-1:0] corr_bias_re = corr_acc_re + (1 <<< (CORR_SEG_SHIFT - 1));
      wire signed [CORR_ACC_W-1:0] corr_bias_im = corr_acc_im + (1 <<< (CORR_SEG_SHIFT - 1));
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [CORR_ROUND_W-1:0] corr_round_re = corr_bias_re[CORR_ACC_W-1:CORR_SEG_SHIFT];
      wire signed [CORR_ROUND_W-1:0] corr_round_im = corr_bias_im[CORR_ACC_W-1:CORR_SEG_SHIFT];
      wire [CORR_SEG_W-1:0] corr_seg_re = (corr_round_re > CORR_SEG_MAX) ? CORR_SEG_MAX[CORR_SEG_W-1:0] :
          (corr_round_re < CORR_SEG_MIN) ? CORR_SEG_MIN[CORR_SEG_W-1:0] : corr_round_re[CORR_SEG_W-1:0];
      wire [CORR_SEG_W-1:0] corr_seg_im = (corr_round_im > CORR_SEG_MAX) ? CORR_SEG_MAX[CORR_SEG_W-1:0] :
          (corr_round_im < CORR_SEG_MIN) ? CORR_SEG_MIN[CORR_SEG_W-1:0] : corr_round_im[CORR_SEG_W-1:0];
      always @(posedge clk) begin
        if (corr_dump_go) begin
          corr_dump_data[l*2*CORR_SEG_W+:2*CORR_SEG_W] <= {corr_seg_im, corr_seg_re};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (corr_dump_go) begin
      corr_dump_nid2  <= corr_nid2_d;
      corr_dump_seg   <= corr_j_d[6:5];
      corr_dump_batch <= corr_batch_d;
      corr_dump_pos   <= corr_bpos_d;
      for (k = 0; k < CORR_WINDOWS; k = k + 1) begin
        corr_dump_wmask[k] <= !corr_nwin_known || (corr_batch_d + k[CORR_IDX_W-1:0] < corr_nwin);
      end
    end
  end

  // Finished when every tested window has been through the lanes
  assign corr_done = corr_started && corr_nwin_known && !corr_busy && (corr_batch >= corr_nwin) &&
      !corr_valid_r && !corr_valid_x && !corr_valid_y && !corr_valid_z && !corr_dump_go && !corr_dump_valid;

endmodule
