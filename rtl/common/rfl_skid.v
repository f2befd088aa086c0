// Skid buffer with registered outputs

module rfl_skid #(
    parameter integer WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             srst,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output reg              out_valid,
    input  wire             out_ready,
    output reg  [WIDTH-1:0] out_data
);

  reg             skid_full;
  reg [WIDTH-1:0] skid_data;

  assign in_ready = !skid_full;

  // Control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      skid_full <= 1'b0;
    end else if (srst) begin
      out_valid <= 1'b0;
      skid_full <= 1'b0;
    end else begin
      if (!out_valid || out_ready) begin
        out_valid <= in_valid || skid_full;
        skid_full <= 1'b0;
      end else if (in_valid && !skid_full) begin
        skid_full <= 1'b1;
      end
    end
  end

  // Data path
  always @(posedge clk) begin
    if (!out_valid || out_ready) begin
      out_data <= skid_full ? skid_data : in_data;
    end
    if (in_valid && !skid_full && out_valid && !out_ready) begin
      skid_data <= in_data;
    end
  end

endmodule
