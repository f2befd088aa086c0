// PDSCH part registers

module rfl_control_pdregs (
    clk,
    rst_n,
    pd_we,
    pd_word,
    pd_wdata,
    pd_wmask,
    pd_rdata,
    pd_part,
    pd_static_bad,
    pd_alloc_empty,
    pd_alloc_top
);

  `include "rfl_defs.vh"
  `include "rfl_regs.vh"

  localparam integer WORD_W = 4;
  localparam integer GROUP_N = 14;
  localparam integer GROUP_W = 8;
  localparam integer GROUP_AW = 4;
  localparam integer GROUP_LOW_AW = 3;
  localparam integer ALLOC_PAD_W = GROUP_N * GROUP_W;
  localparam integer ALLOC3_W = RFL_RB_MAX - 96;

  // Defined bits of each word
  localparam [31:0] MASK_ALLOC = 32'hFFFF_FFFF;
  localparam [31:0] MASK_ALLOC3 = 32'h0000_03FF;
  localparam [31:0] MASK_SYMBOLS = 32'h3FFF_3FFF;
  localparam [31:0] MASK_DMRS = 32'h1F31_3773;
  localparam [31:0] MASK_NID = 32'h0000_FFFF;
  localparam [31:0] MASK_WIENER = 32'h0000_0777;
  localparam [31:0] MASK_RECT = 32'h3FFF_7F7F;

  localparam [WORD_W-1:0] W_ALLOC0 = 4'd0;
  localparam [WORD_W-1:0] W_ALLOC1 = 4'd1;
  localparam [WORD_W-1:0] W_ALLOC2 = 4'd2;
  localparam [WORD_W-1:0] W_ALLOC3 = 4'd3;
  localparam [WORD_W-1:0] W_SYMBOLS = 4'd4;
  localparam [WORD_W-1:0] W_DMRS = 4'd5;
  localparam [WORD_W-1:0] W_NID = 4'd6;
  localparam [WORD_W-1:0] W_WIENER = 4'd7;
  localparam [WORD_W-1:0] W_RM0 = 4'd8;
  localparam [WORD_W-1:0] W_RM1 = 4'd9;

  localparam integer PORT_MAX_TYPE1 = 3;
  localparam integer PORT_MAX_TYPE2 = 5;
  localparam integer CDM_TYPE1_MAX = 2;
  localparam integer RBG_MIN = 2;
  localparam integer RBG_MAX = 16;
  localparam [1:0] PRG_RESERVED = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire pd_we;
  input wire [WORD_W-1:0] pd_word;
  input wire [31:0] pd_wdata;
  input wire [31:0] pd_wmask;
  output reg [31:0] pd_rdata;
  output wire [RFL_D_PD_W-1:0] pd_part;
  output reg pd_static_bad;
  output reg pd_alloc_empty;
  output reg [RFL_RB_W-1:0] pd_alloc_top;

  reg [31:0] pd_alloc0;
  reg [31:0] pd_alloc1;
  reg [31:0] pd_alloc2;
  reg [31:0] pd_alloc3;
  reg [31:0] pd_symbols;
  reg [31:0] pd_dmrs;
  reg [31:0] pd_nid;
  reg [31:0] pd_wiener;
  reg [31:0] pd_rm0;
  reg [31:0] pd_rm1;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] byte_mask;
    input [31:0] field_mask;
    begin
      merge = ((old_value & ~byte_mask) | (new_value & byte_mask)) & field_mask;
    end
  endfunction

  wire [31:0] pd_alloc0_new = merge(pd_alloc0, pd_wdata, pd_wmask, MASK_ALLOC);
  wire [31:0] pd_alloc1_new = merge(pd_alloc1, pd_wdata, pd_wmask, MASK_ALLOC);
  wire [31:0] pd_alloc2_new = merge(pd_alloc2, pd_wdata, pd_wmask, MASK_ALLOC);
  wire [31:0] pd_alloc3_new = merge(pd_alloc3, pd_wdata, pd_wmask, MASK_ALLOC3);
  wire [31:0] pd_symbols_new = merge(pd_symbols, pd_wdata, pd_wmask, MASK_SYMBOLS);
  wire [31:0] pd_dmrs_new = merge(pd_dmrs, pd_wdata, pd_wmask, MASK_DMRS);
  wire [31:0] pd_nid_new = merge(pd_nid, pd_wdata, pd_wmask, MASK_NID);
  wire [31:0] pd_wiener_new = merge(pd_wiener, pd_wdata, pd_wmask, MASK_WIENER);
  wire [31:0] pd_rm0_new = merge(pd_rm0, pd_wdata, pd_wmask, MASK_RECT);
  wire [31:0] pd_rm1_new = merge(pd_rm1, pd_wdata, pd_wmask, MASK_RECT);

  // Register writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_alloc0  <= 32'd0;
      pd_alloc1  <= 32'd0;
      pd_alloc2  <= 32'd0;
      pd_alloc3  <= 32'd0;
      pd_symbols <= 32'd0;
      pd_dmrs    <= 32'd0;
      pd_nid     <= 32'd0;
      pd_wiener  <= 32'd0;
      pd_rm0     <= 32'd0;
      pd_rm1     <= 32'd0;
    end else if (pd_we) begin
      case (pd_word)
        W_ALLOC0:  pd_alloc0 <= pd_alloc0_new;
        W_ALLOC1:  pd_alloc1 <= pd_alloc1_new;
        W_ALLOC2:  pd_alloc2 <= pd_alloc2_new;
        W_ALLOC3:  pd_alloc3 <= pd_alloc3_new;
        W_SYMBOLS: pd_symbols <= pd_symbols_new;
        W_DMRS:    pd_dmrs <= pd_dmrs_new;
        W_NID:     pd_nid <= pd_nid_new;
        W_WIENER:  pd_wiener <= pd_wiener_new;
        W_RM0:     pd_rm0 <= pd_rm0_new;
        W_RM1:     pd_rm1 <= pd_rm1_new;
        default:   ;
      endcase
    end
  end

  // Read back
  always @(*) begin
    case (pd_word)
      W_ALLOC0:  pd_rdata = pd_alloc0;
      W_ALLOC1:  pd_rdata = pd_alloc1;
      W_ALLOC2:  pd_rdata = pd_alloc2;
      W_ALLOC3:  pd_rdata = pd_alloc3;
      W_SYMBOLS: pd_rdata = pd_symbols;
      W_DMRS:    pd_rdata = pd_dmrs;
      W_NID:     pd_rdata = pd_nid;
      W_WIENER:  pd_rdata = pd_wiener;
      W_RM0:     pd_rdata = pd_rm0;
      W_RM1:     pd_rdata = pd_rm1;
      default:   pd_rdata = 32'd0;
    endcase
  end

  // Field extraction
  wire [RFL_RB_MAX-1:0] pd_alloc = {pd_alloc3[ALLOC3_W-1:0], pd_alloc2, pd_alloc1, pd_alloc0};
  wire [RFL_NSYM-1:0] pd_pdsym = pd_symbols[RFL_PDS_PDSCH_LSB+:RFL_NSYM];
  wire [RFL_NSYM-1:0] pd_dmsym = pd_symbols[RFL_PDS_DMRS_LSB+:RFL_NSYM];
  wire pd_type = pd_dmrs[RFL_PDD_TYPE];
  wire pd_layers = pd_dmrs[RFL_PDD_LAYERS];
  wire [2:0] pd_port0 = pd_dmrs[RFL_PDD_PORT0_LSB+:3];
  wire [2:0] pd_port1 = pd_dmrs[RFL_PDD_PORT1_LSB+:3];
  wire [1:0] pd_cdm = pd_dmrs[RFL_PDD_CDM_LSB+:2];
  wire pd_nscid = pd_dmrs[RFL_PDD_NSCID];
  wire [1:0] pd_prg = pd_dmrs[RFL_PDD_PRG_LSB+:2];
  wire [RFL_D_RBG_W-1:0] pd_rbg = pd_dmrs[RFL_PDD_RBG_LSB+:RFL_D_RBG_W];

  // Pack in descriptor order
  assign pd_part = {
    pd_rm1[RFL_RECT_SYM_LSB+:RFL_NSYM],
    pd_rm1[RFL_RECT_NRB_LSB+:RFL_RB_W],
    pd_rm1[RFL_RECT_RB0_LSB+:RFL_RB_W],
    pd_rm0[RFL_RECT_SYM_LSB+:RFL_NSYM],
    pd_rm0[RFL_RECT_NRB_LSB+:RFL_RB_W],
    pd_rm0[RFL_RECT_RB0_LSB+:RFL_RB_W],
    pd_wiener[RFL_PDW_RIGHT_LSB+:RFL_WSET_W],
    pd_wiener[RFL_PDW_LEFT_LSB+:RFL_WSET_W],
    pd_wiener[RFL_PDW_INTERIOR_LSB+:RFL_WSET_W],
    pd_rbg,
    pd_prg,
    pd_nid[15:0],
    pd_nscid,
    pd_cdm,
    pd_port1,
    pd_port0,
    pd_layers,
    pd_type,
    pd_dmsym,
    pd_pdsym,
    pd_alloc
  };

  // Checks that do not depend on the carrier
  wire [2:0] port_max = pd_type ? PORT_MAX_TYPE2[2:0] : PORT_MAX_TYPE1[2:0];
  wire port0_bad = (pd_port0 > port_max) || ({1'b0, pd_port0[2:1]} >= {1'b0, pd_cdm});
  wire port1_bad = (pd_port1 > port_max) || ({1'b0, pd_port1[2:1]} >= {1'b0, pd_cdm})
      || (pd_port1 == pd_port0);
  wire static_bad = (pd_pdsym == {RFL_NSYM{1'b0}})
      || (pd_dmsym == {RFL_NSYM{1'b0}})
      || ((pd_dmsym & ~pd_pdsym) != {RFL_NSYM{1'b0}})
      || port0_bad
      || (pd_layers && port1_bad)
      || (pd_cdm == 2'd0)
      || (!pd_type && (pd_cdm > CDM_TYPE1_MAX[1:0]))
      || (pd_prg == PRG_RESERVED)
      || (pd_rbg < RBG_MIN[RFL_D_RBG_W-1:0])
      || (pd_rbg > RBG_MAX[RFL_D_RBG_W-1:0]);

  // Find the highest allocated RB in two levels
  wire [ALLOC_PAD_W-1:0] alloc_pad = {{(ALLOC_PAD_W - RFL_RB_MAX) {1'b0}}, pd_alloc};
  reg [GROUP_AW-1:0] top_group;
  reg [GROUP_LOW_AW-1:0] top_low;
  reg [GROUP_W-1:0] top_bits;
  integer group;
  integer bit_index;

  always @(*) begin
    top_group = {GROUP_AW{1'b0}};
    for (group = 0; group < GROUP_N; group = group + 1) begin
      if (|alloc_pad[group*GROUP_W+:GROUP_W]) begin
        top_group = group[GROUP_AW-1:0];
      end
    end
    top_bits = alloc_pad[top_group*GROUP_W+:GROUP_W];
    top_low  = {GROUP_LOW_AW{1'b0}};
    for (bit_index = 0; bit_index < GROUP_W; bit_index = bit_index + 1) begin
      if (top_bits[bit_index]) begin
        top_low = bit_index[GROUP_LOW_AW-1:0];
      end
    end
  end

  // Register the check results
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_static_bad  <= 1'b1;
      pd_alloc_empty <= 1'b1;
      pd_alloc_top   <= {RFL_RB_W{1'b0}};
    end else begin
      pd_static_bad  <= static_bad;
      pd_alloc_empty <= (pd_alloc == {RFL_RB_MAX{1'b0}});
      pd_alloc_top   <= {top_group, top_low};
    end
  end

endmodule
