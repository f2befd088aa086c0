// RE stream: window lookup, filter requests and output merge

module rfl_chest_interp (
    clk,
    rst_n,
    srst,
    ctl_ctx_desc,
    che_pexp,
    che_set_dsym,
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
    che_ip_req_valid,
    che_fir_ip_ready,
    che_ip_req_set,
    che_ip_req_layers,
    che_ip_req_start,
    che_ip_req_taps,
    che_ip_req_coef,
    che_ip_req_shift0,
    che_ip_req_shift1,
    che_fir_ip_busy,
    che_fir_ip_done,
    che_fir_res_valid,
    che_fir_res_h,
    che_ip_nz_ren,
    che_ip_nz_addr,
    che_nz_rdata,
    che_set_free,
    che_set_free_id,
    che_eq_valid,
    eq_che_ready,
    che_eq_kind,
    che_eq_abort,
    che_eq_last,
    che_eq_ctx,
    che_eq_sym,
    che_eq_sc,
    che_eq_y0,
    che_eq_y1,
    che_eq_yexp0,
    che_eq_yexp1,
    che_eq_h0,
    che_eq_h1,
    che_eq_h2,
    che_eq_h3,
    che_eq_hexp,
    che_eq_nvar,
    che_eq_r00,
    che_eq_r11,
    che_eq_r01,
    che_eq_nexp,
    che_eq_dsym
);

  `include "rfl_defs.vh"

  localparam integer PIL_W = 9;
  localparam integer TAPS_W = 4;
  localparam integer SHIFT_W = 4;
  localparam integer PEXP_W = 5;
  localparam integer GRP_W = 6;
  localparam integer BACK_W = 3;
  localparam integer SEL_W = 2;
  localparam integer POS_W = 4;
  localparam integer CNT_W = 7;
  localparam integer CHUNK_N = 14;
  localparam integer CHUNK_PAD = 8 * CHUNK_N;
  localparam integer PART_W = 6;
  localparam integer RECIP_W = 11;
  localparam integer PROD_W = RFL_RB_W + RECIP_W;
  localparam integer PAD_W = RFL_RB_MAX + 4;
  localparam integer DIAG_MW = 15;
  localparam integer CROSS_MW = 14;
  localparam integer NZ_W = 64;
  localparam integer NZ_AW = 7;
  localparam integer PEXP_SET_W = 2 * PEXP_W;
  localparam integer SIDE_W = 4 + RFL_SYM_W + RFL_SC_W + 2 * RFL_CPLX_W + 2 * RFL_EXP_W;
  localparam integer META_W = RFL_SYM_W + 1 + RFL_HEXP_W + NZ_W;
  localparam integer RES_W = 8 * RFL_HVAL_W;
  localparam [NZ_AW-1:0] SET1_BASE = 7'd53;

  localparam [SEL_W-1:0] SEL_LEFT = 2'd1;
  localparam [SEL_W-1:0] SEL_RIGHT = 2'd2;
  localparam [RFL_HEXP_W-1:0] HEXP_BIAS = 6'd2;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  input wire [RFL_NESET*PEXP_SET_W-1:0] che_pexp;
  input wire [RFL_NESET*RFL_SYM_W-1:0] che_set_dsym;
  input wire buf_re_valid;
  output wire che_re_ready;
  input wire buf_re_kind;
  input wire buf_re_abort;
  input wire buf_re_last;
  input wire [RFL_CTX_W-1:0] buf_re_ctx;
  input wire [RFL_SYM_W-1:0] buf_re_sym;
  input wire [RFL_SC_W-1:0] buf_re_sc;
  input wire [RFL_ESET_W-1:0] buf_re_set;
  input wire buf_re_set_last;
  input wire [RFL_CPLX_W-1:0] buf_re_y0;
  input wire [RFL_CPLX_W-1:0] buf_re_y1;
  input wire [RFL_EXP_W-1:0] buf_re_exp0;
  input wire [RFL_EXP_W-1:0] buf_re_exp1;
  output wire che_ip_req_valid;
  input wire che_fir_ip_ready;
  output wire che_ip_req_set;
  output wire che_ip_req_layers;
  output wire [PIL_W-1:0] che_ip_req_start;
  output wire [TAPS_W-1:0] che_ip_req_taps;
  output wire [RFL_WCOEF_AW-1:0] che_ip_req_coef;
  output wire [SHIFT_W-1:0] che_ip_req_shift0;
  output wire [SHIFT_W-1:0] che_ip_req_shift1;
  input wire che_fir_ip_busy;
  input wire che_fir_ip_done;
  input wire che_fir_res_valid;
  input wire [RES_W-1:0] che_fir_res_h;
  output wire che_ip_nz_ren;
  output wire [NZ_AW-1:0] che_ip_nz_addr;
  input wire [NZ_W-1:0] che_nz_rdata;
  output reg che_set_free;
  output reg [RFL_ESET_W-1:0] che_set_free_id;
  output reg che_eq_valid;
  input wire eq_che_ready;
  output reg che_eq_kind;
  output reg che_eq_abort;
  output reg che_eq_last;
  output reg [RFL_CTX_W-1:0] che_eq_ctx;
  output reg [RFL_SYM_W-1:0] che_eq_sym;
  output reg [RFL_SC_W-1:0] che_eq_sc;
  output reg [RFL_CPLX_W-1:0] che_eq_y0;
  output reg [RFL_CPLX_W-1:0] che_eq_y1;
  output reg [RFL_EXP_W-1:0] che_eq_yexp0;
  output reg [RFL_EXP_W-1:0] che_eq_yexp1;
  output reg [2*RFL_HVAL_W-1:0] che_eq_h0;
  output reg [2*RFL_HVAL_W-1:0] che_eq_h1;
  output reg [2*RFL_HVAL_W-1:0] che_eq_h2;
  output reg [2*RFL_HVAL_W-1:0] che_eq_h3;
  output reg [RFL_HEXP_W-1:0] che_eq_hexp;
  output reg [RFL_NVAR_W-1:0] che_eq_nvar;
  output reg [RFL_NCOV_W-1:0] che_eq_r00;
  output reg [RFL_NCOV_W-1:0] che_eq_r11;
  output reg [2*RFL_NCOV_W-1:0] che_eq_r01;
  output reg [RFL_NEXP_W-1:0] che_eq_nexp;
  output reg [RFL_SYM_W-1:0] che_eq_dsym;

  // Split k into RB and position: k/4 is divided by three bit by bit,
  // and the remainder gives k mod 12
  function [RFL_RB_W+1:0] split_sc;
    input [RFL_SC_W-1:0] sc;
    reg [1:0] rem;
    reg [2:0] trial;
    reg [RFL_RB_W-1:0] quot;
    integer i;
    begin
      rem  = 2'd0;
      quot = {RFL_RB_W{1'b0}};
      for (i = RFL_SC_W - 1; i >= 2; i = i - 1) begin
        trial = {rem, sc[i]};
        if (trial >= 3'd3) begin
          rem = trial[1:0] - 2'd3;
          if (i - 2 < RFL_RB_W) begin
            quot[i-2] = 1'b1;
          end
        end else begin
          rem = trial[1:0];
        end
      end
      split_sc = {quot, rem};
    end
  endfunction

  // Count the ones of a byte as an adder tree
  function [3:0] count8;
    input [7:0] bits;
    reg [1:0] pair0;
    reg [1:0] pair1;
    reg [1:0] pair2;
    reg [1:0] pair3;
    begin
      pair0  = {1'b0, bits[0]} + {1'b0, bits[1]};
      pair1  = {1'b0, bits[2]} + {1'b0, bits[3]};
      pair2  = {1'b0, bits[4]} + {1'b0, bits[5]};
      pair3  = {1'b0, bits[6]} + {1'b0, bits[7]};
      count8 = ({2'b00, pair0} + {2'b00, pair1}) + ({2'b00, pair2} + {2'b00, pair3});
    end
  endfunction

  // Look up ceil(2^11/G): (r * ceil(2^11/G)) >> 11 is floor(r/G) for
  // every RB number below 128
  function [RECIP_W-1:0] group_recip;
    input [RFL_D_RBG_W-1:0] size;
    begin
      case (size)
        5'd2: group_recip = 11'd1024;
        5'd3: group_recip = 11'd683;
        5'd4: group_recip = 11'd512;
        5'd5: group_recip = 11'd410;
        5'd6: group_recip = 11'd342;
        5'd7: group_recip = 11'd293;
        5'd8: group_recip = 11'd256;
        5'd9: group_recip = 11'd228;
        5'd10: group_recip = 11'd205;
        5'd11: group_recip = 11'd187;
        5'd12: group_recip = 11'd171;
        5'd13: group_recip = 11'd158;
        5'd14: group_recip = 11'd147;
        5'd15: group_recip = 11'd137;
        default: group_recip = 11'd128;
      endcase
    end
  endfunction

  // Advance a stage when it is empty or its item moves on
  reg v_a;
  reg v_b;
  reg v_c;
  reg v_d;
  reg v_e;
  reg v_f;
  reg v_g;
  reg v_i;
  wire iss_leave;
  wire rdy_i = !v_i || iss_leave;
  wire rdy_g = !v_g || rdy_i;
  wire rdy_f = !v_f || rdy_g;
  wire rdy_e = !v_e || rdy_f;
  wire rdy_d = !v_d || rdy_e;
  wire rdy_c = !v_c || rdy_d;
  wire rdy_b = !v_b || rdy_c;
  wire rdy_a = !v_a || rdy_b;

  // Queue the pass-through fields
  wire side_ready;
  wire side_valid;
  wire side_pop;
  wire [SIDE_W-1:0] side_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] side_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire re_take = buf_re_valid && che_re_ready;

  assign che_re_ready = side_ready && rdy_a && !srst;

  rfl_fifo #(
      .WIDTH(SIDE_W),
      .DEPTH(4),
      .AW   (2)
  ) u_side_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .srst(srst),
      .in_valid(re_take),
      .in_ready(side_ready),
      .in_data({
        buf_re_kind,
        buf_re_abort,
        buf_re_last,
        buf_re_ctx,
        buf_re_sym,
        buf_re_sc,
        buf_re_y0,
        buf_re_y1,
        buf_re_exp0,
        buf_re_exp1
      }),
      .out_valid(side_valid),
      .out_ready(side_pop),
      .out_data(side_data),
      .fifo_level(side_level)
  );

  // Move the valid bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_a <= 1'b0;
      v_b <= 1'b0;
      v_c <= 1'b0;
      v_d <= 1'b0;
      v_e <= 1'b0;
      v_f <= 1'b0;
      v_g <= 1'b0;
      v_i <= 1'b0;
    end else if (srst) begin
      v_a <= 1'b0;
      v_b <= 1'b0;
      v_c <= 1'b0;
      v_d <= 1'b0;
      v_e <= 1'b0;
      v_f <= 1'b0;
      v_g <= 1'b0;
      v_i <= 1'b0;
    end else begin
      if (rdy_a) v_a <= re_take;
      if (rdy_b) v_b <= v_a;
      if (rdy_c) v_c <= v_b;
      if (rdy_d) v_d <= v_c;
      if (rdy_e) v_e <= v_d;
      if (rdy_f) v_f <= v_e;
      if (rdy_g) v_g <= v_f;
      if (rdy_i) v_i <= v_g;
    end
  end

  // Stage A: take the item
  reg kind_a;
  reg set_a;
  reg set_last_a;
  reg ctx_a;
  reg [RFL_SC_W-1:0] sc_a;

  always @(posedge clk) begin
    if (rdy_a) begin
      kind_a <= buf_re_kind;
      set_a <= buf_re_set;
      set_last_a <= buf_re_set_last;
      ctx_a <= buf_re_ctx;
      sc_a <= buf_re_sc;
    end
  end

  // Stage B: find RB and position
  wire [RFL_RB_W+1:0] split_a = split_sc(sc_a);
  wire [RFL_D_RBG_W-1:0] rbg_a = ctl_ctx_desc[ctx_a*RFL_D_W+RFL_D_RBG_LSB+:RFL_D_RBG_W];

  reg kind_b;
  reg set_b;
  reg set_last_b;
  reg ctx_b;
  reg [RFL_RB_W-1:0] rb_b;
  reg [POS_W-1:0] pos_b;
  reg [RECIP_W-1:0] recip_b;

  always @(posedge clk) begin
    if (rdy_b) begin
      kind_b <= kind_a;
      set_b <= set_a;
      set_last_b <= set_last_a;
      ctx_b <= ctx_a;
      rb_b <= split_a[RFL_RB_W+1:2];
      pos_b <= {split_a[1:0], sc_a[1:0]};
      recip_b <= group_recip(rbg_a);
    end
  end

  // Stage C: find segment, count chunks, scale group
  wire [RFL_RB_MAX-1:0] alloc_b = ctl_ctx_desc[ctx_b*RFL_D_W+RFL_D_ALLOC_LSB+:RFL_RB_MAX];
  wire [1:0] crb0_lsb_b = ctl_ctx_desc[ctx_b*RFL_D_W+RFL_D_CRB0_LSB+:2];
  wire [1:0] prg_b = ctl_ctx_desc[ctx_b*RFL_D_W+RFL_D_PRG_LSB+:2];
  wire type_b = ctl_ctx_desc[ctx_b*RFL_D_W+RFL_D_DMTYPE_BIT];
  wire [PAD_W-1:0] alloc_pad = {2'b00, alloc_b, 2'b00};
  wire [1:0] near_below = alloc_pad[rb_b+:2];
  wire [1:0] near_above = alloc_pad[rb_b+3+:2];
  wire [1:0] crb_lsb = crb0_lsb_b + rb_b[1:0];
  wire [BACK_W-1:0] seg_back;
  wire [TAPS_W-1:0] seg_taps;
  wire [SEL_W-1:0] seg_sel;

  rfl_chest_seg u_seg (
      .seg_type    (type_b),
      .seg_prg     (prg_b),
      .seg_crb_lsb (crb_lsb),
      .seg_alloc   ({near_above, near_below}),
      .che_seg_back(seg_back),
      .che_seg_taps(seg_taps),
      .che_seg_sel (seg_sel)
  );

  reg [CHUNK_PAD-1:0] below_b;
  integer bit_index;

  always @(*) begin
    below_b = {CHUNK_PAD{1'b0}};
    for (bit_index = 0; bit_index < RFL_RB_MAX; bit_index = bit_index + 1) begin
      below_b[bit_index] = alloc_b[bit_index] && (bit_index < rb_b);
    end
  end

  reg kind_c;
  reg set_c;
  reg set_last_c;
  reg ctx_c;
  reg [POS_W-1:0] pos_c;
  reg [BACK_W-1:0] back_c;
  reg [TAPS_W-1:0] taps_c;
  reg [SEL_W-1:0] sel_c;
  reg [4*CHUNK_N-1:0] chunks_c;
  // The group index is bits 16 to 11 of the product; the fraction below
  // is dropped and bit 17 stays clear for every RB below 128
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PROD_W-1:0] group_prod_c;
  /* verilator lint_on UNUSEDSIGNAL */
  integer chunk;

  always @(posedge clk) begin
    if (rdy_c) begin
      kind_c <= kind_b;
      set_c <= set_b;
      set_last_c <= set_last_b;
      ctx_c <= ctx_b;
      pos_c <= pos_b;
      back_c <= seg_back;
      taps_c <= seg_taps;
      sel_c <= seg_sel;
      for (chunk = 0; chunk < CHUNK_N; chunk = chunk + 1) begin
        chunks_c[chunk*4+:4] <= count8(below_b[chunk*8+:8]);
      end
      group_prod_c <= rb_b * recip_b;
    end
  end

  // Stage D: add counts, address the noise word
  reg kind_d;
  reg set_d;
  reg set_last_d;
  reg ctx_d;
  reg [POS_W-1:0] pos_d;
  reg [BACK_W-1:0] back_d;
  reg [TAPS_W-1:0] taps_d;
  reg [SEL_W-1:0] sel_d;
  reg [4*PART_W-1:0] parts_d;
  reg [NZ_AW-1:0] nz_addr_d;
  integer part;

  always @(posedge clk) begin
    if (rdy_d) begin
      kind_d <= kind_c;
      set_d <= set_c;
      set_last_d <= set_last_c;
      ctx_d <= ctx_c;
      pos_d <= pos_c;
      back_d <= back_c;
      taps_d <= taps_c;
      sel_d <= sel_c;
      for (part = 0; part < 3; part = part + 1) begin
        parts_d[part*PART_W+:PART_W] <= {2'b00, chunks_c[part*16+:4]} + {2'b00, chunks_c[part*16+4+:4]} +
            {2'b00, chunks_c[part*16+8+:4]} + {2'b00, chunks_c[part*16+12+:4]};
      end
      parts_d[3*PART_W+:PART_W] <= {2'b00, chunks_c[48+:4]} + {2'b00, chunks_c[52+:4]};
      nz_addr_d <= (set_c ? SET1_BASE : {NZ_AW{1'b0}}) + {1'b0, group_prod_c[PROD_W-2:RECIP_W]};
    end
  end

  // Stage E: total the RBs below
  reg kind_e;
  reg set_e;
  reg set_last_e;
  reg ctx_e;
  reg [POS_W-1:0] pos_e;
  reg [BACK_W-1:0] back_e;
  reg [TAPS_W-1:0] taps_e;
  reg [SEL_W-1:0] sel_e;
  reg [CNT_W-1:0] count_e;
  reg [NZ_AW-1:0] nz_addr_e;

  always @(posedge clk) begin
    if (rdy_e) begin
      kind_e <= kind_d;
      set_e <= set_d;
      set_last_e <= set_last_d;
      ctx_e <= ctx_d;
      pos_e <= pos_d;
      back_e <= back_d;
      taps_e <= taps_d;
      sel_e <= sel_d;
      count_e <= {1'b0, parts_d[0+:PART_W]} + {1'b0, parts_d[PART_W+:PART_W]} +
          {1'b0, parts_d[2*PART_W+:PART_W]} + {1'b0, parts_d[3*PART_W+:PART_W]};
      nz_addr_e <= nz_addr_d;
    end
  end

  // Stage F: find first pilot and set
  wire type_e = ctl_ctx_desc[ctx_e*RFL_D_W+RFL_D_DMTYPE_BIT];
  wire layers_e = ctl_ctx_desc[ctx_e*RFL_D_W+RFL_D_LAYERS_BIT];
  wire [RFL_WSET_W-1:0] wint_e = ctl_ctx_desc[ctx_e*RFL_D_W+RFL_D_WIN_LSB+:RFL_WSET_W];
  wire [RFL_WSET_W-1:0] wleft_e = ctl_ctx_desc[ctx_e*RFL_D_W+RFL_D_WLEFT_LSB+:RFL_WSET_W];
  wire [RFL_WSET_W-1:0] wright_e = ctl_ctx_desc[ctx_e*RFL_D_W+RFL_D_WRIGHT_LSB+:RFL_WSET_W];

  reg kind_f;
  reg set_f;
  reg layers_f;
  reg set_last_f;
  reg [POS_W-1:0] pos_f;
  reg [BACK_W-1:0] back_f;
  reg [TAPS_W-1:0] taps_f;
  reg [RFL_WSET_W-1:0] wset_f;
  reg [PIL_W-1:0] base_f;
  reg [NZ_AW-1:0] nz_addr_f;

  always @(posedge clk) begin
    if (rdy_f) begin
      kind_f <= kind_e;
      set_f <= set_e;
      layers_f <= layers_e;
      set_last_f <= set_last_e;
      pos_f <= pos_e;
      back_f <= back_e;
      taps_f <= taps_e;
      case (sel_e)
        SEL_LEFT:  wset_f <= wleft_e;
        SEL_RIGHT: wset_f <= wright_e;
        default:   wset_f <= wint_e;
      endcase
      base_f <= type_e ? {1'b0, count_e, 1'b0} : ({1'b0, count_e, 1'b0} + {2'b00, count_e});
      nz_addr_f <= nz_addr_e;
    end
  end

  // Stage G: place window and row
  reg kind_g;
  reg set_g;
  reg layers_g;
  reg set_last_g;
  reg [PIL_W-1:0] start_g;
  reg [TAPS_W-1:0] taps_g;
  reg [RFL_WCOEF_AW-1:0] coef_g;
  reg [NZ_AW-1:0] nz_addr_g;

  always @(posedge clk) begin
    if (rdy_g) begin
      kind_g <= kind_f;
      set_g <= set_f;
      layers_g <= layers_f;
      set_last_g <= set_last_f;
      start_g <= base_f - {{(PIL_W - BACK_W) {1'b0}}, back_f};
      taps_g <= taps_f;
      coef_g <= {wset_f, 6'b000000} + {1'b0, wset_f, 5'b00000} + {3'b000, pos_f, 3'b000};
      nz_addr_g <= nz_addr_f;
    end
  end

  // Read the noise word as the item enters the issue stage. The store's
  // read data holds while the item waits there.
  assign che_ip_nz_ren  = v_g && rdy_i;
  assign che_ip_nz_addr = nz_addr_g;

  // Take the result shifts from the set's block exponents, which stay
  // fixed while the stream uses the set
  wire [PEXP_W-1:0] pexp0_g = che_pexp[set_g*PEXP_SET_W+:PEXP_W];
  wire [PEXP_W-1:0] pexp1_g = che_pexp[set_g*PEXP_SET_W+PEXP_W+:PEXP_W];
  wire [PEXP_W-1:0] pexp_max_g = (pexp0_g > pexp1_g) ? pexp0_g : pexp1_g;

  // Issue one filter request per RE
  reg kind_i;
  reg set_i;
  reg layers_i;
  reg set_last_i;
  reg [PIL_W-1:0] start_i;
  reg [TAPS_W-1:0] taps_i;
  reg [RFL_WCOEF_AW-1:0] coef_i;
  reg [SHIFT_W-1:0] shift0_i;
  reg [SHIFT_W-1:0] shift1_i;
  reg [RFL_HEXP_W-1:0] hexp_i;
  reg free_pend;
  reg free_pend_set;

  always @(posedge clk) begin
    if (rdy_i) begin
      kind_i <= kind_g;
      set_i <= set_g;
      layers_i <= layers_g;
      set_last_i <= set_last_g;
      start_i <= start_g;
      taps_i <= taps_g;
      coef_i <= coef_g;
      shift0_i <= pexp_max_g[SHIFT_W-1:0] - pexp0_g[SHIFT_W-1:0];
      shift1_i <= pexp_max_g[SHIFT_W-1:0] - pexp1_g[SHIFT_W-1:0];
      hexp_i <= {1'b0, pexp_max_g} - HEXP_BIAS;
    end
  end

  wire [RFL_SYM_W-1:0] dsym_i = che_set_dsym[set_i*RFL_SYM_W+:RFL_SYM_W];
  wire meta_ready;
  wire meta_valid;
  wire meta_pop;
  wire [META_W-1:0] meta_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] meta_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire is_re = (kind_i == RFL_RE_KIND_RE[0]);
  wire end_ok = !che_fir_ip_busy && !free_pend;
  wire end_free = v_i && !is_re && set_last_i && end_ok && meta_ready;

  assign che_ip_req_valid = v_i && is_re && meta_ready;
  assign che_ip_req_set = set_i;
  assign che_ip_req_layers = layers_i;
  assign che_ip_req_start = start_i;
  assign che_ip_req_taps = taps_i;
  assign che_ip_req_coef = coef_i;
  assign che_ip_req_shift0 = shift0_i;
  assign che_ip_req_shift1 = shift1_i;

  wire ip_take = che_ip_req_valid && che_fir_ip_ready;
  assign iss_leave = ip_take || (v_i && !is_re && meta_ready && (!set_last_i || end_ok));

  rfl_fifo #(
      .WIDTH(META_W),
      .DEPTH(2),
      .AW   (1)
  ) u_meta_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .srst      (srst),
      .in_valid  (iss_leave),
      .in_ready  (meta_ready),
      .in_data   (is_re ? {dsym_i, layers_i, hexp_i, che_nz_rdata} : {META_W{1'b0}}),
      .out_valid (meta_valid),
      .out_ready (meta_pop),
      .out_data  (meta_data),
      .fifo_level(meta_level)
  );

  // Release sets after their last item
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pend <= 1'b0;
      free_pend_set <= 1'b0;
      che_set_free <= 1'b0;
      che_set_free_id <= 1'b0;
    end else if (srst) begin
      free_pend <= 1'b0;
      free_pend_set <= 1'b0;
      che_set_free <= 1'b0;
      che_set_free_id <= 1'b0;
    end else begin
      che_set_free <= (free_pend && che_fir_ip_done) || end_free;
      if (free_pend && che_fir_ip_done) begin
        che_set_free_id <= free_pend_set;
      end else if (end_free) begin
        che_set_free_id <= set_i;
      end
      if (ip_take && set_last_i) begin
        free_pend <= 1'b1;
        free_pend_set <= set_i;
      end else if (che_fir_ip_done) begin
        free_pend <= 1'b0;
      end
    end
  end

  // Queue the estimates
  wire res_valid;
  wire res_pop;
  wire [RES_W-1:0] res_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire res_ready;
  wire [1:0] res_level;
  /* verilator lint_on UNUSEDSIGNAL */

  rfl_fifo #(
      .WIDTH(RES_W),
      .DEPTH(2),
      .AW   (1)
  ) u_res_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .srst      (srst),
      .in_valid  (che_fir_res_valid),
      .in_ready  (res_ready),
      .in_data   (che_fir_res_h),
      .out_valid (res_valid),
      .out_ready (res_pop),
      .out_data  (res_data),
      .fifo_level(res_level)
  );

  // Join fields, estimate and noise
  wire side_is_re = (side_data[SIDE_W-1] == RFL_RE_KIND_RE[0]);
  wire out_load = (!che_eq_valid || eq_che_ready) && side_valid && meta_valid &&
      (!side_is_re || res_valid);

  assign side_pop = out_load;
  assign meta_pop = out_load;
  assign res_pop  = out_load && side_is_re;

  // Unpack the noise word: exponent, R00, R11, and R01 whose LSB is four
  // LSBs of the diagonal terms
  wire [RFL_SYM_W-1:0] out_dsym = meta_data[META_W-1-:RFL_SYM_W];
  wire out_layers = meta_data[NZ_W+RFL_HEXP_W];
  wire [RFL_HEXP_W-1:0] out_hexp = meta_data[NZ_W+:RFL_HEXP_W];
  wire [RFL_NEXP_W-1:0] out_nexp = meta_data[NZ_W-1-:RFL_NEXP_W];
  wire [DIAG_MW-1:0] out_r00 = meta_data[2*CROSS_MW+DIAG_MW+:DIAG_MW];
  wire [DIAG_MW-1:0] out_r11 = meta_data[2*CROSS_MW+:DIAG_MW];
  wire [CROSS_MW-1:0] out_rre = meta_data[CROSS_MW+:CROSS_MW];
  wire [CROSS_MW-1:0] out_rim = meta_data[0+:CROSS_MW];
  // Halving the sum drops its LSB
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIAG_MW:0] out_sum = {1'b0, out_r00} + {1'b0, out_r11};
  /* verilator lint_on UNUSEDSIGNAL */
  wire keep_l1 = side_is_re && out_layers;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      che_eq_valid <= 1'b0;
    end else if (srst) begin
      che_eq_valid <= 1'b0;
    end else if (out_load) begin
      che_eq_valid <= 1'b1;
    end else if (eq_che_ready) begin
      che_eq_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      {che_eq_kind, che_eq_abort, che_eq_last, che_eq_ctx, che_eq_sym, che_eq_sc, che_eq_y0, che_eq_y1,
       che_eq_yexp0, che_eq_yexp1} <= side_data;
      che_eq_h0 <= side_is_re ? res_data[0+:2*RFL_HVAL_W] : {2 * RFL_HVAL_W{1'b0}};
      che_eq_h1 <= side_is_re ? res_data[2*RFL_HVAL_W+:2*RFL_HVAL_W] : {2 * RFL_HVAL_W{1'b0}};
      che_eq_h2 <= keep_l1 ? res_data[4*RFL_HVAL_W+:2*RFL_HVAL_W] : {2 * RFL_HVAL_W{1'b0}};
      che_eq_h3 <= keep_l1 ? res_data[6*RFL_HVAL_W+:2*RFL_HVAL_W] : {2 * RFL_HVAL_W{1'b0}};
      che_eq_hexp <= out_hexp;
      che_eq_nvar <= {1'b0, out_sum[DIAG_MW:1]};
      che_eq_r00 <= {1'b0, out_r00};
      che_eq_r11 <= {1'b0, out_r11};
      che_eq_r01 <= {out_rim, 2'b00, out_rre, 2'b00};
      che_eq_nexp <= out_nexp;
      che_eq_dsym <= out_dsym;
    end
  end

endmodule
