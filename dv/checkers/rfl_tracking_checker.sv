// Tracking assertions

module rfl_tracking_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        srst,
    input logic        ctl_trk_time_en,
    input logic        sym_grid_run,
    input logic        sym_sym_end,
    input logic [ 3:0] sym_slip_pending,
    input logic        sym_cpc_valid,
    input logic        che_trk_valid,
    input logic        che_trk_dphase_valid,
    input logic        ssb_trk_valid,
    input logic        cp_pend,
    input logic        dslope_pend,
    input logic        dphase_pend,
    input logic        ssb_phase_pend,
    input logic        ssb_slope_pend,
    input logic        eq_trk_rd_en,
    input logic [ 3:0] eq_trk_rd_sym,
    input logic        rec_rd_en,
    input logic        rec_rd_wait,
    input logic [31:0] trk_freq,
    input logic        trk_freq_update,
    input logic        trk_slip_req,
    input logic [15:0] trk_slips,
    input logic        trk_lost,
    input logic        trk_lost_ev,
    input logic        trk_unlock,
    input logic        trk_unlock_ev,
    input logic [15:0] trk_rec_phase,
    input logic [15:0] trk_rec_window
);

  // Slip requests since the last symbol end
  int chk_slips_in_symbol;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_slips_in_symbol <= 0;
    end else if (srst || sym_sym_end) begin
      chk_slips_in_symbol <= 0;
    end else if (trk_slip_req) begin
      chk_slips_in_symbol <= chk_slips_in_symbol + 1;
    end
  end

  // At most one tracking slip per symbol, only from a running grid with the
  // timing loop on, and only when no other slip waits
  a_one_slip_per_symbol : assert property (@(posedge clk) disable iff (!rst_n)
      trk_slip_req |-> chk_slips_in_symbol == 0);
  a_slip_after_symbol_end : assert property (@(posedge clk) disable iff (!rst_n)
      trk_slip_req |-> $past(sym_sym_end, 2) && $past(sym_grid_run, 2) && $past(ctl_trk_time_en, 2)
      && ($past(sym_slip_pending) == 4'd0));
  a_slip_counted : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(srst) |-> trk_slips == $past(trk_slips) + 16'(trk_slip_req));

  // The NCO word moves only with its update strobe, at a symbol end
  a_freq_at_update : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(srst) && !trk_freq_update |-> trk_freq == $past(trk_freq));
  a_update_at_symbol_end : assert property (@(posedge clk) disable iff (!rst_n)
      trk_freq_update |-> $past(sym_sym_end) && $past(sym_grid_run));

  // No reference is lost: a capture never finds its kind still waiting
  a_cp_not_lost : assert property (@(posedge clk) disable iff (!rst_n)
      sym_cpc_valid && !srst |-> !cp_pend);
  a_slope_not_lost : assert property (@(posedge clk) disable iff (!rst_n)
      che_trk_valid && !srst |-> !dslope_pend);
  a_dphase_not_lost : assert property (@(posedge clk) disable iff (!rst_n)
      che_trk_dphase_valid && !srst |-> !dphase_pend);
  a_ssb_not_lost : assert property (@(posedge clk) disable iff (!rst_n)
      ssb_trk_valid && !srst |-> !ssb_phase_pend && !ssb_slope_pend);

  // Status events mark the rising edge of their status
  a_lost_event : assert property (@(posedge clk) disable iff (!rst_n)
      trk_lost_ev |-> trk_lost && !$past(trk_lost));
  a_lost_rise : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(srst) && trk_lost && !$past(trk_lost) |-> trk_lost_ev);
  a_unlock_event : assert property (@(posedge clk) disable iff (!rst_n)
      trk_unlock_ev |-> trk_unlock && !$past(trk_unlock));
  a_unlock_rise : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(srst) && trk_unlock && !$past(trk_unlock) |-> trk_unlock_ev);

  // Record reads: a read address inside the two contexts, and the read data
  // held between reads
  a_read_symbol : assert property (@(posedge clk) disable iff (!rst_n)
      eq_trk_rd_en |-> eq_trk_rd_sym < 4'd14);
  // The engine's record read waits only for the equalizer, whose reads come
  // at most two cycles in a row, so an item is never held up for long
  int chk_read_waits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_read_waits <= 0;
    end else if (srst || !(rec_rd_en && rec_rd_wait)) begin
      chk_read_waits <= 0;
    end else begin
      chk_read_waits <= chk_read_waits + 1;
    end
  end

  a_engine_read_wait : assert property (@(posedge clk) disable iff (!rst_n)
      chk_read_waits <= 2);
  a_read_held : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(srst) && !$past(eq_trk_rd_en) |->
      (trk_rec_phase == $past(trk_rec_phase)) && (trk_rec_window == $past(trk_rec_window)));

endmodule
