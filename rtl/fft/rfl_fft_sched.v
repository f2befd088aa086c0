// FFT symbol records and schedule

module rfl_fft_sched (
    clk,
    rst_n,
    srst,
    win_start_s1,
    win_ctx_s1,
    win_sym_s1,
    win_slot_s1,
    win_mu_s1,
    win_valid_s2,
    win_last_s2,
    win_mag0_s2,
    win_mag1_s2,
    coll_wr_s2,
    coll_mem0,
    coll_mem1,
    coll_packed,
    ctl_ctx_desc,
    ctl_ctx_abort,
    fft_slot_req,
    fft_slot_ctx,
    fft_slot_sym,
    buf_slot_ready,
    buf_slot_id,
    fft_sym_done,
    fft_done_slot,
    fft_done_exp0,
    fft_done_exp1,
    fft_drop,
    fft_drop_ctx,
    xf_req,
    xf_take,
    xf_mem,
    xf_upper,
    xf_log2n,
    xf_peak,
    xf_abort,
    seq_done,
    seq_done_exp,
    ro_start,
    ro_start_mem,
    ro_start_upper,
    ro_start_log2n,
    ro_start_nrb,
    ro_start_shift,
    ro_start_slot,
    ro_start_ant,
    ro_busy,
    ro_done,
    mem_ssb,
    mem_idle,
    main_xf_pending,
    coll_busy,
    coll_big
);

  `include "rfl_defs.vh"

  localparam integer MEMS = 4;
  localparam integer MEM_W = 2;
  localparam integer PEAK_W = RFL_IQ_W - 1;
  localparam integer XEXP_W = 6;
  localparam integer SHIFT_W = 4;
  localparam integer LOG2_W = 4;
  localparam [LOG2_W-1:0] LOG2_15K = 4'd11;
  localparam [LOG2_W-1:0] LOG2_30K = 4'd10;
  localparam [SHIFT_W-1:0] SHIFT_MAX = 4'd15;

  input wire clk;
  input wire rst_n;
  input wire srst;
  // Window start, one cycle after the first sample
  input wire win_start_s1;
  input wire [RFL_CTX_W-1:0] win_ctx_s1;
  input wire [RFL_SYM_W-1:0] win_sym_s1;
  input wire [RFL_SLOT_W-1:0] win_slot_s1;
  input wire win_mu_s1;
  // Collection, two cycles after each sample
  input wire win_valid_s2;
  input wire win_last_s2;
  input wire [PEAK_W-1:0] win_mag0_s2;
  input wire [PEAK_W-1:0] win_mag1_s2;
  output wire coll_wr_s2;
  output wire [MEM_W-1:0] coll_mem0;
  output wire [MEM_W-1:0] coll_mem1;
  output wire coll_packed;
  // Job contexts
  input wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  input wire [RFL_NCTX-1:0] ctl_ctx_abort;
  // RE buffer slot, done and drop
  output reg fft_slot_req;
  output reg [RFL_CTX_W-1:0] fft_slot_ctx;
  output reg [RFL_SYM_W-1:0] fft_slot_sym;
  input wire buf_slot_ready;
  input wire [RFL_BSLOT_W-1:0] buf_slot_id;
  output reg fft_sym_done;
  output reg [RFL_BSLOT_W-1:0] fft_done_slot;
  output reg [RFL_EXP_W-1:0] fft_done_exp0;
  output reg [RFL_EXP_W-1:0] fft_done_exp1;
  output reg fft_drop;
  output reg [RFL_CTX_W-1:0] fft_drop_ctx;
  // Transform requests to the sequencer
  output wire xf_req;
  input wire xf_take;
  output wire [MEM_W-1:0] xf_mem;
  output wire xf_upper;
  output wire [LOG2_W-1:0] xf_log2n;
  output wire [PEAK_W-1:0] xf_peak;
  output wire xf_abort;
  input wire seq_done;
  input wire [XEXP_W-1:0] seq_done_exp;
  // Readout of the oldest symbol
  output wire ro_start;
  output wire [MEM_W-1:0] ro_start_mem;
  output wire ro_start_upper;
  output wire [LOG2_W-1:0] ro_start_log2n;
  output wire [RFL_RB_W-1:0] ro_start_nrb;
  output wire [SHIFT_W-1:0] ro_start_shift;
  output wire [RFL_BSLOT_W-1:0] ro_start_slot;
  output wire ro_start_ant;
  input wire ro_busy;
  input wire ro_done;
  // SSB jobs: memory held, and the main state they follow
  input wire [MEMS-1:0] mem_ssb;
  output wire [MEMS-1:0] mem_idle;
  output wire main_xf_pending;
  output wire coll_busy;
  output wire coll_big;

  // Descriptor fields of a context
  function [RFL_SLOT_W-1:0] desc_slot;
    input [RFL_CTX_W-1:0] ctx;
    begin
      desc_slot = ctl_ctx_desc[ctx*RFL_D_W+RFL_D_SLOT_LSB+:RFL_SLOT_W];
    end
  endfunction

  function [RFL_RB_W-1:0] desc_nrb;
    input [RFL_CTX_W-1:0] ctx;
    begin
      desc_nrb = ctl_ctx_desc[ctx*RFL_D_W+RFL_D_NRB_LSB+:RFL_RB_W];
    end
  endfunction

  // Bit 0 of a one-hot set encodes to zero
  // verilator lint_off UNUSEDSIGNAL
  function [MEM_W-1:0] encode;
    input [MEMS-1:0] onehot;
    begin
      encode = {onehot[3] | onehot[2], onehot[3] | onehot[1]};
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function [MEMS-1:0] lowest;
    input [MEMS-1:0] set;
    begin
      lowest = set & (~set + 1'b1);
    end
  endfunction

  // Report the exponent, never below zero since the readout folds it in
  function [RFL_EXP_W-1:0] out_exp;
    input [XEXP_W-1:0] value;
    begin
      out_exp = value[XEXP_W-1] ? {RFL_EXP_W{1'b0}} : value[RFL_EXP_W-1:0];
    end
  endfunction

  // Records, one per memory that holds a symbol's antenna 1
  //
  // A packed 1024-point symbol keeps both antennas in that one memory,
  // antenna 1 in its upper half. Otherwise antenna 0 sits in rec_mem0 until
  // it is read out.
  wire [MEMS-1:0] rec_busy;
  wire [MEMS-1:0] rec_coll;
  wire [MEMS-1:0] rec_xf0;
  wire [MEMS-1:0] rec_xf1;
  wire [MEMS-1:0] rec_slot;
  wire [MEMS-1:0] rec_ro0;
  reg [MEMS-1:0] rec_packed;
  reg [MEMS-1:0] rec_big;

  reg [MEM_W-1:0] rec_mem0[0:MEMS-1];
  reg [RFL_CTX_W-1:0] rec_ctx[0:MEMS-1];
  reg [RFL_SYM_W-1:0] rec_sym[0:MEMS-1];
  reg [RFL_SLOT_W-1:0] rec_wslot[0:MEMS-1];
  reg [RFL_RB_W-1:0] rec_nrb[0:MEMS-1];
  reg [RFL_BSLOT_W-1:0] rec_slot_id[0:MEMS-1];
  reg [XEXP_W-1:0] rec_exp[0:2*MEMS-1];
  reg [PEAK_W-1:0] rec_peak[0:2*MEMS-1];

  // Age order: rec_older[i][j] is set when record i is older than record j
  reg [MEMS-1:0] rec_older[0:MEMS-1];

  function [MEMS-1:0] oldest;
    input [MEMS-1:0] set;
    integer own;
    integer other;
    begin
      oldest = set;
      for (own = 0; own < MEMS; own = own + 1) begin
        for (other = 0; other < MEMS; other = other + 1) begin
          if (set[other] && rec_older[other][own]) begin
            oldest[own] = 1'b0;
          end
        end
      end
    end
  endfunction

  reg [MEM_W-1:0] coll_rec;
  reg [MEM_W-1:0] req_rec_q;
  reg xf_run;
  reg [MEM_W-1:0] xf_run_rec;
  reg xf_run_ant;
  reg ro_run;
  reg [MEM_W-1:0] ro_rec;
  reg ro_ant;

  // Take the slot
  wire grant_any = fft_slot_req && buf_slot_ready;
  wire [MEMS-1:0] grant = {MEMS{grant_any}} & (4'b0001 << req_rec_q);

  // Discard an aborted or stale symbol that holds no slot
  wire [MEMS-1:0] rec_stale;
  wire [MEMS-1:0] rec_kill;
  wire [MEMS-1:0] rec_finish;
  wire [MEMS-1:0] rec_ro0_now;
  wire [MEMS-1:0] mem0_held;

  genvar gr;
  generate
    for (gr = 0; gr < MEMS; gr = gr + 1) begin : g_state
      assign rec_stale[gr] = ctl_ctx_abort[rec_ctx[gr]] || (desc_slot(
          rec_ctx[gr]
      ) != rec_wslot[gr]);
      assign rec_kill[gr] = rec_busy[gr] && !rec_slot[gr] && !grant[gr] && rec_stale[gr];
      assign rec_finish[gr] = ro_run && ro_done && ro_ant && (ro_rec == gr);
      assign rec_ro0_now[gr] = ro_run && ro_done && !ro_ant && (ro_rec == gr);
      assign mem0_held[gr] = rec_busy[gr] && !rec_packed[gr] && !rec_ro0[gr];
    end
  endgenerate

  wire [MEMS-1:0] rec_release = rec_kill | rec_finish;

  // Find the memories the main path holds and those it releases now
  reg [MEMS-1:0] mem_main;
  reg [MEMS-1:0] mem_freed;
  integer r;

  always @(*) begin
    mem_main  = rec_busy;
    mem_freed = rec_release;
    for (r = 0; r < MEMS; r = r + 1) begin
      if (mem0_held[r]) begin
        mem_main[rec_mem0[r]] = 1'b1;
        if (rec_release[r] || rec_ro0_now[r]) begin
          mem_freed[rec_mem0[r]] = 1'b1;
        end
      end
    end
  end

  assign mem_idle = ~mem_main & ~mem_ssb;
  wire [MEMS-1:0] avail = (~mem_main | mem_freed) & ~mem_ssb;

  // Window start: take free memories, or drop the oldest symbol or the window
  //
  // A 1024-point window is packed into one memory while a 2048-point symbol
  // is in flight or when only one memory is free, which lets the windows
  // after a change from 15 to 30 kHz find room.
  wire win_ok = !ctl_ctx_abort[win_ctx_s1] && (desc_slot(win_ctx_s1) == win_slot_s1);
  wire win_start = win_start_s1 && win_ok;
  wire [MEMS-1:0] avail_first = lowest(avail);
  wire [MEMS-1:0] avail_rest = avail & ~avail_first;
  wire [MEMS-1:0] avail_second = lowest(avail_rest);
  wire has_one = avail != {MEMS{1'b0}};
  wire has_two = avail_rest != {MEMS{1'b0}};
  wire big_busy = |(rec_busy & rec_big & ~rec_release);
  wire pack = win_mu_s1 && (big_busy || !has_two);
  wire enough = pack ? has_one : has_two;

  wire [MEMS-1:0] vict_set = rec_busy & ~rec_release & ~rec_coll;
  wire [MEMS-1:0] vict_onehot = oldest(vict_set);
  wire [MEM_W-1:0] vict = encode(vict_onehot);
  wire vict_locked = rec_slot[vict] || grant[vict];
  wire vict_fits = win_mu_s1 || !rec_packed[vict];
  wire take_vict = win_start && !enough && (vict_set != {MEMS{1'b0}}) && !vict_locked && vict_fits;
  wire drop_new = win_start && !enough && !take_vict;
  wire coll_start = win_start && (enough || take_vict);

  wire [MEM_W-1:0] new_rec = !enough ? vict : pack ? encode(avail_first) : encode(avail_second);
  wire [MEM_W-1:0] new_mem0 = !enough ? (win_mu_s1 ? vict : rec_mem0[vict]) : encode(avail_first);
  wire new_packed = enough ? pack : win_mu_s1;
  wire [MEMS-1:0] rec_replace = {MEMS{coll_start}} & (4'b0001 << new_rec);

  // Collect into the record started last
  assign coll_wr_s2 = win_valid_s2 && rec_coll[coll_rec];
  assign coll_mem0 = rec_mem0[coll_rec];
  assign coll_mem1 = coll_rec;
  assign coll_packed = rec_packed[coll_rec];
  assign coll_busy = rec_coll[coll_rec];
  assign coll_big = rec_big[coll_rec];
  wire coll_end = coll_wr_s2 && win_last_s2;

  // Request transforms, oldest symbol first
  // No transform starts in the cycle a window takes its memories, which keeps
  // the window's choice off the path into the sequencer
  wire [MEMS-1:0] xf_cand = rec_busy & ~rec_coll & ~(rec_xf0 & rec_xf1) & ~rec_kill;
  wire [MEM_W-1:0] xf_rec = encode(oldest(xf_cand));
  wire xf_ant = rec_xf0[xf_rec];

  assign xf_req = (xf_cand != {MEMS{1'b0}}) && !win_start_s1;
  assign xf_mem = xf_ant ? xf_rec : rec_mem0[xf_rec];
  assign xf_upper = xf_ant && rec_packed[xf_rec];
  assign xf_log2n = rec_big[xf_rec] ? LOG2_15K : LOG2_30K;
  assign xf_peak = rec_peak[{xf_rec, xf_ant}];
  assign xf_abort = xf_run && (rec_kill[xf_run_rec] || rec_replace[xf_run_rec]);
  // Count a record replaced or killed now as waiting, which keeps this free of the window start
  assign main_xf_pending = (|(rec_busy & ~rec_coll & ~(rec_xf0 & rec_xf1))) || xf_run;

  // Request a slot for the oldest symbol without one, once antenna 0 is done
  wire [MEMS-1:0] req_set = rec_busy & ~rec_slot;
  wire [MEM_W-1:0] req_rec = encode(oldest(req_set));
  wire req_want = (req_set != {MEMS{1'b0}}) && rec_xf0[req_rec] && !rec_kill[req_rec] &&
      !rec_replace[req_rec] && !grant_any;

  // Read out the oldest symbol, antenna 0 then 1
  //
  // Antenna 0 of a packed symbol waits for the transform of antenna 1, which
  // uses the same memory.
  wire [MEM_W-1:0] old_rec = encode(oldest(rec_busy));
  wire ro_ready = rec_busy[old_rec] && rec_slot[old_rec];
  wire ro_can0 = ro_ready && !rec_ro0[old_rec] && (!rec_packed[old_rec] || rec_xf1[old_rec]);
  wire ro_can1 = ro_ready && rec_ro0[old_rec] && rec_xf1[old_rec];
  wire [XEXP_W-1:0] ro_exp = rec_exp[{old_rec, rec_ro0[old_rec]}];
  wire [XEXP_W-1:0] ro_exp_neg = ~ro_exp + 1'b1;

  assign ro_start = !ro_busy && (ro_can0 || ro_can1);
  assign ro_start_ant = rec_ro0[old_rec];
  assign ro_start_mem = ro_start_ant ? old_rec : rec_mem0[old_rec];
  assign ro_start_upper = ro_start_ant && rec_packed[old_rec];
  assign ro_start_log2n = rec_big[old_rec] ? LOG2_15K : LOG2_30K;
  assign ro_start_nrb = rec_nrb[old_rec];
  assign ro_start_slot = rec_slot_id[old_rec];
  assign ro_start_shift = !ro_exp[XEXP_W-1] ? {SHIFT_W{1'b0}} :
      (ro_exp_neg[XEXP_W-1:SHIFT_W] != 0) ? SHIFT_MAX : ro_exp_neg[SHIFT_W-1:0];

  // Track the running transform and readout
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coll_rec   <= {MEM_W{1'b0}};
      xf_run     <= 1'b0;
      xf_run_rec <= {MEM_W{1'b0}};
      xf_run_ant <= 1'b0;
      ro_run     <= 1'b0;
      ro_rec     <= {MEM_W{1'b0}};
      ro_ant     <= 1'b0;
    end else if (srst) begin
      coll_rec   <= {MEM_W{1'b0}};
      xf_run     <= 1'b0;
      xf_run_rec <= {MEM_W{1'b0}};
      xf_run_ant <= 1'b0;
      ro_run     <= 1'b0;
      ro_rec     <= {MEM_W{1'b0}};
      ro_ant     <= 1'b0;
    end else begin
      if (coll_start) begin
        coll_rec <= new_rec;
      end
      if (xf_take) begin
        xf_run     <= 1'b1;
        xf_run_rec <= xf_rec;
        xf_run_ant <= xf_ant;
      end else if (seq_done || xf_abort) begin
        xf_run <= 1'b0;
      end
      if (ro_start) begin
        ro_run <= 1'b1;
        ro_rec <= old_rec;
        ro_ant <= ro_start_ant;
      end else if (ro_done) begin
        ro_run <= 1'b0;
      end
    end
  end

  wire xf_end = xf_run && seq_done;

  // Update the record state
  generate
    for (gr = 0; gr < MEMS; gr = gr + 1) begin : g_rec
      reg  busy_q;
      reg  coll_q;
      reg  xf0_q;
      reg  xf1_q;
      reg  slot_q;
      reg  ro0_q;
      wire here_xf = xf_end && (xf_run_rec == gr);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_q <= 1'b0;
          coll_q <= 1'b0;
          xf0_q  <= 1'b0;
          xf1_q  <= 1'b0;
          slot_q <= 1'b0;
          ro0_q  <= 1'b0;
        end else if (srst) begin
          busy_q <= 1'b0;
          coll_q <= 1'b0;
          xf0_q  <= 1'b0;
          xf1_q  <= 1'b0;
          slot_q <= 1'b0;
          ro0_q  <= 1'b0;
        end else if (rec_replace[gr]) begin
          busy_q <= 1'b1;
          coll_q <= 1'b1;
          xf0_q  <= 1'b0;
          xf1_q  <= 1'b0;
          slot_q <= 1'b0;
          ro0_q  <= 1'b0;
        end else if (rec_release[gr]) begin
          busy_q <= 1'b0;
          coll_q <= 1'b0;
        end else begin
          if (coll_end && (coll_rec == gr)) begin
            coll_q <= 1'b0;
          end
          if (here_xf && !xf_run_ant) begin
            xf0_q <= 1'b1;
          end
          if (here_xf && xf_run_ant) begin
            xf1_q <= 1'b1;
          end
          if (grant[gr]) begin
            slot_q <= 1'b1;
          end
          if (rec_ro0_now[gr]) begin
            ro0_q <= 1'b1;
          end
        end
      end

      assign rec_busy[gr] = busy_q;
      assign rec_coll[gr] = coll_q;
      assign rec_xf0[gr]  = xf0_q;
      assign rec_xf1[gr]  = xf1_q;
      assign rec_slot[gr] = slot_q;
      assign rec_ro0[gr]  = ro0_q;
    end
  endgenerate

  // Keep the layout of every record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_packed <= {MEMS{1'b0}};
      rec_big    <= {MEMS{1'b0}};
    end else if (srst) begin
      rec_packed <= {MEMS{1'b0}};
      rec_big    <= {MEMS{1'b0}};
    end else if (coll_start) begin
      rec_packed[new_rec] <= new_packed;
      rec_big[new_rec]    <= !win_mu_s1;
    end
  end

  // Make a new record younger than every other
  genvar go;
  genvar gy;
  generate
    for (go = 0; go < MEMS; go = go + 1) begin : g_age
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rec_mem0[go] <= {MEM_W{1'b0}};
        end else if (srst) begin
          rec_mem0[go] <= {MEM_W{1'b0}};
        end else if (rec_replace[go]) begin
          rec_mem0[go] <= new_mem0;
        end
      end

      for (gy = 0; gy < MEMS; gy = gy + 1) begin : g_pair
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            rec_older[go][gy] <= 1'b0;
          end else if (srst) begin
            rec_older[go][gy] <= 1'b0;
          end else if (rec_replace[go]) begin
            rec_older[go][gy] <= 1'b0;
          end else if (rec_replace[gy]) begin
            rec_older[go][gy] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // Store the record contents
  always @(posedge clk) begin
    if (coll_start) begin
      rec_ctx[new_rec]          <= win_ctx_s1;
      rec_sym[new_rec]          <= win_sym_s1;
      rec_wslot[new_rec]        <= win_slot_s1;
      rec_nrb[new_rec]          <= desc_nrb(win_ctx_s1);
      rec_peak[{new_rec, 1'b0}] <= {PEAK_W{1'b0}};
      rec_peak[{new_rec, 1'b1}] <= {PEAK_W{1'b0}};
    end
    if (coll_wr_s2) begin
      rec_peak[{coll_rec, 1'b0}] <= rec_peak[{coll_rec, 1'b0}] | win_mag0_s2;
      rec_peak[{coll_rec, 1'b1}] <= rec_peak[{coll_rec, 1'b1}] | win_mag1_s2;
    end
    if (xf_end) begin
      rec_exp[{xf_run_rec, xf_run_ant}] <= seq_done_exp;
    end
    if (grant_any) begin
      rec_slot_id[req_rec_q] <= buf_slot_id;
    end
  end

  // Drive the slot request, drop and done pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_slot_req <= 1'b0;
      req_rec_q    <= {MEM_W{1'b0}};
      fft_drop     <= 1'b0;
      fft_sym_done <= 1'b0;
    end else if (srst) begin
      fft_slot_req <= 1'b0;
      req_rec_q    <= {MEM_W{1'b0}};
      fft_drop     <= 1'b0;
      fft_sym_done <= 1'b0;
    end else begin
      fft_slot_req <= req_want;
      req_rec_q    <= req_rec;
      fft_drop     <= drop_new || take_vict;
      fft_sym_done <= |rec_finish;
    end
  end

  always @(posedge clk) begin
    fft_slot_ctx  <= rec_ctx[req_rec];
    fft_slot_sym  <= rec_sym[req_rec];
    fft_drop_ctx  <= drop_new ? win_ctx_s1 : rec_ctx[vict];
    fft_done_slot <= rec_slot_id[ro_rec];
    fft_done_exp0 <= out_exp(rec_exp[{ro_rec, 1'b0}]);
    fft_done_exp1 <= out_exp(rec_exp[{ro_rec, 1'b1}]);
  end

endmodule
