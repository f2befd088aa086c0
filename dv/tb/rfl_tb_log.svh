// Progress and error reporting

class rfl_log;
  static virtual rfl_sys_if sys;
  static int errors = 0;
  static int max_errors = 25;
  static int warnings = 0;
  static string test_name = "";

  static function longint unsigned now();
    if (sys == null) return 0;
    return sys.cycle;
  endfunction

  static function void info(string msg);
    $display("[%0d] %s", now(), msg);
  endfunction

  static function void warn(string msg);
    warnings++;
    $display("[%0d] WARNING %s", now(), msg);
  endfunction

  static function void error(string msg);
    errors++;
    $display("[%0d] ERROR %s", now(), msg);
    $fflush();
    if (errors >= max_errors) begin
      $display("[%0d] too many errors, stopping", now());
      finish();
    end
  endfunction

  // Check a condition and report it as an error when false
  static function bit check(bit condition, string msg);
    if (!condition) error(msg);
    return condition;
  endfunction

  static function void finish();
    if (errors == 0) $display("TEST PASSED %s (%0d warnings)", test_name, warnings);
    else $display("TEST FAILED %s: %0d errors", test_name, errors);
    $fflush();
    if (errors == 0) $finish;
    else $fatal(1, "test %s failed", test_name);
  endfunction
endclass

function automatic real rfl_tb_abs(real x);
  return (x < 0.0) ? -x : x;
endfunction

// Timed waits against the 2170 ps clock. Class processes sleep on delays
// instead of waiting on interface signals, because Verilator re-evaluates
// every such wait on each evaluation. Inputs change in the middle of the
// cycle (to_fall) and outputs are sampled 1 ps before the rising edge, in
// the time slot where tb_top lets the clock fall.
class rfl_clock;
  localparam longint Period = 2170;
  localparam longint Rise = 1085;

  static task to_fall();
    longint t = $time;
    longint k = t / Period + 1;
    #(k * Period - t);
  endtask

  static task to_sample();
    longint t = $time;
    longint k = (t < Rise - 1) ? 0 : (t - (Rise - 1)) / Period + 1;
    #(Rise - 1 + k * Period - t);
  endtask

  static task cycles(longint n);
    #(n * Period);
  endtask
endclass
