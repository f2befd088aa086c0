// Equalizer output stage and data stream master

module rfl_eq_out #(
    parameter integer DEPTH = 4,
    parameter integer AW = 2
) (
    clk,
    rst_n,
    srst,
    eq_push,
    eq_push_beat,
    eq_push_data,
    eq_push_last,
    eq_push_abort,
    eq_push_tag,
    eq_push_ctx,
    eq_out_level,
    m_data_tvalid,
    m_data_tready,
    m_data_tdata,
    m_data_tlast,
    m_data_tuser,
    eq_job_done,
    eq_job_ctx,
    eq_job_aborted,
    eq_job_beats,
    eq_out_idle
);

  `include "rfl_defs.vh"

  // Queue entry fields
  localparam integer ENT_DATA_LSB = 0;
  localparam integer ENT_BEAT_BIT = ENT_DATA_LSB + RFL_AXIS_W;
  localparam integer ENT_LAST_BIT = ENT_BEAT_BIT + 1;
  localparam integer ENT_ABORT_BIT = ENT_LAST_BIT + 1;
  localparam integer ENT_TAG_LSB = ENT_ABORT_BIT + 1;
  localparam integer ENT_CTX_LSB = ENT_TAG_LSB + RFL_TAG_W;
  localparam integer ENT_W = ENT_CTX_LSB + RFL_CTX_W;
  localparam integer TUSER_PAD_W = RFL_TUSER_W - RFL_TAG_W - 1;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire eq_push;
  input wire eq_push_beat;
  input wire [RFL_AXIS_W-1:0] eq_push_data;
  input wire eq_push_last;
  input wire eq_push_abort;
  input wire [RFL_TAG_W-1:0] eq_push_tag;
  input wire [RFL_CTX_W-1:0] eq_push_ctx;
  output wire [AW:0] eq_out_level;
  output reg m_data_tvalid;
  input wire m_data_tready;
  output reg [RFL_AXIS_W-1:0] m_data_tdata;
  output reg m_data_tlast;
  output wire [RFL_TUSER_W-1:0] m_data_tuser;
  output wire eq_job_done;
  output wire [RFL_CTX_W-1:0] eq_job_ctx;
  output wire eq_job_aborted;
  output wire [RFL_BEAT_CNT_W-1:0] eq_job_beats;
  output wire eq_out_idle;

  wire eq_head_valid;
  wire [ENT_W-1:0] eq_head;
  wire eq_pop;

  // The equalizer admits an item only when the queue has room for it, so the
  // queue is never full at a push. The checker asserts this.
  /* verilator lint_off UNUSEDSIGNAL */
  wire eq_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  reg eq_out_abort;
  reg [RFL_TAG_W-1:0] eq_out_tag;
  reg [RFL_CTX_W-1:0] eq_out_ctx;
  reg eq_out_report;
  reg eq_open;
  reg [RFL_TAG_W-1:0] eq_open_tag;
  reg eq_close_pend;
  reg [RFL_BEAT_CNT_W-1:0] eq_beat_count;

  rfl_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(DEPTH),
      .AW   (AW)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .srst(srst),
      .in_valid(eq_push),
      .in_ready(eq_fifo_ready),
      .in_data({eq_push_ctx, eq_push_tag, eq_push_abort, eq_push_last, eq_push_beat, eq_push_data}),
      .out_valid(eq_head_valid),
      .out_ready(eq_pop),
      .out_data(eq_head),
      .fifo_level(eq_out_level)
  );

  wire eq_head_beat = eq_head[ENT_BEAT_BIT];
  wire eq_take = m_data_tvalid && m_data_tready;
  wire eq_slot_free = !m_data_tvalid || eq_take;
  wire eq_open_next = eq_take ? !m_data_tlast : eq_open;

  // An entry without a beat closes an empty job. It waits for an empty
  // register, so its report never meets the report of a TLAST beat.
  wire eq_drain = eq_close_pend || srst;
  assign eq_pop = !eq_drain && eq_head_valid && (eq_head_beat ? eq_slot_free : !m_data_tvalid);
  wire eq_load_beat = eq_pop && eq_head_beat;
  wire eq_load_close = eq_close_pend && eq_slot_free && eq_open_next;

  // Beat register and packet state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_data_tvalid <= 1'b0;
      m_data_tlast <= 1'b0;
      eq_out_abort <= 1'b0;
      eq_out_tag <= {RFL_TAG_W{1'b0}};
      eq_out_ctx <= {RFL_CTX_W{1'b0}};
      eq_out_report <= 1'b0;
      eq_open <= 1'b0;
      eq_open_tag <= {RFL_TAG_W{1'b0}};
      eq_close_pend <= 1'b0;
      eq_beat_count <= {RFL_BEAT_CNT_W{1'b0}};
    end else begin
      if (eq_load_close) begin
        m_data_tvalid <= 1'b1;
        m_data_tlast <= 1'b1;
        eq_out_abort <= 1'b1;
        eq_out_tag <= eq_take ? eq_out_tag : eq_open_tag;
        eq_out_report <= 1'b0;
      end else if (eq_load_beat) begin
        m_data_tvalid <= 1'b1;
        m_data_tlast <= eq_head[ENT_LAST_BIT];
        eq_out_abort <= eq_head[ENT_ABORT_BIT];
        eq_out_tag <= eq_head[ENT_TAG_LSB+:RFL_TAG_W];
        eq_out_ctx <= eq_head[ENT_CTX_LSB+:RFL_CTX_W];
        eq_out_report <= 1'b1;
      end else if (eq_take) begin
        m_data_tvalid <= 1'b0;
      end

      if (eq_take) begin
        eq_open <= !m_data_tlast;
        eq_open_tag <= eq_out_tag;
      end

      // A soft reset flushes everything behind this register, and the
      // register first closes the packet it has opened
      eq_close_pend <= srst || (eq_close_pend && !eq_slot_free);

      if (srst || eq_close_pend) begin
        eq_beat_count <= {RFL_BEAT_CNT_W{1'b0}};
      end else if (eq_take) begin
        eq_beat_count <= m_data_tlast ? {RFL_BEAT_CNT_W{1'b0}} : eq_beat_count + 1'b1;
      end else if (eq_pop && !eq_head_beat) begin
        eq_beat_count <= {RFL_BEAT_CNT_W{1'b0}};
      end
    end
  end

  // Beat data
  always @(posedge clk) begin
    if (eq_load_close) begin
      m_data_tdata <= {RFL_AXIS_W{1'b0}};
    end else if (eq_load_beat) begin
      m_data_tdata <= eq_head[ENT_DATA_LSB+:RFL_AXIS_W];
    end
  end

  assign m_data_tuser = {{TUSER_PAD_W{1'b0}}, eq_out_abort, eq_out_tag};

  // Job reports, never for jobs flushed by a soft reset
  wire eq_report_beat = eq_take && m_data_tlast && eq_out_report && !eq_drain;
  wire eq_report_empty = eq_pop && !eq_head_beat;

  assign eq_job_done = eq_report_beat || eq_report_empty;
  assign eq_job_ctx = eq_report_beat ? eq_out_ctx : eq_head[ENT_CTX_LSB+:RFL_CTX_W];
  assign eq_job_aborted = eq_report_beat && eq_out_abort;
  assign eq_job_beats = eq_report_beat ? eq_beat_count + 1'b1 : eq_beat_count;
  assign eq_out_idle = !eq_open && !m_data_tvalid;

endmodule
