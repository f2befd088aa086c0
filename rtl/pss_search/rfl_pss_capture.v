// SSB capture buffer

module rfl_pss_capture (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        ssb_valid,
    input  wire [55:0] ssb_word,
    input  wire [31:0] ssb_time,
    input  wire [ 9:0] ssb_addr,
    input  wire        fft_cap_rd_en,
    input  wire [ 9:0] fft_cap_rd_addr,
    output reg         pss_cap_wr,
    output reg  [ 9:0] pss_cap_wr_addr,
    output reg  [31:0] pss_cap_wr_time,
    output wire [39:0] pss_cap_rd_data
);

  `include "rfl_defs.vh"

  localparam integer CAP_LANES = 4;
  localparam integer CAP_IN_W = RFL_IQ_W + 2;
  localparam integer CAP_SHIFT = 2;
  localparam integer CAP_ROUND_W = CAP_IN_W + 1 - CAP_SHIFT;
  localparam signed [CAP_ROUND_W-1:0] CAP_MAX = (1 <<< (RFL_SSB_IQ_W - 1)) - 1;
  localparam signed [CAP_ROUND_W-1:0] CAP_MIN = -(1 <<< (RFL_SSB_IQ_W - 1));

  // Scale one part to 10 bits: a quarter of the ingress value, rounded half
  // to even and saturated. Half up would add a mean of 1/8 LSB to every part,
  // which the SSB transform gathers into subcarrier 120.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [RFL_SSB_IQ_W-1:0] scale;
    input [CAP_IN_W-1:0] value;
    reg signed [CAP_IN_W:0] biased;
    reg signed [CAP_ROUND_W-1:0] shifted;
    reg tie;
    begin
      biased  = $signed(value) + (1 <<< (CAP_SHIFT - 1));
      tie = (biased[CAP_SHIFT-1:0] == {CAP_SHIFT{1'b0}});
      shifted = biased[CAP_IN_W:CAP_SHIFT];
      shifted[0] = shifted[0] & !tie;
      if (shifted > CAP_MAX) begin
        scale = CAP_MAX[RFL_SSB_IQ_W-1:0];
      end else if (shifted < CAP_MIN) begin
        scale = CAP_MIN[RFL_SSB_IQ_W-1:0];
      end else begin
        scale = shifted[RFL_SSB_IQ_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg [RFL_PSS_CAP_W-1:0] cap_wdata;
  integer lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_cap_wr <= 1'b0;
    end else if (srst) begin
      pss_cap_wr <= 1'b0;
    end else begin
      pss_cap_wr <= ssb_valid;
    end
  end

  always @(posedge clk) begin
    if (ssb_valid) begin
      for (lane = 0; lane < CAP_LANES; lane = lane + 1) begin
        cap_wdata[lane*RFL_SSB_IQ_W+:RFL_SSB_IQ_W] <= scale(ssb_word[lane*CAP_IN_W+:CAP_IN_W]);
      end
      pss_cap_wr_addr <= ssb_addr;
      pss_cap_wr_time <= ssb_time;
    end
  end

  // The write is announced in the cycle it takes place
  rfl_ram_1r1w #(
      .DEPTH(RFL_CAP_DEPTH),
      .WIDTH(RFL_PSS_CAP_W),
      .AW   (RFL_CAP_AW)
  ) u_ram (
      .clk      (clk),
      .ram_wen  (pss_cap_wr),
      .ram_waddr(pss_cap_wr_addr),
      .ram_wdata(cap_wdata),
      .ram_ren  (fft_cap_rd_en),
      .ram_raddr(fft_cap_rd_addr),
      .ram_rdata(pss_cap_rd_data)
  );

endmodule
