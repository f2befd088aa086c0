// RE buffer slot ownership checker

module rfl_buffers_slots_checker #(
    parameter int NSLOT = 4,
    parameter int NSYM = 14
) (
    input logic clk,
    input logic rst_n,
    input logic srst,
    input logic [1:0] ctl_ctx_valid,
    input logic [1:0] ctl_ctx_abort,
    input logic fft_slot_req,
    input logic buf_slot_ready,
    input logic [1:0] buf_slot_id,
    input logic fft_sym_done,
    input logic [1:0] fft_done_slot,
    input logic [1:0] buf_job_act,
    input logic [1:0] buf_job_hold,
    input logic [2*NSYM-1:0] buf_job_dm,
    input logic [2*NSYM-1:0] buf_job_use,
    input logic buf_che_take,
    input logic [1:0] buf_che_take_slot,
    input logic buf_che_fin,
    input logic [1:0] buf_che_fin_slot,
    input logic buf_enum_fin,
    input logic [1:0] buf_enum_fin_slot,
    input logic [1:0] buf_pdc_live,
    input logic [2*NSYM-1:0] buf_pdc_need,
    input logic buf_pdc_take,
    input logic [1:0] buf_pdc_take_slot,
    input logic buf_pdc_fin,
    input logic [1:0] buf_pdc_fin_slot,
    input logic [2*NSLOT-1:0] buf_slot_state,
    input logic [NSLOT-1:0] buf_slot_ctx,
    input logic [4*NSLOT-1:0] buf_slot_sym,
    input logic [NSLOT-1:0] slot_release
);

  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_WRITE = 2'd1;
  localparam logic [1:0] SLOT_STORED = 2'd2;

  logic [NSLOT-1:0] chk_read_che;
  logic [NSLOT-1:0] chk_read_enum;
  logic [NSLOT-1:0] chk_che_open;
  logic [NSLOT-1:0] chk_pdc_open;
  logic [NSLOT-1:0] chk_needed;
  logic [NSLOT-1:0] chk_free;
  logic chk_free_seen;

  wire take = fft_slot_req && buf_slot_ready;

  function automatic logic [1:0] state_of(input logic [1:0] slot);
    state_of = buf_slot_state[slot*2+:2];
  endfunction

  // Follow each slot's reads apart from the slot manager's own flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || srst) begin
      chk_read_che  <= '0;
      chk_read_enum <= '0;
      chk_che_open  <= '0;
      chk_pdc_open  <= '0;
      chk_free_seen <= 1'b0;
    end else begin
      for (int slot = 0; slot < NSLOT; slot++) begin
        if (take && buf_slot_id == slot) begin
          chk_read_che[slot]  <= 1'b0;
          chk_read_enum[slot] <= 1'b0;
        end
        if (buf_che_take && buf_che_take_slot == slot) chk_che_open[slot] <= 1'b1;
        if (buf_che_fin && buf_che_fin_slot == slot) begin
          chk_che_open[slot] <= 1'b0;
          chk_read_che[slot] <= 1'b1;
        end
        if (buf_enum_fin && buf_enum_fin_slot == slot) chk_read_enum[slot] <= 1'b1;
        if (buf_pdc_take && buf_pdc_take_slot == slot) chk_pdc_open[slot] <= 1'b1;
        if (buf_pdc_fin && buf_pdc_fin_slot == slot) chk_pdc_open[slot] <= 1'b0;
      end
      chk_free_seen <= |(chk_free & ~(NSLOT'(take) << buf_slot_id)) || |slot_release;
    end
  end

  // Decide which stored symbols a reader still needs
  always_comb begin
    for (int slot = 0; slot < NSLOT; slot++) begin
      automatic logic owner = buf_slot_ctx[slot];
      automatic int symbol = int'(buf_slot_sym[slot*4+:4]);
      automatic logic owner_live = ctl_ctx_valid[owner] && buf_job_act[owner] && !ctl_ctx_abort[owner];
      automatic logic in_slot = symbol < NSYM;
      chk_free[slot] = buf_slot_state[slot*2+:2] == SLOT_FREE;
      chk_needed[slot] = chk_che_open[slot] || chk_pdc_open[slot]
          || (owner_live && buf_job_hold[owner])
          || (owner_live && in_slot && buf_job_dm[owner*NSYM+symbol] && !chk_read_che[slot])
          || (owner_live && in_slot && buf_job_use[owner*NSYM+symbol] && !chk_read_enum[slot])
          || (buf_pdc_live[owner] && in_slot && buf_pdc_need[owner*NSYM+symbol]);
    end
  end

  // Readers take a stored symbol, the chest and the enumerator once each
  a_done_write : assert property (@(posedge clk) disable iff (!rst_n || srst)
      fft_sym_done |-> state_of(fft_done_slot) == SLOT_WRITE)
  else $error("symbol stored into slot %0d that was not taken", fft_done_slot);

  a_che_once : assert property (@(posedge clk) disable iff (!rst_n || srst)
      buf_che_take |-> state_of(buf_che_take_slot) == SLOT_STORED && !chk_che_open[buf_che_take_slot]
                       && !chk_read_che[buf_che_take_slot])
  else $error("chest read of slot %0d that is not stored or was read", buf_che_take_slot);

  a_che_fin_open : assert property (@(posedge clk) disable iff (!rst_n || srst)
      buf_che_fin |-> chk_che_open[buf_che_fin_slot])
  else $error("chest finished slot %0d that it had not taken", buf_che_fin_slot);

  a_enum_once : assert property (@(posedge clk) disable iff (!rst_n || srst)
      buf_enum_fin |-> state_of(buf_enum_fin_slot) == SLOT_STORED && !chk_read_enum[buf_enum_fin_slot])
  else $error("enumerator finished slot %0d twice or before it was stored", buf_enum_fin_slot);

  a_pdc_once : assert property (@(posedge clk) disable iff (!rst_n || srst)
      buf_pdc_take |-> state_of(buf_pdc_take_slot) == SLOT_STORED && !chk_pdc_open[buf_pdc_take_slot])
  else $error("PDCCH read of slot %0d that is not stored or is open", buf_pdc_take_slot);

  a_pdc_fin_open : assert property (@(posedge clk) disable iff (!rst_n || srst)
      buf_pdc_fin |-> chk_pdc_open[buf_pdc_fin_slot])
  else $error("PDCCH estimator finished slot %0d that it had not taken", buf_pdc_fin_slot);

  // Ownership: a slot is given only when free, and released exactly when no
  // reader needs it
  a_ready_free : assert property (@(posedge clk) disable iff (!rst_n || srst)
      buf_slot_ready |-> state_of(buf_slot_id) == SLOT_FREE)
  else $error("slot %0d offered while in use", buf_slot_id);

  a_offer : assert property (@(posedge clk) disable iff (!rst_n || srst)
      chk_free_seen |-> buf_slot_ready)
  else $error("a free slot was not offered");

  for (genvar slot = 0; slot < NSLOT; slot++) begin : g_slot
    a_state_known : assert property (@(posedge clk) disable iff (!rst_n || srst)
        buf_slot_state[slot*2+:2] != 2'd3)
    else $error("slot %0d in an unknown state", slot);

    a_release_unneeded : assert property (@(posedge clk) disable iff (!rst_n || srst)
        slot_release[slot] |-> !chk_needed[slot])
    else $error("slot %0d released while a reader still needs it", slot);

    a_release_prompt : assert property (@(posedge clk) disable iff (!rst_n || srst)
        buf_slot_state[slot*2+:2] == SLOT_STORED && !chk_needed[slot] |-> slot_release[slot])
    else $error("slot %0d kept after its last reader", slot);
  end

endmodule
