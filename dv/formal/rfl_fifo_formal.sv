// Job FIFO order proof

module rfl_fifo_formal #(
    parameter integer DEPTH = 4,
    parameter integer AW = 2
) (
    input wire clk,
    input wire rst_n,
    input wire srst,
    input wire in_valid,
    input wire out_ready
);

  localparam integer SEQ_W = 4;

  reg [SEQ_W-1:0] push_seq;
  reg [SEQ_W-1:0] pop_seq;
  wire in_ready;
  wire out_valid;
  wire [SEQ_W-1:0] out_data;
  wire [AW:0] fifo_level;

  // Number every pushed entry, so order, loss and duplication show as a gap
  rfl_fifo #(
      .WIDTH(SEQ_W),
      .DEPTH(DEPTH),
      .AW   (AW)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .srst      (srst),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_data   (push_seq),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_data  (out_data),
      .fifo_level(fifo_level)
  );

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_seq <= {SEQ_W{1'b0}};
      pop_seq  <= {SEQ_W{1'b0}};
    end else if (srst) begin
      push_seq <= {SEQ_W{1'b0}};
      pop_seq  <= {SEQ_W{1'b0}};
    end else begin
      push_seq <= push_seq + push;
      pop_seq  <= pop_seq + pop;
    end
  end

  // Start in reset
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @(*) if (first) assume (!rst_n);

  wire [SEQ_W-1:0] held = push_seq - pop_seq;
  wire [AW:0] depth_full = DEPTH;

  // Order, loss and duplication
  always @(*) begin
    if (rst_n && !first) begin
      a_order : assert (!out_valid || out_data == pop_seq);
      a_level : assert ({{(SEQ_W - AW - 1) {1'b0}}, fifo_level} == held);
      a_level_max : assert (fifo_level <= depth_full);
      a_full_exact : assert (in_ready == (fifo_level != depth_full));
      a_empty_exact : assert (out_valid == (fifo_level != {(AW + 1) {1'b0}}));
    end
  end

  // Strengthen the induction: pointers and contents of the held entries
  integer entry;
  reg [AW:0] slot;
  always @(*) begin
    if (rst_n && !first) begin
      a_wptr : assert ((dut.fifo_rptr + fifo_level) % DEPTH == dut.fifo_wptr);
      a_rptr_range : assert (dut.fifo_rptr < DEPTH && dut.fifo_wptr < DEPTH);
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        slot = (dut.fifo_rptr + entry) % DEPTH;
        if (entry < fifo_level) begin
          assert (dut.fifo_mem[slot] == pop_seq + entry[SEQ_W-1:0]);
        end
      end
    end
  end

endmodule
