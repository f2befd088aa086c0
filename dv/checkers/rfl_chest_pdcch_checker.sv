// PDCCH estimator assertions

module rfl_chest_pdcch_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        srst,
    input wire        buf_pdc_valid,
    input wire        pdc_buf_ready,
    input wire [ 3:0] buf_pdc_exp0,
    input wire [ 3:0] buf_pdc_exp1,
    input wire        pdc_buf_done,
    input wire        pdc_seq_req_valid,
    input wire        seq_req_ready,
    input wire [54:0] pdc_seq_req,
    input wire        che_cs_valid,
    input wire        cs_che_ready,
    input wire [144:0] che_cs_item,
    input wire        che_cs_abort,
    input wire        pdc_none,
    input wire        pdc_none_ctx,
    input wire [ 1:0] ctl_ctx_abort,
    input wire [ 1:0] fin_pend,
    input wire        busy,
    input wire        pkt_open,
    input wire [ 1:0] fifo_push,
    input wire [ 1:0] fifo_ready,
    input wire [ 1:0] queue_valid,
    input wire        ls_valid,
    input wire        dp_data,
    input wire [ 2:0] rd_out,
    input wire        pdc_rb_req
);

  wire in_reset = !rst_n || srst;

  // Handshakes held stable
  a_cs_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      che_cs_valid && !cs_che_ready |=> che_cs_valid && $stable(che_cs_item))
  else $error("control-stream item changed before it was taken");

  a_seq_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      pdc_seq_req_valid && !seq_req_ready |=> pdc_seq_req_valid && $stable(pdc_seq_req))
  else $error("sequence request changed before it was taken");

  // Jobs: the FFT's exponents stay within 13, one done per job
  a_exp_range :
  assert property (@(posedge clk) disable iff (in_reset)
      buf_pdc_valid && pdc_buf_ready |-> buf_pdc_exp0 <= 4'd13 && buf_pdc_exp1 <= 4'd13)
  else $error("PDCCH job with a block exponent above 13");

  reg done_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen <= 1'b0;
    end else if (srst || (buf_pdc_valid && pdc_buf_ready)) begin
      done_seen <= 1'b0;
    end else if (pdc_buf_done) begin
      done_seen <= 1'b1;
    end
  end

  a_done_once :
  assert property (@(posedge clk) disable iff (in_reset) pdc_buf_done |-> $past(busy) && !done_seen)
  else $error("PDCCH done outside a job or twice");

  a_reads_bounded :
  assert property (@(posedge clk) disable iff (in_reset) rd_out <= 3'd3)
  else $error("too many PDCCH reads in flight");

  a_reads_in_job :
  assert property (@(posedge clk) disable iff (in_reset) pdc_rb_req |-> busy)
  else $error("PDCCH read outside a job");

  // The item queue never overflows, and the squarers see a pilot every second cycle at most
  a_queue_room :
  assert property (@(posedge clk) disable iff (in_reset) (fifo_push & ~fifo_ready) == 2'b00)
  else $error("PDCCH item pushed into a full queue");

  a_queues_paired :
  assert property (@(posedge clk) disable iff (in_reset) queue_valid[0] |-> queue_valid[1])
  else $error("PDCCH estimate queued without its values");

  a_pilot_spacing :
  assert property (@(posedge clk) disable iff (in_reset) ls_valid |=> !ls_valid)
  else $error("pass-1 pilots closer than two cycles");

  a_data_spacing :
  assert property (@(posedge clk) disable iff (in_reset) dp_data |=> !dp_data)
  else $error("pass-2 data REs closer than two cycles");

  // Packet ends
  a_abort_open :
  assert property (@(posedge clk) disable iff (in_reset) che_cs_valid && che_cs_abort |-> pkt_open)
  else $error("abort item for a packet that is not open");

  reg [1:0] none_ok_q;
  always @(posedge clk) none_ok_q <= fin_pend & ctl_ctx_abort;

  a_none_pending :
  assert property (@(posedge clk) disable iff (in_reset)
      pdc_none |-> (pdc_none_ctx ? none_ok_q[1] : none_ok_q[0]))
  else $error("PDCCH none for a context without an aborted PDCCH output");

endmodule
