// Segment edges and filter window of one RB

module rfl_chest_seg (
    seg_type,
    seg_prg,
    seg_crb_lsb,
    seg_alloc,
    che_seg_back,
    che_seg_taps,
    che_seg_sel
);

  `include "rfl_defs.vh"

  localparam integer NEAR_W = 4;
  localparam integer BACK_W = 3;
  localparam integer TAPS_W = 4;
  localparam integer SEL_W = 2;

  localparam [SEL_W-1:0] SEL_INTERIOR = 2'd0;
  localparam [SEL_W-1:0] SEL_LEFT = 2'd1;
  localparam [SEL_W-1:0] SEL_RIGHT = 2'd2;

  // Window geometry per DMRS type
  localparam [TAPS_W-1:0] TAPS_T1 = 4'd8;
  localparam [TAPS_W-1:0] TAPS_T2 = 4'd6;
  localparam [TAPS_W-1:0] PILOTS_T1 = 4'd3;
  localparam [TAPS_W-1:0] PILOTS_T2 = 4'd2;
  localparam [BACK_W-1:0] BACK_INTERIOR = 3'd2;

  input wire seg_type;
  input wire [1:0] seg_prg;
  input wire [1:0] seg_crb_lsb;
  input wire [NEAR_W-1:0] seg_alloc;
  output reg [BACK_W-1:0] che_seg_back;
  output reg [TAPS_W-1:0] che_seg_taps;
  output reg [SEL_W-1:0] che_seg_sel;

  // Find a PRG boundary below an RB
  function boundary;
    input [1:0] prg;
    input [1:0] lsb;
    begin
      case (prg)
        RFL_PRG_2RB: boundary = !lsb[0];
        RFL_PRG_4RB: boundary = (lsb == 2'd0);
        default:     boundary = 1'b0;
      endcase
    end
  endfunction

  wire bound_here = boundary(seg_prg, seg_crb_lsb);
  wire bound_prev = boundary(seg_prg, seg_crb_lsb - 2'd1);
  wire bound_next = boundary(seg_prg, seg_crb_lsb + 2'd1);
  wire bound_next2 = boundary(seg_prg, seg_crb_lsb + 2'd2);

  // Check neighbours; seg_alloc holds RBs r-2, r-1, r+1, r+2
  wire prev1 = seg_alloc[1] && !bound_here;
  wire prev2 = prev1 && seg_alloc[0] && !bound_prev;
  wire next1 = seg_alloc[2] && !bound_next;
  wire next2 = next1 && seg_alloc[3] && !bound_next2;

  wire [TAPS_W-1:0] taps_full = seg_type ? TAPS_T2 : TAPS_T1;
  wire [TAPS_W-1:0] pilots = seg_type ? PILOTS_T2 : PILOTS_T1;

  // Choose set, window start and tap count
  always @(*) begin
    if (!prev1) begin
      che_seg_sel  = SEL_LEFT;
      che_seg_back = 3'd0;
      if (next2) begin
        che_seg_taps = taps_full;
      end else if (next1) begin
        che_seg_taps = pilots + pilots;
      end else begin
        che_seg_taps = pilots;
      end
    end else if (next1) begin
      che_seg_sel  = SEL_INTERIOR;
      che_seg_back = BACK_INTERIOR;
      che_seg_taps = taps_full;
    end else if (prev2) begin
      che_seg_sel  = SEL_RIGHT;
      che_seg_back = taps_full[BACK_W-1:0] - pilots[BACK_W-1:0];
      che_seg_taps = taps_full;
    end else begin
      che_seg_sel  = SEL_RIGHT;
      che_seg_back = pilots[BACK_W-1:0];
      che_seg_taps = pilots + pilots;
    end
  end

endmodule
