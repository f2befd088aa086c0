// PSS search

module rfl_pss_search (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         srst,
    input  wire         ing_smp_valid,
    input  wire [ 23:0] ing_smp_a0,
    input  wire [ 23:0] ing_smp_a1,
    input  wire [ 31:0] ing_smp_time,
    input  wire         ctl_ssb_mu,
    input  wire [ 15:0] ctl_ssb_shift,
    input  wire         ctl_search_start,
    input  wire [ 23:0] ctl_search_len,
    input  wire [ 15:0] ctl_search_thresh,
    input  wire [  7:0] ctl_search_spacing,
    output wire         pss_cap_wr,
    output wire [  9:0] pss_cap_wr_addr,
    output wire [ 31:0] pss_cap_wr_time,
    input  wire         fft_cap_rd_en,
    input  wire [  9:0] fft_cap_rd_addr,
    output wire [ 39:0] pss_cap_rd_data,
    output wire         pss_cand_valid,
    output wire [  1:0] pss_cand_entry,
    output wire [ 31:0] pss_cand_time,
    output wire [  9:0] pss_cand_pos,
    output wire [  1:0] pss_cand_nid2,
    output wire [ 15:0] pss_cand_rot,
    output wire [ 15:0] pss_cand_metric,
    output wire [  3:0] pss_peak_valid,
    output wire [127:0] pss_peak_time,
    output wire [  7:0] pss_peak_nid2,
    output wire [127:0] pss_peak_ffo,
    output wire [ 63:0] pss_peak_metric,
    output wire [  3:0] pss_peak_new,
    output wire         pss_search_busy,
    output reg          pss_search_end
);

  `include "rfl_defs.vh"

  localparam integer PSS_MIX_W = RFL_IQ_W + 1;
  localparam integer PSS_CHAIN_W = RFL_IQ_W + 2;
  localparam [2:0] SRCH_IDLE = 3'd0;
  localparam [2:0] SRCH_ARM = 3'd1;
  localparam [2:0] SRCH_RUN = 3'd2;
  localparam [2:0] SRCH_FLUSH = 3'd3;
  localparam [2:0] SRCH_DRAIN = 3'd4;

  // Chain numerology, a change restarts the chain
  reg  pss_mu;
  wire pss_chain_flush = (ctl_ssb_mu != pss_mu);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_mu <= 1'b0;
    end else begin
      pss_mu <= ctl_ssb_mu;
    end
  end

  // Mixer and first half-band
  wire mix_valid;
  wire [4*PSS_MIX_W-1:0] mix_word;
  wire [RFL_TIME_W-1:0] mix_time;
  wire hb1_valid;
  wire [4*PSS_MIX_W-1:0] hb1_word;
  wire [RFL_TIME_W-1:0] hb1_time;

  rfl_pss_mixer u_mixer (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .ing_smp_valid(ing_smp_valid),
      .ing_smp_a0   (ing_smp_a0),
      .ing_smp_a1   (ing_smp_a1),
      .ing_smp_time (ing_smp_time),
      .ctl_ssb_shift(ctl_ssb_shift),
      .mix_valid    (mix_valid),
      .mix_word     (mix_word),
      .mix_time     (mix_time)
  );

  rfl_pss_hb1 u_hb1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .srst     (srst),
      .hb1_flush(pss_chain_flush),
      .mix_valid(mix_valid),
      .mix_word (mix_word),
      .mix_time (mix_time),
      .hb1_valid(hb1_valid),
      .hb1_word (hb1_word),
      .hb1_time (hb1_time)
  );

  // Sharp half-band stages
  wire ssb_valid;
  wire [4*PSS_CHAIN_W-1:0] ssb_word;
  wire [RFL_TIME_W-1:0] ssb_time;
  wire [RFL_CAP_AW-1:0] ssb_addr;
  wire chain_pss_valid;
  wire [4*PSS_CHAIN_W-1:0] chain_pss_word;
  wire [RFL_TIME_W-1:0] chain_pss_time;
  wire [RFL_CAP_AW-1:0] chain_pss_pos;

  rfl_pss_hb_engine u_engine (
      .clk      (clk),
      .rst_n    (rst_n),
      .srst     (srst),
      .eng_flush(pss_chain_flush),
      .eng_mu   (pss_mu),
      .hb1_valid(hb1_valid),
      .hb1_word (hb1_word),
      .hb1_time (hb1_time),
      .ssb_valid(ssb_valid),
      .ssb_word (ssb_word),
      .ssb_time (ssb_time),
      .ssb_addr (ssb_addr),
      .pss_valid(chain_pss_valid),
      .pss_word (chain_pss_word),
      .pss_time (chain_pss_time),
      .pss_pos  (chain_pss_pos)
  );

  // Capture buffer
  rfl_pss_capture u_capture (
      .clk            (clk),
      .rst_n          (rst_n),
      .srst           (srst),
      .ssb_valid      (ssb_valid),
      .ssb_word       (ssb_word),
      .ssb_time       (ssb_time),
      .ssb_addr       (ssb_addr),
      .fft_cap_rd_en  (fft_cap_rd_en),
      .fft_cap_rd_addr(fft_cap_rd_addr),
      .pss_cap_wr     (pss_cap_wr),
      .pss_cap_wr_addr(pss_cap_wr_addr),
      .pss_cap_wr_time(pss_cap_wr_time),
      .pss_cap_rd_data(pss_cap_rd_data)
  );

  // Search window control
  reg [2:0] srch_state;
  reg srch_mu;
  reg [RFL_TIME_W-1:0] srch_time;
  reg [RFL_PSS_LEN_W-1:0] srch_len;
  reg [RFL_PSS_THRESH_W-1:0] srch_thresh;
  reg [RFL_PSS_SPACING_W-1:0] srch_spacing;
  wire srch_clear = ctl_search_start && !srst;
  wire srch_run = (srch_state == SRCH_RUN);
  wire srch_flush = (srch_state == SRCH_FLUSH);
  wire corr_done;
  wire met_idle;
  wire peak_idle;
  wire peak_valid;
  wire list_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_state <= SRCH_IDLE;
      srch_mu <= 1'b0;
      srch_len <= {RFL_PSS_LEN_W{1'b0}};
      srch_thresh <= {RFL_PSS_THRESH_W{1'b0}};
      srch_spacing <= {RFL_PSS_SPACING_W{1'b0}};
      pss_search_end <= 1'b0;
    end else if (srst) begin
      srch_state <= SRCH_IDLE;
      pss_search_end <= 1'b0;
    end else begin
      pss_search_end <= 1'b0;
      if (srch_clear) begin
        srch_state <= SRCH_ARM;
        srch_mu <= ctl_ssb_mu;
        srch_len <= ctl_search_len;
        srch_thresh <= ctl_search_thresh;
        srch_spacing <= ctl_search_spacing;
      end else begin
        case (srch_state)
          SRCH_ARM: begin
            if (ing_smp_valid) begin
              srch_state <= SRCH_RUN;
            end
          end
          SRCH_RUN: begin
            if (corr_done && met_idle && peak_idle) begin
              srch_state <= SRCH_FLUSH;
            end
          end
          SRCH_FLUSH: begin
            srch_state <= SRCH_DRAIN;
          end
          SRCH_DRAIN: begin
            if (!peak_valid && list_idle) begin
              srch_state <= SRCH_IDLE;
              pss_search_end <= 1'b1;
            end
          end
          default: begin
            srch_state <= SRCH_IDLE;
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if ((srch_state == SRCH_ARM) && ing_smp_valid && !srch_clear) begin
      srch_time <= ing_smp_time;
    end
  end

  assign pss_search_busy = (srch_state != SRCH_IDLE);

  // Correlator lanes and segment metrics
  wire [RFL_TIME_W-1:0] corr_time0;
  wire corr_dump_valid;
  wire [175:0] corr_dump_data;
  wire [1:0] corr_dump_nid2;
  wire [1:0] corr_dump_seg;
  wire [21:0] corr_dump_batch;
  wire [RFL_CAP_AW-1:0] corr_dump_pos;
  wire [3:0] corr_dump_wmask;
  wire [95:0] corr_energy;

  rfl_pss_corr u_corr (
      .clk            (clk),
      .rst_n          (rst_n),
      .srst           (srst),
      .srch_clear     (srch_clear),
      .srch_run       (srch_run),
      .srch_time      (srch_time),
      .srch_len       (srch_len),
      .pss_valid      (chain_pss_valid),
      .pss_word       (chain_pss_word),
      .pss_time       (chain_pss_time),
      .pss_pos        (chain_pss_pos),
      .corr_time0     (corr_time0),
      .corr_dump_valid(corr_dump_valid),
      .corr_dump_data (corr_dump_data),
      .corr_dump_nid2 (corr_dump_nid2),
      .corr_dump_seg  (corr_dump_seg),
      .corr_dump_batch(corr_dump_batch),
      .corr_dump_pos  (corr_dump_pos),
      .corr_dump_wmask(corr_dump_wmask),
      .corr_energy    (corr_energy),
      .corr_done      (corr_done)
  );

  wire met_valid;
  wire met_ready;
  wire [24:0] met_num;
  wire [23:0] met_energy;
  wire [51:0] met_phase;
  wire [1:0] met_nid2;
  wire [21:0] met_index;
  wire [RFL_CAP_AW-1:0] met_pos;

  rfl_pss_metric u_metric (
      .clk            (clk),
      .rst_n          (rst_n),
      .srst           (srst),
      .srch_clear     (srch_clear),
      .corr_dump_valid(corr_dump_valid),
      .corr_dump_data (corr_dump_data),
      .corr_dump_nid2 (corr_dump_nid2),
      .corr_dump_seg  (corr_dump_seg),
      .corr_dump_batch(corr_dump_batch),
      .corr_dump_pos  (corr_dump_pos),
      .corr_dump_wmask(corr_dump_wmask),
      .corr_energy    (corr_energy),
      .met_valid      (met_valid),
      .met_ready      (met_ready),
      .met_num        (met_num),
      .met_energy     (met_energy),
      .met_phase      (met_phase),
      .met_nid2       (met_nid2),
      .met_index      (met_index),
      .met_pos        (met_pos),
      .met_idle       (met_idle)
  );

  // Normalized metric and peak picking. The metric stream is read only by the
  // bound checker and the unit testbench.
  /* verilator lint_off UNUSEDSIGNAL */
  wire div_valid;
  wire [RFL_METRIC_W-1:0] div_metric;
  wire [1:0] div_nid2;
  wire [21:0] div_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire peak_ready;
  wire [1:0] peak_nid2;
  wire [21:0] peak_index;
  wire [RFL_CAP_AW-1:0] peak_pos;
  wire [RFL_METRIC_W-1:0] peak_metric;
  wire [51:0] peak_phase;

  rfl_pss_peak u_peak (
      .clk         (clk),
      .rst_n       (rst_n),
      .srst        (srst),
      .srch_clear  (srch_clear),
      .srch_flush  (srch_flush),
      .srch_thresh (srch_thresh),
      .srch_spacing(srch_spacing),
      .met_valid   (met_valid),
      .met_ready   (met_ready),
      .met_num     (met_num),
      .met_energy  (met_energy),
      .met_phase   (met_phase),
      .met_nid2    (met_nid2),
      .met_index   (met_index),
      .met_pos     (met_pos),
      .div_valid   (div_valid),
      .div_metric  (div_metric),
      .div_nid2    (div_nid2),
      .div_index   (div_index),
      .peak_valid  (peak_valid),
      .peak_ready  (peak_ready),
      .peak_nid2   (peak_nid2),
      .peak_index  (peak_index),
      .peak_pos    (peak_pos),
      .peak_metric (peak_metric),
      .peak_phase  (peak_phase),
      .peak_idle   (peak_idle)
  );

  // Frequency offset and the ranked list
  rfl_pss_list u_list (
      .clk            (clk),
      .rst_n          (rst_n),
      .srst           (srst),
      .srch_clear     (srch_clear),
      .srch_mu        (srch_mu),
      .srch_time0     (corr_time0),
      .peak_valid     (peak_valid),
      .peak_ready     (peak_ready),
      .peak_nid2      (peak_nid2),
      .peak_index     (peak_index),
      .peak_pos       (peak_pos),
      .peak_metric    (peak_metric),
      .peak_phase     (peak_phase),
      .pss_cand_valid (pss_cand_valid),
      .pss_cand_entry (pss_cand_entry),
      .pss_cand_time  (pss_cand_time),
      .pss_cand_pos   (pss_cand_pos),
      .pss_cand_nid2  (pss_cand_nid2),
      .pss_cand_rot   (pss_cand_rot),
      .pss_cand_metric(pss_cand_metric),
      .pss_peak_valid (pss_peak_valid),
      .pss_peak_time  (pss_peak_time),
      .pss_peak_nid2  (pss_peak_nid2),
      .pss_peak_ffo   (pss_peak_ffo),
      .pss_peak_metric(pss_peak_metric),
      .pss_peak_new   (pss_peak_new),
      .list_idle      (list_idle)
  );

endmodule
