// RE buffer slot manager proof

module rfl_buffers_slots_formal (
    clk,
    rst_n,
    srst,
    ctl_ctx_valid,
    ctl_ctx_abort,
    fft_slot_req,
    fft_slot_ctx,
    fft_slot_sym,
    fft_sym_done,
    fft_done_slot,
    buf_job_act,
    buf_job_hold,
    buf_job_dm,
    buf_job_use,
    buf_che_take,
    buf_che_take_slot,
    buf_che_fin,
    buf_che_fin_slot,
    buf_enum_fin,
    buf_enum_fin_slot,
    buf_pdc_live,
    buf_pdc_need,
    buf_pdc_take,
    buf_pdc_take_slot,
    buf_pdc_fin,
    buf_pdc_fin_slot
);

  `include "rfl_defs.vh"

  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_WRITE = 2'd1;
  localparam [1:0] SLOT_STORED = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [RFL_NCTX-1:0] ctl_ctx_valid;
  input wire [RFL_NCTX-1:0] ctl_ctx_abort;
  input wire fft_slot_req;
  input wire [RFL_CTX_W-1:0] fft_slot_ctx;
  input wire [RFL_SYM_W-1:0] fft_slot_sym;
  input wire fft_sym_done;
  input wire [RFL_BSLOT_W-1:0] fft_done_slot;
  input wire [RFL_NCTX-1:0] buf_job_act;
  input wire [RFL_NCTX-1:0] buf_job_hold;
  input wire [RFL_NCTX*RFL_NSYM-1:0] buf_job_dm;
  input wire [RFL_NCTX*RFL_NSYM-1:0] buf_job_use;
  input wire buf_che_take;
  input wire [RFL_BSLOT_W-1:0] buf_che_take_slot;
  input wire buf_che_fin;
  input wire [RFL_BSLOT_W-1:0] buf_che_fin_slot;
  input wire buf_enum_fin;
  input wire [RFL_BSLOT_W-1:0] buf_enum_fin_slot;
  input wire [RFL_NCTX-1:0] buf_pdc_live;
  input wire [RFL_NCTX*RFL_NSYM-1:0] buf_pdc_need;
  input wire buf_pdc_take;
  input wire [RFL_BSLOT_W-1:0] buf_pdc_take_slot;
  input wire buf_pdc_fin;
  input wire [RFL_BSLOT_W-1:0] buf_pdc_fin_slot;

  wire buf_slot_ready;
  wire [RFL_BSLOT_W-1:0] buf_slot_id;
  wire [RFL_NBSLOT*2-1:0] buf_slot_state;
  wire [RFL_NBSLOT*RFL_CTX_W-1:0] buf_slot_ctx;
  wire [RFL_NBSLOT*RFL_SYM_W-1:0] buf_slot_sym;

  rfl_buffers_slots dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .ctl_ctx_valid    (ctl_ctx_valid),
      .ctl_ctx_abort    (ctl_ctx_abort),
      .fft_slot_req     (fft_slot_req),
      .fft_slot_ctx     (fft_slot_ctx),
      .fft_slot_sym     (fft_slot_sym),
      .buf_slot_ready   (buf_slot_ready),
      .buf_slot_id      (buf_slot_id),
      .fft_sym_done     (fft_sym_done),
      .fft_done_slot    (fft_done_slot),
      .fft_done_exp0    ({RFL_EXP_W{1'b0}}),
      .fft_done_exp1    ({RFL_EXP_W{1'b0}}),
      .buf_job_act      (buf_job_act),
      .buf_job_hold     (buf_job_hold),
      .buf_job_dm       (buf_job_dm),
      .buf_job_use      (buf_job_use),
      .buf_che_take     (buf_che_take),
      .buf_che_take_slot(buf_che_take_slot),
      .buf_che_fin      (buf_che_fin),
      .buf_che_fin_slot (buf_che_fin_slot),
      .buf_enum_fin     (buf_enum_fin),
      .buf_enum_fin_slot(buf_enum_fin_slot),
      .buf_pdc_live     (buf_pdc_live),
      .buf_pdc_need     (buf_pdc_need),
      .buf_pdc_take     (buf_pdc_take),
      .buf_pdc_take_slot(buf_pdc_take_slot),
      .buf_pdc_fin      (buf_pdc_fin),
      .buf_pdc_fin_slot (buf_pdc_fin_slot),
      .buf_slot_state   (buf_slot_state),
      .buf_slot_ctx     (buf_slot_ctx),
      .buf_slot_sym     (buf_slot_sym),
      .buf_slot_exp0    (),
      .buf_slot_exp1    ()
  );

  wire live = rst_n && !srst;
  wire take = fft_slot_req && buf_slot_ready;

  function automatic [1:0] state_of(input [RFL_BSLOT_W-1:0] slot);
    state_of = buf_slot_state[slot*2+:2];
  endfunction

  // Start in reset
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @(*) if (first) assume (!rst_n);

  // Readers of the buffer and the FFT as the other units behave
  reg [RFL_NBSLOT-1:0] read_che;
  reg [RFL_NBSLOT-1:0] read_enum;
  reg [RFL_NBSLOT-1:0] che_open;
  reg [RFL_NBSLOT-1:0] pdc_open;

  always @(*) begin
    if (live) begin
      assume (!fft_sym_done || state_of(fft_done_slot) == SLOT_WRITE);
      assume (!buf_che_take || (state_of(buf_che_take_slot) == SLOT_STORED && !che_open[buf_che_take_slot]
          && !read_che[buf_che_take_slot]));
      assume (!buf_che_fin || che_open[buf_che_fin_slot]);
      assume (!buf_enum_fin || (state_of(buf_enum_fin_slot) == SLOT_STORED && !read_enum[buf_enum_fin_slot]));
      assume (!buf_pdc_take || (state_of(buf_pdc_take_slot) == SLOT_STORED && !pdc_open[buf_pdc_take_slot]));
      assume (!buf_pdc_fin || pdc_open[buf_pdc_fin_slot]);
    end
  end

  // Follow each slot's reads apart from the design's own flags
  integer slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_che  <= {RFL_NBSLOT{1'b0}};
      read_enum <= {RFL_NBSLOT{1'b0}};
      che_open  <= {RFL_NBSLOT{1'b0}};
      pdc_open  <= {RFL_NBSLOT{1'b0}};
    end else if (srst) begin
      read_che  <= {RFL_NBSLOT{1'b0}};
      read_enum <= {RFL_NBSLOT{1'b0}};
      che_open  <= {RFL_NBSLOT{1'b0}};
      pdc_open  <= {RFL_NBSLOT{1'b0}};
    end else begin
      for (slot = 0; slot < RFL_NBSLOT; slot = slot + 1) begin
        if (take && buf_slot_id == slot) begin
          read_che[slot]  <= 1'b0;
          read_enum[slot] <= 1'b0;
        end
        if (buf_che_take && buf_che_take_slot == slot) che_open[slot] <= 1'b1;
        if (buf_che_fin && buf_che_fin_slot == slot) begin
          che_open[slot] <= 1'b0;
          read_che[slot] <= 1'b1;
        end
        if (buf_enum_fin && buf_enum_fin_slot == slot) read_enum[slot] <= 1'b1;
        if (buf_pdc_take && buf_pdc_take_slot == slot) pdc_open[slot] <= 1'b1;
        if (buf_pdc_fin && buf_pdc_fin_slot == slot) pdc_open[slot] <= 1'b0;
      end
    end
  end

  // A stored symbol is still needed while a reader that its job names has not
  // read it, or while a read is open. The PDCCH estimator clears its own need
  // bit once it has read a symbol, so its reads are not followed here.
  reg [RFL_NBSLOT-1:0] needed;
  reg [RFL_CTX_W-1:0] owner;
  reg [RFL_SYM_W-1:0] symbol;
  reg owner_live;
  always @(*) begin
    for (slot = 0; slot < RFL_NBSLOT; slot = slot + 1) begin
      owner = buf_slot_ctx[slot*RFL_CTX_W+:RFL_CTX_W];
      symbol = buf_slot_sym[slot*RFL_SYM_W+:RFL_SYM_W];
      owner_live = ctl_ctx_valid[owner] && buf_job_act[owner] && !ctl_ctx_abort[owner];
      needed[slot] = che_open[slot] || pdc_open[slot]
          || (owner_live && buf_job_hold[owner])
          || (owner_live && symbol < RFL_NSYM && buf_job_dm[owner*RFL_NSYM+symbol] && !read_che[slot])
          || (owner_live && symbol < RFL_NSYM && buf_job_use[owner*RFL_NSYM+symbol] && !read_enum[slot])
          || (buf_pdc_live[owner] && symbol < RFL_NSYM && buf_pdc_need[owner*RFL_NSYM+symbol]);
    end
  end

  // Ownership and release
  reg [RFL_NBSLOT-1:0] state_free;
  always @(*) begin
    for (slot = 0; slot < RFL_NBSLOT; slot = slot + 1) begin
      state_free[slot] = buf_slot_state[slot*2+:2] == SLOT_FREE;
    end
    if (live && !first) begin
      a_take_free : assert (!take || state_of(buf_slot_id) == SLOT_FREE);
      a_ready_free : assert (!buf_slot_ready || state_of(buf_slot_id) == SLOT_FREE);
      for (slot = 0; slot < RFL_NBSLOT; slot = slot + 1) begin
        assert (buf_slot_state[slot*2+:2] != 2'd3);
        assert (!dut.slot_release[slot] || !needed[slot]);
        assert (!(buf_slot_state[slot*2+:2] == SLOT_STORED && !needed[slot]) || dut.slot_release[slot]);
        assert (dut.slot_che_busy[slot] == che_open[slot] && dut.slot_pdc_busy[slot] == pdc_open[slot]);
      end
    end
  end

  // A slot freed in one cycle is offered in the next
  reg free_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_seen <= 1'b0;
    end else begin
      free_seen <= !srst && (|(state_free & ~({{(RFL_NBSLOT - 1) {1'b0}}, take} << buf_slot_id))
          || |dut.slot_release);
    end
  end

  always @(*) begin
    if (live && !first) begin
      a_offer : assert (!free_seen || buf_slot_ready);
    end
  end

endmodule
