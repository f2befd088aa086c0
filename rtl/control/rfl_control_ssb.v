// SSB path registers and results

module rfl_control_ssb (
    clk,
    rst_n,
    srst,
    ssb_we,
    ssb_addr,
    ssb_wdata,
    ssb_wmask,
    ssb_hit_rw,
    ssb_hit_ro,
    ssb_rdata,
    ctl_ssb_mu,
    ctl_ssb_case,
    ctl_ssb_l8,
    ctl_ssb_shift,
    ctl_search_start,
    ctl_search_len,
    ctl_search_thresh,
    ctl_search_spacing,
    ctl_search_det,
    ctl_serv_en,
    ctl_serv_nid,
    ctl_serv_index,
    ctl_serv_hf,
    ctl_serv_period,
    ctl_ssb_share,
    ctl_nbr_en,
    ctl_nbr_nid,
    ctl_nbr_offset,
    pss_peak_valid,
    pss_peak_time,
    pss_peak_nid2,
    pss_peak_ffo,
    ssb_res_ffo,
    pss_peak_metric,
    ssb_res_detected,
    ssb_res_nid,
    ssb_res_index,
    ssb_res_half,
    ssb_res_hf_time,
    ssb_res_rsrp,
    ssb_res_sinr,
    ssb_search_done,
    ssb_meas_valid,
    ssb_meas_time,
    ssb_meas_rsrp,
    ssb_meas_sinr,
    ssb_meas_count,
    ssb_meas_skipped
);

  `include "rfl_defs.vh"
  `include "rfl_regs.vh"

  localparam integer SHIFT_W = 16;
  localparam integer LEN_W = 24;
  localparam integer THRESH_W = 16;
  localparam integer SPACING_W = 8;
  localparam integer DET_W = 16;
  localparam integer PERIOD_W = 3;
  localparam integer SHARE_W = 4;
  localparam integer OFFSET_W = 16;
  localparam integer COUNT_W = 16;
  localparam integer NBR_AW = 2;
  localparam integer PEAK_AW = 2;
  localparam integer CELL_AW = 3;
  localparam integer FIELD_W = 3;

  // Defined bits of each register
  localparam [31:0] MASK_SSB_CFG = 32'hFFFF_000F;
  localparam [31:0] MASK_SEARCH_LEN = 32'h00FF_FFFF;
  localparam [31:0] MASK_SEARCH_THRESH = 32'h00FF_FFFF;
  localparam [31:0] MASK_SEARCH_DET = 32'h0000_FFFF;
  localparam [31:0] MASK_SERV = 32'h807F_03FF;
  localparam [31:0] MASK_SHARE = 32'h0000_000F;
  localparam [31:0] MASK_NBR_CELL = 32'h8000_03FF;
  localparam [31:0] MASK_NBR_OFFSET = 32'h0000_FFFF;

  // Address windows of the register arrays
  localparam integer NBR_SPAN_INT = RFL_NBR_STRIDE * RFL_NNBR;
  localparam integer PEAK_SPAN_INT = RFL_PEAK_STRIDE * RFL_NPEAK;
  localparam integer MEAS_SPAN_INT = RFL_MEAS_STRIDE * RFL_NMEAS;
  localparam [RFL_APB_AW-1:0] NBR_SPAN = NBR_SPAN_INT[RFL_APB_AW-1:0];
  localparam [RFL_APB_AW-1:0] PEAK_SPAN = PEAK_SPAN_INT[RFL_APB_AW-1:0];
  localparam [RFL_APB_AW-1:0] MEAS_SPAN = MEAS_SPAN_INT[RFL_APB_AW-1:0];
  localparam [FIELD_W-1:0] PEAK_TIME = RFL_PEAK_TIME[FIELD_W+1:2];
  localparam [FIELD_W-1:0] PEAK_CELL = RFL_PEAK_CELL[FIELD_W+1:2];
  localparam [FIELD_W-1:0] PEAK_HF_TIME = RFL_PEAK_HF_TIME[FIELD_W+1:2];
  localparam [FIELD_W-1:0] PEAK_FFO = RFL_PEAK_FFO[FIELD_W+1:2];
  localparam [FIELD_W-1:0] PEAK_RSRP = RFL_PEAK_RSRP[FIELD_W+1:2];
  localparam [FIELD_W-1:0] PEAK_SINR = RFL_PEAK_SINR[FIELD_W+1:2];
  localparam [FIELD_W-1:0] PEAK_METRIC = RFL_PEAK_METRIC[FIELD_W+1:2];
  localparam [1:0] MEAS_TIME = RFL_MEAS_TIME[3:2];
  localparam [1:0] MEAS_RSRP = RFL_MEAS_RSRP[3:2];
  localparam [1:0] MEAS_SINR = RFL_MEAS_SINR[3:2];

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire ssb_we;
  input wire [RFL_APB_AW-1:0] ssb_addr;
  input wire [31:0] ssb_wdata;
  input wire [31:0] ssb_wmask;
  output wire ssb_hit_rw;
  output wire ssb_hit_ro;
  output reg [31:0] ssb_rdata;
  output reg ctl_ssb_mu;
  output reg [1:0] ctl_ssb_case;
  output reg ctl_ssb_l8;
  output reg [SHIFT_W-1:0] ctl_ssb_shift;
  output reg ctl_search_start;
  output reg [LEN_W-1:0] ctl_search_len;
  output reg [THRESH_W-1:0] ctl_search_thresh;
  output reg [SPACING_W-1:0] ctl_search_spacing;
  output reg [DET_W-1:0] ctl_search_det;
  output reg ctl_serv_en;
  output reg [RFL_NID_W-1:0] ctl_serv_nid;
  output reg [RFL_SSB_IDX_W-1:0] ctl_serv_index;
  output reg ctl_serv_hf;
  output reg [PERIOD_W-1:0] ctl_serv_period;
  output reg [SHARE_W-1:0] ctl_ssb_share;
  output reg [RFL_NNBR-1:0] ctl_nbr_en;
  output reg [RFL_NNBR*RFL_NID_W-1:0] ctl_nbr_nid;
  output reg [RFL_NNBR*OFFSET_W-1:0] ctl_nbr_offset;
  input wire [RFL_NPEAK-1:0] pss_peak_valid;
  input wire [RFL_NPEAK*RFL_TIME_W-1:0] pss_peak_time;
  input wire [RFL_NPEAK*RFL_NID2_W-1:0] pss_peak_nid2;
  input wire [RFL_NPEAK*32-1:0] pss_peak_ffo;
  input wire [RFL_NPEAK*32-1:0] ssb_res_ffo;
  input wire [RFL_NPEAK*RFL_METRIC_W-1:0] pss_peak_metric;
  input wire [RFL_NPEAK-1:0] ssb_res_detected;
  input wire [RFL_NPEAK*RFL_NID_W-1:0] ssb_res_nid;
  input wire [RFL_NPEAK*RFL_SSB_IDX_W-1:0] ssb_res_index;
  input wire [RFL_NPEAK-1:0] ssb_res_half;
  input wire [RFL_NPEAK*RFL_TIME_W-1:0] ssb_res_hf_time;
  input wire [RFL_NPEAK*RFL_RSRP_W-1:0] ssb_res_rsrp;
  input wire [RFL_NPEAK*RFL_SSINR_W-1:0] ssb_res_sinr;
  input wire ssb_search_done;
  input wire [RFL_NMEAS-1:0] ssb_meas_valid;
  input wire [RFL_NMEAS*RFL_TIME_W-1:0] ssb_meas_time;
  input wire [RFL_NMEAS*RFL_RSRP_W-1:0] ssb_meas_rsrp;
  input wire [RFL_NMEAS*RFL_SSINR_W-1:0] ssb_meas_sinr;
  input wire [RFL_NMEAS*COUNT_W-1:0] ssb_meas_count;
  input wire [RFL_NMEAS-1:0] ssb_meas_skipped;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] byte_mask;
    input [31:0] field_mask;
    begin
      merge = ((old_value & ~byte_mask) | (new_value & byte_mask)) & field_mask;
    end
  endfunction

  // Decode
  wire aligned = (ssb_addr[1:0] == 2'b00);
  wire hit_cfg = aligned && (ssb_addr == RFL_REG_SSB_CFG);
  wire hit_search = aligned && (ssb_addr == RFL_REG_SEARCH);
  wire hit_len = aligned && (ssb_addr == RFL_REG_SEARCH_LEN);
  wire hit_thresh = aligned && (ssb_addr == RFL_REG_SEARCH_THRESH);
  wire hit_det = aligned && (ssb_addr == RFL_REG_SEARCH_DET);
  wire hit_serv = aligned && (ssb_addr == RFL_REG_SSB_SERV);
  wire hit_share = aligned && (ssb_addr == RFL_REG_SSB_SHARE);

  wire [RFL_APB_AW-1:0] nbr_offset_addr = ssb_addr - RFL_REG_NBR_BASE;
  wire [RFL_APB_AW-1:0] peak_offset_addr = ssb_addr - RFL_REG_PEAK_BASE;
  wire [RFL_APB_AW-1:0] meas_offset_addr = ssb_addr - RFL_REG_MEAS_BASE;
  wire hit_nbr = aligned && (ssb_addr >= RFL_REG_NBR_BASE) && (nbr_offset_addr < NBR_SPAN);
  wire [NBR_AW-1:0] nbr_sel = nbr_offset_addr[3+:NBR_AW];
  wire nbr_is_offset = nbr_offset_addr[2];

  wire [PEAK_AW-1:0] peak_sel = peak_offset_addr[5+:PEAK_AW];
  wire [FIELD_W-1:0] peak_field = peak_offset_addr[2+:FIELD_W];
  wire hit_peak = aligned && (ssb_addr >= RFL_REG_PEAK_BASE) && (peak_offset_addr < PEAK_SPAN)
      && (peak_field <= PEAK_METRIC);

  wire [CELL_AW-1:0] meas_sel = meas_offset_addr[4+:CELL_AW];
  wire [1:0] meas_field = meas_offset_addr[3:2];
  wire hit_meas = aligned && (ssb_addr >= RFL_REG_MEAS_BASE) && (meas_offset_addr < MEAS_SPAN);

  assign ssb_hit_rw = hit_cfg || hit_search || hit_len || hit_thresh || hit_det || hit_serv
      || hit_share || hit_nbr;
  assign ssb_hit_ro = hit_peak || hit_meas;

  // Register words as read back
  wire [31:0] cfg_word = {ctl_ssb_shift, 12'd0, ctl_ssb_l8, ctl_ssb_case, ctl_ssb_mu};
  wire [31:0] len_word = {8'd0, ctl_search_len};
  wire [31:0] thresh_word = {8'd0, ctl_search_spacing, ctl_search_thresh};
  wire [31:0] det_word = {16'd0, ctl_search_det};
  wire [31:0] serv_word = {
    ctl_serv_en, 8'd0, ctl_serv_period, ctl_serv_hf, ctl_serv_index, 6'd0, ctl_serv_nid
  };
  wire [31:0] share_word = {28'd0, ctl_ssb_share};
  wire [31:0] nbr_cell_word = {
    ctl_nbr_en[nbr_sel], 21'd0, ctl_nbr_nid[nbr_sel*RFL_NID_W+:RFL_NID_W]
  };
  wire [31:0] nbr_offset_word = {16'd0, ctl_nbr_offset[nbr_sel*OFFSET_W+:OFFSET_W]};

  // Merge the strobed bytes. Only the defined fields are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] cfg_new = merge(cfg_word, ssb_wdata, ssb_wmask, MASK_SSB_CFG);
  wire [31:0] len_new = merge(len_word, ssb_wdata, ssb_wmask, MASK_SEARCH_LEN);
  wire [31:0] thresh_new = merge(thresh_word, ssb_wdata, ssb_wmask, MASK_SEARCH_THRESH);
  wire [31:0] det_new = merge(det_word, ssb_wdata, ssb_wmask, MASK_SEARCH_DET);
  wire [31:0] serv_new = merge(serv_word, ssb_wdata, ssb_wmask, MASK_SERV);
  wire [31:0] share_new = merge(share_word, ssb_wdata, ssb_wmask, MASK_SHARE);
  wire [31:0] nbr_cell_new = merge(nbr_cell_word, ssb_wdata, ssb_wmask, MASK_NBR_CELL);
  wire [31:0] nbr_offset_new = merge(nbr_offset_word, ssb_wdata, ssb_wmask, MASK_NBR_OFFSET);
  /* verilator lint_on UNUSEDSIGNAL */

  // Configuration registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_ssb_mu         <= 1'b0;
      ctl_ssb_case       <= 2'd0;
      ctl_ssb_l8         <= 1'b0;
      ctl_ssb_shift      <= {SHIFT_W{1'b0}};
      ctl_search_len     <= RFL_SEARCH_LEN_RESET[LEN_W-1:0];
      ctl_search_thresh  <= RFL_SEARCH_THRESH_RESET[RFL_SRT_THRESH_LSB+:THRESH_W];
      ctl_search_spacing <= RFL_SEARCH_THRESH_RESET[RFL_SRT_SPACING_LSB+:SPACING_W];
      ctl_search_det     <= RFL_SEARCH_DET_RESET[DET_W-1:0];
      ctl_serv_en        <= 1'b0;
      ctl_serv_nid       <= {RFL_NID_W{1'b0}};
      ctl_serv_index     <= {RFL_SSB_IDX_W{1'b0}};
      ctl_serv_hf        <= 1'b0;
      ctl_serv_period    <= {PERIOD_W{1'b0}};
      ctl_ssb_share      <= {SHARE_W{1'b0}};
      ctl_nbr_en         <= {RFL_NNBR{1'b0}};
      ctl_nbr_nid        <= {(RFL_NNBR * RFL_NID_W) {1'b0}};
      ctl_nbr_offset     <= {(RFL_NNBR * OFFSET_W) {1'b0}};
    end else if (ssb_we) begin
      if (hit_cfg) begin
        ctl_ssb_mu    <= cfg_new[RFL_SSBC_MU];
        ctl_ssb_case  <= cfg_new[RFL_SSBC_CASE_LSB+:2];
        ctl_ssb_l8    <= cfg_new[RFL_SSBC_L8];
        ctl_ssb_shift <= cfg_new[RFL_SSBC_SHIFT_LSB+:SHIFT_W];
      end
      if (hit_len) ctl_search_len <= len_new[LEN_W-1:0];
      if (hit_thresh) begin
        ctl_search_thresh  <= thresh_new[RFL_SRT_THRESH_LSB+:THRESH_W];
        ctl_search_spacing <= thresh_new[RFL_SRT_SPACING_LSB+:SPACING_W];
      end
      if (hit_det) ctl_search_det <= det_new[DET_W-1:0];
      if (hit_serv) begin
        ctl_serv_en     <= serv_new[RFL_SERV_EN];
        ctl_serv_nid    <= serv_new[RFL_SERV_NID_LSB+:RFL_NID_W];
        ctl_serv_index  <= serv_new[RFL_SERV_INDEX_LSB+:RFL_SSB_IDX_W];
        ctl_serv_hf     <= serv_new[RFL_SERV_HF];
        ctl_serv_period <= serv_new[RFL_SERV_PERIOD_LSB+:PERIOD_W];
      end
      if (hit_share) ctl_ssb_share <= share_new[SHARE_W-1:0];
      if (hit_nbr && !nbr_is_offset) begin
        ctl_nbr_en[nbr_sel] <= nbr_cell_new[RFL_NBR_EN];
        ctl_nbr_nid[nbr_sel*RFL_NID_W+:RFL_NID_W] <= nbr_cell_new[RFL_NBR_NID_LSB+:RFL_NID_W];
      end
      if (hit_nbr && nbr_is_offset) begin
        ctl_nbr_offset[nbr_sel*OFFSET_W+:OFFSET_W] <= nbr_offset_new[OFFSET_W-1:0];
      end
    end
  end

  // Search start and running flag. A start during a soft reset is dropped,
  // because the search unit is held in reset and would never end it.
  reg search_run;
  wire search_write = ssb_we && hit_search && ssb_wdata[RFL_SEARCH_START]
      && ssb_wmask[RFL_SEARCH_START];
  wire search_go = search_write && !search_run && !srst;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_run       <= 1'b0;
      ctl_search_start <= 1'b0;
    end else if (srst) begin
      search_run       <= 1'b0;
      ctl_search_start <= 1'b0;
    end else begin
      ctl_search_start <= search_go;
      if (search_go) begin
        search_run <= 1'b1;
      end else if (ssb_search_done) begin
        search_run <= 1'b0;
      end
    end
  end

  // Search results, zero without a peak and detection fields only once detected
  wire peak_valid = pss_peak_valid[peak_sel];
  wire peak_detected = ssb_res_detected[peak_sel];
  wire [RFL_NID_W-1:0] peak_nid = peak_detected ? ssb_res_nid[peak_sel*RFL_NID_W+:RFL_NID_W]
      : {RFL_NID_W{1'b0}};
  wire [RFL_SSB_IDX_W-1:0] peak_index = peak_detected
      ? ssb_res_index[peak_sel*RFL_SSB_IDX_W+:RFL_SSB_IDX_W] : {RFL_SSB_IDX_W{1'b0}};
  wire peak_half = peak_detected && ssb_res_half[peak_sel];
  wire [31:0] peak_cell_word = {
    peak_detected,
    peak_valid,
    4'd0,
    peak_nid,
    8'd0,
    peak_half,
    peak_index,
    2'd0,
    peak_valid ? pss_peak_nid2[peak_sel*RFL_NID2_W+:RFL_NID2_W] : {RFL_NID2_W{1'b0}}
  };

  reg [31:0] peak_word;

  always @(*) begin
    case (peak_field)
      PEAK_TIME: peak_word = peak_valid ? pss_peak_time[peak_sel*RFL_TIME_W+:RFL_TIME_W] : 32'd0;
      PEAK_CELL: peak_word = peak_cell_word;
      PEAK_HF_TIME:
      peak_word = peak_detected ? ssb_res_hf_time[peak_sel*RFL_TIME_W+:RFL_TIME_W] : 32'd0;
      PEAK_FFO:
      peak_word = peak_detected ? ssb_res_ffo[peak_sel*32+:32]
          : peak_valid ? pss_peak_ffo[peak_sel*32+:32] : 32'd0;
      PEAK_RSRP: peak_word = peak_detected ? ssb_res_rsrp[peak_sel*RFL_RSRP_W+:RFL_RSRP_W] : 32'd0;
      PEAK_SINR:
      peak_word = peak_detected ? {16'd0, ssb_res_sinr[peak_sel*RFL_SSINR_W+:RFL_SSINR_W]} : 32'd0;
      default:
      peak_word = peak_valid ? {16'd0, pss_peak_metric[peak_sel*RFL_METRIC_W+:RFL_METRIC_W]} : 32'd0;
    endcase
  end

  // Connected-mode results
  reg [31:0] meas_word;

  always @(*) begin
    case (meas_field)
      MEAS_TIME: meas_word = ssb_meas_time[meas_sel*RFL_TIME_W+:RFL_TIME_W];
      MEAS_RSRP: meas_word = ssb_meas_rsrp[meas_sel*RFL_RSRP_W+:RFL_RSRP_W];
      MEAS_SINR: meas_word = {16'd0, ssb_meas_sinr[meas_sel*RFL_SSINR_W+:RFL_SSINR_W]};
      default: begin
        meas_word = {
          ssb_meas_valid[meas_sel],
          14'd0,
          ssb_meas_skipped[meas_sel],
          ssb_meas_count[meas_sel*COUNT_W+:COUNT_W]
        };
      end
    endcase
  end

  // Read back
  always @(*) begin
    ssb_rdata = 32'd0;
    if (hit_cfg) ssb_rdata = cfg_word;
    if (hit_search) ssb_rdata = {31'd0, search_run};
    if (hit_len) ssb_rdata = len_word;
    if (hit_thresh) ssb_rdata = thresh_word;
    if (hit_det) ssb_rdata = det_word;
    if (hit_serv) ssb_rdata = serv_word;
    if (hit_share) ssb_rdata = share_word;
    if (hit_nbr) ssb_rdata = nbr_is_offset ? nbr_offset_word : nbr_cell_word;
    if (hit_peak) ssb_rdata = peak_word;
    if (hit_meas) ssb_rdata = meas_word;
  end

endmodule
