// FFT readout into the RE buffer

module rfl_fft_readout (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    // Start of one antenna
    input  wire        ro_start,
    input  wire [ 1:0] ro_start_mem,
    input  wire [ 3:0] ro_start_log2n,
    input  wire [10:0] ro_start_base,
    input  wire [ 6:0] ro_start_nrb,
    input  wire [ 3:0] ro_start_shift,
    input  wire [ 1:0] ro_start_slot,
    input  wire        ro_start_ant,
    output reg         ro_busy,
    output wire        ro_done,
    // Memory read lane
    output wire        ro_rd_en,
    output reg  [ 1:0] ro_rd_mem,
    output wire [10:0] ro_rd_addr,
    output reg  [10:0] ro_rd_base,
    input  wire [23:0] ro_rdata,
    // RE buffer writes
    output reg         fft_wr_valid,
    output reg  [ 1:0] fft_wr_slot,
    output reg         fft_wr_ant,
    output reg  [10:0] fft_wr_sc,
    output reg  [23:0] fft_wr_data
);

  `include "rfl_defs.vh"

  localparam integer RO_AW = RFL_FFT_AW;
  localparam integer RO_SC_W = RFL_SC_W;
  localparam integer RO_W = RFL_IQ_W;
  localparam integer RO_EXT_W = 16;
  localparam integer RO_SHIFT_W = 4;
  localparam integer RO_LOG2_W = 4;
  localparam [RO_LOG2_W-1:0] RO_LOG2_MAX = 4'd11;

  reg                   ro_setup;
  reg  [ RO_LOG2_W-1:0] ro_log2n;
  reg  [           6:0] ro_nrb;
  reg  [RO_SHIFT_W-1:0] ro_shift;
  reg  [   RO_SC_W-1:0] ro_k;
  reg  [   RO_SC_W-1:0] ro_k_end;
  reg  [     RO_AW-1:0] ro_half;
  reg  [     RO_AW-1:0] ro_mask;

  reg                   ro_valid_s1;
  reg                   ro_valid_s2;
  reg                   ro_valid_s3;
  reg  [     RO_AW-1:0] ro_bin_s1;
  reg  [   RO_SC_W-1:0] ro_sc_s1;
  reg  [   RO_SC_W-1:0] ro_sc_s2;
  reg  [   RO_SC_W-1:0] ro_sc_s3;
  reg  [RFL_CPLX_W-1:0] ro_data_s3;

  wire                  ro_issue = ro_busy && !ro_setup && (ro_k != ro_k_end);

  assign ro_done = ro_busy && !ro_setup && (ro_k == ro_k_end) &&
      !ro_valid_s1 && !ro_valid_s2 && !ro_valid_s3;

  // Set up an antenna, K = 12 NRB and K/2 = 6 NRB
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_busy  <= 1'b0;
      ro_setup <= 1'b0;
      ro_k     <= {RO_SC_W{1'b0}};
      ro_k_end <= {RO_SC_W{1'b0}};
    end else if (srst) begin
      ro_busy  <= 1'b0;
      ro_setup <= 1'b0;
      ro_k     <= {RO_SC_W{1'b0}};
      ro_k_end <= {RO_SC_W{1'b0}};
    end else if (ro_start) begin
      ro_busy  <= 1'b1;
      ro_setup <= 1'b1;
      ro_k     <= {RO_SC_W{1'b0}};
    end else if (ro_setup) begin
      ro_setup <= 1'b0;
      ro_k_end <= {1'b0, ro_nrb, 3'b000} + {2'b00, ro_nrb, 2'b00};
    end else if (ro_done) begin
      ro_busy <= 1'b0;
    end else if (ro_issue) begin
      ro_k <= ro_k + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ro_start) begin
      ro_rd_mem   <= ro_start_mem;
      ro_log2n    <= ro_start_log2n;
      ro_rd_base  <= ro_start_base;
      ro_nrb      <= ro_start_nrb;
      ro_shift    <= ro_start_shift;
      fft_wr_slot <= ro_start_slot;
      fft_wr_ant  <= ro_start_ant;
    end
    if (ro_setup) begin
      ro_half <= {1'b0, ro_nrb, 2'b00} + {2'b00, ro_nrb, 1'b0};
      ro_mask <= ~({RO_AW{1'b1}} << ro_log2n);
    end
  end

  // Map subcarrier k to bin (k - K/2) mod N
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_valid_s1  <= 1'b0;
      ro_valid_s2  <= 1'b0;
      ro_valid_s3  <= 1'b0;
      fft_wr_valid <= 1'b0;
    end else if (srst) begin
      ro_valid_s1  <= 1'b0;
      ro_valid_s2  <= 1'b0;
      ro_valid_s3  <= 1'b0;
      fft_wr_valid <= 1'b0;
    end else begin
      ro_valid_s1  <= ro_issue;
      ro_valid_s2  <= ro_valid_s1;
      ro_valid_s3  <= ro_valid_s2;
      fft_wr_valid <= ro_valid_s3;
    end
  end

  always @(posedge clk) begin
    ro_bin_s1 <= (ro_k - ro_half) & ro_mask;
    ro_sc_s1  <= ro_k;
    ro_sc_s2  <= ro_sc_s1;
    ro_sc_s3  <= ro_sc_s2;
    fft_wr_sc <= ro_sc_s3;
  end

  // Address the bin bit-reversed
  function [RO_AW-1:0] reverse;
    input [RO_AW-1:0] value;
    integer bit_index;
    begin
      reverse = {RO_AW{1'b0}};
      for (bit_index = 0; bit_index < RO_AW; bit_index = bit_index + 1) begin
        reverse[bit_index] = value[RO_AW-1-bit_index];
      end
    end
  endfunction

  assign ro_rd_en   = ro_valid_s1;
  assign ro_rd_addr = reverse(ro_bin_s1) >> (RO_LOG2_MAX - ro_log2n);

  always @(posedge clk) begin
    ro_data_s3 <= ro_rdata;
  end

  // Fold a negative transform exponent into the words
  wire [RO_EXT_W-1:0] below_k = ~({RO_EXT_W{1'b1}} << ro_shift);
  wire [RO_EXT_W-1:0] sticky_mask = below_k >> 1;
  wire [RO_EXT_W-1:0] guard_mask = below_k & ~sticky_mask;

  function [RO_W-1:0] round_out;
    input [RO_W-1:0] value;
    reg [RO_EXT_W-1:0] wide;
    // Bits above the result are sign copies of a value that fits
    // verilator lint_off UNUSEDSIGNAL
    reg [RO_EXT_W-1:0] shifted;
    // verilator lint_on UNUSEDSIGNAL
    reg increment;
    begin
      wide = {{(RO_EXT_W - RO_W) {value[RO_W-1]}}, value};
      shifted = $signed(wide) >>> ro_shift;
      increment = |(wide & guard_mask) && (|(wide & sticky_mask) || shifted[0]);
      round_out = shifted[RO_W-1:0] + {{(RO_W - 1) {1'b0}}, increment};
    end
  endfunction

  always @(posedge clk) begin
    fft_wr_data <= {round_out(ro_data_s3[2*RO_W-1:RO_W]), round_out(ro_data_s3[RO_W-1:0])};
  end

endmodule
