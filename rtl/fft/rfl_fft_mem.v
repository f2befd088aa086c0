// FFT data memory, four one-port banks

module rfl_fft_mem (
    input  wire        clk,
    // Lane 0, read or write
    input  wire        l0_en,
    input  wire        l0_we,
    input  wire [10:0] l0_addr,
    input  wire [23:0] l0_wdata,
    output wire [23:0] l0_rdata,
    // Lane 1, read
    input  wire        l1_en,
    input  wire [10:0] l1_addr,
    output wire [23:0] l1_rdata,
    // Lanes 2 and 3, write
    input  wire        l2_en,
    input  wire [10:0] l2_addr,
    input  wire [23:0] l2_wdata,
    input  wire        l3_en,
    input  wire [10:0] l3_addr,
    input  wire [23:0] l3_wdata
);

  `include "rfl_defs.vh"

  localparam integer MEM_AW = RFL_FFT_AW;
  localparam integer MEM_W = RFL_CPLX_W;
  localparam integer BANK_N = 4;
  localparam integer BANK_SEL_W = 2;
  localparam integer BANK_AW = MEM_AW - BANK_SEL_W;
  localparam integer BANK_DEPTH = 1 << BANK_AW;
  localparam [MEM_AW-1:0] EVEN_BITS = 11'b101_0101_0101;

  // Find the bank of each lane, {parity of all bits, parity of even bits}
  wire [BANK_SEL_W-1:0] l0_bank = {^l0_addr, ^(l0_addr & EVEN_BITS)};
  wire [BANK_SEL_W-1:0] l1_bank = {^l1_addr, ^(l1_addr & EVEN_BITS)};
  wire [BANK_SEL_W-1:0] l2_bank = {^l2_addr, ^(l2_addr & EVEN_BITS)};
  wire [BANK_SEL_W-1:0] l3_bank = {^l3_addr, ^(l3_addr & EVEN_BITS)};

  wire [     MEM_W-1:0] bank_rdata                                   [0:BANK_N-1];

  genvar b;
  generate
    for (b = 0; b < BANK_N; b = b + 1) begin : g_bank
      wire hit0 = l0_en && (l0_bank == b);
      wire hit1 = l1_en && (l1_bank == b);
      wire hit2 = l2_en && (l2_bank == b);
      wire hit3 = l3_en && (l3_bank == b);
      wire write0 = hit0 && l0_we;

      // Merge the lanes, at most one of which hits the bank
      wire bank_en = hit0 || hit1 || hit2 || hit3;
      wire bank_we = write0 || hit2 || hit3;
      wire [BANK_AW-1:0] bank_addr =
          ({BANK_AW{hit0}} & l0_addr[MEM_AW-1:BANK_SEL_W]) |
          ({BANK_AW{hit1}} & l1_addr[MEM_AW-1:BANK_SEL_W]) |
          ({BANK_AW{hit2}} & l2_addr[MEM_AW-1:BANK_SEL_W]) |
          ({BANK_AW{hit3}} & l3_addr[MEM_AW-1:BANK_SEL_W]);
      wire [MEM_W-1:0] bank_wdata =
          ({MEM_W{write0}} & l0_wdata) |
          ({MEM_W{hit2}} & l2_wdata) |
          ({MEM_W{hit3}} & l3_wdata);

      rfl_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(MEM_W),
          .AW   (BANK_AW)
      ) u_bank (
          .clk      (clk),
          .ram_en   (bank_en),
          .ram_we   (bank_we),
          .ram_addr (bank_addr),
          .ram_wdata(bank_wdata),
          .ram_rdata(bank_rdata[b])
      );
    end
  endgenerate

  // Return read data from the bank addressed last cycle
  reg [BANK_SEL_W-1:0] l0_bank_q;
  reg [BANK_SEL_W-1:0] l1_bank_q;

  always @(posedge clk) begin
    l0_bank_q <= l0_bank;
    l1_bank_q <= l1_bank;
  end

  assign l0_rdata = bank_rdata[l0_bank_q];
  assign l1_rdata = bank_rdata[l1_bank_q];

endmodule
