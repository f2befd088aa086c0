// Equalizer assertions

module rfl_equalizer_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        srst,
    input logic        che_eq_valid,
    input logic        eq_che_ready,
    input logic [ 3:0] eq_slot,
    input logic        eq_push,
    input logic        eq_fifo_ready,
    input logic        m_data_tvalid,
    input logic        m_data_tready,
    input logic [63:0] m_data_tdata,
    input logic        m_data_tlast,
    input logic [15:0] m_data_tuser,
    input logic        eq_job_done,
    input logic        eq_out_idle
);

  localparam logic [3:0] SLOT_LAST = 4'd12;

  // Data stream: a presented beat stays, unchanged, until it is taken
  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_data_tvalid && !m_data_tready |=>
      m_data_tvalid && $stable(
      m_data_tdata
  ) && $stable(
      m_data_tlast
  ) && $stable(
      m_data_tuser
  ));

  a_tuser_pad_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_data_tvalid |-> m_data_tuser[15:9] == '0);

  // A layer-1 beat follows the layer-0 beat of the same resource element
  logic        taken_layer0;
  logic [14:0] taken_place;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_layer0 <= 1'b0;
      taken_place  <= '0;
    end else if (m_data_tvalid && m_data_tready) begin
      taken_layer0 <= !m_data_tdata[63] && !m_data_tuser[8];
      taken_place  <= m_data_tdata[62:48];
    end
  end

  a_layer1_after_layer0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_data_tvalid && m_data_tdata[63] |-> taken_layer0 && taken_place == m_data_tdata[62:48]);

  a_abort_beat_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_data_tvalid && m_data_tuser[8] |-> m_data_tlast && m_data_tdata == '0);

  a_idle_means_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n) eq_out_idle |-> !m_data_tvalid);

  // Input: one item per period, none during a soft reset
  a_ready_at_period_end :
  assert property (@(posedge clk) disable iff (!rst_n) eq_che_ready |-> eq_slot == SLOT_LAST && !srst);

  // Input: not ready in reset, nor in the first cycle after it
  a_ready_after_reset :
  assert property (@(posedge clk) !rst_n || $past(!rst_n) |-> !eq_che_ready);

  // The admission rule keeps the output queue from overflowing
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) eq_push |-> eq_fifo_ready);

  a_no_report_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) srst |-> !eq_job_done);

endmodule
