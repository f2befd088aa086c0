// Tracking measurements: angle, carrier removal and scaling

module rfl_trk_meas (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire [31:0] ctl_act_carrier_phase,
    input  wire        ctl_ssb_mu,
    input  wire        sym_cpc_valid,
    input  wire        sym_cpc_mu,
    input  wire [31:0] sym_cpc_value,
    input  wire        sym_slot_start,
    input  wire [31:0] sym_slot_time,
    input  wire        che_trk_valid,
    input  wire [31:0] che_trk_slope,
    input  wire        che_trk_dphase_valid,
    input  wire [31:0] che_trk_dphase,
    input  wire [ 0:0] che_trk_ctx,
    input  wire [ 3:0] che_trk_sym,
    input  wire [ 3:0] che_trk_dsym_prev,
    input  wire        ssb_trk_valid,
    input  wire [31:0] ssb_trk_phase,
    input  wire [31:0] ssb_trk_slope,
    input  wire [31:0] ssb_trk_time,
    input  wire [31:0] loop_rho,
    input  wire [31:0] loop_time,
    output reg         rec_rd_en,
    output reg  [ 4:0] rec_rd_addr,
    input  wire        rec_rd_wait,
    input  wire [32:0] rec_rd_data,
    input  wire        rec_rd_valid,
    input  wire [ 1:0] rec_mu,
    output reg         meas_freq_valid,
    output reg         meas_time_valid,
    output reg         meas_ref,
    output reg  [31:0] meas_value,
    output wire        meas_busy
);

  `include "rfl_defs.vh"

  localparam integer MS_VALUE_W = 32;
  localparam integer MS_PART_W = 16;
  localparam integer MS_ANGLE_W = 17;
  localparam integer MS_K_W = 17;
  localparam integer MS_PROD_W = MS_ANGLE_W + MS_K_W + 1;
  localparam integer MS_FRAC = 10;
  localparam integer MS_REC_ADDR_W = 5;
  localparam integer MS_REC_TIME_W = 16;
  localparam integer MS_KIND_W = 3;

  // Item kinds, in order of priority
  localparam [MS_KIND_W-1:0] KIND_DSLOPE = 3'd0;
  localparam [MS_KIND_W-1:0] KIND_DPHASE = 3'd1;
  localparam [MS_KIND_W-1:0] KIND_SSB_SLOPE = 3'd2;
  localparam [MS_KIND_W-1:0] KIND_SSB_PHASE = 3'd3;
  localparam [MS_KIND_W-1:0] KIND_CP = 3'd4;

  // Scale factors with 10 fractional bits: a CP phase over N samples, a
  // DMRS slope over 12 subcarriers as 1/256 sample pairs, (2/3 or 1/3) 2^10,
  // and an SSB slope over N / 64 subcarriers, 2^8 at either spacing
  localparam [MS_K_W-1:0] K_CP15 = 17'd32768;
  localparam [MS_K_W-1:0] K_CP30 = 17'd65536;
  localparam [MS_K_W-1:0] K_SLOPE15 = 17'd683;
  localparam [MS_K_W-1:0] K_SLOPE30 = 17'd341;
  localparam [MS_K_W-1:0] K_SSB_SLOPE = 17'd256;
  localparam [RFL_SYM_W-1:0] SSB_DIST = 4'd2;
  localparam [MS_REC_ADDR_W-1:0] REC_CTX_STEP = 5'd14;

  localparam integer ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_ANGLE = 3'd1;
  localparam [ST_W-1:0] ST_CORRECT = 3'd2;
  localparam [ST_W-1:0] ST_PRODUCT = 3'd3;
  localparam [ST_W-1:0] ST_SCALE = 3'd4;

  // Captured items, one of each kind
  reg cp_pend;
  reg cp_mu;
  reg [MS_VALUE_W-1:0] cp_value;
  reg dslope_pend;
  reg [MS_VALUE_W-1:0] dslope_value;
  reg [RFL_CTX_W-1:0] dslope_ctx;
  reg [RFL_SYM_W-1:0] dslope_sym;
  reg dphase_pend;
  reg [MS_VALUE_W-1:0] dphase_value;
  reg [RFL_CTX_W-1:0] dphase_ctx;
  reg [RFL_SYM_W-1:0] dphase_sym;
  reg [RFL_SYM_W-1:0] dphase_prev;
  reg ssb_phase_pend;
  reg ssb_slope_pend;
  reg ssb_mu;
  reg [MS_VALUE_W-1:0] ssb_phase_value;
  reg [MS_VALUE_W-1:0] ssb_slope_value;
  reg [RFL_TIME_W-1:0] ssb_time;

  // Timing at the last two slot starts, for SSB references
  reg [RFL_TIME_W-1:0] slot_time_now;
  reg [MS_VALUE_W-1:0] slot_tau_now;
  reg [MS_VALUE_W-1:0] slot_tau_prev;

  // Item in work
  reg [ST_W-1:0] ms_state;
  reg [MS_KIND_W-1:0] ms_kind;
  reg ms_mu;
  reg [RFL_CTX_W-1:0] ms_ctx;
  reg [RFL_SYM_W-1:0] ms_sym;
  reg [RFL_SYM_W-1:0] ms_prev;
  reg ms_zero;
  // Record words, correction and product
  reg [32:0] ms_rec_a;
  reg [MS_PART_W:0] ms_rec_b;
  reg ms_rec_a_ok;
  reg ms_rec_b_ok;
  reg [MS_VALUE_W-1:0] ms_wrap_diff;
  reg [MS_PART_W-1:0] ms_wrap;
  reg signed [MS_ANGLE_W-1:0] ms_angle;
  reg [MS_K_W-1:0] ms_k;
  reg signed [MS_VALUE_W-1:0] ms_offset;
  reg ms_keep;
  reg signed [MS_PROD_W-1:0] ms_prod;

  wire any_pend = dslope_pend || dphase_pend || ssb_slope_pend || ssb_phase_pend || cp_pend;
  wire ms_start = (ms_state == ST_IDLE) && any_pend;
  wire [MS_KIND_W-1:0] pick_kind = dslope_pend ? KIND_DSLOPE :
      dphase_pend ? KIND_DPHASE : ssb_slope_pend ? KIND_SSB_SLOPE :
      ssb_phase_pend ? KIND_SSB_PHASE : KIND_CP;
  reg [MS_VALUE_W-1:0] pick_value;

  always @(*) begin
    case (pick_kind)
      KIND_DSLOPE: pick_value = dslope_value;
      KIND_DPHASE: pick_value = dphase_value;
      KIND_SSB_SLOPE: pick_value = ssb_slope_value;
      KIND_SSB_PHASE: pick_value = ssb_phase_value;
      default: pick_value = cp_value;
    endcase
  end

  assign meas_busy = (ms_state != ST_IDLE);

  // Capture each reference until the engine takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_pend        <= 1'b0;
      dslope_pend    <= 1'b0;
      dphase_pend    <= 1'b0;
      ssb_phase_pend <= 1'b0;
      ssb_slope_pend <= 1'b0;
    end else if (srst) begin
      cp_pend        <= 1'b0;
      dslope_pend    <= 1'b0;
      dphase_pend    <= 1'b0;
      ssb_phase_pend <= 1'b0;
      ssb_slope_pend <= 1'b0;
    end else begin
      if (sym_cpc_valid) begin
        cp_pend <= 1'b1;
      end else if (ms_start && (pick_kind == KIND_CP)) begin
        cp_pend <= 1'b0;
      end
      if (che_trk_valid) begin
        dslope_pend <= 1'b1;
      end else if (ms_start && (pick_kind == KIND_DSLOPE)) begin
        dslope_pend <= 1'b0;
      end
      if (che_trk_dphase_valid) begin
        dphase_pend <= 1'b1;
      end else if (ms_start && (pick_kind == KIND_DPHASE)) begin
        dphase_pend <= 1'b0;
      end
      if (ssb_trk_valid) begin
        ssb_phase_pend <= 1'b1;
        ssb_slope_pend <= 1'b1;
      end else begin
        if (ms_start && (pick_kind == KIND_SSB_PHASE)) begin
          ssb_phase_pend <= 1'b0;
        end
        if (ms_start && (pick_kind == KIND_SSB_SLOPE)) begin
          ssb_slope_pend <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (sym_cpc_valid) begin
      cp_value <= sym_cpc_value;
      cp_mu    <= sym_cpc_mu;
    end
    if (che_trk_valid) begin
      dslope_value <= che_trk_slope;
      dslope_ctx   <= che_trk_ctx;
      dslope_sym   <= che_trk_sym;
    end
    if (che_trk_dphase_valid) begin
      dphase_value <= che_trk_dphase;
      dphase_ctx   <= che_trk_ctx;
      dphase_sym   <= che_trk_sym;
      dphase_prev  <= che_trk_dsym_prev;
    end
    if (ssb_trk_valid) begin
      ssb_phase_value <= ssb_trk_phase;
      ssb_slope_value <= ssb_trk_slope;
      ssb_time        <= ssb_trk_time;
      ssb_mu          <= ctl_ssb_mu;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_time_now <= {RFL_TIME_W{1'b0}};
      slot_tau_now  <= {MS_VALUE_W{1'b0}};
      slot_tau_prev <= {MS_VALUE_W{1'b0}};
    end else if (srst) begin
      slot_time_now <= {RFL_TIME_W{1'b0}};
      slot_tau_now  <= {MS_VALUE_W{1'b0}};
      slot_tau_prev <= {MS_VALUE_W{1'b0}};
    end else if (sym_slot_start) begin
      slot_time_now <= sym_slot_time;
      slot_tau_now  <= loop_time;
      slot_tau_prev <= slot_tau_now;
    end
  end

  // Angle of the item
  wire cordic_done;
  wire signed [MS_PART_W-1:0] cordic_angle;

  rfl_trk_cordic u_cordic (
      .clk         (clk),
      .rst_n       (rst_n),
      .srst        (srst),
      .cordic_start(ms_start),
      .cordic_value(pick_value),
      .cordic_done (cordic_done),
      .cordic_angle(cordic_angle)
  );

  // Record reads while the angle forms: the DMRS symbol, then the earlier
  // one, each waiting while the equalizer has the port
  reg ms_rd_go;
  reg ms_rd_second;
  reg ms_cap_first;
  reg ms_cap_second;
  reg ms_recs_in;
  reg ms_angle_done;
  wire rd_served = rec_rd_en && !rec_rd_wait;
  wire [RFL_SYM_W-1:0] rd_sym = ms_rd_go ? ms_sym : ms_prev;
  wire [MS_REC_ADDR_W-1:0] rd_addr = {1'b0, rd_sym} + (ms_ctx[0] ? REC_CTX_STEP : {MS_REC_ADDR_W{1'b0}});
  wire angle_ready = (ms_state == ST_ANGLE) && (cordic_done || ms_angle_done) && ms_recs_in;

  // Reciprocal of the symbol distance, for phases compared across symbols
  wire [RFL_SYM_W-1:0] ms_dist = (ms_kind == KIND_SSB_PHASE) ? SSB_DIST : ms_sym - ms_prev;
  wire rom_mu = (ms_kind == KIND_SSB_PHASE) ? ms_mu : rec_mu[ms_ctx];
  wire [MS_K_W-1:0] rom_value;

  rfl_trk_recip_rom u_recip (
      .clk      (clk),
      .rom_mu   (rom_mu),
      .rom_dist (ms_dist),
      .rom_value(rom_value)
  );

  // Carrier and predicted residual over the two SSB symbols, (word - rho) dT,
  // as shifts and adds because dT is 4384 or 2192
  // Only the upper half is kept, the lower half carries the rounding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MS_VALUE_W-1:0] wrap_sum = ms_mu ?
      (ms_wrap_diff << 11) + (ms_wrap_diff << 7) + (ms_wrap_diff << 4) + 32'h8000 :
      (ms_wrap_diff << 12) + (ms_wrap_diff << 8) + (ms_wrap_diff << 5) + 32'h8000;
  /* verilator lint_on UNUSEDSIGNAL */

  // Angle corrections per kind
  wire [MS_PART_W-1:0] rec_diff = ms_rec_a[31:16] - ms_rec_b[MS_PART_W-1:0];
  wire [MS_PART_W-1:0] dphase_angle = cordic_angle - rec_diff;
  wire [MS_PART_W-1:0] ssb_angle = cordic_angle + ms_wrap;
  wire signed [MS_ANGLE_W-1:0] negated = -{cordic_angle[MS_PART_W-1], cordic_angle};
  wire dist_ok = (ms_sym > ms_prev);
  // Whether the SSB lies in the current slot, settled while the angle forms.
  // The capture is read in place, because the next SSB capture cannot come
  // while this one's phase item still waits behind its slope item.
  wire [RFL_TIME_W-1:0] ssb_age = ssb_time - slot_time_now;
  reg ssb_now;
  wire [MS_VALUE_W-1:0] ssb_tau = ssb_now ? slot_tau_now : slot_tau_prev;
  wire [MS_VALUE_W-1:0] prod_scaled = {
    {(MS_VALUE_W - MS_PROD_W + MS_FRAC) {ms_prod[MS_PROD_W-1]}}, ms_prod[MS_PROD_W-1:MS_FRAC]
  };
  wire [MS_VALUE_W-1:0] rec_tau = {
    {(MS_VALUE_W - MS_REC_TIME_W) {ms_rec_a[MS_REC_TIME_W-1]}}, ms_rec_a[MS_REC_TIME_W-1:0]
  };

  // Sequencer: start, angle and record reads, correction, product, scaling
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_state        <= ST_IDLE;
      ms_rd_go        <= 1'b0;
      ms_rd_second    <= 1'b0;
      ms_cap_first    <= 1'b0;
      ms_cap_second   <= 1'b0;
      ms_recs_in      <= 1'b0;
      ms_angle_done   <= 1'b0;
      rec_rd_en       <= 1'b0;
      meas_freq_valid <= 1'b0;
      meas_time_valid <= 1'b0;
    end else if (srst) begin
      ms_state        <= ST_IDLE;
      ms_rd_go        <= 1'b0;
      ms_rd_second    <= 1'b0;
      ms_cap_first    <= 1'b0;
      ms_cap_second   <= 1'b0;
      ms_recs_in      <= 1'b0;
      ms_angle_done   <= 1'b0;
      rec_rd_en       <= 1'b0;
      meas_freq_valid <= 1'b0;
      meas_time_valid <= 1'b0;
    end else begin
      meas_freq_valid <= 1'b0;
      meas_time_valid <= 1'b0;

      // Two record reads per item, the second after the first is served
      ms_rd_go        <= ms_start;
      ms_cap_first    <= rd_served && !ms_rd_second;
      ms_cap_second   <= rd_served && ms_rd_second;
      if (ms_rd_go) begin
        rec_rd_en    <= 1'b1;
        ms_rd_second <= 1'b0;
      end else if (rd_served) begin
        rec_rd_en    <= !ms_rd_second;
        ms_rd_second <= 1'b1;
      end

      // The angle and the records may be complete in either order
      if (ms_start) begin
        ms_recs_in    <= 1'b0;
        ms_angle_done <= 1'b0;
      end else begin
        if (ms_cap_second) begin
          ms_recs_in <= 1'b1;
        end
        if (cordic_done) begin
          ms_angle_done <= 1'b1;
        end
      end

      case (ms_state)
        ST_IDLE: begin
          if (ms_start) begin
            ms_state <= ST_ANGLE;
          end
        end
        ST_ANGLE: begin
          if (angle_ready) begin
            ms_state <= ST_CORRECT;
          end
        end
        ST_CORRECT: begin
          ms_state <= ms_keep ? ST_PRODUCT : ST_IDLE;
        end
        ST_PRODUCT: begin
          ms_state <= ST_SCALE;
        end
        default: begin
          ms_state <= ST_IDLE;
          meas_freq_valid <= (ms_kind == KIND_CP) || (ms_kind == KIND_DPHASE) || (ms_kind == KIND_SSB_PHASE);
          meas_time_valid <= (ms_kind == KIND_DSLOPE) || (ms_kind == KIND_SSB_SLOPE);
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (ms_start) begin
      ms_kind <= pick_kind;
      ms_zero <= (pick_value == {MS_VALUE_W{1'b0}});
      case (pick_kind)
        KIND_DSLOPE: begin
          ms_ctx  <= dslope_ctx;
          ms_sym  <= dslope_sym;
          ms_prev <= dslope_sym;
          ms_mu   <= 1'b0;
        end
        KIND_DPHASE: begin
          ms_ctx  <= dphase_ctx;
          ms_sym  <= dphase_sym;
          ms_prev <= dphase_prev;
          ms_mu   <= 1'b0;
        end
        KIND_SSB_SLOPE, KIND_SSB_PHASE: begin
          ms_ctx  <= {RFL_CTX_W{1'b0}};
          ms_sym  <= {RFL_SYM_W{1'b0}};
          ms_prev <= {RFL_SYM_W{1'b0}};
          ms_mu   <= ssb_mu;
        end
        default: begin
          ms_ctx  <= {RFL_CTX_W{1'b0}};
          ms_sym  <= {RFL_SYM_W{1'b0}};
          ms_prev <= {RFL_SYM_W{1'b0}};
          ms_mu   <= cp_mu;
        end
      endcase
      ms_wrap_diff <= ctl_act_carrier_phase - loop_rho;
    end
    if (ms_state == ST_ANGLE) begin
      ms_wrap <= wrap_sum[MS_VALUE_W-1:MS_PART_W];
      ssb_now <= !ssb_age[RFL_TIME_W-1];
    end

    // Record words arrive one cycle after each served read
    if (ms_rd_go || (rd_served && !ms_rd_second)) begin
      rec_rd_addr <= rd_addr;
    end
    if (ms_cap_first) begin
      ms_rec_a    <= rec_rd_data;
      ms_rec_a_ok <= rec_rd_valid;
    end
    if (ms_cap_second) begin
      ms_rec_b    <= rec_rd_data[32:16];
      ms_rec_b_ok <= rec_rd_valid;
    end

    // Corrected angle, scale factor, offset and whether the item counts
    if (angle_ready) begin
      ms_keep <= !ms_zero;
      case (ms_kind)
        KIND_DSLOPE: begin
          ms_angle  <= negated;
          ms_k      <= rec_mu[ms_ctx] ? K_SLOPE30 : K_SLOPE15;
          ms_offset <= -$signed(rec_tau);
          if (!ms_rec_a_ok) begin
            ms_keep <= 1'b0;
          end
        end
        KIND_DPHASE: begin
          ms_angle  <= {dphase_angle[MS_PART_W-1], dphase_angle};
          ms_k      <= rom_value;
          ms_offset <= (ms_rec_a[32] && ms_rec_b[MS_PART_W]) ? loop_rho : {MS_VALUE_W{1'b0}};
          if (!ms_rec_a_ok || !ms_rec_b_ok || (ms_rec_a[32] != ms_rec_b[MS_PART_W]) || !dist_ok) begin
            ms_keep <= 1'b0;
          end
        end
        KIND_SSB_SLOPE: begin
          ms_angle  <= negated;
          ms_k      <= K_SSB_SLOPE;
          ms_offset <= -$signed(ssb_tau);
        end
        KIND_SSB_PHASE: begin
          ms_angle  <= {ssb_angle[MS_PART_W-1], ssb_angle};
          ms_k      <= rom_value;
          ms_offset <= loop_rho;
        end
        default: begin
          ms_angle  <= negated;
          ms_k      <= ms_mu ? K_CP30 : K_CP15;
          ms_offset <= {MS_VALUE_W{1'b0}};
        end
      endcase
    end

    // Product alone in its stage
    if (ms_state == ST_CORRECT) begin
      ms_prod <= ms_angle * $signed({1'b0, ms_k});
    end

    if (ms_state == ST_PRODUCT) begin
      meas_value <= prod_scaled + ms_offset;
      meas_ref   <= (ms_kind != KIND_CP);
    end
  end

endmodule
