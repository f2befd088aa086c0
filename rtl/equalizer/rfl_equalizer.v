// Equalizer, one-layer MRC with post-SINR

module rfl_equalizer (
    clk,
    rst_n,
    srst,
    ctl_ctx_desc,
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
    che_eq_hexp,
    che_eq_nvar,
    che_eq_nexp,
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

  // Item period and multiply bank
  localparam integer PERIOD = 8;
  localparam integer SLOT_W = 3;
  localparam integer NLANE = 2;
  localparam integer OP_W = 16;
  localparam integer PROD_W = 2 * OP_W;

  // Output queue, deep enough for every item in flight
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_AW = 2;
  localparam integer FLIGHT_W = OUT_AW + 2;

  // Datapath widths
  localparam integer GAIN_W = 32;
  localparam integer GSUM_W = GAIN_W + 1;
  localparam integer CORR_W = 29;
  localparam integer ALIGN_W = CORR_W + 1;
  localparam integer Z_W = ALIGN_W;
  localparam integer ZQ_W = Z_W + 1;
  localparam integer ZSH_W = 4;
  localparam integer LEAD_W = 6;
  localparam integer MANT_W = 16;
  localparam integer SH_W = 10;
  localparam integer RSH_W = 5;
  localparam integer FQ_W = PROD_W + 1;
  localparam integer X_W = 16;
  localparam integer SINR_W = RFL_SINR_W;

  // Scale constants. Q3.12 with a 2^15 mantissa and a 2^15 reciprocal gives
  // -3, and Q12.4 with a 2^14 mantissa and a 2^15 reciprocal gives -25.
  localparam signed [SH_W-1:0] X_BIAS = -10'sd3;
  localparam signed [SH_W-1:0] SINR_BIAS = -10'sd25;
  localparam signed [SH_W-1:0] RSH_MAX = 10'sd31;
  localparam [RSH_W-1:0] RSH_LIMIT = 5'd31;
  localparam integer ZM_TOP = OP_W - 1;
  localparam [ZSH_W-1:0] ZSH_ZERO = 4'd0;
  localparam [X_W-1:0] X_MAX = 16'h7fff;
  localparam [X_W-1:0] X_MIN = 16'h8000;
  localparam [SINR_W-1:0] SINR_MAX = 16'hffff;
  localparam signed [ZQ_W-1:0] ZQ_HALF = 1;
  localparam signed [FQ_W-1:0] FQ_HALF = 1;

  // Operand sources of the bank
  localparam integer SRC_W = 4;
  localparam integer SRC_N = 14;
  localparam [SRC_W-1:0] SRC_ZERO = 4'd0;
  localparam [SRC_W-1:0] SRC_H0I = 4'd1;
  localparam [SRC_W-1:0] SRC_H0Q = 4'd2;
  localparam [SRC_W-1:0] SRC_H1I = 4'd3;
  localparam [SRC_W-1:0] SRC_H1Q = 4'd4;
  localparam [SRC_W-1:0] SRC_Y0I = 4'd5;
  localparam [SRC_W-1:0] SRC_Y0Q = 4'd6;
  localparam [SRC_W-1:0] SRC_Y1I = 4'd7;
  localparam [SRC_W-1:0] SRC_Y1Q = 4'd8;
  localparam [SRC_W-1:0] SRC_ZMI = 4'd9;
  localparam [SRC_W-1:0] SRC_ZMQ = 4'd10;
  localparam [SRC_W-1:0] SRC_RG = 4'd11;
  localparam [SRC_W-1:0] SRC_GM = 4'd12;
  localparam [SRC_W-1:0] SRC_RN = 4'd13;

  // Destinations of the lane sum
  localparam integer DEST_W = 3;
  localparam [DEST_W-1:0] DEST_NONE = 3'd0;
  localparam [DEST_W-1:0] DEST_G0 = 3'd1;
  localparam [DEST_W-1:0] DEST_G1 = 3'd2;
  localparam [DEST_W-1:0] DEST_RE0 = 3'd3;
  localparam [DEST_W-1:0] DEST_IM0 = 3'd4;
  localparam [DEST_W-1:0] DEST_RE1 = 3'd5;
  localparam [DEST_W-1:0] DEST_IM1 = 3'd6;

  // Microprogram slots
  localparam [SLOT_W-1:0] SLOT_H0 = 3'd0;
  localparam [SLOT_W-1:0] SLOT_H1 = 3'd1;
  localparam [SLOT_W-1:0] SLOT_RE0 = 3'd2;
  localparam [SLOT_W-1:0] SLOT_IM0 = 3'd3;
  localparam [SLOT_W-1:0] SLOT_RE1 = 3'd4;
  localparam [SLOT_W-1:0] SLOT_IM1 = 3'd5;
  localparam [SLOT_W-1:0] SLOT_SINR = 3'd6;
  localparam [SLOT_W-1:0] SLOT_X = 3'd7;
  localparam integer SLOT_LAST_INT = PERIOD - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_INT[SLOT_W-1:0];

  // Fixed-function steps by slot. Cycle c of an item falls in slot c mod 8,
  // and the comment gives c.
  localparam [SLOT_W-1:0] SLOT_EXP = 3'd0;  // c0
  localparam [SLOT_W-1:0] SLOT_GSUM = 3'd4;  // c4
  localparam [SLOT_W-1:0] SLOT_GAIN = 3'd5;  // c5
  localparam [SLOT_W-1:0] SLOT_ALIGN0 = 3'd6;  // c6
  localparam [SLOT_W-1:0] SLOT_GM = 3'd7;  // c7
  localparam [SLOT_W-1:0] SLOT_ALIGN1 = 3'd0;  // c8
  localparam [SLOT_W-1:0] SLOT_RN = 3'd0;  // c8, noise presented at c1
  localparam [SLOT_W-1:0] SLOT_ZSUM = 3'd1;  // c9
  localparam [SLOT_W-1:0] SLOT_ZLEAD = 3'd2;  // c10
  localparam [SLOT_W-1:0] SLOT_ZSHIFT = 3'd3;  // c11
  localparam [SLOT_W-1:0] SLOT_ZROUND = 3'd4;  // c12
  localparam [SLOT_W-1:0] SLOT_RG = 3'd4;  // c12
  localparam [SLOT_W-1:0] SLOT_SHIFT = 3'd5;  // c13
  localparam [SLOT_W-1:0] SLOT_LIMIT = 3'd6;  // c14
  localparam [SLOT_W-1:0] SLOT_SSHIFT = 3'd0;  // c16
  localparam [SLOT_W-1:0] SLOT_SROUND = 3'd1;  // c17
  localparam [SLOT_W-1:0] SLOT_XSHIFT = 3'd1;  // c17
  localparam [SLOT_W-1:0] SLOT_XROUND = 3'd2;  // c18
  localparam [SLOT_W-1:0] SLOT_PUSH = 3'd3;  // c19

  input wire clk;
  input wire rst_n;
  input wire srst;
  // Only the tag field of each descriptor is read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RFL_NCTX*RFL_D_W-1:0] ctl_ctx_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire che_eq_valid;
  output wire eq_che_ready;
  input wire che_eq_kind;
  input wire che_eq_abort;
  input wire che_eq_last;
  input wire [RFL_CTX_W-1:0] che_eq_ctx;
  input wire [RFL_SYM_W-1:0] che_eq_sym;
  input wire [RFL_SC_W-1:0] che_eq_sc;
  input wire [RFL_CPLX_W-1:0] che_eq_y0;
  input wire [RFL_CPLX_W-1:0] che_eq_y1;
  input wire [RFL_EXP_W-1:0] che_eq_yexp0;
  input wire [RFL_EXP_W-1:0] che_eq_yexp1;
  input wire [2*RFL_HVAL_W-1:0] che_eq_h0;
  input wire [2*RFL_HVAL_W-1:0] che_eq_h1;
  input wire [RFL_HEXP_W-1:0] che_eq_hexp;
  input wire [RFL_NVAR_W-1:0] che_eq_nvar;
  input wire [RFL_NEXP_W-1:0] che_eq_nexp;
  output wire m_data_tvalid;
  input wire m_data_tready;
  output wire [RFL_AXIS_W-1:0] m_data_tdata;
  output wire m_data_tlast;
  output wire [RFL_TUSER_W-1:0] m_data_tuser;
  output wire eq_job_done;
  output wire [RFL_CTX_W-1:0] eq_job_ctx;
  output wire eq_job_aborted;
  output wire [RFL_BEAT_CNT_W-1:0] eq_job_beats;
  output wire eq_out_idle;

  // Saturate a signed value to the output width
  function [X_W-1:0] clip_signed;
    input [FQ_W-1:0] value;
    begin
      if (!value[FQ_W-1] && (|value[FQ_W-2:X_W-1])) begin
        clip_signed = X_MAX;
      end else if (value[FQ_W-1] && !(&value[FQ_W-2:X_W-1])) begin
        clip_signed = X_MIN;
      end else begin
        clip_signed = value[X_W-1:0];
      end
    end
  endfunction

  // Right shift that leaves a signed value within the operand width
  function [ZSH_W-1:0] mant_shift;
    input [Z_W-1:0] value;
    reg [Z_W-1:0] magnitude;
    reg [ZSH_W-1:0] step;
    integer bit_index;
    begin
      magnitude = value ^ {Z_W{value[Z_W-1]}};
      mant_shift = ZSH_ZERO;
      step = ZSH_ZERO;
      for (bit_index = ZM_TOP; bit_index < Z_W - 1; bit_index = bit_index + 1) begin
        step = step + 1'b1;
        if (magnitude[bit_index]) begin
          mant_shift = step;
        end
      end
    end
  endfunction

  // Item control
  reg [SLOT_W-1:0] eq_slot;
  reg eq_valid_s0;
  reg eq_valid_s8;
  reg eq_valid_s16;
  reg eq_uc_sub_d1;
  reg eq_uc_sub_d2;
  reg [DEST_W-1:0] eq_uc_dest_d1;
  reg [DEST_W-1:0] eq_uc_dest_d2;

  // Item registers, one set per period
  reg [RFL_CPLX_W-1:0] eq_y0_s0;
  reg [RFL_CPLX_W-1:0] eq_y1_s0;
  reg [2*RFL_HVAL_W-1:0] eq_h0_s0;
  reg [2*RFL_HVAL_W-1:0] eq_h1_s0;
  reg [RFL_EXP_W-1:0] eq_yexp0_s0;
  reg [RFL_EXP_W-1:0] eq_yexp1_s0;
  reg [RFL_HEXP_W-1:0] eq_hexp_s0;
  reg [RFL_NVAR_W-1:0] eq_nvar_s0;
  reg [RFL_NEXP_W-1:0] eq_nexp_s0;
  reg eq_kind_s0;
  reg eq_abort_s0;
  reg eq_last_s0;
  reg [RFL_CTX_W-1:0] eq_ctx_s0;
  reg [RFL_TAG_W-1:0] eq_tag_s0;
  reg [RFL_SYM_W-1:0] eq_sym_s0;
  reg [RFL_SC_W-1:0] eq_sc_s0;
  reg eq_kind_s8;
  reg eq_abort_s8;
  reg eq_last_s8;
  reg [RFL_CTX_W-1:0] eq_ctx_s8;
  reg [RFL_TAG_W-1:0] eq_tag_s8;
  reg [RFL_SYM_W-1:0] eq_sym_s8;
  reg [RFL_SC_W-1:0] eq_sc_s8;
  reg eq_kind_s16;
  reg eq_abort_s16;
  reg eq_last_s16;
  reg [RFL_CTX_W-1:0] eq_ctx_s16;
  reg [RFL_TAG_W-1:0] eq_tag_s16;
  reg [RFL_SYM_W-1:0] eq_sym_s16;
  reg [RFL_SC_W-1:0] eq_sc_s16;

  // Microprogram word
  reg [NLANE*SRC_W-1:0] eq_uc_a;
  reg [NLANE*SRC_W-1:0] eq_uc_b;
  reg eq_uc_sub;
  reg [DEST_W-1:0] eq_uc_dest;

  // Bank products and sum destinations
  reg signed [PROD_W-1:0] eq_prod[0:NLANE-1];
  reg [GAIN_W-1:0] eq_g0_s3;
  reg [GAIN_W-1:0] eq_g1_s4;
  reg signed [CORR_W-1:0] eq_re0_s5;
  reg signed [CORR_W-1:0] eq_im0_s6;
  reg signed [CORR_W-1:0] eq_re1_s7;
  reg signed [CORR_W-1:0] eq_im1_s8;

  // Exponents
  reg [RFL_EXP_W-1:0] eq_d0_s1;
  reg [RFL_EXP_W-1:0] eq_d1_s1;
  reg signed [SH_W-1:0] eq_xbase_s1;
  reg signed [SH_W-1:0] eq_sbase_s1;
  reg signed [SH_W-1:0] eq_xbase_s8;
  reg signed [SH_W-1:0] eq_sbase_s8;

  // Gain, combined matched filter and its mantissa
  reg [GSUM_W-1:0] eq_gsum_s5;
  reg signed [ALIGN_W-1:0] eq_are_s7;
  reg signed [ALIGN_W-1:0] eq_aim_s7;
  reg signed [ALIGN_W-1:0] eq_bre_s9;
  reg signed [ALIGN_W-1:0] eq_bim_s9;
  reg signed [Z_W-1:0] eq_zre_s10;
  reg signed [Z_W-1:0] eq_zim_s10;
  reg [ZSH_W-1:0] eq_zshre_s11;
  reg [ZSH_W-1:0] eq_zshim_s11;
  reg signed [ZQ_W-1:0] eq_zqre_s12;
  reg signed [ZQ_W-1:0] eq_zqim_s12;
  reg [OP_W-1:0] eq_zmre_s13;
  reg [OP_W-1:0] eq_zmim_s13;

  // Reciprocals
  reg [OP_W-1:0] eq_rn_s9;
  reg [LEAD_W-1:0] eq_kn_s9;
  reg eq_nzero_s9;
  reg [OP_W-1:0] eq_gm_s8;
  reg [OP_W-1:0] eq_rg_s13;
  reg [LEAD_W-1:0] eq_kg_s13;

  // Output scaling
  reg signed [SH_W-1:0] eq_sxre_s14;
  reg signed [SH_W-1:0] eq_sxim_s14;
  reg signed [SH_W-1:0] eq_ss_s14;
  reg eq_xsatre_s15;
  reg eq_xsatim_s15;
  reg [RSH_W-1:0] eq_xrre_s15;
  reg [RSH_W-1:0] eq_xrim_s15;
  reg eq_ssat_s15;
  reg [RSH_W-1:0] eq_sr_s15;
  reg [FQ_W-1:0] eq_sq_s17;
  reg eq_szero_s17;
  reg [SINR_W-1:0] eq_sinr_s18;
  reg signed [FQ_W-1:0] eq_xqre_s18;
  reg signed [FQ_W-1:0] eq_xqim_s18;
  reg eq_xzre_s18;
  reg eq_xzim_s18;
  reg eq_xnre_s18;
  reg eq_xnim_s18;
  reg [X_W-1:0] eq_xre_s19;
  reg [X_W-1:0] eq_xim_s19;

  wire [OUT_AW:0] eq_out_level;
  wire [MANT_W-2:0] eq_recip_mant;
  wire [LEAD_W-1:0] eq_recip_lead;
  wire eq_recip_zero;
  wire [OP_W-1:0] eq_recip_value;

  // Accept an item at the last slot of a period, when the output queue has
  // room for it and every item still in the pipeline
  wire [FLIGHT_W-1:0] eq_flight = {1'b0, eq_out_level} + {{(FLIGHT_W - 1) {1'b0}}, eq_valid_s0} +
      {{(FLIGHT_W - 1) {1'b0}}, eq_valid_s8};
  wire eq_room = (eq_flight < OUT_DEPTH[FLIGHT_W-1:0]);
  wire eq_period_end = (eq_slot == SLOT_LAST);
  wire eq_accept = che_eq_valid && eq_che_ready;

  assign eq_che_ready = !srst && eq_period_end && eq_room;

  // Tag of the item's context
  reg [RFL_TAG_W-1:0] eq_ctx_tag;
  integer ctx_index;

  always @(*) begin
    eq_ctx_tag = {RFL_TAG_W{1'b0}};
    for (ctx_index = 0; ctx_index < RFL_NCTX; ctx_index = ctx_index + 1) begin
      if (che_eq_ctx == ctx_index[RFL_CTX_W-1:0]) begin
        eq_ctx_tag = ctl_ctx_desc[ctx_index*RFL_D_W+RFL_D_TAG_LSB+:RFL_TAG_W];
      end
    end
  end

  // Slot counter and item valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_slot <= {SLOT_W{1'b0}};
      eq_valid_s0 <= 1'b0;
      eq_valid_s8 <= 1'b0;
      eq_valid_s16 <= 1'b0;
      eq_uc_sub_d1 <= 1'b0;
      eq_uc_sub_d2 <= 1'b0;
      eq_uc_dest_d1 <= DEST_NONE;
      eq_uc_dest_d2 <= DEST_NONE;
    end else if (srst) begin
      eq_slot <= {SLOT_W{1'b0}};
      eq_valid_s0 <= 1'b0;
      eq_valid_s8 <= 1'b0;
      eq_valid_s16 <= 1'b0;
      eq_uc_sub_d1 <= 1'b0;
      eq_uc_sub_d2 <= 1'b0;
      eq_uc_dest_d1 <= DEST_NONE;
      eq_uc_dest_d2 <= DEST_NONE;
    end else begin
      eq_slot <= eq_slot + 1'b1;
      if (eq_period_end) begin
        eq_valid_s0  <= eq_accept;
        eq_valid_s8  <= eq_valid_s0;
        eq_valid_s16 <= eq_valid_s8;
      end
      eq_uc_sub_d1  <= eq_uc_sub;
      eq_uc_sub_d2  <= eq_uc_sub_d1;
      eq_uc_dest_d1 <= eq_uc_dest;
      eq_uc_dest_d2 <= eq_uc_dest_d1;
    end
  end

  // Item registers move on at the end of each period
  always @(posedge clk) begin
    if (eq_accept) begin
      eq_y0_s0 <= che_eq_y0;
      eq_y1_s0 <= che_eq_y1;
      eq_h0_s0 <= che_eq_h0;
      eq_h1_s0 <= che_eq_h1;
      eq_yexp0_s0 <= che_eq_yexp0;
      eq_yexp1_s0 <= che_eq_yexp1;
      eq_hexp_s0 <= che_eq_hexp;
      eq_nvar_s0 <= che_eq_nvar;
      eq_nexp_s0 <= che_eq_nexp;
      eq_kind_s0 <= che_eq_kind;
      eq_abort_s0 <= che_eq_abort;
      eq_last_s0 <= che_eq_last;
      eq_ctx_s0 <= che_eq_ctx;
      eq_tag_s0 <= eq_ctx_tag;
      eq_sym_s0 <= che_eq_sym;
      eq_sc_s0 <= che_eq_sc;
    end
    if (eq_period_end) begin
      eq_kind_s8 <= eq_kind_s0;
      eq_abort_s8 <= eq_abort_s0;
      eq_last_s8 <= eq_last_s0;
      eq_ctx_s8 <= eq_ctx_s0;
      eq_tag_s8 <= eq_tag_s0;
      eq_sym_s8 <= eq_sym_s0;
      eq_sc_s8 <= eq_sc_s0;
      eq_kind_s16 <= eq_kind_s8;
      eq_abort_s16 <= eq_abort_s8;
      eq_last_s16 <= eq_last_s8;
      eq_ctx_s16 <= eq_ctx_s8;
      eq_tag_s16 <= eq_tag_s8;
      eq_sym_s16 <= eq_sym_s8;
      eq_sc_s16 <= eq_sc_s8;
      eq_xbase_s8 <= eq_xbase_s1;
      eq_sbase_s8 <= eq_sbase_s1;
    end
  end

  // Microprogram, lane 1 then lane 0 in each field
  always @(*) begin
    eq_uc_a = {SRC_ZERO, SRC_ZERO};
    eq_uc_b = {SRC_ZERO, SRC_ZERO};
    eq_uc_sub = 1'b0;
    eq_uc_dest = DEST_NONE;
    case (eq_slot)
      SLOT_H0: begin
        eq_uc_a = {SRC_H0Q, SRC_H0I};
        eq_uc_b = {SRC_H0Q, SRC_H0I};
        eq_uc_dest = DEST_G0;
      end
      SLOT_H1: begin
        eq_uc_a = {SRC_H1Q, SRC_H1I};
        eq_uc_b = {SRC_H1Q, SRC_H1I};
        eq_uc_dest = DEST_G1;
      end
      SLOT_RE0: begin
        eq_uc_a = {SRC_H0Q, SRC_H0I};
        eq_uc_b = {SRC_Y0Q, SRC_Y0I};
        eq_uc_dest = DEST_RE0;
      end
      SLOT_IM0: begin
        eq_uc_a = {SRC_H0Q, SRC_H0I};
        eq_uc_b = {SRC_Y0I, SRC_Y0Q};
        eq_uc_sub = 1'b1;
        eq_uc_dest = DEST_IM0;
      end
      SLOT_RE1: begin
        eq_uc_a = {SRC_H1Q, SRC_H1I};
        eq_uc_b = {SRC_Y1Q, SRC_Y1I};
        eq_uc_dest = DEST_RE1;
      end
      SLOT_IM1: begin
        eq_uc_a = {SRC_H1Q, SRC_H1I};
        eq_uc_b = {SRC_Y1I, SRC_Y1Q};
        eq_uc_sub = 1'b1;
        eq_uc_dest = DEST_IM1;
      end
      SLOT_SINR: begin
        eq_uc_a = {SRC_ZERO, SRC_GM};
        eq_uc_b = {SRC_ZERO, SRC_RN};
      end
      SLOT_X: begin
        eq_uc_a = {SRC_ZMQ, SRC_ZMI};
        eq_uc_b = {SRC_RG, SRC_RG};
      end
    endcase
  end

  // Operand sources
  wire [OP_W-1:0] eq_src[0:SRC_N-1];

  assign eq_src[SRC_ZERO] = {OP_W{1'b0}};
  assign eq_src[SRC_H0I] = eq_h0_s0[0+:RFL_HVAL_W];
  assign eq_src[SRC_H0Q] = eq_h0_s0[RFL_HVAL_W+:RFL_HVAL_W];
  assign eq_src[SRC_H1I] = eq_h1_s0[0+:RFL_HVAL_W];
  assign eq_src[SRC_H1Q] = eq_h1_s0[RFL_HVAL_W+:RFL_HVAL_W];
  assign eq_src[SRC_Y0I] = {{(OP_W - RFL_IQ_W) {eq_y0_s0[RFL_IQ_W-1]}}, eq_y0_s0[0+:RFL_IQ_W]};
  assign eq_src[SRC_Y0Q] = {
    {(OP_W - RFL_IQ_W) {eq_y0_s0[RFL_CPLX_W-1]}}, eq_y0_s0[RFL_IQ_W+:RFL_IQ_W]
  };
  assign eq_src[SRC_Y1I] = {{(OP_W - RFL_IQ_W) {eq_y1_s0[RFL_IQ_W-1]}}, eq_y1_s0[0+:RFL_IQ_W]};
  assign eq_src[SRC_Y1Q] = {
    {(OP_W - RFL_IQ_W) {eq_y1_s0[RFL_CPLX_W-1]}}, eq_y1_s0[RFL_IQ_W+:RFL_IQ_W]
  };
  assign eq_src[SRC_ZMI] = eq_zmre_s13;
  assign eq_src[SRC_ZMQ] = eq_zmim_s13;
  assign eq_src[SRC_RG] = eq_rg_s13;
  assign eq_src[SRC_GM] = eq_gm_s8;
  assign eq_src[SRC_RN] = eq_rn_s9;

  // Multiply lanes: operand registers, then nothing else in the product stage
  genvar lane;
  generate
    for (lane = 0; lane < NLANE; lane = lane + 1) begin : g_lane
      reg signed [OP_W-1:0] eq_op_a;
      reg signed [OP_W-1:0] eq_op_b;

      always @(posedge clk) begin
        eq_op_a <= eq_src[eq_uc_a[lane*SRC_W+:SRC_W]];
        eq_op_b <= eq_src[eq_uc_b[lane*SRC_W+:SRC_W]];
        eq_prod[lane] <= eq_op_a * eq_op_b;
      end
    end
  endgenerate

  // Lane sum into its destination. Every sum fits its destination, so the
  // adder needs no carry out.
  wire signed [PROD_W-1:0] eq_sum = eq_uc_sub_d2 ? (eq_prod[0] - eq_prod[1]) : (eq_prod[0] + eq_prod[1]);

  always @(posedge clk) begin
    case (eq_uc_dest_d2)
      DEST_G0:  eq_g0_s3 <= eq_sum[GAIN_W-1:0];
      DEST_G1:  eq_g1_s4 <= eq_sum[GAIN_W-1:0];
      DEST_RE0: eq_re0_s5 <= eq_sum[CORR_W-1:0];
      DEST_IM0: eq_im0_s6 <= eq_sum[CORR_W-1:0];
      DEST_RE1: eq_re1_s7 <= eq_sum[CORR_W-1:0];
      DEST_IM1: eq_im1_s8 <= eq_sum[CORR_W-1:0];
      default:  ;
    endcase
  end

  // Exponents: align y0 and y1 on the larger one, and the scale of each output
  wire [RFL_EXP_W-1:0] eq_ye_s0 = (eq_yexp0_s0 > eq_yexp1_s0) ? eq_yexp0_s0 : eq_yexp1_s0;
  wire signed [SH_W-1:0] eq_ye_ext_s0 = $signed({{(SH_W - RFL_EXP_W) {1'b0}}, eq_ye_s0});
  wire signed [SH_W-1:0] eq_hexp_ext_s0 = $signed(
      {{(SH_W - RFL_HEXP_W) {eq_hexp_s0[RFL_HEXP_W-1]}}, eq_hexp_s0}
  );
  wire signed [SH_W-1:0] eq_nexp_ext_s0 = $signed(
      {{(SH_W - RFL_NEXP_W) {eq_nexp_s0[RFL_NEXP_W-1]}}, eq_nexp_s0}
  );

  always @(posedge clk) begin
    if (eq_slot == SLOT_EXP) begin
      eq_d0_s1 <= eq_ye_s0 - eq_yexp0_s0;
      eq_d1_s1 <= eq_ye_s0 - eq_yexp1_s0;
      eq_xbase_s1 <= eq_ye_ext_s0 - eq_hexp_ext_s0 + X_BIAS;
      eq_sbase_s1 <= (eq_hexp_ext_s0 <<< 1) - eq_nexp_ext_s0 + SINR_BIAS;
    end
  end

  // Gain |h0|^2 + |h1|^2
  always @(posedge clk) begin
    if (eq_slot == SLOT_GSUM) begin
      eq_gsum_s5 <= {1'b0, eq_g0_s3} + {1'b0, eq_g1_s4};
    end
  end

  // Shared reciprocal, the gain in its slot and the noise variance otherwise
  wire [GSUM_W-1:0] eq_recip_arg = (eq_slot == SLOT_GAIN) ?
      eq_gsum_s5 : {{(GSUM_W - RFL_NVAR_W) {1'b0}}, eq_nvar_s0};

  rfl_eq_recip #(
      .ARG_W  (GSUM_W),
      .LEAD_W (LEAD_W),
      .MANT_W (MANT_W),
      .VALUE_W(OP_W)
  ) u_recip (
      .clk           (clk),
      .eq_recip_arg  (eq_recip_arg),
      .eq_recip_mant (eq_recip_mant),
      .eq_recip_lead (eq_recip_lead),
      .eq_recip_zero (eq_recip_zero),
      .eq_recip_value(eq_recip_value)
  );

  always @(posedge clk) begin
    if (eq_slot == SLOT_RN) begin
      eq_rn_s9 <= eq_recip_value;
      eq_kn_s9 <= eq_recip_lead;
      eq_nzero_s9 <= eq_recip_zero;
    end
    if (eq_slot == SLOT_GM) begin
      eq_gm_s8 <= {1'b0, eq_recip_mant};
    end
    if (eq_slot == SLOT_RG) begin
      eq_rg_s13 <= eq_recip_value;
      eq_kg_s13 <= eq_recip_lead;
    end
  end

  // Matched filter conj(h0) y0 + conj(h1) y1, rounding the shifted term
  always @(posedge clk) begin
    if (eq_slot == SLOT_ALIGN0) begin
      eq_are_s7 <= $signed({eq_re0_s5, 1'b0}) >>> eq_d0_s1;
      eq_aim_s7 <= $signed({eq_im0_s6, 1'b0}) >>> eq_d0_s1;
    end
    if (eq_slot == SLOT_ALIGN1) begin
      eq_bre_s9 <= $signed({eq_re1_s7, 1'b0}) >>> eq_d1_s1;
      eq_bim_s9 <= $signed({eq_im1_s8, 1'b0}) >>> eq_d1_s1;
    end
  end

  // The sums carry one fraction bit, dropped after rounding
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ALIGN_W:0] eq_zre_sum = {eq_are_s7[ALIGN_W-1], eq_are_s7} +
      {eq_bre_s9[ALIGN_W-1], eq_bre_s9} + 1'b1;
  wire signed [ALIGN_W:0] eq_zim_sum = {eq_aim_s7[ALIGN_W-1], eq_aim_s7} +
      {eq_bim_s9[ALIGN_W-1], eq_bim_s9} + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (eq_slot == SLOT_ZSUM) begin
      eq_zre_s10 <= eq_zre_sum[ALIGN_W:1];
      eq_zim_s10 <= eq_zim_sum[ALIGN_W:1];
    end
  end

  // Mantissas of the matched filter, I and Q each on its own shift
  wire signed [ZQ_W-1:0] eq_zqre_round = (eq_zqre_s12 + ZQ_HALF) >>> 1;
  wire signed [ZQ_W-1:0] eq_zqim_round = (eq_zqim_s12 + ZQ_HALF) >>> 1;

  always @(posedge clk) begin
    if (eq_slot == SLOT_ZLEAD) begin
      eq_zshre_s11 <= mant_shift(eq_zre_s10);
      eq_zshim_s11 <= mant_shift(eq_zim_s10);
    end
    if (eq_slot == SLOT_ZSHIFT) begin
      eq_zqre_s12 <= $signed({eq_zre_s10, 1'b0}) >>> eq_zshre_s11;
      eq_zqim_s12 <= $signed({eq_zim_s10, 1'b0}) >>> eq_zshim_s11;
    end
    if (eq_slot == SLOT_ZROUND) begin
      eq_zmre_s13 <= clip_signed({{(FQ_W - ZQ_W) {eq_zqre_round[ZQ_W-1]}}, eq_zqre_round});
      eq_zmim_s13 <= clip_signed({{(FQ_W - ZQ_W) {eq_zqim_round[ZQ_W-1]}}, eq_zqim_round});
    end
  end

  // Output scale: x = zm rg 2^sx and SINR = gm rn 2^ss
  wire signed [SH_W-1:0] eq_zshre_ext = $signed({{(SH_W - ZSH_W) {1'b0}}, eq_zshre_s11});
  wire signed [SH_W-1:0] eq_zshim_ext = $signed({{(SH_W - ZSH_W) {1'b0}}, eq_zshim_s11});
  wire signed [SH_W-1:0] eq_kg_ext = $signed({{(SH_W - LEAD_W) {1'b0}}, eq_kg_s13});
  wire signed [SH_W-1:0] eq_kn_ext = $signed({{(SH_W - LEAD_W) {1'b0}}, eq_kn_s9});
  wire signed [SH_W-1:0] eq_xrightre = -eq_sxre_s14;
  wire signed [SH_W-1:0] eq_xrightim = -eq_sxim_s14;
  wire signed [SH_W-1:0] eq_sright = -eq_ss_s14;

  always @(posedge clk) begin
    if (eq_slot == SLOT_SHIFT) begin
      eq_sxre_s14 <= eq_zshre_ext + eq_xbase_s8 - eq_kg_ext;
      eq_sxim_s14 <= eq_zshim_ext + eq_xbase_s8 - eq_kg_ext;
      eq_ss_s14   <= eq_kg_ext - eq_kn_ext + eq_sbase_s8;
    end
    if (eq_slot == SLOT_LIMIT) begin
      eq_xsatre_s15 <= (eq_sxre_s14 > 0);
      eq_xsatim_s15 <= (eq_sxim_s14 > 0);
      eq_xrre_s15 <= (eq_xrightre > RSH_MAX) ? RSH_LIMIT : eq_xrightre[RSH_W-1:0];
      eq_xrim_s15 <= (eq_xrightim > RSH_MAX) ? RSH_LIMIT : eq_xrightim[RSH_W-1:0];
      eq_ssat_s15 <= (eq_ss_s14 >= 0) || eq_nzero_s9;
      eq_sr_s15 <= (eq_sright > RSH_MAX) ? RSH_LIMIT : eq_sright[RSH_W-1:0];
    end
  end

  // Post-SINR, rounded and saturated
  wire [FQ_W-1:0] eq_sq_round = (eq_sq_s17 + 1'b1) >> 1;

  always @(posedge clk) begin
    if (eq_slot == SLOT_SSHIFT) begin
      eq_sq_s17 <= {eq_prod[0], 1'b0} >> eq_sr_s15;
      eq_szero_s17 <= (eq_prod[0] == {PROD_W{1'b0}});
    end
    if (eq_slot == SLOT_SROUND) begin
      if (eq_ssat_s15) begin
        eq_sinr_s18 <= eq_szero_s17 ? {SINR_W{1'b0}} : SINR_MAX;
      end else if (|eq_sq_round[FQ_W-1:SINR_W]) begin
        eq_sinr_s18 <= SINR_MAX;
      end else begin
        eq_sinr_s18 <= eq_sq_round[SINR_W-1:0];
      end
    end
  end

  // Equalized symbol, rounded and saturated
  wire signed [FQ_W-1:0] eq_xqre_round = (eq_xqre_s18 + FQ_HALF) >>> 1;
  wire signed [FQ_W-1:0] eq_xqim_round = (eq_xqim_s18 + FQ_HALF) >>> 1;

  always @(posedge clk) begin
    if (eq_slot == SLOT_XSHIFT) begin
      eq_xqre_s18 <= $signed({eq_prod[0], 1'b0}) >>> eq_xrre_s15;
      eq_xqim_s18 <= $signed({eq_prod[1], 1'b0}) >>> eq_xrim_s15;
      eq_xzre_s18 <= (eq_prod[0] == {PROD_W{1'b0}});
      eq_xzim_s18 <= (eq_prod[1] == {PROD_W{1'b0}});
      eq_xnre_s18 <= eq_prod[0][PROD_W-1];
      eq_xnim_s18 <= eq_prod[1][PROD_W-1];
    end
    if (eq_slot == SLOT_XROUND) begin
      if (eq_xsatre_s15) begin
        eq_xre_s19 <= eq_xzre_s18 ? {X_W{1'b0}} : (eq_xnre_s18 ? X_MIN : X_MAX);
      end else begin
        eq_xre_s19 <= clip_signed(eq_xqre_round);
      end
      if (eq_xsatim_s15) begin
        eq_xim_s19 <= eq_xzim_s18 ? {X_W{1'b0}} : (eq_xnim_s18 ? X_MIN : X_MAX);
      end else begin
        eq_xim_s19 <= clip_signed(eq_xqim_round);
      end
    end
  end

  // Beat or job end into the output queue
  wire eq_push = eq_valid_s16 && (eq_slot == SLOT_PUSH);
  wire eq_push_re = (eq_kind_s16 == RFL_RE_KIND_RE[0]);
  wire [RFL_AXIS_W-1:0] eq_push_data = eq_push_re ?
      {1'b0, eq_sc_s16, eq_sym_s16, eq_sinr_s18, eq_xim_s19, eq_xre_s19} : {RFL_AXIS_W{1'b0}};

  rfl_eq_out #(
      .DEPTH(OUT_DEPTH),
      .AW   (OUT_AW)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (srst),
      .eq_push       (eq_push),
      .eq_push_beat  (eq_push_re || eq_abort_s16),
      .eq_push_data  (eq_push_data),
      .eq_push_last  (eq_push_re ? eq_last_s16 : 1'b1),
      .eq_push_abort (!eq_push_re && eq_abort_s16),
      .eq_push_tag   (eq_tag_s16),
      .eq_push_ctx   (eq_ctx_s16),
      .eq_out_level  (eq_out_level),
      .m_data_tvalid (m_data_tvalid),
      .m_data_tready (m_data_tready),
      .m_data_tdata  (m_data_tdata),
      .m_data_tlast  (m_data_tlast),
      .m_data_tuser  (m_data_tuser),
      .eq_job_done   (eq_job_done),
      .eq_job_ctx    (eq_job_ctx),
      .eq_job_aborted(eq_job_aborted),
      .eq_job_beats  (eq_job_beats),
      .eq_out_idle   (eq_out_idle)
  );

endmodule
