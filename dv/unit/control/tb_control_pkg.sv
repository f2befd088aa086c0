// Control testbench helpers

package tb_control_pkg;

  localparam int MAX_REPORTS = 20;

  // Check counting and error reports
  class tb_check;
    static longint checks = 0;
    static int errors = 0;
    static longint cycle = 0;

    static function void fail(string what);
      errors++;
      if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, what);
    endfunction

    static function void equal(string what, logic [63:0] got, logic [63:0] exp);
      checks++;
      if (got !== exp) fail($sformatf("%s got %0h expected %0h", what, got, exp));
    endfunction

    static function void equal_wide(string what, logic [511:0] got, logic [511:0] exp);
      checks++;
      if (got !== exp) fail($sformatf("%s got %0h expected %0h", what, got, exp));
    endfunction
  endclass

  // APB requests waiting for the driver
  typedef struct {
    bit write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
  } apb_req_t;

  class apb_queue;
    static apb_req_t requests[$];

    static function void push(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      apb_req_t r;
      r.write = write;
      r.addr = addr;
      r.data = data;
      r.strb = strb;
      requests.push_back(r);
    endfunction

    static function int size();
      return requests.size();
    endfunction

    static function apb_req_t pop();
      return requests.pop_front();
    endfunction
  endclass

endpackage
