// SSB detection sequencer: search candidates and connected-mode occasions

module rfl_ssb_seq (
    clk,
    rst_n,
    srst,
    ctl_ssb_mu,
    ctl_serv_nid,
    ctl_nbr_nid,
    ctl_nbr_offset,
    pss_search_busy,
    cand_start,
    cand_abort,
    cand_nid2,
    cand_rot,
    cand_t_win,
    occ_start,
    occ_t_pss,
    occ_ibar,
    occ_cells,
    occ_order,
    occ_end,
    occ_share_measured,
    occ_lost,
    cap_last_addr,
    cap_last_time,
    main_busy,
    main_window,
    main_left,
    ssb_fft_req_valid,
    fft_ssb_req_ready,
    ssb_fft_req_pos,
    ssb_fft_req_rot,
    ssb_fft_req_phase,
    fft_ssb_skip,
    fft_ssb_valid,
    fft_ssb_last,
    rx_take,
    front_eref_take,
    front_eref,
    front_busy,
    job_conn,
    job_cell,
    job_sym,
    job_nid,
    job_nid2,
    job_m0,
    job_m1,
    job_eref_set,
    job_eref,
    job_detected,
    job_sym1_ok,
    job_sym3_ok,
    job_t_win,
    job_rot,
    job_ramp,
    job_pss_time,
    sss_start,
    sss_abort,
    sss_done,
    sss_best_q,
    sss_best_m1,
    sm_start,
    smooth_b,
    sm_busy,
    pass_active,
    pass_kind,
    pass_ram_b,
    pass_step,
    pass_rd_busy,
    stats_busy,
    stats_clear,
    stats_clear_slope,
    stats_clear_nbr,
    dm_search,
    dm_load,
    dm_load_cinit,
    dm_done,
    dm_loaded,
    dm_idle,
    fin_sss,
    fin_search,
    fin_meas,
    fin_coarse_take,
    fin_done,
    fin_detected,
    fin_rot_refined,
    fin_rot_moved,
    det_finish,
    det_idle,
    meas_post,
    meas_skip,
    trk_post,
    pb_occ_start,
    pb_skip,
    pb_occ_end,
    pb_release,
    pb_store_busy,
    serv_eref,
    meas_serv_eref_valid,
    meas_serv_eref,
    pb_busy
);

  `include "rfl_defs.vh"

  localparam integer CELL_W = 3;
  localparam integer ORDER_W = RFL_NCELL * CELL_W;
  localparam integer ADVANCE = 4;
  localparam integer CNT_W = 12;
  localparam integer RAMP_W = 16;
  // A search window's ramp is that of its advance, 256 A, so the channel
  // references sit near zero delay for the smoothing and the slopes
  localparam [RAMP_W-1:0] SEARCH_RAMP = 16'd1024;
  localparam [CNT_W-1:0] SYM_STEP = 12'd274;
  localparam [CNT_W-1:0] SYM_TAIL = 12'd255;
  localparam [CNT_W-1:0] CAP_DEPTH = 12'd768;
  localparam [CELL_W-1:0] CELL_NONE = 3'd7;
  localparam integer LAST_SLOT_I = RFL_NCELL - 1;
  localparam [2:0] LAST_SLOT = LAST_SLOT_I[2:0];
  localparam integer LEFT_W = RFL_FFT_AW + 1;
  localparam integer REACH_W = 14;
  // Pairs from a serving symbol's capture to the end of a main window that
  // leave room for a fill before it: the fill's job of about 212 pairs, which
  // delays the serving symbol's job, and the 393 samples that the FFT wants
  // left in the window to start that job, with about 160 to spare. A window
  // that ends with the serving symbol closes the fill, while one that ends a
  // 15 kHz symbol later (1,096 pairs less the window advance) does not.
  localparam [REACH_W-1:0] MAIN_MARGIN = 14'd768;

  localparam [1:0] PASS_POWER = 2'd0;
  localparam [1:0] PASS_COARSE = 2'd1;
  localparam [1:0] PASS_FINE = 2'd2;

  localparam integer STATE_W = 5;
  localparam [STATE_W-1:0] ST_IDLE = 5'd0;
  localparam [STATE_W-1:0] ST_WAIT = 5'd1;
  localparam [STATE_W-1:0] ST_REQ = 5'd2;
  localparam [STATE_W-1:0] ST_RX = 5'd3;
  localparam [STATE_W-1:0] ST_SETTLE = 5'd4;
  localparam [STATE_W-1:0] ST_SSS = 5'd5;
  localparam [STATE_W-1:0] ST_SSS_TEST = 5'd6;
  localparam [STATE_W-1:0] ST_PASS = 5'd7;
  localparam [STATE_W-1:0] ST_PASS_END = 5'd8;
  localparam [STATE_W-1:0] ST_DMRS = 5'd9;
  localparam [STATE_W-1:0] ST_RESULT = 5'd10;
  localparam [STATE_W-1:0] ST_FINISH = 5'd11;
  localparam [STATE_W-1:0] ST_SMOOTH = 5'd12;
  localparam [STATE_W-1:0] ST_PICK = 5'd13;
  localparam [STATE_W-1:0] ST_NEXT = 5'd14;
  localparam [STATE_W-1:0] ST_CELL_FIN = 5'd15;
  localparam [STATE_W-1:0] ST_CELL_POST = 5'd16;
  localparam [STATE_W-1:0] ST_OCC_END = 5'd17;
  localparam [STATE_W-1:0] ST_FILL = 5'd18;
  localparam [STATE_W-1:0] ST_FILL_TEST = 5'd19;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire ctl_ssb_mu;
  input wire [RFL_NID_W-1:0] ctl_serv_nid;
  input wire [RFL_NNBR*RFL_NID_W-1:0] ctl_nbr_nid;
  input wire [RFL_NNBR*RFL_NBR_OFF_W-1:0] ctl_nbr_offset;
  input wire pss_search_busy;
  input wire cand_start;
  input wire cand_abort;
  input wire [RFL_NID2_W-1:0] cand_nid2;
  input wire [RFL_SSB_ROT_W-1:0] cand_rot;
  input wire [RFL_TIME_W-1:0] cand_t_win;
  input wire occ_start;
  input wire [RFL_TIME_W-1:0] occ_t_pss;
  input wire [RFL_SSB_IDX_W-1:0] occ_ibar;
  input wire [RFL_NCELL-1:0] occ_cells;
  input wire [ORDER_W-1:0] occ_order;
  output reg occ_end;
  output reg occ_share_measured;
  output wire occ_lost;
  input wire [RFL_CAP_AW-1:0] cap_last_addr;
  input wire [RFL_TIME_W-1:0] cap_last_time;
  input wire main_busy;
  input wire main_window;
  input wire [LEFT_W-1:0] main_left;
  output reg ssb_fft_req_valid;
  input wire fft_ssb_req_ready;
  output reg [RFL_CAP_AW-1:0] ssb_fft_req_pos;
  output reg [RFL_SSB_ROT_W-1:0] ssb_fft_req_rot;
  output reg [RFL_SSB_ROT_W-1:0] ssb_fft_req_phase;
  input wire fft_ssb_skip;
  input wire fft_ssb_valid;
  input wire fft_ssb_last;
  output wire rx_take;
  input wire front_eref_take;
  input wire [RFL_EXP_W-1:0] front_eref;
  input wire front_busy;
  output reg job_conn;
  output reg [CELL_W-1:0] job_cell;
  output reg [1:0] job_sym;
  output reg [RFL_NID_W-1:0] job_nid;
  output wire [RFL_NID2_W-1:0] job_nid2;
  output wire [6:0] job_m0;
  output wire [6:0] job_m1;
  output wire job_eref_set;
  output wire [RFL_EXP_W-1:0] job_eref;
  output reg job_detected;
  output reg job_sym1_ok;
  output reg job_sym3_ok;
  output reg [RFL_TIME_W-1:0] job_t_win;
  output reg [RFL_SSB_ROT_W-1:0] job_rot;
  output reg [RAMP_W-1:0] job_ramp;
  output wire [RFL_TIME_W-1:0] job_pss_time;
  output reg sss_start;
  output wire sss_abort;
  input wire sss_done;
  input wire [1:0] sss_best_q;
  input wire [6:0] sss_best_m1;
  output reg sm_start;
  output reg smooth_b;
  input wire sm_busy;
  output wire pass_active;
  output reg [1:0] pass_kind;
  output reg pass_ram_b;
  output reg [7:0] pass_step;
  input wire pass_rd_busy;
  input wire stats_busy;
  output reg stats_clear;
  output reg stats_clear_slope;
  output reg stats_clear_nbr;
  output reg dm_search;
  output reg dm_load;
  output reg [RFL_SEQ_CINIT_W-1:0] dm_load_cinit;
  input wire dm_done;
  input wire dm_loaded;
  input wire dm_idle;
  output reg fin_sss;
  output reg fin_search;
  output reg fin_meas;
  output reg fin_coarse_take;
  input wire fin_done;
  input wire fin_detected;
  input wire [RFL_SSB_ROT_W-1:0] fin_rot_refined;
  input wire fin_rot_moved;
  output wire det_finish;
  output wire det_idle;
  output reg meas_post;
  output reg meas_skip;
  output reg trk_post;
  output reg pb_occ_start;
  output reg pb_skip;
  output reg pb_occ_end;
  output reg pb_release;
  input wire pb_store_busy;
  output wire [RFL_EXP_W-1:0] serv_eref;
  input wire meas_serv_eref_valid;
  input wire [RFL_EXP_W-1:0] meas_serv_eref;
  input wire pb_busy;

  reg [STATE_W-1:0] seq_state;
  reg job_pending;
  reg job_replace;
  reg job_lost;
  reg job_retake;
  reg [RFL_NID2_W-1:0] search_nid2;
  reg [RFL_TIME_W-1:0] occ_pss;
  reg [ORDER_W-1:0] order;
  reg [RFL_NCELL-1:0] cell_on;
  reg [RFL_NCELL-1:0] cell_skip;
  reg [RFL_NCELL-1:0] cell_eref_set;
  reg [RFL_EXP_W-1:0] cell_eref[0:RFL_NCELL-1];
  reg [1:0] pick_sym;
  reg [2:0] pick_slot;
  reg pick_tail;
  reg [2:0] fill_slot;
  reg job_fill;
  reg main_room;
  reg [RFL_NCELL-1:0] cell_pss;
  reg [RFL_NCELL-1:0] cell_fin;
  reg [1:0] serv_sym;
  reg [RFL_TIME_W-1:0] serv_since;
  reg serv_early;
  reg shared_first;
  reg occ_pend;
  integer c;

  // A job replaced in its result step finishes without a report, which
  // would otherwise go to the new candidate's entry and end its detection
  assign det_finish = (seq_state == ST_FINISH) && !job_replace;
  assign det_idle   = (seq_state == ST_IDLE) && !job_pending;

  // N_ID1 and N_ID2 of the job's cell: N_ID / 3 as (N_ID * 683) >> 11,
  // exact below 1008
  // The low bits of the product are the dropped fraction
  /* verilator lint_off UNUSEDSIGNAL */
  wire [20:0] nid_third = job_nid * 11'd683;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 8:0] job_nid1 = nid_third[19:11];
  wire [ 1:0] nid_rest = job_nid[1:0] - {job_nid1[0], 1'b0} - job_nid1[1:0];
  wire [ 1:0] nid_q = (job_nid1 >= 9'd224) ? 2'd2 : (job_nid1 >= 9'd112) ? 2'd1 : 2'd0;
  assign job_nid2 = job_conn ? nid_rest : search_nid2;
  wire [6:0] nid_q112 = 7'd0 - {1'b0, nid_q, 4'b0};
  assign job_m1 = job_nid1[6:0] - nid_q112;
  assign job_m0 = {1'b0, nid_q, 4'b0} - {5'b0, nid_q} + {3'b0, job_nid2, 2'b0} + {5'b0, job_nid2};
  assign job_eref_set = cell_eref_set[job_cell];
  assign serv_eref = cell_eref[0];
  assign job_eref = cell_eref[job_cell];

  // Order slot of the pick or of the fill scan, the cell it names and
  // whether the cell needs the symbol: all four for the serving cell, PSS
  // and SSS for a neighbour. The main line holds the share neighbour and the
  // serving cell, the tail the other neighbours.
  wire [2:0] sel_slot = (seq_state == ST_FILL) ? fill_slot : pick_slot;
  wire [CELL_W-1:0] pick_cell = order[sel_slot*CELL_W+:CELL_W];
  wire pick_valid = (pick_cell != CELL_NONE) && cell_on[pick_cell] && !cell_skip[pick_cell];
  wire pick_open = pick_valid && !cell_fin[pick_cell];
  wire [1:0] cell_last_sym = (job_cell == 3'd0) ? 2'd3 : 2'd2;
  wire [2:0] main_last = {2'b0, shared_first};

  // PSS time of a cell: the serving cell's plus the neighbour's offset
  wire [1:0] nbr_idx = pick_cell[1:0] - 2'd1;
  wire [RFL_NBR_OFF_W-1:0] nbr_off = ctl_nbr_offset[nbr_idx*RFL_NBR_OFF_W+:RFL_NBR_OFF_W];
  wire [RFL_NID_W-1:0] nbr_nid = ctl_nbr_nid[nbr_idx*RFL_NID_W+:RFL_NID_W];
  wire [RFL_TIME_W-1:0] pick_pss = (pick_cell == 3'd0) ? occ_pss :
      occ_pss + {{(RFL_TIME_W - RFL_NBR_OFF_W) {nbr_off[RFL_NBR_OFF_W-1]}}, nbr_off};

  // A neighbour given priority whose SSB comes before the serving cell's
  // takes its SSS in the round of symbol 1, ahead of the serving cell's PBCH
  // symbol. At 30 kHz with the FFT busy its SSS would otherwise be
  // overwritten while the serving cell's symbol 1 is taken. A later
  // neighbour keeps the plain order, so the serving cell does not wait for it.
  wire pick_shared = shared_first && (sel_slot == 3'd0) && nbr_off[RFL_NBR_OFF_W-1];
  wire [1:0] pick_job_sym = (pick_shared && (pick_sym == 2'd1)) ? 2'd2 : pick_sym;
  wire main_needs = (pick_cell == 3'd0) || (pick_shared ? !pick_sym[1] : !pick_sym[0]);
  wire tail_needs = pick_open && (pick_sym == 2'd0 ? !cell_pss[pick_cell] : (pick_sym == 2'd2));
  wire pick_needs = pick_tail ? tail_needs : main_needs;

  // Tail neighbours fill the FFT only while the serving cell's next symbol
  // is not yet captured, so a fill delays that symbol by one SSB job at
  // most. A loaded FFT gives a 30 kHz SSB exactly the jobs that the serving
  // cell needs, so there a fill also waits for room among the main symbols.
  // A share neighbour is finished before any fill.
  wire [CELL_W-1:0] share_cell = order[CELL_W-1:0];
  wire share_clear = !shared_first || cell_skip[share_cell] || cell_fin[share_cell];
  wire [RFL_NCELL-1:0] fill_cells = cell_on & ~cell_skip & ~cell_fin &
      {{(RFL_NCELL - 1) {1'b1}}, 1'b0};
  wire fill_open = (main_room || !ctl_ssb_mu) && share_clear && serv_early && (fill_cells != 0);

  // Stop fills one entry before serving symbol j is captured, 274 j + 255
  // entries after its PSS
  wire [13:0] serv_step = (serv_sym == 2'd0) ? 14'd0 : (serv_sym == 2'd1) ? 14'd1096 :
      (serv_sym == 2'd2) ? 14'd2192 : 14'd3288;
  wire [RFL_TIME_W-1:0] serv_ready = ctl_ssb_mu ? {18'd0, serv_step} + 32'd1013 :
      {17'd0, serv_step, 1'b0} + 32'd2025;

  // Samples a main window must still need for a fill to fit, with a 30 kHz
  // SSB. Before the serving PSS no window is long enough.
  wire [REACH_W-1:0] serv_reach = serv_step + 14'd1013 + MAIN_MARGIN - serv_since[REACH_W-1:0];
  wire serv_far = serv_since[RFL_TIME_W-1] || (serv_since[RFL_TIME_W-2:REACH_W-1] != 0);

  // A search window starts A samples into the CP; connected-mode windows
  // start at the useful part, as the SSB transform is defined
  wire [RFL_TIME_W-1:0] advance_back = job_conn ? 32'd0 : ctl_ssb_mu ? ADVANCE * 4 : ADVANCE * 8;
  assign job_pss_time = job_t_win + advance_back;

  // Window of the requested symbol in the capture buffer. Capture entries are
  // 8 samples apart at 15 kHz and 4 at 30 kHz. A search window starts at its
  // own entry. A connected-mode window starts at the entry at or before the
  // useful part, so it never takes samples of the next symbol, and the
  // derotator removes the ramp of the distance. A larger advance would keep
  // more of a neighbour's symbol edge in the window than the transform at
  // the useful part sees.
  wire [RFL_TIME_W-1:0] cap_round = job_conn ?
      (ctl_ssb_mu ? 32'd3 : 32'd7) : (ctl_ssb_mu ? 32'd2 : 32'd4);
  wire [RFL_TIME_W-1:0] cap_since = cap_last_time - job_t_win + cap_round;
  wire [RFL_TIME_W-1:0] cap_entries = ctl_ssb_mu ? {2'b0, cap_since[RFL_TIME_W-1:2]} :
      {3'b0, cap_since[RFL_TIME_W-1:3]};
  wire cap_behind = cap_since[RFL_TIME_W-1];
  wire [CNT_W-1:0] sym_first = (job_sym == 2'd0) ? 12'd0 : (job_sym == 2'd1) ? SYM_STEP :
      (job_sym == 2'd2) ? 12'd548 : 12'd822;
  wire [RFL_TIME_W-1:0] sym_ahead = cap_entries - {20'd0, sym_first};
  wire sym_ready = !cap_behind && !sym_ahead[RFL_TIME_W-1] && (sym_ahead >= {20'd0, SYM_TAIL});
  wire sym_gone = sym_ready && (sym_ahead >= {20'd0, CAP_DEPTH});
  wire [RFL_CAP_AW:0] pos_diff = {1'b0, cap_last_addr} - {1'b0, sym_ahead[RFL_CAP_AW-1:0]};
  wire [RFL_CAP_AW-1:0] sym_pos = pos_diff[RFL_CAP_AW] ?
      pos_diff[RFL_CAP_AW-1:0] + CAP_DEPTH[RFL_CAP_AW-1:0] : pos_diff[RFL_CAP_AW-1:0];
  // Ramp per subcarrier in 2^-16 turns, 256 r / R for a window r samples
  // ahead of the useful part
  wire [2:0] win_rest = ctl_ssb_mu ? {1'b0, ~cap_since[1:0]} : ~cap_since[2:0];
  wire [RAMP_W-1:0] win_ramp = ctl_ssb_mu ? {7'd0, win_rest, 6'd0} : {8'd0, win_rest, 5'd0};

  wire [RFL_SSB_ROT_W-1:0] rot_step = {job_rot[7:0], 8'b0} + {job_rot[11:0], 4'b0} +
      {job_rot[14:0], 1'b0};

  // Start phase 274 j rot of symbol j, from the symbol and not from the
  // request count, because a 15 kHz SSB requests symbol 2 before symbol 1
  wire [RFL_SSB_ROT_W-1:0] sym_phase = (job_sym[1] ? {rot_step[14:0], 1'b0} : 16'd0) +
      (job_sym[0] ? rot_step : 16'd0);

  // c_init of the serving cell's PBCH DMRS with i_SSB-bar of the occasion
  wire [3:0] ibar_one = {1'b0, occ_ibar} + 4'd1;
  wire [8:0] nid_quarter = {1'b0, ctl_serv_nid[9:2]} + 9'd1;
  wire [12:0] cinit_prod = ibar_one * nid_quarter;
  wire [RFL_SEQ_CINIT_W-1:0] serv_cinit = {7'd0, cinit_prod, 11'd0} + {21'd0, ibar_one, 6'd0} +
      {29'd0, ctl_serv_nid[1:0]};

  // Words of a dropped or replaced request are not for the current job
  assign rx_take = fft_ssb_valid && (seq_state == ST_RX) && !job_replace;

  // A replaced search or a paused occasion stops at a safe point
  wire pause = job_conn && pss_search_busy;
  wire stop = job_replace || pause;
  wire drain_safe = (seq_state != ST_RX) && !((seq_state == ST_SETTLE) && front_busy) &&
      !((seq_state == ST_REQ) && fft_ssb_req_ready) && (seq_state != ST_DMRS) &&
      (seq_state != ST_SSS_TEST) && (seq_state != ST_RESULT) && (seq_state != ST_CELL_FIN) &&
      !stats_busy && !pb_busy && dm_idle && !dm_search && !dm_load;
  assign sss_abort = stop && drain_safe && !cand_start && (seq_state == ST_SSS);
  assign pass_active = (seq_state == ST_PASS);
  assign occ_lost = occ_start && occ_pend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state <= ST_IDLE;
      job_conn <= 1'b0;
      job_cell <= 3'd0;
      job_sym <= 2'd0;
      job_nid <= {RFL_NID_W{1'b0}};
      job_pending <= 1'b0;
      job_replace <= 1'b0;
      job_lost <= 1'b0;
      job_retake <= 1'b0;
      job_detected <= 1'b0;
      job_sym1_ok <= 1'b0;
      job_sym3_ok <= 1'b0;
      job_t_win <= {RFL_TIME_W{1'b0}};
      job_rot <= {RFL_SSB_ROT_W{1'b0}};
      job_ramp <= {RAMP_W{1'b0}};
      search_nid2 <= {RFL_NID2_W{1'b0}};
      occ_pss <= {RFL_TIME_W{1'b0}};
      order <= {ORDER_W{1'b1}};
      cell_on <= {RFL_NCELL{1'b0}};
      cell_skip <= {RFL_NCELL{1'b0}};
      cell_eref_set <= {RFL_NCELL{1'b0}};
      for (c = 0; c < RFL_NCELL; c = c + 1) begin
        cell_eref[c] <= {RFL_EXP_W{1'b0}};
      end
      pick_sym <= 2'd0;
      pick_slot <= 3'd0;
      pick_tail <= 1'b0;
      fill_slot <= 3'd0;
      job_fill <= 1'b0;
      main_room <= 1'b0;
      cell_pss <= {RFL_NCELL{1'b0}};
      cell_fin <= {RFL_NCELL{1'b0}};
      serv_sym <= 2'd0;
      serv_since <= {RFL_TIME_W{1'b0}};
      serv_early <= 1'b0;
      shared_first <= 1'b0;
      pass_kind <= PASS_POWER;
      pass_ram_b <= 1'b0;
      pass_step <= 8'd0;
      smooth_b <= 1'b0;
      ssb_fft_req_valid <= 1'b0;
      ssb_fft_req_pos <= {RFL_CAP_AW{1'b0}};
      ssb_fft_req_rot <= {RFL_SSB_ROT_W{1'b0}};
      ssb_fft_req_phase <= {RFL_SSB_ROT_W{1'b0}};
      sss_start <= 1'b0;
      sm_start <= 1'b0;
      stats_clear <= 1'b0;
      stats_clear_slope <= 1'b0;
      stats_clear_nbr <= 1'b0;
      dm_search <= 1'b0;
      dm_load <= 1'b0;
      dm_load_cinit <= {RFL_SEQ_CINIT_W{1'b0}};
      fin_sss <= 1'b0;
      fin_search <= 1'b0;
      fin_meas <= 1'b0;
      fin_coarse_take <= 1'b0;
      meas_post <= 1'b0;
      meas_skip <= 1'b0;
      trk_post <= 1'b0;
      pb_occ_start <= 1'b0;
      pb_skip <= 1'b0;
      pb_occ_end <= 1'b0;
      occ_end <= 1'b0;
      occ_share_measured <= 1'b0;
      occ_pend <= 1'b0;
      pb_release <= 1'b0;
    end else if (srst) begin
      seq_state <= ST_IDLE;
      job_conn <= 1'b0;
      job_cell <= 3'd0;
      job_sym <= 2'd0;
      job_nid <= {RFL_NID_W{1'b0}};
      job_pending <= 1'b0;
      job_replace <= 1'b0;
      job_lost <= 1'b0;
      job_retake <= 1'b0;
      job_detected <= 1'b0;
      job_sym1_ok <= 1'b0;
      job_sym3_ok <= 1'b0;
      job_t_win <= {RFL_TIME_W{1'b0}};
      job_rot <= {RFL_SSB_ROT_W{1'b0}};
      job_ramp <= {RAMP_W{1'b0}};
      search_nid2 <= {RFL_NID2_W{1'b0}};
      occ_pss <= {RFL_TIME_W{1'b0}};
      order <= {ORDER_W{1'b1}};
      cell_on <= {RFL_NCELL{1'b0}};
      cell_skip <= {RFL_NCELL{1'b0}};
      cell_eref_set <= {RFL_NCELL{1'b0}};
      for (c = 0; c < RFL_NCELL; c = c + 1) begin
        cell_eref[c] <= {RFL_EXP_W{1'b0}};
      end
      pick_sym <= 2'd0;
      pick_slot <= 3'd0;
      pick_tail <= 1'b0;
      fill_slot <= 3'd0;
      job_fill <= 1'b0;
      main_room <= 1'b0;
      cell_pss <= {RFL_NCELL{1'b0}};
      cell_fin <= {RFL_NCELL{1'b0}};
      serv_sym <= 2'd0;
      serv_since <= {RFL_TIME_W{1'b0}};
      serv_early <= 1'b0;
      shared_first <= 1'b0;
      pass_kind <= PASS_POWER;
      pass_ram_b <= 1'b0;
      pass_step <= 8'd0;
      smooth_b <= 1'b0;
      ssb_fft_req_valid <= 1'b0;
      ssb_fft_req_pos <= {RFL_CAP_AW{1'b0}};
      ssb_fft_req_rot <= {RFL_SSB_ROT_W{1'b0}};
      ssb_fft_req_phase <= {RFL_SSB_ROT_W{1'b0}};
      sss_start <= 1'b0;
      sm_start <= 1'b0;
      stats_clear <= 1'b0;
      stats_clear_slope <= 1'b0;
      stats_clear_nbr <= 1'b0;
      dm_search <= 1'b0;
      dm_load <= 1'b0;
      dm_load_cinit <= {RFL_SEQ_CINIT_W{1'b0}};
      fin_sss <= 1'b0;
      fin_search <= 1'b0;
      fin_meas <= 1'b0;
      fin_coarse_take <= 1'b0;
      meas_post <= 1'b0;
      meas_skip <= 1'b0;
      trk_post <= 1'b0;
      pb_occ_start <= 1'b0;
      pb_skip <= 1'b0;
      pb_occ_end <= 1'b0;
      occ_end <= 1'b0;
      occ_share_measured <= 1'b0;
      occ_pend <= 1'b0;
      pb_release <= 1'b0;
    end else begin
      sss_start <= 1'b0;
      sm_start <= 1'b0;
      stats_clear <= 1'b0;
      stats_clear_slope <= 1'b0;
      stats_clear_nbr <= 1'b0;
      dm_search <= 1'b0;
      dm_load <= 1'b0;
      fin_sss <= 1'b0;
      fin_search <= 1'b0;
      fin_meas <= 1'b0;
      fin_coarse_take <= 1'b0;
      meas_post <= 1'b0;
      trk_post <= 1'b0;
      pb_occ_start <= 1'b0;
      pb_skip <= 1'b0;
      pb_occ_end <= 1'b0;
      occ_end <= 1'b0;
      pb_release <= 1'b0;

      // Compare the time since the serving PSS with its next capture
      serv_since <= cap_last_time - occ_pss;
      serv_early <= $signed(serv_since) < $signed(serv_ready);

      // Find room for a fill, with no main transform in flight and the main
      // window in collection ending well after the serving symbol's capture
      main_room <= !main_busy && (!main_window ||
          (!serv_far && ({{(REACH_W - LEFT_W) {1'b0}}, main_left} >= serv_reach)));

      // An occasion waits for the end of the previous one; a search pauses
      // occasions before they start
      if (occ_start) begin
        occ_pend <= 1'b1;
      end

      if (front_eref_take) begin
        cell_eref_set[job_cell] <= 1'b1;
        cell_eref[job_cell] <= front_eref;
      end

      // A new or replacing candidate waits for a safe point
      if (cand_start) begin
        job_pending <= 1'b1;
        job_replace <= (seq_state != ST_IDLE);
      end else if (cand_abort) begin
        job_pending <= 1'b0;
        job_replace <= (seq_state != ST_IDLE) && !job_conn;
      end

      if (stop && drain_safe && !cand_start && (seq_state != ST_IDLE)) begin
        seq_state <= ST_IDLE;
        job_replace <= 1'b0;
        ssb_fft_req_valid <= 1'b0;
        if (job_conn) begin
          pb_skip <= 1'b1;
          pb_occ_end <= 1'b1;
          occ_end <= 1'b1;
          occ_share_measured <= 1'b0;
        end
      end else begin
        case (seq_state)
          ST_IDLE: begin
            // A PBCH packet still being read from the store is dropped when
            // another job needs the store
            if ((job_pending || occ_pend) && pb_store_busy) begin
              pb_release <= 1'b1;
            end else if (job_pending && !cand_start) begin
              job_pending <= 1'b0;
              occ_pend <= 1'b0;
              job_conn <= 1'b0;
              job_cell <= 3'd0;
              seq_state <= ST_WAIT;
              job_sym <= 2'd0;
              job_t_win <= cand_t_win;
              job_rot <= cand_rot;
              search_nid2 <= cand_nid2;
              job_nid <= {RFL_NID_W{1'b0}};
              cell_eref_set <= {RFL_NCELL{1'b0}};
              job_replace <= 1'b0;
              job_lost <= 1'b0;
              job_retake <= 1'b0;
              job_sym1_ok <= 1'b1;
              job_sym3_ok <= 1'b0;
              job_detected <= 1'b0;
            end else if (occ_pend && !cand_start && !pss_search_busy && !occ_start) begin
              occ_pend <= 1'b0;
              job_conn <= 1'b1;
              job_rot <= {RFL_SSB_ROT_W{1'b0}};
              occ_pss <= occ_t_pss;
              order <= occ_order;
              cell_on <= occ_cells;
              cell_skip <= {RFL_NCELL{1'b0}};
              // The serving cell's scale comes from its last RSRP when it has
              // one, so that a stronger cell does not coarsen its PBCH
              cell_eref_set <= {{(RFL_NCELL - 1) {1'b0}}, meas_serv_eref_valid};
              cell_eref[0] <= meas_serv_eref;
              shared_first <= (occ_order[CELL_W-1:0] != 3'd0);
              pick_sym <= 2'd0;
              pick_slot <= 3'd0;
              pick_tail <= 1'b0;
              job_fill <= 1'b0;
              cell_pss <= {RFL_NCELL{1'b0}};
              cell_fin <= {RFL_NCELL{1'b0}};
              serv_sym <= 2'd0;
              stats_clear <= 1'b1;
              stats_clear_slope <= 1'b1;
              dm_load <= 1'b1;
              dm_load_cinit <= serv_cinit;
              pb_occ_start <= 1'b1;
              seq_state <= ST_PICK;
            end else if (occ_pend && pss_search_busy) begin
              occ_pend <= 1'b0;
            end
          end

          // Connected mode: the next (symbol, cell) in round order, first
          // on the main line, then on the tail
          ST_PICK: begin
            if (pick_valid && pick_needs) begin
              stats_clear_nbr <= (pick_cell != 3'd0) && (pick_job_sym == 2'd2);
              job_cell <= pick_cell;
              job_sym <= pick_job_sym;
              job_nid <= (pick_cell == 3'd0) ? ctl_serv_nid : nbr_nid;
              job_t_win <= pick_pss - advance_back;
              job_fill <= 1'b0;
              if (pick_cell == 3'd0) begin
                serv_sym <= pick_job_sym;
              end
              seq_state <= ST_WAIT;
            end else begin
              seq_state <= ST_NEXT;
            end
          end
          ST_NEXT: begin
            if (pick_slot == (pick_tail ? LAST_SLOT : main_last)) begin
              pick_slot <= pick_tail ? main_last + 3'd1 : 3'd0;
              pick_sym  <= pick_sym + 1'b1;
              if (pick_sym == 2'd3) begin
                pick_tail <= 1'b1;
                pick_slot <= main_last + 3'd1;
              end
              seq_state <= ((pick_sym == 2'd3) && pick_tail) ? ST_OCC_END : ST_PICK;
            end else begin
              pick_slot <= pick_slot + 1'b1;
              seq_state <= ST_PICK;
            end
          end

          // Connected mode: a tail neighbour's next symbol, taken if it is
          // captured while the fill is still open
          ST_FILL: begin
            if (pick_open) begin
              job_cell  <= pick_cell;
              job_sym   <= cell_pss[pick_cell] ? 2'd2 : 2'd0;
              job_nid   <= nbr_nid;
              job_t_win <= pick_pss - advance_back;
              job_fill  <= 1'b1;
              seq_state <= ST_FILL_TEST;
            end else if (fill_slot == LAST_SLOT) begin
              seq_state <= ST_PICK;
            end else begin
              fill_slot <= fill_slot + 1'b1;
            end
          end
          ST_FILL_TEST: begin
            if (sym_gone) begin
              cell_skip[job_cell] <= 1'b1;
              seq_state <= ST_CELL_POST;
            end else if (sym_ready && fill_open) begin
              stats_clear_nbr <= (job_sym == 2'd2);
              seq_state <= ST_WAIT;
            end else if (fill_slot == LAST_SLOT) begin
              seq_state <= ST_PICK;
            end else begin
              fill_slot <= fill_slot + 1'b1;
              seq_state <= ST_FILL;
            end
          end
          ST_OCC_END: begin
            if (!pb_busy) begin
              pb_occ_end <= 1'b1;
              occ_end <= 1'b1;
              occ_share_measured <= shared_first && !cell_skip[order[CELL_W-1:0]];
              job_conn <= 1'b0;
              seq_state <= ST_IDLE;
            end
          end

          // Both modes: wait for the symbol, request it, receive it
          ST_WAIT: begin
            if (sym_gone) begin
              if (job_conn) begin
                seq_state <= ST_CELL_POST;
                cell_skip[job_cell] <= 1'b1;
                pb_skip <= (job_cell == 3'd0);
              end else if (job_retake) begin
                // Keep the result of the first take
                seq_state <= ST_FINISH;
              end else if ((job_sym == 2'd3) && job_sym1_ok) begin
                seq_state <= ST_DMRS;
                dm_search <= 1'b1;
              end else if ((job_sym == 2'd1) && ctl_ssb_mu) begin
                // A lost symbol 1 leaves the index and the slope to symbol 3
                job_sym1_ok <= 1'b0;
                job_sym <= 2'd2;
              end else if (job_sym == 2'd1) begin
                job_sym1_ok <= 1'b0;
                seq_state <= ST_PASS;
                pass_kind <= PASS_POWER;
                pass_ram_b <= 1'b1;
                pass_step <= 8'd0;
                stats_clear <= 1'b1;
                stats_clear_slope <= 1'b1;
              end else begin
                seq_state <= ST_RESULT;
                job_detected <= 1'b0;
              end
            end else if (sym_ready && (!job_conn || (job_sym != 2'd1) || dm_loaded)) begin
              seq_state <= ST_REQ;
              ssb_fft_req_valid <= 1'b1;
              ssb_fft_req_pos <= sym_pos;
              ssb_fft_req_rot <= job_rot;
              ssb_fft_req_phase <= sym_phase;
              job_ramp <= job_conn ? win_ramp : SEARCH_RAMP;
            end else if (job_conn && !sym_ready && (job_cell == 3'd0) && fill_open) begin
              fill_slot <= main_last + 3'd1;
              seq_state <= ST_FILL;
            end
          end
          ST_REQ: begin
            if (fft_ssb_req_ready) begin
              ssb_fft_req_valid <= 1'b0;
              seq_state <= ST_RX;
              job_lost <= 1'b0;
            end
          end
          ST_RX: begin
            if (fft_ssb_skip) begin
              job_lost  <= 1'b1;
              seq_state <= ST_SETTLE;
            end else if (fft_ssb_valid && fft_ssb_last) begin
              seq_state <= ST_SETTLE;
            end
          end
          ST_SETTLE: begin
            if (!front_busy && !stats_busy) begin
              if (job_conn) begin
                if (job_lost) begin
                  cell_skip[job_cell] <= 1'b1;
                  pb_skip <= (job_cell == 3'd0);
                  seq_state <= ST_CELL_POST;
                end else if (job_sym == cell_last_sym) begin
                  cell_fin[job_cell] <= 1'b1;
                  seq_state <= ST_CELL_FIN;
                  fin_meas <= 1'b1;
                end else begin
                  if (job_sym == 2'd0) begin
                    cell_pss[job_cell] <= 1'b1;
                  end
                  seq_state <= job_fill ? ST_PICK : ST_NEXT;
                end
              end else if (job_retake) begin
                seq_state   <= job_lost ? ST_FINISH : ST_PASS;
                pass_kind   <= PASS_POWER;
                pass_ram_b  <= 1'b1;
                pass_step   <= 8'd0;
                stats_clear <= 1'b1;
              end else if (job_lost && (!job_sym[0] || ((job_sym == 2'd3) && !job_sym1_ok))) begin
                // Without the PSS, the SSS or both DMRS symbols there is no result
                seq_state <= ST_RESULT;
                job_detected <= 1'b0;
              end else if (job_sym == 2'd0) begin
                seq_state <= ST_SMOOTH;
                smooth_b  <= 1'b0;
                sm_start  <= 1'b1;
              end else if (job_sym == 2'd2) begin
                seq_state <= ST_SSS;
                sss_start <= 1'b1;
              end else if (job_sym == 2'd3) begin
                job_sym3_ok <= !job_lost;
                seq_state   <= ST_DMRS;
                dm_search   <= 1'b1;
              end else if (ctl_ssb_mu) begin
                job_sym1_ok <= !job_lost;
                job_sym <= 2'd2;
                seq_state <= ST_WAIT;
              end else begin
                job_sym1_ok <= !job_lost;
                seq_state <= ST_PASS;
                pass_kind <= PASS_POWER;
                pass_ram_b <= 1'b1;
                pass_step <= 8'd0;
                stats_clear <= 1'b1;
                stats_clear_slope <= 1'b1;
              end
            end
          end

          // Connected mode: results of a finished or skipped cell
          ST_CELL_FIN: begin
            if (fin_done) begin
              seq_state <= ST_CELL_POST;
            end
          end
          ST_CELL_POST: begin
            meas_post <= 1'b1;
            meas_skip <= cell_skip[job_cell];
            trk_post  <= (job_cell == 3'd0) && !cell_skip[0];
            seq_state <= job_fill ? ST_PICK : ST_NEXT;
          end

          // Search: SSS test, passes, smoothing, DMRS hypotheses, result
          ST_SSS: begin
            if (sss_done) begin
              job_nid <= {sss_best_q, 8'b0} + {2'b0, sss_best_q, 6'b0} + {4'b0, sss_best_q, 4'b0} +
                  {2'b0, sss_best_m1, 1'b0} + {3'b0, sss_best_m1} + {8'b0, search_nid2};
              fin_sss <= 1'b1;
              seq_state <= ST_SSS_TEST;
            end
          end
          ST_SSS_TEST: begin
            if (fin_done) begin
              job_detected <= fin_detected;
              // A 15 kHz SSB takes symbol 1 after the SSS, when N_ID mod 4 is
              // known, so that RAM C holds its DMRS REs over the whole band for
              // the timing slope. At 30 kHz symbol 1 would be overwritten by then.
              if (fin_detected && !ctl_ssb_mu) begin
                job_sym   <= 2'd1;
                seq_state <= ST_WAIT;
              end else if (fin_detected) begin
                seq_state <= ST_PASS;
                pass_kind <= PASS_POWER;
                pass_ram_b <= 1'b1;
                pass_step <= 8'd0;
                stats_clear <= 1'b1;
                stats_clear_slope <= 1'b1;
              end else begin
                seq_state <= ST_FINISH;
              end
            end
          end
          ST_PASS: begin
            pass_step <= pass_step + 1'b1;
            if (pass_step == 8'hFF) begin
              if (pass_ram_b) begin
                seq_state <= ST_PASS_END;
              end else begin
                pass_ram_b <= 1'b1;
              end
            end
          end
          ST_PASS_END: begin
            if (!pass_rd_busy && !stats_busy) begin
              case (pass_kind)
                PASS_POWER: begin
                  if (job_retake) begin
                    seq_state <= ST_RESULT;
                    fin_meas  <= 1'b1;
                  end else begin
                    seq_state <= ST_SMOOTH;
                    smooth_b  <= 1'b1;
                    sm_start  <= 1'b1;
                  end
                end
                PASS_COARSE: begin
                  fin_coarse_take <= 1'b1;
                  stats_clear_slope <= 1'b1;
                  pass_kind <= PASS_FINE;
                  pass_ram_b <= 1'b0;
                  pass_step <= 8'd0;
                  seq_state <= ST_PASS;
                end
                default: begin
                  job_sym   <= 2'd3;
                  seq_state <= ST_WAIT;
                end
              endcase
            end
          end
          ST_SMOOTH: begin
            if (!sm_start && !sm_busy) begin
              if (smooth_b) begin
                pass_kind  <= PASS_COARSE;
                pass_ram_b <= 1'b0;
                pass_step  <= 8'd0;
                seq_state  <= ST_PASS;
              end else begin
                job_sym   <= ctl_ssb_mu ? 2'd1 : 2'd2;
                seq_state <= ST_WAIT;
              end
            end
          end
          ST_DMRS: begin
            if (dm_done) begin
              fin_search <= 1'b1;
              seq_state  <= ST_RESULT;
            end
          end
          // Take the SSS again with the refined offset when the PSS
          // estimate was far off, because the leakage between subcarriers
          // of a symbol transformed off its offset counts as noise
          ST_RESULT: begin
            if (job_detected && fin_done && fin_rot_moved && !job_retake) begin
              job_retake <= 1'b1;
              job_rot <= fin_rot_refined;
              job_sym <= 2'd2;
              seq_state <= ST_WAIT;
            end else if (!job_detected || fin_done) begin
              seq_state <= ST_FINISH;
            end
          end
          ST_FINISH: begin
            seq_state <= ST_IDLE;
          end
          default: seq_state <= ST_IDLE;
        endcase
      end
    end
  end

endmodule
