// RE buffer slot manager

module rfl_buffers_slots (
    clk,
    rst_n,
    srst,
    ctl_ctx_valid,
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
    buf_job_act,
    buf_job_hold,
    buf_job_dm,
    buf_job_use,
    buf_che_take,
    buf_che_take_slot,
    buf_che_fin,
    buf_che_fin_slot,
    buf_enum_fin,
    buf_enum_fin_slot,
    buf_pdc_live,
    buf_pdc_need,
    buf_pdc_take,
    buf_pdc_take_slot,
    buf_pdc_fin,
    buf_pdc_fin_slot,
    buf_slot_state,
    buf_slot_ctx,
    buf_slot_sym,
    buf_slot_exp0,
    buf_slot_exp1
);

  `include "rfl_defs.vh"

  localparam integer STATE_W = 2;
  localparam integer SYM_SPAN = 1 << RFL_SYM_W;
  localparam [STATE_W-1:0] SLOT_FREE = 2'd0;
  localparam [STATE_W-1:0] SLOT_WRITE = 2'd1;
  localparam [STATE_W-1:0] SLOT_STORED = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [RFL_NCTX-1:0] ctl_ctx_valid;
  input wire [RFL_NCTX-1:0] ctl_ctx_abort;
  input wire fft_slot_req;
  input wire [RFL_CTX_W-1:0] fft_slot_ctx;
  input wire [RFL_SYM_W-1:0] fft_slot_sym;
  output wire buf_slot_ready;
  output reg [RFL_BSLOT_W-1:0] buf_slot_id;
  input wire fft_sym_done;
  input wire [RFL_BSLOT_W-1:0] fft_done_slot;
  input wire [RFL_EXP_W-1:0] fft_done_exp0;
  input wire [RFL_EXP_W-1:0] fft_done_exp1;
  input wire [RFL_NCTX-1:0] buf_job_act;
  input wire [RFL_NCTX-1:0] buf_job_hold;
  input wire [RFL_NCTX*RFL_NSYM-1:0] buf_job_dm;
  input wire [RFL_NCTX*RFL_NSYM-1:0] buf_job_use;
  input wire buf_che_take;
  input wire [RFL_BSLOT_W-1:0] buf_che_take_slot;
  input wire buf_che_fin;
  input wire [RFL_BSLOT_W-1:0] buf_che_fin_slot;
  input wire buf_enum_fin;
  input wire [RFL_BSLOT_W-1:0] buf_enum_fin_slot;
  input wire [RFL_NCTX-1:0] buf_pdc_live;
  input wire [RFL_NCTX*RFL_NSYM-1:0] buf_pdc_need;
  input wire buf_pdc_take;
  input wire [RFL_BSLOT_W-1:0] buf_pdc_take_slot;
  input wire buf_pdc_fin;
  input wire [RFL_BSLOT_W-1:0] buf_pdc_fin_slot;
  output wire [RFL_NBSLOT*STATE_W-1:0] buf_slot_state;
  output wire [RFL_NBSLOT*RFL_CTX_W-1:0] buf_slot_ctx;
  output wire [RFL_NBSLOT*RFL_SYM_W-1:0] buf_slot_sym;
  output wire [RFL_NBSLOT*RFL_EXP_W-1:0] buf_slot_exp0;
  output wire [RFL_NBSLOT*RFL_EXP_W-1:0] buf_slot_exp1;

  reg [STATE_W-1:0] slot_state[0:RFL_NBSLOT-1];
  reg [RFL_CTX_W-1:0] slot_ctx[0:RFL_NBSLOT-1];
  reg [RFL_SYM_W-1:0] slot_sym[0:RFL_NBSLOT-1];
  reg [RFL_EXP_W-1:0] slot_exp0[0:RFL_NBSLOT-1];
  reg [RFL_EXP_W-1:0] slot_exp1[0:RFL_NBSLOT-1];
  reg [RFL_NBSLOT-1:0] slot_che_busy;
  reg [RFL_NBSLOT-1:0] slot_che_done;
  reg [RFL_NBSLOT-1:0] slot_enum_done;
  reg [RFL_NBSLOT-1:0] slot_pdc_busy;
  reg slot_ready;

  // A soft reset frees every slot, so the request is taken in the first cycle after it
  assign buf_slot_ready = slot_ready && !srst;

  wire slot_take = fft_slot_req && buf_slot_ready;

  // Decide the release of each slot
  reg [RFL_NBSLOT-1:0] slot_release;
  reg [RFL_NBSLOT-1:0] free_next;
  reg [RFL_CTX_W-1:0] owner;
  reg [SYM_SPAN-1:0] owner_dm;
  reg [SYM_SPAN-1:0] owner_use;
  reg [SYM_SPAN-1:0] owner_pdc;
  reg owner_gone;
  reg che_clear;
  reg enum_clear;
  reg pdsch_clear;
  reg pdcch_clear;

  always @(*) begin : decide_release
    integer slot;
    for (slot = 0; slot < RFL_NBSLOT; slot = slot + 1) begin
      owner = slot_ctx[slot];
      owner_dm = {{(SYM_SPAN - RFL_NSYM) {1'b0}}, buf_job_dm[owner*RFL_NSYM+:RFL_NSYM]};
      owner_use = {{(SYM_SPAN - RFL_NSYM) {1'b0}}, buf_job_use[owner*RFL_NSYM+:RFL_NSYM]};
      owner_pdc = {{(SYM_SPAN - RFL_NSYM) {1'b0}}, buf_pdc_need[owner*RFL_NSYM+:RFL_NSYM]};
      owner_gone = !ctl_ctx_valid[owner] || !buf_job_act[owner] || ctl_ctx_abort[owner];
      che_clear = !owner_dm[slot_sym[slot]] || slot_che_done[slot];
      enum_clear = !owner_use[slot_sym[slot]] || slot_enum_done[slot];
      pdsch_clear = owner_gone || (!buf_job_hold[owner] && che_clear && enum_clear);
      pdcch_clear = !buf_pdc_live[owner] || !owner_pdc[slot_sym[slot]];
      slot_release[slot] = (slot_state[slot] == SLOT_STORED) && !slot_che_busy[slot] &&
          !slot_pdc_busy[slot] && pdsch_clear && pdcch_clear;
      free_next[slot] = (slot_state[slot] == SLOT_FREE || slot_release[slot]) &&
          !(slot_take && buf_slot_id == slot[RFL_BSLOT_W-1:0]);
    end
  end

  // Offer the lowest free slot
  reg [RFL_BSLOT_W-1:0] free_pick;
  always @(*) begin : pick_free
    integer slot;
    free_pick = {RFL_BSLOT_W{1'b0}};
    for (slot = RFL_NBSLOT - 1; slot >= 0; slot = slot - 1) begin
      if (free_next[slot]) begin
        free_pick = slot[RFL_BSLOT_W-1:0];
      end
    end
  end

  // Update slot states and consumer flags
  always @(posedge clk or negedge rst_n) begin : update_slots
    integer slot;
    if (!rst_n) begin
      for (slot = 0; slot < RFL_NBSLOT; slot = slot + 1) begin
        slot_state[slot] <= SLOT_FREE;
        slot_ctx[slot]   <= {RFL_CTX_W{1'b0}};
        slot_sym[slot]   <= {RFL_SYM_W{1'b0}};
      end
      slot_che_busy  <= {RFL_NBSLOT{1'b0}};
      slot_che_done  <= {RFL_NBSLOT{1'b0}};
      slot_enum_done <= {RFL_NBSLOT{1'b0}};
      slot_pdc_busy  <= {RFL_NBSLOT{1'b0}};
      slot_ready     <= 1'b0;
      buf_slot_id    <= {RFL_BSLOT_W{1'b0}};
    end else if (srst) begin
      for (slot = 0; slot < RFL_NBSLOT; slot = slot + 1) begin
        slot_state[slot] <= SLOT_FREE;
        slot_ctx[slot]   <= {RFL_CTX_W{1'b0}};
        slot_sym[slot]   <= {RFL_SYM_W{1'b0}};
      end
      slot_che_busy  <= {RFL_NBSLOT{1'b0}};
      slot_che_done  <= {RFL_NBSLOT{1'b0}};
      slot_enum_done <= {RFL_NBSLOT{1'b0}};
      slot_pdc_busy  <= {RFL_NBSLOT{1'b0}};
      slot_ready     <= 1'b1;
      buf_slot_id    <= {RFL_BSLOT_W{1'b0}};
    end else begin
      for (slot = 0; slot < RFL_NBSLOT; slot = slot + 1) begin
        if (slot_release[slot]) begin
          slot_state[slot] <= SLOT_FREE;
        end
        if (fft_sym_done && fft_done_slot == slot[RFL_BSLOT_W-1:0]) begin
          slot_state[slot] <= SLOT_STORED;
        end
        if (slot_take && buf_slot_id == slot[RFL_BSLOT_W-1:0]) begin
          slot_state[slot]     <= SLOT_WRITE;
          slot_ctx[slot]       <= fft_slot_ctx;
          slot_sym[slot]       <= fft_slot_sym;
          slot_che_done[slot]  <= 1'b0;
          slot_enum_done[slot] <= 1'b0;
        end
        if (buf_che_take && buf_che_take_slot == slot[RFL_BSLOT_W-1:0]) begin
          slot_che_busy[slot] <= 1'b1;
        end
        if (buf_che_fin && buf_che_fin_slot == slot[RFL_BSLOT_W-1:0]) begin
          slot_che_busy[slot] <= 1'b0;
          slot_che_done[slot] <= 1'b1;
        end
        if (buf_enum_fin && buf_enum_fin_slot == slot[RFL_BSLOT_W-1:0]) begin
          slot_enum_done[slot] <= 1'b1;
        end
        if (buf_pdc_take && buf_pdc_take_slot == slot[RFL_BSLOT_W-1:0]) begin
          slot_pdc_busy[slot] <= 1'b1;
        end
        if (buf_pdc_fin && buf_pdc_fin_slot == slot[RFL_BSLOT_W-1:0]) begin
          slot_pdc_busy[slot] <= 1'b0;
        end
      end
      slot_ready  <= |free_next;
      buf_slot_id <= free_pick;
    end
  end

  // Store the block exponents
  always @(posedge clk) begin
    if (fft_sym_done) begin
      slot_exp0[fft_done_slot] <= fft_done_exp0;
      slot_exp1[fft_done_slot] <= fft_done_exp1;
    end
  end

  // Flatten the table
  genvar entry;
  generate
    for (entry = 0; entry < RFL_NBSLOT; entry = entry + 1) begin : g_table
      assign buf_slot_state[entry*STATE_W+:STATE_W] = slot_state[entry];
      assign buf_slot_ctx[entry*RFL_CTX_W+:RFL_CTX_W] = slot_ctx[entry];
      assign buf_slot_sym[entry*RFL_SYM_W+:RFL_SYM_W] = slot_sym[entry];
      assign buf_slot_exp0[entry*RFL_EXP_W+:RFL_EXP_W] = slot_exp0[entry];
      assign buf_slot_exp1[entry*RFL_EXP_W+:RFL_EXP_W] = slot_exp1[entry];
    end
  endgenerate

endmodule
