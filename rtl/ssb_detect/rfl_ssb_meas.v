// Connected-mode measurement results and tracking references

module rfl_ssb_meas #(
    parameter integer REF_IN_W = 32
) (
    clk,
    rst_n,
    srst,
    meas_post,
    meas_cell,
    meas_skip,
    meas_time,
    meas_rsrp,
    meas_sinr,
    trk_post,
    trk_time,
    trk_phase_re,
    trk_phase_im,
    trk_slope_re,
    trk_slope_im,
    ssb_meas_valid,
    ssb_meas_time,
    ssb_meas_rsrp,
    ssb_meas_sinr,
    ssb_meas_count,
    ssb_meas_skipped,
    ssb_meas_post,
    ssb_skipped,
    ssb_trk_valid,
    ssb_trk_phase,
    ssb_trk_slope,
    ssb_trk_time,
    meas_serv_eref_valid,
    meas_serv_eref
);

  `include "rfl_defs.vh"

  localparam integer CELL_W = 3;
  localparam integer PART_W = RFL_TRK_REF_W / 2;
  localparam integer SHIFT_W = 5;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire meas_post;
  input wire [CELL_W-1:0] meas_cell;
  input wire meas_skip;
  input wire [RFL_TIME_W-1:0] meas_time;
  input wire [RFL_RSRP_W-1:0] meas_rsrp;
  input wire [RFL_SSINR_W-1:0] meas_sinr;
  input wire trk_post;
  input wire [RFL_TIME_W-1:0] trk_time;
  input wire [REF_IN_W-1:0] trk_phase_re;
  input wire [REF_IN_W-1:0] trk_phase_im;
  input wire [REF_IN_W-1:0] trk_slope_re;
  input wire [REF_IN_W-1:0] trk_slope_im;
  output reg [RFL_NCELL-1:0] ssb_meas_valid;
  output wire [RFL_NCELL*RFL_TIME_W-1:0] ssb_meas_time;
  output wire [RFL_NCELL*RFL_RSRP_W-1:0] ssb_meas_rsrp;
  output wire [RFL_NCELL*RFL_SSINR_W-1:0] ssb_meas_sinr;
  output wire [RFL_NCELL*RFL_MEAS_CNT_W-1:0] ssb_meas_count;
  output reg [RFL_NCELL-1:0] ssb_meas_skipped;
  output reg ssb_meas_post;
  output reg ssb_skipped;
  output reg ssb_trk_valid;
  output reg [RFL_TRK_REF_W-1:0] ssb_trk_phase;
  output reg [RFL_TRK_REF_W-1:0] ssb_trk_slope;
  output reg [RFL_TIME_W-1:0] ssb_trk_time;
  output reg meas_serv_eref_valid;
  output reg [RFL_EXP_W-1:0] meas_serv_eref;

  reg [RFL_TIME_W-1:0] res_time[0:RFL_NCELL-1];
  reg [RFL_RSRP_W-1:0] res_rsrp[0:RFL_NCELL-1];
  reg [RFL_SSINR_W-1:0] res_sinr[0:RFL_NCELL-1];
  reg [RFL_MEAS_CNT_W-1:0] res_count[0:RFL_NCELL-1];
  integer c;

  // Result sets per cell
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssb_meas_valid <= {RFL_NCELL{1'b0}};
      ssb_meas_skipped <= {RFL_NCELL{1'b0}};
      ssb_meas_post <= 1'b0;
      ssb_skipped <= 1'b0;
      for (c = 0; c < RFL_NCELL; c = c + 1) begin
        res_time[c]  <= {RFL_TIME_W{1'b0}};
        res_rsrp[c]  <= {RFL_RSRP_W{1'b0}};
        res_sinr[c]  <= {RFL_SSINR_W{1'b0}};
        res_count[c] <= {RFL_MEAS_CNT_W{1'b0}};
      end
    end else if (srst) begin
      ssb_meas_valid <= {RFL_NCELL{1'b0}};
      ssb_meas_skipped <= {RFL_NCELL{1'b0}};
      ssb_meas_post <= 1'b0;
      ssb_skipped <= 1'b0;
      for (c = 0; c < RFL_NCELL; c = c + 1) begin
        res_time[c]  <= {RFL_TIME_W{1'b0}};
        res_rsrp[c]  <= {RFL_RSRP_W{1'b0}};
        res_sinr[c]  <= {RFL_SSINR_W{1'b0}};
        res_count[c] <= {RFL_MEAS_CNT_W{1'b0}};
      end
    end else begin
      ssb_meas_post <= meas_post && !meas_skip;
      ssb_skipped   <= meas_post && meas_skip;
      for (c = 0; c < RFL_NCELL; c = c + 1) begin
        if (meas_post && (meas_cell == c[CELL_W-1:0])) begin
          ssb_meas_skipped[c] <= meas_skip;
          if (!meas_skip) begin
            ssb_meas_valid[c] <= 1'b1;
            res_time[c] <= meas_time;
            res_rsrp[c] <= meas_rsrp;
            res_sinr[c] <= meas_sinr;
            res_count[c] <= res_count[c] + 1'b1;
          end
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < RFL_NCELL; g = g + 1) begin : g_res
      assign ssb_meas_time[g*RFL_TIME_W+:RFL_TIME_W] = res_time[g];
      assign ssb_meas_rsrp[g*RFL_RSRP_W+:RFL_RSRP_W] = res_rsrp[g];
      assign ssb_meas_sinr[g*RFL_SSINR_W+:RFL_SSINR_W] = res_sinr[g];
      assign ssb_meas_count[g*RFL_MEAS_CNT_W+:RFL_MEAS_CNT_W] = res_count[g];
    end
  endgenerate

  // PBCH scale from the serving cell's RSRP R: E = floor(p / 2) - 6 with p
  // the highest set bit of R, at least 3, and the reference exponent E - 3
  localparam integer TOP_W = 5;
  localparam [RFL_EXP_W-1:0] EREF_BASE = 4'd9;

  function [TOP_W-1:0] top_bit;
    input [RFL_RSRP_W-1:0] value;
    integer b;
    begin
      top_bit = {TOP_W{1'b0}};
      for (b = 0; b < RFL_RSRP_W; b = b + 1) begin
        if (value[b]) begin
          top_bit = b[TOP_W-1:0];
        end
      end
    end
  endfunction

  // Bit 0 of the position does not change floor(p / 2)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TOP_W-1:0] serv_top = top_bit(res_rsrp[0]);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RFL_EXP_W-1:0] serv_half = serv_top[TOP_W-1:1];
  wire [RFL_EXP_W-1:0] serv_eref_raw = (serv_half > EREF_BASE) ? serv_half - EREF_BASE :
      {RFL_EXP_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_serv_eref_valid <= 1'b0;
      meas_serv_eref <= {RFL_EXP_W{1'b0}};
    end else if (srst) begin
      meas_serv_eref_valid <= 1'b0;
      meas_serv_eref <= {RFL_EXP_W{1'b0}};
    end else begin
      meas_serv_eref_valid <= ssb_meas_valid[0] && (res_rsrp[0] != {RFL_RSRP_W{1'b0}});
      meas_serv_eref <= serv_eref_raw;
    end
  end

  // Tracking references, each scaled by a power of two so that its larger
  // part fills the 16-bit field
  function [SHIFT_W-1:0] fit_shift;
    input [REF_IN_W-1:0] re;
    input [REF_IN_W-1:0] im;
    reg [REF_IN_W-1:0] mag;
    integer b;
    begin
      mag = (re[REF_IN_W-1] ? ~re : re) | (im[REF_IN_W-1] ? ~im : im);
      fit_shift = {SHIFT_W{1'b0}};
      for (b = PART_W - 1; b < REF_IN_W - 1; b = b + 1) begin
        if (mag[b]) begin
          fit_shift = b[SHIFT_W-1:0] - (PART_W[SHIFT_W-1:0] - 5'd2);
        end
      end
    end
  endfunction

  reg trk_stage;
  reg [RFL_TIME_W-1:0] trk_time_d;
  reg [SHIFT_W-1:0] phase_shift;
  reg [SHIFT_W-1:0] slope_shift;
  // The sums hold their values until the next occasion starts, so they are
  // shifted where they are kept. Only the low 16 bits of each scaled part
  // are sent.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REF_IN_W-1:0] phase_re_sh = $signed(trk_phase_re) >>> phase_shift;
  wire [REF_IN_W-1:0] phase_im_sh = $signed(trk_phase_im) >>> phase_shift;
  wire [REF_IN_W-1:0] slope_re_sh = $signed(trk_slope_re) >>> slope_shift;
  wire [REF_IN_W-1:0] slope_im_sh = $signed(trk_slope_im) >>> slope_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_stage <= 1'b0;
      ssb_trk_valid <= 1'b0;
      ssb_trk_phase <= {RFL_TRK_REF_W{1'b0}};
      ssb_trk_slope <= {RFL_TRK_REF_W{1'b0}};
      ssb_trk_time <= {RFL_TIME_W{1'b0}};
    end else if (srst) begin
      trk_stage <= 1'b0;
      ssb_trk_valid <= 1'b0;
      ssb_trk_phase <= {RFL_TRK_REF_W{1'b0}};
      ssb_trk_slope <= {RFL_TRK_REF_W{1'b0}};
      ssb_trk_time <= {RFL_TIME_W{1'b0}};
    end else begin
      trk_stage <= trk_post;
      ssb_trk_valid <= trk_stage;
      if (trk_stage) begin
        ssb_trk_phase <= {phase_im_sh[PART_W-1:0], phase_re_sh[PART_W-1:0]};
        ssb_trk_slope <= {slope_im_sh[PART_W-1:0], slope_re_sh[PART_W-1:0]};
        ssb_trk_time  <= trk_time_d;
      end
    end
  end

  always @(posedge clk) begin
    if (trk_post) begin
      trk_time_d  <= trk_time;
      phase_shift <= fit_shift(trk_phase_re, trk_phase_im);
      slope_shift <= fit_shift(trk_slope_re, trk_slope_im);
    end
  end

endmodule
