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
    input logic [31:0] nco_phase
);

  // The phase after every pair is the phase before plus NCO_FREQ and the
  // loop word of that cycle, whatever firmware or the loop wrote; only the
  // resets clear it
  a_phase_continuous : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(srst) |->
      nco_phase == $past(nco_phase) + ($past(nco_step) ? $past(nco_freq) + $past(nco_trk) : 32'd0));
  a_phase_cleared : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(srst) |-> nco_phase == 32'd0);

  // The loop word changes only with its update strobe
  a_word_held : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(srst) |->
      nco_trk == ($past(nco_trk_load) ? $past(nco_trk_freq) : $past(nco_trk)));
  a_word_cleared : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(srst) |-> nco_trk == 32'd0);

endmodule
