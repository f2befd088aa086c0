// Symbol grid and FFT window

module rfl_symbol_timing (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        ing_smp_valid,
    input  wire [23:0] ing_smp_a0,
    input  wire [23:0] ing_smp_a1,
    input  wire [31:0] ing_smp_time,
    input  wire [15:0] ing_smp_carrier,
    input  wire        ctl_grid_start,
    input  wire [31:0] ctl_grid_time,
    input  wire [ 9:0] ctl_grid_frame,
    input  wire [ 4:0] ctl_grid_slot,
    input  wire        ctl_act_mu,
    input  wire [ 6:0] ctl_act_win,
    input  wire        ctl_commit_req,
    input  wire [ 6:0] ctl_prog_win,
    input  wire        ctl_carrier_req,
    input  wire        ctl_prog_mu,
    input  wire        ctl_slip_req,
    input  wire        ctl_slip_late,
    input  wire        trk_slip_req,
    input  wire        trk_slip_late,
    input  wire        ctl_slot_job,
    input  wire [ 0:0] ctl_slot_ctx,
    input  wire [13:0] ctl_slot_need,
    output reg         sym_win_valid,
    output reg  [23:0] sym_win_a0,
    output reg  [23:0] sym_win_a1,
    output reg  [10:0] sym_win_idx,
    output reg         sym_win_first,
    output reg         sym_win_last,
    output reg  [ 3:0] sym_win_sym,
    output reg  [ 4:0] sym_win_slot,
    output reg  [ 0:0] sym_win_ctx,
    output reg         sym_win_mu,
    output reg         sym_slot_start,
    output reg  [ 9:0] sym_frame,
    output reg  [ 4:0] sym_slot,
    output reg  [ 3:0] sym_sym,
    output reg         sym_sym_end,
    output reg  [ 3:0] sym_end_sym,
    output reg  [31:0] sym_slot_time,
    output reg         sym_grid_run,
    output reg         sym_grid_armed,
    output reg         sym_grid_started,
    output wire        sym_commit_take,
    output wire        sym_carrier_take,
    output reg         sym_mu,
    output reg  [ 3:0] sym_slip_pending,
    output reg         sym_slip_take,
    output reg         sym_slip_take_late,
    output reg         sym_cp_end,
    output reg  [31:0] sym_cp_end_time,
    output reg  [ 3:0] sym_cp_end_sym,
    output reg  [ 0:0] sym_cp_end_ctx,
    output reg         sym_cp_end_job,
    output reg  [15:0] sym_cp_end_carrier,
    output wire        sym_cpc_valid,
    output wire [ 3:0] sym_cpc_sym,
    output wire        sym_cpc_mu,
    output wire [31:0] sym_cpc_value
);

  `include "rfl_defs.vh"

  localparam integer ST_POS_W = RFL_FFT_AW + 1;
  localparam integer ST_CP_W = 8;
  localparam integer ST_SLIP_W = 4;
  localparam signed [ST_SLIP_W:0] ST_SLIP_MAX = 7;
  localparam signed [ST_SLIP_W:0] ST_SLIP_MIN = -7;
  localparam integer ST_LONG_SYM15 = 7;
  localparam integer ST_SLOTS15 = 10;
  localparam integer ST_SLOTS30 = 20;
  localparam [ST_POS_W-1:0] ST_N15 = RFL_FFT_N15[ST_POS_W-1:0];
  localparam [ST_POS_W-1:0] ST_N30 = RFL_FFT_N30[ST_POS_W-1:0];
  localparam [RFL_WIN_W-1:0] ST_WIN_MAX = RFL_WIN_MAX[RFL_WIN_W-1:0];

  // Grid state
  reg [RFL_TIME_W-1:0] st_grid_time;
  reg [RFL_FRAME_W-1:0] st_grid_frame;
  reg [RFL_SLOT_W-1:0] st_grid_slot;
  reg [RFL_WIN_W-1:0] st_win;
  reg [ST_POS_W-1:0] st_pos;
  reg signed [ST_SLIP_W-1:0] st_slip_s1;
  reg [ST_CP_W-1:0] st_cp;
  reg [ST_CP_W-1:0] st_wstart;
  reg [ST_POS_W-1:0] st_wlast;
  reg [ST_POS_W-1:0] st_slast;
  reg st_param_s1;
  reg st_param_s2;
  reg st_param_s3;
  reg st_win_on;
  reg st_win_send;
  reg [RFL_FFT_AW-1:0] st_win_idx;
  reg [RFL_CTX_W-1:0] st_win_ctx;

  // Next symbol, prepared between samples
  reg [RFL_SYM_W-1:0] st_next_sym;
  reg [RFL_SLOT_W-1:0] st_next_slot;
  reg [RFL_FRAME_W-1:0] st_next_frame;
  reg st_next_subframe;

  wire signed [ST_SLIP_W-1:0] st_pending = sym_slip_pending;
  wire st_sample = ing_smp_valid && !ctl_grid_start;
  wire st_begin = st_sample && sym_grid_armed && (ing_smp_time == st_grid_time);
  wire st_run_sample = st_sample && sym_grid_run;
  wire st_sym_first = st_run_sample && (st_pos == {ST_POS_W{1'b0}});
  wire st_sym_start = st_begin || st_sym_first;
  wire st_slot_first = st_begin || (st_sym_first && (st_next_sym == {RFL_SYM_W{1'b0}}));
  wire st_commit = st_sym_first && (st_next_sym == {RFL_SYM_W{1'b0}}) && ctl_commit_req;
  wire st_carrier = st_sym_first && (st_next_sym == {RFL_SYM_W{1'b0}}) && st_next_subframe
      && ctl_carrier_req;

  // Pulse the takes unregistered, in the cycle that samples ctl_prog_mu and
  // ctl_prog_win. Control copies the programmed bank on them at the same edge,
  // so a register write cannot reach one unit's copy and miss the other's.
  assign sym_commit_take  = st_commit;
  assign sym_carrier_take = st_carrier;

  wire st_at_wstart = st_run_sample && !st_sym_first && (st_pos == {{(ST_POS_W - ST_CP_W) {1'b0}}, st_wstart});
  wire st_at_wlast = st_run_sample && (st_pos == st_wlast);
  wire st_at_slast = st_run_sample && (st_pos == st_slast);
  wire st_need = ctl_slot_job && ctl_slot_need[sym_sym];
  wire st_send = (st_at_wstart && st_need) || (st_run_sample && st_win_on && st_win_send && !st_at_wstart);

  wire st_at_cp_end = st_run_sample && (st_pos == {{(ST_POS_W - ST_CP_W) {1'b0}}, st_cp});

  wire st_slip_take = st_sym_start && (st_pending != {ST_SLIP_W{1'b0}});
  wire signed [ST_SLIP_W-1:0] st_slip_dir = st_pending[ST_SLIP_W-1] ? -1 : 1;
  wire signed [ST_SLIP_W:0] st_pending_sum = $signed(
      {st_pending[ST_SLIP_W-1], st_pending}
  ) - (st_slip_take ? $signed(
      {st_slip_dir[ST_SLIP_W-1], st_slip_dir}
  ) : 0) + (ctl_slip_req ? (ctl_slip_late ? 1 : -1) : 0) +
      (trk_slip_req ? (trk_slip_late ? 1 : -1) : 0);

  wire [RFL_WIN_W-1:0] st_act_win = (ctl_act_win > ST_WIN_MAX) ? ST_WIN_MAX : ctl_act_win;
  wire [RFL_WIN_W-1:0] st_prog_win = (ctl_prog_win > ST_WIN_MAX) ? ST_WIN_MAX : ctl_prog_win;
  wire [RFL_SLOT_W-1:0] st_subframe = sym_mu ? {1'b0, st_next_slot[RFL_SLOT_W-1:1]} : st_next_slot;
  wire [RFL_SLOT_W-1:0] st_renumbered = ctl_prog_mu ? {st_subframe[RFL_SLOT_W-2:0], 1'b0} : st_subframe;
  wire [RFL_SLOT_W-1:0] st_last_slot = sym_mu ? ST_SLOTS30[RFL_SLOT_W-1:0] - 1'b1
                                              : ST_SLOTS15[RFL_SLOT_W-1:0] - 1'b1;
  wire st_long = (sym_sym == {RFL_SYM_W{1'b0}})
      || (!sym_mu && (sym_sym == ST_LONG_SYM15[RFL_SYM_W-1:0]));
  wire [ST_CP_W-1:0] st_cp_nom = sym_mu ? (st_long ? RFL_CP30_LONG[ST_CP_W-1:0] : RFL_CP30[ST_CP_W-1:0])
                                        : (st_long ? RFL_CP15_LONG[ST_CP_W-1:0] : RFL_CP15[ST_CP_W-1:0]);
  wire [ST_POS_W-1:0] st_n = sym_mu ? ST_N30 : ST_N15;

  // Number window sample n as (n - w) mod N, so the window advance adds no phase ramp
  wire [RFL_FFT_AW-1:0] st_idx_mask = sym_mu ? ST_N30[RFL_FFT_AW-1:0] - 1'b1 : ST_N15[RFL_FFT_AW-1:0] - 1'b1;
  wire [RFL_FFT_AW-1:0] st_idx_first = ({RFL_FFT_AW{1'b0}} - {{(RFL_FFT_AW - RFL_WIN_W) {1'b0}}, st_win}) & st_idx_mask;
  wire [RFL_FFT_AW-1:0] st_idx_next = ((st_at_wstart ? st_idx_first : st_win_idx) + 1'b1) & st_idx_mask;

  // Arming and run state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_grid_armed   <= 1'b0;
      sym_grid_run     <= 1'b0;
      sym_grid_started <= 1'b0;
      st_grid_time     <= {RFL_TIME_W{1'b0}};
      st_grid_frame    <= {RFL_FRAME_W{1'b0}};
      st_grid_slot     <= {RFL_SLOT_W{1'b0}};
    end else if (srst) begin
      sym_grid_armed   <= 1'b0;
      sym_grid_run     <= 1'b0;
      sym_grid_started <= 1'b0;
      st_grid_time     <= {RFL_TIME_W{1'b0}};
      st_grid_frame    <= {RFL_FRAME_W{1'b0}};
      st_grid_slot     <= {RFL_SLOT_W{1'b0}};
    end else begin
      sym_grid_started <= st_begin;
      if (ctl_grid_start) begin
        sym_grid_armed <= 1'b1;
        sym_grid_run   <= 1'b0;
        st_grid_time   <= ctl_grid_time;
        st_grid_frame  <= ctl_grid_frame;
        st_grid_slot   <= ctl_grid_slot;
      end else if (st_begin) begin
        sym_grid_armed <= 1'b0;
        sym_grid_run   <= 1'b1;
      end
    end
  end

  // Pending slips
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_slip_pending <= {ST_SLIP_W{1'b0}};
    end else if (srst || ctl_grid_start) begin
      sym_slip_pending <= {ST_SLIP_W{1'b0}};
    end else if (st_pending_sum > ST_SLIP_MAX) begin
      sym_slip_pending <= ST_SLIP_MAX[ST_SLIP_W-1:0];
    end else if (st_pending_sum < ST_SLIP_MIN) begin
      sym_slip_pending <= ST_SLIP_MIN[ST_SLIP_W-1:0];
    end else begin
      sym_slip_pending <= st_pending_sum[ST_SLIP_W-1:0];
    end
  end

  // Counters and settings at the first sample of a symbol
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_frame      <= {RFL_FRAME_W{1'b0}};
      sym_slot       <= {RFL_SLOT_W{1'b0}};
      sym_sym        <= {RFL_SYM_W{1'b0}};
      sym_mu         <= 1'b0;
      st_win         <= {RFL_WIN_W{1'b0}};
      st_slip_s1     <= {ST_SLIP_W{1'b0}};
      sym_slot_start <= 1'b0;
      sym_slot_time  <= {RFL_TIME_W{1'b0}};
    end else if (srst) begin
      sym_frame      <= {RFL_FRAME_W{1'b0}};
      sym_slot       <= {RFL_SLOT_W{1'b0}};
      sym_sym        <= {RFL_SYM_W{1'b0}};
      sym_mu         <= 1'b0;
      st_win         <= {RFL_WIN_W{1'b0}};
      st_slip_s1     <= {ST_SLIP_W{1'b0}};
      sym_slot_start <= 1'b0;
      sym_slot_time  <= {RFL_TIME_W{1'b0}};
    end else begin
      sym_slot_start <= st_slot_first;
      if (st_slot_first) begin
        sym_slot_time <= ing_smp_time;
      end
      if (st_sym_start) begin
        st_slip_s1 <= st_slip_take ? st_slip_dir : {ST_SLIP_W{1'b0}};
      end
      if (st_begin) begin
        sym_frame <= st_grid_frame;
        sym_slot  <= st_grid_slot;
        sym_sym   <= {RFL_SYM_W{1'b0}};
        sym_mu    <= ctl_act_mu;
        st_win    <= st_act_win;
      end else if (st_sym_first) begin
        sym_frame <= st_next_frame;
        sym_slot  <= st_carrier ? st_renumbered : st_next_slot;
        sym_sym   <= st_next_sym;
        if (st_carrier) begin
          sym_mu <= ctl_prog_mu;
        end
        if (st_commit) begin
          st_win <= st_prog_win;
        end
      end
    end
  end

  // Prepare the next symbol's counters
  always @(posedge clk) begin
    if (sym_sym == RFL_NSYM[RFL_SYM_W-1:0] - 1'b1) begin
      st_next_sym <= {RFL_SYM_W{1'b0}};
      if (sym_slot >= st_last_slot) begin
        st_next_slot  <= {RFL_SLOT_W{1'b0}};
        st_next_frame <= sym_frame + 1'b1;
      end else begin
        st_next_slot  <= sym_slot + 1'b1;
        st_next_frame <= sym_frame;
      end
    end else begin
      st_next_sym   <= sym_sym + 1'b1;
      st_next_slot  <= sym_slot;
      st_next_frame <= sym_frame;
    end
  end

  always @(*) begin
    st_next_subframe = !sym_mu || !st_next_slot[0];
  end

  // Symbol lengths from the settled counters, three cycles after the first sample
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_param_s1 <= 1'b0;
      st_param_s2 <= 1'b0;
      st_param_s3 <= 1'b0;
    end else if (srst) begin
      st_param_s1 <= 1'b0;
      st_param_s2 <= 1'b0;
      st_param_s3 <= 1'b0;
    end else begin
      st_param_s1 <= st_sym_start;
      st_param_s2 <= st_param_s1;
      st_param_s3 <= st_param_s2;
    end
  end

  always @(posedge clk) begin
    if (st_param_s1) begin
      st_cp <= st_cp_nom + {{(ST_CP_W - ST_SLIP_W) {st_slip_s1[ST_SLIP_W-1]}}, st_slip_s1};
    end
    if (st_param_s2) begin
      st_wstart <= st_cp - {1'b0, st_win};
      st_slast  <= {{(ST_POS_W - ST_CP_W) {1'b0}}, st_cp} + st_n - 1'b1;
    end
    if (st_param_s3) begin
      st_wlast <= {{(ST_POS_W - ST_CP_W) {1'b0}}, st_wstart} + st_n - 1'b1;
    end
  end

  // Position in the symbol
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_pos <= {ST_POS_W{1'b0}};
    end else if (srst || ctl_grid_start) begin
      st_pos <= {ST_POS_W{1'b0}};
    end else if (st_begin) begin
      st_pos <= {{(ST_POS_W - 1) {1'b0}}, 1'b1};
    end else if (st_run_sample) begin
      st_pos <= st_at_slast ? {ST_POS_W{1'b0}} : st_pos + 1'b1;
    end
  end

  // Window tracking
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_win_on   <= 1'b0;
      st_win_send <= 1'b0;
      st_win_idx  <= {RFL_FFT_AW{1'b0}};
      st_win_ctx  <= {RFL_CTX_W{1'b0}};
    end else if (srst || ctl_grid_start) begin
      st_win_on   <= 1'b0;
      st_win_send <= 1'b0;
      st_win_idx  <= {RFL_FFT_AW{1'b0}};
      st_win_ctx  <= {RFL_CTX_W{1'b0}};
    end else if (st_at_wstart) begin
      st_win_on   <= 1'b1;
      st_win_send <= st_need;
      st_win_idx  <= st_idx_next;
      st_win_ctx  <= ctl_slot_ctx;
    end else if (st_run_sample && st_win_on) begin
      st_win_on  <= !st_at_wlast;
      st_win_idx <= st_idx_next;
    end
  end

  // Window samples, symbol end, CP end and slips taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_win_valid      <= 1'b0;
      sym_sym_end        <= 1'b0;
      sym_end_sym        <= {RFL_SYM_W{1'b0}};
      sym_cp_end         <= 1'b0;
      sym_slip_take      <= 1'b0;
      sym_slip_take_late <= 1'b0;
    end else if (srst) begin
      sym_win_valid      <= 1'b0;
      sym_sym_end        <= 1'b0;
      sym_end_sym        <= {RFL_SYM_W{1'b0}};
      sym_cp_end         <= 1'b0;
      sym_slip_take      <= 1'b0;
      sym_slip_take_late <= 1'b0;
    end else begin
      sym_win_valid      <= st_send;
      sym_sym_end        <= st_at_slast;
      sym_cp_end         <= st_at_cp_end;
      sym_slip_take      <= st_slip_take;
      sym_slip_take_late <= st_slip_take && !st_slip_dir[ST_SLIP_W-1];
      if (st_at_slast) begin
        sym_end_sym <= sym_sym;
      end
    end
  end

  always @(posedge clk) begin
    if (st_at_cp_end) begin
      sym_cp_end_time    <= ing_smp_time;
      sym_cp_end_sym     <= sym_sym;
      sym_cp_end_ctx     <= ctl_slot_ctx;
      sym_cp_end_job     <= ctl_slot_job;
      sym_cp_end_carrier <= ing_smp_carrier;
    end
  end

  // CP correlation of every sent symbol
  rfl_symbol_timing_cpc u_cpc (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .cpc_sample   (st_run_sample),
      .cpc_pos      (st_pos),
      .cpc_cp       (st_cp),
      .cpc_win      (st_win),
      .cpc_param    (st_param_s3),
      .cpc_mu       (sym_mu),
      .cpc_sym      (sym_sym),
      .cpc_send     (st_win_send),
      .cpc_a0       (ing_smp_a0),
      .cpc_a1       (ing_smp_a1),
      .sym_cpc_valid(sym_cpc_valid),
      .sym_cpc_sym  (sym_cpc_sym),
      .sym_cpc_mu   (sym_cpc_mu),
      .sym_cpc_value(sym_cpc_value)
  );

  always @(posedge clk) begin
    if (st_send) begin
      sym_win_a0    <= ing_smp_a0;
      sym_win_a1    <= ing_smp_a1;
      sym_win_idx   <= st_at_wstart ? st_idx_first : st_win_idx;
      sym_win_first <= st_at_wstart;
      sym_win_last  <= st_at_wlast;
      sym_win_sym   <= sym_sym;
      sym_win_slot  <= sym_slot;
      sym_win_ctx   <= st_at_wstart ? ctl_slot_ctx : st_win_ctx;
      sym_win_mu    <= sym_mu;
    end
  end

endmodule
