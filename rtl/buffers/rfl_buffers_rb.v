// Rate-matching classification of one RB

module rfl_buffers_rb (
    rb_desc,
    rb_idx,
    rb_alloc,
    rb_hit,
    rb_rect_sym,
    rb_dmrs_keep
);

  `include "rfl_defs.vh"

  localparam integer NRECT = 5;
  localparam integer RB_SPAN = 1 << RFL_RB_W;
  localparam integer SC_PER_RB = 12;

  input wire [RFL_D_W-1:0] rb_desc;
  input wire [RFL_RB_W-1:0] rb_idx;
  output wire rb_alloc;
  output wire [NRECT-1:0] rb_hit;
  output wire [NRECT*RFL_NSYM-1:0] rb_rect_sym;
  output reg [SC_PER_RB-1:0] rb_dmrs_keep;

  // Rectangle fields: SSB, CORESET 0, CORESET 1, rate matching 0 and 1
  wire [RFL_RB_W-1:0] rect_rb0[0:NRECT-1];
  wire [RFL_RB_W-1:0] rect_nrb[0:NRECT-1];

  assign rect_rb0[0] = rb_desc[RFL_D_SSB_RB0_LSB+:RFL_RB_W];
  assign rect_rb0[1] = rb_desc[RFL_D_CS0_RB0_LSB+:RFL_RB_W];
  assign rect_rb0[2] = rb_desc[RFL_D_CS1_RB0_LSB+:RFL_RB_W];
  assign rect_rb0[3] = rb_desc[RFL_D_RM0_RB0_LSB+:RFL_RB_W];
  assign rect_rb0[4] = rb_desc[RFL_D_RM1_RB0_LSB+:RFL_RB_W];

  assign rect_nrb[0] = rb_desc[RFL_D_SSB_NRB_LSB+:RFL_RB_W];
  assign rect_nrb[1] = rb_desc[RFL_D_CS0_NRB_LSB+:RFL_RB_W];
  assign rect_nrb[2] = rb_desc[RFL_D_CS1_NRB_LSB+:RFL_RB_W];
  assign rect_nrb[3] = rb_desc[RFL_D_RM0_NRB_LSB+:RFL_RB_W];
  assign rect_nrb[4] = rb_desc[RFL_D_RM1_NRB_LSB+:RFL_RB_W];

  assign rb_rect_sym = {
    rb_desc[RFL_D_RM1_SYM_LSB+:RFL_NSYM],
    rb_desc[RFL_D_RM0_SYM_LSB+:RFL_NSYM],
    rb_desc[RFL_D_CS1_SYM_LSB+:RFL_NSYM],
    rb_desc[RFL_D_CS0_SYM_LSB+:RFL_NSYM],
    rb_desc[RFL_D_SSB_SYM_LSB+:RFL_NSYM]
  };

  // Test the RB against each rectangle
  genvar rect;
  generate
    for (rect = 0; rect < NRECT; rect = rect + 1) begin : g_rect
      wire [RFL_RB_W:0] offset = {1'b0, rb_idx} - {1'b0, rect_rb0[rect]};
      assign rb_hit[rect] = !offset[RFL_RB_W] && (offset[RFL_RB_W-1:0] < rect_nrb[rect]);
    end
  endgenerate

  // Look up the allocation bit within the carrier
  wire [RB_SPAN-1:0] alloc_bits = {
    {(RB_SPAN - RFL_RB_MAX) {1'b0}}, rb_desc[RFL_D_ALLOC_LSB+:RFL_RB_MAX]
  };
  wire [RFL_RB_W-1:0] carrier_nrb = rb_desc[RFL_D_NRB_LSB+:RFL_RB_W];

  assign rb_alloc = alloc_bits[rb_idx] && (rb_idx < carrier_nrb);

  // Drop the CDM groups below the CDM field from a DMRS symbol
  wire          dmrs_type2 = rb_desc[RFL_D_DMTYPE_BIT];
  wire    [1:0] cdm_groups = rb_desc[RFL_D_CDM_LSB+:2];

  integer       sc;
  reg     [1:0] group;
  always @(*) begin
    for (sc = 0; sc < SC_PER_RB; sc = sc + 1) begin
      if (dmrs_type2) begin
        group = ((sc % 6) >= 4) ? 2'd2 : ((sc % 6) >= 2) ? 2'd1 : 2'd0;
      end else begin
        group = sc[1:0] & 2'b01;
      end
      rb_dmrs_keep[sc] = (group >= cdm_groups);
    end
  end

endmodule
