// One-read one-write RAM wrapper tester

module rfl_ram_1r1w_tester #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int AW = 6,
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

  logic             ram_wen;
  logic [   AW-1:0] ram_waddr;
  logic [WIDTH-1:0] ram_wdata;
  logic             ram_ren;
  logic [   AW-1:0] ram_raddr;
  logic [WIDTH-1:0] ram_rdata;

  rfl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .AW   (AW)
  ) u_dut (
      .clk      (clk),
      .ram_wen  (ram_wen),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_wdata),
      .ram_ren  (ram_ren),
      .ram_raddr(ram_raddr),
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

  // Apply one operation on each port, then check the read port after the
  // edge. A read of the word written in the same cycle returns the old word.
  task automatic step(bit wen, int waddr, logic [WIDTH-1:0] wdata, bit ren, int raddr);
    @(negedge clk);
    ram_wen   = wen;
    ram_waddr = AW'(waddr);
    ram_wdata = wdata;
    ram_ren   = ren;
    ram_raddr = AW'(raddr);
    @(posedge clk);
    #1;
    if (ren) begin
      expect_rdata = model[raddr];
      have_read    = 1'b1;
    end
    if (wen) model[waddr] = wdata;
    if (have_read) begin
      checks++;
      if (ram_rdata !== expect_rdata) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR 1r1w %0dx%0d: wen %0b waddr %0d ren %0b raddr %0d read %h, expected %h",
                   DEPTH, WIDTH, wen, waddr, ren, raddr, ram_rdata, expect_rdata);
        end
      end
    end
  endtask

  // Pick addresses near the macro row boundaries more often
  function automatic int random_addr();
    int edge_addr;
    case ($urandom_range(0, 3))
      0: begin
        edge_addr = 32 * $urandom_range(0, (DEPTH - 1) / 32);
        return (edge_addr + $urandom_range(0, 1) + DEPTH - 1) % DEPTH;
      end
      1: return $urandom_range(0, 1) ? 0 : DEPTH - 1;
      default: return $urandom_range(0, DEPTH - 1);
    endcase
  endfunction

  initial begin
    int addr;
    done      = 1'b0;
    errors    = 0;
    checks    = 0;
    have_read = 1'b0;
    ram_wen   = 1'b0;
    ram_waddr = '0;
    ram_wdata = '0;
    ram_ren   = 1'b0;
    ram_raddr = '0;
    wait (start);
    process::self().srandom(seed + ID);

    // Fill every word while reading the word filled before it
    for (addr = 0; addr < DEPTH; addr++) begin
      step(1'b1, addr, random_word(), addr > 0, addr > 0 ? addr - 1 : 0);
    end
    for (addr = DEPTH - 1; addr >= 0; addr--) step(1'b0, 0, '0, 1'b1, addr);

    // Read and write the same word in one cycle, then hold the read word
    step(1'b1, DEPTH - 1, random_word(), 1'b1, DEPTH - 1);
    step(1'b1, DEPTH - 1, random_word(), 1'b0, 0);
    step(1'b0, 0, '0, 1'b0, 0);
    step(1'b0, 0, '0, 1'b1, DEPTH - 1);

    // Random traffic on both ports, with same-word collisions
    for (int op = 0; op < random_ops; op++) begin
      addr = random_addr();
      case ($urandom_range(0, 3))
        0: step(1'b1, addr, random_word(), 1'b1, addr);
        default:
        step(1'($urandom_range(0, 1)), random_addr(), random_word(), 1'($urandom_range(0, 1)),
             random_addr());
      endcase
    end
    done = 1'b1;
  end

endmodule
