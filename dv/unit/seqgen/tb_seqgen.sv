// Sequence generator unit testbench

module tb_seqgen;

  `include "tb_seed.svh"

  localparam int NUSER = 2;
  localparam int NC = 1600;
  localparam int WORD_W = 24;
  localparam int START_MAX = (1 << 17) - 1;
  localparam int WORDS_MAX = 127;
  localparam int SEQ_LEN = NC + START_MAX + WORD_W * WORDS_MAX + 64;
  localparam int WATCHDOG = 20000;

  typedef struct {
    bit [30:0] cinit;
    int        start;
    int        words;
  } request_t;

  typedef logic [WORD_W-1:0] word_q_t[$];

  logic                clk;
  logic                rst_n;
  logic                srst;
  logic [   NUSER-1:0] usr_req_valid;
  logic [   NUSER-1:0] seq_req_ready;
  logic [NUSER*31-1:0] usr_req_cinit;
  logic [NUSER*17-1:0] usr_req_start;
  logic [ NUSER*7-1:0] usr_req_words;
  logic [   NUSER-1:0] seq_out_valid;
  logic [   NUSER-1:0] usr_out_ready;
  logic [  WORD_W-1:0] seq_out_data;
  logic                seq_out_last;

  rfl_seqgen #(
      .NUSER(NUSER)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .srst         (srst),
      .usr_req_valid(usr_req_valid),
      .seq_req_ready(seq_req_ready),
      .usr_req_cinit(usr_req_cinit),
      .usr_req_start(usr_req_start),
      .usr_req_words(usr_req_words),
      .seq_out_valid(seq_out_valid),
      .usr_out_ready(usr_out_ready),
      .seq_out_data (seq_out_data),
      .seq_out_last (seq_out_last)
  );

  // Test settings
  string                 test_name;
  int                    seed;
  int                    requests_per_user;
  int                    ready_percent;
  int                    errors;
  int                    checks;
  int                    cycle;
  int                    last_progress;
  int                    vec_fd;
  string                 vec_path;
  string                 out_dir;

  // Serial reference: x1 is the same for every request
  bit                    x1_seq             [SEQ_LEN];
  bit                    x2_seq             [SEQ_LEN];

  // Scoreboard
  request_t              pending            [  NUSER];
  bit                    pending_valid      [  NUSER];
  logic     [WORD_W-1:0] expect_q           [  NUSER] [$];
  logic     [WORD_W-1:0] got_q              [  NUSER] [$];
  request_t              active_req         [  NUSER];
  int                    served             [  NUSER];
  int                    words_checked;
  int                    last_grant;
  int                    max_start_seen;
  int                    accept_cycle       [  NUSER];
  bit                    first_pending      [  NUSER];
  int                    first_take         [  NUSER];
  real                   rate_min;
  int                    latency_min;
  int                    latency_max;
  int                    zero_word_requests;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endfunction

  function automatic void build_x1();
    for (int i = 0; i < 31; i++) x1_seq[i] = (i == 0);
    for (int n = 0; n + 31 < SEQ_LEN; n++) x1_seq[n+31] = x1_seq[n+3] ^ x1_seq[n];
  endfunction

  // Words c(start + 24 w + i) by running both LFSRs bit by bit from n = 0
  function automatic word_q_t reference(request_t req);
    word_q_t words;
    int stop;
    logic [WORD_W-1:0] word;
    stop = NC + req.start + WORD_W * req.words;
    for (int i = 0; i < 31; i++) x2_seq[i] = req.cinit[i];
    for (int n = 0; n + 31 < stop; n++) begin
      x2_seq[n+31] = x2_seq[n+3] ^ x2_seq[n+2] ^ x2_seq[n+1] ^ x2_seq[n];
    end
    for (int w = 0; w < req.words; w++) begin
      for (int i = 0; i < WORD_W; i++) begin
        word[i] = x1_seq[NC+req.start+WORD_W*w+i] ^ x2_seq[NC+req.start+WORD_W*w+i];
      end
      words.push_back(word);
    end
    return words;
  endfunction

  function automatic request_t random_request(int mode);
    request_t req;
    req.cinit = 31'($urandom());
    case ($urandom_range(
        0, 5
    ))
      0: req.start = 0;
      1: req.start = START_MAX;
      2: req.start = $urandom_range(0, 300);
      3: req.start = START_MAX - $urandom_range(0, 300);
      default: req.start = $urandom_range(0, START_MAX);
    endcase
    case ($urandom_range(
        0, 7
    ))
      0: req.words = 0;
      1: req.words = 1;
      2: req.words = WORDS_MAX;
      3: req.words = $urandom_range(1, 4);
      default: req.words = $urandom_range(1, WORDS_MAX);
    endcase
    if (mode == 1) req.words = $urandom_range(1, 8);
    return req;
  endfunction

  // Vector file for the py3gpp cross-check
  function automatic void write_vector(request_t req, word_q_t words);
    $fwrite(vec_fd, "%08x %0d %0d", req.cinit, req.start, req.words);
    foreach (words[i]) $fwrite(vec_fd, " %06x", words[i]);
    $fwrite(vec_fd, "\n");
  endfunction

  // Drive request inputs between clock edges
  task automatic present(int user, request_t req);
    usr_req_cinit[user*31+:31] <= req.cinit;
    usr_req_start[user*17+:17] <= 17'(req.start);
    usr_req_words[user*7+:7]   <= 7'(req.words);
    usr_req_valid[user]        <= 1'b1;
    pending[user]       = req;
    pending_valid[user] = 1'b1;
  endtask

  task automatic withdraw(int user);
    usr_req_valid[user] <= 1'b0;
    usr_req_cinit[user*31+:31] <= 31'($urandom());
    usr_req_start[user*17+:17] <= 17'($urandom());
    usr_req_words[user*7+:7] <= 7'($urandom());
    pending_valid[user] = 1'b0;
  endtask

  // Requester per user, a request stays up until it is taken
  task automatic requester(int user, int count, int mode);
    request_t req;
    for (int k = 0; k < count; k++) begin
      if (mode == 0) repeat ($urandom_range(0, 6)) @(negedge clk);
      req = random_request(mode);
      @(negedge clk);
      present(user, req);
      do @(negedge clk); while (pending_valid[user]);
    end
  endtask

  // Output ready, random per cycle
  always @(negedge clk) begin
    seed_process(1);
    for (int u = 0; u < NUSER; u++) begin
      usr_out_ready[u] <= ($urandom_range(0, 99) < ready_percent);
    end
  end

  // Scoreboard, sampled on the rising edge before the design updates
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !srst) begin
      for (int u = 0; u < NUSER; u++) begin
        if (usr_req_valid[u] && seq_req_ready[u]) begin
          if (!pending_valid[u]) fail($sformatf("user %0d accepted without a request", u));
          for (int v = 0; v < NUSER; v++) begin
            if (expect_q[v].size() != 0 || got_q[v].size() != 0)
              fail($sformatf("user %0d accepted while user %0d is still served", u, v));
          end
          for (int v = 0; v < NUSER; v++) begin
            if (v != u && usr_req_valid[v] && last_grant == u)
              fail($sformatf("round robin: user %0d served twice while user %0d waited", u, v));
          end
          checks++;
          last_grant = u;
          active_req[u] = pending[u];
          expect_q[u] = reference(pending[u]);
          if (pending[u].start > max_start_seen) max_start_seen = pending[u].start;
          if (pending[u].words == 0) begin
            zero_word_requests++;
            write_vector(pending[u], got_q[u]);
          end
          served[u]++;
          accept_cycle[u] = cycle;
          first_pending[u] = (pending[u].words != 0);
          last_progress = cycle;
          pending_valid[u] = 1'b0;
          usr_req_valid[u] <= 1'b0;
        end
        if (seq_out_valid[u] && first_pending[u]) begin
          first_pending[u] = 1'b0;
          if (cycle - accept_cycle[u] < latency_min) latency_min = cycle - accept_cycle[u];
          if (cycle - accept_cycle[u] > latency_max) latency_max = cycle - accept_cycle[u];
        end
        if (seq_out_valid[u] && expect_q[u].size() == 0) begin
          fail($sformatf("user %0d: word without an outstanding request", u));
        end
        if (seq_out_valid[u] && usr_out_ready[u] && expect_q[u].size() != 0) begin
          logic [WORD_W-1:0] want;
          want = expect_q[u].pop_front();
          checks += 2;
          words_checked++;
          last_progress = cycle;
          if (seq_out_data !== want) begin
            fail($sformatf(
                 "user %0d word %0d: got %06x, expected %06x (c_init %08x start %0d)",
                 u,
                 got_q[u].size(),
                 seq_out_data,
                 want,
                 active_req[u].cinit,
                 active_req[u].start
                 ));
          end
          if (seq_out_last !== (expect_q[u].size() == 0)) begin
            fail($sformatf(
                 "user %0d word %0d: last %0b, expected %0b",
                 u,
                 got_q[u].size(),
                 seq_out_last,
                 expect_q[u].size() == 0
                 ));
          end
          if (got_q[u].size() == 0) first_take[u] = cycle;
          got_q[u].push_back(seq_out_data);
          if (expect_q[u].size() == 0 && got_q[u].size() > 1) begin
            real rate;
            rate = real'(got_q[u].size()) / real'(cycle - first_take[u] + 1);
            if (rate < rate_min) rate_min = rate;
          end
          if (expect_q[u].size() == 0) begin
            write_vector(active_req[u], got_q[u]);
            got_q[u].delete();
          end
        end
      end
    end
    if (cycle - last_progress > WATCHDOG) begin
      $display("ERROR: watchdog, no progress for %0d cycles", WATCHDOG);
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  // Drop the scoreboard state of requests cut by a reset
  task automatic flush_scoreboard();
    for (int u = 0; u < NUSER; u++) begin
      expect_q[u].delete();
      got_q[u].delete();
      first_pending[u] = 1'b0;
    end
  endtask

  task automatic wait_drained();
    int guard;
    guard = 0;
    while (guard < 200000) begin
      bit busy;
      busy = 0;
      for (int u = 0; u < NUSER; u++) begin
        if (pending_valid[u] || expect_q[u].size() != 0) busy = 1;
      end
      if (!busy) break;
      @(posedge clk);
      guard++;
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    srst = 1'b0;
    usr_req_valid = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Directed cases at the ends of every range
  task automatic run_directed();
    request_t list[$];
    request_t req;
    req.cinit = 31'd0;
    req.start = 0;
    req.words = 1;
    list.push_back(req);
    req.cinit = 31'h7fff_ffff;
    req.start = START_MAX;
    req.words = WORDS_MAX;
    list.push_back(req);
    req.cinit = 31'h0000_0001;
    req.start = 0;
    req.words = WORDS_MAX;
    list.push_back(req);
    req.cinit = 31'h4000_0000;
    req.start = START_MAX;
    req.words = 1;
    list.push_back(req);
    req.cinit = 31'h1234_5678;
    req.start = 1;
    req.words = 0;
    list.push_back(req);
    for (int b = 0; b < 17; b++) begin
      req.cinit = 31'($urandom());
      req.start = 1 << b;
      req.words = 3;
      list.push_back(req);
    end
    $display("directed: %0d single requests", list.size());
    foreach (list[i]) begin
      @(negedge clk);
      present(i % NUSER, list[i]);
      wait_drained();
    end
    // Both users at once, repeatedly, so the grant must alternate
    $display("directed: both users requesting together");
    for (int k = 0; k < 8; k++) begin
      @(negedge clk);
      for (int u = 0; u < NUSER; u++) present(u, random_request(1));
      wait_drained();
    end
  endtask

  // Soft reset or hardware reset in the middle of a request
  task automatic run_reset(bit hard);
    request_t req;
    for (int k = 0; k < 12; k++) begin
      req = random_request(0);
      req.words = $urandom_range(20, WORDS_MAX);
      @(negedge clk);
      present(k % NUSER, req);
      // Cut the request during the jump or during the output
      repeat ((k % 3 == 0) ? $urandom_range(1, 12) : $urandom_range(25, 60)) @(negedge clk);
      $display("reset: %s reset at cycle %0d, %0d words outstanding", hard ? "hardware" : "soft",
               cycle, expect_q[k%NUSER].size());
      if (hard) rst_n = 1'b0;
      else srst = 1'b1;
      for (int u = 0; u < NUSER; u++) withdraw(u);
      repeat ($urandom_range(1, 4)) @(negedge clk);
      if (!hard) begin
        if (seq_out_valid !== '0) fail("output valid during soft reset");
        if (seq_req_ready !== '0) fail("request ready during soft reset");
        checks += 2;
      end
      flush_scoreboard();
      // A request waits in the first cycle after the reset ends. Every other
      // time it is already up during the reset and must not be taken.
      req = random_request(1);
      present(k % NUSER, req);
      if (k % 2 == 1) begin
        repeat (3) begin
          @(negedge clk);
          checks++;
          if (!hard && (seq_req_ready & usr_req_valid) != '0)
            fail("request taken during soft reset");
        end
      end
      if (hard) rst_n = 1'b1;
      else srst = 1'b0;
      wait_drained();
      if (served[k%NUSER] == 0) fail("no request served after reset");
    end
  endtask

  task automatic finish_test();
    repeat (5) @(posedge clk);
    for (int u = 0; u < NUSER; u++) begin
      if (expect_q[u].size() != 0)
        fail($sformatf("user %0d: %0d words never came", u, expect_q[u].size()));
    end
    $fclose(vec_fd);
    $display("seqgen: %0d requests served (user 0: %0d, user 1: %0d), %0d words compared",
             served[0] + served[1], served[0], served[1], words_checked);
    $display("seqgen: largest start %0d, %0d requests of zero words, vectors in %s",
             max_start_seen, zero_word_requests, vec_path);
    $display("LATENCY request to first word: %0d to %0d cycles", latency_min, latency_max);
    $display("RATE words per cycle within a request: lowest %.3f", rate_min);
    if (ready_percent == 100) begin
      checks++;
      if (rate_min != 1.0) fail("fewer than one word per cycle with ready always high");
    end
    $display("seqgen: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED %s seed %0d", test_name, seed);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("REQUESTS=%d", requests_per_user)) requests_per_user = 150;
    if (!$value$plusargs("READY=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("OUTDIR=%s", out_dir)) out_dir = "build/unit_seqgen";
    if (!$value$plusargs("VECFILE=%s", vec_path))
      vec_path = $sformatf("%s/seqgen_vectors_%s_%0d.txt", out_dir, test_name, seed);
    seed_process(0);
    vec_fd = $fopen(vec_path, "w");
    if (vec_fd == 0) $fatal(1, "TEST FAILED: cannot write %s", vec_path);
    $display("seqgen: test %s seed %0d, ready %0d%%", test_name, seed, ready_percent);
    errors = 0;
    checks = 0;
    cycle = 0;
    last_progress = 0;
    last_grant = NUSER - 1;
    words_checked = 0;
    max_start_seen = 0;
    zero_word_requests = 0;
    latency_min = 1 << 30;
    rate_min = 1.0;
    latency_max = 0;
    for (int u = 0; u < NUSER; u++) begin
      pending_valid[u] = 1'b0;
      first_pending[u] = 1'b0;
      served[u] = 0;
    end
    usr_req_cinit = '0;
    usr_req_start = '0;
    usr_req_words = '0;
    usr_out_ready = '0;
    build_x1();
    apply_reset();
    case (test_name)
      "directed": run_directed();
      "srst": run_reset(1'b0);
      "hwreset": run_reset(1'b1);
      "random", "compete": begin
        fork
          requester(0, requests_per_user, test_name == "compete");
          requester(1, requests_per_user, test_name == "compete");
        join
        wait_drained();
      end
      default: $fatal(1, "TEST FAILED: unknown test %s", test_name);
    endcase
    finish_test();
  end

endmodule
