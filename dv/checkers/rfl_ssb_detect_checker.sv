// SSB detection assertions

module rfl_ssb_detect_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        srst,
    input logic        ssb_fft_req_valid,
    input logic        fft_ssb_req_ready,
    input logic [ 9:0] ssb_fft_req_pos,
    input logic [15:0] ssb_fft_req_rot,
    input logic [15:0] ssb_fft_req_phase,
    input logic        fft_ssb_skip,
    input logic        fft_ssb_valid,
    input logic        fft_ssb_last,
    input logic        ssb_seq_req_valid,
    input logic        seq_req_ready,
    input logic [30:0] ssb_seq_req_cinit,
    input logic [16:0] ssb_seq_req_start,
    input logic [ 6:0] ssb_seq_req_words,
    input logic        ssb_cs_valid,
    input logic        cs_ssb_ready,
    input logic        ssb_cs_last,
    input logic        ssb_cs_abort,
    input logic        ssb_cs_final,
    input logic [10:0] ssb_cs_sc,
    input logic [ 3:0] ssb_cs_sym,
    input logic [23:0] ssb_cs_y0,
    input logic [23:0] ssb_cs_h0,
    input logic        ram_a_stream_wen,
    input logic        ram_b_stream_wen,
    input logic        sm_wen,
    input logic        sm_ren,
    input logic        sss_ren,
    input logic        pass_active,
    input logic        dm_ren,
    input logic        look_front,
    input logic        front_eref_take,
    input logic        front_word_valid,
    input logic [ 7:0] front_word_sc,
    input logic        front_word_ant,
    input logic        ssb_search_done,
    input logic        ssb_meas_post,
    input logic        ssb_trk_valid,
    input logic        ctl_ssb_mu,
    input logic        sym_win_valid,
    input logic        sym_win_first,
    input logic        main_window,
    input logic        main_busy,
    input logic        job_conn,
    input logic        job_fill
);

  // One SSB request outstanding: from its handshake to its last word or skip
  logic outstanding;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= 1'b0;
    else if (srst) outstanding <= 1'b0;
    else if (ssb_fft_req_valid && fft_ssb_req_ready) outstanding <= 1'b1;
    else if (fft_ssb_skip || (fft_ssb_valid && fft_ssb_last)) outstanding <= 1'b0;
  end

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) ssb_fft_req_valid |-> !outstanding);

  a_fft_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      ssb_fft_req_valid && !fft_ssb_req_ready |=> ssb_fft_req_valid && $stable(
      ssb_fft_req_pos
  ) && $stable(
      ssb_fft_req_rot
  ) && $stable(
      ssb_fft_req_phase
  ));

  a_words_requested :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      fft_ssb_valid || fft_ssb_skip |-> outstanding);

  a_seq_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      ssb_seq_req_valid && !seq_req_ready |=> ssb_seq_req_valid && $stable(
      ssb_seq_req_cinit
  ) && $stable(
      ssb_seq_req_start
  ) && $stable(
      ssb_seq_req_words
  ));

  a_cs_item_held :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      ssb_cs_valid && !cs_ssb_ready |=> ssb_cs_valid && $stable(
      ssb_cs_last
  ) && $stable(
      ssb_cs_abort
  ) && $stable(
      ssb_cs_final
  ) && $stable(
      ssb_cs_sc
  ) && $stable(
      ssb_cs_sym
  ) && $stable(
      ssb_cs_y0
  ) && $stable(
      ssb_cs_h0
  ));

  // Nothing is requested or offered after a soft reset has started
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      srst |=> !ssb_fft_req_valid && !ssb_seq_req_valid && !ssb_cs_valid);

  a_no_events_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      srst |-> !ssb_search_done && !ssb_meas_post && !ssb_trk_valid);

  // The working store has one user per port in every cycle
  a_ram_a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_a_stream_wen && sm_wen));

  a_ram_b_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_b_stream_wen && sm_wen));

  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({sm_ren, sss_ren, pass_active, dm_ren}));

  // The shared m-sequence lookup has one user in every cycle
  a_one_lookup :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      $onehot0({look_front, sm_ren, sss_ren, pass_active}));

  // Main windows never overlap, so one count of samples left serves them
  a_one_main_window :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      sym_win_valid && sym_win_first |-> !main_window);

  // A neighbour's symbol taken as a fill with a 30 kHz SSB finds the FFT
  // transforming no main symbol
  a_fill_with_room :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      $rose(ssb_fft_req_valid) && job_conn && job_fill && ctl_ssb_mu |-> !main_busy);

  // A cell's reference exponent comes from the first word of a symbol
  a_eref_first_word :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      front_eref_take |-> front_word_valid && (front_word_sc == 8'd0) && !front_word_ant);

endmodule
