// Connected-mode SSB occasions, neighbour rotation and PBCH jobs

module rfl_ssb_sched (
    clk,
    rst_n,
    srst,
    sched_pause,
    ctl_ssb_mu,
    ctl_ssb_case,
    ctl_ssb_l8,
    ctl_serv_en,
    ctl_serv_index,
    ctl_serv_hf,
    ctl_serv_period,
    ctl_nbr_en,
    ctl_ssb_share,
    ctl_slot_job,
    ctl_slot_ctx,
    ctl_ctx_desc,
    sym_slot_start,
    sym_frame,
    sym_slot,
    sym_slot_time,
    sym_mu,
    sym_win_valid,
    sym_win_first,
    sym_win_last,
    sym_win_mu,
    occ_start,
    occ_t_pss,
    occ_ibar,
    occ_cells,
    occ_order,
    occ_pbch,
    occ_pbch_ctx,
    occ_pbch_tag,
    occ_end,
    occ_share_measured,
    ssb_pbch_none,
    ssb_pbch_none_ctx,
    main_busy,
    main_window,
    main_left
);

  `include "rfl_defs.vh"

  localparam integer CELL_W = 3;
  localparam integer ORDER_W = RFL_NCELL * CELL_W;
  localparam integer JOB_DELAY = 16;
  localparam integer DELAY_W = 5;
  localparam [RFL_TIME_W-1:0] SLOT_15 = 32'd30720;
  localparam [RFL_TIME_W-1:0] SLOT_30 = 32'd15360;
  localparam integer LEFT_W = RFL_FFT_AW + 1;
  localparam integer BUSY_W = 15;
  // Engine cycles of a main symbol's two transforms, log2(N) (N/2 + 7)
  // each, and a margin for the first one's start after the window's last
  // sample
  localparam integer BUSY_MARGIN = 512;
  localparam integer BUSY_15_I = 2 * 11 * (RFL_FFT_N15 / 2 + 7) + BUSY_MARGIN;
  localparam integer BUSY_30_I = 2 * 10 * (RFL_FFT_N30 / 2 + 7) + BUSY_MARGIN;
  localparam [BUSY_W-1:0] BUSY_15 = BUSY_15_I[BUSY_W-1:0];
  localparam [BUSY_W-1:0] BUSY_30 = BUSY_30_I[BUSY_W-1:0];
  localparam integer LEFT_15_I = RFL_FFT_N15 - 1;
  localparam integer LEFT_30_I = RFL_FFT_N30 - 1;
  localparam [LEFT_W-1:0] LEFT_15 = LEFT_15_I[LEFT_W-1:0];
  localparam [LEFT_W-1:0] LEFT_30 = LEFT_30_I[LEFT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire sched_pause;
  input wire ctl_ssb_mu;
  input wire [1:0] ctl_ssb_case;
  input wire ctl_ssb_l8;
  input wire ctl_serv_en;
  input wire [RFL_SSB_IDX_W-1:0] ctl_serv_index;
  input wire ctl_serv_hf;
  input wire [RFL_SSB_PERIOD_W-1:0] ctl_serv_period;
  input wire [RFL_NNBR-1:0] ctl_nbr_en;
  input wire [RFL_SSB_SHARE_W-1:0] ctl_ssb_share;
  input wire ctl_slot_job;
  input wire [RFL_CTX_W-1:0] ctl_slot_ctx;
  input wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  input wire sym_slot_start;
  input wire [RFL_FRAME_W-1:0] sym_frame;
  input wire [RFL_SLOT_W-1:0] sym_slot;
  input wire [RFL_TIME_W-1:0] sym_slot_time;
  input wire sym_mu;
  input wire sym_win_valid;
  input wire sym_win_first;
  input wire sym_win_last;
  input wire sym_win_mu;
  output reg occ_start;
  output reg [RFL_TIME_W-1:0] occ_t_pss;
  output reg [RFL_SSB_IDX_W-1:0] occ_ibar;
  output reg [RFL_NCELL-1:0] occ_cells;
  output reg [ORDER_W-1:0] occ_order;
  output reg occ_pbch;
  output reg [RFL_CTX_W-1:0] occ_pbch_ctx;
  output reg [RFL_TAG_W-1:0] occ_pbch_tag;
  input wire occ_end;
  input wire occ_share_measured;
  output reg ssb_pbch_none;
  output reg [RFL_CTX_W-1:0] ssb_pbch_none_ctx;
  output wire main_busy;
  output reg main_window;
  output reg [LEFT_W-1:0] main_left;

  // Start symbol and long CPs of the serving SSB, TS 38.213 section 4.1
  function [5:0] ssb_start_symbol;
    input [1:0] pattern;
    input [2:0] index;
    begin
      if (pattern == 2'd1) begin
        case (index)
          3'd0: ssb_start_symbol = 6'd4;
          3'd1: ssb_start_symbol = 6'd8;
          3'd2: ssb_start_symbol = 6'd16;
          3'd3: ssb_start_symbol = 6'd20;
          3'd4: ssb_start_symbol = 6'd32;
          3'd5: ssb_start_symbol = 6'd36;
          3'd6: ssb_start_symbol = 6'd44;
          default: ssb_start_symbol = 6'd48;
        endcase
      end else begin
        case (index)
          3'd0: ssb_start_symbol = 6'd2;
          3'd1: ssb_start_symbol = 6'd8;
          3'd2: ssb_start_symbol = 6'd16;
          3'd3: ssb_start_symbol = 6'd22;
          3'd4: ssb_start_symbol = 6'd30;
          3'd5: ssb_start_symbol = 6'd36;
          3'd6: ssb_start_symbol = 6'd44;
          default: ssb_start_symbol = 6'd50;
        endcase
      end
    end
  endfunction

  wire [RFL_SSB_IDX_W-1:0] serv_index = ctl_ssb_l8 ? ctl_serv_index : {1'b0, ctl_serv_index[1:0]};
  wire [5:0] start_sym = ssb_start_symbol(ctl_ssb_case, serv_index);
  wire [3:0] long_cps = ctl_ssb_mu ? {2'b0, serv_index[2:1]} + 4'd1 : {1'b0, serv_index} + 4'd1;

  // Samples from the half-frame start to the PSS's first useful sample, and
  // the slot of the carrier numerology that holds it
  reg [RFL_TIME_W-1:0] pss_offset;
  reg [RFL_SLOT_W-1:0] pss_slot_15;
  reg [RFL_TIME_W-1:0] pss_in_slot_15;
  reg [RFL_SLOT_W-1:0] pss_slot_30;
  reg [RFL_TIME_W-1:0] pss_in_slot_30;
  integer q;

  always @(posedge clk) begin
    pss_offset <= ctl_ssb_mu ?
        {26'd0, start_sym} * 32'd1096 + {24'd0, long_cps, 4'd0} + 32'd72 :
        {26'd0, start_sym} * 32'd2192 + {24'd0, long_cps, 4'd0} + 32'd144;
  end

  // Both are stable settings, so the slot search is registered. It is done
  // for both carrier numerologies and picked by the current one, because
  // the grid's numerology takes its new value in the cycle of the grid's
  // first slot start.
  always @(posedge clk) begin
    pss_slot_15 <= {RFL_SLOT_W{1'b0}};
    pss_in_slot_15 <= pss_offset;
    pss_slot_30 <= {RFL_SLOT_W{1'b0}};
    pss_in_slot_30 <= pss_offset;
    for (q = 1; q < 8; q = q + 1) begin
      if (pss_offset >= SLOT_15 * q) begin
        pss_slot_15 <= q[RFL_SLOT_W-1:0];
        pss_in_slot_15 <= pss_offset - SLOT_15 * q;
      end
      if (pss_offset >= SLOT_30 * q) begin
        pss_slot_30 <= q[RFL_SLOT_W-1:0];
        pss_in_slot_30 <= pss_offset - SLOT_30 * q;
      end
    end
  end

  wire [RFL_SLOT_W-1:0] pss_slot = sym_mu ? pss_slot_30 : pss_slot_15;
  wire [RFL_TIME_W-1:0] pss_in_slot = sym_mu ? pss_in_slot_30 : pss_in_slot_15;

  // Occasion test of a new slot: the frame is a multiple of PERIOD / 10 ms,
  // or every half frame at 5 ms
  wire [RFL_FRAME_W-1:0] frame_mask = (ctl_serv_period <= 3'd1) ? 10'd0 :
      (ctl_serv_period == 3'd2) ? 10'd1 : (ctl_serv_period == 3'd3) ? 10'd3 :
      (ctl_serv_period == 3'd4) ? 10'd7 : 10'd15;
  wire frame_ok = (sym_frame & frame_mask) == 10'd0;
  wire [RFL_SLOT_W-1:0] hf_first0 = {RFL_SLOT_W{1'b0}};
  wire [RFL_SLOT_W-1:0] hf_first1 = sym_mu ? 5'd10 : 5'd5;
  wire slot_hf0 = (sym_slot == hf_first0 + pss_slot);
  wire slot_hf1 = (sym_slot == hf_first1 + pss_slot);
  wire every_hf = (ctl_serv_period == 3'd0);
  wire slot_match = every_hf ? (slot_hf0 || slot_hf1) : (ctl_serv_hf ? slot_hf1 : slot_hf0);
  wire slot_half = every_hf ? slot_hf1 : ctl_serv_hf;
  wire occ_here = ctl_serv_en && frame_ok && slot_match && !sched_pause;

  // Neighbour rotation and share
  reg [1:0] rot_ptr;
  reg [1:0] share_ptr;
  reg [RFL_SSB_SHARE_W-1:0] share_count;
  reg occ_shared;

  function [1:0] next_enabled;
    input [1:0] from;
    input [RFL_NNBR-1:0] enabled;
    integer step;
    reg found;
    reg [1:0] idx;
    begin
      next_enabled = from;
      found = 1'b0;
      for (step = 0; step < RFL_NNBR; step = step + 1) begin
        idx = from + step[1:0];
        if (!found && enabled[idx]) begin
          next_enabled = idx;
          found = 1'b1;
        end
      end
    end
  endfunction

  wire any_nbr = |ctl_nbr_en;
  wire share_now = (ctl_ssb_share != {RFL_SSB_SHARE_W{1'b0}}) && any_nbr &&
      (share_count == ctl_ssb_share - 1'b1);
  wire [1:0] share_nbr = next_enabled(share_ptr, ctl_nbr_en);
  wire [1:0] rot_next = next_enabled(rot_ptr + 2'd1, ctl_nbr_en);
  wire [1:0] share_next = next_enabled(share_nbr + 2'd1, ctl_nbr_en);

  // Priority order: the shared neighbour, then the serving cell, then the
  // neighbours from the rotation pointer on
  reg [ORDER_W-1:0] order_next;
  integer k;
  integer slot_pos;
  reg [1:0] nbr;

  always @(*) begin
    order_next = {ORDER_W{1'b1}};
    slot_pos   = 0;
    if (share_now) begin
      order_next[0+:CELL_W] = {1'b0, share_nbr} + 3'd1;
      slot_pos = 1;
    end
    order_next[slot_pos*CELL_W+:CELL_W] = 3'd0;
    slot_pos = slot_pos + 1;
    for (k = 0; k < RFL_NNBR; k = k + 1) begin
      nbr = rot_ptr + k[1:0];
      if (ctl_nbr_en[nbr] && !(share_now && (nbr == share_nbr))) begin
        order_next[slot_pos*CELL_W+:CELL_W] = {1'b0, nbr} + 3'd1;
        slot_pos = slot_pos + 1;
      end
    end
  end

  // PBCH job of the slot, sampled once the job signals are valid
  reg [DELAY_W-1:0] job_delay;
  reg job_pending;
  reg job_occ;
  wire [RFL_D_W-1:0] slot_desc = ctl_ctx_desc[ctl_slot_ctx*RFL_D_W+:RFL_D_W];
  wire slot_pbch = ctl_slot_job && slot_desc[RFL_D_PBCH_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_start <= 1'b0;
      occ_t_pss <= {RFL_TIME_W{1'b0}};
      occ_ibar <= {RFL_SSB_IDX_W{1'b0}};
      occ_cells <= {RFL_NCELL{1'b0}};
      occ_order <= {ORDER_W{1'b1}};
      occ_pbch <= 1'b0;
      occ_pbch_ctx <= {RFL_CTX_W{1'b0}};
      occ_pbch_tag <= {RFL_TAG_W{1'b0}};
      occ_shared <= 1'b0;
      rot_ptr <= 2'd0;
      share_ptr <= 2'd0;
      share_count <= {RFL_SSB_SHARE_W{1'b0}};
      job_delay <= {DELAY_W{1'b0}};
      job_pending <= 1'b0;
      job_occ <= 1'b0;
      ssb_pbch_none <= 1'b0;
      ssb_pbch_none_ctx <= {RFL_CTX_W{1'b0}};
    end else if (srst) begin
      occ_start <= 1'b0;
      occ_t_pss <= {RFL_TIME_W{1'b0}};
      occ_ibar <= {RFL_SSB_IDX_W{1'b0}};
      occ_cells <= {RFL_NCELL{1'b0}};
      occ_order <= {ORDER_W{1'b1}};
      occ_pbch <= 1'b0;
      occ_pbch_ctx <= {RFL_CTX_W{1'b0}};
      occ_pbch_tag <= {RFL_TAG_W{1'b0}};
      occ_shared <= 1'b0;
      rot_ptr <= 2'd0;
      share_ptr <= 2'd0;
      share_count <= {RFL_SSB_SHARE_W{1'b0}};
      job_delay <= {DELAY_W{1'b0}};
      job_pending <= 1'b0;
      job_occ <= 1'b0;
      ssb_pbch_none <= 1'b0;
      ssb_pbch_none_ctx <= {RFL_CTX_W{1'b0}};
    end else begin
      occ_start <= 1'b0;
      ssb_pbch_none <= 1'b0;

      // A slot boundary decides the occasion; its job is looked at later
      if (sym_slot_start) begin
        job_pending <= 1'b1;
        job_delay <= {DELAY_W{1'b0}};
        job_occ <= occ_here;
        occ_pbch <= 1'b0;
        if (occ_here) begin
          occ_t_pss  <= sym_slot_time + pss_in_slot;
          occ_ibar   <= ctl_ssb_l8 ? serv_index : {slot_half, serv_index[1:0]};
          occ_cells  <= {ctl_nbr_en, 1'b1};
          occ_order  <= order_next;
          occ_shared <= share_now;
          if (ctl_ssb_share != {RFL_SSB_SHARE_W{1'b0}}) begin
            share_count <= share_now ? {RFL_SSB_SHARE_W{1'b0}} : share_count + 1'b1;
          end
        end
      end else if (job_pending) begin
        job_delay <= job_delay + 1'b1;
        if (job_delay == JOB_DELAY[DELAY_W-1:0]) begin
          job_pending <= 1'b0;
          occ_start <= job_occ;
          occ_pbch <= job_occ && slot_pbch;
          occ_pbch_ctx <= ctl_slot_ctx;
          occ_pbch_tag <= slot_desc[RFL_D_TAG_LSB+:RFL_TAG_W];
          ssb_pbch_none <= slot_pbch && !job_occ;
          ssb_pbch_none_ctx <= ctl_slot_ctx;
        end
      end

      // Rotation after each occasion; the share pointer moves on once its
      // neighbour has been measured
      if (occ_end) begin
        rot_ptr <= rot_next;
        if (occ_shared && occ_share_measured) begin
          share_ptr <= share_next;
        end
      end
    end
  end

  // Main symbols in the FFT. Symbol timing sends only the windows that a job
  // needs, and the FFT starts their transforms at the window's last sample.
  // A cut window (grid restart) never sends its last sample, so the count
  // also ends at the next slot start, before which every window has ended.
  reg [BUSY_W-1:0] busy_count;
  assign main_busy = (busy_count != {BUSY_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_window <= 1'b0;
      main_left   <= {LEFT_W{1'b0}};
      busy_count  <= {BUSY_W{1'b0}};
    end else if (srst) begin
      main_window <= 1'b0;
      main_left   <= {LEFT_W{1'b0}};
      busy_count  <= {BUSY_W{1'b0}};
    end else begin
      // Count the samples the window in collection still needs
      if (sym_win_valid && sym_win_first) begin
        main_window <= 1'b1;
        main_left   <= sym_win_mu ? LEFT_30 : LEFT_15;
      end else if (sym_win_valid && sym_win_last) begin
        main_window <= 1'b0;
        main_left   <= {LEFT_W{1'b0}};
      end else if (sym_slot_start) begin
        main_window <= 1'b0;
      end else if (sym_win_valid && (main_left != {LEFT_W{1'b0}})) begin
        main_left <= main_left - 1'b1;
      end

      // Time the transforms that follow the window
      if (sym_win_valid && sym_win_last) begin
        busy_count <= sym_win_mu ? BUSY_30 : BUSY_15;
      end else if (main_busy) begin
        busy_count <= busy_count - 1'b1;
      end
    end
  end

endmodule
