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
    rd_expect(RFL_REG_CARRIER_PHASE, 0, "CARRIER_PHASE reset");
    rd_expect(RFL_REG_CARRIER_ACT, 32'h0000_6A00, "CARRIER_ACT reset");
    rd_expect(RFL_REG_WINDOW_ACT, 32'h10, "WINDOW_ACT reset");
    rd_expect(RFL_REG_CARRIER_PHASE_ACT, 0, "CARRIER_PHASE_ACT reset");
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
    rd(RFL_REG_ATT_BASE + RFL_PD_SYMBOLS, r);
    wr_expect(RFL_REG_ATTACH, 32'h13, 0, "attach");
    steps(3);
    chk("directed attached need", ctl_slot_need, r[13:0] | r[29:16]);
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
    wr(RFL_REG_EVENTS, 32'h3_FFFF);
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
    wr(RFL_REG_CARRIER_PHASE, 32'h2345_6789);
    wr(RFL_REG_CTRL, 32'h2);
    rd_expect(RFL_REG_WINDOW_ACT, 33, "window copied at once");
    rd_expect(RFL_REG_CARRIER_PHASE_ACT, 32'h2345_6789, "carrier phase copied at once");
    chk("directed carrier phase output", ctl_act_carrier_phase, 32'h2345_6789);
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
    wr(RFL_REG_CARRIER_PHASE, 32'h777);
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
      if ($urandom_range(1, 0)) wr(RFL_REG_CARRIER_PHASE, $urandom);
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
    while (!(model.srst && model.srst_cycles >= 7 && idle_low == 0 && cs_idle_low == 0)) step();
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

    $display("soft_reset: waits for the control stream");
    while (ctl_srst) step();
    idle_low = 0;
    cs_idle_low = 50;
    wr(RFL_REG_CTRL, 32'h1);
    steps(30);
    chk("directed held by the control stream", ctl_srst, 1'b1);
    rd_expect(RFL_REG_CTRL, 32'h1, "soft reset bit while the control stream closes");
    while (ctl_srst) step();
    chk("directed control stream idle at the end", cs_idle_low, 0);
    for (int k = 0; k < 2; k++) begin
      idle_low = k ? 40 : 70;
      cs_idle_low = k ? 70 : 40;
      wr(RFL_REG_CTRL, 32'h1);
      steps(60);
      chk($sformatf("directed held by the later stream %0d", k), ctl_srst, 1'b1);
      while (ctl_srst) step();
      chk($sformatf("directed both idle %0d", k), idle_low + cs_idle_low, 0);
    end
    stage_job(8'h9A, 10'd0, 5'd0, 0);
    wr(RFL_REG_CTRL, 32'h1);
    cs_idle_low = 25;
    align_srst_end();
    push_expect(0, "push in the first cycle after the control stream closes");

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
      cs_idle_low = $urandom_range(30, 0);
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

    $display("hw_reset: alone, then an access in the first cycle after");
    hw_reset(3);
    rd_expect(RFL_REG_SEARCH_LEN, 61440, "SEARCH_LEN first access after reset");
    hw_reset(1);
    rd_expect(RFL_REG_NBIAS_BASE + 12'h1C, 32'h1000, "NBIAS7 first access after reset");
    hw_reset(2);
    wr_expect(RFL_REG_SEARCH, 32'h1, 0, "SEARCH first access after reset");
    step();
    chk("directed search pulse after reset", ctl_search_start, 1'b1);

    $display("hw_reset: in mid-traffic with a search, PBCH jobs and new registers");
    job_pbch_pct = 100;
    pbch_min = 500;
    pbch_max = 2000;
    search_min = 100;
    search_max = 3000;
    repeat (12) begin
      grid_go(10'($urandom), 5'($urandom_range(9, 0)));
      wr(RFL_REG_NBIAS_BASE + 12'(4 * $urandom_range(7, 0)), $urandom);
      wr(RFL_REG_SSB_SERV, $urandom);
      wr(RFL_REG_TRK_CTRL, $urandom);
      wr(RFL_REG_CARRIER_PHASE, $urandom);
      wr(RFL_REG_CTRL, 32'h2);
      wr(RFL_REG_SEARCH, 32'h1);
      for (int i = 0; i < 2; i++) begin
        next_slot_pos(1 + i, f, s);
        stage_job(8'($urandom), f, s, $urandom_range(2, 0));
        wr(RFL_REG_JOB_PUSH, 0);
      end
      steps($urandom_range(3 * 14 * sym_len, 1));
      hw_reset_req = $urandom_range(3, 1);
      steps(hw_reset_req);
      rd_expect(RFL_REG_SEARCH, 0, "search ended by the reset");
      rd_expect(RFL_REG_SSB_SERV, 0, "SSB_SERV reset");
      rd_expect(RFL_REG_CARRIER_PHASE_ACT, 0, "active carrier phase reset");
      rd_expect(RFL_REG_STATUS, 0, "no status after the reset");
      chk("directed contexts free after reset", ctl_ctx_valid, 2'b00);
      chk("directed nbias reset", ctl_nbias, {8{16'h1000}});
    end
    job_pbch_pct = 0;
    pbch_min = 20;
    pbch_max = 900;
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
    wr(RFL_REG_IRQ_MASK, 32'h3_FFFE);
    step();
    chk("directed other mask", irq, 1'b0);
    wr(RFL_REG_IRQ_MASK, 32'h3_FFFF);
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
    wr(RFL_REG_WINDOW, 32'd21);
    wr(RFL_REG_CARRIER_PHASE, 32'h4321);
    align_slot_start(2);
    wr(RFL_REG_CTRL, 32'h2);
    chk("directed commit aligned", last_slot_start, 1'b1);
    rd_expect(RFL_REG_WINDOW_ACT, 32'd16, "window not copied at that boundary");
    rd_expect(RFL_REG_CARRIER_PHASE_ACT, 0, "carrier phase not copied at that boundary");
    while (ctl_commit_req || ctl_carrier_req) step();
    steps(2);
    rd_expect(RFL_REG_WINDOW_ACT, 32'd21, "window copied at the next");
    rd_expect(RFL_REG_CARRIER_PHASE_ACT, 32'h4321, "carrier phase copied at the next");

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
    int pd_nrb;
    int att_nrb;
    bit [11:0] addrs[$];
    foreach (model.acc[x]) addrs.push_back(x);
    mu = $urandom_range(1, 0);
    nrb = mu ? $urandom_range(51, 20) : $urandom_range(106, 40);
    start_clean(mu[0], nrb);
    stage_pd(RFL_REG_PD_BASE, nrb, 1);
    stage_pd(RFL_REG_ATT_BASE, nrb, 1);
    pd_nrb = nrb;
    att_nrb = nrb;
    grid_go(10'($urandom), 5'($urandom_range(mu ? 19 : 9, 0)));
    drop_rate = 1500;
    pulse_rate = 500;
    job_pbch_pct = 30;
    job_pdcch_pct = 30;
    search_max = 3000;
    eq_min = 20;
    eq_max = $urandom_range(3000, 300);
    slots = n_slot_starts + 250;
    while (n_slot_starts < slots) begin
      case ($urandom_range(19, 0))
        0, 1, 2, 3: begin
          if (model.fifo.size() < 3 || $urandom_range(7, 0) == 0) begin
            next_slot_pos($urandom_range(5, 0) - 1, f, s);
            stage_job(8'($urandom), f, s, $urandom_range(7, 0) < 2 ? 0 : $urandom_range(2, 1));

            // Restage the parts after a carrier change, because a part drawn
            // for another NRB is mostly refused against the active one
            nrb = int'(model.act_carrier[14:8]);
            if (nrb != pd_nrb || $urandom_range(3, 0) == 0) begin
              stage_pd(RFL_REG_PD_BASE, nrb, $urandom_range(5, 0) != 0);
              pd_nrb = nrb;
            end
            wr(RFL_REG_JOB_PUSH, 0);
          end
        end
        4, 5: begin
          if (ctl_slot_job && (ctl_slot_need == 14'h3FFF || $urandom_range(3, 0) == 0)) begin
            nrb = int'(model.act_carrier[14:8]);
            if (nrb != att_nrb || $urandom_range(5, 0) == 0) begin
              stage_pd(RFL_REG_ATT_BASE, nrb, $urandom_range(5, 0) != 0);
              att_nrb = nrb;
            end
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
          wr(RFL_REG_CARRIER_PHASE, $urandom);
          if ($urandom_range(7, 0) == 0) wr(RFL_REG_CARRIER, $urandom & 32'h0FFF_7F01);
          wr(RFL_REG_CTRL, 32'h2);
        end
        12: begin
          wr(RFL_REG_WCOEF_ADDR, $urandom_range(800, 0));
          wr(RFL_REG_WCOEF_DATA, $urandom);
          rd(RFL_REG_WCOEF_DATA, r);
        end
        13: begin
          case ($urandom_range(3, 0))
            0: wr(RFL_REG_SLIP, $urandom);
            1: wr(RFL_REG_SEARCH, 32'h1);
            2: wr(RFL_REG_NBIAS_BASE + 12'(4 * $urandom_range(7, 0)), $urandom);
            default: wr(12'h200 + 12'(4 * $urandom_range(15, 0)), $urandom);
          endcase
        end
        14: begin
          if ($urandom_range(63, 0) == 0) begin
            idle_low = $urandom_range(40, 0);
            cs_idle_low = $urandom_range(40, 0);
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
    job_pbch_pct = 0;
    job_pdcch_pct = 0;
    steps(3000);
    if (model.n_start == 0 || model.n_attach == 0 || model.n_late == 0 || model.n_posted == 0
        || model.n_expire == 0 || model.n_pbch_wait == 0 || model.n_searches == 0
        || model.n_pdcch_wait == 0) begin
      tb_check::fail({"random run did not reach starts, attaches, expiries, late jobs, posts,",
                      " PBCH waits, searches and PDCCH waits"});
    end
  endtask

  // Noise biases of the coefficient sets
  task automatic test_nbias();
    bit [15:0] values[8];
    bit [31:0] r;
    bit e;
    $display("nbias: reset values and outputs");
    for (int i = 0; i < 8; i++) begin
      rd_expect(RFL_REG_NBIAS_BASE + 12'(4 * i), 32'h1000, $sformatf("NBIAS%0d reset", i));
      chk($sformatf("directed ctl_nbias %0d reset", i), ctl_nbias[16*i+:16], 16'h1000);
    end
    $display("nbias: writes reach the chest at once, with the grid running");
    start_clean(0, 106);
    grid_go(10'd9, 5'd1);
    for (int i = 0; i < 8; i++) begin
      values[i] = 16'($urandom);
      wr(RFL_REG_NBIAS_BASE + 12'(4 * i), {16'($urandom), values[i]});
    end
    step();
    chk("directed no commit pending", ctl_commit_req, 1'b0);
    for (int i = 0; i < 8; i++) begin
      chk($sformatf("directed ctl_nbias %0d", i), ctl_nbias[16*i+:16], values[i]);
      rd_expect(RFL_REG_NBIAS_BASE + 12'(4 * i), {16'd0, values[i]}, $sformatf("NBIAS%0d", i));
    end
    $display("nbias: byte strobes");
    wr_strb(RFL_REG_NBIAS_BASE + 12'h8, 32'hFFFF_A55A, 4'b0001);
    rd_expect(RFL_REG_NBIAS_BASE + 12'h8, {16'd0, values[2][15:8], 8'h5A}, "NBIAS2 low byte");
    wr_strb(RFL_REG_NBIAS_BASE + 12'h8, 32'hFFFF_A55A, 4'b1110);
    rd_expect(RFL_REG_NBIAS_BASE + 12'h8, 32'h0000_A55A, "NBIAS2 high byte");
    chk("directed ctl_nbias 2 strobes", ctl_nbias[32+:16], 16'hA55A);
    $display("nbias: kept by the soft reset");
    wr(RFL_REG_CTRL, 32'h1);
    while (ctl_srst) step();
    rd_expect(RFL_REG_NBIAS_BASE + 12'h8, 32'h0000_A55A, "NBIAS2 after soft reset");
    $display("nbias: holes around the block");
    apb_xfer(0, RFL_REG_NBIAS_BASE - 12'h4, 0, 0, r, e);
    chk("directed hole below NBIAS", e, 1'b1);
    apb_xfer(1, RFL_REG_NBIAS_BASE + 12'h20, 32'h1, 4'hF, r, e);
    chk("directed hole above NBIAS", e, 1'b1);
  endtask

  // CARRIER_PHASE copied with CARRIER at the subframe boundary
  task automatic test_carrier_phase();
    bit [31:0] r;
    int slot_starts;
    $display("carrier_phase: copy at the subframe boundary, 30 kHz");
    start_clean(1, 51);
    grid_go(10'd4, 5'd0);
    align_slot_start(30);
    steps(40);
    wr(RFL_REG_WINDOW, 40);
    wr(RFL_REG_CARRIER_PHASE, 32'h1357_9BDF);
    rd_expect(RFL_REG_CARRIER_PHASE, 32'h1357_9BDF, "programmed value");
    // Slot 1 of the subframe comes first, so WINDOW is taken alone there
    while (g_slot % 2 != 0 || g_to_slot_start() < 20) step();
    wr(RFL_REG_CTRL, 32'h2);
    slot_starts = n_slot_starts;
    while (n_slot_starts == slot_starts) step();
    chk("directed odd slot", g_slot % 2, 1);
    steps(3);
    rd_expect(RFL_REG_WINDOW_ACT, 40, "window taken at the slot boundary");
    rd_expect(RFL_REG_CARRIER_PHASE_ACT, 0, "phase waits for the subframe");
    chk("directed phase output waits", ctl_act_carrier_phase, 32'd0);
    rd(RFL_REG_STATE, r);
    chk("directed carrier pending", r[RFL_STATE_CARRIER_PEND], 1'b1);
    wr(RFL_REG_CARRIER_PHASE, 32'h0246_8ACE);
    while (n_slot_starts < slot_starts + 2) step();
    steps(3);
    rd_expect(RFL_REG_CARRIER_PHASE_ACT, 32'h0246_8ACE, "phase of the boundary cycle taken");
    chk("directed phase output", ctl_act_carrier_phase, 32'h0246_8ACE);
    rd_expect(RFL_REG_CTRL, 0, "commit done");

    $display("carrier_phase: a soft reset applies the waiting copy");
    wr(RFL_REG_CARRIER_PHASE, 32'hFEDC_BA98);
    while (g_slot % 2 != 0 || g_to_slot_start() < 20) step();
    wr(RFL_REG_CTRL, 32'h2);
    wr(RFL_REG_CTRL, 32'h1);
    rd_expect(RFL_REG_CARRIER_PHASE_ACT, 32'hFEDC_BA98, "copied by the soft reset");
    while (ctl_srst) step();

    $display("carrier_phase: immediate copy while the grid is stopped");
    wr(RFL_REG_CARRIER_PHASE, 32'h8000_0001);
    wr(RFL_REG_CTRL, 32'h2);
    rd_expect(RFL_REG_CARRIER_PHASE_ACT, 32'h8000_0001, "copied at once");
    wr_strb(RFL_REG_CARRIER_PHASE, 32'h1122_3344, 4'b0100);
    rd_expect(RFL_REG_CARRIER_PHASE, 32'h8022_0001, "byte strobes");
    rd_expect(RFL_REG_CARRIER_PHASE_ACT, 32'h8000_0001, "active kept until commit");
    apb_queue::push(1, RFL_REG_CARRIER_PHASE_ACT, 32'h5, 4'hF);
    apb_flush();
    chk("directed active bank read only", req_err, 1'b1);
    hw_reset(2);
    rd_expect(RFL_REG_CARRIER_PHASE_ACT, 0, "hardware reset");
  endtask

  // Search start pulse, read-back and end
  task automatic test_search();
    bit [31:0] r;
    int done_before;
    $display("search: start, read back until the end");
    search_min = 80;
    search_max = 80;
    rd_expect(RFL_REG_SEARCH, 0, "idle");
    wr(RFL_REG_EVENTS, 32'h3_FFFF);
    wr(RFL_REG_SEARCH, 32'h1);
    step();
    chk("directed start pulse", ctl_search_start, 1'b1);
    step();
    chk("directed start pulse ends", ctl_search_start, 1'b0);
    rd_expect(RFL_REG_SEARCH, 32'h1, "running");
    $display("search: start while running has no effect");
    wr(RFL_REG_SEARCH, 32'hFFFF_FFFF);
    step();
    chk("directed no second pulse", ctl_search_start, 1'b0);
    rd(RFL_REG_EVENTS, r);
    chk("directed no done yet", r[RFL_EV_SEARCH_DONE], 1'b0);
    done_before = n_search_done;
    while (n_search_done == done_before) begin
      rd(RFL_REG_SEARCH, r);
      if (n_search_done == done_before) chk("directed running until done", r, 32'h1);
    end
    step();
    rd_expect(RFL_REG_SEARCH, 0, "ended");
    rd(RFL_REG_EVENTS, r);
    chk("directed search done event", r[RFL_EV_SEARCH_DONE], 1'b1);

    $display("search: clear strobe byte requests nothing");
    wr_strb(RFL_REG_SEARCH, 32'h1, 4'b1110);
    step();
    chk("directed no pulse without strobe", ctl_search_start, 1'b0);
    rd_expect(RFL_REG_SEARCH, 0, "still idle");

    $display("search: start write in the cycle of the end");
    search_min = 300;
    search_max = 300;
    wr(RFL_REG_SEARCH, 32'h1);
    steps(5);
    strobe_at(cyc + 2, RFL_EV_SEARCH_DONE);
    wr(RFL_REG_SEARCH, 32'h1);
    chk("directed start aligned with the end", last_search_done, 1'b1);
    step();
    chk("directed no pulse at the end", ctl_search_start, 1'b0);
    rd_expect(RFL_REG_SEARCH, 0, "ended, write ignored");

    $display("search: soft reset ends a search without SEARCH_DONE");
    wr(RFL_REG_SEARCH, 32'h1);
    steps(10);
    wr(RFL_REG_EVENTS, 32'h3_FFFF);
    wr(RFL_REG_CTRL, 32'h1);
    wr_expect(RFL_REG_SEARCH, 32'h1, 0, "start during soft reset accepted");
    step();
    chk("directed no pulse during soft reset", ctl_search_start, 1'b0);
    rd_expect(RFL_REG_SEARCH, 0, "no search during soft reset");
    while (ctl_srst) step();
    steps(400);
    rd_expect(RFL_REG_SEARCH, 0, "idle after soft reset");
    rd(RFL_REG_EVENTS, r);
    chk("directed no done after soft reset", r[RFL_EV_SEARCH_DONE], 1'b0);

    $display("search: settings");
    rd_expect(RFL_REG_SEARCH_LEN, 61440, "SEARCH_LEN reset");
    rd_expect(RFL_REG_SEARCH_THRESH, 32'h0010_1800, "SEARCH_THRESH reset");
    rd_expect(RFL_REG_SEARCH_DET, 32'h4000, "SEARCH_DET reset");
    chk("directed len output", ctl_search_len, 24'd61440);
    chk("directed spacing output", ctl_search_spacing, 8'd16);
    chk("directed thresh output", ctl_search_thresh, 16'h1800);
    chk("directed det output", ctl_search_det, 16'h4000);
    wr(RFL_REG_SEARCH_LEN, 32'hFFFF_FFFF);
    wr(RFL_REG_SEARCH_THRESH, 32'hFFAB_CDEF);
    wr(RFL_REG_SEARCH_DET, 32'hFFFF_1234);
    rd_expect(RFL_REG_SEARCH_LEN, 32'h00FF_FFFF, "SEARCH_LEN width");
    rd_expect(RFL_REG_SEARCH_THRESH, 32'h00AB_CDEF, "SEARCH_THRESH fields");
    rd_expect(RFL_REG_SEARCH_DET, 32'h0000_1234, "SEARCH_DET width");
    chk("directed len written", ctl_search_len, 24'hFF_FFFF);
    chk("directed spacing written", ctl_search_spacing, 8'hAB);
    chk("directed thresh written", ctl_search_thresh, 16'hCDEF);
    chk("directed det written", ctl_search_det, 16'h1234);

    $display("search: random starts, ends and soft resets");
    search_min = 5;
    search_max = 200;
    repeat (200) begin
      case ($urandom_range(5, 0))
        0: wr_strb(RFL_REG_SEARCH, $urandom, 4'($urandom));
        1: wr(RFL_REG_SEARCH, 32'h1);
        2: rd(RFL_REG_SEARCH, r);
        3: if ($urandom_range(7, 0) == 0) wr(RFL_REG_CTRL, 32'h1);
        default: steps($urandom_range(100, 1));
      endcase
    end
    if (model.n_searches < 10) tb_check::fail("too few searches started");
  endtask

  // SSB path and tracking settings and results
  task automatic test_ssb_regs();
    bit [31:0] r;
    bit [15:0] offsets[4];
    result_rate = 0;
    step();
    pss_peak_valid = 0;
    pss_peak_time = 0;
    pss_peak_nid2 = 0;
    pss_peak_ffo = 0;
    pss_peak_metric = 0;
    ssb_res_detected = 0;
    ssb_res_nid = 0;
    ssb_res_index = 0;
    ssb_res_half = 0;
    ssb_res_hf_time = 0;
    ssb_res_rsrp = 0;
    ssb_res_sinr = 0;
    ssb_meas_valid = 0;
    ssb_meas_time = 0;
    ssb_meas_rsrp = 0;
    ssb_meas_sinr = 0;
    ssb_meas_count = 0;
    ssb_meas_skipped = 0;
    $display("ssb_regs: reset values");
    rd_expect(RFL_REG_SSB_CFG, 0, "SSB_CFG");
    rd_expect(RFL_REG_SSB_SERV, 0, "SSB_SERV");
    rd_expect(RFL_REG_SSB_SHARE, 0, "SSB_SHARE");
    rd_expect(RFL_REG_TRK_CTRL, 32'h0084_8400, "TRK_CTRL");
    rd_expect(RFL_REG_TRK_HOLD, 20, "TRK_HOLD");
    rd_expect(RFL_REG_TRK_TLIMIT, 1024, "TRK_TLIMIT");
    chk("directed kf_p reset", ctl_trk_kf_p, 4'd4);
    chk("directed kf_i reset", ctl_trk_kf_i, 4'd8);
    chk("directed kt_p reset", ctl_trk_kt_p, 4'd4);
    chk("directed kt_i reset", ctl_trk_kt_i, 4'd8);
    chk("directed enables reset", {ctl_trk_phase_en, ctl_trk_time_en, ctl_trk_freq_en}, 3'd0);
    chk("directed hold reset", ctl_trk_hold, 16'd20);
    chk("directed tlimit reset", ctl_trk_tlimit, 16'd1024);

    $display("ssb_regs: settings reach their outputs");
    wr(RFL_REG_SSB_CFG, 32'hFFFF_FFFF);
    rd_expect(RFL_REG_SSB_CFG, 32'hFFFF_000F, "SSB_CFG fields");
    wr(RFL_REG_SSB_CFG, 32'h8001_000B);
    step();
    chk("directed ssb mu", ctl_ssb_mu, 1'b1);
    chk("directed ssb case", ctl_ssb_case, 2'd1);
    chk("directed ssb l8", ctl_ssb_l8, 1'b1);
    chk("directed ssb shift", ctl_ssb_shift, 16'h8001);
    wr(RFL_REG_SSB_SERV, 32'hFFFF_FFFF);
    rd_expect(RFL_REG_SSB_SERV, 32'h807F_03FF, "SSB_SERV fields");
    wr(RFL_REG_SSB_SERV, 32'h8053_0155);
    step();
    chk("directed serv en", ctl_serv_en, 1'b1);
    chk("directed serv nid", ctl_serv_nid, 10'h155);
    chk("directed serv index", ctl_serv_index, 3'd3);
    chk("directed serv hf", ctl_serv_hf, 1'b0);
    chk("directed serv period", ctl_serv_period, 3'd5);
    wr(RFL_REG_SSB_SHARE, 32'hFFFF_FFF6);
    step();
    rd_expect(RFL_REG_SSB_SHARE, 32'h6, "SSB_SHARE width");
    chk("directed share", ctl_ssb_share, 4'd6);
    for (int j = 0; j < 4; j++) begin
      offsets[j] = 16'(-1000 + 700 * j);
      wr(RFL_REG_NBR_BASE + 12'(8 * j), {j[0], 21'h1F_FFFF, 10'(100 + j)});
      wr(RFL_REG_NBR_BASE + 12'(8 * j) + 12'h4, {16'hFFFF, offsets[j]});
    end
    step();
    for (int j = 0; j < 4; j++) begin
      rd_expect(RFL_REG_NBR_BASE + 12'(8 * j), {j[0], 21'd0, 10'(100 + j)},
                $sformatf("NBR%0d_CELL", j));
      rd_expect(RFL_REG_NBR_BASE + 12'(8 * j) + 12'h4, {16'd0, offsets[j]},
                $sformatf("NBR%0d_OFFSET", j));
      chk($sformatf("directed nbr %0d en", j), ctl_nbr_en[j], j[0]);
      chk($sformatf("directed nbr %0d nid", j), ctl_nbr_nid[10*j+:10], 10'(100 + j));
      chk($sformatf("directed nbr %0d offset", j), ctl_nbr_offset[16*j+:16], offsets[j]);
    end
    wr(RFL_REG_TRK_CTRL, 32'hFFFF_FFFF);
    rd_expect(RFL_REG_TRK_CTRL, 32'hFFFF_FF07, "TRK_CTRL fields");
    wr(RFL_REG_TRK_CTRL, 32'h0037_A905);
    step();
    chk("directed freq en", ctl_trk_freq_en, 1'b1);
    chk("directed time en", ctl_trk_time_en, 1'b0);
    chk("directed phase en", ctl_trk_phase_en, 1'b1);
    chk("directed kf_p", ctl_trk_kf_p, 4'h9);
    chk("directed kf_i", ctl_trk_kf_i, 4'hA);
    chk("directed kt_p", ctl_trk_kt_p, 4'h7);
    chk("directed kt_i", ctl_trk_kt_i, 4'h3);
    wr(RFL_REG_TRK_HOLD, 32'hABCD_0123);
    wr(RFL_REG_TRK_TLIMIT, 32'hABCD_4567);
    rd_expect(RFL_REG_TRK_HOLD, 32'h0123, "TRK_HOLD width");
    rd_expect(RFL_REG_TRK_TLIMIT, 32'h4567, "TRK_TLIMIT width");
    step();
    chk("directed hold", ctl_trk_hold, 16'h0123);
    chk("directed tlimit", ctl_trk_tlimit, 16'h4567);

    $display("ssb_regs: a peak before and after detection");
    pss_peak_valid = 4'b0100;
    pss_peak_time[64+:32] = 32'h1111_2222;
    pss_peak_nid2[4+:2] = 2'd2;
    pss_peak_ffo[64+:32] = 32'hFFFF_0001;
    pss_peak_metric[32+:16] = 16'hABCD;
    ssb_res_detected = 4'b0000;
    ssb_res_nid[20+:10] = 10'd677;
    ssb_res_index[6+:3] = 3'd5;
    ssb_res_half[2] = 1'b1;
    ssb_res_hf_time[64+:32] = 32'h3333_4444;
    ssb_res_rsrp[64+:32] = 32'h0001_2345;
    ssb_res_sinr[32+:16] = 16'h0456;
    rd_expect(RFL_REG_PEAK_BASE + 12'h40 + RFL_PEAK_TIME, 32'h1111_2222, "PEAK2_TIME");
    rd_expect(RFL_REG_PEAK_BASE + 12'h40 + RFL_PEAK_CELL, 32'h4000_0002, "PEAK2_CELL undetected");
    rd_expect(RFL_REG_PEAK_BASE + 12'h40 + RFL_PEAK_HF_TIME, 0, "PEAK2_HF_TIME undetected");
    rd_expect(RFL_REG_PEAK_BASE + 12'h40 + RFL_PEAK_FFO, 32'hFFFF_0001, "PEAK2_FFO");
    rd_expect(RFL_REG_PEAK_BASE + 12'h40 + RFL_PEAK_RSRP, 0, "PEAK2_RSRP undetected");
    rd_expect(RFL_REG_PEAK_BASE + 12'h40 + RFL_PEAK_SINR, 0, "PEAK2_SINR undetected");
    rd_expect(RFL_REG_PEAK_BASE + 12'h40 + RFL_PEAK_METRIC, 32'h0000_ABCD, "PEAK2_METRIC");
    rd_expect(RFL_REG_PEAK_BASE + 12'h20 + RFL_PEAK_CELL, 0, "PEAK1_CELL empty");
    ssb_res_detected = 4'b0100;
    rd_expect(RFL_REG_PEAK_BASE + 12'h40 + RFL_PEAK_CELL, 32'hC2A5_00D2, "PEAK2_CELL detected");
    rd_expect(RFL_REG_PEAK_BASE + 12'h40 + RFL_PEAK_HF_TIME, 32'h3333_4444, "PEAK2_HF_TIME");
    rd_expect(RFL_REG_PEAK_BASE + 12'h40 + RFL_PEAK_RSRP, 32'h0001_2345, "PEAK2_RSRP");
    rd_expect(RFL_REG_PEAK_BASE + 12'h40 + RFL_PEAK_SINR, 32'h0000_0456, "PEAK2_SINR");
    ssb_res_ffo[64+:32] = 32'h0000_0F0F;
    rd_expect(RFL_REG_PEAK_BASE + 12'h40 + RFL_PEAK_FFO, 32'h0000_0F0F, "PEAK2_FFO refined");
    wr_expect(RFL_REG_PEAK_BASE + 12'h40 + RFL_PEAK_TIME, 32'h0, 1, "PEAK2_TIME read only");
    rd_expect(RFL_REG_PEAK_BASE + 12'h40 + 12'h1C, 0, "hole after PEAK2_METRIC");

    $display("ssb_regs: measurement results");
    ssb_meas_valid = 5'b01000;
    ssb_meas_time[96+:32] = 32'h5555_6666;
    ssb_meas_rsrp[96+:32] = 32'h0000_7777;
    ssb_meas_sinr[48+:16] = 16'h0888;
    ssb_meas_count[48+:16] = 16'hBEEF;
    ssb_meas_skipped = 5'b01000;
    rd_expect(RFL_REG_MEAS_BASE + 12'h30 + RFL_MEAS_TIME, 32'h5555_6666, "MEAS3_TIME");
    rd_expect(RFL_REG_MEAS_BASE + 12'h30 + RFL_MEAS_RSRP, 32'h0000_7777, "MEAS3_RSRP");
    rd_expect(RFL_REG_MEAS_BASE + 12'h30 + RFL_MEAS_SINR, 32'h0000_0888, "MEAS3_SINR");
    rd_expect(RFL_REG_MEAS_BASE + 12'h30 + RFL_MEAS_STATUS, 32'h8001_BEEF, "MEAS3_STATUS");
    ssb_meas_valid = 5'b00000;
    rd_expect(RFL_REG_MEAS_BASE + 12'h30 + RFL_MEAS_STATUS, 32'h0001_BEEF, "MEAS3_STATUS skipped");
    wr_expect(RFL_REG_MEAS_BASE + 12'h40 + RFL_MEAS_STATUS, 32'h0, 1, "MEAS4_STATUS read only");
    rd_expect(RFL_REG_MEAS_BASE + 12'h50, 0, "hole after MEAS4");

    $display("ssb_regs: tracking results");
    trk_freq = 32'h8765_4321;
    trk_drift = 32'hFFFF_FFF0;
    trk_time = 32'h0000_0100;
    trk_tdrift = 32'h0001_0000;
    trk_hold = 1;
    trk_lost = 0;
    trk_unlock = 1;
    trk_locked = 0;
    trk_slips = 16'h0102;
    rd_expect(RFL_REG_TRK_FREQ, 32'h8765_4321, "TRK_FREQ");
    rd_expect(RFL_REG_TRK_DRIFT, 32'hFFFF_FFF0, "TRK_DRIFT");
    rd_expect(RFL_REG_TRK_TIME, 32'h0000_0100, "TRK_TIME");
    rd_expect(RFL_REG_TRK_TDRIFT, 32'h0001_0000, "TRK_TDRIFT");
    rd_expect(RFL_REG_TRK_STATE, 32'h0102_000A, "TRK_STATE");
    wr_expect(RFL_REG_TRK_STATE, 32'h0, 1, "TRK_STATE read only");
    rd_expect(RFL_REG_TRK_TLIMIT + 12'h4, 0, "hole at 0x30C");

    $display("ssb_regs: kept by the soft reset, cleared by the hardware reset");
    wr(RFL_REG_CTRL, 32'h1);
    while (ctl_srst) step();
    rd_expect(RFL_REG_SSB_SERV, 32'h8053_0155, "SSB_SERV after soft reset");
    rd_expect(RFL_REG_TRK_CTRL, 32'h0037_A905, "TRK_CTRL after soft reset");
    hw_reset(2);
    rd_expect(RFL_REG_SSB_SERV, 0, "SSB_SERV after reset");
    rd_expect(RFL_REG_TRK_CTRL, 32'h0084_8400, "TRK_CTRL after reset");
    rd_expect(RFL_REG_NBR_BASE + 12'h1C, 0, "NBR3_OFFSET after reset");

    $display("ssb_regs: random results");
    result_rate = 2;
    repeat (300) begin
      rd(12'h240 + 12'($urandom_range(31, 0) * 4), r);
      rd(12'h400 + 12'($urandom_range(19, 0) * 4), r);
      rd(12'h310 + 12'($urandom_range(4, 0) * 4), r);
    end
    result_rate = 8;
  endtask

  // The SSB path and tracking events
  task automatic test_events();
    bit [31:0] r;
    $display("events: each new event sets its sticky bit alone");
    wr(RFL_REG_IRQ_MASK, 0);
    wr(RFL_REG_EVENTS, 32'h3_FFFF);
    for (int b = RFL_EV_SEARCH_DONE; b <= RFL_EV_TIMING_UNLOCK; b++) begin
      strobe_at(cyc + 3, b);
      steps(5);
      rd_expect(RFL_REG_EVENTS, 32'(1) << b, $sformatf("event %0d set", b));
      chk($sformatf("directed event %0d masked", b), irq, 1'b0);
      wr(RFL_REG_IRQ_MASK, 32'(1) << b);
      step();
      chk($sformatf("directed event %0d irq", b), irq, 1'b1);
      wr(RFL_REG_IRQ_MASK, 32'h3_FFFF & ~(32'(1) << b));
      step();
      chk($sformatf("directed event %0d other mask", b), irq, 1'b0);
      wr(RFL_REG_IRQ_MASK, 32'h3_FFFF);
      rd_expect(RFL_REG_EVENTS, 32'(1) << b, $sformatf("event %0d sticky", b));
      wr(RFL_REG_EVENTS, 32'(1) << b);
      step();
      chk($sformatf("directed event %0d cleared irq", b), irq, 1'b0);
      rd_expect(RFL_REG_EVENTS, 0, $sformatf("event %0d cleared", b));
      wr(RFL_REG_IRQ_MASK, 0);
    end

    $display("events: event and clear in one cycle");
    for (int b = RFL_EV_SEARCH_DONE; b <= RFL_EV_TIMING_UNLOCK; b++) begin
      strobe_at(cyc + 2, b);
      wr(RFL_REG_EVENTS, 32'(1) << b);
      rd_expect(RFL_REG_EVENTS, 32'(1) << b, $sformatf("event %0d stays set", b));
      wr(RFL_REG_EVENTS, 32'(1) << b);
      rd_expect(RFL_REG_EVENTS, 0, $sformatf("event %0d cleared after", b));
    end

    $display("events: search done from a real search");
    search_min = 30;
    search_max = 30;
    wr(RFL_REG_SEARCH, 1);
    steps(40);
    rd(RFL_REG_EVENTS, r);
    chk("directed search done", r, 32'(1) << RFL_EV_SEARCH_DONE);
    wr(RFL_REG_EVENTS, 32'h3_FFFF);

    $display("events: random strobes, masks and clears");
    pulse_rate = 30;
    repeat (400) begin
      case ($urandom_range(4, 0))
        0: wr(RFL_REG_IRQ_MASK, $urandom);
        1: wr_strb(RFL_REG_EVENTS, $urandom, 4'($urandom));
        2: rd(RFL_REG_EVENTS, r);
        3: if ($urandom_range(3, 0) == 0) wr(RFL_REG_SEARCH, 1);
        default: steps($urandom_range(40, 1));
      endcase
    end
    pulse_rate = 0;
  endtask

  // Job end with the PBCH flag, in both orders
  task automatic pbch_job(bit [7:0] tag, int kind, output bit ctx);
    bit [9:0] f;
    bit [4:0] s;
    next_slot_pos(2, f, s);
    stage_job(tag, f, s, kind, 1);
    push_expect(0, "PBCH job");
    while (!(ctl_slot_job && dut_desc(ctl_slot_ctx)[RFL_D_TAG_LSB+:8] == tag)) step();
    ctx = ctl_slot_ctx;
  endtask

  task automatic test_pbch();
    bit c;
    bit [31:0] r;
    start_clean(0, 106);
    grid_go(10'd3, 5'd2);
    pbch_auto = 0;
    eq_auto = 0;
    pd_layers = 0;
    stage_pd(RFL_REG_PD_BASE, 106, 1);
    stage_pd(RFL_REG_ATT_BASE, 106, 1);

    $display("pbch: data output first, then the final PBCH packet");
    pbch_job(8'h31, 2, c);
    eq_at(cyc + 5, c, 0);
    steps(20);
    rd_expect(RFL_REG_STATUS, 0, "no status while the PBCH is out");
    chk("directed context held", ctl_ctx_valid[c], 1'b1);
    chk("directed nothing needed", ctl_slot_need, 14'd0);
    pbch_at(cyc + 3, c, PBCH_FINAL);
    steps(8);
    chk("directed context freed", ctl_ctx_valid[c], 1'b0);
    status_expect(8'h31, 0, "done after the PBCH");

    $display("pbch: equalizer end and drop ignored while the PBCH is out");
    pbch_job(8'h3C, 2, c);
    eq_at(cyc + 5, c, 0);
    steps(10);
    wr(RFL_REG_EVENTS, 32'h3_FFFF);
    eq_at(cyc + 3, c, 1);
    drop_sched_cycle.push_back(cyc + 6);
    drop_sched_ctx.push_back(c);
    steps(10);
    chk("directed no abort after the data end", ctl_ctx_abort[c], 1'b0);
    rd(RFL_REG_EVENTS, r);
    chk("directed no overrun after the data end", r[RFL_EV_REBUF_OVERRUN], 1'b0);
    rd_expect(RFL_REG_STATUS, 0, "still waiting for the PBCH");
    pbch_at(cyc + 2, c, PBCH_NONE);
    steps(8);
    status_expect(8'h3C, 0, "first data end kept");

    $display("pbch: final PBCH packet first, then the data output");
    pbch_job(8'h32, 2, c);
    pbch_at(cyc + 5, c, PBCH_FINAL);
    steps(20);
    rd_expect(RFL_REG_STATUS, 0, "no status while the data is out");
    chk("directed context held for data", ctl_ctx_valid[c], 1'b1);
    eq_at(cyc + 3, c, 0);
    steps(8);
    status_expect(8'h32, 0, "done after the data");

    $display("pbch: no PBCH output, before and after the data");
    pbch_job(8'h33, 2, c);
    eq_at(cyc + 5, c, 0);
    pbch_at(cyc + 30, c, PBCH_NONE);
    steps(25);
    rd_expect(RFL_REG_STATUS, 0, "waits for the PBCH end");
    steps(15);
    status_expect(8'h33, 0, "done after PBCH none");
    pbch_job(8'h34, 2, c);
    pbch_at(cyc + 5, c, PBCH_NONE);
    eq_at(cyc + 30, c, 1);
    steps(25);
    rd_expect(RFL_REG_STATUS, 0, "waits for the data");
    steps(15);
    status_expect(8'h34, 3, "aborted data after PBCH none");

    $display("pbch: both ends in one cycle");
    pbch_job(8'h35, 2, c);
    eq_at(cyc + 6, c, 0);
    pbch_at(cyc + 6, c, PBCH_FINAL);
    steps(12);
    status_expect(8'h35, 0, "both in one cycle");

    $display("pbch: PDCCH finals and other contexts do not count");
    pbch_job(8'h36, 2, c);
    eq_at(cyc + 4, c, 0);
    pbch_at(cyc + 10, c, PDCCH0_FINAL);
    pbch_at(cyc + 12, c, PDCCH1_FINAL);
    pbch_at(cyc + 14, !c, PBCH_FINAL);
    pbch_at(cyc + 16, !c, PBCH_NONE);
    steps(30);
    rd_expect(RFL_REG_STATUS, 0, "still waiting");
    pbch_at(cyc + 2, c, PBCH_FINAL);
    steps(8);
    status_expect(8'h36, 0, "done after its own PBCH");

    $display("pbch: job without PDSCH");
    pbch_job(8'h37, 0, c);
    align_slot_start(3);
    steps(10);
    rd_expect(RFL_REG_STATUS, 0, "boundary passed, PBCH out");
    chk("directed no-PDSCH context held", ctl_ctx_valid[c], 1'b1);
    pbch_at(cyc + 2, c, PBCH_FINAL);
    steps(8);
    status_expect(8'h37, 0, "no-PDSCH job done after PBCH");
    pbch_job(8'h38, 0, c);
    pbch_at(cyc + 3, c, PBCH_NONE);
    steps(10);
    rd_expect(RFL_REG_STATUS, 0, "PBCH done, waits for the boundary");
    align_slot_start(1);
    steps(8);
    status_expect(8'h38, 0, "no-PDSCH job done at the boundary");

    $display("pbch: attach missed while the PBCH is out");
    wr(RFL_REG_EVENTS, 32'h3_FFFF);
    pbch_job(8'h39, 1, c);
    align_sym_end(4, 1);
    steps(4);
    rd(RFL_REG_EVENTS, r);
    chk("directed attach missed event at the deadline", r[RFL_EV_ATTACH_MISSED], 1'b1);
    chk("directed expired context held", ctl_ctx_valid[c], 1'b1);
    chk("directed expired need", ctl_slot_need, 14'd0);
    wr_expect(RFL_REG_ATTACH, 32'h39, 1, "attach after the deadline");
    rd_expect(RFL_REG_STATUS, 0, "no status while the PBCH is out");
    pbch_at(cyc + 2, c, PBCH_NONE);
    steps(8);
    status_expect(8'h39, 4, "attach missed after PBCH");

    $display("pbch: aborted pending job waits for its PBCH");
    pbch_job(8'h3A, 1, c);
    drop_sched_cycle.push_back(cyc + 2);
    drop_sched_ctx.push_back(c);
    steps(10);
    chk("directed abort flag held", ctl_ctx_abort[c], 1'b1);
    rd_expect(RFL_REG_STATUS, 0, "aborted, PBCH out");
    pbch_at(cyc + 2, c, PBCH_FINAL);
    steps(8);
    status_expect(8'h3A, 3, "aborted after PBCH");

    $display("pbch: soft reset while the PBCH is out");
    pbch_job(8'h3B, 2, c);
    eq_at(cyc + 3, c, 0);
    steps(10);
    wr(RFL_REG_CTRL, 32'h1);
    while (ctl_srst) step();
    steps(10);
    rd_expect(RFL_REG_STATUS, 0, "no status after the soft reset");
    chk("directed contexts free", ctl_ctx_valid, 2'b00);

    $display("pbch: random orders");
    grid_go(10'd50, 5'd0);
    pbch_auto = 1;
    eq_auto = 1;
    pd_layers = -1;
    job_pbch_pct = 70;
    pulse_rate = 200;
    repeat (60) begin
      bit [9:0] f;
      bit [4:0] s;
      next_slot_pos($urandom_range(3, 1), f, s);
      stage_job(8'($urandom), f, s, $urandom_range(2, 0));
      wr(RFL_REG_JOB_PUSH, 0);
      if ($urandom_range(3, 0) == 0) begin
        steps($urandom_range(6 * sym_len, 1));
        if (ctl_slot_job && ctl_slot_need == 14'h3FFF) begin
          wr(RFL_REG_ATTACH, {24'd0, dut_desc(ctl_slot_ctx)[7:0]});
        end
      end
      steps($urandom_range(14 * sym_len, 10));
      status_drain();
    end
    pulse_rate = 0;
    job_pbch_pct = 0;
    steps(2000);
    if (model.n_pbch_wait == 0 || model.n_pbch_first == 0) begin
      tb_check::fail("PBCH run did not reach both orders");
    end
  endtask

  // Descriptor checks with two layers
  task automatic test_two_layers();
    bit [9:0] f;
    bit [4:0] s;
    bit [31:0] dmrs;
    bit [RFL_D_W-1:0] d;
    int faults[$] = '{PD_PORT1_MAX, PD_PORT1_GROUP, PD_PORT1_SAME, PD_PORT0_MAX, PD_PORT0_GROUP,
                      PD_CDM_ZERO, PD_CDM3_TYPE1, PD_PRG, PD_RBG_LOW, PD_RBG_HIGH, PD_ALLOC_EMPTY,
                      PD_ALLOC_ABOVE, PD_PDSYM_EMPTY, PD_DMSYM_EMPTY, PD_DMSYM_OUTSIDE};
    start_clean(0, 100);
    sym_len = 400;
    grid_go(10'd60, 5'd0);
    pd_layers = 1;

    $display("two_layers: valid two-layer parts are queued and started");
    repeat (6) begin
      stage_pd(RFL_REG_PD_BASE, 100, 1);
      rd(RFL_REG_PD_BASE + RFL_PD_DMRS, dmrs);
      chk("directed two layers staged", dmrs[RFL_PDD_LAYERS], 1'b1);
      next_slot_pos(2, f, s);
      stage_job(8'hA0, f, s, 2);
      push_expect(0, "valid two layers");
      while (!ctl_slot_job) step();
      d = dut_desc(ctl_slot_ctx);
      chk("directed context layers", d[RFL_D_LAYERS_BIT], 1'b1);
      chk("directed context port 0", d[RFL_D_PORT0_LSB+:3], dmrs[RFL_PDD_PORT0_LSB+:3]);
      chk("directed context port 1", d[RFL_D_PORT1_LSB+:3], dmrs[RFL_PDD_PORT1_LSB+:3]);
      steps(14 * sym_len);
      status_drain();
    end

    $display("two_layers: each invalid case refused at push");
    repeat (3) begin
      foreach (faults[i]) begin
        stage_pd_fault(RFL_REG_PD_BASE, 100, faults[i]);
        next_slot_pos(4, f, s);
        stage_job(8'hB0 + 8'(i), f, s, 2);
        push_expect(1, $sformatf("two-layer fault %0d at push", faults[i]));
      end
    end
    rd(RFL_REG_STATE, dmrs);
    chk("directed nothing queued", dmrs[4:2], 3'd0);

    $display("two_layers: each invalid case refused at attach");
    repeat (2) begin
      next_slot_pos(2, f, s);
      stage_job(8'hC5, f, s, 1);
      push_expect(0, "pending job");
      while (!(ctl_slot_job && ctl_slot_need == 14'h3FFF)) step();
      foreach (faults[i]) begin
        stage_pd_fault(RFL_REG_ATT_BASE, 100, faults[i]);
        wr_expect(RFL_REG_ATTACH, 32'hC5, 1, $sformatf("two-layer fault %0d at attach", faults[i]));
      end
      stage_pd(RFL_REG_ATT_BASE, 100, 1);
      rd(RFL_REG_ATT_BASE + RFL_PD_DMRS, dmrs);
      chk("directed in time for the attach", g_sym < 4, 1'b1);
      wr_expect(RFL_REG_ATTACH, 32'hC5, 0, "valid two-layer attach");
      steps(2);
      d = dut_desc(ctl_slot_ctx);
      chk("directed attached layers", d[RFL_D_LAYERS_BIT], 1'b1);
      chk("directed attached port 1", d[RFL_D_PORT1_LSB+:3], dmrs[RFL_PDD_PORT1_LSB+:3]);
      steps(14 * sym_len);
      status_drain();
    end
    pd_layers = -1;
    sym_len = 20;
  endtask

  // Job with PDCCH output, staged with valid CORESETs
  task automatic pdcch_job(bit [7:0] tag, int kind, bit [1:0] pdcch, bit pbch,
                           output bit ctx);
    bit [9:0] f;
    bit [4:0] s;
    next_slot_pos(2, f, s);
    stage_job(tag, f, s, kind, pbch, pdcch);
    push_expect(0, "PDCCH job");
    while (!(ctl_slot_job && dut_desc(ctl_slot_ctx)[RFL_D_TAG_LSB+:8] == tag)) step();
    ctx = ctl_slot_ctx;
  endtask

  task automatic status_expect_keep(bit [7:0] tag, int code, string what);
    bit [31:0] r;
    rd(RFL_REG_STATUS, r);
    chk({"directed status valid ", what}, r[31], 1'b1);
    chk({"directed status tag ", what}, r[7:0], tag);
    chk({"directed status code ", what}, r[11:8], 4'(code));
  endtask

  task automatic beats_expect(bit [31:0] exp, string what);
    rd_expect(RFL_REG_STATUS_BEATS, exp, what);
  endtask

  task automatic test_pdcch();
    bit c;
    bit [31:0] r;
    bit [13:0] syms;
    bit [9:0] f;
    bit [4:0] s;
    start_clean(0, 52);
    grid_go(10'd7, 5'd1);
    pbch_auto = 0;
    pdcch_auto = 0;
    pdc_beats_auto = 0;
    eq_auto = 0;
    pd_layers = 0;
    stage_pd(RFL_REG_PD_BASE, 52, 1);
    stage_pd(RFL_REG_ATT_BASE, 52, 1);

    $display("pdcch: descriptor checks");
    next_slot_pos(3, f, s);
    stage_job(8'h40, f, s, 2);
    wr(RFL_REG_JOB_FLAGS, 32'h9);
    wr(RFL_REG_JOB_CORESET0, {2'd0, 14'h0003, 1'b0, 7'd0, 1'b0, 7'd4});
    push_expect(1, "CORESET 0 with NRB 0");
    wr(RFL_REG_JOB_CORESET0, {2'd0, 14'h0000, 1'b0, 7'd6, 1'b0, 7'd4});
    push_expect(1, "CORESET 0 without symbols");
    wr(RFL_REG_JOB_CORESET0, {2'd0, 14'h0001, 1'b0, 7'd49, 1'b0, 7'd4});
    push_expect(1, "CORESET 0 one RB past the carrier");
    wr(RFL_REG_JOB_CORESET0, {2'd0, 14'h0001, 1'b0, 7'd48, 1'b0, 7'd4});
    push_expect(0, "CORESET 0 up to the carrier edge");
    wr(RFL_REG_JOB_FLAGS, 32'h11);
    wr(RFL_REG_JOB_CORESET1, {2'd0, 14'h0006, 1'b0, 7'd127, 1'b0, 7'd127});
    push_expect(1, "CORESET 1 far past the carrier");
    wr(RFL_REG_JOB_FLAGS, 32'h1);
    push_expect(0, "bad CORESET 1 without its flag");
    wr(RFL_REG_JOB_FLAGS, 32'h10);
    wr(RFL_REG_JOB_CORESET1, {2'd0, 14'h2000, 1'b0, 7'd1, 1'b0, 7'd51});
    push_expect(0, "PDCCH-only job, last RB");
    wr(RFL_REG_JOB_CS1_PDCCH, 32'hFFFF_FFFF);
    rd_expect(RFL_REG_JOB_CS1_PDCCH, 32'h0013_FFFF, "JOB_CS1_PDCCH fields");
    rd_expect(RFL_REG_JOB_FLAGS, 32'h10, "JOB_FLAGS with PDCCH1");
    eq_auto = 1;
    pdcch_auto = 1;
    while (ctl_ctx_valid != 0 || model.fifo.size() != 0) begin
      steps(50);
      status_drain();
    end
    eq_auto = 0;
    pdcch_auto = 0;
    steps(20);
    status_drain();

    $display("pdcch: data output first, then the final PDCCH packet");
    pdc_cs_beats = {16'd900, 16'd1234};
    pdcch_job(8'h41, 2, 2'b01, 0, c);
    syms = dut_desc(c)[RFL_D_CS0_SYM_LSB+:14];
    chk("directed need has CORESET 0", ctl_slot_need & syms, syms);
    eq_at(cyc + 5, c, 0);
    steps(20);
    rd_expect(RFL_REG_STATUS, 0, "no status while the PDCCH is out");
    chk("directed context held", ctl_ctx_valid[c], 1'b1);
    chk("directed CORESET symbols still needed", ctl_slot_need, syms);
    pdc_cs_beats[16*c+:16] = 16'd4321;
    pbch_at(cyc + 3, c, PDCCH0_FINAL);
    steps(8);
    chk("directed context freed", ctl_ctx_valid[c], 1'b0);
    status_expect_keep(8'h41, 0, "done after the PDCCH");
    rd(RFL_REG_STATUS_BEATS, r);
    chk("directed control-stream beats", r[31:16], 16'd4321);
    wr(RFL_REG_STATUS_POP, 0);

    $display("pdcch: final packet of kind 1 first, then the data output");
    pdcch_job(8'h42, 2, 2'b11, 0, c);
    syms = dut_desc(c)[RFL_D_CS0_SYM_LSB+:14] | dut_desc(c)[RFL_D_CS1_SYM_LSB+:14];
    chk("directed need has both CORESETs", ctl_slot_need & syms, syms);
    pbch_at(cyc + 5, c, PDCCH1_FINAL);
    steps(20);
    chk("directed PDCCH symbols released", ctl_slot_need,
        dut_desc(c)[RFL_D_PDSYM_LSB+:14] | dut_desc(c)[RFL_D_DMSYM_LSB+:14]);
    rd_expect(RFL_REG_STATUS, 0, "no status while the data is out");
    eq_at(cyc + 3, c, 0);
    steps(8);
    status_expect(8'h42, 0, "done after the data");

    $display("pdcch: PBCH finals, other contexts and PDCCH none without abort");
    pdcch_job(8'h43, 2, 2'b10, 0, c);
    eq_at(cyc + 4, c, 0);
    pbch_at(cyc + 10, c, PBCH_FINAL);
    pbch_at(cyc + 12, !c, PDCCH0_FINAL);
    pbch_at(cyc + 14, !c, PDCCH_NONE);
    pbch_at(cyc + 16, c, PBCH_NONE);
    steps(30);
    rd_expect(RFL_REG_STATUS, 0, "still waiting for its PDCCH");
    pbch_at(cyc + 2, c, PDCCH_NONE);
    steps(8);
    status_expect(8'h43, 0, "done after its PDCCH end");

    $display("pdcch: PDCCH and PBCH both, three ends");
    pdcch_job(8'h44, 2, 2'b01, 1, c);
    eq_at(cyc + 4, c, 0);
    pbch_at(cyc + 9, c, PDCCH0_FINAL);
    steps(20);
    rd_expect(RFL_REG_STATUS, 0, "waits for the PBCH");
    pbch_at(cyc + 2, c, PBCH_FINAL);
    steps(8);
    status_expect(8'h44, 0, "done after data, PDCCH and PBCH");
    pdcch_job(8'h45, 2, 2'b01, 1, c);
    pbch_at(cyc + 4, c, PBCH_NONE);
    eq_at(cyc + 9, c, 0);
    steps(20);
    rd_expect(RFL_REG_STATUS, 0, "waits for the PDCCH");
    pbch_at(cyc + 2, c, PDCCH0_FINAL);
    pbch_at(cyc + 2, !c, PBCH_FINAL);
    steps(8);
    status_expect(8'h45, 0, "done after the PDCCH, PBCH first");
    pdcch_job(8'h46, 2, 2'b10, 1, c);
    pbch_at(cyc + 6, c, PBCH_FINAL);
    pbch_at(cyc + 6, c, PDCCH_NONE);
    eq_at(cyc + 6, c, 0);
    steps(12);
    status_expect(8'h46, 0, "three ends in one cycle");

    $display("pdcch: job without PDSCH");
    pdcch_job(8'h47, 0, 2'b01, 0, c);
    syms = dut_desc(c)[RFL_D_CS0_SYM_LSB+:14];
    chk("directed PDCCH-only need", ctl_slot_need, syms);
    align_slot_start(2);
    steps(10);
    rd_expect(RFL_REG_STATUS, 0, "boundary passed, PDCCH out");
    chk("directed PDCCH-only context held", ctl_ctx_valid[c], 1'b1);
    pdc_cs_beats[16*c+:16] = 16'd77;
    pbch_at(cyc + 2, c, PDCCH0_FINAL);
    steps(8);
    status_expect_keep(8'h47, 0, "PDCCH-only job done");
    beats_expect({16'd77, 16'd0}, "PDCCH-only beats");
    wr(RFL_REG_STATUS_POP, 0);
    pdcch_job(8'h48, 0, 2'b10, 0, c);
    pbch_at(cyc + 3, c, PDCCH1_FINAL);
    steps(10);
    chk("directed need empty after the PDCCH", ctl_slot_need, 14'd0);
    rd_expect(RFL_REG_STATUS, 0, "PDCCH done, waits for the boundary");
    align_slot_start(1);
    steps(8);
    status_expect(8'h48, 0, "PDCCH-only job done at the boundary");

    $display("pdcch: attach missed while the PDCCH is out");
    wr(RFL_REG_EVENTS, 32'h3_FFFF);
    pdcch_job(8'h49, 1, 2'b01, 0, c);
    syms = dut_desc(c)[RFL_D_CS0_SYM_LSB+:14];
    align_sym_end(4, 1);
    steps(4);
    rd(RFL_REG_EVENTS, r);
    chk("directed attach missed event", r[RFL_EV_ATTACH_MISSED], 1'b1);
    chk("directed expired context held", ctl_ctx_valid[c], 1'b1);
    chk("directed expired need keeps the CORESET", ctl_slot_need, syms);
    pbch_at(cyc + 2, c, PDCCH0_FINAL);
    steps(8);
    status_expect(8'h49, 4, "attach missed after the PDCCH");

    $display("pdcch: drop after the data output ended");
    pdc_cs_beats[16*c+:16] = 16'd9;
    pdcch_job(8'h4A, 2, 2'b01, 0, c);
    eq_at(cyc + 3, c, 0);
    steps(10);
    wr(RFL_REG_EVENTS, 32'h3_FFFF);
    drop_sched_cycle.push_back(cyc + 2);
    drop_sched_ctx.push_back(c);
    steps(8);
    chk("directed late abort", ctl_ctx_abort[c], 1'b1);
    chk("directed nothing needed after the abort", ctl_slot_need, 14'd0);
    rd(RFL_REG_EVENTS, r);
    chk("directed overrun on the late drop", r[RFL_EV_REBUF_OVERRUN], 1'b1);
    rd_expect(RFL_REG_STATUS, 0, "aborted, PDCCH closing");
    pbch_at(cyc + 2, c, PDCCH_NONE);
    steps(8);
    status_expect(8'h4A, 3, "aborted after the data end");

    $display("pdcch: drop in the cycle of the data end");
    pdcch_job(8'h4B, 2, 2'b10, 0, c);
    eq_at(cyc + 4, c, 0);
    drop_sched_cycle.push_back(cyc + 4);
    drop_sched_ctx.push_back(c);
    steps(10);
    chk("directed abort with the data end", ctl_ctx_abort[c], 1'b1);
    pbch_at(cyc + 2, c, PDCCH1_FINAL);
    steps(8);
    status_expect(8'h4B, 3, "aborted in the data end cycle");

    $display("pdcch: aborted pending job");
    pdcch_job(8'h4C, 1, 2'b01, 0, c);
    drop_sched_cycle.push_back(cyc + 2);
    drop_sched_ctx.push_back(c);
    steps(10);
    chk("directed abort flag held", ctl_ctx_abort[c], 1'b1);
    rd_expect(RFL_REG_STATUS, 0, "aborted, PDCCH out");
    pbch_at(cyc + 2, c, PDCCH0_FINAL);
    steps(8);
    status_expect(8'h4C, 3, "aborted pending after the PDCCH");

    $display("pdcch: soft reset while the PDCCH is out");
    pdcch_job(8'h4D, 2, 2'b11, 0, c);
    eq_at(cyc + 3, c, 0);
    steps(10);
    wr(RFL_REG_CTRL, 32'h1);
    while (ctl_srst) step();
    steps(10);
    rd_expect(RFL_REG_STATUS, 0, "no status after the soft reset");
    chk("directed contexts free", ctl_ctx_valid, 2'b00);

    $display("pdcch: random orders");
    grid_go(10'd60, 5'd0);
    pbch_auto = 1;
    pdcch_auto = 1;
    pdc_beats_auto = 1;
    eq_auto = 1;
    pd_layers = -1;
    job_pbch_pct = 30;
    job_pdcch_pct = 50;
    pulse_rate = 300;
    drop_rate = 3000;
    repeat (60) begin
      next_slot_pos($urandom_range(3, 1), f, s);
      stage_job(8'($urandom), f, s, $urandom_range(2, 0));
      wr(RFL_REG_JOB_PUSH, 0);
      if ($urandom_range(3, 0) == 0) begin
        steps($urandom_range(6 * sym_len, 1));
        if (ctl_slot_job && ctl_slot_need == 14'h3FFF) begin
          wr(RFL_REG_ATTACH, {24'd0, dut_desc(ctl_slot_ctx)[7:0]});
        end
      end
      steps($urandom_range(14 * sym_len, 10));
      status_drain();
    end
    pulse_rate = 0;
    drop_rate = 0;
    job_pbch_pct = 0;
    job_pdcch_pct = 0;
    steps(3000);
    if (model.n_pdcch_wait == 0 || model.n_pdcch_late_abort == 0) begin
      tb_check::fail("PDCCH run did not reach a PDCCH wait and a late abort");
    end
  endtask

  // Status codes of the interface specification, section Job end and status
  localparam int STATUS_ABORTED = 3;
  localparam int STATUS_ATTACH_MISSED = 4;

  // Pending job with PBCH or PDCCH0 output that becomes the slot's job
  task automatic expiry_job(bit [7:0] tag, bit pdcch, output bit ctx);
    if (pdcch) pdcch_job(tag, 1, 2'b01, 0, ctx);
    else pbch_job(tag, 1, ctx);
    pdc_cs_beats[16*ctx+:16] = {8'h0C, tag};
  endtask

  task automatic wait_cycle(longint when);
    while (cyc < when) step();
  endtask

  task automatic expiry_status(bit [7:0] tag, bit pdcch, int code, string what);
    steps(8);
    status_expect_keep(tag, code, what);
    beats_expect({pdcch ? {8'h0C, tag} : 16'd0, 16'd0}, {"beats ", what});
    wr(RFL_REG_STATUS_POP, 0);
  endtask

  // Expired pending PDSCH against the output end, the slot start, an abort
  // and a soft reset
  task automatic test_expiry_end();
    bit c;
    bit [7:0] tag;
    int kind;
    longint boundary;
    longint deadline;
    string what;
    string output_name;
    start_clean(0, 106);
    grid_go(10'd9, 5'd4);
    pbch_auto = 0;
    pdcch_auto = 0;
    pdc_beats_auto = 0;
    eq_auto = 0;
    pd_layers = 0;
    stage_pd(RFL_REG_PD_BASE, 106, 1);
    stage_pd(RFL_REG_ATT_BASE, 106, 1);

    for (int pdcch = 0; pdcch < 2; pdcch++) begin
      kind = pdcch ? PDCCH0_FINAL : PBCH_FINAL;
      output_name = pdcch ? "PDCCH" : "PBCH";

      // Output end one cycle before, in and after the next slot start
      for (int offset = -1; offset <= 1; offset++) begin
        tag = 8'(8'h60 + 4 * pdcch + offset + 1);
        what = $sformatf("%s end %0d cycles from the slot start", output_name, offset);
        $display("expiry_end: %s", what);
        expiry_job(tag, pdcch[0], c);
        align_sym_end(4, 1);
        steps(3);
        chk("directed context kept after the expiry", ctl_ctx_valid[c], 1'b1);
        boundary = cyc + g_to_slot_start();
        pbch_at(boundary + offset, c, kind);
        wait_cycle(boundary);
        chk({"directed slot start planned, ", what}, sym_slot_start, 1'b1);
        expiry_status(tag, pdcch[0], STATUS_ATTACH_MISSED, what);
      end

      // Output end in the expiry cycle
      tag = 8'(8'h63 + 4 * pdcch);
      what = {output_name, " end in the expiry cycle"};
      $display("expiry_end: %s", what);
      expiry_job(tag, pdcch[0], c);
      align_sym_end(4, 3);
      deadline = cyc + g_to_sym_end(4);
      pbch_at(deadline, c, kind);
      wait_cycle(deadline);
      chk({"directed deadline planned, ", what}, sym_sym_end && sym_end_sym == 4, 1'b1);
      expiry_status(tag, pdcch[0], STATUS_ATTACH_MISSED, what);
    end

    what = "abort before the deadline, PBCH end in the expiry cycle";
    $display("expiry_end: %s", what);
    expiry_job(8'h68, 0, c);
    drop_sched_cycle.push_back(cyc + 2);
    drop_sched_ctx.push_back(c);
    steps(6);
    chk("directed pending job aborted", ctl_ctx_abort[c], 1'b1);
    align_sym_end(4, 3);
    deadline = cyc + g_to_sym_end(4);
    pbch_at(deadline, c, PBCH_FINAL);
    wait_cycle(deadline);
    chk({"directed deadline planned, ", what}, sym_sym_end && sym_end_sym == 4, 1'b1);
    expiry_status(8'h68, 0, STATUS_ABORTED, what);

    what = "abort after the expiry, PDCCH end at the slot start";
    $display("expiry_end: %s", what);
    expiry_job(8'h69, 1, c);
    align_sym_end(4, 1);
    steps(3);
    drop_sched_cycle.push_back(cyc + 2);
    drop_sched_ctx.push_back(c);
    steps(6);
    chk("directed expired job aborted", ctl_ctx_abort[c], 1'b1);
    boundary = cyc + g_to_slot_start();
    pbch_at(boundary, c, PDCCH_NONE);
    wait_cycle(boundary);
    chk({"directed slot start planned, ", what}, sym_slot_start, 1'b1);
    expiry_status(8'h69, 1, STATUS_ABORTED, what);

    what = "drop in the expiry cycle while the PDCCH is out";
    $display("expiry_end: %s", what);
    expiry_job(8'h6A, 1, c);
    align_sym_end(4, 3);
    deadline = cyc + g_to_sym_end(4);
    drop_sched_cycle.push_back(deadline);
    drop_sched_ctx.push_back(c);
    pbch_at(deadline + 6, c, PDCCH0_FINAL);
    wait_cycle(deadline + 1);
    chk("directed abort with the expiry", ctl_ctx_abort[c], 1'b1);
    expiry_status(8'h6A, 1, STATUS_ABORTED, what);

    what = "PBCH end in the first cycle of a soft reset after the expiry";
    $display("expiry_end: %s", what);
    expiry_job(8'h6B, 0, c);
    align_sym_end(4, 1);
    steps(3);
    wr(RFL_REG_CTRL, 32'h1);
    pbch_at(cyc + 1, c, PBCH_FINAL);
    step();
    chk("directed soft reset in the PBCH end cycle", ctl_srst, 1'b1);
    while (ctl_srst) step();
    steps(10);
    rd_expect(RFL_REG_STATUS, 0, "no status after the soft reset");
    chk("directed contexts free after the soft reset", ctl_ctx_valid, 2'b00);
  endtask

  // Complete a transfer lead cycles before the slot start, the cycle in which
  // POSITION moves to the new slot
  task automatic xfer_before_slot(bit write, bit [11:0] addr, bit [31:0] data, int lead,
                                  output bit [31:0] rdata);
    bit e;
    while (g_to_slot_start() != lead + 2) step();
    apb_xfer(write, addr, data, 4'hF, rdata, e);
    while (slot_start_cyc < last_done_cyc) step();
    chk($sformatf("directed transfer %0d cycles before the slot start", lead),
        slot_start_cyc - last_done_cyc, lead);
  endtask

  // Commit early in a slot, at a subframe boundary when asked
  task automatic commit_early(bit subframe);
    while (g_to_slot_start() <= 3 * sym_len || (subframe && !g_next_subframe())) step();
    wr(RFL_REG_CTRL, 32'h2);
  endtask

  task automatic settle_mu(bit mu);
    bit [31:0] act;
    while (ctl_commit_req || ctl_carrier_req) step();
    rd(RFL_REG_CARRIER_ACT, act);
    if (act[0] == mu) return;
    wr(RFL_REG_CARRIER, {4'd0, 12'd9, 1'b0, 7'(mu ? 50 : 100), 7'd0, mu});
    commit_early(1);
    while (ctl_carrier_req) step();
  endtask

  // CARRIER write with a new MU against the copy at a subframe boundary
  task automatic race_carrier(int lead);
    bit [31:0] act_old, staged, raced, r;
    bit mu_old, mu_exp, taken;
    int next_slot, slot_exp, job_slot;
    bit [9:0] frame_exp, job_frame;
    bit [7:0] tag;

    while (ctl_commit_req || ctl_carrier_req) step();
    status_drain();
    rd(RFL_REG_CARRIER_ACT, act_old);
    mu_old = act_old[0];
    staged = {4'd0, 12'(100 + lead), 1'b0, 7'(mu_old ? 33 : 77), 7'd0, mu_old};
    raced = {4'd0, 12'(200 + lead), 1'b0, 7'(mu_old ? 88 : 44), 7'd0, !mu_old};
    wr(RFL_REG_CARRIER, staged);
    commit_early(1);

    // Expect the slot number from the numerology the rule picks
    taken = lead >= 2;
    mu_exp = taken ? !mu_old : mu_old;
    next_slot = int'(g_slot) + 1;
    frame_exp = g_frame;
    if (next_slot >= g_slots(mu_old)) begin
      next_slot = 0;
      frame_exp = frame_exp + 1'b1;
    end
    slot_exp = (next_slot >> mu_old) << mu_exp;

    xfer_before_slot(1, RFL_REG_CARRIER, raced, lead, r);
    rd_expect(RFL_REG_CARRIER_ACT, taken ? raced : staged,
              $sformatf("CARRIER_ACT after a write %0d cycles before the slot start", lead));
    rd(RFL_REG_POSITION, r);
    chk($sformatf("directed slot after a CARRIER write %0d cycles before the slot start", lead),
        r[4:0], 5'(slot_exp));
    chk("directed frame after the carrier take", r[25:16], frame_exp);

    // Check that a job for the next slot in that numbering starts and ends
    job_slot = slot_exp + 1;
    job_frame = frame_exp;
    if (job_slot >= g_slots(mu_exp)) begin
      job_slot = 0;
      job_frame = job_frame + 1'b1;
    end
    tag = 8'hA0 + 8'(lead * 2) + 8'(mu_old);
    stage_job(tag, job_frame, 5'(job_slot), 0);
    push_expect(0, "job after the carrier take");
    steps(2 * 14 * sym_len + 20);
    status_expect(tag, 0, "job after the carrier take");
  endtask

  // WINDOW write against the copy at a slot boundary
  task automatic race_window(int lead);
    bit [31:0] act_old, staged, raced, r;

    while (ctl_commit_req || ctl_carrier_req) step();
    rd(RFL_REG_CARRIER_ACT, r);
    wr(RFL_REG_CARRIER, r);
    rd(RFL_REG_WINDOW_ACT, act_old);
    staged = (act_old + 11) % 65;
    raced = (staged + 23) % 65;
    wr(RFL_REG_WINDOW, staged);
    commit_early(0);
    xfer_before_slot(1, RFL_REG_WINDOW, raced, lead, r);
    rd_expect(RFL_REG_WINDOW_ACT, lead >= 2 ? raced : staged,
              $sformatf("WINDOW_ACT after a write %0d cycles before the slot start", lead));
  endtask

  // CARRIER_ACT and WINDOW_ACT read around the copy
  task automatic race_read(bit [11:0] addr, int lead);
    bit [31:0] carrier_old, window_old, carrier_new, window_new, r;

    while (ctl_commit_req || ctl_carrier_req) step();
    rd(RFL_REG_CARRIER_ACT, carrier_old);
    rd(RFL_REG_WINDOW_ACT, window_old);
    carrier_new = {4'd0, 12'd300, 1'b0, 7'(carrier_old[0] ? 99 : 22), 7'd0, !carrier_old[0]};
    window_new = (window_old + 5) % 65;
    wr(RFL_REG_CARRIER, carrier_new);
    wr(RFL_REG_WINDOW, window_new);
    commit_early(1);
    xfer_before_slot(0, addr, 0, lead, r);
    if (addr == RFL_REG_CARRIER_ACT) begin
      chk($sformatf("directed CARRIER_ACT read %0d cycles before the slot start", lead), r,
          lead == 0 ? carrier_new : carrier_old);
    end else begin
      chk($sformatf("directed WINDOW_ACT read %0d cycles before the slot start", lead), r,
          lead == 0 ? window_new : window_old);
    end
  endtask

  task automatic test_bank_race();
    start_clean(0, 106);
    grid_go(10'd1023, 5'd6);
    for (int lead = 3; lead >= 0; lead--) begin
      for (int mu = 0; mu < 2; mu++) begin
        $display("bank_race: CARRIER from MU %0d, write %0d cycles before the slot start", mu, lead);
        settle_mu(1'(mu));
        race_carrier(lead);
      end
      $display("bank_race: WINDOW write %0d cycles before the slot start", lead);
      race_window(lead);
    end
    for (int lead = 1; lead >= 0; lead--) begin
      $display("bank_race: active bank read %0d cycles before the slot start", lead);
      race_read(RFL_REG_CARRIER_ACT, lead);
      race_read(RFL_REG_WINDOW_ACT, lead);
    end
  endtask
