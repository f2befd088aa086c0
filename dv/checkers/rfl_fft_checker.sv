// FFT assertions

module rfl_fft_checker #(
    parameter int DESC_BITS = 722
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 srst,
    // Window input
    input logic                 sym_win_valid,
    input logic [         10:0] sym_win_idx,
    input logic                 sym_win_first,
    input logic                 sym_win_last,
    input logic                 sym_win_mu,
    // Contexts
    input logic [DESC_BITS-1:0] ctl_ctx_desc,
    // Slot handshake and writes
    input logic                 fft_slot_req,
    input logic [          0:0] fft_slot_ctx,
    input logic [          3:0] fft_slot_sym,
    input logic                 buf_slot_ready,
    input logic [          1:0] buf_slot_id,
    input logic                 fft_wr_valid,
    input logic [          1:0] fft_wr_slot,
    input logic                 fft_wr_ant,
    input logic [         10:0] fft_wr_sc,
    input logic                 fft_sym_done,
    input logic [          1:0] fft_done_slot,
    input logic [          3:0] fft_done_exp0,
    input logic [          3:0] fft_done_exp1,
    input logic                 fft_drop,
    // Internal: request cancel
    input logic [          3:0] rec_kill,
    input logic [          3:0] rec_replace,
    input logic [          1:0] slot_req_rec,
    // Internal: memory lanes and owners
    input logic [          3:0] mem_l0_en,
    input logic [         43:0] mem_l0_addr,
    input logic [          3:0] mem_l1_en,
    input logic [         43:0] mem_l1_addr,
    input logic [          3:0] mem_l2_en,
    input logic [         43:0] mem_l2_addr,
    input logic [          3:0] mem_l3_en,
    input logic [         43:0] mem_l3_addr,
    input logic [          3:0] mem_coll_on,
    input logic [          3:0] mem_ro_on,
    input logic [          1:0] seq_mem,
    input logic                 seq_rd_en,
    input logic                 seq_wr_en,
    input logic                 seq_abort,
    // Internal: SSB jobs against the main schedule
    input logic                 ssb_seq_run,
    input logic [          3:0] ssb_mem_busy,
    input logic                 main_xf_req,
    input logic                 win_start,
    input logic [          3:0] win_avail,
    // SSB requests and results
    input logic                 ssb_req_valid,
    input logic                 ssb_req_ready,
    input logic [          9:0] ssb_req_pos,
    input logic [         15:0] ssb_req_rot,
    input logic [         15:0] ssb_req_phase,
    input logic                 ssb_valid,
    input logic                 ssb_ant,
    input logic [          7:0] ssb_sc,
    input logic                 ssb_last,
    // Internal: capture buffer writes and copy reads
    input logic                 cap_wr,
    input logic [          9:0] cap_wr_addr,
    input logic                 cap_rd_en,
    input logic [          9:0] cap_rd_addr
);

  `include "rfl_defs.vh"

  localparam int MEMS = 4;
  localparam int LANES = 4;
  localparam int AW = RFL_FFT_AW;
  localparam int SLOTS = RFL_NBSLOT;
  localparam int MAX_EXP = 13;
  // Sequencer writeback latency plus the cycle of the abort
  localparam int ABORT_QUIET = 8;

  // Bank of an address: {parity of all bits, parity of even bits}
  function automatic logic [1:0] bank_of(input logic [AW-1:0] addr);
    return {^addr, ^(addr & 11'b101_0101_0101)};
  endfunction

  function automatic logic [AW-1:0] lane_addr(input int lane, input int mem);
    case (lane)
      0: return mem_l0_addr[mem*AW+:AW];
      1: return mem_l1_addr[mem*AW+:AW];
      2: return mem_l2_addr[mem*AW+:AW];
      default: return mem_l3_addr[mem*AW+:AW];
    endcase
  endfunction

  function automatic logic lane_en(input int lane, input int mem);
    case (lane)
      0: return mem_l0_en[mem];
      1: return mem_l1_en[mem];
      2: return mem_l2_en[mem];
      default: return mem_l3_en[mem];
    endcase
  endfunction

  // No bank sees two accesses in one cycle
  logic [MEMS-1:0] chk_bank_clash;

  always_comb begin
    chk_bank_clash = '0;
    for (int m = 0; m < MEMS; m++) begin
      for (int i = 0; i < LANES; i++) begin
        for (int j = i + 1; j < LANES; j++) begin
          if (lane_en(
                  i, m
              ) && lane_en(
                  j, m
              ) && (bank_of(
                  lane_addr(i, m)
              ) == bank_of(
                  lane_addr(j, m)
              )))
            chk_bank_clash[m] = 1'b1;
        end
      end
    end
  end

  a_bank_conflict_free :
  assert property (@(posedge clk) disable iff (!rst_n) chk_bank_clash == '0);

  // An aborted transform reads and writes nothing more. Its last butterflies
  // would otherwise be written back into a memory that may already collect.
  int unsigned chk_abort_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_abort_age <= ABORT_QUIET;
    else if (seq_abort) chk_abort_age <= 0;
    else if (chk_abort_age < ABORT_QUIET) chk_abort_age <= chk_abort_age + 1;
  end

  a_abort_no_read :
  assert property (@(posedge clk) disable iff (!rst_n || srst) chk_abort_age == 0 |-> !seq_rd_en)
  else $error("butterfly read in the cycle after an abort");

  a_abort_no_write :
  assert property (@(posedge clk) disable iff (!rst_n || srst) chk_abort_age < ABORT_QUIET |-> !seq_wr_en)
  else $error("writeback %0d cycles after an abort", chk_abort_age + 1);

  // Collection, engine and readout own disjoint memories
  logic [MEMS-1:0] chk_seq_on;

  always_comb begin
    for (int m = 0; m < MEMS; m++) begin
      chk_seq_on[m] = (seq_rd_en || seq_wr_en) && (seq_mem == m[1:0]);
    end
  end

  generate
    for (genvar gm = 0; gm < MEMS; gm++) begin : g_owner
      a_one_owner :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {mem_coll_on[gm], chk_seq_on[gm], mem_ro_on[gm]}
      ));
    end
  endgenerate

  // Slot request is held until taken, dropped or discarded
  wire chk_req_cancel = rec_kill[slot_req_rec] || rec_replace[slot_req_rec];

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      fft_slot_req && !buf_slot_ready && !chk_req_cancel |=>
      fft_slot_req && $stable(
      fft_slot_ctx
  ) && $stable(
      fft_slot_sym
  ));

  // Slots taken, words written per antenna, and each subcarrier once
  logic [SLOTS-1:0] chk_taken;
  int               chk_words [SLOTS] [2];
  int               chk_expect[SLOTS];
  logic [   2047:0] chk_seen  [SLOTS] [2];

  function automatic int desc_sc(input logic [0:0] ctx);
    logic [RFL_RB_W-1:0] nrb;
    nrb = ctl_ctx_desc[ctx*RFL_D_W+RFL_D_NRB_LSB+:RFL_RB_W];
    return 12 * int'(nrb);
  endfunction

  wire chk_grant = fft_slot_req && buf_slot_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_taken <= '0;
    end else if (srst) begin
      chk_taken <= '0;
    end else begin
      if (fft_sym_done) begin
        chk_taken[fft_done_slot] <= 1'b0;
      end
      if (chk_grant) begin
        chk_taken[buf_slot_id] <= 1'b1;
        chk_expect[buf_slot_id] <= desc_sc(fft_slot_ctx);
        chk_words[buf_slot_id][0] <= 0;
        chk_words[buf_slot_id][1] <= 0;
        chk_seen[buf_slot_id][0] <= '0;
        chk_seen[buf_slot_id][1] <= '0;
      end
      if (fft_wr_valid) begin
        chk_words[fft_wr_slot][fft_wr_ant] <= chk_words[fft_wr_slot][fft_wr_ant] + 1;
        chk_seen[fft_wr_slot][fft_wr_ant][fft_wr_sc] <= 1'b1;
      end
    end
  end

  // Assert on the entries that the writes address rather than on the whole
  // arrays, because every array that an assertion reads is copied in every
  // time step of the simulation. The lookups are public so that Verilator
  // does not fold them back into the assertions.
  logic chk_seen_wr  /* verilator public_flat_rd */;

  assign chk_seen_wr = chk_seen[fft_wr_slot][fft_wr_ant][fft_wr_sc];

  a_grant_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      chk_grant |-> !chk_taken[buf_slot_id] || (fft_sym_done && fft_done_slot == buf_slot_id));
  a_write_taken_slot :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      fft_wr_valid |-> chk_taken[fft_wr_slot]);
  a_write_in_carrier :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      fft_wr_valid |-> int'(fft_wr_sc) < chk_expect[fft_wr_slot]);
  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      fft_wr_valid |-> !chk_seen_wr);
  a_done_taken_slot :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      fft_sym_done |-> chk_taken[fft_done_slot]);
  a_done_all_words :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      fft_sym_done |-> (chk_words[fft_done_slot][0] == chk_expect[fft_done_slot]) &&
                       (chk_words[fft_done_slot][1] == chk_expect[fft_done_slot]));
  a_done_exp_range :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      fft_sym_done |-> (fft_done_exp0 <= MAX_EXP) && (fft_done_exp1 <= MAX_EXP));

  // Drops happen only at the start of a window
  a_drop_at_window :
  assert property (@(posedge clk) disable iff (!rst_n || srst) fft_drop |-> $past(
      sym_win_valid && sym_win_first, 2
  ));

  // SSB jobs never hold the engine while a main transform waits, never share
  // a memory with collection, and leave room for any window that starts
  a_ssb_main_first :
  assert property (@(posedge clk) disable iff (!rst_n || srst) !(ssb_seq_run && main_xf_req));
  a_ssb_not_collected :
  assert property (@(posedge clk) disable iff (!rst_n || srst) (mem_coll_on & ssb_mem_busy) == '0);
  a_ssb_window_room :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      win_start && (ssb_mem_busy != '0) |-> $countones(win_avail) >= 2);

  // SSB request held until taken, results in order with last on the final word
  a_ssb_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      ssb_req_valid && !ssb_req_ready |=> ssb_req_valid && $stable(ssb_req_pos) &&
      $stable(ssb_req_rot) && $stable(ssb_req_phase));
  a_ssb_sc_range :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      ssb_valid |-> ssb_sc < 8'(RFL_SSB_NSC));
  a_ssb_last_word :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      ssb_valid |-> ssb_last == (ssb_ant && ssb_sc == 8'(RFL_SSB_NSC - 1)));

  // Capture reads of one copy come from one run of consecutive writes
  //
  // Every entry keeps the number of the write that filled it. Each antenna
  // reads an entry once, so a read of the next entry must find the next write
  // number, and an entry overwritten before its read or read before its write
  // breaks the run.
  int unsigned cap_number     [0:RFL_CAP_DEPTH-1];
  logic        cap_filled     [0:RFL_CAP_DEPTH-1];
  int unsigned cap_writes;
  logic        cap_run;
  logic [ 9:0] cap_run_addr;
  int unsigned cap_run_number;

  function automatic logic [9:0] cap_next(input logic [9:0] addr);
    return (int'(addr) == RFL_CAP_DEPTH - 1) ? 10'd0 : addr + 10'd1;
  endfunction

  // Keep the write numbers through resets, as the RAM keeps its words
  initial begin
    cap_writes = 0;
    for (int entry = 0; entry < RFL_CAP_DEPTH; entry++) cap_filled[entry] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (cap_wr) begin
      cap_number[cap_wr_addr] <= cap_writes;
      cap_filled[cap_wr_addr] <= 1'b1;
      cap_writes              <= cap_writes + 1;
    end
    cap_run <= rst_n && cap_rd_en;
    if (cap_rd_en) begin
      cap_run_addr   <= cap_rd_addr;
      cap_run_number <= cap_number[cap_rd_addr];
    end
  end

  // Look up the read entry outside the assertions, as above
  logic        cap_rd_filled  /* verilator public_flat_rd */;
  int unsigned cap_rd_number  /* verilator public_flat_rd */;

  assign cap_rd_filled = cap_filled[cap_rd_addr];
  assign cap_rd_number = cap_number[cap_rd_addr];

  a_cap_read_filled :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      cap_rd_en |-> cap_rd_filled);
  a_cap_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      cap_rd_en && cap_wr |-> cap_rd_addr != cap_wr_addr);
  a_cap_read_run :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      cap_rd_en && cap_run |->
      ((cap_rd_addr == cap_run_addr) && (cap_rd_number == cap_run_number)) ||
      ((cap_rd_addr == cap_next(cap_run_addr)) && (cap_rd_number == cap_run_number + 1)));

  // Window input protocol: N samples numbered (n - w) mod N
  logic [AW-1:0] chk_next_idx;
  int            chk_win_count;

  function automatic int fft_size(input logic mu);
    return mu ? RFL_FFT_N30 : RFL_FFT_N15;
  endfunction

  always_ff @(posedge clk) begin
    if (sym_win_valid) begin
      chk_next_idx  <= AW'((int'(sym_win_idx) + 1) % fft_size(sym_win_mu));
      chk_win_count <= sym_win_first ? 1 : chk_win_count + 1;
    end
  end

  a_win_first_advance :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      sym_win_valid && sym_win_first |->
      (sym_win_idx == '0) || (int'(sym_win_idx) >= fft_size(sym_win_mu) - RFL_WIN_MAX) &&
      (int'(sym_win_idx) < fft_size(sym_win_mu)));
  a_win_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      sym_win_valid && !sym_win_first |-> sym_win_idx == chk_next_idx);
  a_win_last_count :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      sym_win_valid && sym_win_last |-> !sym_win_first && chk_win_count + 1 == fft_size(sym_win_mu));

endmodule
