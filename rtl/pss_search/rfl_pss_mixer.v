// SSB mixer

module rfl_pss_mixer (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        ing_smp_valid,
    input  wire [23:0] ing_smp_a0,
    input  wire [23:0] ing_smp_a1,
    input  wire [31:0] ing_smp_time,
    // Only the shift modulo 4096 matters
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [15:0] ctl_ssb_shift,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg         mix_valid,
    output reg  [51:0] mix_word,
    output reg  [31:0] mix_time
);

  `include "rfl_defs.vh"

  localparam integer MIX_PHASE_W = 12;
  localparam integer MIX_INDEX_W = 9;
  localparam integer MIX_ROM_AW = 7;
  localparam integer MIX_SINE_W = 10;
  localparam integer MIX_FOLD_W = RFL_IQ_W + 1;
  localparam integer MIX_PROD_W = MIX_FOLD_W + MIX_SINE_W + 1;
  localparam integer MIX_SUM_W = MIX_PROD_W + 1;
  localparam integer MIX_FRAC = 9;
  localparam integer MIX_ROUND_W = MIX_SUM_W - MIX_FRAC;
  localparam integer MIX_OUT_W = RFL_IQ_W + 1;
  localparam [MIX_SINE_W-1:0] MIX_ONE = 10'd512;

  // Phase accumulator and table index
  reg [MIX_PHASE_W-1:0] mix_phase;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MIX_PHASE_W-1:0] mix_phase_round = mix_phase + 12'd4;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MIX_INDEX_W-1:0] mix_index = mix_phase_round[MIX_PHASE_W-1:MIX_PHASE_W-MIX_INDEX_W];

  // Stage 1: pair and quadrant
  reg mix_valid_s1;
  reg [1:0] mix_quad_s1;
  reg [MIX_ROM_AW-1:0] mix_resid_s1;
  reg [2*RFL_IQ_W-1:0] mix_a0_s1;
  reg [2*RFL_IQ_W-1:0] mix_a1_s1;
  reg [RFL_TIME_W-1:0] mix_time_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mix_phase <= {MIX_PHASE_W{1'b0}};
      mix_valid_s1 <= 1'b0;
    end else if (srst) begin
      mix_phase <= {MIX_PHASE_W{1'b0}};
      mix_valid_s1 <= 1'b0;
    end else begin
      mix_valid_s1 <= ing_smp_valid;
      if (ing_smp_valid) begin
        mix_phase <= mix_phase + ctl_ssb_shift[MIX_PHASE_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (ing_smp_valid) begin
      mix_quad_s1 <= mix_index[8:7];
      mix_resid_s1 <= mix_index[6:0];
      mix_a0_s1 <= ing_smp_a0;
      mix_a1_s1 <= ing_smp_a1;
      mix_time_s1 <= ing_smp_time;
    end
  end

  // Sine of the residual angle read in the input cycle, cosine in the next.
  // The cosine of a zero residual lies one entry past the table.
  wire [MIX_ROM_AW-1:0] mix_rom_addr = mix_valid_s1 ? -mix_resid_s1 : mix_index[6:0];
  wire [MIX_SINE_W-1:0] mix_rom_data;

  rfl_pss_sine_rom u_sine (
      .clk     (clk),
      .rom_addr(mix_rom_addr),
      .rom_data(mix_rom_data)
  );

  // Stage 2 and 3: one complex multiplier, antenna 0 then antenna 1
  reg mix_valid_s2;
  reg mix_valid_s3;
  reg [1:0] mix_quad_s2;
  reg [2*RFL_IQ_W-1:0] mix_a0_s2;
  reg [2*RFL_IQ_W-1:0] mix_a1_s2;
  reg [2*RFL_IQ_W-1:0] mix_a1_s3;
  reg [RFL_TIME_W-1:0] mix_time_s2;
  reg [RFL_TIME_W-1:0] mix_time_s3;
  reg [1:0] mix_quad_s3;
  reg [MIX_SINE_W-1:0] mix_sin_s2;
  reg mix_cos_one_s2;
  wire [MIX_SINE_W-1:0] mix_cos_s2 = mix_cos_one_s2 ? MIX_ONE : mix_rom_data;
  reg [MIX_SINE_W-1:0] mix_sin_s3;
  reg [MIX_SINE_W-1:0] mix_cos_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mix_valid_s2 <= 1'b0;
      mix_valid_s3 <= 1'b0;
    end else if (srst) begin
      mix_valid_s2 <= 1'b0;
      mix_valid_s3 <= 1'b0;
    end else begin
      mix_valid_s2 <= mix_valid_s1;
      mix_valid_s3 <= mix_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (mix_valid_s1) begin
      mix_quad_s2 <= mix_quad_s1;
      mix_a0_s2 <= mix_a0_s1;
      mix_a1_s2 <= mix_a1_s1;
      mix_time_s2 <= mix_time_s1;
      mix_sin_s2 <= mix_rom_data;
      mix_cos_one_s2 <= (mix_resid_s1 == {MIX_ROM_AW{1'b0}});
    end
    if (mix_valid_s2) begin
      mix_quad_s3 <= mix_quad_s2;
      mix_a1_s3   <= mix_a1_s2;
      mix_time_s3 <= mix_time_s2;
      mix_sin_s3  <= mix_sin_s2;
      mix_cos_s3  <= mix_cos_s2;
    end
  end

  // Fold the quadrant into the sample, x * (-j)^q
  function automatic [2*MIX_FOLD_W-1:0] fold;
    input [2*RFL_IQ_W-1:0] sample;
    input [1:0] quad;
    reg signed [MIX_FOLD_W-1:0] re;
    reg signed [MIX_FOLD_W-1:0] im;
    begin
      re = {sample[RFL_IQ_W-1], sample[RFL_IQ_W-1:0]};
      im = {sample[2*RFL_IQ_W-1], sample[2*RFL_IQ_W-1:RFL_IQ_W]};
      case (quad)
        2'd0: fold = {im, re};
        2'd1: fold = {-re, im};
        2'd2: fold = {-im, -re};
        default: fold = {re, -im};
      endcase
    end
  endfunction

  // Multiplier operands
  reg mix_op_valid;
  reg mix_op_ant;
  reg signed [MIX_FOLD_W-1:0] mix_op_re;
  reg signed [MIX_FOLD_W-1:0] mix_op_im;
  reg signed [MIX_SINE_W:0] mix_op_cos;
  reg signed [MIX_SINE_W:0] mix_op_sin;
  wire [2*MIX_FOLD_W-1:0] mix_fold_a0 = fold(mix_a0_s2, mix_quad_s2);
  wire [2*MIX_FOLD_W-1:0] mix_fold_a1 = fold(mix_a1_s3, mix_quad_s3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mix_op_valid <= 1'b0;
      mix_op_ant   <= 1'b0;
    end else if (srst) begin
      mix_op_valid <= 1'b0;
      mix_op_ant   <= 1'b0;
    end else begin
      mix_op_valid <= mix_valid_s2 || mix_valid_s3;
      mix_op_ant   <= mix_valid_s3;
    end
  end

  always @(posedge clk) begin
    if (mix_valid_s2) begin
      mix_op_re  <= mix_fold_a0[MIX_FOLD_W-1:0];
      mix_op_im  <= mix_fold_a0[2*MIX_FOLD_W-1:MIX_FOLD_W];
      mix_op_cos <= {1'b0, mix_cos_s2};
      mix_op_sin <= {1'b0, mix_sin_s2};
    end else if (mix_valid_s3) begin
      mix_op_re  <= mix_fold_a1[MIX_FOLD_W-1:0];
      mix_op_im  <= mix_fold_a1[2*MIX_FOLD_W-1:MIX_FOLD_W];
      mix_op_cos <= {1'b0, mix_cos_s3};
      mix_op_sin <= {1'b0, mix_sin_s3};
    end
  end

  // Products
  reg mix_prod_valid;
  reg mix_prod_ant;
  reg signed [MIX_PROD_W-1:0] mix_re_cos;
  reg signed [MIX_PROD_W-1:0] mix_im_sin;
  reg signed [MIX_PROD_W-1:0] mix_im_cos;
  reg signed [MIX_PROD_W-1:0] mix_re_sin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mix_prod_valid <= 1'b0;
      mix_prod_ant   <= 1'b0;
    end else if (srst) begin
      mix_prod_valid <= 1'b0;
      mix_prod_ant   <= 1'b0;
    end else begin
      mix_prod_valid <= mix_op_valid;
      mix_prod_ant   <= mix_op_ant;
    end
  end

  always @(posedge clk) begin
    mix_re_cos <= mix_op_re * mix_op_cos;
    mix_im_sin <= mix_op_im * mix_op_sin;
    mix_im_cos <= mix_op_im * mix_op_cos;
    mix_re_sin <= mix_op_re * mix_op_sin;
  end

  // Sums, y = x' (cos - j sin)
  reg mix_sum_valid;
  reg mix_sum_ant;
  reg signed [MIX_SUM_W-1:0] mix_sum_re;
  reg signed [MIX_SUM_W-1:0] mix_sum_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mix_sum_valid <= 1'b0;
      mix_sum_ant   <= 1'b0;
    end else if (srst) begin
      mix_sum_valid <= 1'b0;
      mix_sum_ant   <= 1'b0;
    end else begin
      mix_sum_valid <= mix_prod_valid;
      mix_sum_ant   <= mix_prod_ant;
    end
  end

  always @(posedge clk) begin
    mix_sum_re <= mix_re_cos + mix_im_sin;
    mix_sum_im <= mix_im_cos - mix_re_sin;
  end

  // Round to the output width, half to even. A part stays within 2,897
  // because the sine and cosine of the table add up to at most 724 / 512, so
  // 13 bits hold it without saturation.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [MIX_OUT_W-1:0] round_part;
    input signed [MIX_SUM_W-1:0] value;
    reg signed [  MIX_SUM_W-1:0] biased;
    reg signed [MIX_ROUND_W-1:0] shifted;
    begin
      biased = value + (1 <<< (MIX_FRAC - 1));
      shifted = biased[MIX_SUM_W-1:MIX_FRAC];
      shifted[0] = shifted[0] & (biased[MIX_FRAC-1:0] != {MIX_FRAC{1'b0}});
      round_part = shifted[MIX_OUT_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Output word {a1 Q, a1 I, a0 Q, a0 I}
  reg [2*MIX_OUT_W-1:0] mix_a0_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mix_valid <= 1'b0;
    end else if (srst) begin
      mix_valid <= 1'b0;
    end else begin
      mix_valid <= mix_sum_valid && mix_sum_ant;
    end
  end

  always @(posedge clk) begin
    if (mix_sum_valid && !mix_sum_ant) begin
      mix_a0_out <= {round_part(mix_sum_im), round_part(mix_sum_re)};
    end
    if (mix_sum_valid && mix_sum_ant) begin
      mix_word <= {round_part(mix_sum_im), round_part(mix_sum_re), mix_a0_out};
      mix_time <= mix_time_s3;
    end
  end

endmodule
