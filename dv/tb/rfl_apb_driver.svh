// APB4 requester

class rfl_apb_driver;
  virtual rfl_apb_if vif;
  semaphore lock;
  int last_wait_states;
  longint unsigned last_done_cycle;

  function new(virtual rfl_apb_if vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  task idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endtask

  // One transfer, setup phase in the next cycle; returns PSLVERR
  task automatic transfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                          input bit [3:0] strb, output bit [31:0] rdata, output bit err);
    lock.get();
    transfer_held(write, addr, wdata, strb, rdata, err);
    lock.put();
  endtask

  // Transfer with the lock already held
  task automatic transfer_held(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                               input bit [3:0] strb, output bit [31:0] rdata, output bit err);
    rfl_clock::to_fall();
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : 32'h0;
    vif.pstrb = write ? strb : 4'h0;
    vif.pprot = 3'b000;
    rfl_clock::to_fall();
    vif.penable = 1'b1;
    last_wait_states = 0;
    forever begin
      rfl_clock::to_sample();
      if (vif.pready === 1'b1) break;
      last_wait_states++;
    end
    rdata = vif.prdata;
    err = vif.pslverr;
    last_done_cycle = rfl_log::now();
    rfl_clock::to_fall();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
  endtask

  task automatic write(bit [11:0] addr, bit [31:0] data, bit expect_err = 0, string what = "");
    bit [31:0] unused;
    bit err;
    transfer(1, addr, data, 4'hF, unused, err);
    if (err !== expect_err)
      rfl_log::error($sformatf("APB write 0x%03h = 0x%08h %s: PSLVERR %0d, expected %0d", addr,
                               data, what, err, expect_err));
  endtask

  task automatic write_strb(bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                            bit expect_err = 0);
    bit [31:0] unused;
    bit err;
    transfer(1, addr, data, strb, unused, err);
    if (err !== expect_err)
      rfl_log::error($sformatf("APB write 0x%03h = 0x%08h strobes %b: PSLVERR %0d, expected %0d",
                               addr, data, strb, err, expect_err));
  endtask

  task automatic read(bit [11:0] addr, output bit [31:0] data, input bit expect_err = 0);
    bit err;
    transfer(0, addr, 32'h0, 4'h0, data, err);
    if (err !== expect_err)
      rfl_log::error($sformatf("APB read 0x%03h: PSLVERR %0d, expected %0d", addr, err,
                               expect_err));
  endtask

  // Write and return PSLVERR without judging it
  task automatic try_write(bit [11:0] addr, bit [31:0] data, output bit err);
    bit [31:0] unused;
    transfer(1, addr, data, 4'hF, unused, err);
  endtask

  task automatic read_check(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = '1,
                            string what = "");
    bit [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      rfl_log::error($sformatf("register 0x%03h %s reads 0x%08h, expected 0x%08h (mask 0x%08h)",
                               addr, what, data, expected, mask));
  endtask
endclass
