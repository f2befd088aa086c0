// PSS and SSS m-sequence bit lookup

module rfl_ssb_mseq #(
    parameter integer KIND = 0
) (
    input  wire [6:0] mseq_n,
    input  wire [6:0] mseq_shift,
    output wire       mseq_bit
);

  // KIND 0 is the PSS sequence x, 1 and 2 are the SSS sequences x0 and x1
  localparam integer KIND_PSS = 0;
  localparam integer KIND_X0 = 1;
  localparam integer KIND_X1 = 2;
  localparam integer MSEQ_LEN = 127;

  // Run the recurrence of TS 38.211 section 7.4.2 at elaboration
  function [MSEQ_LEN-1:0] mseq_table;
    input integer kind;
    integer i;
    reg [MSEQ_LEN-1:0] x;
    begin
      x = {MSEQ_LEN{1'b0}};
      if (kind == KIND_PSS) begin
        x[6:0] = 7'b1110110;
      end else begin
        x[6:0] = 7'b0000001;
      end
      for (i = 0; i < MSEQ_LEN - 7; i = i + 1) begin
        if (kind == KIND_X1) begin
          x[i+7] = x[i+1] ^ x[i];
        end else begin
          x[i+7] = x[i+4] ^ x[i];
        end
      end
      mseq_table = x;
    end
  endfunction

  localparam [MSEQ_LEN-1:0] MSEQ_BITS = mseq_table(KIND);

  // Look up x((n + shift) mod 127), both below 127
  wire [7:0] mseq_sum = {1'b0, mseq_n} + {1'b0, mseq_shift};
  wire [6:0] mseq_wrap = mseq_sum[6:0] - 7'd127;
  wire [6:0] mseq_idx = mseq_sum[7] || (mseq_sum[6:0] == 7'd127) ? mseq_wrap : mseq_sum[6:0];
  wire [MSEQ_LEN:0] mseq_ext = {1'b0, MSEQ_BITS};
  assign mseq_bit = mseq_ext[mseq_idx];

endmodule
