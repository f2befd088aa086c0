// Symbol timing assertions

module rfl_symbol_timing_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        srst,
    input logic        ing_smp_valid,
    input logic        ctl_grid_start,
    input logic [ 6:0] st_win,
    input logic        sym_win_valid,
    input logic [10:0] sym_win_idx,
    input logic        sym_win_first,
    input logic        sym_win_last,
    input logic [ 3:0] sym_win_sym,
    input logic [ 4:0] sym_win_slot,
    input logic [ 0:0] sym_win_ctx,
    input logic        sym_win_mu,
    input logic        sym_sym_end,
    input logic [ 3:0] sym_end_sym,
    input logic        sym_grid_run,
    input logic        sym_grid_started,
    input logic        sym_mu,
    input logic [ 3:0] sym_sym
);

  localparam int MIN_SPACING = 8;

  function automatic int cp_nominal(logic mu, logic [3:0] sym);
    if (mu) return (sym == 0) ? 88 : 72;
    return (sym == 0 || sym == 7) ? 160 : 144;
  endfunction

  function automatic int fft_size(logic mu);
    return mu ? 1024 : 2048;
  endfunction

  int unsigned chk_since_sample;
  logic        chk_sample_d;
  int          chk_next_pos;
  int          chk_pos;
  int          chk_win_start;
  int          chk_win_w;
  bit          chk_win_seen;
  int          chk_win_count;
  logic [10:0] chk_win_idx_prev;
  logic [ 3:0] chk_win_sym;
  logic [ 4:0] chk_win_slot;
  logic [ 0:0] chk_win_ctx;
  logic        chk_win_mu;
  int          chk_length;
  int          chk_slip;

  always_comb begin
    chk_pos = sym_grid_started ? 0 : chk_next_pos;
    chk_length = chk_pos + 1;
    chk_slip = chk_length - (cp_nominal(sym_mu, sym_end_sym) + fft_size(sym_mu));
  end

  // Follow the position of each sample in its symbol, one cycle behind the input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_since_sample <= MIN_SPACING;
      chk_sample_d     <= 1'b0;
      chk_next_pos     <= 0;
      chk_win_seen     <= 1'b0;
      chk_win_count    <= 0;
    end else begin
      chk_sample_d <= ing_smp_valid && !srst && !ctl_grid_start;
      if (ing_smp_valid) begin
        chk_since_sample <= 1;
      end else if (chk_since_sample < MIN_SPACING) begin
        chk_since_sample <= chk_since_sample + 1;
      end
      if (srst || ctl_grid_start) begin
        chk_win_seen  <= 1'b0;
        chk_win_count <= 0;
      end
      if (chk_sample_d && (sym_grid_run || sym_grid_started)) begin
        chk_next_pos <= sym_sym_end ? 0 : chk_pos + 1;
        if (sym_win_valid && sym_win_first) begin
          chk_win_start <= chk_pos;
          chk_win_w     <= int'(st_win);
          chk_win_seen  <= 1'b1;
        end
        if (sym_sym_end) begin
          chk_win_seen <= 1'b0;
        end
      end
      if (sym_win_valid) begin
        chk_win_count    <= sym_win_first ? 1 : chk_win_count + 1;
        chk_win_idx_prev <= sym_win_idx;
        if (sym_win_first) begin
          chk_win_sym  <= sym_win_sym;
          chk_win_slot <= sym_win_slot;
          chk_win_ctx  <= sym_win_ctx;
          chk_win_mu   <= sym_win_mu;
        end
      end
    end
  end

  // Input spacing that the unit relies on
  a_sample_spacing : assert property (@(posedge clk) disable iff (!rst_n)
      ing_smp_valid |-> chk_since_sample >= MIN_SPACING);

  // Outputs only for samples of a running grid
  a_window_needs_sample : assert property (@(posedge clk) disable iff (!rst_n)
      sym_win_valid |-> chk_sample_d && sym_grid_run);
  a_end_needs_sample : assert property (@(posedge clk) disable iff (!rst_n)
      sym_sym_end |-> chk_sample_d && sym_grid_run);
  a_end_is_current : assert property (@(posedge clk) disable iff (!rst_n)
      sym_sym_end |-> sym_end_sym == sym_sym);

  // A symbol is at most one sample longer or shorter than nominal, so the
  // grid and the window move at most one sample per symbol
  a_one_slip_per_symbol : assert property (@(posedge clk) disable iff (!rst_n)
      chk_sample_d && sym_sym_end && !sym_grid_started |-> (chk_slip >= -1) && (chk_slip <= 1));

  // The window starts w samples before the end of the CP, inside its ISI-free part
  a_window_at_placement : assert property (@(posedge clk) disable iff (!rst_n)
      chk_sample_d && sym_sym_end && chk_win_seen |->
      chk_win_start == cp_nominal(sym_mu, sym_end_sym) + chk_slip - chk_win_w);
  a_window_isi_free : assert property (@(posedge clk) disable iff (!rst_n)
      chk_sample_d && sym_sym_end && chk_win_seen |->
      chk_win_start >= cp_nominal(sym_mu, sym_end_sym) - chk_win_w - 1);
  a_window_inside_symbol : assert property (@(posedge clk) disable iff (!rst_n)
      chk_sample_d && sym_sym_end && chk_win_seen |->
      chk_win_start + fft_size(sym_mu) <= chk_length);

  // Exactly N samples per window, numbered (n - w) mod N, with stable tags
  a_first_index : assert property (@(posedge clk) disable iff (!rst_n)
      sym_win_valid && sym_win_first |->
      32'(sym_win_idx) == (fft_size(sym_win_mu) - int'(st_win)) % fft_size(sym_win_mu));
  a_index_step : assert property (@(posedge clk) disable iff (!rst_n)
      sym_win_valid && !sym_win_first |->
      32'(sym_win_idx) == (32'(chk_win_idx_prev) + 1) % fft_size(sym_win_mu));
  a_window_count : assert property (@(posedge clk) disable iff (!rst_n)
      sym_win_valid && sym_win_last |->
      (sym_win_first ? 1 : chk_win_count + 1) == fft_size(sym_win_mu));
  a_last_index : assert property (@(posedge clk) disable iff (!rst_n)
      sym_win_valid |-> sym_win_last == (sym_win_first ? fft_size(sym_win_mu) == 1 :
      chk_win_count + 1 == fft_size(sym_win_mu)));
  a_tags_stable : assert property (@(posedge clk) disable iff (!rst_n)
      sym_win_valid && !sym_win_first |->
      sym_win_sym == chk_win_sym && sym_win_slot == chk_win_slot &&
      sym_win_ctx == chk_win_ctx && sym_win_mu == chk_win_mu);

endmodule
