// Sequence generator assertions

module rfl_seqgen_checker #(
    parameter int NUSER = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             srst,
    input logic [NUSER-1:0] usr_req_valid,
    input logic [NUSER-1:0] seq_req_ready,
    input logic [NUSER-1:0] seq_out_valid,
    input logic [NUSER-1:0] usr_out_ready,
    input logic [     23:0] seq_out_data,
    input logic             seq_out_last
);

  // Grant and output ownership
  a_ready_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(seq_req_ready));

  a_valid_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(seq_out_valid));

  a_ready_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (seq_req_ready & ~usr_req_valid) == '0);

  a_no_ready_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) srst |-> seq_req_ready == '0);

  // One request at a time
  a_accept_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n) (|seq_req_ready) |-> seq_out_valid == '0);

  // Output word held until taken
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|(seq_out_valid & ~usr_out_ready)) && !srst |=>
      (seq_out_valid == $past(
      seq_out_valid
  )) && $stable(
      seq_out_data
  ) && $stable(
      seq_out_last
  ));

  a_out_dropped_by_reset :
  assert property (@(posedge clk) disable iff (!rst_n) srst |=> seq_out_valid == '0);

endmodule
