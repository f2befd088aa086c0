// RAM wrapper testbench

module tb_ram;

  localparam int WATCHDOG = 200000;

  logic clk;
  logic start;
  int   seed;
  int   random_ops;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Shapes of the arrays in the design, and one small array that stays in
  // flip-flops
  localparam int SP_N = 3;
  localparam int RW_N = 5;

  logic done   [SP_N + RW_N];
  int   errors [SP_N + RW_N];
  int   checks [SP_N + RW_N];

  rfl_ram_sp_tester #(
      .DEPTH(1272),
      .WIDTH(24),
      .AW   (11),
      .ID   (0)
  ) u_sp_rebuf (
      .clk       (clk),
      .start     (start),
      .seed      (seed),
      .random_ops(random_ops),
      .done      (done[0]),
      .errors    (errors[0]),
      .checks    (checks[0])
  );

  rfl_ram_sp_tester #(
      .DEPTH(512),
      .WIDTH(24),
      .AW   (9),
      .ID   (1)
  ) u_sp_fft (
      .clk       (clk),
      .start     (start),
      .seed      (seed),
      .random_ops(random_ops),
      .done      (done[1]),
      .errors    (errors[1]),
      .checks    (checks[1])
  );

  rfl_ram_sp_tester #(
      .DEPTH(768),
      .WIDTH(12),
      .AW   (10),
      .ID   (2)
  ) u_sp_coef (
      .clk       (clk),
      .start     (start),
      .seed      (seed),
      .random_ops(random_ops),
      .done      (done[2]),
      .errors    (errors[2]),
      .checks    (checks[2])
  );

  rfl_ram_1r1w_tester #(
      .DEPTH(768),
      .WIDTH(40),
      .AW   (10),
      .ID   (3)
  ) u_rw_capture (
      .clk       (clk),
      .start     (start),
      .seed      (seed),
      .random_ops(random_ops),
      .done      (done[3]),
      .errors    (errors[3]),
      .checks    (checks[3])
  );

  rfl_ram_1r1w_tester #(
      .DEPTH(106),
      .WIDTH(64),
      .AW   (7),
      .ID   (4)
  ) u_rw_noise (
      .clk       (clk),
      .start     (start),
      .seed      (seed),
      .random_ops(random_ops),
      .done      (done[4]),
      .errors    (errors[4]),
      .checks    (checks[4])
  );

  rfl_ram_1r1w_tester #(
      .DEPTH(256),
      .WIDTH(20),
      .AW   (8),
      .ID   (5)
  ) u_rw_ssb (
      .clk       (clk),
      .start     (start),
      .seed      (seed),
      .random_ops(random_ops),
      .done      (done[5]),
      .errors    (errors[5]),
      .checks    (checks[5])
  );

  rfl_ram_1r1w_tester #(
      .DEPTH(144),
      .WIDTH(32),
      .AW   (8),
      .ID   (6)
  ) u_rw_line (
      .clk       (clk),
      .start     (start),
      .seed      (seed),
      .random_ops(random_ops),
      .done      (done[6]),
      .errors    (errors[6]),
      .checks    (checks[6])
  );

  rfl_ram_1r1w_tester #(
      .DEPTH(48),
      .WIDTH(48),
      .AW   (6),
      .ID   (7)
  ) u_rw_small (
      .clk       (clk),
      .start     (start),
      .seed      (seed),
      .random_ops(random_ops),
      .done      (done[7]),
      .errors    (errors[7]),
      .checks    (checks[7])
  );

  // Run every tester and sum the results
  initial begin
    int cycles;
    int total_errors;
    int total_checks;
    bit all_done;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("OPS=%d", random_ops)) random_ops = 20000;
`ifdef RFL_ASAP7_MACROS
    $display("ram: macro branch, seed %0d, %0d random operations per array", seed, random_ops);
`else
    $display("ram: behavioural branch, seed %0d, %0d random operations per array", seed,
             random_ops);
`endif
    start = 1'b0;
    repeat (2) @(posedge clk);
    start  = 1'b1;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      all_done = 1'b1;
      for (int i = 0; i < SP_N + RW_N; i++) all_done &= done[i];
    end while (!all_done && cycles < WATCHDOG);
    if (!all_done) $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycles);

    total_errors = 0;
    total_checks = 0;
    for (int i = 0; i < SP_N + RW_N; i++) begin
      $display("ram: array %0d, %0d checks, %0d errors", i, checks[i], errors[i]);
      total_errors += errors[i];
      total_checks += checks[i];
    end
    if (total_errors != 0 || total_checks == 0) begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", total_errors, total_checks);
    end
    $display("TEST PASSED ram seed %0d, %0d checks", seed, total_checks);
    $finish;
  end

endmodule
