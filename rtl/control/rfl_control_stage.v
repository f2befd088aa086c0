// Job staging registers and attach window

module rfl_control_stage (
    clk,
    rst_n,
    stg_we,
    stg_addr,
    stg_wdata,
    stg_wmask,
    stg_hit,
    stg_rdata,
    stg_job,
    stg_pd,
    stg_slot,
    stg_pdsch,
    stg_pending,
    stg_cs_bad,
    stg_cs_top0,
    stg_cs_top1,
    stg_pd_static_bad,
    stg_pd_empty,
    stg_pd_top,
    att_pd,
    att_pd_static_bad,
    att_pd_empty,
    att_pd_top
);

  `include "rfl_defs.vh"
  `include "rfl_regs.vh"

  localparam integer WORD_W = 4;
  localparam integer JOB_PART_W = RFL_D_MU_BIT;

  localparam [31:0] MASK_TARGET = 32'h03FF_1FFF;
  localparam [31:0] MASK_FLAGS = 32'h0000_001F;
  localparam [31:0] MASK_RECT = 32'h3FFF_7F7F;
  localparam [31:0] MASK_PDCCH = 32'h0013_FFFF;
  localparam integer TOP_W = RFL_RB_W + 1;

  input wire clk;
  input wire rst_n;
  input wire stg_we;
  input wire [RFL_APB_AW-1:0] stg_addr;
  input wire [31:0] stg_wdata;
  input wire [31:0] stg_wmask;
  output wire stg_hit;
  output reg [31:0] stg_rdata;
  output wire [JOB_PART_W-1:0] stg_job;
  output wire [RFL_D_PD_W-1:0] stg_pd;
  output wire [RFL_SLOT_W-1:0] stg_slot;
  output wire stg_pdsch;
  output wire stg_pending;
  output wire stg_cs_bad;
  output wire [TOP_W-1:0] stg_cs_top0;
  output wire [TOP_W-1:0] stg_cs_top1;
  output wire stg_pd_static_bad;
  output wire stg_pd_empty;
  output wire [RFL_RB_W-1:0] stg_pd_top;
  output wire [RFL_D_PD_W-1:0] att_pd;
  output wire att_pd_static_bad;
  output wire att_pd_empty;
  output wire [RFL_RB_W-1:0] att_pd_top;

  reg [31:0] job_target;
  reg [31:0] job_flags;
  reg [31:0] job_ssb;
  reg [31:0] job_coreset0;
  reg [31:0] job_coreset1;
  reg [31:0] job_cs0_pdcch;
  reg [31:0] job_cs1_pdcch;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] byte_mask;
    input [31:0] field_mask;
    begin
      merge = ((old_value & ~byte_mask) | (new_value & byte_mask)) & field_mask;
    end
  endfunction

  // Decode the three windows
  wire aligned = (stg_addr[1:0] == 2'b00);
  wire hit_target = aligned && (stg_addr == RFL_REG_JOB_TARGET);
  wire hit_flags = aligned && (stg_addr == RFL_REG_JOB_FLAGS);
  wire hit_ssb = aligned && (stg_addr == RFL_REG_JOB_SSB);
  wire hit_cs0 = aligned && (stg_addr == RFL_REG_JOB_CORESET0);
  wire hit_cs1 = aligned && (stg_addr == RFL_REG_JOB_CORESET1);
  wire hit_pdc0 = aligned && (stg_addr == RFL_REG_JOB_CS0_PDCCH);
  wire hit_pdc1 = aligned && (stg_addr == RFL_REG_JOB_CS1_PDCCH);
  wire [RFL_APB_AW-3:0] pd_offset = stg_addr[RFL_APB_AW-1:2] - RFL_REG_PD_BASE[RFL_APB_AW-1:2];
  wire [RFL_APB_AW-3:0] att_offset = stg_addr[RFL_APB_AW-1:2] - RFL_REG_ATT_BASE[RFL_APB_AW-1:2];
  wire hit_pd = aligned && (stg_addr >= RFL_REG_PD_BASE)
      && (pd_offset < RFL_PD_WORDS[RFL_APB_AW-3:0]);
  wire hit_att = aligned && (stg_addr >= RFL_REG_ATT_BASE)
      && (att_offset < RFL_PD_WORDS[RFL_APB_AW-3:0]);

  assign stg_hit = hit_target || hit_flags || hit_ssb || hit_cs0 || hit_cs1 || hit_pdc0 || hit_pdc1
      || hit_pd || hit_att;

  wire [31:0] job_target_new = merge(job_target, stg_wdata, stg_wmask, MASK_TARGET);
  wire [31:0] job_flags_new = merge(job_flags, stg_wdata, stg_wmask, MASK_FLAGS);
  wire [31:0] job_ssb_new = merge(job_ssb, stg_wdata, stg_wmask, MASK_RECT);
  wire [31:0] job_coreset0_new = merge(job_coreset0, stg_wdata, stg_wmask, MASK_RECT);
  wire [31:0] job_coreset1_new = merge(job_coreset1, stg_wdata, stg_wmask, MASK_RECT);
  wire [31:0] job_cs0_pdcch_new = merge(job_cs0_pdcch, stg_wdata, stg_wmask, MASK_PDCCH);
  wire [31:0] job_cs1_pdcch_new = merge(job_cs1_pdcch, stg_wdata, stg_wmask, MASK_PDCCH);

  // Job words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_target    <= 32'd0;
      job_flags     <= 32'd0;
      job_ssb       <= 32'd0;
      job_coreset0  <= 32'd0;
      job_coreset1  <= 32'd0;
      job_cs0_pdcch <= 32'd0;
      job_cs1_pdcch <= 32'd0;
    end else if (stg_we) begin
      if (hit_target) job_target <= job_target_new;
      if (hit_flags) job_flags <= job_flags_new;
      if (hit_ssb) job_ssb <= job_ssb_new;
      if (hit_cs0) job_coreset0 <= job_coreset0_new;
      if (hit_cs1) job_coreset1 <= job_coreset1_new;
      if (hit_pdc0) job_cs0_pdcch <= job_cs0_pdcch_new;
      if (hit_pdc1) job_cs1_pdcch <= job_cs1_pdcch_new;
    end
  end

  // Staged and attach PDSCH parts
  wire [31:0] pd_rdata;
  wire [31:0] att_rdata;

  rfl_control_pdregs u_stage_pd (
      .clk           (clk),
      .rst_n         (rst_n),
      .pd_we         (stg_we && hit_pd),
      .pd_word       (pd_offset[WORD_W-1:0]),
      .pd_wdata      (stg_wdata),
      .pd_wmask      (stg_wmask),
      .pd_rdata      (pd_rdata),
      .pd_part       (stg_pd),
      .pd_static_bad (stg_pd_static_bad),
      .pd_alloc_empty(stg_pd_empty),
      .pd_alloc_top  (stg_pd_top)
  );

  rfl_control_pdregs u_attach_pd (
      .clk           (clk),
      .rst_n         (rst_n),
      .pd_we         (stg_we && hit_att),
      .pd_word       (att_offset[WORD_W-1:0]),
      .pd_wdata      (stg_wdata),
      .pd_wmask      (stg_wmask),
      .pd_rdata      (att_rdata),
      .pd_part       (att_pd),
      .pd_static_bad (att_pd_static_bad),
      .pd_alloc_empty(att_pd_empty),
      .pd_alloc_top  (att_pd_top)
  );

  // Read back
  always @(*) begin
    stg_rdata = 32'd0;
    if (hit_target) stg_rdata = job_target;
    if (hit_flags) stg_rdata = job_flags;
    if (hit_ssb) stg_rdata = job_ssb;
    if (hit_cs0) stg_rdata = job_coreset0;
    if (hit_cs1) stg_rdata = job_coreset1;
    if (hit_pdc0) stg_rdata = job_cs0_pdcch;
    if (hit_pdc1) stg_rdata = job_cs1_pdcch;
    if (hit_pd) stg_rdata = pd_rdata;
    if (hit_att) stg_rdata = att_rdata;
  end

  // Pack the job part in descriptor order
  assign stg_job = {
    job_cs1_pdcch[RFL_JCP_GRAN],
    job_cs1_pdcch[RFL_JCP_BUNDLE_LSB+:RFL_PDC_BUNDLE_W],
    job_cs1_pdcch[RFL_JCP_NID_LSB+:RFL_PDC_NID_W],
    job_cs0_pdcch[RFL_JCP_GRAN],
    job_cs0_pdcch[RFL_JCP_BUNDLE_LSB+:RFL_PDC_BUNDLE_W],
    job_cs0_pdcch[RFL_JCP_NID_LSB+:RFL_PDC_NID_W],
    job_flags[RFL_JF_PDCCH1],
    job_flags[RFL_JF_PDCCH0],
    job_coreset1[RFL_RECT_SYM_LSB+:RFL_NSYM],
    job_coreset1[RFL_RECT_NRB_LSB+:RFL_RB_W],
    job_coreset1[RFL_RECT_RB0_LSB+:RFL_RB_W],
    job_coreset0[RFL_RECT_SYM_LSB+:RFL_NSYM],
    job_coreset0[RFL_RECT_NRB_LSB+:RFL_RB_W],
    job_coreset0[RFL_RECT_RB0_LSB+:RFL_RB_W],
    job_ssb[RFL_RECT_SYM_LSB+:RFL_NSYM],
    job_ssb[RFL_RECT_NRB_LSB+:RFL_RB_W],
    job_ssb[RFL_RECT_RB0_LSB+:RFL_RB_W],
    job_flags[RFL_JF_PBCH],
    job_flags[RFL_JF_PENDING],
    job_flags[RFL_JF_PDSCH],
    job_target[RFL_JT_FRAME_LSB+:RFL_FRAME_W],
    job_target[RFL_JT_SLOT_LSB+:RFL_SLOT_W],
    job_target[RFL_JT_TAG_LSB+:RFL_TAG_W]
  };

  assign stg_slot = job_target[RFL_JT_SLOT_LSB+:RFL_SLOT_W];
  assign stg_pdsch = job_flags[RFL_JF_PDSCH];
  assign stg_pending = job_flags[RFL_JF_PENDING];

  // Check the CORESETs that send PDCCH, apart from the carrier's NRB
  wire cs0_empty = (job_coreset0[RFL_RECT_NRB_LSB+:RFL_RB_W] == {RFL_RB_W{1'b0}})
      || (job_coreset0[RFL_RECT_SYM_LSB+:RFL_NSYM] == {RFL_NSYM{1'b0}});
  wire cs1_empty = (job_coreset1[RFL_RECT_NRB_LSB+:RFL_RB_W] == {RFL_RB_W{1'b0}})
      || (job_coreset1[RFL_RECT_SYM_LSB+:RFL_NSYM] == {RFL_NSYM{1'b0}});
  assign stg_cs_bad = (job_flags[RFL_JF_PDCCH0] && cs0_empty)
      || (job_flags[RFL_JF_PDCCH1] && cs1_empty);

  // End of each CORESET, zero when its flag is clear
  assign stg_cs_top0 = job_flags[RFL_JF_PDCCH0] ?
      {1'b0, job_coreset0[RFL_RECT_RB0_LSB+:RFL_RB_W]}
      + {1'b0, job_coreset0[RFL_RECT_NRB_LSB+:RFL_RB_W]} : {TOP_W{1'b0}};
  assign stg_cs_top1 = job_flags[RFL_JF_PDCCH1] ?
      {1'b0, job_coreset1[RFL_RECT_RB0_LSB+:RFL_RB_W]}
      + {1'b0, job_coreset1[RFL_RECT_NRB_LSB+:RFL_RB_W]} : {TOP_W{1'b0}};

endmodule
