// NCO continuity assertions

module rfl_ingress_nco_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        srst,
    input logic        nco_step,
    input logic [31:0] nco_freq,
    input logic [31:0] nco_trk_freq,
    input logic        nco_trk_load,
    input logic [31:0] nco_trk,
    input logic [31:0] nco_inc,
    input logic        nco_add,
    input logic [31:0] nco_phase
);

  // Each pair's increment is NCO_FREQ plus the loop word of the pair's own
  // cycle, whatever firmware or the loop wrote, and it is added to the phase
  // in the next cycle; only the resets clear the phase
  a_increment : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(nco_step) && !$past(srst) |-> nco_inc == $past(nco_freq) + $past(nco_trk));
  a_add_after_step : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(srst) |-> nco_add == $past(nco_step));
  a_phase_continuous : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(srst) |->
      nco_phase == $past(nco_phase) + ($past(nco_add) ? $past(nco_inc) : 32'd0));
  a_phase_cleared : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(srst) |-> nco_phase == 32'd0 && !nco_add);

  // A pair never meets the add of the pair before it, so the phase it reads
  // holds every earlier increment
  a_no_step_on_add : assert property (@(posedge clk) disable iff (!rst_n)
      nco_step |-> !nco_add);

  // The loop word changes only with its update strobe
  a_word_held : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(srst) |->
      nco_trk == ($past(nco_trk_load) ? $past(nco_trk_freq) : $past(nco_trk)));
  a_word_cleared : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(srst) |-> nco_trk == 32'd0);

endmodule
