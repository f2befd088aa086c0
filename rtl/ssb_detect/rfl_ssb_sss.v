// SSS correlation over the N_ID1 hypotheses

module rfl_ssb_sss (
    clk,
    rst_n,
    srst,
    sss_start,
    sss_abort,
    sss_nid2,
    sss_ren,
    sss_raddr,
    sss_look_n,
    sss_look_m0,
    sss_x0_bit,
    ram_a_rdata,
    ram_b_rdata,
    sss_done,
    sss_best_q,
    sss_best_m1,
    sss_best_corr,
    sss_norm
);

  `include "rfl_defs.vh"

  localparam integer IQ_W = RFL_SSB_IQ_W;
  localparam integer PROD_W = 2 * IQ_W;
  localparam integer TERM_W = PROD_W + 1;
  localparam integer ACC_W = 29;
  localparam integer NORM_W = 29;
  localparam integer LANES = 8;
  localparam integer LANE_W = 3;
  localparam integer STEP_W = 8;
  localparam [STEP_W-1:0] STEP_LAST = 8'd253;
  localparam [6:0] M1_LAST_BASE = 7'd104;
  localparam [1:0] Q_LAST = 2'd2;
  localparam integer PIPE = 3;
  // x1(0) to x1(7) of TS 38.211 section 7.4.2.3.1
  localparam [LANES-1:0] X1_START = 8'b1000_0001;

  localparam integer SCAN_PIPE = 4;
  localparam integer MAG_W = ACC_W - 1;

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_PASS = 3'd1;
  localparam [STATE_W-1:0] ST_DRAIN = 3'd2;
  localparam [STATE_W-1:0] ST_SCAN = 3'd3;
  localparam [STATE_W-1:0] ST_FINISH = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire sss_start;
  input wire sss_abort;
  input wire [RFL_NID2_W-1:0] sss_nid2;
  output wire sss_ren;
  output wire [6:0] sss_look_n;
  output wire [6:0] sss_look_m0;
  input wire sss_x0_bit;
  output wire [7:0] sss_raddr;
  input wire [RFL_SSB_CPLX_W-1:0] ram_a_rdata;
  input wire [RFL_SSB_CPLX_W-1:0] ram_b_rdata;
  output reg sss_done;
  output reg [1:0] sss_best_q;
  output reg [6:0] sss_best_m1;
  output reg [ACC_W-1:0] sss_best_corr;
  output reg [NORM_W-1:0] sss_norm;

  reg [STATE_W-1:0] sss_state;
  reg [STEP_W-1:0] sss_step;
  reg [1:0] sss_q;
  reg [6:0] sss_base;
  reg [LANE_W-1:0] sss_lane;
  reg sss_best_valid;

  // Each pass reads every (n, antenna) pair, antenna 0 first at each n
  wire [6:0] step_n = sss_step[STEP_W-1:1];
  wire step_ant = sss_step[0];
  assign sss_ren   = (sss_state == ST_PASS);
  assign sss_raddr = {step_ant, step_n};

  // m0 = 15 q + 5 N_ID2, m1 = base + lane
  wire [6:0] pass_m0 = {1'b0, sss_q, 4'b0} - {5'b0, sss_q} + {3'b0, sss_nid2, 2'b0} + {5'b0, sss_nid2};
  // x0 at step_n comes from the shared lookup
  assign sss_look_n  = step_n;
  assign sss_look_m0 = pass_m0;
  wire x0_bit = sss_x0_bit;

  // The lanes' x1 bits are eight consecutive bits of x1, x1((n + base + g)
  // mod 127), kept as a window that runs the recurrence of x1: one step per
  // n, and eight more in the scan of each pass to the next base
  reg [LANES-1:0] x1_bits;
  wire [LANES-1:0] x1_next = {x1_bits[2] ^ x1_bits[1], x1_bits[LANES-1:1]};

  // Pipeline: read, products, sums, lanes
  reg [PIPE-1:0] pipe_valid;
  reg [LANES-1:0] neg_d1;
  reg [LANES-1:0] neg_d2;
  reg [LANES-1:0] neg_d3;
  reg ant_d1;
  reg ant_d2;
  reg ant_d3;
  reg norm_pass;

  wire signed [IQ_W-1:0] h0_i = ram_a_rdata[IQ_W-1:0];
  wire signed [IQ_W-1:0] h0_q = ram_a_rdata[RFL_SSB_CPLX_W-1:IQ_W];
  wire signed [IQ_W-1:0] y2_i = ram_b_rdata[IQ_W-1:0];
  wire signed [IQ_W-1:0] y2_q = ram_b_rdata[RFL_SSB_CPLX_W-1:IQ_W];

  reg signed [PROD_W-1:0] prod_ii;
  reg signed [PROD_W-1:0] prod_qq;
  reg signed [PROD_W-1:0] prod_qi;
  reg signed [PROD_W-1:0] prod_iq;
  reg signed [TERM_W-1:0] term_re;
  reg signed [TERM_W-1:0] term_im;

  // z of one n summed over both antennas, then its magnitude
  reg signed [TERM_W:0] z_re;
  reg signed [TERM_W:0] z_im;
  wire signed [TERM_W:0] z_re_sum = z_re + term_re;
  wire signed [TERM_W:0] z_im_sum = z_im + term_im;
  wire [TERM_W:0] z_abs_re = z_re_sum[TERM_W] ? -z_re_sum : z_re_sum;
  wire [TERM_W:0] z_abs_im = z_im_sum[TERM_W] ? -z_im_sum : z_im_sum;
  wire [TERM_W:0] z_large = (z_abs_re > z_abs_im) ? z_abs_re : z_abs_im;
  wire [TERM_W:0] z_small = (z_abs_re > z_abs_im) ? z_abs_im : z_abs_re;
  reg [TERM_W:0] mag_large;
  reg [TERM_W:0] mag_small;
  reg mag_valid;
  reg [TERM_W+1:0] mag_reg;
  reg mag_reg_valid;

  // |z| is approximated by max(L, 7/8 L + S/2), within -3.0 % and +0.8 %
  wire [TERM_W+1:0] mag_blend = {1'b0, mag_large} - ({1'b0, mag_large} >> 3) + ({1'b0, mag_small} >> 1);
  wire [TERM_W+1:0] mag_value = (mag_blend > {1'b0, mag_large}) ? mag_blend : {1'b0, mag_large};

  reg [SCAN_PIPE-1:0] scan_valid;
  wire scan_first = (sss_state == ST_SCAN);
  reg signed [ACC_W-1:0] lane_re[0:LANES-1];
  reg signed [ACC_W-1:0] lane_im[0:LANES-1];
  wire signed [ACC_W-1:0] term_re_ext = {{(ACC_W - TERM_W) {term_re[TERM_W-1]}}, term_re};
  wire signed [ACC_W-1:0] term_im_ext = {{(ACC_W - TERM_W) {term_im[TERM_W-1]}}, term_im};
  integer l;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= {PIPE{1'b0}};
      mag_valid <= 1'b0;
      mag_reg_valid <= 1'b0;
      scan_valid <= {SCAN_PIPE{1'b0}};
    end else if (srst || sss_abort) begin
      pipe_valid <= {PIPE{1'b0}};
      mag_valid <= 1'b0;
      mag_reg_valid <= 1'b0;
      scan_valid <= {SCAN_PIPE{1'b0}};
    end else begin
      pipe_valid <= {pipe_valid[PIPE-2:0], sss_ren};
      mag_valid <= pipe_valid[2] && ant_d3 && norm_pass;
      mag_reg_valid <= mag_valid;
      scan_valid <= {scan_valid[SCAN_PIPE-2:0], scan_first};
    end
  end

  always @(posedge clk) begin
    neg_d1  <= {LANES{x0_bit}} ^ x1_bits;
    neg_d2  <= neg_d1;
    neg_d3  <= neg_d2;
    ant_d1  <= step_ant;
    ant_d2  <= ant_d1;
    ant_d3  <= ant_d2;
    prod_ii <= y2_i * h0_i;
    prod_qq <= y2_q * h0_q;
    prod_qi <= y2_q * h0_i;
    prod_iq <= y2_i * h0_q;
    term_re <= prod_ii + prod_qq;
    term_im <= prod_qi - prod_iq;
    if (pipe_valid[2]) begin
      if (!ant_d3) begin
        z_re <= {term_re[TERM_W-1], term_re};
        z_im <= {term_im[TERM_W-1], term_im};
      end
      mag_large <= z_large;
      mag_small <= z_small;
    end
    mag_reg <= mag_value;
  end

  // Scan of the lanes' magnitudes: one's-complement parts, larger and
  // smaller part, the blend of the |z| approximation, its maximum
  wire signed [ACC_W-1:0] scan_re = lane_re[sss_lane];
  wire signed [ACC_W-1:0] scan_im = lane_im[sss_lane];
  reg [MAG_W-1:0] scan_abs_re;
  reg [MAG_W-1:0] scan_abs_im;
  reg [MAG_W-1:0] scan_large;
  reg [MAG_W-1:0] scan_small;
  reg [MAG_W:0] scan_blend;
  reg [MAG_W-1:0] scan_large_d;
  reg [MAG_W:0] scan_mag;
  reg [1:0] scan_q[0:SCAN_PIPE-1];
  reg [6:0] scan_m1[0:SCAN_PIPE-1];
  wire [MAG_W:0] scan_blend_next = {1'b0, scan_large} - ({1'b0, scan_large} >> 3) + ({1'b0, scan_small} >> 1);
  wire scan_better = !sss_best_valid || (scan_mag > sss_best_corr);
  integer t;

  always @(posedge clk) begin
    scan_abs_re <= scan_re[ACC_W-1] ? ~scan_re[MAG_W-1:0] : scan_re[MAG_W-1:0];
    scan_abs_im <= scan_im[ACC_W-1] ? ~scan_im[MAG_W-1:0] : scan_im[MAG_W-1:0];
    scan_large <= (scan_abs_re > scan_abs_im) ? scan_abs_re : scan_abs_im;
    scan_small <= (scan_abs_re > scan_abs_im) ? scan_abs_im : scan_abs_re;
    scan_blend <= scan_blend_next;
    scan_large_d <= scan_large;
    scan_mag <= (scan_blend > {1'b0, scan_large_d}) ? scan_blend : {1'b0, scan_large_d};
    scan_q[0] <= sss_q;
    scan_m1[0] <= sss_base + {4'b0, sss_lane};
    for (t = 1; t < SCAN_PIPE; t = t + 1) begin
      scan_q[t]  <= scan_q[t-1];
      scan_m1[t] <= scan_m1[t-1];
    end
  end

  // The weight 13/16 brings the noise maximum of the magnitudes over the
  // 336 hypotheses down to that of their real parts, so DET_THRESH keeps the
  // false detection rate of a coherent test
  wire [ACC_W-1:0] best_weighted = sss_best_corr - (sss_best_corr >> 3) - (sss_best_corr >> 4);

  // Lanes and the control of the passes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_state <= ST_IDLE;
      sss_step <= {STEP_W{1'b0}};
      sss_q <= 2'd0;
      sss_base <= 7'd0;
      sss_lane <= {LANE_W{1'b0}};
      sss_best_valid <= 1'b0;
      sss_best_q <= 2'd0;
      sss_best_m1 <= 7'd0;
      sss_best_corr <= {ACC_W{1'b0}};
      sss_norm <= {NORM_W{1'b0}};
      sss_done <= 1'b0;
      norm_pass <= 1'b0;
      x1_bits <= X1_START;
      for (l = 0; l < LANES; l = l + 1) begin
        lane_re[l] <= {ACC_W{1'b0}};
        lane_im[l] <= {ACC_W{1'b0}};
      end
    end else if (srst) begin
      sss_state <= ST_IDLE;
      sss_step <= {STEP_W{1'b0}};
      sss_q <= 2'd0;
      sss_base <= 7'd0;
      sss_lane <= {LANE_W{1'b0}};
      sss_best_valid <= 1'b0;
      sss_best_q <= 2'd0;
      sss_best_m1 <= 7'd0;
      sss_best_corr <= {ACC_W{1'b0}};
      sss_norm <= {NORM_W{1'b0}};
      sss_done <= 1'b0;
      norm_pass <= 1'b0;
      x1_bits <= X1_START;
      for (l = 0; l < LANES; l = l + 1) begin
        lane_re[l] <= {ACC_W{1'b0}};
        lane_im[l] <= {ACC_W{1'b0}};
      end
    end else if (sss_abort) begin
      sss_state <= ST_IDLE;
      sss_done  <= 1'b0;
      norm_pass <= 1'b0;
    end else begin
      sss_done <= 1'b0;

      if (pipe_valid[2]) begin
        for (l = 0; l < LANES; l = l + 1) begin
          lane_re[l] <= neg_d3[l] ? lane_re[l] - term_re_ext : lane_re[l] + term_re_ext;
          lane_im[l] <= neg_d3[l] ? lane_im[l] - term_im_ext : lane_im[l] + term_im_ext;
        end
      end
      if (scan_valid[SCAN_PIPE-1] && scan_better) begin
        sss_best_valid <= 1'b1;
        sss_best_corr <= scan_mag;
        sss_best_q <= scan_q[SCAN_PIPE-1];
        sss_best_m1 <= scan_m1[SCAN_PIPE-1];
      end
      if (mag_reg_valid) begin
        sss_norm <= sss_norm + {{(NORM_W - TERM_W - 2) {1'b0}}, mag_reg};
      end

      case (sss_state)
        ST_IDLE: begin
          x1_bits <= X1_START;
          if (sss_start) begin
            sss_state <= ST_PASS;
            sss_step <= {STEP_W{1'b0}};
            sss_q <= 2'd0;
            sss_base <= 7'd0;
            sss_best_valid <= 1'b0;
            sss_norm <= {NORM_W{1'b0}};
            norm_pass <= 1'b1;
            for (l = 0; l < LANES; l = l + 1) begin
              lane_re[l] <= {ACC_W{1'b0}};
              lane_im[l] <= {ACC_W{1'b0}};
            end
          end
        end
        ST_PASS: begin
          if (sss_step == STEP_LAST) begin
            sss_state <= ST_DRAIN;
          end
          if (step_ant) begin
            x1_bits <= x1_next;
          end
          sss_step <= sss_step + 1'b1;
        end
        ST_DRAIN: begin
          if ((pipe_valid == {PIPE{1'b0}}) && !mag_valid && !mag_reg_valid) begin
            sss_state <= ST_SCAN;
            sss_lane  <= {LANE_W{1'b0}};
            norm_pass <= 1'b0;
          end
        end
        ST_SCAN: begin
          sss_lane <= sss_lane + 1'b1;
          x1_bits  <= x1_next;
          if (sss_lane == LANES[LANE_W-1:0] - 1'b1) begin
            for (l = 0; l < LANES; l = l + 1) begin
              lane_re[l] <= {ACC_W{1'b0}};
              lane_im[l] <= {ACC_W{1'b0}};
            end
            sss_step <= {STEP_W{1'b0}};
            if (sss_base == M1_LAST_BASE) begin
              sss_base <= 7'd0;
              x1_bits  <= X1_START;
              if (sss_q == Q_LAST) begin
                sss_state <= ST_FINISH;
              end else begin
                sss_q <= sss_q + 1'b1;
                sss_state <= ST_PASS;
              end
            end else begin
              sss_base  <= sss_base + 7'd8;
              sss_state <= ST_PASS;
            end
          end
        end
        ST_FINISH: begin
          if (scan_valid == {SCAN_PIPE{1'b0}}) begin
            sss_best_corr <= best_weighted;
            sss_done <= 1'b1;
            sss_state <= ST_IDLE;
          end
        end
        default: sss_state <= ST_IDLE;
      endcase
    end
  end

endmodule
