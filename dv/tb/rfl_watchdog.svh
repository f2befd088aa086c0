// Cycle watchdog

class rfl_watchdog;
  virtual rfl_sys_if sys;
  longint unsigned limit;

  function new(virtual rfl_sys_if sys, longint unsigned limit);
    this.sys = sys;
    this.limit = limit;
  endfunction

  // Raise the limit by a number of cycles from now
  function void extend(longint unsigned cycles);
    if (sys.cycle + cycles > limit) limit = sys.cycle + cycles;
  endfunction

  task run();
    forever begin
      rfl_clock::cycles(1024);
      if (sys.cycle >= limit) begin
        rfl_log::error($sformatf("watchdog: test still running after %0d cycles", limit));
        rfl_log::finish();
      end
    end
  endtask
endclass
