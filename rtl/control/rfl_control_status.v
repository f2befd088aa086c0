// Status posting and status FIFO

module rfl_control_status (
    clk,
    rst_n,
    srst,
    st_end_req,
    st_end_entry,
    st_bnd_req,
    st_bnd_entry,
    st_bnd_ready,
    st_pop,
    st_head_valid,
    st_head,
    st_level,
    st_posted,
    st_lost
);

  `include "rfl_defs.vh"

  localparam integer ENTRY_W = RFL_TAG_W + RFL_STAT_W + 2 * RFL_BEAT_CNT_W;
  localparam integer LEVEL_W = 3;
  localparam integer FIFO_AW = 2;
  localparam integer SRC_N = RFL_NCTX + 1;
  localparam integer SRC_BND = RFL_NCTX;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [RFL_NCTX-1:0] st_end_req;
  input wire [RFL_NCTX*ENTRY_W-1:0] st_end_entry;
  input wire st_bnd_req;
  input wire [ENTRY_W-1:0] st_bnd_entry;
  output wire st_bnd_ready;
  input wire st_pop;
  output wire st_head_valid;
  output wire [ENTRY_W-1:0] st_head;
  output wire [LEVEL_W-1:0] st_level;
  output wire st_posted;
  output wire st_lost;

  reg [SRC_N-1:0] hold_valid;
  reg [ENTRY_W-1:0] hold_entry[0:SRC_N-1];

  // Pick the first waiting entry, contexts before the boundary
  reg [SRC_N-1:0] pick;
  reg [ENTRY_W-1:0] pick_entry;
  integer src;

  always @(*) begin
    pick = {SRC_N{1'b0}};
    pick_entry = {ENTRY_W{1'b0}};
    for (src = SRC_N - 1; src >= 0; src = src - 1) begin
      if (hold_valid[src]) begin
        pick = {SRC_N{1'b0}};
        pick[src] = 1'b1;
        pick_entry = hold_entry[src];
      end
    end
  end

  wire fifo_in_ready;
  wire post_any = |pick;
  wire post_push = post_any && fifo_in_ready;
  wire post_lost = post_any && !fifo_in_ready && !st_pop;

  // A post that meets a full FIFO and a pop in one cycle waits a cycle
  // instead of being lost, because the FIFO cannot take it in that cycle.
  wire [SRC_N-1:0] hold_done = (post_push || post_lost) ? pick : {SRC_N{1'b0}};

  assign st_bnd_ready = !hold_valid[SRC_BND];
  assign st_posted = post_push;
  assign st_lost = post_lost;

  // Holding registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= {SRC_N{1'b0}};
    end else if (srst) begin
      hold_valid <= {SRC_N{1'b0}};
    end else begin
      hold_valid <= (hold_valid & ~hold_done) | {st_bnd_req, st_end_req};
    end
  end

  integer ctx;

  always @(posedge clk) begin
    for (ctx = 0; ctx < RFL_NCTX; ctx = ctx + 1) begin
      if (st_end_req[ctx]) begin
        hold_entry[ctx] <= st_end_entry[ctx*ENTRY_W+:ENTRY_W];
      end
    end
    if (st_bnd_req) begin
      hold_entry[SRC_BND] <= st_bnd_entry;
    end
  end

  // Status FIFO
  rfl_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(RFL_STAT_FIFO_DEPTH),
      .AW   (FIFO_AW)
  ) u_status_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .srst      (srst),
      .in_valid  (post_push),
      .in_ready  (fifo_in_ready),
      .in_data   (pick_entry),
      .out_valid (st_head_valid),
      .out_ready (st_pop),
      .out_data  (st_head),
      .fifo_level(st_level)
  );

endmodule
