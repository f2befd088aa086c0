// Phase slope and DMRS-to-DMRS phase for tracking

module rfl_chest_track (
    clk,
    rst_n,
    srst,
    che_trk_start,
    che_trk_end,
    che_trk_abort,
    che_job_ctx,
    che_job_frame,
    che_job_slot,
    che_job_dmrs,
    che_job_sym,
    che_job_ports,
    che_job_type,
    che_job_nrb,
    che_job_mu,
    che_job_pexp0,
    che_job_pexp1,
    che_ls_we,
    che_ls_wdata,
    che_ls_trk_value,
    che_ls_trk_segf,
    che_ls_trk_place,
    che_trk_valid,
    che_trk_ctx,
    che_trk_sym,
    che_trk_slope,
    che_trk_dphase_valid,
    che_trk_dphase,
    che_trk_dsym_prev,
    che_trk_rec_req,
    che_trk_rec_ctx,
    che_trk_rec_sym,
    trk_che_rec_gnt,
    trk_che_rec_window
);

  `include "rfl_defs.vh"

  localparam integer CHUNK_W = 4;
  localparam integer CHUNK_N = 14;
  localparam integer PEXP_W = 5;
  localparam integer PORTS_W = 7;
  localparam integer OWNER_W = RFL_CTX_W + RFL_FRAME_W + RFL_SLOT_W + PORTS_W;
  localparam integer T_W = 10;
  localparam integer PROD_W = 2 * T_W;
  localparam integer TERM_W = PROD_W + 1;
  localparam integer SUM_W = 15;
  localparam integer MANT_W = T_W;
  localparam integer NSH_W = 3;
  localparam integer ROW_W = 8 * MANT_W + NSH_W;
  localparam integer SH_W = 6;
  localparam integer SLOPE_W = 36;
  localparam integer DPH_W = 40;
  localparam integer ROT_W = T_W + 1;
  localparam integer DP_PROD_W = ROT_W + MANT_W;
  localparam integer DP_SUM_W = DP_PROD_W + 1;
  localparam integer DP_TERM_W = DP_SUM_W + 7;
  localparam integer IDX_W = 11;
  localparam integer DRAIN_W = 4;
  localparam integer PLACE_W = RFL_RB_W + 2;
  localparam integer OUT_W = 16;
  localparam integer MSB_W = 6;
  localparam integer DRAIN_N = 15;
  localparam [MSB_W-1:0] OUT_TOP = 6'd14;
  localparam [MSB_W-1:0] MANT_TOP = 6'd8;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire che_trk_start;
  input wire che_trk_end;
  input wire che_trk_abort;
  input wire [RFL_CTX_W-1:0] che_job_ctx;
  input wire [RFL_FRAME_W-1:0] che_job_frame;
  input wire [RFL_SLOT_W-1:0] che_job_slot;
  input wire [RFL_NSYM-1:0] che_job_dmrs;
  input wire [RFL_SYM_W-1:0] che_job_sym;
  input wire [PORTS_W-1:0] che_job_ports;
  input wire che_job_type;
  input wire [RFL_RB_W-1:0] che_job_nrb;
  input wire che_job_mu;
  input wire [PEXP_W-1:0] che_job_pexp0;
  input wire [PEXP_W-1:0] che_job_pexp1;
  input wire che_ls_we;
  // The two LSBs of each part are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RFL_CPLX_W-1:0] che_ls_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] che_ls_trk_value;
  input wire che_ls_trk_segf;
  input wire [PLACE_W-1:0] che_ls_trk_place;
  output reg che_trk_valid;
  output reg [RFL_CTX_W-1:0] che_trk_ctx;
  output reg [RFL_SYM_W-1:0] che_trk_sym;
  output reg [2*OUT_W-1:0] che_trk_slope;
  output reg che_trk_dphase_valid;
  output reg [2*OUT_W-1:0] che_trk_dphase;
  output reg [RFL_SYM_W-1:0] che_trk_dsym_prev;
  output reg che_trk_rec_req;
  output wire [RFL_CTX_W-1:0] che_trk_rec_ctx;
  output wire [RFL_SYM_W-1:0] che_trk_rec_sym;
  input wire trk_che_rec_gnt;
  input wire [RFL_TRK_TIME_W-1:0] trk_che_rec_window;

  // Find the leading one of a magnitude
  /* verilator lint_off UNUSEDSIGNAL */
  function [MSB_W-1:0] msb_of;
    input [63:0] value;
    reg [31:0] half32;
    reg [15:0] half16;
    reg [ 7:0] half8;
    reg [ 3:0] half4;
    begin
      msb_of[5] = |value[63:32];
      half32 = msb_of[5] ? value[63:32] : value[31:0];
      msb_of[4] = |half32[31:16];
      half16 = msb_of[4] ? half32[31:16] : half32[15:0];
      msb_of[3] = |half16[15:8];
      half8 = msb_of[3] ? half16[15:8] : half16[7:0];
      msb_of[2] = |half8[7:4];
      half4 = msb_of[2] ? half8[7:4] : half8[3:0];
      msb_of[1] = |half4[3:2];
      msb_of[0] = msb_of[1] ? half4[3] : half4[1];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Track the measurement of one DMRS symbol
  reg meas_busy;
  reg meas_abort;
  reg [OWNER_W-1:0] meas_owner;
  reg [PEXP_W-1:0] meas_pexp0;
  reg [PEXP_W-1:0] meas_pexp1;
  reg [DRAIN_W-1:0] meas_drain;
  reg meas_end;

  // Keep the summary of the previous DMRS symbol: per chunk of 8 RBs and
  // value, the sum of its rotated pilots as a 10-bit mantissa with a shift
  // per chunk
  reg sum_valid;
  reg [OWNER_W-1:0] sum_owner;
  reg [RFL_SYM_W-1:0] sum_sym;
  reg [PEXP_W-1:0] sum_pexp0;
  reg [PEXP_W-1:0] sum_pexp1;
  reg [ROW_W-1:0] sum_row[0:CHUNK_N-1];

  wire [OWNER_W-1:0] job_owner = {che_job_ctx, che_job_frame, che_job_slot, che_job_ports};
  wire [PEXP_W-1:0] pexp_max = (meas_pexp0 > meas_pexp1) ? meas_pexp0 : meas_pexp1;
  wire [PEXP_W-1:0] prev_pexp_max = (sum_pexp0 > sum_pexp1) ? sum_pexp0 : sum_pexp1;

  // Latch the job's grid and CDM groups, and read the symbol's window
  // timing from tracking before its first pilot. The job's first DMRS
  // symbol sets the base, and every later one is turned by its window
  // timing less the base, a difference of a few sample pairs at most.
  reg lag_two;
  reg [RFL_RB_W-1:0] rot_nrb;
  reg rot_mu;
  reg [1:0] rot_lambda0;
  reg [1:0] rot_lambda1;
  reg rec_load;
  reg [RFL_TRK_TIME_W-1:0] rot_base;
  reg signed [RFL_TRK_TIME_W-1:0] rot_time;
  reg fin_dph;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_two <= 1'b0;
      che_trk_rec_req <= 1'b0;
      rec_load <= 1'b0;
      rot_base <= {RFL_TRK_TIME_W{1'b0}};
      rot_time <= {RFL_TRK_TIME_W{1'b0}};
    end else if (srst) begin
      lag_two <= 1'b0;
      che_trk_rec_req <= 1'b0;
      rec_load <= 1'b0;
      rot_base <= {RFL_TRK_TIME_W{1'b0}};
      rot_time <= {RFL_TRK_TIME_W{1'b0}};
    end else begin
      rec_load <= che_trk_rec_req && trk_che_rec_gnt;
      if (che_trk_start) begin
        lag_two <= che_job_type;
        che_trk_rec_req <= 1'b1;
      end else if (trk_che_rec_gnt) begin
        che_trk_rec_req <= 1'b0;
      end
      if (rec_load && !fin_dph) begin
        rot_base <= trk_che_rec_window;
        rot_time <= {RFL_TRK_TIME_W{1'b0}};
      end else if (rec_load) begin
        rot_time <= trk_che_rec_window - rot_base;
      end
    end
  end

  always @(posedge clk) begin
    if (che_trk_start) begin
      rot_nrb <= che_job_nrb;
      rot_mu <= che_job_mu;
      rot_lambda0 <= che_job_ports[2:1];
      rot_lambda1 <= che_job_ports[5:4];
    end
  end

  assign che_trk_rec_ctx = meas_owner[OWNER_W-1-:RFL_CTX_W];
  assign che_trk_rec_sym = che_trk_sym;

  // Stage 1: take a pilot, cut it to 10 bits and fetch the pilot one RB
  // (12 subcarriers) before it, which is 3 pilots back for type 1 and 2 for
  // type 2
  wire [2*T_W-1:0] in_cut = {che_ls_wdata[RFL_CPLX_W-1-:T_W], che_ls_wdata[RFL_IQ_W-1-:T_W]};

  reg [2*T_W-1:0] back1[0:3];
  reg [2*T_W-1:0] back2[0:3];
  reg [2*T_W-1:0] back3[0:3];
  reg [1:0] seg_count[0:3];
  reg v_s1;
  reg pair_s1;
  reg [1:0] value_s1;
  reg [CHUNK_W-1:0] chunk_s1;
  reg [2*T_W-1:0] cur_s1;
  reg [2*T_W-1:0] last_s1;
  reg signed [IDX_W-1:0] index_s1;

  wire [1:0] seen_before = che_ls_trk_segf ? 2'd0 : seg_count[che_ls_trk_value];
  wire lag_reached = lag_two ? (seen_before >= 2'd2) : (seen_before == 2'd3);

  // Place the pilot against the carrier centre. Pair n of RB r sits at
  // subcarrier 12 r + 4 n + 1 + lambda (type 1) or 12 r + 6 n + 2 lambda +
  // 1/2 (type 2), so twice its distance from 6 NRB is
  // 2 (12 r + 4 n + 1 + lambda - 6 NRB) or 4 (6 r + 3 n + lambda - 3 NRB) + 1.
  // The index is the term in brackets.
  wire [RFL_RB_W-1:0] in_rb = che_ls_trk_place[PLACE_W-1:2];
  wire [1:0] in_pair = che_ls_trk_place[1:0];
  wire [1:0] in_lambda = che_ls_trk_value[0] ? rot_lambda1 : rot_lambda0;
  wire [IDX_W-1:0] rb_wide = {{(IDX_W - RFL_RB_W) {1'b0}}, in_rb};
  wire [IDX_W-1:0] pair_wide = {{(IDX_W - 2) {1'b0}}, in_pair};
  wire [IDX_W-1:0] nrb_wide = {{(IDX_W - RFL_RB_W) {1'b0}}, rot_nrb};
  wire [IDX_W-1:0] lambda_wide = {{(IDX_W - 2) {1'b0}}, in_lambda};
  wire [IDX_W-1:0] index_type1 = (rb_wide << 3) + (rb_wide << 2) + (pair_wide << 2) + 1'b1 +
      lambda_wide - (nrb_wide << 2) - (nrb_wide << 1);
  wire [IDX_W-1:0] index_type2 = (rb_wide << 2) + (rb_wide << 1) + (pair_wide << 1) + pair_wide +
      lambda_wide - (nrb_wide << 1) - nrb_wide;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_s1 <= 1'b0;
      seg_count[0] <= 2'd0;
      seg_count[1] <= 2'd0;
      seg_count[2] <= 2'd0;
      seg_count[3] <= 2'd0;
    end else if (srst) begin
      v_s1 <= 1'b0;
      seg_count[0] <= 2'd0;
      seg_count[1] <= 2'd0;
      seg_count[2] <= 2'd0;
      seg_count[3] <= 2'd0;
    end else begin
      v_s1 <= che_ls_we && meas_busy;
      if (che_ls_we) begin
        seg_count[che_ls_trk_value] <= (seen_before == 2'd3) ? 2'd3 : seen_before + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (che_ls_we) begin
      pair_s1 <= lag_reached;
      value_s1 <= che_ls_trk_value;
      chunk_s1 <= che_ls_trk_place[PLACE_W-1-:CHUNK_W];
      cur_s1 <= in_cut;
      last_s1 <= lag_two ? back2[che_ls_trk_value] : back3[che_ls_trk_value];
      index_s1 <= lag_two ? index_type2 : index_type1;
      back1[che_ls_trk_value] <= in_cut;
      back2[che_ls_trk_value] <= back1[che_ls_trk_value];
      back3[che_ls_trk_value] <= back2[che_ls_trk_value];
    end
  end

  // Rotate each pilot by -2 pi D (k - 6 NRB) / (256 N), D the window timing
  // against the base, so that the slips and drift between two DMRS windows
  // leave no ramp in their product. The phase difference takes the rotated
  // pilots and the slope the plain ones.
  wire v_r;
  wire [1:0] value_r;
  wire [CHUNK_W-1:0] chunk_r;
  wire [2*ROT_W-1:0] cur_r;

  rfl_chest_rotate u_rotate (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .rot_flush    (che_trk_start),
      .rot_time     (rot_time),
      .rot_mu       (rot_mu),
      .rot_type     (lag_two),
      .rot_in_valid (v_s1),
      .rot_in_value (value_s1),
      .rot_in_chunk (chunk_s1),
      .rot_in_pilot (cur_s1),
      .rot_in_index (index_s1),
      .rot_out_valid(v_r),
      .rot_out_value(value_r),
      .rot_out_chunk(chunk_r),
      .rot_out_pilot(cur_r)
  );

  // Slope stage 2: h(k) conj(h(k+12)) from the plain pilots
  wire signed [T_W-1:0] sl_a = last_s1[T_W-1:0];
  wire signed [T_W-1:0] sl_b = last_s1[2*T_W-1:T_W];
  wire signed [T_W-1:0] sl_c = cur_s1[T_W-1:0];
  wire signed [T_W-1:0] sl_d = cur_s1[2*T_W-1:T_W];

  reg v_s2;
  reg pair_s2;
  reg rx_s2;
  reg signed [PROD_W-1:0] sl_ac_s2;
  reg signed [PROD_W-1:0] sl_bd_s2;
  reg signed [PROD_W-1:0] sl_bc_s2;
  reg signed [PROD_W-1:0] sl_ad_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_s2 <= 1'b0;
    end else if (srst) begin
      v_s2 <= 1'b0;
    end else begin
      v_s2 <= v_s1;
    end
  end

  always @(posedge clk) begin
    if (v_s1) begin
      pair_s2  <= pair_s1;
      rx_s2    <= value_s1[1];
      sl_ac_s2 <= sl_a * sl_c;
      sl_bd_s2 <= sl_b * sl_d;
      sl_bc_s2 <= sl_b * sl_c;
      sl_ad_s2 <= sl_a * sl_d;
    end
  end

  // Phase stage 2: h'(n) conj(S) with S the previous symbol's chunk sum
  wire [ROW_W-1:0] row_r = sum_row[chunk_r];
  wire [2*MANT_W-1:0] sum_pick = row_r[value_r*2*MANT_W+:2*MANT_W];
  wire [NSH_W-1:0] sum_shift_r = row_r[ROW_W-1-:NSH_W];
  wire signed [ROT_W-1:0] dp_c = cur_r[ROT_W-1:0];
  wire signed [ROT_W-1:0] dp_d = cur_r[2*ROT_W-1:ROT_W];
  wire signed [MANT_W-1:0] dp_s = sum_pick[MANT_W-1:0];
  wire signed [MANT_W-1:0] dp_t = sum_pick[2*MANT_W-1:MANT_W];

  reg dv_s2;
  reg drx_s2;
  reg [NSH_W-1:0] shift_s2;
  reg signed [DP_PROD_W-1:0] dp_cs_s2;
  reg signed [DP_PROD_W-1:0] dp_dt_s2;
  reg signed [DP_PROD_W-1:0] dp_ds_s2;
  reg signed [DP_PROD_W-1:0] dp_ct_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dv_s2 <= 1'b0;
    end else if (srst) begin
      dv_s2 <= 1'b0;
    end else begin
      dv_s2 <= v_r && !che_trk_start;
    end
  end

  always @(posedge clk) begin
    if (v_r) begin
      drx_s2   <= value_r[1];
      shift_s2 <= sum_shift_r;
      dp_cs_s2 <= dp_c * dp_s;
      dp_dt_s2 <= dp_d * dp_t;
      dp_ds_s2 <= dp_d * dp_s;
      dp_ct_s2 <= dp_c * dp_t;
    end
  end

  // Stage 3: sum the products
  reg v_s3;
  reg pair_s3;
  reg rx_s3;
  reg signed [TERM_W-1:0] sl_re_s3;
  reg signed [TERM_W-1:0] sl_im_s3;
  reg dv_s3;
  reg drx_s3;
  reg [NSH_W-1:0] shift_s3;
  reg signed [DP_SUM_W-1:0] dp_re_s3;
  reg signed [DP_SUM_W-1:0] dp_im_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_s3  <= 1'b0;
      dv_s3 <= 1'b0;
    end else if (srst) begin
      v_s3  <= 1'b0;
      dv_s3 <= 1'b0;
    end else begin
      v_s3  <= v_s2;
      dv_s3 <= dv_s2 && !che_trk_start;
    end
  end

  always @(posedge clk) begin
    if (v_s2) begin
      pair_s3  <= pair_s2;
      rx_s3    <= rx_s2;
      sl_re_s3 <= {sl_ac_s2[PROD_W-1], sl_ac_s2} + {sl_bd_s2[PROD_W-1], sl_bd_s2};
      sl_im_s3 <= {sl_bc_s2[PROD_W-1], sl_bc_s2} - {sl_ad_s2[PROD_W-1], sl_ad_s2};
    end
    if (dv_s2) begin
      drx_s3   <= drx_s2;
      shift_s3 <= shift_s2;
      dp_re_s3 <= {dp_cs_s2[DP_PROD_W-1], dp_cs_s2} + {dp_dt_s2[DP_PROD_W-1], dp_dt_s2};
      dp_im_s3 <= {dp_ds_s2[DP_PROD_W-1], dp_ds_s2} - {dp_ct_s2[DP_PROD_W-1], dp_ct_s2};
    end
  end

  // Stage 4: align to the larger exponent. A slope term of antenna a
  // scales with 2^(2 p_a), a phase term with 2^(p_a + q_a + k), q_a the
  // previous symbol's exponent and k the chunk's shift.
  wire [PEXP_W-1:0] d_cur = pexp_max - (rx_s3 ? meas_pexp1 : meas_pexp0);
  wire [PEXP_W-1:0] dp_cur = pexp_max - (drx_s3 ? meas_pexp1 : meas_pexp0);
  wire [PEXP_W-1:0] d_prev = prev_pexp_max - (drx_s3 ? sum_pexp1 : sum_pexp0);
  wire [SH_W-1:0] sl_down = {d_cur, 1'b0};
  wire [SH_W-1:0] dp_down = {1'b0, dp_cur} + {1'b0, d_prev};
  wire signed [DP_TERM_W-1:0] dp_re_wide = {
    {(DP_TERM_W - DP_SUM_W) {dp_re_s3[DP_SUM_W-1]}}, dp_re_s3
  };
  wire signed [DP_TERM_W-1:0] dp_im_wide = {
    {(DP_TERM_W - DP_SUM_W) {dp_im_s3[DP_SUM_W-1]}}, dp_im_s3
  };
  wire signed [DP_TERM_W-1:0] dp_re_term = (dp_re_wide <<< shift_s3) >>> dp_down;
  wire signed [DP_TERM_W-1:0] dp_im_term = (dp_im_wide <<< shift_s3) >>> dp_down;
  wire signed [TERM_W-1:0] sl_re_term = sl_re_s3 >>> sl_down;
  wire signed [TERM_W-1:0] sl_im_term = sl_im_s3 >>> sl_down;

  // Keep the aligned terms at their own width. A phase term moves left by
  // at most the chunk's shift, and a slope term only right.
  reg v_s4;
  reg pair_s4;
  reg signed [TERM_W-1:0] sl_re_s4;
  reg signed [TERM_W-1:0] sl_im_s4;
  reg dv_s4;
  reg signed [DP_TERM_W-1:0] dp_re_s4;
  reg signed [DP_TERM_W-1:0] dp_im_s4;

  // Drop terms still in flight when a new measurement opens
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_s4  <= 1'b0;
      dv_s4 <= 1'b0;
    end else if (srst) begin
      v_s4  <= 1'b0;
      dv_s4 <= 1'b0;
    end else begin
      v_s4  <= v_s3 && !che_trk_start;
      dv_s4 <= dv_s3 && !che_trk_start;
    end
  end

  always @(posedge clk) begin
    if (v_s3) begin
      pair_s4  <= pair_s3;
      sl_re_s4 <= sl_re_term;
      sl_im_s4 <= sl_im_term;
    end
    if (dv_s3) begin
      dp_re_s4 <= dp_re_term;
      dp_im_s4 <= dp_im_term;
    end
  end

  // Stage 5: accumulate
  reg signed [SLOPE_W-1:0] slope_re;
  reg signed [SLOPE_W-1:0] slope_im;
  reg signed [  DPH_W-1:0] dph_re;
  reg signed [  DPH_W-1:0] dph_im;

  always @(posedge clk) begin
    if (che_trk_start) begin
      slope_re <= {SLOPE_W{1'b0}};
      slope_im <= {SLOPE_W{1'b0}};
      dph_re   <= {DPH_W{1'b0}};
      dph_im   <= {DPH_W{1'b0}};
    end else begin
      if (v_s4 && pair_s4) begin
        slope_re <= slope_re + {{(SLOPE_W - TERM_W) {sl_re_s4[TERM_W-1]}}, sl_re_s4};
        slope_im <= slope_im + {{(SLOPE_W - TERM_W) {sl_im_s4[TERM_W-1]}}, sl_im_s4};
      end
      if (dv_s4) begin
        dph_re <= dph_re + {{(DPH_W - DP_TERM_W) {dp_re_s4[DP_TERM_W-1]}}, dp_re_s4};
        dph_im <= dph_im + {{(DPH_W - DP_TERM_W) {dp_im_s4[DP_TERM_W-1]}}, dp_im_s4};
      end
    end
  end

  // Sum this symbol's rotated pilots per chunk and value, 15 bits each
  reg chunk_open;
  reg [CHUNK_W-1:0] chunk_cur;
  reg [SUM_W-1:0] chunk_acc[0:7];
  reg close_v;
  reg [CHUNK_W-1:0] close_chunk;
  reg [8*SUM_W-1:0] close_sums;
  wire chunk_new = v_r && chunk_open && (chunk_r != chunk_cur);
  wire chunk_last = meas_end && chunk_open;
  integer part;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_open <= 1'b0;
      close_v <= 1'b0;
    end else if (srst) begin
      chunk_open <= 1'b0;
      close_v <= 1'b0;
    end else begin
      close_v <= chunk_new || chunk_last;
      if (che_trk_start || chunk_last) begin
        chunk_open <= 1'b0;
      end else if (v_r) begin
        chunk_open <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (chunk_new || chunk_last) begin
      close_chunk <= chunk_cur;
      for (part = 0; part < 8; part = part + 1) begin
        close_sums[part*SUM_W+:SUM_W] <= chunk_acc[part];
      end
    end
    if (v_r) begin
      chunk_cur <= chunk_r;
      for (part = 0; part < 8; part = part + 1) begin
        if (value_r == part[2:1]) begin
          if (!chunk_open || chunk_new) begin
            chunk_acc[part] <= {
              {(SUM_W - ROT_W) {cur_r[part%2*ROT_W+ROT_W-1]}}, cur_r[part%2*ROT_W+:ROT_W]
            };
          end else begin
            chunk_acc[part] <= chunk_acc[part] +
                {{(SUM_W - ROT_W) {cur_r[part%2*ROT_W+ROT_W-1]}}, cur_r[part%2*ROT_W+:ROT_W]};
          end
        end else if (!chunk_open || chunk_new) begin
          chunk_acc[part] <= {SUM_W{1'b0}};
        end
      end
    end
  end
  // Normalize a closed chunk to 10-bit mantissas and store it. A chunk's
  // row is overwritten only after its last pilot has read it.
  reg [MSB_W-1:0] close_msb;
  reg norm_v;
  reg [CHUNK_W-1:0] norm_chunk;
  reg [8*SUM_W-1:0] norm_sums;
  reg [SUM_W-1:0] close_mag;

  always @(*) begin
    close_mag = {SUM_W{1'b0}};
    for (part = 0; part < 8; part = part + 1) begin
      close_mag = close_mag | (close_sums[part*SUM_W+:SUM_W] ^ {SUM_W{close_sums[part*SUM_W+SUM_W-1]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_v <= 1'b0;
    end else if (srst) begin
      norm_v <= 1'b0;
    end else begin
      norm_v <= close_v;
    end
  end

  wire [NSH_W-1:0] norm_shift = (close_msb > MANT_TOP) ? close_msb[NSH_W-1:0] - MANT_TOP[NSH_W-1:0] :
      {NSH_W{1'b0}};
  wire [8*MANT_W-1:0] norm_mant;

  genvar gp;
  generate
    for (gp = 0; gp < 8; gp = gp + 1) begin : g_mant
      // The shift leaves the value within the mantissa's width
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SUM_W-1:0] shifted = $signed(norm_sums[gp*SUM_W+:SUM_W]) >>> norm_shift;
      /* verilator lint_on UNUSEDSIGNAL */
      assign norm_mant[gp*MANT_W+:MANT_W] = shifted[MANT_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    if (close_v) begin
      close_msb  <= msb_of({{(64 - SUM_W) {1'b0}}, close_mag});
      norm_chunk <= close_chunk;
      norm_sums  <= close_sums;
    end
    if (norm_v) begin
      sum_row[norm_chunk] <= {norm_shift, norm_mant};
    end
  end

  // Sequence a measurement: open at the job's start, close once the last
  // write has left the pipeline, then normalize the results
  // Compare only with the job's DMRS symbol just before this one
  wire [RFL_NSYM-1:0] below_cur = ({{(RFL_NSYM - 1) {1'b0}}, 1'b1} << che_job_sym) - 1'b1;
  wire [RFL_NSYM-1:0] upto_prev = ({{(RFL_NSYM - 1) {1'b0}}, 1'b1} << sum_sym) |
      (({{(RFL_NSYM - 1) {1'b0}}, 1'b1} << sum_sym) - 1'b1);
  wire dmrs_between = |(che_job_dmrs & below_cur & ~upto_prev);
  wire owner_match = sum_valid && (sum_owner == job_owner) && (sum_sym < che_job_sym) && !dmrs_between;
  reg fin_v1;
  reg fin_v2;
  reg [MSB_W-1:0] fin_sl_msb;
  reg [MSB_W-1:0] fin_dp_msb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_busy <= 1'b0;
      meas_abort <= 1'b0;
      meas_drain <= {DRAIN_W{1'b0}};
      meas_end <= 1'b0;
      sum_valid <= 1'b0;
      fin_v1 <= 1'b0;
      fin_v2 <= 1'b0;
      che_trk_valid <= 1'b0;
      che_trk_dphase_valid <= 1'b0;
    end else if (srst) begin
      meas_busy <= 1'b0;
      meas_abort <= 1'b0;
      meas_drain <= {DRAIN_W{1'b0}};
      meas_end <= 1'b0;
      sum_valid <= 1'b0;
      fin_v1 <= 1'b0;
      fin_v2 <= 1'b0;
      che_trk_valid <= 1'b0;
      che_trk_dphase_valid <= 1'b0;
    end else begin
      meas_end <= 1'b0;
      fin_v1 <= 1'b0;
      fin_v2 <= fin_v1;
      che_trk_valid <= fin_v2;
      che_trk_dphase_valid <= fin_v2 && fin_dph;
      if (che_trk_start) begin
        meas_busy  <= 1'b1;
        meas_abort <= 1'b0;
      end
      if (meas_busy && che_trk_abort) begin
        meas_abort <= 1'b1;
      end
      // A job that ends at its despreading (aborted) lets the next one start
      // within the drain, which then drops the old measurement
      if (che_trk_start) begin
        meas_drain <= {DRAIN_W{1'b0}};
      end else if (che_trk_end && meas_busy) begin
        meas_drain <= DRAIN_N[DRAIN_W-1:0];
      end else if (meas_drain != {DRAIN_W{1'b0}}) begin
        meas_drain <= meas_drain - 1'b1;
        if (meas_drain == {{(DRAIN_W - 1) {1'b0}}, 1'b1}) begin
          meas_busy <= 1'b0;
          meas_end <= 1'b1;
          fin_v1 <= !meas_abort && !che_trk_abort;
        end
      end

      // The summary belongs to this symbol once its last chunk is stored,
      // and to nobody after an abort
      if (che_trk_start) begin
        sum_valid <= 1'b0;
      end else if (fin_v2) begin
        sum_valid <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (che_trk_start) begin
      meas_owner <= job_owner;
      meas_pexp0 <= che_job_pexp0;
      meas_pexp1 <= che_job_pexp1;
      fin_dph <= owner_match;
      che_trk_dsym_prev <= sum_sym;
    end
    if (fin_v2) begin
      sum_owner <= meas_owner;
      sum_sym   <= che_trk_sym;
      sum_pexp0 <= meas_pexp0;
      sum_pexp1 <= meas_pexp1;
    end
  end

  // Scale both results by a power of two that puts the larger magnitude
  // of I and Q just below bit 15
  wire [SLOPE_W-1:0] sl_mag = (slope_re ^ {SLOPE_W{slope_re[SLOPE_W-1]}}) |
      (slope_im ^ {SLOPE_W{slope_im[SLOPE_W-1]}});
  wire [DPH_W-1:0] dp_mag = (dph_re ^ {DPH_W{dph_re[DPH_W-1]}}) | (dph_im ^ {DPH_W{dph_im[DPH_W-1]}});
  wire sl_down_out = (fin_sl_msb > OUT_TOP);
  wire dp_down_out = (fin_dp_msb > OUT_TOP);
  wire [MSB_W-1:0] sl_sh = sl_down_out ? fin_sl_msb - OUT_TOP : OUT_TOP - fin_sl_msb;
  wire [MSB_W-1:0] dp_sh = dp_down_out ? fin_dp_msb - OUT_TOP : OUT_TOP - fin_dp_msb;
  // Only the bits below the scaled leading one are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SLOPE_W-1:0] sl_re_out = sl_down_out ? slope_re >>> sl_sh : slope_re <<< sl_sh;
  wire signed [SLOPE_W-1:0] sl_im_out = sl_down_out ? slope_im >>> sl_sh : slope_im <<< sl_sh;
  wire signed [DPH_W-1:0] dp_re_out = dp_down_out ? dph_re >>> dp_sh : dph_re <<< dp_sh;
  wire signed [DPH_W-1:0] dp_im_out = dp_down_out ? dph_im >>> dp_sh : dph_im <<< dp_sh;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (fin_v1) begin
      fin_sl_msb <= msb_of({{(64 - SLOPE_W) {1'b0}}, sl_mag});
      fin_dp_msb <= msb_of({{(64 - DPH_W) {1'b0}}, dp_mag});
    end
    if (fin_v2) begin
      che_trk_ctx <= meas_owner[OWNER_W-1-:RFL_CTX_W];
      che_trk_slope <= {sl_im_out[OUT_W-1:0], sl_re_out[OUT_W-1:0]};
      che_trk_dphase <= fin_dph ? {dp_im_out[OUT_W-1:0], dp_re_out[OUT_W-1:0]} : {(2 * OUT_W) {1'b0}};
    end
    if (che_trk_start) begin
      che_trk_sym <= che_job_sym;
    end
  end

endmodule
