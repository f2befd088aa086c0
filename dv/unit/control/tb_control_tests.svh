// Control unit test cases, included in tb_control

  // Every register: reset value, access type, unmapped and misaligned
  task automatic test_regs();
    bit [31:0] r;
    bit e;
    bit [11:0] a;
    bit [11:0] addrs[$];

    $display("regs: reset values");
    rd_expect(RFL_REG_ID, 32'h52464C31, "ID");
    rd_expect(RFL_REG_CARRIER, 32'h0000_6A00, "CARRIER reset");
    rd_expect(RFL_REG_WINDOW, 32'h10, "WINDOW reset");
    rd_expect(RFL_REG_NOISE_BIAS, 32'h1000, "NOISE_BIAS reset");
    rd_expect(RFL_REG_CARRIER_ACT, 32'h0000_6A00, "CARRIER_ACT reset");
    rd_expect(RFL_REG_WINDOW_ACT, 32'h10, "WINDOW_ACT reset");
    rd_expect(RFL_REG_NOISE_BIAS_ACT, 32'h1000, "NOISE_BIAS_ACT reset");
    rd_expect(RFL_REG_ING_CTRL, 32'h000C_040A, "ING_CTRL reset");
    rd_expect(RFL_REG_CTRL, 0, "CTRL reset");
    rd_expect(RFL_REG_EVENTS, 0, "EVENTS reset");
    rd_expect(RFL_REG_STATUS, 0, "STATUS reset");
    chk("directed ingress shift", ctl_ing_dc_shift, 4'd10);
    chk("directed ingress gain", ctl_ing_gain, 3'd4);
    chk("directed ingress pwr", ctl_ing_pwr_log2, 5'd12);
    foreach (model.acc[x]) addrs.push_back(x);
    foreach (addrs[i]) begin
      a = addrs[i];
      rd(a, r);
      if (model.acc[a] == ACC_RW) chk($sformatf("directed reset %03h", a), r, model.rstval[a]);
      if (model.acc[a] == ACC_W) chk($sformatf("directed write-only read %03h", a), r, 0);
    end

    $display("regs: read-only registers refuse writes");
    foreach (addrs[i]) begin
      a = addrs[i];
      if (model.acc[a] == ACC_RO) begin
        apb_xfer(1, a, $urandom, 4'hF, r, e);
        chk($sformatf("directed RO write error %03h", a), e, 1'b1);
        rd(a, r);
      end
    end

    $display("regs: read-write registers");
    repeat (3) begin
      foreach (addrs[i]) begin
        a = addrs[i];
        if (model.acc[a] == ACC_RW) begin
          r = $urandom;
          if (a == RFL_REG_CARRIER) r = {4'd0, 12'($urandom), 1'b0, 7'($urandom_range(51, 1)), 7'd0, 1'($urandom)};
          if (a == RFL_REG_WINDOW) r = {25'($urandom), 7'($urandom_range(64, 0))};
          if (a == RFL_REG_WCOEF_ADDR) r = {22'($urandom), 10'($urandom_range(767, 0))};
          apb_xfer(1, a, r, 4'hF, r, e);
          chk($sformatf("directed RW write ok %03h", a), e, 1'b0);
          rd(a, r);
        end
      end
    end

    $display("regs: range checks");
    wr_expect(RFL_REG_CARRIER, 32'h0000_0000, 1, "CARRIER NRB 0");
    wr_expect(RFL_REG_CARRIER, 32'h0000_6B00, 1, "CARRIER NRB 107");
    wr_expect(RFL_REG_CARRIER, 32'h0000_6A00, 0, "CARRIER NRB 106");
    wr_expect(RFL_REG_CARRIER, 32'h0000_3401, 1, "CARRIER 30k NRB 52");
    wr_expect(RFL_REG_CARRIER, 32'h0000_3301, 0, "CARRIER 30k NRB 51");
    wr_expect(RFL_REG_CARRIER, 32'h0000_7F00, 1, "CARRIER NRB 127");
    rd_expect(RFL_REG_CARRIER, 32'h0000_3301, "CARRIER after refusal");
    wr_expect(RFL_REG_WINDOW, 65, 1, "WINDOW 65");
    wr_expect(RFL_REG_WINDOW, 64, 0, "WINDOW 64");
    wr_expect(RFL_REG_WINDOW, 127, 1, "WINDOW 127");
    wr_expect(RFL_REG_WINDOW, 32'hFFFF_FF80, 0, "WINDOW upper bits");
    rd_expect(RFL_REG_WINDOW, 0, "WINDOW upper bits ignored");
    wr_expect(RFL_REG_WCOEF_ADDR, 768, 1, "WCOEF_ADDR 768");
    wr_expect(RFL_REG_WCOEF_ADDR, 767, 0, "WCOEF_ADDR 767");
    wr_expect(RFL_REG_WCOEF_ADDR, 1023, 1, "WCOEF_ADDR 1023");
    rd_expect(RFL_REG_WCOEF_ADDR, 767, "WCOEF_ADDR kept");

    $display("regs: write-only and action registers");
    wr_expect(RFL_REG_STATUS_POP, $urandom, 0, "STATUS_POP empty");
    wr_expect(RFL_REG_ATTACH, $urandom, 1, "ATTACH unknown tag");
    wr_expect(RFL_REG_SLIP, 32'h1, 0, "SLIP late");
    wr_expect(RFL_REG_SLIP, 32'h2, 0, "SLIP early");
    wr_expect(RFL_REG_SLIP, 32'h3, 0, "SLIP both");
    wr_expect(RFL_REG_EVENTS, 32'hFFFF_FFFF, 0, "EVENTS clear");
    rd_expect(RFL_REG_EVENTS, 0, "EVENTS cleared");
    wr_expect(RFL_REG_CTRL, 32'h0, 0, "CTRL zero");
    rd_expect(RFL_REG_JOB_PUSH, 0, "JOB_PUSH reads zero");
    rd_expect(RFL_REG_ATTACH, 0, "ATTACH reads zero");
    rd_expect(RFL_REG_STATUS_POP, 0, "STATUS_POP reads zero");

    $display("regs: unmapped addresses");
    for (int w = 0; w < 1024; w++) begin
      a = 12'(4 * w);
      if (!model.acc.exists(a)) begin
        apb_xfer(0, a, 0, 0, r, e);
        chk($sformatf("directed unmapped read %03h", a), e, 1'b1);
        chk($sformatf("directed unmapped data %03h", a), r, 0);
        apb_xfer(1, a, $urandom, 4'hF, r, e);
        chk($sformatf("directed unmapped write %03h", a), e, 1'b1);
      end
    end

    $display("regs: misaligned addresses");
    foreach (addrs[i]) begin
      a = addrs[i] + 12'($urandom_range(3, 1));
      apb_xfer(0, a, 0, 0, r, e);
      chk($sformatf("directed misaligned read %03h", a), e, 1'b1);
      apb_xfer(1, a, $urandom, 4'hF, r, e);
      chk($sformatf("directed misaligned write %03h", a), e, 1'b1);
    end
    foreach (addrs[i]) rd(addrs[i], r);
  endtask

  // Byte strobes on every read-write register
  task automatic test_strobes();
    bit [31:0] r;
    bit e;
    bit [11:0] addrs[$];
    foreach (model.acc[x]) if (model.acc[x] == ACC_RW) addrs.push_back(x);
    $display("strobes: directed");
    wr(RFL_REG_GRID_TIME, 32'h0);
    wr_strb(RFL_REG_GRID_TIME, 32'hFFFF_FFFF, 4'b0001);
    rd_expect(RFL_REG_GRID_TIME, 32'h0000_00FF, "GRID_TIME byte 0");
    wr_strb(RFL_REG_GRID_TIME, 32'h1234_5678, 4'b1010);
    rd_expect(RFL_REG_GRID_TIME, 32'h1200_56FF, "GRID_TIME bytes 1 and 3");
    wr_strb(RFL_REG_GRID_TIME, 32'h0, 4'b0000);
    rd_expect(RFL_REG_GRID_TIME, 32'h1200_56FF, "GRID_TIME no strobe");
    wr_strb(RFL_REG_CARRIER, 32'h0000_0000, 4'b0001);
    rd_expect(RFL_REG_CARRIER, 32'h0000_6A00, "CARRIER byte 0 cleared MU");
    wr_strb(RFL_REG_CARRIER, 32'h0000_0001, 4'b0001);
    rd_expect(RFL_REG_CARRIER, 32'h0000_6A00, "CARRIER MU refused with NRB 106");
    $display("strobes: random");
    repeat (12) begin
      foreach (addrs[i]) begin
        apb_xfer(1, addrs[i], $urandom, 4'($urandom), r, e);
        rd(addrs[i], r);
      end
    end
    repeat (40) begin
      apb_xfer(1, RFL_REG_EVENTS, $urandom, 4'($urandom), r, e);
      apb_xfer(1, RFL_REG_SLIP, $urandom, 4'($urandom), r, e);
      apb_xfer(1, RFL_REG_CTRL, 32'h2, 4'($urandom), r, e);
      apb_xfer(1, RFL_REG_WCOEF_DATA, $urandom, 4'($urandom), r, e);
      apb_xfer(0, RFL_REG_WCOEF_DATA, 0, 0, r, e);
    end
  endtask

  // Job life cycle and descriptor checks
  task automatic test_jobs();
    bit [9:0] f;
    bit [4:0] s;
    bit [31:0] r;
    start_clean(0, 106);
    grid_go(10'd5, 5'd3);

    $display("jobs: no PDSCH, PDSCH at push, pending");
    next_slot_pos(2, f, s);
    stage_job(8'h11, f, s, 0);
    push_expect(0, "push no PDSCH");
    stage_pd(RFL_REG_PD_BASE, 106, 1);
    next_slot_pos(3, f, s);
    stage_job(8'h12, f, s, 2);
    push_expect(0, "push PDSCH");
    next_slot_pos(4, f, s);
    stage_job(8'h13, f, s, 1);
    push_expect(0, "push pending");
    rd(RFL_REG_STATE, r);
    chk("directed job level", r[4:2], 3'd3);
    while (!(ctl_slot_job && dut_desc(ctl_slot_ctx)[RFL_D_TAG_LSB+:8] == 8'h13)) step();
    chk("directed pending need", ctl_slot_need, 14'h3FFF);
    steps(2 * sym_len);
    stage_pd(RFL_REG_ATT_BASE, 106, 1);
    wr_expect(RFL_REG_ATTACH, 32'h13, 0, "attach");
    steps(3);
    chk("directed attached need", ctl_slot_need != 14'h3FFF, 1'b1);
    steps(1400);
    status_expect(8'h11, 0, "no PDSCH done");
    rd(RFL_REG_STATUS, r);
    status_drain();

    $display("jobs: descriptor checks");
    next_slot_pos(6, f, s);
    stage_job(8'h20, f, 5'd10, 0);
    push_expect(1, "slot 10 at 15 kHz");
    stage_job(8'h21, f, s, 0);
    wr(RFL_REG_JOB_FLAGS, 32'h2);
    push_expect(1, "pending without PDSCH");
    for (int i = 0; i < 12; i++) begin
      stage_pd(RFL_REG_PD_BASE, 106, 0);
      stage_job(8'h30 + 8'(i), f, s, 2);
      wr(RFL_REG_JOB_PUSH, 0);
      stage_job(8'h40 + 8'(i), f, s, 1);
      wr(RFL_REG_JOB_PUSH, 0);
      if (model.fifo.size() == 4) begin
        wr(RFL_REG_CTRL, 32'h1);
        while (ctl_srst || model.srst) step();
        grid_go(10'd9, 5'd0);
        next_slot_pos(6, f, s);
      end
    end
    rd(RFL_REG_EVENTS, r);
    chk("directed invalid desc event", r[RFL_EV_INVALID_DESC], 1'b1);

    $display("jobs: full FIFO");
    wr(RFL_REG_CTRL, 32'h1);
    while (ctl_srst || model.srst) step();
    grid_go(10'd20, 5'd0);
    for (int i = 0; i < 4; i++) begin
      next_slot_pos(200 + i, f, s);
      stage_job(8'h50 + 8'(i), f, s, 0);
      push_expect(0, "push to fill");
    end
    wr(RFL_REG_EVENTS, 32'hFFF);
    push_expect(1, "push when full");
    rd(RFL_REG_EVENTS, r);
    chk("directed push refused event", r[RFL_EV_PUSH_REFUSED], 1'b1);
    rd(RFL_REG_STATE, r);
    chk("directed full level", r[4:2], 3'd4);
    steps(3000);
  endtask

  // Late and on-time jobs mixed in the FIFO
  task automatic test_late();
    bit [9:0] f;
    bit [4:0] s;
    bit [31:0] r;
    start_clean(0, 106);
    grid_go(10'd100, 5'd2);
    steps(5);
    $display("late: two late heads before an on-time job");
    next_slot_pos(-1, f, s);
    stage_job(8'hA1, f, s, 0);
    push_expect(0, "late 1");
    next_slot_pos(-3, f, s);
    stage_job(8'hA2, f, s, 0);
    push_expect(0, "late 2");
    next_slot_pos(2, f, s);
    stage_job(8'hA3, f, s, 0);
    push_expect(0, "on time");
    next_slot_pos(-5, f, s);
    stage_job(8'hA4, f, s, 0);
    push_expect(0, "late behind on-time");
    while (g_to_slot_start() < 0 || model.n_start == 0) step();
    steps(3 * 14 * sym_len);
    status_expect(8'hA1, 1, "A1 late");
    status_expect(8'hA2, 1, "A2 late");
    status_expect(8'hA3, 0, "A3 done");
    status_expect(8'hA4, 1, "A4 late");

    $display("late: a job half a frame period away");
    next_slot_pos(-512 * 10 + 2, f, s);
    stage_job(8'hB1, f, s, 0);
    push_expect(0, "almost half period behind");
    next_slot_pos(-512 * 10 + 1, f, s);
    stage_job(8'hB2, f, s, 0);
    push_expect(0, "half period behind");
    align_slot_start(1);
    steps(20);
    status_expect(8'hB1, 1, "B1 late");
    rd_expect(RFL_REG_STATUS, 0, "B2 not late");
    rd(RFL_REG_STATE, r);
    chk("directed B2 waits", r[4:2], 3'd1);
    status_drain();
    wr(RFL_REG_CTRL, 32'h1);
    steps(40);

    $display("late: random mixes");
    grid_go(10'd1023, 5'd7);
    repeat (30) begin
      repeat ($urandom_range(4, 1)) begin
        next_slot_pos($urandom_range(6, 0) - 3, f, s);
        stage_job(8'($urandom), f, s, $urandom_range(2, 0) == 0 ? 1 : 0);
        if ($urandom_range(1, 0)) stage_pd(RFL_REG_PD_BASE, 106, 1);
        wr(RFL_REG_JOB_PUSH, 0);
      end
      steps($urandom_range(3 * 14 * sym_len, 10));
      status_drain();
    end
  endtask

  // Jobs that find both contexts busy
  task automatic test_no_context();
    bit [9:0] f;
    bit [4:0] s;
    start_clean(1, 51);
    eq_auto = 0;
    grid_go(10'd3, 5'd19);
    stage_pd(RFL_REG_PD_BASE, 51, 1);
    $display("no_context: two attached jobs hold both contexts");
    next_slot_pos(2, f, s);
    stage_job(8'hC1, f, s, 2);
    push_expect(0, "C1");
    next_slot_pos(3, f, s);
    stage_job(8'hC2, f, s, 2);
    push_expect(0, "C2");
    next_slot_pos(4, f, s);
    stage_job(8'hC3, f, s, 0);
    push_expect(0, "C3");
    next_slot_pos(5, f, s);
    stage_job(8'hC4, f, s, 1);
    push_expect(0, "C4");
    steps(6 * 14 * sym_len);
    status_expect(8'hC3, 2, "C3 no context");
    status_expect(8'hC4, 2, "C4 no context");
    $display("no_context: contexts freed by the equalizer");
    eq_sched_cycle.push_back(cyc + 5);
    eq_sched_ctx.push_back(0);
    eq_sched_abort.push_back(0);
    eq_sched_cycle.push_back(cyc + 9);
    eq_sched_ctx.push_back(1);
    eq_sched_abort.push_back(1);
    steps(20);
    status_expect(8'hC1, 0, "C1 done");
    status_expect(8'hC2, 3, "C2 aborted");
    eq_auto = 1;
    $display("no_context: random pressure");
    eq_min = 300;
    eq_max = 1500;
    repeat (40) begin
      next_slot_pos($urandom_range(3, 1), f, s);
      stage_job(8'($urandom), f, s, $urandom_range(2, 0));
      wr(RFL_REG_JOB_PUSH, 0);
      steps($urandom_range(14 * sym_len, 10));
      status_drain();
    end
  endtask

  // Attach before, at and after the deadline, and never
  task automatic test_attach();
    bit [9:0] f;
    bit [4:0] s;
    bit [31:0] r;
    int at;
    start_clean(0, 106);
    sym_len = 48;
    grid_go(10'd50, 5'd0);
    stage_pd(RFL_REG_ATT_BASE, 106, 1);
    for (int k = 0; k < 7; k++) begin
      next_slot_pos(2, f, s);
      stage_job(8'hD0 + 8'(k), f, s, 1);
      push_expect(0, "pending job");
      while (!(ctl_slot_job && ctl_slot_need == 14'h3FFF)) step();
      case (k)
        0: begin
          $display("attach: early in the slot");
          wr_expect(RFL_REG_ATTACH, 32'hD0, 0, "attach early");
        end
        1: begin
          $display("attach: one cycle before the deadline");
          align_sym_end(4, 3);
          wr_expect(RFL_REG_ATTACH, 32'hD1, 0, "attach before deadline");
        end
        2: begin
          $display("attach: in the deadline cycle");
          align_sym_end(4, 2);
          wr_expect(RFL_REG_ATTACH, 32'hD2, 1, "attach at deadline");
          chk("directed deadline aligned", last_sym_end4, 1'b1);
        end
        3: begin
          $display("attach: after the deadline");
          align_sym_end(4, 1);
          steps(sym_len);
          wr_expect(RFL_REG_ATTACH, 32'hD3, 1, "attach late");
        end
        4: $display("attach: never");
        5: begin
          $display("attach: wrong tag and invalid part");
          wr_expect(RFL_REG_ATTACH, 32'hE5, 1, "attach wrong tag");
          stage_pd(RFL_REG_ATT_BASE, 106, 0);
          wr(RFL_REG_ATTACH, 32'hD5);
          stage_pd(RFL_REG_ATT_BASE, 106, 1);
          wr_expect(RFL_REG_ATTACH, 32'hD5, 0, "attach after fix");
          wr_expect(RFL_REG_ATTACH, 32'hD5, 1, "attach twice");
        end
        default: begin
          $display("attach: tag with strobes");
          wr_strb(RFL_REG_ATTACH, 32'hFFFF_FFD6, 4'b0001);
        end
      endcase
      steps(3 * 14 * sym_len);
    end
    rd(RFL_REG_EVENTS, r);
    chk("directed attach missed event", r[RFL_EV_ATTACH_MISSED], 1'b1);
    chk("directed attach refused event", r[RFL_EV_ATTACH_REFUSED], 1'b1);
    status_expect(8'hD0, 0, "D0");
    status_expect(8'hD1, 0, "D1");
    status_expect(8'hD2, 4, "D2 missed");
    status_expect(8'hD3, 4, "D3 missed");
    status_drain();

    sym_len = 20;
    $display("attach: random times");
    repeat (30) begin
      next_slot_pos(2, f, s);
      stage_job(8'($urandom), f, s, 1);
      push_expect(0, "pending job");
      at = $urandom_range(6 * sym_len, 0);
      while (!(ctl_slot_job && ctl_slot_need == 14'h3FFF)) step();
      steps(at);
      stage_pd(RFL_REG_ATT_BASE, $urandom_range(1, 0) ? 106 : 20, $urandom_range(5, 0) != 0);
      wr(RFL_REG_ATTACH, {24'd0, s == 0 ? 8'($urandom) : dut_desc(ctl_slot_ctx)[7:0]});
      steps(14 * sym_len);
      status_drain();
    end
  endtask

  // FFT drops on pending, attached and idle contexts
  task automatic test_abort();
    bit [9:0] f;
    bit [4:0] s;
    start_clean(0, 106);
    grid_go(10'd7, 5'd4);
    stage_pd(RFL_REG_ATT_BASE, 106, 1);
    stage_pd(RFL_REG_PD_BASE, 106, 1);

    $display("abort: pending job");
    next_slot_pos(2, f, s);
    stage_job(8'hE1, f, s, 1);
    push_expect(0, "pending");
    while (!ctl_slot_job) step();
    steps(sym_len);
    drop_sched_cycle.push_back(cyc + 1);
    drop_sched_ctx.push_back(ctl_slot_ctx);
    steps(3);
    chk("directed aborted need", ctl_slot_need, 14'd0);
    status_expect(8'hE1, 3, "pending aborted");

    $display("abort: attached job");
    next_slot_pos(2, f, s);
    stage_job(8'hE2, f, s, 2);
    push_expect(0, "attached");
    eq_min = 2000;
    eq_max = 2000;
    while (!ctl_slot_job) step();
    steps(sym_len);
    drop_sched_cycle.push_back(cyc + 1);
    drop_sched_ctx.push_back(ctl_slot_ctx);
    steps(60);
    status_expect(8'hE2, 3, "attached aborted");

    $display("abort: attach in the drop cycle");
    next_slot_pos(2, f, s);
    stage_job(8'hE3, f, s, 1);
    push_expect(0, "pending");
    while (!ctl_slot_job) step();
    drop_sched_cycle.push_back(cyc + 2);
    drop_sched_ctx.push_back(ctl_slot_ctx);
    wr_expect(RFL_REG_ATTACH, 32'hE3, 1, "attach with drop");

    $display("abort: drop on a free context and on a job without PDSCH");
    next_slot_pos(2, f, s);
    stage_job(8'hE4, f, s, 0);
    push_expect(0, "no PDSCH");
    while (!ctl_slot_job) step();
    drop_sched_cycle.push_back(cyc + 3);
    drop_sched_ctx.push_back(!ctl_slot_ctx);
    drop_sched_cycle.push_back(cyc + 5);
    drop_sched_ctx.push_back(ctl_slot_ctx);
    steps(2 * 14 * sym_len);

    $display("abort: drop in the deadline cycle");
    next_slot_pos(2, f, s);
    stage_job(8'hE5, f, s, 1);
    push_expect(0, "pending");
    while (!ctl_slot_job) step();
    align_sym_end(4, 1);
    drop_sched_cycle.push_back(cyc + 1);
    drop_sched_ctx.push_back(ctl_slot_ctx);
    steps(2 * 14 * sym_len);
    eq_min = 30;
    eq_max = 600;

    $display("abort: random drops");
    drop_rate = 200;
    repeat (30) begin
      next_slot_pos($urandom_range(2, 1), f, s);
      stage_job(8'($urandom), f, s, $urandom_range(2, 1));
      wr(RFL_REG_JOB_PUSH, 0);
      steps($urandom_range(14 * sym_len, 20));
      if (ctl_slot_job && ctl_slot_need == 14'h3FFF && $urandom_range(1, 0)) begin
        wr(RFL_REG_ATTACH, {24'd0, dut_desc(ctl_slot_ctx)[7:0]});
      end
      status_drain();
    end
    drop_rate = 0;
  endtask

  // Programmed and active banks
  task automatic test_commit();
    bit [9:0] f;
    bit [4:0] s;
    bit [31:0] r;
    start_clean(1, 40);
    $display("commit: immediate copy with the grid stopped");
    wr(RFL_REG_WINDOW, 33);
    wr(RFL_REG_NOISE_BIAS, 32'h2345);
    wr(RFL_REG_CTRL, 32'h2);
    rd_expect(RFL_REG_WINDOW_ACT, 33, "window copied at once");
    rd_expect(RFL_REG_CTRL, 0, "commit done at once");

    $display("commit: takes with the grid running");
    grid_go(10'd0, 5'd5);
    wr(RFL_REG_WINDOW, 12);
    wr(RFL_REG_CARRIER, 32'h0005_2001);
    wr(RFL_REG_CTRL, 32'h2);
    rd_expect(RFL_REG_CTRL, 32'h2, "commit pending");
    rd(RFL_REG_STATE, r);
    chk("directed carrier pending", r[RFL_STATE_CARRIER_PEND], 1'b1);
    while (ctl_commit_req) step();
    rd_expect(RFL_REG_WINDOW_ACT, 12, "window taken");
    while (ctl_carrier_req) step();
    rd_expect(RFL_REG_CARRIER_ACT, 32'h0005_2001, "carrier taken");

    $display("commit: in a boundary cycle");
    wr(RFL_REG_WINDOW, 44);
    align_slot_start(2);
    wr(RFL_REG_CTRL, 32'h2);
    chk("directed commit aligned", last_slot_start, 1'b1);
    steps(5);
    rd_expect(RFL_REG_WINDOW_ACT, 12, "window not taken at the same boundary");
    while (ctl_carrier_req) step();
    rd_expect(RFL_REG_WINDOW_ACT, 44, "window taken later");

    $display("commit: numerology change with queued jobs");
    for (int i = 0; i < 3; i++) begin
      next_slot_pos(4 + 2 * i, f, s);
      stage_job(8'h70 + 8'(i), f, s, 0);
      push_expect(0, "queued");
    end
    wr(RFL_REG_CARRIER, 32'h0000_6A00);
    wr(RFL_REG_CTRL, 32'h2);
    steps(12 * 14 * sym_len);
    status_drain();

    $display("commit: writes while a copy waits");
    wr(RFL_REG_CARRIER, 32'h0000_3301);
    wr(RFL_REG_CTRL, 32'h2);
    wr(RFL_REG_NOISE_BIAS, 32'h777);
    wr(RFL_REG_CARRIER, 32'h0010_2001);
    steps(3 * 14 * sym_len);
    rd(RFL_REG_CARRIER_ACT, r);

    $display("commit: soft reset applies a waiting commit");
    wr(RFL_REG_WINDOW, 5);
    wr(RFL_REG_CARRIER, 32'h0000_1001);
    align_slot_start(8);
    wr(RFL_REG_CTRL, 32'h2);
    wr(RFL_REG_CTRL, 32'h1);
    chk("directed commit still waiting", model.commit_req || model.srst, 1'b1);
    rd_expect(RFL_REG_WINDOW_ACT, 5, "window copied by soft reset");
    rd_expect(RFL_REG_CARRIER_ACT, 32'h0000_1001, "carrier copied by soft reset");
    while (ctl_srst) step();

    $display("commit: random");
    grid_go(10'd300, 5'd0);
    repeat (40) begin
      if ($urandom_range(1, 0)) wr(RFL_REG_WINDOW, $urandom_range(64, 0));
      if ($urandom_range(1, 0)) wr(RFL_REG_NOISE_BIAS, $urandom);
      if ($urandom_range(2, 0) == 0) begin
        r = $urandom_range(1, 0);
        wr(RFL_REG_CARRIER, {4'd0, 12'($urandom), 1'b0, 7'($urandom_range(r ? 51 : 106, 1)), 7'd0, r[0]});
      end
      wr(RFL_REG_CTRL, 32'h2);
      next_slot_pos($urandom_range(4, 1), f, s);
      stage_job(8'($urandom), f, s, 0);
      wr(RFL_REG_JOB_PUSH, 0);
      steps($urandom_range(3 * 14 * sym_len, 1));
      status_drain();
    end
  endtask

  // Step until the next cycle is the last one of the soft reset
  task automatic align_srst_end();
    while (!(model.srst && model.srst_cycles >= 7 && idle_low == 0)) step();
  endtask

  // Soft reset with the output stage busy
  task automatic test_soft_reset();
    bit [9:0] f;
    bit [4:0] s;
    bit [31:0] r;
    bit e;
    start_clean(0, 106);
    grid_go(10'd11, 5'd1);
    eq_auto = 0;
    stage_pd(RFL_REG_PD_BASE, 106, 1);
    stage_pd(RFL_REG_ATT_BASE, 106, 1);
    $display("soft_reset: jobs queued, in flight and posted");
    for (int i = 0; i < 6; i++) begin
      next_slot_pos(1 + i, f, s);
      stage_job(8'h90 + 8'(i), f, s, i % 3);
      wr(RFL_REG_JOB_PUSH, 0);
    end
    steps(3 * 14 * sym_len);
    wr(RFL_REG_WINDOW, 30);
    wr(RFL_REG_CTRL, 32'h2);
    ovr_sched_cycle.push_back(cyc + 3);
    steps(4);
    idle_low = 60;
    wr(RFL_REG_CTRL, 32'h7);
    step();
    chk("directed srst started", ctl_srst, 1'b1);
    rd_expect(RFL_REG_WINDOW_ACT, 30, "pending commit applied");
    rd_expect(RFL_REG_CTRL, 32'h1, "soft reset bit reads 1");
    rd(RFL_REG_STATE, r);
    chk("directed state cleared", r[9:2], 8'd0);
    $display("soft_reset: refused requests and usable registers");
    wr_expect(RFL_REG_JOB_PUSH, 0, 1, "push in soft reset");
    wr_expect(RFL_REG_ATTACH, 32'h91, 1, "attach in soft reset");
    wr_expect(RFL_REG_CTRL, 32'h4, 1, "grid start in soft reset");
    wr_expect(RFL_REG_SLIP, 32'h1, 0, "slip in soft reset");
    wr_expect(RFL_REG_WINDOW, 31, 0, "window in soft reset");
    wr_expect(RFL_REG_CTRL, 32'h2, 0, "commit in soft reset");
    rd_expect(RFL_REG_WINDOW_ACT, 31, "commit at once in soft reset");
    wr_expect(RFL_REG_CTRL, 32'h1, 0, "soft reset again");
    wr(RFL_REG_WCOEF_ADDR, 12);
    wr(RFL_REG_WCOEF_DATA, 32'h805);
    wr(RFL_REG_WCOEF_ADDR, 12);
    apb_xfer(0, RFL_REG_WCOEF_DATA, 0, 0, r, e);
    chk("directed coefficient read after soft reset", r, 32'hFFFF_F805);
    chk("directed coefficient read waited", ctl_srst, 1'b0);
    rd(RFL_REG_EVENTS, r);
    chk("directed events kept", r[RFL_EV_INPUT_OVERRUN], 1'b1);
    rd_expect(RFL_REG_STATUS, 0, "status flushed");

    $display("soft_reset: access in the first cycle after the end");
    wr(RFL_REG_CTRL, 32'h1);
    idle_low = 0;
    align_srst_end();
    rd_expect(RFL_REG_CTRL, 0, "CTRL in the first cycle after");
    chk("directed CTRL read aligned", model.srst_cycles, 8);
    stage_job(8'h99, 10'd0, 5'd0, 0);
    wr(RFL_REG_CTRL, 32'h1);
    idle_low = 25;
    align_srst_end();
    push_expect(0, "push in the first cycle after");
    chk("directed push after end", model.fifo.size(), 1);

    $display("soft_reset: random");
    eq_auto = 1;
    repeat (15) begin
      grid_go(10'($urandom), 5'($urandom_range(9, 0)));
      repeat ($urandom_range(4, 1)) begin
        next_slot_pos($urandom_range(3, 1), f, s);
        stage_job(8'($urandom), f, s, $urandom_range(2, 0));
        wr(RFL_REG_JOB_PUSH, 0);
      end
      steps($urandom_range(4 * 14 * sym_len, 1));
      if ($urandom_range(1, 0)) wr(RFL_REG_CTRL, 32'h2);
      idle_low = $urandom_range(30, 0);
      wr(RFL_REG_CTRL, 32'h1 | 32'($urandom_range(7, 0)));
      steps($urandom_range(40, 1));
      while (ctl_srst || model.srst) step();
    end
  endtask

  // Hardware reset in mid traffic
  task automatic test_hw_reset();
    bit [9:0] f;
    bit [4:0] s;
    bit [31:0] r;
    $display("hw_reset: events and interrupt cleared");
    start_clean(0, 106);
    grid_go(10'd1, 5'd1);
    wr(RFL_REG_CTRL, 32'h4);
    chk("directed irq set", irq, 1'b1);
    for (int i = 0; i < 3; i++) begin
      next_slot_pos(1 + i, f, s);
      stage_job(8'hB0 + 8'(i), f, s, 0);
      wr(RFL_REG_JOB_PUSH, 0);
    end
    steps(14 * sym_len);
    hw_reset(3);
    chk("directed irq low after reset", irq, 1'b0);
    $display("hw_reset: access in the first cycle after release");
    rd_expect(RFL_REG_CARRIER, 32'h0000_6A00, "first access after reset");
    $display("hw_reset: reset during a transfer");
    repeat (10) begin
      grid_go(10'($urandom), 5'd0);
      next_slot_pos(1, f, s);
      stage_job(8'($urandom), f, s, 0);
      apb_queue::push($urandom_range(1, 0), RFL_REG_WCOEF_DATA, $urandom, 4'hF);
      steps($urandom_range(2, 1));
      hw_reset_req = $urandom_range(3, 1);
      apb_flush();
      steps($urandom_range(30, 1));
      wr(RFL_REG_JOB_PUSH, 0);
      steps($urandom_range(4 * 14 * sym_len, 1));
      hw_reset_req = $urandom_range(3, 1);
      steps(4);
    end
  endtask

  // Status FIFO overflow and pops
  task automatic test_status();
    bit [9:0] f;
    bit [4:0] s;
    bit [31:0] r;
    start_clean(0, 106);
    grid_go(10'd40, 5'd0);
    stage_pd(RFL_REG_PD_BASE, 106, 1);
    $display("status: overflow by late jobs");
    for (int i = 0; i < 4; i++) begin
      next_slot_pos(-1 - i, f, s);
      stage_job(8'hF0 + 8'(i), f, s, 0);
      wr(RFL_REG_JOB_PUSH, 0);
    end
    steps(14 * sym_len + 40);
    for (int i = 0; i < 3; i++) begin
      next_slot_pos(-1 - i, f, s);
      stage_job(8'hF8 + 8'(i), f, s, 0);
      wr(RFL_REG_JOB_PUSH, 0);
    end
    steps(14 * sym_len + 40);
    rd(RFL_REG_STATE, r);
    chk("directed status level", r[7:5], 3'd4);
    rd(RFL_REG_EVENTS, r);
    chk("directed status lost", r[RFL_EV_STATUS_LOST], 1'b1);
    rd_expect(RFL_REG_STATUS_BEATS, 0, "beats of a late job");
    status_expect(8'hF0, 1, "oldest kept");

    $display("status: pop and post in one cycle with a full FIFO");
    eq_auto = 0;
    next_slot_pos(-2, f, s);
    stage_job(8'hE9, f, s, 0);
    wr(RFL_REG_JOB_PUSH, 0);
    next_slot_pos(2, f, s);
    stage_job(8'hE0, f, s, 2);
    wr(RFL_REG_JOB_PUSH, 0);
    while (!ctl_slot_job) step();
    steps(20);
    rd(RFL_REG_STATE, r);
    chk("directed full before pop", r[7:5], 3'd4);
    eq_sched_cycle.push_back(cyc + 1);
    eq_sched_ctx.push_back(ctl_slot_ctx);
    eq_sched_abort.push_back(0);
    wr(RFL_REG_STATUS_POP, 0);
    steps(4);
    rd(RFL_REG_STATE, r);
    chk("directed post kept", r[7:5], 3'd4);
    for (int i = 0; i < 3; i++) wr(RFL_REG_STATUS_POP, 0);
    rd_expect(RFL_REG_STATUS, {1'b1, 19'd0, 4'd0, 8'hE0}, "kept entry");
    rd(RFL_REG_STATUS_BEATS, r);

    $display("status: pop and post in one cycle, not full");
    next_slot_pos(2, f, s);
    stage_job(8'hE1, f, s, 2);
    wr(RFL_REG_JOB_PUSH, 0);
    while (!ctl_slot_job) step();
    steps(20);
    eq_sched_cycle.push_back(cyc + 1);
    eq_sched_ctx.push_back(ctl_slot_ctx);
    eq_sched_abort.push_back(0);
    wr(RFL_REG_STATUS_POP, 0);
    steps(4);
    status_expect(8'hE1, 0, "posted with a pop");
    rd_expect(RFL_REG_STATUS, 0, "empty");

    $display("status: two contexts end in one cycle");
    stage_pd(RFL_REG_ATT_BASE, 106, 1);
    for (int k = 0; k < 2; k++) begin
      next_slot_pos(2, f, s);
      stage_job(8'hE2 + 8'(2 * k), f, s, 2);
      wr(RFL_REG_JOB_PUSH, 0);
      next_slot_pos(3, f, s);
      stage_job(8'hE3 + 8'(2 * k), f, s, 1);
      wr(RFL_REG_JOB_PUSH, 0);
      while (ctl_ctx_valid != 2'b11) step();
      steps(5);
      // Context 0 ends by the equalizer, context 1 by a drop on its pending job
      eq_sched_cycle.push_back(cyc + 3);
      eq_sched_ctx.push_back(0);
      eq_sched_abort.push_back(k[0]);
      drop_sched_cycle.push_back(cyc + 2);
      drop_sched_ctx.push_back(1);
      steps(10);
      status_expect(8'hE2 + 8'(2 * k), k == 0 ? 0 : 3, "context 0 posts first");
      status_expect(8'hE3 + 8'(2 * k), 3, "context 1 posts second");
    end

    $display("status: a job end and a boundary drop in one cycle");
    next_slot_pos(2, f, s);
    stage_job(8'hE6, f, s, 2);
    wr(RFL_REG_JOB_PUSH, 0);
    while (!ctl_slot_job) step();
    next_slot_pos(-1, f, s);
    stage_job(8'hE7, f, s, 0);
    wr(RFL_REG_JOB_PUSH, 0);
    align_slot_start(1);
    eq_sched_cycle.push_back(cyc + 3);
    eq_sched_ctx.push_back(ctl_slot_ctx);
    eq_sched_abort.push_back(0);
    steps(12);
    status_expect(8'hE6, 0, "job end posts first");
    status_expect(8'hE7, 1, "boundary drop posts second");
    eq_auto = 1;

    $display("status: random pops");
    repeat (60) begin
      next_slot_pos($urandom_range(4, 0) - 2, f, s);
      stage_job(8'($urandom), f, s, $urandom_range(2, 0));
      wr(RFL_REG_JOB_PUSH, 0);
      steps($urandom_range(2 * 14 * sym_len, 1));
      repeat ($urandom_range(2, 0)) begin
        rd(RFL_REG_STATUS, r);
        rd(RFL_REG_STATUS_BEATS, r);
        wr(RFL_REG_STATUS_POP, 0);
      end
    end
  endtask

  // Interrupt masking and sticky events
  task automatic test_irq();
    bit [31:0] r;
    $display("irq: masks");
    wr(RFL_REG_IRQ_MASK, 0);
    ovr_sched_cycle.push_back(cyc + 2);
    steps(4);
    chk("directed masked irq", irq, 1'b0);
    rd_expect(RFL_REG_EVENTS, 32'h1, "overrun set");
    wr(RFL_REG_IRQ_MASK, 32'h1);
    step();
    chk("directed unmasked irq", irq, 1'b1);
    wr(RFL_REG_IRQ_MASK, 32'hFFE);
    step();
    chk("directed other mask", irq, 1'b0);
    wr(RFL_REG_IRQ_MASK, 32'hFFF);
    wr(RFL_REG_EVENTS, 32'h1);
    step();
    chk("directed cleared irq", irq, 1'b0);

    $display("irq: event and clear in one cycle");
    ovr_sched_cycle.push_back(cyc + 2);
    wr(RFL_REG_EVENTS, 32'h1);
    rd_expect(RFL_REG_EVENTS, 32'h1, "event stays set");
    step();
    chk("directed irq stays", irq, 1'b1);
    wr(RFL_REG_EVENTS, 32'h1);
    rd_expect(RFL_REG_EVENTS, 32'h0, "event cleared");

    $display("irq: random events, masks and clears");
    pulse_rate = 40;
    repeat (300) begin
      case ($urandom_range(3, 0))
        0: wr(RFL_REG_IRQ_MASK, $urandom);
        1: wr_strb(RFL_REG_EVENTS, $urandom, 4'($urandom));
        2: rd(RFL_REG_EVENTS, r);
        default: steps($urandom_range(50, 1));
      endcase
    end
    pulse_rate = 0;
  endtask

  // Coefficient port
  task automatic test_wcoef();
    bit [31:0] r;
    bit e;
    bit [11:0] values[20];
    $display("wcoef: writes wrap after 767");
    wr(RFL_REG_WCOEF_ADDR, 760);
    foreach (values[i]) begin
      values[i] = 12'($urandom);
      wr(RFL_REG_WCOEF_DATA, {20'($urandom), values[i]});
    end
    rd_expect(RFL_REG_WCOEF_ADDR, 12, "address wrapped");
    $display("wcoef: reads with wait states");
    for (int i = 0; i < 20; i++) begin
      wr(RFL_REG_WCOEF_ADDR, (760 + i) % 768);
      coef_lat_min = i % 7 + 1;
      coef_lat_max = i % 7 + 1;
      apb_xfer(0, RFL_REG_WCOEF_DATA, 0, 0, r, e);
      chk("directed coefficient", r, {{20{values[i][11]}}, values[i]});
      chk("directed coefficient wait", last_wait, coef_lat_min + 2);
    end
    coef_lat_min = 1;
    coef_lat_max = 6;
    $display("wcoef: random");
    repeat (300) begin
      case ($urandom_range(3, 0))
        0: wr(RFL_REG_WCOEF_ADDR, $urandom_range(767, 0));
        1: wr(RFL_REG_WCOEF_DATA, $urandom);
        2: wr_strb(RFL_REG_WCOEF_DATA, $urandom, 4'($urandom));
        default: rd(RFL_REG_WCOEF_DATA, r);
      endcase
    end
  endtask

  // Grid start and slips
  task automatic test_grid();
    bit [31:0] r;
    $display("grid: start, armed and refused restart");
    g_arm_min = 30;
    g_arm_max = 30;
    wr(RFL_REG_GRID_TIME, 32'h1234_5678);
    wr(RFL_REG_GRID_POS, 32'h0155_0007);
    wr(RFL_REG_CTRL, 32'h4);
    rd_expect(RFL_REG_CTRL, 32'h4, "armed");
    wr(RFL_REG_CTRL, 32'h4);
    while (!g_run) step();
    steps(3);
    rd(RFL_REG_EVENTS, r);
    chk("directed grid started", r[RFL_EV_GRID_STARTED], 1'b1);
    wr_expect(RFL_REG_CTRL, 32'h4, 1, "restart while running");
    rd(RFL_REG_POSITION, r);
    chk("directed frame", r[25:16], 10'h155);
    $display("grid: slips");
    g_arm_min = 2;
    g_arm_max = 40;
    repeat (100) begin
      wr_strb(RFL_REG_SLIP, $urandom, 4'($urandom));
      rd(RFL_REG_SLIP, r);
      rd(RFL_REG_POSITION, r);
      rd(RFL_REG_SLOT_TIME, r);
      steps($urandom_range(30, 0));
    end
  endtask

  // The concurrent cases of the specification table
  task automatic test_concurrent();
    bit [9:0] f;
    bit [4:0] s;
    bit [31:0] r;
    start_clean(0, 106);
    grid_go(10'd77, 5'd8);
    $display("concurrent: push in a boundary cycle");
    next_slot_pos(1, f, s);
    stage_job(8'h61, f, s, 0);
    align_slot_start(2);
    push_expect(0, "push at boundary");
    chk("directed push aligned", last_slot_start, 1'b1);
    steps(14 * sym_len + 10);
    status_expect(8'h61, 1, "pushed job late at the next boundary");

    $display("concurrent: push to a full FIFO in a boundary cycle that drops");
    for (int i = 0; i < 4; i++) begin
      next_slot_pos(-1, f, s);
      stage_job(8'h62 + 8'(i), f, s, 0);
      wr(RFL_REG_JOB_PUSH, 0);
    end
    align_slot_start(2);
    push_expect(1, "full at boundary");
    chk("directed full push aligned", last_slot_start, 1'b1);
    steps(40);
    status_drain();

    $display("concurrent: attach in the deadline cycle");
    stage_pd(RFL_REG_ATT_BASE, 106, 1);
    next_slot_pos(2, f, s);
    stage_job(8'h66, f, s, 1);
    wr(RFL_REG_JOB_PUSH, 0);
    while (!ctl_slot_job) step();
    align_sym_end(4, 2);
    wr_expect(RFL_REG_ATTACH, 32'h66, 1, "attach at deadline");
    chk("directed deadline aligned", last_sym_end4, 1'b1);
    steps(4);
    status_expect(8'h66, 4, "missed");

    $display("concurrent: commit in a boundary cycle");
    wr(RFL_REG_NOISE_BIAS, 32'h4321);
    align_slot_start(2);
    wr(RFL_REG_CTRL, 32'h2);
    chk("directed commit aligned", last_slot_start, 1'b1);
    rd_expect(RFL_REG_NOISE_BIAS_ACT, 32'h1000, "not copied at that boundary");
    while (ctl_commit_req) step();
    steps(2);
    rd_expect(RFL_REG_NOISE_BIAS_ACT, 32'h4321, "copied at the next");

    $display("concurrent: soft reset with other CTRL bits");
    wr(RFL_REG_CTRL, 32'h7);
    step();
    chk("directed srst", ctl_srst, 1'b1);
    chk("directed no grid start", ctl_grid_start, 1'b0);
    while (ctl_srst) step();

    $display("concurrent: slip and symbol start");
    grid_go(10'd5, 5'd5);
    repeat (20) begin
      align_sym_end(13, $urandom_range(3, 1));
      wr(RFL_REG_SLIP, $urandom_range(2, 1));
    end
  endtask

  // Random traffic over every register and event
  task automatic test_random();
    bit [9:0] f;
    bit [4:0] s;
    bit [31:0] r;
    bit e;
    bit [11:0] a;
    int slots;
    int mu;
    int nrb;
    bit [11:0] addrs[$];
    foreach (model.acc[x]) addrs.push_back(x);
    mu = $urandom_range(1, 0);
    nrb = mu ? $urandom_range(51, 20) : $urandom_range(106, 40);
    start_clean(mu[0], nrb);
    stage_pd(RFL_REG_PD_BASE, nrb, 1);
    stage_pd(RFL_REG_ATT_BASE, nrb, 1);
    grid_go(10'($urandom), 5'($urandom_range(mu ? 19 : 9, 0)));
    drop_rate = 1500;
    pulse_rate = 500;
    eq_min = 20;
    eq_max = $urandom_range(3000, 300);
    slots = n_slot_starts + 250;
    while (n_slot_starts < slots) begin
      case ($urandom_range(19, 0))
        0, 1, 2, 3: begin
          if (model.fifo.size() < 3 || $urandom_range(7, 0) == 0) begin
            next_slot_pos($urandom_range(5, 0) - 1, f, s);
            stage_job(8'($urandom), f, s, $urandom_range(7, 0) < 2 ? 0 : $urandom_range(2, 1));
            if ($urandom_range(3, 0) == 0) stage_pd(RFL_REG_PD_BASE, nrb, $urandom_range(5, 0) != 0);
            wr(RFL_REG_JOB_PUSH, 0);
          end
        end
        4, 5: begin
          if (ctl_slot_job && (ctl_slot_need == 14'h3FFF || $urandom_range(3, 0) == 0)) begin
            if ($urandom_range(5, 0) == 0) stage_pd(RFL_REG_ATT_BASE, nrb, $urandom_range(5, 0) != 0);
            wr(RFL_REG_ATTACH, {24'd0, $urandom_range(7, 0) == 0 ? 8'($urandom)
                                : dut_desc(ctl_slot_ctx)[7:0]});
          end
        end
        6, 7: begin
          rd(RFL_REG_STATUS, r);
          rd(RFL_REG_STATUS_BEATS, r);
          wr(RFL_REG_STATUS_POP, 0);
        end
        8: rd(addrs[$urandom_range(addrs.size() - 1, 0)], r);
        9: wr_strb(RFL_REG_EVENTS, $urandom, 4'($urandom));
        10: wr(RFL_REG_IRQ_MASK, $urandom);
        11: begin
          wr(RFL_REG_WINDOW, $urandom_range(70, 0));
          wr(RFL_REG_NOISE_BIAS, $urandom);
          if ($urandom_range(7, 0) == 0) wr(RFL_REG_CARRIER, $urandom & 32'h0FFF_7F01);
          wr(RFL_REG_CTRL, 32'h2);
        end
        12: begin
          wr(RFL_REG_WCOEF_ADDR, $urandom_range(800, 0));
          wr(RFL_REG_WCOEF_DATA, $urandom);
          rd(RFL_REG_WCOEF_DATA, r);
        end
        13: wr(RFL_REG_SLIP, $urandom);
        14: begin
          if ($urandom_range(63, 0) == 0) begin
            idle_low = $urandom_range(40, 0);
            wr(RFL_REG_CTRL, 32'h1);
            step();
            while (ctl_srst) begin
              if ($urandom_range(3, 0) == 0) wr(RFL_REG_JOB_PUSH, 0);
              else step();
            end
          end
        end
        15, 16: begin
          a = 12'($urandom);
          if (a[11:2] == RFL_REG_CTRL[11:2]) a = RFL_REG_ID;
          apb_xfer($urandom_range(1, 0), a, $urandom, 4'($urandom), r, e);
        end
        default: steps($urandom_range(60, 1));
      endcase
      if (!g_run && !g_armed && !ctl_srst && !model.srst) begin
        grid_go(10'($urandom), 5'($urandom_range(ctl_act_mu ? 19 : 9, 0)));
      end
    end
    drop_rate = 0;
    pulse_rate = 0;
    steps(3000);
    if (model.n_start == 0 || model.n_attach == 0 || model.n_late == 0 || model.n_posted == 0
        || model.n_expire == 0) begin
      tb_check::fail("random run did not reach starts, attaches, expiries, late jobs and posts");
    end
  endtask
