// Search candidates, replacement rule and peak results

module rfl_ssb_cand (
    clk,
    rst_n,
    srst,
    ctl_ssb_mu,
    pss_cand_valid,
    pss_cand_entry,
    pss_cand_pos,
    pss_cand_nid2,
    pss_cand_rot,
    pss_cand_metric,
    pss_peak_new,
    pss_search_busy,
    pss_search_end,
    cap_last_addr,
    cap_last_time,
    det_idle,
    det_finish,
    det_detected,
    det_nid,
    det_index,
    det_half,
    det_hf_time,
    det_rsrp,
    det_sinr,
    det_ffo,
    cand_start,
    cand_abort,
    cand_active,
    cand_nid2,
    cand_rot,
    cand_t_win,
    ssb_res_detected,
    ssb_res_nid,
    ssb_res_index,
    ssb_res_half,
    ssb_res_hf_time,
    ssb_res_rsrp,
    ssb_res_sinr,
    ssb_res_ffo,
    ssb_search_done
);

  `include "rfl_defs.vh"

  localparam integer NPEAK = 4;
  localparam integer ENTRY_W = 2;
  localparam integer ADVANCE = 4;
  localparam [ENTRY_W-1:0] LAST_ENTRY = 2'd3;
  localparam [RFL_CAP_AW:0] CAP_DEPTH = 11'd768;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire ctl_ssb_mu;
  input wire pss_cand_valid;
  input wire [ENTRY_W-1:0] pss_cand_entry;
  input wire [RFL_CAP_AW-1:0] pss_cand_pos;
  input wire [RFL_NID2_W-1:0] pss_cand_nid2;
  input wire [RFL_SSB_ROT_W-1:0] pss_cand_rot;
  input wire [RFL_METRIC_W-1:0] pss_cand_metric;
  input wire [NPEAK-1:0] pss_peak_new;
  input wire pss_search_busy;
  input wire pss_search_end;
  input wire [RFL_CAP_AW-1:0] cap_last_addr;
  input wire [RFL_TIME_W-1:0] cap_last_time;
  input wire det_idle;
  input wire det_finish;
  input wire det_detected;
  input wire [RFL_NID_W-1:0] det_nid;
  input wire [RFL_SSB_IDX_W-1:0] det_index;
  input wire det_half;
  input wire [RFL_TIME_W-1:0] det_hf_time;
  input wire [RFL_RSRP_W-1:0] det_rsrp;
  input wire [RFL_SSINR_W-1:0] det_sinr;
  input wire [RFL_TIME_W-1:0] det_ffo;
  output wire cand_start;
  output wire cand_abort;
  output reg cand_active;
  output reg [RFL_NID2_W-1:0] cand_nid2;
  output reg [RFL_SSB_ROT_W-1:0] cand_rot;
  output reg [RFL_TIME_W-1:0] cand_t_win;
  output reg [NPEAK-1:0] ssb_res_detected;
  output wire [NPEAK*RFL_NID_W-1:0] ssb_res_nid;
  output wire [NPEAK*RFL_SSB_IDX_W-1:0] ssb_res_index;
  output reg [NPEAK-1:0] ssb_res_half;
  output wire [NPEAK*RFL_TIME_W-1:0] ssb_res_hf_time;
  output wire [NPEAK*RFL_RSRP_W-1:0] ssb_res_rsrp;
  output wire [NPEAK*RFL_SSINR_W-1:0] ssb_res_sinr;
  output wire [NPEAK*RFL_TIME_W-1:0] ssb_res_ffo;
  output reg ssb_search_done;

  reg [RFL_NID_W-1:0] res_nid[0:NPEAK-1];
  reg [RFL_SSB_IDX_W-1:0] res_index[0:NPEAK-1];
  reg [RFL_TIME_W-1:0] res_hf_time[0:NPEAK-1];
  reg [RFL_RSRP_W-1:0] res_rsrp[0:NPEAK-1];
  reg [RFL_SSINR_W-1:0] res_sinr[0:NPEAK-1];
  reg [RFL_TIME_W-1:0] res_ffo[0:NPEAK-1];
  integer e;
  reg [ENTRY_W-1:0] cur_entry;
  reg [RFL_METRIC_W-1:0] cur_metric;
  reg search_prev;
  reg end_pending;

  // Entries written since the candidate's first PSS sample
  wire [RFL_CAP_AW:0] new_diff = {1'b0, cap_last_addr} - {1'b0, pss_cand_pos};
  wire [RFL_CAP_AW:0] new_ahead = new_diff[RFL_CAP_AW] ? new_diff + CAP_DEPTH : new_diff;
  wire [RFL_CAP_AW:0] new_window = new_ahead + ADVANCE[RFL_CAP_AW:0];
  wire new_in_buffer = (new_window < CAP_DEPTH);

  // A new peak at rank r moves the entries from r on down by one. Results
  // move with their peaks, and only a peak pushed out of the last entry
  // loses its result and, when it is under detection, its detection.
  wire cur_moved = cand_active && pss_peak_new[cur_entry];
  wire cur_orphan = cur_moved && (cur_entry == LAST_ENTRY);
  wire [ENTRY_W-1:0] cur_entry_now = cur_moved ? cur_entry + 1'b1 : cur_entry;
  wire cur_busy = cand_active && !cur_orphan;
  wire take = pss_cand_valid && (!cur_busy || ((pss_cand_metric > cur_metric) && new_in_buffer));
  assign cand_start = take;
  assign cand_abort = cur_orphan && !take;

  wire [RFL_TIME_W-1:0] new_back = ctl_ssb_mu ? {{(RFL_TIME_W - RFL_CAP_AW - 3) {1'b0}}, new_window, 2'b0} :
      {{(RFL_TIME_W - RFL_CAP_AW - 4) {1'b0}}, new_window, 3'b0};
  wire search_rise = pss_search_busy && !search_prev;
  wire det_report = det_finish && cand_active && !cur_orphan;


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_active <= 1'b0;
      cur_entry <= {ENTRY_W{1'b0}};
      cur_metric <= {RFL_METRIC_W{1'b0}};
      cand_nid2 <= {RFL_NID2_W{1'b0}};
      cand_rot <= {RFL_SSB_ROT_W{1'b0}};
      cand_t_win <= {RFL_TIME_W{1'b0}};
      search_prev <= 1'b0;
      end_pending <= 1'b0;
      ssb_search_done <= 1'b0;
      ssb_res_detected <= {NPEAK{1'b0}};
      ssb_res_half <= {NPEAK{1'b0}};
      for (e = 0; e < NPEAK; e = e + 1) begin
        res_nid[e] <= {RFL_NID_W{1'b0}};
        res_index[e] <= {RFL_SSB_IDX_W{1'b0}};
        res_hf_time[e] <= {RFL_TIME_W{1'b0}};
        res_rsrp[e] <= {RFL_RSRP_W{1'b0}};
        res_sinr[e] <= {RFL_SSINR_W{1'b0}};
        res_ffo[e] <= {RFL_TIME_W{1'b0}};
      end
    end else if (srst) begin
      cand_active <= 1'b0;
      cur_entry <= {ENTRY_W{1'b0}};
      cur_metric <= {RFL_METRIC_W{1'b0}};
      cand_nid2 <= {RFL_NID2_W{1'b0}};
      cand_rot <= {RFL_SSB_ROT_W{1'b0}};
      cand_t_win <= {RFL_TIME_W{1'b0}};
      search_prev <= 1'b0;
      end_pending <= 1'b0;
      ssb_search_done <= 1'b0;
      ssb_res_detected <= {NPEAK{1'b0}};
      ssb_res_half <= {NPEAK{1'b0}};
      for (e = 0; e < NPEAK; e = e + 1) begin
        res_nid[e] <= {RFL_NID_W{1'b0}};
        res_index[e] <= {RFL_SSB_IDX_W{1'b0}};
        res_hf_time[e] <= {RFL_TIME_W{1'b0}};
        res_rsrp[e] <= {RFL_RSRP_W{1'b0}};
        res_sinr[e] <= {RFL_SSINR_W{1'b0}};
        res_ffo[e] <= {RFL_TIME_W{1'b0}};
      end
    end else begin
      search_prev <= pss_search_busy;
      ssb_search_done <= 1'b0;

      // Current candidate
      if (take) begin
        cand_active <= 1'b1;
        cur_entry <= pss_cand_entry;
        cur_metric <= pss_cand_metric;
        cand_nid2 <= pss_cand_nid2;
        cand_rot <= pss_cand_rot;
        cand_t_win <= cap_last_time - new_back;
      end else begin
        cur_entry <= cur_entry_now;
        if (cur_orphan || det_finish) begin
          cand_active <= 1'b0;
        end
      end

      // The window's end waits for the last candidate
      if (search_rise) begin
        end_pending <= 1'b0;
      end else if (pss_search_end) begin
        end_pending <= 1'b1;
      end else if (end_pending && !cand_active && det_idle && !pss_cand_valid) begin
        end_pending <= 1'b0;
        ssb_search_done <= 1'b1;
      end

      // Move results down with their peaks
      for (e = 1; e < NPEAK; e = e + 1) begin
        if (pss_peak_new[e]) begin
          ssb_res_detected[e] <= ssb_res_detected[e-1];
          ssb_res_half[e] <= ssb_res_half[e-1];
          res_nid[e] <= res_nid[e-1];
          res_index[e] <= res_index[e-1];
          res_hf_time[e] <= res_hf_time[e-1];
          res_rsrp[e] <= res_rsrp[e-1];
          res_sinr[e] <= res_sinr[e-1];
          res_ffo[e] <= res_ffo[e-1];
        end
      end

      // Clear the new peak's entry, post a finished detection
      for (e = 0; e < NPEAK; e = e + 1) begin
        if (search_rise || (pss_peak_new[e] && (pss_cand_entry == e[ENTRY_W-1:0]))) begin
          ssb_res_detected[e] <= 1'b0;
          ssb_res_half[e] <= 1'b0;
        end else if (det_report && (cur_entry_now == e[ENTRY_W-1:0])) begin
          ssb_res_detected[e] <= det_detected;
          ssb_res_half[e] <= det_detected && det_half;
          res_nid[e] <= det_nid;
          res_index[e] <= det_index;
          res_hf_time[e] <= det_hf_time;
          res_rsrp[e] <= det_rsrp;
          res_sinr[e] <= det_sinr;
          res_ffo[e] <= det_ffo;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NPEAK; g = g + 1) begin : g_res
      assign ssb_res_nid[g*RFL_NID_W+:RFL_NID_W] = res_nid[g];
      assign ssb_res_index[g*RFL_SSB_IDX_W+:RFL_SSB_IDX_W] = res_index[g];
      assign ssb_res_hf_time[g*RFL_TIME_W+:RFL_TIME_W] = res_hf_time[g];
      assign ssb_res_rsrp[g*RFL_RSRP_W+:RFL_RSRP_W] = res_rsrp[g];
      assign ssb_res_sinr[g*RFL_SSINR_W+:RFL_SSINR_W] = res_sinr[g];
      assign ssb_res_ffo[g*RFL_TIME_W+:RFL_TIME_W] = res_ffo[g];
    end
  endgenerate

endmodule
