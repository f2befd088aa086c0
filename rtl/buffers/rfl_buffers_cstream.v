// Control stream output stage

module rfl_buffers_cstream (
    clk,
    rst_n,
    srst,
    ssb_cs_valid,
    cs_ssb_ready,
    ssb_cs_kind,
    ssb_cs_tag,
    ssb_cs_ctx,
    ssb_cs_exp,
    ssb_cs_sym,
    ssb_cs_sc,
    ssb_cs_y0,
    ssb_cs_y1,
    ssb_cs_h0,
    ssb_cs_h1,
    ssb_cs_nvar,
    ssb_cs_last,
    ssb_cs_abort,
    ssb_cs_final,
    che_cs_valid,
    cs_che_ready,
    che_cs_kind,
    che_cs_tag,
    che_cs_ctx,
    che_cs_exp,
    che_cs_sym,
    che_cs_sc,
    che_cs_y0,
    che_cs_y1,
    che_cs_h0,
    che_cs_h1,
    che_cs_nvar,
    che_cs_last,
    che_cs_abort,
    che_cs_final,
    m_ctrl_tvalid,
    m_ctrl_tready,
    m_ctrl_tdata,
    m_ctrl_tlast,
    m_ctrl_tuser,
    cs_final_done,
    cs_final_ctx,
    cs_final_kind,
    cs_out_idle
);

  `include "rfl_defs.vh"

  // Item fields in the queue
  localparam integer IT_KIND_LSB = 0;
  localparam integer IT_TAG_LSB = IT_KIND_LSB + RFL_TUSER_KIND_W;
  localparam integer IT_CTX_LSB = IT_TAG_LSB + RFL_TAG_W;
  localparam integer IT_EXP_LSB = IT_CTX_LSB + RFL_CTX_W;
  localparam integer IT_SYM_LSB = IT_EXP_LSB + RFL_TUSER_EXP_W;
  localparam integer IT_SC_LSB = IT_SYM_LSB + RFL_SYM_W;
  localparam integer IT_Y0_LSB = IT_SC_LSB + RFL_SC_W;
  localparam integer IT_Y1_LSB = IT_Y0_LSB + RFL_CPLX_W;
  localparam integer IT_H0_LSB = IT_Y1_LSB + RFL_CPLX_W;
  localparam integer IT_H1_LSB = IT_H0_LSB + RFL_CPLX_W;
  localparam integer IT_NVAR_LSB = IT_H1_LSB + RFL_CPLX_W;
  localparam integer IT_LAST_BIT = IT_NVAR_LSB + RFL_CS_NVAR_W;
  localparam integer IT_ABORT_BIT = IT_LAST_BIT + 1;
  localparam integer IT_FINAL_BIT = IT_ABORT_BIT + 1;
  localparam integer IT_W = IT_FINAL_BIT + 1;

  localparam integer QUEUE_DEPTH = 2;
  localparam integer QUEUE_AW = 1;
  localparam [0:0] SRC_SSB = 1'b0;
  localparam [0:0] SRC_CHE = 1'b1;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire ssb_cs_valid;
  output wire cs_ssb_ready;
  input wire [RFL_TUSER_KIND_W-1:0] ssb_cs_kind;
  input wire [RFL_TAG_W-1:0] ssb_cs_tag;
  input wire [RFL_CTX_W-1:0] ssb_cs_ctx;
  input wire [RFL_TUSER_EXP_W-1:0] ssb_cs_exp;
  input wire [RFL_SYM_W-1:0] ssb_cs_sym;
  input wire [RFL_SC_W-1:0] ssb_cs_sc;
  input wire [RFL_CPLX_W-1:0] ssb_cs_y0;
  input wire [RFL_CPLX_W-1:0] ssb_cs_y1;
  input wire [RFL_CPLX_W-1:0] ssb_cs_h0;
  input wire [RFL_CPLX_W-1:0] ssb_cs_h1;
  input wire [RFL_CS_NVAR_W-1:0] ssb_cs_nvar;
  input wire ssb_cs_last;
  input wire ssb_cs_abort;
  input wire ssb_cs_final;
  input wire che_cs_valid;
  output wire cs_che_ready;
  input wire [RFL_TUSER_KIND_W-1:0] che_cs_kind;
  input wire [RFL_TAG_W-1:0] che_cs_tag;
  input wire [RFL_CTX_W-1:0] che_cs_ctx;
  input wire [RFL_TUSER_EXP_W-1:0] che_cs_exp;
  input wire [RFL_SYM_W-1:0] che_cs_sym;
  input wire [RFL_SC_W-1:0] che_cs_sc;
  input wire [RFL_CPLX_W-1:0] che_cs_y0;
  input wire [RFL_CPLX_W-1:0] che_cs_y1;
  input wire [RFL_CPLX_W-1:0] che_cs_h0;
  input wire [RFL_CPLX_W-1:0] che_cs_h1;
  input wire [RFL_CS_NVAR_W-1:0] che_cs_nvar;
  input wire che_cs_last;
  input wire che_cs_abort;
  input wire che_cs_final;
  output reg m_ctrl_tvalid;
  input wire m_ctrl_tready;
  output reg [RFL_AXIS_W-1:0] m_ctrl_tdata;
  output reg m_ctrl_tlast;
  output wire [RFL_TUSER_W-1:0] m_ctrl_tuser;
  output wire cs_final_done;
  output wire [RFL_CTX_W-1:0] cs_final_ctx;
  output wire [RFL_TUSER_KIND_W-1:0] cs_final_kind;
  output wire cs_out_idle;

  wire [IT_W-1:0] cs_ssb_item = {
    ssb_cs_final,
    ssb_cs_abort,
    ssb_cs_last,
    ssb_cs_nvar,
    ssb_cs_h1,
    ssb_cs_h0,
    ssb_cs_y1,
    ssb_cs_y0,
    ssb_cs_sc,
    ssb_cs_sym,
    ssb_cs_exp,
    ssb_cs_ctx,
    ssb_cs_tag,
    ssb_cs_kind
  };
  wire [IT_W-1:0] cs_che_item = {
    che_cs_final,
    che_cs_abort,
    che_cs_last,
    che_cs_nvar,
    che_cs_h1,
    che_cs_h0,
    che_cs_y1,
    che_cs_y0,
    che_cs_sc,
    che_cs_sym,
    che_cs_exp,
    che_cs_ctx,
    che_cs_tag,
    che_cs_kind
  };

  // Source selection, held for a whole packet
  reg cs_locked;
  reg [0:0] cs_src;
  reg [0:0] cs_last_src;

  wire cs_queue_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUE_AW:0] cs_queue_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire cs_head_valid;
  wire [IT_W-1:0] cs_head;
  wire cs_pop;

  wire [0:0] cs_pick = cs_locked ? cs_src :
      (ssb_cs_valid && che_cs_valid) ? ~cs_last_src :
      (che_cs_valid ? SRC_CHE : SRC_SSB);
  wire cs_pick_valid = (cs_pick == SRC_CHE) ? che_cs_valid : ssb_cs_valid;
  wire [IT_W-1:0] cs_pick_item = (cs_pick == SRC_CHE) ? cs_che_item : cs_ssb_item;
  wire cs_take = cs_pick_valid && cs_queue_ready && !srst;
  wire cs_pick_abort = cs_pick_item[IT_ABORT_BIT];
  wire cs_pick_close = cs_pick_abort || cs_pick_item[IT_LAST_BIT];

  // An abort item for a packet that has not started carries no beat
  wire cs_push = cs_take && !(cs_pick_abort && !cs_locked);

  assign cs_ssb_ready = cs_queue_ready && !srst && (cs_pick == SRC_SSB);
  assign cs_che_ready = cs_queue_ready && !srst && (cs_pick == SRC_CHE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_locked <= 1'b0;
      cs_src <= SRC_SSB;
      cs_last_src <= SRC_CHE;
    end else if (srst) begin
      cs_locked <= 1'b0;
      cs_src <= SRC_SSB;
      cs_last_src <= SRC_CHE;
    end else if (cs_take) begin
      cs_locked <= !cs_pick_close;
      cs_src <= cs_pick;
      cs_last_src <= cs_pick;
    end
  end

  // Item queue
  rfl_fifo #(
      .WIDTH(IT_W),
      .DEPTH(QUEUE_DEPTH),
      .AW   (QUEUE_AW)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .srst      (srst),
      .in_valid  (cs_push),
      .in_ready  (cs_queue_ready),
      .in_data   (cs_pick_item),
      .out_valid (cs_head_valid),
      .out_ready (cs_pop),
      .out_data  (cs_head),
      .fifo_level(cs_queue_level)
  );

  // Beat register
  reg cs_second;
  reg cs_out_abort;
  reg [RFL_TAG_W-1:0] cs_out_tag;
  reg [RFL_TUSER_KIND_W-1:0] cs_out_kind;
  reg [RFL_TUSER_EXP_W-1:0] cs_out_exp;
  reg [RFL_CTX_W-1:0] cs_out_ctx;
  reg cs_out_final;
  reg cs_open;
  reg [RFL_TAG_W-1:0] cs_open_tag;
  reg [RFL_TUSER_KIND_W-1:0] cs_open_kind;
  reg cs_close_pend;

  wire cs_beat_take = m_ctrl_tvalid && m_ctrl_tready;
  wire cs_slot_free = !m_ctrl_tvalid || cs_beat_take;
  wire cs_open_next = cs_beat_take ? !m_ctrl_tlast : cs_open;
  wire cs_drain = cs_close_pend || srst;
  wire cs_head_abort = cs_head[IT_ABORT_BIT];
  wire cs_load = !cs_drain && cs_head_valid && cs_slot_free;
  wire cs_load_close = cs_close_pend && cs_slot_free && cs_open_next;
  assign cs_pop = cs_load && (cs_head_abort || cs_second);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_ctrl_tvalid <= 1'b0;
      m_ctrl_tlast <= 1'b0;
      cs_second <= 1'b0;
      cs_out_abort <= 1'b0;
      cs_out_tag <= {RFL_TAG_W{1'b0}};
      cs_out_kind <= {RFL_TUSER_KIND_W{1'b0}};
      cs_out_exp <= {RFL_TUSER_EXP_W{1'b0}};
      cs_out_ctx <= {RFL_CTX_W{1'b0}};
      cs_out_final <= 1'b0;
      cs_open <= 1'b0;
      cs_open_tag <= {RFL_TAG_W{1'b0}};
      cs_open_kind <= {RFL_TUSER_KIND_W{1'b0}};
      cs_close_pend <= 1'b0;
    end else begin
      if (cs_load_close) begin
        m_ctrl_tvalid <= 1'b1;
        m_ctrl_tlast <= 1'b1;
        cs_out_abort <= 1'b1;
        cs_out_tag <= cs_beat_take ? cs_out_tag : cs_open_tag;
        cs_out_kind <= cs_beat_take ? cs_out_kind : cs_open_kind;
        cs_out_exp <= {RFL_TUSER_EXP_W{1'b0}};
        cs_out_final <= 1'b0;
      end else if (cs_load) begin
        m_ctrl_tvalid <= 1'b1;
        m_ctrl_tlast <= cs_head_abort || (cs_second && cs_head[IT_LAST_BIT]);
        cs_out_abort <= cs_head_abort;
        cs_out_tag <= cs_head[IT_TAG_LSB+:RFL_TAG_W];
        cs_out_kind <= cs_head[IT_KIND_LSB+:RFL_TUSER_KIND_W];
        cs_out_exp <= cs_head_abort ? {RFL_TUSER_EXP_W{1'b0}} :
            cs_head[IT_EXP_LSB+:RFL_TUSER_EXP_W];
        cs_out_ctx <= cs_head[IT_CTX_LSB+:RFL_CTX_W];
        cs_out_final <= cs_head[IT_FINAL_BIT];
      end else if (cs_beat_take) begin
        m_ctrl_tvalid <= 1'b0;
      end

      // Two beats per RE, one per closing item
      if (srst) begin
        cs_second <= 1'b0;
      end else if (cs_load) begin
        cs_second <= !cs_head_abort && !cs_second;
      end

      if (cs_beat_take) begin
        cs_open <= !m_ctrl_tlast;
        cs_open_tag <= cs_out_tag;
        cs_open_kind <= cs_out_kind;
      end

      // A soft reset flushes the queue, and the register first closes the
      // packet it has opened
      cs_close_pend <= srst || (cs_close_pend && !cs_slot_free);
    end
  end

  // Beat data
  always @(posedge clk) begin
    if (cs_load_close || (cs_load && cs_head_abort)) begin
      m_ctrl_tdata <= {RFL_AXIS_W{1'b0}};
    end else if (cs_load && !cs_second) begin
      m_ctrl_tdata <= {
        1'b0,
        cs_head[IT_SC_LSB+:RFL_SC_W],
        cs_head[IT_SYM_LSB+:RFL_SYM_W],
        cs_head[IT_Y1_LSB+:RFL_CPLX_W],
        cs_head[IT_Y0_LSB+:RFL_CPLX_W]
      };
    end else if (cs_load) begin
      m_ctrl_tdata <= {
        1'b1,
        cs_head[IT_NVAR_LSB+:RFL_CS_NVAR_W],
        cs_head[IT_H1_LSB+:RFL_CPLX_W],
        cs_head[IT_H0_LSB+:RFL_CPLX_W]
      };
    end
  end

  assign m_ctrl_tuser  = {cs_out_exp, cs_out_kind, cs_out_abort, cs_out_tag};

  // Final packets, never reported for packets flushed by a soft reset
  assign cs_final_done = cs_beat_take && m_ctrl_tlast && cs_out_final && !cs_drain;
  assign cs_final_ctx  = cs_out_ctx;
  assign cs_final_kind = cs_out_kind;
  assign cs_out_idle   = !cs_open && !m_ctrl_tvalid;

endmodule
