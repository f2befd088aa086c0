// PSS segment powers and phase products

module rfl_pss_metric (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         srst,
    input  wire         srch_clear,
    input  wire         corr_dump_valid,
    input  wire [175:0] corr_dump_data,
    input  wire [  1:0] corr_dump_nid2,
    input  wire [  1:0] corr_dump_seg,
    input  wire [ 21:0] corr_dump_batch,
    input  wire [  9:0] corr_dump_pos,
    input  wire [  3:0] corr_dump_wmask,
    input  wire [ 95:0] corr_energy,
    output reg          met_valid,
    input  wire         met_ready,
    output reg  [ 24:0] met_num,
    output reg  [ 23:0] met_energy,
    output reg  [ 51:0] met_phase,
    output reg  [  1:0] met_nid2,
    output reg  [ 21:0] met_index,
    output reg  [  9:0] met_pos,
    output wire         met_idle
);

  `include "rfl_defs.vh"

  localparam integer MET_LANES = 8;
  localparam integer MET_WINDOWS = 4;
  localparam integer MET_WIN_W = 2;
  localparam integer MET_SEG_W = 11;
  localparam integer MET_CPLX_W = 2 * MET_SEG_W;
  localparam integer MET_PROD_W = 2 * MET_SEG_W;
  localparam integer MET_SUM_W = MET_PROD_W + 1;
  localparam integer MET_NUM_W = 25;
  localparam integer MET_PH_W = 26;
  localparam integer MET_E_W = 24;
  localparam integer MET_IDX_W = 22;
  localparam integer MET_OPS = 2 * MET_LANES;
  localparam integer MET_OP_W = 4;
  localparam [1:0] MET_SEG_LAST = 2'd3;
  localparam [MET_OP_W-1:0] MET_OP_LAST = 4'd15;
  localparam [RFL_CAP_AW:0] MET_CAP_DEPTH = 11'd768;

  // Segment sums of the current and the previous segment. The correlator
  // holds its dump for at least 32 cycles, longer than the 20 cycles that
  // the dump is read here, so it is used in place.
  reg [MET_CPLX_W-1:0] met_prev[0:MET_LANES-1];
  wire [1:0] met_seg = corr_dump_seg;
  integer k;

  // Sixteen operations per dump: |S|^2 and S conj(S_prev) for every lane
  reg met_run;
  reg [MET_OP_W-1:0] met_op;
  wire [2:0] met_op_lane = met_op[MET_OP_W-1:1];
  wire met_op_cross = met_op[0];
  wire met_op_last = (met_op == MET_OP_LAST);
  wire [MET_CPLX_W-1:0] met_sel_cur = corr_dump_data[met_op_lane*MET_CPLX_W+:MET_CPLX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      met_run <= 1'b0;
      met_op  <= {MET_OP_W{1'b0}};
    end else if (srst || srch_clear) begin
      met_run <= 1'b0;
      met_op  <= {MET_OP_W{1'b0}};
    end else if (corr_dump_valid) begin
      met_run <= 1'b1;
      met_op  <= {MET_OP_W{1'b0}};
    end else if (met_run) begin
      met_op <= met_op + 1'b1;
      if (met_op_last) begin
        met_run <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (met_run && met_op_cross) begin
      met_prev[met_op_lane] <= met_sel_cur;
    end
  end

  // Operands
  reg met_valid_o;
  reg met_cross_o;
  reg met_last_o;
  reg [2:0] met_lane_o;
  reg [1:0] met_seg_o;
  reg signed [MET_SEG_W-1:0] met_a_re;
  reg signed [MET_SEG_W-1:0] met_a_im;
  reg signed [MET_SEG_W-1:0] met_b_re;
  reg signed [MET_SEG_W-1:0] met_b_im;
  wire [MET_CPLX_W-1:0] met_sel_b = met_op_cross ? met_prev[met_op_lane] : met_sel_cur;

  // Products
  reg met_valid_p;
  reg met_cross_p;
  reg met_last_p;
  reg [2:0] met_lane_p;
  reg [1:0] met_seg_p;
  reg signed [MET_PROD_W-1:0] met_rr;
  reg signed [MET_PROD_W-1:0] met_ii;
  reg signed [MET_PROD_W-1:0] met_ir;
  reg signed [MET_PROD_W-1:0] met_ri;

  // Sums, a conj(b)
  reg met_valid_s;
  reg met_cross_s;
  reg met_last_s;
  reg [2:0] met_lane_s;
  reg [1:0] met_seg_s;
  reg signed [MET_SUM_W-1:0] met_sum_re;
  reg signed [MET_SUM_W-1:0] met_sum_im;

  // Results of the pass complete after its last segment
  reg met_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      met_valid_o <= 1'b0;
      met_valid_p <= 1'b0;
      met_valid_s <= 1'b0;
      met_done <= 1'b0;
    end else if (srst || srch_clear) begin
      met_valid_o <= 1'b0;
      met_valid_p <= 1'b0;
      met_valid_s <= 1'b0;
      met_done <= 1'b0;
    end else begin
      met_valid_o <= met_run;
      met_valid_p <= met_valid_o;
      met_valid_s <= met_valid_p;
      met_done <= met_valid_s && met_last_s && (met_seg_s == MET_SEG_LAST);
    end
  end

  always @(posedge clk) begin
    met_cross_o <= met_op_cross;
    met_last_o <= met_op_last;
    met_lane_o <= met_op_lane;
    met_seg_o <= met_seg;
    met_a_re <= met_sel_cur[0+:MET_SEG_W];
    met_a_im <= met_sel_cur[MET_SEG_W+:MET_SEG_W];
    met_b_re <= met_sel_b[0+:MET_SEG_W];
    met_b_im <= met_sel_b[MET_SEG_W+:MET_SEG_W];
    met_cross_p <= met_cross_o;
    met_last_p <= met_last_o;
    met_lane_p <= met_lane_o;
    met_seg_p <= met_seg_o;
    met_rr <= met_a_re * met_b_re;
    met_ii <= met_a_im * met_b_im;
    met_ir <= met_a_im * met_b_re;
    met_ri <= met_a_re * met_b_im;
    met_cross_s <= met_cross_p;
    met_last_s <= met_last_p;
    met_lane_s <= met_lane_p;
    met_seg_s <= met_seg_p;
    met_sum_re <= met_rr + met_ii;
    met_sum_im <= met_ir - met_ri;
  end

  // Accumulate per window: powers over all segments and both antennas, phase
  // products from the second segment on
  reg [MET_NUM_W-1:0] met_acc_num[0:MET_WINDOWS-1];
  reg signed [MET_PH_W-1:0] met_acc_re[0:MET_WINDOWS-1];
  reg signed [MET_PH_W-1:0] met_acc_im[0:MET_WINDOWS-1];
  wire [MET_WIN_W-1:0] met_win_s = met_lane_s[2:1];
  wire met_first_ant = !met_lane_s[0];
  wire [MET_NUM_W-1:0] met_power = {
    {(MET_NUM_W - MET_SUM_W + 1) {1'b0}}, met_sum_re[MET_SUM_W-2:0]
  };
  wire signed [MET_PH_W-1:0] met_ph_re = {
    {(MET_PH_W - MET_SUM_W) {met_sum_re[MET_SUM_W-1]}}, met_sum_re
  };
  wire signed [MET_PH_W-1:0] met_ph_im = {
    {(MET_PH_W - MET_SUM_W) {met_sum_im[MET_SUM_W-1]}}, met_sum_im
  };

  always @(posedge clk) begin
    if (met_valid_s && !met_cross_s) begin
      met_acc_num[met_win_s] <= ((met_seg_s == 2'd0) && met_first_ant) ? met_power :
          met_acc_num[met_win_s] + met_power;
    end
    if (met_valid_s && met_cross_s && (met_seg_s != 2'd0)) begin
      if ((met_seg_s == 2'd1) && met_first_ant) begin
        met_acc_re[met_win_s] <= met_ph_re;
        met_acc_im[met_win_s] <= met_ph_im;
      end else begin
        met_acc_re[met_win_s] <= met_acc_re[met_win_s] + met_ph_re;
        met_acc_im[met_win_s] <= met_acc_im[met_win_s] + met_ph_im;
      end
    end
  end

  // Result buffer, read one window at a time by the divider
  reg [MET_NUM_W-1:0] met_res_num[0:MET_WINDOWS-1];
  reg [MET_PH_W-1:0] met_res_re[0:MET_WINDOWS-1];
  reg [MET_PH_W-1:0] met_res_im[0:MET_WINDOWS-1];
  reg [MET_E_W-1:0] met_res_e[0:MET_WINDOWS-1];
  reg [MET_WINDOWS-1:0] met_res_pending;
  reg [1:0] met_res_nid2;
  reg [MET_IDX_W-1:0] met_res_batch;
  reg [RFL_CAP_AW-1:0] met_res_pos;
  wire met_res_any = (met_res_pending != {MET_WINDOWS{1'b0}});
  wire [MET_WIN_W-1:0] met_res_next = met_res_pending[0] ? 2'd0 : met_res_pending[1] ? 2'd1 :
      met_res_pending[2] ? 2'd2 : 2'd3;
  wire met_take = met_valid && met_ready;
  wire met_load = !met_valid || met_take;
  wire [RFL_CAP_AW:0] met_pos_sum = {1'b0, met_res_pos} + {{(RFL_CAP_AW - 2) {1'b0}}, met_res_next, 1'b0};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RFL_CAP_AW:0] met_pos_wrap = met_pos_sum - MET_CAP_DEPTH;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      met_res_pending <= {MET_WINDOWS{1'b0}};
      met_valid <= 1'b0;
    end else if (srst || srch_clear) begin
      met_res_pending <= {MET_WINDOWS{1'b0}};
      met_valid <= 1'b0;
    end else begin
      if (met_done) begin
        met_res_pending <= corr_dump_wmask;
      end else if (met_load && met_res_any) begin
        met_res_pending[met_res_next] <= 1'b0;
      end
      if (met_load) begin
        met_valid <= met_res_any && !met_done;
      end
    end
  end

  always @(posedge clk) begin
    if (met_done) begin
      for (k = 0; k < MET_WINDOWS; k = k + 1) begin
        met_res_num[k] <= met_acc_num[k];
        met_res_re[k]  <= met_acc_re[k];
        met_res_im[k]  <= met_acc_im[k];
        met_res_e[k]   <= corr_energy[k*MET_E_W+:MET_E_W];
      end
      met_res_nid2  <= corr_dump_nid2;
      met_res_batch <= corr_dump_batch;
      met_res_pos   <= corr_dump_pos;
    end
    if (met_load && met_res_any && !met_done) begin
      met_num <= met_res_num[met_res_next];
      met_energy <= met_res_e[met_res_next];
      met_phase <= {met_res_im[met_res_next], met_res_re[met_res_next]};
      met_nid2 <= met_res_nid2;
      met_index <= met_res_batch + {{(MET_IDX_W - MET_WIN_W) {1'b0}}, met_res_next};
      met_pos <= (met_pos_sum >= MET_CAP_DEPTH) ? met_pos_wrap[RFL_CAP_AW-1:0] : met_pos_sum[RFL_CAP_AW-1:0];
    end
  end

  assign met_idle = !met_run && !met_valid_o && !met_valid_p && !met_valid_s && !met_done &&
      !met_res_any && !met_valid;

endmodule
