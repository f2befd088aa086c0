// RE buffer, estimate sets and RE enumeration

module rfl_buffers (
    clk,
    rst_n,
    srst,
    ctl_ctx_desc,
    ctl_ctx_valid,
    ctl_ctx_abort,
    ctl_job_start,
    ctl_job_ctx,
    ctl_attach,
    ctl_attach_ctx,
    ctl_attach_expire,
    ctl_attach_expire_ctx,
    fft_slot_req,
    fft_slot_ctx,
    fft_slot_sym,
    buf_slot_ready,
    buf_slot_id,
    fft_wr_valid,
    fft_wr_slot,
    fft_wr_ant,
    fft_wr_sc,
    fft_wr_data,
    fft_sym_done,
    fft_done_slot,
    fft_done_exp0,
    fft_done_exp1,
    buf_che_valid,
    che_buf_ready,
    buf_che_slot,
    buf_che_ctx,
    buf_che_sym,
    buf_che_set,
    buf_che_exp0,
    buf_che_exp1,
    che_buf_done,
    che_rb_req,
    che_rb_slot,
    che_rb_ant,
    che_rb_sc,
    buf_rb_gnt,
    buf_rb_rvalid,
    buf_rb_rdata,
    che_es_en,
    che_es_we,
    che_es_addr,
    che_es_wdata,
    buf_es_rdata,
    buf_re_valid,
    che_re_ready,
    buf_re_kind,
    buf_re_abort,
    buf_re_last,
    buf_re_ctx,
    buf_re_sym,
    buf_re_sc,
    buf_re_set,
    buf_re_set_last,
    buf_re_y0,
    buf_re_y1,
    buf_re_exp0,
    buf_re_exp1,
    che_set_free,
    che_set_free_id,
    buf_pdc_valid,
    pdc_buf_ready,
    buf_pdc_slot,
    buf_pdc_ctx,
    buf_pdc_sym,
    buf_pdc_cs,
    buf_pdc_exp0,
    buf_pdc_exp1,
    buf_pdc_final,
    pdc_buf_done,
    pdc_rb_req,
    pdc_rb_slot,
    pdc_rb_sc,
    buf_pdc_rb_gnt,
    buf_pdc_rb_rvalid,
    buf_pdc_rb_y0,
    buf_pdc_rb_y1
);

  `include "rfl_defs.vh"

  localparam integer SLOT_STATE_W = 2;
  localparam integer SET_STATE_W = 2;
  localparam integer QCNT_W = 2;
  localparam integer NANT = 2;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  input wire [RFL_NCTX-1:0] ctl_ctx_valid;
  input wire [RFL_NCTX-1:0] ctl_ctx_abort;
  input wire ctl_job_start;
  input wire [RFL_CTX_W-1:0] ctl_job_ctx;
  input wire ctl_attach;
  input wire [RFL_CTX_W-1:0] ctl_attach_ctx;
  input wire ctl_attach_expire;
  input wire [RFL_CTX_W-1:0] ctl_attach_expire_ctx;
  input wire fft_slot_req;
  input wire [RFL_CTX_W-1:0] fft_slot_ctx;
  input wire [RFL_SYM_W-1:0] fft_slot_sym;
  output wire buf_slot_ready;
  output wire [RFL_BSLOT_W-1:0] buf_slot_id;
  input wire fft_wr_valid;
  input wire [RFL_BSLOT_W-1:0] fft_wr_slot;
  input wire fft_wr_ant;
  input wire [RFL_SC_W-1:0] fft_wr_sc;
  input wire [RFL_CPLX_W-1:0] fft_wr_data;
  input wire fft_sym_done;
  input wire [RFL_BSLOT_W-1:0] fft_done_slot;
  input wire [RFL_EXP_W-1:0] fft_done_exp0;
  input wire [RFL_EXP_W-1:0] fft_done_exp1;
  output wire buf_che_valid;
  input wire che_buf_ready;
  output wire [RFL_BSLOT_W-1:0] buf_che_slot;
  output wire [RFL_CTX_W-1:0] buf_che_ctx;
  output wire [RFL_SYM_W-1:0] buf_che_sym;
  output wire [RFL_ESET_W-1:0] buf_che_set;
  output wire [RFL_EXP_W-1:0] buf_che_exp0;
  output wire [RFL_EXP_W-1:0] buf_che_exp1;
  input wire che_buf_done;
  input wire che_rb_req;
  input wire [RFL_BSLOT_W-1:0] che_rb_slot;
  input wire che_rb_ant;
  input wire [RFL_SC_W-1:0] che_rb_sc;
  output wire buf_rb_gnt;
  output reg buf_rb_rvalid;
  output reg [RFL_CPLX_W-1:0] buf_rb_rdata;
  input wire [RFL_NESET-1:0] che_es_en;
  input wire [RFL_NESET-1:0] che_es_we;
  input wire [RFL_NESET*RFL_EST_AW-1:0] che_es_addr;
  input wire [RFL_NESET*RFL_CPLX_W-1:0] che_es_wdata;
  output wire [RFL_NESET*RFL_CPLX_W-1:0] buf_es_rdata;
  output wire buf_re_valid;
  input wire che_re_ready;
  output wire buf_re_kind;
  output wire buf_re_abort;
  output wire buf_re_last;
  output wire [RFL_CTX_W-1:0] buf_re_ctx;
  output wire [RFL_SYM_W-1:0] buf_re_sym;
  output wire [RFL_SC_W-1:0] buf_re_sc;
  output wire [RFL_ESET_W-1:0] buf_re_set;
  output wire buf_re_set_last;
  output wire [RFL_CPLX_W-1:0] buf_re_y0;
  output wire [RFL_CPLX_W-1:0] buf_re_y1;
  output wire [RFL_EXP_W-1:0] buf_re_exp0;
  output wire [RFL_EXP_W-1:0] buf_re_exp1;
  input wire che_set_free;
  input wire [RFL_ESET_W-1:0] che_set_free_id;
  output wire buf_pdc_valid;
  input wire pdc_buf_ready;
  output wire [RFL_BSLOT_W-1:0] buf_pdc_slot;
  output wire [RFL_CTX_W-1:0] buf_pdc_ctx;
  output wire [RFL_SYM_W-1:0] buf_pdc_sym;
  output wire buf_pdc_cs;
  output wire [RFL_EXP_W-1:0] buf_pdc_exp0;
  output wire [RFL_EXP_W-1:0] buf_pdc_exp1;
  output wire buf_pdc_final;
  input wire pdc_buf_done;
  input wire pdc_rb_req;
  input wire [RFL_BSLOT_W-1:0] pdc_rb_slot;
  input wire [RFL_SC_W-1:0] pdc_rb_sc;
  output wire buf_pdc_rb_gnt;
  output reg buf_pdc_rb_rvalid;
  output reg [RFL_CPLX_W-1:0] buf_pdc_rb_y0;
  output reg [RFL_CPLX_W-1:0] buf_pdc_rb_y1;

  // Slot table
  wire [RFL_NBSLOT*SLOT_STATE_W-1:0] buf_slot_state;
  wire [RFL_NBSLOT*RFL_CTX_W-1:0] buf_slot_ctx;
  wire [RFL_NBSLOT*RFL_SYM_W-1:0] buf_slot_sym;
  wire [RFL_NBSLOT*RFL_EXP_W-1:0] buf_slot_exp0;
  wire [RFL_NBSLOT*RFL_EXP_W-1:0] buf_slot_exp1;

  // Job state
  wire [RFL_NCTX-1:0] buf_job_act;
  wire [RFL_NCTX-1:0] buf_job_hold;
  wire [RFL_NCTX-1:0] buf_job_live;
  wire buf_che_take;
  wire [RFL_BSLOT_W-1:0] buf_che_take_slot;
  wire buf_che_fin;
  wire [RFL_BSLOT_W-1:0] buf_che_fin_slot;

  // PDCCH state
  wire [RFL_NCTX-1:0] buf_pdc_live;
  wire [RFL_NCTX*RFL_NSYM-1:0] buf_pdc_need;
  wire buf_pdc_take;
  wire [RFL_BSLOT_W-1:0] buf_pdc_take_slot;
  wire buf_pdc_fin;
  wire [RFL_BSLOT_W-1:0] buf_pdc_fin_slot;

  // Analysis results
  wire [RFL_NCTX-1:0] buf_ana_need;
  wire [RFL_NCTX-1:0] buf_ana_clear;
  wire [RFL_NCTX-1:0] buf_ana_done;
  wire [RFL_NCTX*RFL_NSYM-1:0] buf_ana_use;
  wire [RFL_NCTX*RFL_NSYM-1:0] buf_ana_dm;
  wire [RFL_NCTX*RFL_NSYM-1:0] buf_ana_user;
  wire [RFL_NCTX*RFL_NSYM-1:0] buf_ana_setlast;
  wire [RFL_NCTX*RFL_NSYM*RFL_SYM_W-1:0] buf_ana_map;

  // Enumerator commands and reads
  wire buf_cmd_valid;
  wire buf_cmd_ready;
  wire buf_cmd_marker;
  wire buf_cmd_abort;
  wire [RFL_CTX_W-1:0] buf_cmd_ctx;
  wire [RFL_SYM_W-1:0] buf_cmd_sym;
  wire [RFL_BSLOT_W-1:0] buf_cmd_slot;
  wire [RFL_ESET_W-1:0] buf_cmd_set;
  wire buf_cmd_setlast;
  wire buf_cmd_joblast;
  wire buf_cmd_dmrs;
  wire [RFL_EXP_W-1:0] buf_cmd_exp0;
  wire [RFL_EXP_W-1:0] buf_cmd_exp1;
  wire buf_enum_fin;
  wire [RFL_BSLOT_W-1:0] buf_enum_fin_slot;
  wire [RFL_ESET_W-1:0] buf_enum_fin_set;
  wire buf_enum_fin_setlast;
  wire buf_enum_fin_joblast;
  wire buf_rd_en;
  wire [RFL_BSLOT_W-1:0] buf_rd_slot;
  wire [RFL_SC_W-1:0] buf_rd_sc;
  wire [RFL_BSLOT_W-1:0] buf_rd_slot_s1;
  reg [RFL_CPLX_W-1:0] buf_rd_y0_s1;
  reg [RFL_CPLX_W-1:0] buf_rd_y1_s1;

  // Manage the slots
  rfl_buffers_slots u_slots (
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
      .fft_done_exp0    (fft_done_exp0),
      .fft_done_exp1    (fft_done_exp1),
      .buf_job_act      (buf_job_act),
      .buf_job_hold     (buf_job_hold),
      .buf_job_dm       (buf_ana_dm),
      .buf_job_use      (buf_ana_use),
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
      .buf_slot_exp0    (buf_slot_exp0),
      .buf_slot_exp1    (buf_slot_exp1)
  );

  // Analyse each job
  rfl_buffers_analyzer u_analyzer (
      .clk            (clk),
      .rst_n          (rst_n),
      .srst           (srst),
      .ctl_ctx_desc   (ctl_ctx_desc),
      .buf_ana_need   (buf_ana_need),
      .buf_ana_clear  (buf_ana_clear),
      .buf_ana_done   (buf_ana_done),
      .buf_ana_use    (buf_ana_use),
      .buf_ana_dm     (buf_ana_dm),
      .buf_ana_user   (buf_ana_user),
      .buf_ana_setlast(buf_ana_setlast),
      .buf_ana_map    (buf_ana_map)
  );

  // Order jobs, own sets, send DMRS jobs
  rfl_buffers_jobs u_jobs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .srst                 (srst),
      .ctl_ctx_desc         (ctl_ctx_desc),
      .ctl_ctx_valid        (ctl_ctx_valid),
      .ctl_ctx_abort        (ctl_ctx_abort),
      .ctl_job_start        (ctl_job_start),
      .ctl_job_ctx          (ctl_job_ctx),
      .ctl_attach           (ctl_attach),
      .ctl_attach_ctx       (ctl_attach_ctx),
      .ctl_attach_expire    (ctl_attach_expire),
      .ctl_attach_expire_ctx(ctl_attach_expire_ctx),
      .buf_ana_need         (buf_ana_need),
      .buf_ana_clear        (buf_ana_clear),
      .buf_ana_done         (buf_ana_done),
      .buf_ana_use          (buf_ana_use),
      .buf_ana_dm           (buf_ana_dm),
      .buf_ana_user         (buf_ana_user),
      .buf_ana_setlast      (buf_ana_setlast),
      .buf_ana_map          (buf_ana_map),
      .buf_slot_state       (buf_slot_state),
      .buf_slot_ctx         (buf_slot_ctx),
      .buf_slot_sym         (buf_slot_sym),
      .buf_slot_exp0        (buf_slot_exp0),
      .buf_slot_exp1        (buf_slot_exp1),
      .buf_job_act          (buf_job_act),
      .buf_job_hold         (buf_job_hold),
      .buf_job_live         (buf_job_live),
      .buf_che_take         (buf_che_take),
      .buf_che_take_slot    (buf_che_take_slot),
      .buf_che_fin          (buf_che_fin),
      .buf_che_fin_slot     (buf_che_fin_slot),
      .buf_che_valid        (buf_che_valid),
      .che_buf_ready        (che_buf_ready),
      .buf_che_slot         (buf_che_slot),
      .buf_che_ctx          (buf_che_ctx),
      .buf_che_sym          (buf_che_sym),
      .buf_che_set          (buf_che_set),
      .buf_che_exp0         (buf_che_exp0),
      .buf_che_exp1         (buf_che_exp1),
      .che_buf_done         (che_buf_done),
      .che_set_free         (che_set_free),
      .che_set_free_id      (che_set_free_id),
      .buf_cmd_valid        (buf_cmd_valid),
      .buf_cmd_ready        (buf_cmd_ready),
      .buf_cmd_marker       (buf_cmd_marker),
      .buf_cmd_abort        (buf_cmd_abort),
      .buf_cmd_ctx          (buf_cmd_ctx),
      .buf_cmd_sym          (buf_cmd_sym),
      .buf_cmd_slot         (buf_cmd_slot),
      .buf_cmd_set          (buf_cmd_set),
      .buf_cmd_setlast      (buf_cmd_setlast),
      .buf_cmd_joblast      (buf_cmd_joblast),
      .buf_cmd_dmrs         (buf_cmd_dmrs),
      .buf_cmd_exp0         (buf_cmd_exp0),
      .buf_cmd_exp1         (buf_cmd_exp1),
      .buf_enum_fin         (buf_enum_fin),
      .buf_enum_fin_set     (buf_enum_fin_set),
      .buf_enum_fin_setlast (buf_enum_fin_setlast),
      .buf_enum_fin_joblast (buf_enum_fin_joblast)
  );

  // Hand CORESET symbols to the PDCCH estimator
  rfl_buffers_pdc u_pdc (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .ctl_ctx_desc     (ctl_ctx_desc),
      .ctl_ctx_valid    (ctl_ctx_valid),
      .ctl_ctx_abort    (ctl_ctx_abort),
      .ctl_job_start    (ctl_job_start),
      .ctl_job_ctx      (ctl_job_ctx),
      .buf_slot_state   (buf_slot_state),
      .buf_slot_ctx     (buf_slot_ctx),
      .buf_slot_sym     (buf_slot_sym),
      .buf_slot_exp0    (buf_slot_exp0),
      .buf_slot_exp1    (buf_slot_exp1),
      .buf_pdc_live     (buf_pdc_live),
      .buf_pdc_need     (buf_pdc_need),
      .buf_pdc_take     (buf_pdc_take),
      .buf_pdc_take_slot(buf_pdc_take_slot),
      .buf_pdc_fin      (buf_pdc_fin),
      .buf_pdc_fin_slot (buf_pdc_fin_slot),
      .buf_pdc_valid    (buf_pdc_valid),
      .pdc_buf_ready    (pdc_buf_ready),
      .buf_pdc_slot     (buf_pdc_slot),
      .buf_pdc_ctx      (buf_pdc_ctx),
      .buf_pdc_sym      (buf_pdc_sym),
      .buf_pdc_cs       (buf_pdc_cs),
      .buf_pdc_exp0     (buf_pdc_exp0),
      .buf_pdc_exp1     (buf_pdc_exp1),
      .buf_pdc_final    (buf_pdc_final),
      .pdc_buf_done     (pdc_buf_done)
  );

  // Enumerate the REs
  rfl_buffers_enum u_enum (
      .clk                 (clk),
      .rst_n               (rst_n),
      .srst                (srst),
      .ctl_ctx_desc        (ctl_ctx_desc),
      .buf_job_live        (buf_job_live),
      .buf_cmd_valid       (buf_cmd_valid),
      .buf_cmd_ready       (buf_cmd_ready),
      .buf_cmd_marker      (buf_cmd_marker),
      .buf_cmd_abort       (buf_cmd_abort),
      .buf_cmd_ctx         (buf_cmd_ctx),
      .buf_cmd_sym         (buf_cmd_sym),
      .buf_cmd_slot        (buf_cmd_slot),
      .buf_cmd_set         (buf_cmd_set),
      .buf_cmd_setlast     (buf_cmd_setlast),
      .buf_cmd_joblast     (buf_cmd_joblast),
      .buf_cmd_dmrs        (buf_cmd_dmrs),
      .buf_cmd_exp0        (buf_cmd_exp0),
      .buf_cmd_exp1        (buf_cmd_exp1),
      .buf_enum_fin        (buf_enum_fin),
      .buf_enum_fin_slot   (buf_enum_fin_slot),
      .buf_enum_fin_set    (buf_enum_fin_set),
      .buf_enum_fin_setlast(buf_enum_fin_setlast),
      .buf_enum_fin_joblast(buf_enum_fin_joblast),
      .che_rb_req          (che_rb_req),
      .che_rb_slot         (che_rb_slot),
      .pdc_rb_req          (pdc_rb_req),
      .pdc_rb_slot         (pdc_rb_slot),
      .buf_rd_en           (buf_rd_en),
      .buf_rd_slot         (buf_rd_slot),
      .buf_rd_sc           (buf_rd_sc),
      .buf_rd_slot_s1      (buf_rd_slot_s1),
      .buf_rd_y0_s1        (buf_rd_y0_s1),
      .buf_rd_y1_s1        (buf_rd_y1_s1),
      .buf_re_valid        (buf_re_valid),
      .che_re_ready        (che_re_ready),
      .buf_re_kind         (buf_re_kind),
      .buf_re_abort        (buf_re_abort),
      .buf_re_last         (buf_re_last),
      .buf_re_ctx          (buf_re_ctx),
      .buf_re_sym          (buf_re_sym),
      .buf_re_sc           (buf_re_sc),
      .buf_re_set          (buf_re_set),
      .buf_re_set_last     (buf_re_set_last),
      .buf_re_y0           (buf_re_y0),
      .buf_re_y1           (buf_re_y1),
      .buf_re_exp0         (buf_re_exp0),
      .buf_re_exp1         (buf_re_exp1)
  );

  // A write from the FFT cannot wait, so it takes the RAM from a chest read.
  // The PDCCH estimator reads both RAMs of its slot and yields to the FFT and
  // the chest.
  assign buf_rb_gnt = !(fft_wr_valid && fft_wr_slot == che_rb_slot && fft_wr_ant == che_rb_ant);
  wire rb_take = che_rb_req && buf_rb_gnt;
  assign buf_pdc_rb_gnt = !(fft_wr_valid && fft_wr_slot == pdc_rb_slot)
      && !(che_rb_req && che_rb_slot == pdc_rb_slot);
  wire pdc_take = pdc_rb_req && buf_pdc_rb_gnt;

  // Share each slot RAM between FFT, chest and enumerator
  wire [RFL_CPLX_W-1:0] slot_rdata[0:RFL_NBSLOT*NANT-1];

  genvar slot;
  genvar ant;
  generate
    for (slot = 0; slot < RFL_NBSLOT; slot = slot + 1) begin : g_slot
      for (ant = 0; ant < NANT; ant = ant + 1) begin : g_ant
        wire wr_hit = fft_wr_valid && fft_wr_slot == slot && fft_wr_ant == ant;
        wire rb_hit = rb_take && che_rb_slot == slot && che_rb_ant == ant;
        wire pdc_hit = pdc_take && pdc_rb_slot == slot;
        wire rd_hit = buf_rd_en && buf_rd_slot == slot;
        wire [RFL_SC_W-1:0] addr = wr_hit ? fft_wr_sc : rb_hit ? che_rb_sc :
            pdc_hit ? pdc_rb_sc : buf_rd_sc;

        rfl_ram_sp #(
            .DEPTH(RFL_SC_MAX),
            .WIDTH(RFL_CPLX_W),
            .AW   (RFL_SC_W)
        ) u_ram (
            .clk      (clk),
            .ram_en   (wr_hit || rb_hit || pdc_hit || rd_hit),
            .ram_we   (wr_hit),
            .ram_addr (addr),
            .ram_wdata(fft_wr_data),
            .ram_rdata(slot_rdata[slot*NANT+ant])
        );
      end
    end
  endgenerate

  // Return chest reads two cycles after the grant
  reg rb_valid_s1;
  reg [RFL_BSLOT_W-1:0] rb_slot_s1;
  reg rb_ant_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_valid_s1   <= 1'b0;
      buf_rb_rvalid <= 1'b0;
    end else if (srst) begin
      rb_valid_s1   <= 1'b0;
      buf_rb_rvalid <= 1'b0;
    end else begin
      rb_valid_s1   <= rb_take;
      buf_rb_rvalid <= rb_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (rb_take) begin
      rb_slot_s1 <= che_rb_slot;
      rb_ant_s1  <= che_rb_ant;
    end
    if (rb_valid_s1) begin
      buf_rb_rdata <= slot_rdata[{rb_slot_s1, rb_ant_s1}];
    end
  end

  // Return PDCCH reads two cycles after the grant, both antennas
  reg pdc_valid_s1;
  reg [RFL_BSLOT_W-1:0] pdc_slot_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pdc_valid_s1      <= 1'b0;
      buf_pdc_rb_rvalid <= 1'b0;
    end else if (srst) begin
      pdc_valid_s1      <= 1'b0;
      buf_pdc_rb_rvalid <= 1'b0;
    end else begin
      pdc_valid_s1      <= pdc_take;
      buf_pdc_rb_rvalid <= pdc_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (pdc_take) begin
      pdc_slot_s1 <= pdc_rb_slot;
    end
    if (pdc_valid_s1) begin
      buf_pdc_rb_y0 <= slot_rdata[{pdc_slot_s1, 1'b0}];
      buf_pdc_rb_y1 <= slot_rdata[{pdc_slot_s1, 1'b1}];
    end
  end

  // Select the enumerator words
  always @(*) begin
    buf_rd_y0_s1 = slot_rdata[{buf_rd_slot_s1, 1'b0}];
    buf_rd_y1_s1 = slot_rdata[{buf_rd_slot_s1, 1'b1}];
  end

  // Give the estimate sets to the chest alone
  genvar set;
  generate
    for (set = 0; set < RFL_NESET; set = set + 1) begin : g_set
      rfl_ram_sp #(
          .DEPTH(RFL_EST_DEPTH),
          .WIDTH(RFL_CPLX_W),
          .AW   (RFL_EST_AW)
      ) u_ram (
          .clk      (clk),
          .ram_en   (che_es_en[set]),
          .ram_we   (che_es_we[set]),
          .ram_addr (che_es_addr[set*RFL_EST_AW+:RFL_EST_AW]),
          .ram_wdata(che_es_wdata[set*RFL_CPLX_W+:RFL_CPLX_W]),
          .ram_rdata(buf_es_rdata[set*RFL_CPLX_W+:RFL_CPLX_W])
      );
    end
  endgenerate

endmodule
