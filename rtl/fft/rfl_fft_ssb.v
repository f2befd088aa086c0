// FFT SSB jobs

module rfl_fft_ssb (
    clk,
    rst_n,
    srst,
    pss_cap_wr,
    pss_cap_wr_addr,
    ssb_fft_req_valid,
    fft_ssb_req_ready,
    ssb_fft_req_pos,
    ssb_fft_req_rot,
    ssb_fft_req_phase,
    fft_ssb_skip,
    mem_idle,
    main_xf_pending,
    coll_busy,
    coll_big,
    coll_wr_s2,
    win_start_s1,
    ssb_seq_req,
    ssb_seq_take,
    ssb_seq_copy,
    ssb_seq_mem,
    ssb_seq_upper,
    ssb_seq_peak,
    ssb_seq_pos,
    ssb_seq_rot,
    ssb_seq_phase,
    seq_done,
    seq_done_exp,
    seq_copy_peak0,
    seq_copy_peak1,
    ssb_mem,
    ssb_mem_busy,
    ssb_ro_start,
    ssb_ro_upper,
    ssb_ro_shift,
    ssb_ro_ant,
    ssb_ro_busy,
    ssb_ro_done,
    ssb_wr_valid,
    ssb_wr_ant,
    ssb_wr_sc,
    ssb_wr_data,
    fft_ssb_valid,
    fft_ssb_ant,
    fft_ssb_sc,
    fft_ssb_data,
    fft_ssb_exp,
    fft_ssb_last
);

  `include "rfl_defs.vh"

  localparam integer MEMS = 4;
  localparam integer MEM_W = 2;
  localparam integer PEAK_W = RFL_IQ_W - 1;
  localparam integer XEXP_W = 6;
  localparam integer SHIFT_W = 4;
  localparam integer COUNT_W = RFL_FFT_AW + 1;
  localparam [SHIFT_W-1:0] SHIFT_MAX = 4'd15;
  localparam integer SC_LAST_I = RFL_SSB_NSC - 1;
  localparam [RFL_CAP_AW:0] CAP_DEPTH = RFL_CAP_DEPTH[RFL_CAP_AW:0];
  localparam [RFL_SSB_SC_W-1:0] SC_LAST = SC_LAST_I[RFL_SSB_SC_W-1:0];

  // Capture writes that may land while the 512 copy items are read, at
  // 7.68 Msps, one every 60 cycles; a request needs more margin to start
  localparam [RFL_CAP_AW-1:0] MARGIN_MIN = 10'd10;
  // A complete symbol that is not yet overwritten has at most 768 - 255
  // writes left before its first entry is written again
  localparam integer MARGIN_MAX_I = RFL_CAP_DEPTH - RFL_SSB_N + 1;
  localparam [RFL_CAP_AW:0] MARGIN_MAX = MARGIN_MAX_I[RFL_CAP_AW:0];

  // Upper bounds of a job in cycles, from the start of its copy to the end of
  // the engine's work and to its last output word, and the samples a window
  // takes for them at the fastest input of one pair per 8 cycles
  localparam integer JOB_ENGINE = 2700;
  localparam integer JOB_TOTAL = 3200;
  localparam integer PAIR_MIN = 8;
  localparam integer ENGINE_SAMPLES = (JOB_ENGINE + PAIR_MIN - 1) / PAIR_MIN;
  localparam integer TOTAL_SAMPLES = (JOB_TOTAL + PAIR_MIN - 1) / PAIR_MIN;
  // Fewest samples between one window's last and the next window's first:
  // the 30 kHz CP of 72, less a slip and a window advance raised to 64
  localparam integer GAP_MIN = RFL_CP30 - 1 - RFL_WIN_MAX;
  localparam integer ENGINE_15K_I = RFL_FFT_N15 - ENGINE_SAMPLES;
  localparam integer ENGINE_30K_I = RFL_FFT_N30 - ENGINE_SAMPLES;
  localparam integer TOTAL_15K_I = RFL_FFT_N15 + GAP_MIN - TOTAL_SAMPLES;
  localparam integer TOTAL_30K_I = RFL_FFT_N30 + GAP_MIN - TOTAL_SAMPLES;
  localparam [COUNT_W-1:0] ENGINE_LIMIT_15K = ENGINE_15K_I[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ENGINE_LIMIT_30K = ENGINE_30K_I[COUNT_W-1:0];
  localparam [COUNT_W-1:0] TOTAL_LIMIT_15K = TOTAL_15K_I[COUNT_W-1:0];
  localparam [COUNT_W-1:0] TOTAL_LIMIT_30K = TOTAL_30K_I[COUNT_W-1:0];

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_COPY = 3'd1;
  localparam [2:0] ST_XF0 = 3'd2;
  localparam [2:0] ST_XF1 = 3'd3;
  localparam [2:0] ST_RO0 = 3'd4;
  localparam [2:0] ST_RO1 = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire srst;
  // Capture buffer writes
  input wire pss_cap_wr;
  input wire [RFL_CAP_AW-1:0] pss_cap_wr_addr;
  // Requests and skips
  input wire ssb_fft_req_valid;
  output reg fft_ssb_req_ready;
  input wire [RFL_CAP_AW-1:0] ssb_fft_req_pos;
  input wire [RFL_SSB_ROT_W-1:0] ssb_fft_req_rot;
  input wire [RFL_SSB_ROT_W-1:0] ssb_fft_req_phase;
  output reg fft_ssb_skip;
  // Main schedule state
  input wire [MEMS-1:0] mem_idle;
  input wire main_xf_pending;
  input wire coll_busy;
  input wire coll_big;
  input wire coll_wr_s2;
  input wire win_start_s1;
  // Sequencer
  output wire ssb_seq_req;
  input wire ssb_seq_take;
  output wire ssb_seq_copy;
  output wire [MEM_W-1:0] ssb_seq_mem;
  output wire ssb_seq_upper;
  output wire [PEAK_W-1:0] ssb_seq_peak;
  output wire [RFL_CAP_AW-1:0] ssb_seq_pos;
  output wire [RFL_SSB_ROT_W-1:0] ssb_seq_rot;
  output wire [RFL_SSB_ROT_W-1:0] ssb_seq_phase;
  input wire seq_done;
  input wire [XEXP_W-1:0] seq_done_exp;
  input wire [PEAK_W-1:0] seq_copy_peak0;
  input wire [PEAK_W-1:0] seq_copy_peak1;
  // Memory of the job
  output reg [MEM_W-1:0] ssb_mem;
  output wire [MEMS-1:0] ssb_mem_busy;
  // SSB readout
  output wire ssb_ro_start;
  output wire ssb_ro_upper;
  output wire [SHIFT_W-1:0] ssb_ro_shift;
  output wire ssb_ro_ant;
  input wire ssb_ro_busy;
  input wire ssb_ro_done;
  input wire ssb_wr_valid;
  input wire ssb_wr_ant;
  input wire [RFL_SSB_SC_W-1:0] ssb_wr_sc;
  input wire [RFL_CPLX_W-1:0] ssb_wr_data;
  // Results
  output reg fft_ssb_valid;
  output reg fft_ssb_ant;
  output reg [RFL_SSB_SC_W-1:0] fft_ssb_sc;
  output reg [RFL_CPLX_W-1:0] fft_ssb_data;
  output reg [RFL_EXP_W-1:0] fft_ssb_exp;
  output reg fft_ssb_last;

  // Bit 0 of a one-hot set encodes to zero
  // verilator lint_off UNUSEDSIGNAL
  function [MEM_W-1:0] encode;
    input [MEMS-1:0] onehot;
    begin
      encode = {onehot[3] | onehot[2], onehot[3] | onehot[1]};
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function [RFL_EXP_W-1:0] out_exp;
    input [XEXP_W-1:0] value;
    begin
      out_exp = value[XEXP_W-1] ? {RFL_EXP_W{1'b0}} : value[RFL_EXP_W-1:0];
    end
  endfunction

  // Writes left until entry pos is written again, zero for a symbol that is
  // overwritten or not yet complete
  function [RFL_CAP_AW-1:0] margin_of;
    input [RFL_CAP_AW-1:0] pos;
    input [RFL_CAP_AW-1:0] last;
    reg [RFL_CAP_AW:0] ahead;
    reg [RFL_CAP_AW:0] margin;
    begin
      ahead = {1'b0, pos} - {1'b0, last};
      margin = (ahead[RFL_CAP_AW] || (ahead == 0)) ? ahead + CAP_DEPTH : ahead;
      margin_of = (margin > MARGIN_MAX) ? {RFL_CAP_AW{1'b0}} : margin[RFL_CAP_AW-1:0];
    end
  endfunction

  function [SHIFT_W-1:0] fold_shift;
    input [XEXP_W-1:0] value;
    reg [XEXP_W-1:0] negated;
    begin
      negated = ~value + 1'b1;
      fold_shift = !value[XEXP_W-1] ? {SHIFT_W{1'b0}} :
          (negated[XEXP_W-1:SHIFT_W] != 0) ? SHIFT_MAX : negated[SHIFT_W-1:0];
    end
  endfunction

  reg [2:0] ssb_state;
  reg q_valid;
  reg [RFL_CAP_AW-1:0] q_pos;
  reg [RFL_SSB_ROT_W-1:0] q_rot;
  reg [RFL_SSB_ROT_W-1:0] q_phase;
  reg [RFL_CAP_AW-1:0] q_margin;
  reg [RFL_CAP_AW-1:0] cap_last;
  reg cap_known;
  reg q_known;
  reg [COUNT_W-1:0] coll_count;
  reg [PEAK_W-1:0] job_peak0;
  reg [PEAK_W-1:0] job_peak1;
  reg [XEXP_W-1:0] job_exp0;
  reg [XEXP_W-1:0] job_exp1;
  reg job_seq_run;

  // Count capture writes until entry pos is written again
  //
  // The write position is learnt from the writes, so after a reset a request
  // waits for the next write before its margin is known.
  wire req_accept = ssb_fft_req_valid && fft_ssb_req_ready;
  wire [RFL_CAP_AW-1:0] write_last = pss_cap_wr ? pss_cap_wr_addr : cap_last;
  wire [RFL_CAP_AW-1:0] queue_margin = !q_known ? margin_of(
      q_pos, pss_cap_wr_addr
  ) : (q_margin - {{(RFL_CAP_AW - 1) {1'b0}}, pss_cap_wr && (q_margin != 0)});
  wire queue_known = q_known || pss_cap_wr;
  wire [RFL_CAP_AW-1:0] accept_margin = margin_of(ssb_fft_req_pos, write_last);

  // Start a job only where it delays no main transform and its memory is
  // not needed before its last word
  //
  // With a window in collection, the job must end before the earliest start
  // of the next window; without one, two other memories must stay idle for
  // any window that starts meanwhile.
  wire [MEMS-1:0] idle_first = mem_idle & (~mem_idle + 1'b1);
  wire [MEMS-1:0] idle_rest = mem_idle & ~idle_first;
  wire [MEMS-1:0] idle_third = idle_rest & ~(idle_rest & (~idle_rest + 1'b1));
  wire [COUNT_W-1:0] engine_limit = coll_big ? ENGINE_LIMIT_15K : ENGINE_LIMIT_30K;
  wire [COUNT_W-1:0] total_limit = coll_big ? TOTAL_LIMIT_15K : TOTAL_LIMIT_30K;
  wire engine_ok = !main_xf_pending && (!coll_busy || (coll_count <= engine_limit));
  wire memory_ok = (idle_first != {MEMS{1'b0}}) &&
      ((idle_third != {MEMS{1'b0}}) || (coll_busy && (coll_count <= total_limit)));
  wire q_live = q_valid && queue_known && (queue_margin >= MARGIN_MIN);
  // Never start in the cycle a window takes its memories, so the two choices
  // need not see each other
  wire start_want = (ssb_state == ST_IDLE) && q_live && engine_ok && memory_ok && !win_start_s1;
  wire job_start = start_want && ssb_seq_take;
  wire q_skip = q_valid && queue_known && (queue_margin < MARGIN_MIN);

  assign ssb_seq_req = start_want || (!job_seq_run && ((ssb_state == ST_XF0) || (ssb_state == ST_XF1)));
  assign ssb_seq_copy = (ssb_state == ST_IDLE);
  assign ssb_seq_mem = ssb_seq_copy ? encode(idle_first) : ssb_mem;
  assign ssb_seq_upper = (ssb_state == ST_XF1);
  assign ssb_seq_peak = (ssb_state == ST_XF1) ? job_peak1 : job_peak0;
  assign ssb_seq_pos = q_pos;
  assign ssb_seq_rot = q_rot;
  assign ssb_seq_phase = q_phase;
  assign ssb_mem_busy = (ssb_state == ST_IDLE) ? {MEMS{1'b0}} : (4'b0001 << ssb_mem);

  wire job_seq_done = job_seq_run && seq_done;

  assign ssb_ro_start = !ssb_ro_busy && ((ssb_state == ST_RO0) || (ssb_state == ST_RO1)) &&
      !job_seq_run;
  assign ssb_ro_ant = (ssb_state == ST_RO1);
  assign ssb_ro_upper = ssb_ro_ant;
  assign ssb_ro_shift = fold_shift(ssb_ro_ant ? job_exp1 : job_exp0);

  // Keep the request queue and the capture write position
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid           <= 1'b0;
      q_known           <= 1'b0;
      q_margin          <= {RFL_CAP_AW{1'b0}};
      cap_last          <= {RFL_CAP_AW{1'b0}};
      cap_known         <= 1'b0;
      fft_ssb_req_ready <= 1'b0;
      fft_ssb_skip      <= 1'b0;
    end else if (srst) begin
      q_valid           <= 1'b0;
      q_known           <= 1'b0;
      q_margin          <= {RFL_CAP_AW{1'b0}};
      cap_known         <= 1'b0;
      fft_ssb_req_ready <= 1'b0;
      fft_ssb_skip      <= 1'b0;
    end else begin
      if (pss_cap_wr) begin
        cap_last  <= pss_cap_wr_addr;
        cap_known <= 1'b1;
      end
      fft_ssb_skip <= q_skip;
      if (req_accept) begin
        q_valid  <= 1'b1;
        q_known  <= cap_known || pss_cap_wr;
        q_margin <= accept_margin;
      end else if (job_start || q_skip) begin
        q_valid <= 1'b0;
      end else if (q_valid) begin
        q_known  <= queue_known;
        q_margin <= queue_margin;
      end
      fft_ssb_req_ready <= !(req_accept || (q_valid && !job_start && !q_skip));
    end
  end

  always @(posedge clk) begin
    if (req_accept) begin
      q_pos   <= ssb_fft_req_pos;
      q_rot   <= ssb_fft_req_rot;
      q_phase <= ssb_fft_req_phase;
    end
  end

  // Count the samples of the window in collection
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coll_count <= {COUNT_W{1'b0}};
    end else if (srst || !coll_busy) begin
      coll_count <= {COUNT_W{1'b0}};
    end else if (coll_wr_s2) begin
      coll_count <= coll_count + 1'b1;
    end
  end

  // Step the job: copy, antenna 0, antenna 1, then both readouts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssb_state   <= ST_IDLE;
      ssb_mem     <= {MEM_W{1'b0}};
      job_seq_run <= 1'b0;
    end else if (srst) begin
      ssb_state   <= ST_IDLE;
      ssb_mem     <= {MEM_W{1'b0}};
      job_seq_run <= 1'b0;
    end else begin
      if (ssb_seq_take) begin
        job_seq_run <= 1'b1;
      end else if (job_seq_done) begin
        job_seq_run <= 1'b0;
      end
      case (ssb_state)
        ST_IDLE: begin
          if (job_start) begin
            ssb_state <= ST_COPY;
            ssb_mem   <= ssb_seq_mem;
          end
        end
        ST_COPY: begin
          if (job_seq_done) begin
            ssb_state <= ST_XF0;
          end
        end
        ST_XF0: begin
          if (job_seq_done) begin
            ssb_state <= ST_XF1;
          end
        end
        ST_XF1: begin
          if (job_seq_done) begin
            ssb_state <= ST_RO0;
          end
        end
        ST_RO0: begin
          if (ssb_ro_start) begin
            ssb_state <= ST_RO1;
          end
        end
        default: begin
          if (ssb_ro_done && ssb_wr_ant) begin
            ssb_state <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (job_seq_done && (ssb_state == ST_COPY)) begin
      job_peak0 <= seq_copy_peak0;
      job_peak1 <= seq_copy_peak1;
    end
    if (job_seq_done && (ssb_state == ST_XF0)) begin
      job_exp0 <= seq_done_exp;
    end
    if (job_seq_done && (ssb_state == ST_XF1)) begin
      job_exp1 <= seq_done_exp;
    end
  end

  // Register the results, with the antenna's exponent
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_ssb_valid <= 1'b0;
      fft_ssb_last  <= 1'b0;
    end else if (srst) begin
      fft_ssb_valid <= 1'b0;
      fft_ssb_last  <= 1'b0;
    end else begin
      fft_ssb_valid <= ssb_wr_valid;
      fft_ssb_last  <= ssb_wr_valid && ssb_wr_ant && (ssb_wr_sc == SC_LAST);
    end
  end

  always @(posedge clk) begin
    fft_ssb_ant  <= ssb_wr_ant;
    fft_ssb_sc   <= ssb_wr_sc;
    fft_ssb_data <= ssb_wr_data;
    fft_ssb_exp  <= out_exp(ssb_wr_ant ? job_exp1 : job_exp0);
  end

endmodule
