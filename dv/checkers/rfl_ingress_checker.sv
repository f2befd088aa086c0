// Ingress assertions

module rfl_ingress_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        srst,
    input logic        in_valid,
    input logic        ing_push,
    input logic        ing_drop,
    input logic        ing_drain,
    input logic [ 4:0] ing_fifo_level,
    input logic [12:1] ing_stage,
    input logic        ing_smp_valid,
    input logic [31:0] ing_time,
    input logic        ing_overrun,
    input logic [31:0] ing_drops,
    input logic        ing_pwr_ready
);

  localparam int FIFO_DEPTH = 16;
  localparam int DRAIN_GAP = 8;
  localparam int SHARED_STAGES = 8;

  int unsigned chk_since_drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_since_drain <= DRAIN_GAP;
    end else if (srst) begin
      chk_since_drain <= DRAIN_GAP;
    end else if (ing_drain) begin
      chk_since_drain <= 1;
    end else if (chk_since_drain < DRAIN_GAP) begin
      chk_since_drain <= chk_since_drain + 1;
    end
  end

  // FIFO level and drops
  a_level_bound : assert property (@(posedge clk) disable iff (!rst_n)
      ing_fifo_level <= FIFO_DEPTH);
  a_drop_only_full : assert property (@(posedge clk) disable iff (!rst_n)
      ing_drop |-> (ing_fifo_level == FIFO_DEPTH) && ing_push);
  a_full_drops : assert property (@(posedge clk) disable iff (!rst_n)
      (ing_push && (ing_fifo_level == FIFO_DEPTH)) |-> ing_drop);
  a_no_push_in_srst : assert property (@(posedge clk) disable iff (!rst_n)
      srst |-> !ing_push);
  a_drain_not_empty : assert property (@(posedge clk) disable iff (!rst_n)
      ing_drain |-> ing_fifo_level != 0);
  a_level_step : assert property (@(posedge clk) disable iff (!rst_n)
      !srst && !$past(srst) && $past(rst_n) |->
      ing_fifo_level == $past(ing_fifo_level) + ($past(ing_push) && !$past(ing_drop))
                        - $past(ing_drain));

  // Drain spacing and shared resources
  a_drain_gap : assert property (@(posedge clk) disable iff (!rst_n)
      ing_drain |-> chk_since_drain >= DRAIN_GAP);
  a_one_pair_shared : assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(ing_stage[SHARED_STAGES:1]));

  // Counters
  a_time_step : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> ing_time == $past(ing_time) + 32'($past(in_valid)));
  a_overrun_pulse : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(srst) |-> ing_overrun == $past(ing_drop));
  a_drops_step : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(srst) |-> ing_drops == $past(ing_drops) + 32'($past(ing_drop)));

  // Soft reset empties the pipeline
  a_srst_quiet : assert property (@(posedge clk) disable iff (!rst_n)
      $past(srst) |-> !ing_smp_valid && !ing_pwr_ready && (ing_fifo_level == 0) && (ing_drops == 0));

endmodule
