// One-port RAM wrapper tester

module rfl_ram_sp_tester #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 24,
    parameter int AW = 10,
    parameter int ID = 0
) (
    input  logic clk,
    input  logic start,
    input  int   seed,
    input  int   random_ops,
    output logic done,
    output int   errors,
    output int   checks
);

  logic             ram_en;
  logic             ram_we;
  logic [   AW-1:0] ram_addr;
  logic [WIDTH-1:0] ram_wdata;
  logic [WIDTH-1:0] ram_rdata;

  rfl_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .AW   (AW)
  ) u_dut (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // Reference: the array and the word the read port must show
  logic [WIDTH-1:0] model        [DEPTH];
  logic [WIDTH-1:0] expect_rdata;
  bit               have_read;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom());
    return word;
  endfunction

  // Apply one operation, then check the read port after the edge
  task automatic step(bit en, bit we, int addr, logic [WIDTH-1:0] wdata);
    @(negedge clk);
    ram_en    = en;
    ram_we    = we;
    ram_addr  = AW'(addr);
    ram_wdata = wdata;
    @(posedge clk);
    #1;
    if (en && we) begin
      model[addr] = wdata;
    end else if (en) begin
      expect_rdata = model[addr];
      have_read    = 1'b1;
    end
    if (have_read) begin
      checks++;
      if (ram_rdata !== expect_rdata) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR sp %0dx%0d: en %0b we %0b addr %0d read %h, expected %h", DEPTH, WIDTH,
                   en, we, addr, ram_rdata, expect_rdata);
        end
      end
    end
  endtask

  // Pick addresses near the macro row boundaries more often
  function automatic int random_addr();
    int edge_addr;
    case ($urandom_range(0, 3))
      0: begin
        edge_addr = 64 * $urandom_range(0, (DEPTH - 1) / 64);
        return (edge_addr + $urandom_range(0, 1) + DEPTH - 1) % DEPTH;
      end
      1: return $urandom_range(0, 1) ? 0 : DEPTH - 1;
      default: return $urandom_range(0, DEPTH - 1);
    endcase
  endfunction

  initial begin
    done      = 1'b0;
    errors    = 0;
    checks    = 0;
    have_read = 1'b0;
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    wait (start);
    process::self().srandom(seed + ID);

    // Fill every word, then read every word back in order and in reverse
    for (int addr = 0; addr < DEPTH; addr++) step(1'b1, 1'b1, addr, random_word());
    for (int addr = 0; addr < DEPTH; addr++) step(1'b1, 1'b0, addr, random_word());
    for (int addr = DEPTH - 1; addr >= 0; addr--) step(1'b1, 1'b0, addr, random_word());

    // Hold the read word through idle cycles and a write to the same word
    step(1'b1, 1'b0, DEPTH - 1, '0);
    step(1'b0, 1'b1, 0, random_word());
    step(1'b1, 1'b1, DEPTH - 1, random_word());
    step(1'b0, 1'b0, 0, random_word());
    step(1'b1, 1'b0, DEPTH - 1, '0);

    // Random reads, writes and idle cycles
    for (int op = 0; op < random_ops; op++) begin
      case ($urandom_range(0, 4))
        0: step(1'b0, 1'($urandom()), random_addr(), random_word());
        1, 2: step(1'b1, 1'b1, random_addr(), random_word());
        default: step(1'b1, 1'b0, random_addr(), random_word());
      endcase
    end
    done = 1'b1;
  end

endmodule
