// Testbench interfaces

interface rfl_sys_if (
    input logic clk
);
  // Power up with rst_n high, so that the reset at time 0 has a falling edge
  // and clears the design at once rather than at the first clock edge
  logic rst_n = 1'b1;
  logic irq;
  longint unsigned cycle;
  logic kilo_toggle;
  logic tick16;

  // Count cycles for time stamps, polling and the watchdog
  initial begin
    cycle = 0;
    kilo_toggle = 0;
    tick16 = 0;
  end
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle[9:0] == 10'd1023) kilo_toggle <= ~kilo_toggle;
    if (cycle[3:0] == 4'd15) tick16 <= ~tick16;
  end
endinterface

interface rfl_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

interface rfl_in_if (
    input logic clk
);
  logic        valid;
  logic [15:0] a0_i;
  logic [15:0] a0_q;
  logic [15:0] a1_i;
  logic [15:0] a1_q;
endinterface

interface rfl_axis_if (
    input logic clk
);
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic        tlast;
  logic [15:0] tuser;
endinterface
