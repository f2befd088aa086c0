// Data-stream and status scoreboard

class rfl_sinr_meter;
  string name;
  real signal = 0.0;
  real error = 0.0;
  longint unsigned count = 0;

  function new(string name);
    this.name = name;
  endfunction

  function void add(real tx_re, real tx_im, real rx_re, real rx_im);
    signal += tx_re * tx_re + tx_im * tx_im;
    error += (rx_re - tx_re) ** 2 + (rx_im - tx_im) ** 2;
    count++;
  endfunction

  function real db();
    if (count == 0 || error <= 0.0) return 999.0;
    return 10.0 * $log10(signal / error);
  endfunction
endclass

class rfl_scoreboard extends rfl_beat_listener;
  rfl_tb_job jobs[int];
  rfl_tb_job by_push[$];
  rfl_tb_job open_job;
  int last_packet_push = -1;

  // Sources of expected values, set by the environment
  rfl_ref_rx refs[int];
  longint ref_pushed[int];
  rfl_wiener wiener;
  rfl_transceiver tx;

  // Figures
  rfl_sinr_meter dut_sinr;
  rfl_sinr_meter model_sinr;
  rfl_demapper dut_demap;
  rfl_demapper model_demap;
  int jobs_checked = 0;
  longint unsigned beats_checked = 0;
  longint unsigned value_errors = 0;
  int stray_beats = 0;
  bit quiet_values = 0;
  bit reset_cut = 0;
  int shift[14];

  // Where the loops run, the records carry a residual phase and timing that
  // the model cannot know. Per symbol the common phase and the subcarrier
  // ramp between the block's values and the model's are then fitted, held to
  // these limits and removed before the bounds apply.
  bit fit_records = 0;
  real fit_phase_rad = 0.0;
  real fit_phase_per_symbol = 0.0;
  real fit_time_pairs = 0.0;
  real fit_phase_seen = 0.0;
  real fit_time_seen = 0.0;
  int fit_errors = 0;

  // Common phase per symbol that a test predicts for a job's tag, in turns:
  // the residual phase that the loop left against the DMRS symbol, less the
  // records' Phi. A predicted symbol is held to fit_phase_rad around it.
  // Likewise the ramp in sample pairs that the block's window timings leave
  // against the grid's true move between the symbol's window and its DMRS
  // symbol's. It is held to fit_time_predicted, which covers the rounding
  // of the two records and the noise of the fit, plus the symbol's
  // time_spread, the part of the prediction that the test cannot know.
  real phase_expected[int][14];
  real time_expected[int][14];
  real time_spread[int][14];
  real fit_time_predicted = 0.02;
  int phase_predicted = 0;

  // Every compared beat goes to this file with +BEAT_DUMP=<path>, for diagnosis
  int dump_fd = 0;

  function new();
    string path;
    dut_sinr = new("block");
    model_sinr = new("model");
    dut_demap = new();
    model_demap = new();
    if ($value$plusargs("BEAT_DUMP=%s", path)) begin
      dump_fd = $fopen(path, "w");
      if (dump_fd == 0) rfl_log::error($sformatf("cannot write %s", path));
    end
  endfunction

  function void add_job(rfl_tb_job j);
    if (jobs.exists(int'(j.job.tag)) && jobs[int'(j.job.tag)].state != JOB_FLUSHED &&
        !jobs[int'(j.job.tag)].checked)
      rfl_log::error($sformatf("testbench: tag %0d reused while its job is open", j.job.tag));
    jobs[int'(j.job.tag)] = j;
    j.push_index = by_push.size();
    by_push.push_back(j);
  endfunction

  // Data stream beats in order of arrival
  virtual function void on_beat(rfl_beat beat);
    rfl_tb_job j;
    int index;
    real x_re, x_im, sinr;
    int sym, sc, layer;

    if (beat.tuser[15:9] != 0)
      rfl_log::error($sformatf("data beat with TUSER 0x%04h: bits 15:9 must be zero", beat.tuser));
    if (!jobs.exists(int'(beat.tag()))) begin
      stray_beats++;
      rfl_log::error($sformatf("data beat with tag %0d of no pushed job", beat.tag()));
      return;
    end
    j = jobs[int'(beat.tag())];

    // Packets one at a time, in start order, each closed once
    if (j.packet_closed) begin
      rfl_log::error($sformatf("%s: beat after its packet ended", j.name()));
      return;
    end
    if (open_job != null && open_job != j) begin
      rfl_log::error($sformatf("%s: beat while the packet of %s is still open", j.name(),
                               open_job.name()));
      open_job.packet_closed = 1;
    end
    if (!j.packet_open) begin
      if (j.push_index <= last_packet_push)
        rfl_log::error($sformatf("%s: packet out of job start order", j.name()));
      last_packet_push = j.push_index;
      j.packet_open = 1;
      j.start_cycle = beat.cycle;
      open_job = j;
      if (j.rx_job != null && j.rx_job.pdsch) rfl_model_io::enumerate(j.c, j.rx_job, j.order);
    end
    j.beats.push_back(beat);

    if (beat.abort()) begin
      j.abort_seen = 1;
      if (!beat.tlast) rfl_log::error($sformatf("%s: abort beat without TLAST", j.name()));
      if (beat.tdata != 0)
        rfl_log::error($sformatf("%s: abort beat with data 0x%016h", j.name(), beat.tdata));
    end else begin
      j.data_count++;
      index = j.data_count - 1;
      rfl_decode_beat(beat.tdata, x_re, x_im, sinr, sym, sc, layer);
      if (index >= j.order.size()) begin
        rfl_log::error($sformatf("%s: beat %0d beyond the %0d expected (sym %0d sc %0d)",
                                 j.name(), index, j.order.size(), sym, sc));
      end else if (j.order[index].sym != sym || j.order[index].sc != sc ||
                   j.order[index].layer != layer) begin
        rfl_log::error($sformatf("%s: beat %0d is sym %0d sc %0d layer %0d, expected sym %0d sc %0d layer %0d",
                                 j.name(), index, sym, sc, layer, j.order[index].sym,
                                 j.order[index].sc, j.order[index].layer));
      end else if (beat.tlast != (index == j.order.size() - 1)) begin
        rfl_log::error($sformatf("%s: beat %0d of %0d has TLAST %0d", j.name(), index,
                                 j.order.size(), beat.tlast));
      end
    end
    if (beat.tlast) begin
      j.packet_open = 0;
      j.packet_closed = 1;
      j.end_cycle = beat.cycle;
      open_job = null;
    end
  endfunction

  // Status entry read by the firmware
  function void on_status(bit [7:0] tag, int code, int beats, longint unsigned cycle,
                          int ctrl_beats = 0);
    rfl_tb_job j;
    if (!jobs.exists(int'(tag))) begin
      rfl_log::error($sformatf("status for tag %0d of no pushed job (code %0d)", tag, code));
      return;
    end
    j = jobs[int'(tag)];
    if (j.state == JOB_FLUSHED) begin
      rfl_log::error($sformatf("%s: status %s after a reset flushed it", j.name(),
                               rfl_status_name(code)));
      return;
    end
    if (j.status_seen) begin
      rfl_log::error($sformatf("%s: second status entry (%s)", j.name(), rfl_status_name(code)));
      return;
    end
    j.status_seen = 1;
    j.code = code;
    j.status_beats = beats;
    j.status_ctrl_beats = ctrl_beats;
    j.status_cycle = cycle;

    // The control-stream count covers PDCCH packets only
    if (ctrl_beats != 0 && (!(j.job.pdcch[0] || j.job.pdcch[1]) || code == ST_LATE ||
                            code == ST_NO_CONTEXT))
      rfl_log::error($sformatf("%s: %s with %0d control-stream beats in STATUS_BEATS, expected 0",
                               j.name(), rfl_status_name(code), ctrl_beats));
    if (j.state != JOB_FLUSHED) j.state = JOB_FINISHED;
    rfl_log::info($sformatf("status: %s %s, %0d beats", j.name(), rfl_status_name(code), beats));
    if (j.decided) judge_status(j);
  endfunction

  // The status against the outcomes the FIFO model allows
  function void judge_status(rfl_tb_job j);
    int code = j.code;
    if (code > 4 || j.expect_none || !j.allowed[code])
      rfl_log::error($sformatf("%s: status %s, expected %s", j.name(), rfl_status_name(code),
                               j.allowed_names()));
  endfunction

  // Mark the jobs that a reset removes without status
  function void flush_open(bit hardware);
    foreach (by_push[i]) begin
      rfl_tb_job j = by_push[i];
      if (j.status_seen || j.state == JOB_FLUSHED) continue;
      if (j.expect_none && j.state == JOB_QUEUED && !j.packet_open && j.beats.size() == 0 &&
          !hardware) begin
        j.state = JOB_FLUSHED;
        continue;
      end
      j.state = JOB_FLUSHED;
      if (hardware) j.checked = 1;
    end
    if (hardware) begin
      open_job = null;
      reset_cut = 1;
    end
  endfunction

  // The packet of a flushed job: a prefix, closed by exactly one abort beat if it was open
  function void check_flushed(rfl_tb_job j);
    int data = j.data_beats();
    if (j.beats.size() == 0) return;
    if (j.packet_open)
      rfl_log::error($sformatf("%s: packet left open by the soft reset", j.name()));
    else if (!j.abort_seen && data != j.order.size())
      rfl_log::error($sformatf("%s: flushed packet closed without an abort beat", j.name()));
    if (j.beats.size() > 0 && j.abort_seen && !j.beats[$].abort())
      rfl_log::error($sformatf("%s: abort beat not last", j.name()));
  endfunction

  // Values of a finished job against the model, once its slot is in the reference
  function bit ready_to_check(rfl_tb_job j);
    if (j.checked) return 0;
    if (j.state == JOB_FLUSHED) return 1;
    if (!j.status_seen || !j.decided) return 0;
    if (j.first_ref < 0) return 1;
    if (!refs.exists(j.epoch)) return 1;
    return ref_pushed[j.epoch] >= j.first_ref + j.c.sym_start(last_symbol(j) + 1) + 16;
  endfunction

  function int last_symbol(rfl_tb_job j);
    int last = 13;
    if (j.rx_job == null || !j.rx_job.pdsch) return last;
    for (int l = 0; l < 14; l++) if (j.rx_job.pdsch_sym[l] || j.rx_job.dmrs_sym[l]) last = l;
    return last;
  endfunction

  function void check_job(rfl_tb_job j);
    rfl_re_exp expected[$];
    int data, aborts = 0, errors_here = 0, n;
    real x_re, x_im, sinr, t_re, t_im, model_sinr_value;
    real rot_re[], rot_im[];
    int sym, sc, layer;
    int outside[14];
    string why, by_symbol = "";
    j.checked = 1;
    jobs_checked++;
    foreach (j.beats[i]) if (j.beats[i].abort()) aborts++;
    data = j.data_beats();

    if (j.state == JOB_FLUSHED) begin
      check_flushed(j);
      return;
    end

    // Packet shape against the status
    case (j.code)
      ST_DONE: begin
        if (aborts != 0) rfl_log::error($sformatf("%s: DONE with an abort beat", j.name()));
        if (data != j.order.size() && j.rx_job != null && j.rx_job.pdsch)
          rfl_log::error($sformatf("%s: DONE after %0d of %0d beats", j.name(), data,
                                   j.order.size()));
        if (j.status_beats != data)
          rfl_log::error($sformatf("%s: STATUS_BEATS %0d, %0d data beats seen", j.name(),
                                   j.status_beats, data));
        if (j.order.size() > 0 && !j.packet_closed)
          rfl_log::error($sformatf("%s: DONE but its packet has no TLAST", j.name()));
      end
      ST_ABORTED: begin
        if (aborts != 1)
          rfl_log::error($sformatf("%s: ABORTED with %0d abort beats, expected exactly one",
                                   j.name(), aborts));
        else if (!j.beats[$].abort())
          rfl_log::error($sformatf("%s: abort beat is not the packet's last", j.name()));
        if (j.status_beats != data && j.status_beats != data + 1)
          rfl_log::error($sformatf("%s: STATUS_BEATS %0d, %0d data beats seen", j.name(),
                                   j.status_beats, data));
      end
      default: begin
        if (j.beats.size() != 0)
          rfl_log::error($sformatf("%s: %s but %0d beats were sent", j.name(),
                                   rfl_status_name(j.code), j.beats.size()));
      end
    endcase
    if (data == 0 || j.rx_job == null || !j.rx_job.pdsch) return;

    // Check values against the model's bounds
    if (j.plan != null) refs[j.epoch].rec_delay = j.plan.air_delay;
    rfl_model_io::predict(refs[j.epoch], j.c, j.rx_job, j.first_ref, shift, wiener, expected);
    if (expected.size() != j.order.size())
      rfl_log::error($sformatf("%s: model predicts %0d beats, enumeration %0d", j.name(),
                               expected.size(), j.order.size()));
    n = (data < expected.size()) ? data : expected.size();
    if (j.plan != null && j.plan.skip_values) begin
      rfl_log::info($sformatf("%s: values not compared while the loops pull in", j.name()));
      return;
    end
    rot_re = new[n];
    rot_im = new[n];
    foreach (rot_re[i]) begin
      rot_re[i] = 1.0;
      rot_im[i] = 0.0;
    end
    if (fit_records) fit_symbols(j, expected, n, refs[j.epoch].dmrs_used, rot_re, rot_im);
    foreach (outside[l]) outside[l] = 0;
    for (int i = 0; i < n; i++) begin
      rfl_decode_beat(j.beats[i].tdata, x_re, x_im, sinr, sym, sc, layer);
      t_re = x_re * rot_re[i] - x_im * rot_im[i];
      x_im = x_re * rot_im[i] + x_im * rot_re[i];
      x_re = t_re;
      beats_checked++;
      if (dump_fd != 0)
        $fdisplay(dump_fd, "%0d %0d %0d %0d %.5f %.5f %.5f %.5f %.4f %.4f %.5f %.5e", j.job.tag, sym,
                  sc, layer, x_re, x_im, expected[i].x_re, expected[i].x_im, sinr,
                  expected[i].sinr, expected[i].q, expected[i].g);
      if (!rfl_model_io::bounds(expected[i], x_re, x_im, sinr, why)) begin
        value_errors++;
        errors_here++;
        outside[expected[i].sym]++;
        if (errors_here <= 5 && !quiet_values)
          rfl_log::error($sformatf("%s: beat %0d sym %0d sc %0d: %s", j.name(), i, sym, sc, why));
      end
      // Measure the model through the beat format too. An unsaturated model
      // x near a singular channel would count errors the block cannot make.
      if (tx != null && rfl_model_io::tx_value(tx, j.job.tag, sym, sc, layer, t_re, t_im)) begin
        real m_re = rfl_beat_x(expected[i].x_re);
        real m_im = rfl_beat_x(expected[i].x_im);
        dut_sinr.add(t_re, t_im, x_re, x_im);
        model_sinr.add(t_re, t_im, m_re, m_im);
        dut_demap.add(j.rx_job.qm, t_re, t_im, x_re, x_im);
        model_demap.add(j.rx_job.qm, t_re, t_im, m_re, m_im);
        model_sinr_value = expected[i].sinr;
        if (model_sinr_value > 65535.0 / 16.0) model_sinr_value = 65535.0 / 16.0;
        j.sinr.add(sinr, model_sinr_value, t_re, t_im, x_re, x_im, m_re, m_im);
      end
    end
    if (errors_here > 5)
      rfl_log::error($sformatf("%s: %0d beats outside the bounds in all", j.name(), errors_here));
    if (errors_here > 0) begin
      foreach (outside[l]) if (outside[l] > 0) by_symbol = {by_symbol, $sformatf(" %0d:%0d", l, outside[l])};
      rfl_log::info($sformatf("descriptor: %s, carrier mu %0d NRB %0d CRB0 %0d window %0d",
                              j.rx_job.sprint(), j.c.mu, j.c.nrb, j.c.crb0, j.c.win));
      rfl_log::info($sformatf("%s: beats outside the bounds by symbol%s", j.name(), by_symbol));
    end
    rfl_log::info($sformatf("checked %s: %0d beats, %0d outside the bounds", j.name(), n,
                            errors_here));
  endfunction

  // Fit the common phase and timing ramp of every symbol, and the rotation
  // that takes them out of the block's values
  function void fit_symbols(rfl_tb_job j, rfl_re_exp expected[$], int n, int dmrs_used[14],
                            ref real rot_re[], ref real rot_im[]);
    int nfft = j.c.fft_size();
    real z_re[], z_im[], f[];
    real x_re, x_im, sinr, angle, phi, tau, limit, best, best_tau, best_re, best_im, deviation;
    real center, span;
    real sum_re, sum_im;
    int sym, sc, layer, d;
    int idx[$];
    z_re = new[n];
    z_im = new[n];
    f = new[n];
    for (int i = 0; i < n; i++) begin
      rfl_decode_beat(j.beats[i].tdata, x_re, x_im, sinr, sym, sc, layer);
      z_re[i] = x_re * expected[i].x_re + x_im * expected[i].x_im;
      z_im[i] = x_im * expected[i].x_re - x_re * expected[i].x_im;
      f[i] = 2.0 * RFL_PI * real'(expected[i].sc - 6 * j.c.nrb) / real'(nfft);
    end
    for (int l = 0; l < 14; l++) begin
      idx.delete();
      for (int i = 0; i < n; i++) if (expected[i].sym == l) idx.push_back(i);
      if (idx.size() == 0) continue;

      // Search the ramp around its prediction, then take the phase at the
      // best one
      best = -1.0;
      best_tau = 0.0;
      best_re = 1.0;
      best_im = 0.0;
      center = 0.0;
      span = fit_time_pairs;
      if (time_expected.exists(int'(j.job.tag))) begin
        center = time_expected[int'(j.job.tag)][l];
        span = fit_time_predicted;
        if (time_spread.exists(int'(j.job.tag))) span += time_spread[int'(j.job.tag)][l];
      end
      for (int step = -40; step <= 40; step++) begin
        tau = center + span * real'(step) / 40.0;
        sum_re = 0.0;
        sum_im = 0.0;
        foreach (idx[m]) begin
          angle = -f[idx[m]] * tau;
          sum_re += z_re[idx[m]] * $cos(angle) - z_im[idx[m]] * $sin(angle);
          sum_im += z_re[idx[m]] * $sin(angle) + z_im[idx[m]] * $cos(angle);
        end
        if (sum_re * sum_re + sum_im * sum_im > best) begin
          best = sum_re * sum_re + sum_im * sum_im;
          best_tau = tau;
          best_re = sum_re;
          best_im = sum_im;
        end
      end
      phi = $atan2(best_im, best_re);

      // Hold the fit to the predicted phase, or else to the limits of its
      // distance from the DMRS symbol
      d = dmrs_used[l];
      limit = fit_phase_rad + fit_phase_per_symbol * real'((l > d) ? l - d : d - l);
      deviation = phi;
      if (phase_expected.exists(int'(j.job.tag))) begin
        real turns = phi / (2.0 * RFL_PI) - phase_expected[int'(j.job.tag)][l];
        deviation = 2.0 * RFL_PI * (turns - $floor(turns + 0.5));
        limit = fit_phase_rad;
        phase_predicted++;
      end
      if (rfl_tb_abs(deviation) > fit_phase_seen) fit_phase_seen = rfl_tb_abs(deviation);
      if (rfl_tb_abs(best_tau - center) > fit_time_seen) fit_time_seen = rfl_tb_abs(best_tau - center);
      if (rfl_tb_abs(deviation) > limit) begin
        fit_errors++;
        if (phase_expected.exists(int'(j.job.tag)))
          rfl_log::error($sformatf("%s: symbol %0d on DMRS %0d turned %.3f rad against the model, %.3f from the predicted phase, limit %.3f",
                                   j.name(), l, d, phi, deviation, limit));
        else
          rfl_log::error($sformatf("%s: symbol %0d on DMRS %0d turned %.3f rad against the model, limit %.3f",
                                   j.name(), l, d, phi, limit));
      end
      if (span > 0.0 && rfl_tb_abs(best_tau - center) >= span) begin
        fit_errors++;
        rfl_log::error($sformatf("%s: symbol %0d timing ramp %.2f sample pairs from %.2f, at the limit",
                                 j.name(), l, best_tau - center, center));
      end
      foreach (idx[m]) begin
        angle = -(phi + f[idx[m]] * best_tau);
        rot_re[idx[m]] = $cos(angle);
        rot_im[idx[m]] = $sin(angle);
      end
    end
  endfunction

  // Check every job that is ready
  function void poll();
    foreach (by_push[i]) if (ready_to_check(by_push[i])) check_job(by_push[i]);
  endfunction

  // Every job settled at the end of a test
  function void final_check();
    poll();
    if (open_job != null && !reset_cut)
      rfl_log::error($sformatf("%s: packet still open at the end", open_job.name()));
    foreach (by_push[i]) begin
      rfl_tb_job j = by_push[i];
      if (j.status_seen && !j.decided)
        rfl_log::error($sformatf("%s: status %s for a job that the FIFO model never started or dropped",
                                 j.name(), rfl_status_name(j.code)));
      if (j.checked) continue;
      if (j.expect_none && !j.status_seen && j.beats.size() == 0) continue;
      rfl_log::error($sformatf("%s: unsettled at the end (state %s, status %0d, %0d beats)",
                               j.name(), j.state.name(), j.code, j.beats.size()));
    end
  endfunction

  function void report();
    rfl_log::info($sformatf("scoreboard: %0d jobs checked, %0d beats compared, %0d outside the bounds",
                            jobs_checked, beats_checked, value_errors));
    if (dut_sinr.count > 0) begin
      rfl_log::info($sformatf("post-equalization SINR against the sent symbols: block %.2f dB, model %.2f dB, difference %.2f dB over %0d elements",
                              dut_sinr.db(), model_sinr.db(), model_sinr.db() - dut_sinr.db(),
                              dut_sinr.count));
      rfl_log::info($sformatf("demapper hard decisions: block BER %.2e, model BER %.2e over %0d bits",
                              dut_demap.ber(), model_demap.ber(), dut_demap.bits_total));
    end
  endfunction
endclass
