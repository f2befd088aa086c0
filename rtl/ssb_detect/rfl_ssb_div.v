// Serial divider with a saturated quotient

module rfl_ssb_div #(
    parameter integer NUM_W = 48,
    parameter integer DEN_W = 32,
    parameter integer Q_W   = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             srst,
    input  wire             div_start,
    input  wire [NUM_W-1:0] div_num,
    input  wire [DEN_W-1:0] div_den,
    output reg              div_done,
    output wire [  Q_W-1:0] div_quot
);

  localparam integer COUNT_W = $clog2(NUM_W + 1);

  reg div_busy;
  reg [COUNT_W-1:0] div_count;
  reg [NUM_W-1:0] div_shift;
  reg [DEN_W-1:0] div_d;
  reg [DEN_W:0] div_rem;
  reg [Q_W-1:0] div_q;
  reg div_over;

  // One quotient bit per cycle, numerator bits from the top
  wire [DEN_W+1:0] rem_next = {div_rem, div_shift[NUM_W-1]};
  wire rem_ge = rem_next >= {2'b0, div_d};
  wire [DEN_W:0] rem_sub = rem_next[DEN_W:0] - {1'b0, div_d};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_busy  <= 1'b0;
      div_done  <= 1'b0;
      div_count <= {COUNT_W{1'b0}};
    end else if (srst) begin
      div_busy  <= 1'b0;
      div_done  <= 1'b0;
      div_count <= {COUNT_W{1'b0}};
    end else begin
      div_done <= 1'b0;
      if (div_start && !div_busy) begin
        div_busy  <= 1'b1;
        div_count <= {COUNT_W{1'b0}};
      end else if (div_busy) begin
        div_count <= div_count + 1'b1;
        if (div_count == NUM_W[COUNT_W-1:0] - 1'b1) begin
          div_busy <= 1'b0;
          div_done <= 1'b1;
        end
      end
    end
  end

  // A zero divisor gives the largest quotient
  always @(posedge clk) begin
    if (div_start && !div_busy) begin
      div_shift <= div_num;
      div_d <= div_den;
      div_rem <= {(DEN_W + 1) {1'b0}};
      div_q <= {Q_W{1'b0}};
      div_over <= (div_den == {DEN_W{1'b0}});
    end else if (div_busy) begin
      div_shift <= {div_shift[NUM_W-2:0], 1'b0};
      div_rem <= rem_ge ? rem_sub : rem_next[DEN_W:0];
      div_q <= {div_q[Q_W-2:0], rem_ge};
      div_over <= div_over || div_q[Q_W-1];
    end
  end

  assign div_quot = div_over ? {Q_W{1'b1}} : div_q;

endmodule
