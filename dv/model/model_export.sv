// Model data export for the Python cross-check

program model_export;
  import rfl_model_pkg::*;

  string outdir;
  int fd;
  rfl_rng rng;

  function automatic int open_file(string name);
    int handle = $fopen({outdir, "/", name}, "w");
    if (handle == 0) $fatal(1, "model_export: cannot write %s/%s", outdir, name);
    return handle;
  endfunction

  // Convert through int, because a signed part-select prints wrongly
  function automatic int to_int(bit [15:0] value);
    return int'($signed(value));
  endfunction

  // Gold sequences and the PDSCH DMRS c_init
  task automatic export_gold();
    bit seq[];
    string line;
    fd = open_file("gold.txt");
    for (int i = 0; i < 40; i++) begin
      bit [30:0] c_init = 31'(rng.next32());
      int first = (i < 4) ? 0 : rng.range(0, 6000);
      int count = rng.range(32, 400);
      rfl_gold(c_init, first, count, seq);
      line = "";
      foreach (seq[n]) line = {line, seq[n] ? "1" : "0"};
      $fdisplay(fd, "%0d %0d %0d %s", c_init, first, count, line);
    end
    $fclose(fd);
    fd = open_file("dmrs_cinit.txt");
    for (int i = 0; i < 40; i++) begin
      int slot = rng.range(0, 19), sym = rng.range(0, 13);
      int nid = (i < 2) ? 65535 * i : rng.range(0, 65535), nscid = rng.range(0, 1);
      $fdisplay(fd, "%0d %0d %0d %0d %0d", slot, sym, nid, nscid,
                rfl_pdsch_dmrs_cinit(slot, sym, nid, nscid));
    end
    $fclose(fd);
    $display("model_export: Gold sequences and DMRS c_init written");
  endtask

  // Symbol lengths of both numerologies
  task automatic export_numerology();
    rfl_carrier c = new();
    fd = open_file("numerology.txt");
    for (int mu = 0; mu < 2; mu++) begin
      c.mu = mu;
      $fdisplay(fd, "slot %0d %0d %0d %0d", mu, c.fft_size(), c.slot_len(), c.slots_per_frame());
      for (int l = 0; l < 14; l++) $fdisplay(fd, "cp %0d %0d %0d %0d", mu, l, c.cp_len(l), c.sym_start(l));
    end
    $fclose(fd);
    $display("model_export: numerology written");
  endtask

  // PSS, SSS, PBCH DMRS and the modulation mapper
  task automatic export_sync();
    int d[];
    bit bits[];
    string line;
    real re, im;
    int ids[$] = '{0, 1, 2, 3, 335, 336, 503, 504, 1007};
    for (int i = 0; i < 8; i++) ids.push_back(rng.range(0, 1007));
    fd = open_file("pss.txt");
    for (int nid2 = 0; nid2 < 3; nid2++) begin
      rfl_pss(nid2, d);
      line = "";
      foreach (d[n]) line = {line, $sformatf(" %0d", d[n])};
      $fdisplay(fd, "%0d%s", nid2, line);
    end
    $fclose(fd);
    fd = open_file("sss.txt");
    foreach (ids[i]) begin
      rfl_sss(ids[i] / 3, ids[i] % 3, d);
      line = "";
      foreach (d[n]) line = {line, $sformatf(" %0d", d[n])};
      $fdisplay(fd, "%0d%s", ids[i], line);
    end
    $fclose(fd);
    fd = open_file("pbch_dmrs.txt");
    foreach (ids[i]) begin
      int issb = rng.range(0, 7);
      rfl_gold(rfl_pbch_dmrs_cinit(ids[i], issb), 0, 288, bits);
      line = "";
      for (int m = 0; m < 144; m++) begin
        rfl_qpsk(bits[2 * m], bits[2 * m + 1], re, im);
        line = {line, $sformatf(" %.9f %.9f", re, im)};
      end
      $fdisplay(fd, "%0d %0d%s", ids[i], issb, line);
    end
    $fclose(fd);
    fd = open_file("qam.txt");
    foreach (d[i]) ;
    for (int qm = 2; qm <= 6; qm += 2)
      for (int v = 0; v < (1 << qm); v++) begin
        rfl_qam(qm, 6'(v), re, im);
        $fdisplay(fd, "%0d %0d %.9f %.9f", qm, v, re, im);
      end
    $fclose(fd);
    $display("model_export: PSS, SSS, PBCH DMRS and QAM tables written");
  endtask

  // One modulated slot, its grid and the model's demodulation of it
  task automatic export_ofdm(int mu, int nrb, int win);
    rfl_carrier c = new();
    real g_re[], g_im[], t_re[], t_im[], y_re[], y_im[], peak;
    int nsc, start;
    string tag;
    c.mu = mu;
    c.nrb = nrb;
    c.win = win;
    nsc = 12 * nrb;
    g_re = new[14 * nsc];
    g_im = new[14 * nsc];
    foreach (g_re[i]) rfl_qam(2 * rng.range(1, 3), 6'(rng.next32()), g_re[i], g_im[i]);
    rfl_transceiver::ofdm_modulate(c, g_re, g_im, t_re, t_im);
    tag = $sformatf("mu%0d", mu);
    fd = open_file({"ofdm_grid_", tag, ".txt"});
    $fdisplay(fd, "carrier %0d %0d %0d", mu, nrb, win);
    for (int l = 0; l < 14; l++)
      for (int k = 0; k < nsc; k++) $fdisplay(fd, "%0d %0d %.9e %.9e", l, k, g_re[l * nsc + k], g_im[l * nsc + k]);
    $fclose(fd);
    fd = open_file({"ofdm_time_", tag, ".txt"});
    $fdisplay(fd, "carrier %0d %0d %0d", mu, nrb, win);
    foreach (t_re[n]) $fdisplay(fd, "%0d %.9e %.9e", n, t_re[n], t_im[n]);
    $fclose(fd);
    fd = open_file({"ofdm_demod_", tag, ".txt"});
    $fdisplay(fd, "carrier %0d %0d %0d", mu, nrb, win);
    for (int l = 0; l < 14; l++) begin
      start = c.sym_start(l) + c.cp_len(l) - c.win;
      rfl_ref_rx::demod_array(c, t_re, t_im, start, y_re, y_im, peak);
      for (int k = 0; k < nsc; k++) $fdisplay(fd, "%0d %0d %.9e %.9e", l, k, y_re[k], y_im[k]);
    end
    $fclose(fd);
    $display("model_export: OFDM slot for mu %0d, %0d RB written", mu, nrb);
  endtask

  // Default coefficient sets and noise bias
  task automatic export_wiener();
    rfl_wiener w = new();
    w.make_default();
    fd = open_file("wiener.txt");
    foreach (w.nbias[set])
      $fdisplay(fd, "bias %0d %0d %0d %0d %0d", set, w.nbias[set], w.set_type[set], w.set_taps[set],
                w.set_own_tap[set]);
    for (int a = 0; a < 768; a++) $fdisplay(fd, "coef %0d %0d", a, to_int(16'($signed(w.word(a)))));
    $fclose(fd);
    foreach (w.nbias[set])
      $display("model_export: set %0d, residual factor %.4f, noise bias %0d", set,
               w.residual_factor[set], w.nbias[set]);
  endtask

  // MRC outputs for random 2x1 channels and noise
  task automatic export_mrc();
    real h[4], y[4], sigma2, x_re, x_im, sinr;
    fd = open_file("mrc.txt");
    for (int i = 0; i < 200; i++) begin
      foreach (h[j]) h[j] = rng.gauss();
      foreach (y[j]) y[j] = 3.0 * rng.gauss();
      sigma2 = 0.001 + rng.uniform();
      rfl_ref_rx::mrc(h[0], h[1], h[2], h[3], y[0], y[1], y[2], y[3], sigma2, x_re, x_im, sinr);
      $fdisplay(fd, "%.12e %.12e %.12e %.12e %.12e %.12e %.12e %.12e %.12e %.12e %.12e %.12e",
                h[0], h[1], h[2], h[3], y[0], y[1], y[2], y[3], sigma2, x_re, x_im, sinr);
    end
    $fclose(fd);
    $display("model_export: MRC cases written");
  endtask

  // MMSE-IRC outputs for random 2x2 channels, covariances and inputs
  task automatic export_mmse();
    real hr[2][2], hi[2][2], yr[2], yi[2], x_re[2], x_im[2], sinr[2], g[2];
    real r00, r11, r01_re, r01_im, v[4];
    fd = open_file("mmse.txt");
    for (int i = 0; i < 300; i++) begin
      real level = $pow(10.0, real'(rng.range(-30, 10)) / 10.0);
      foreach (hr[a, l]) begin
        hr[a][l] = rng.gauss();
        hi[a][l] = rng.gauss();
      end
      foreach (yr[a]) begin
        yr[a] = 3.0 * rng.gauss();
        yi[a] = 3.0 * rng.gauss();
      end

      // R = level * V V^H with a random V, so it is Hermitian and positive
      foreach (v[j]) v[j] = rng.gauss();
      r00 = level * (v[0] ** 2 + v[1] ** 2 + 0.05);
      r11 = level * (v[2] ** 2 + v[3] ** 2 + 0.05);
      r01_re = level * (v[0] * v[2] + v[1] * v[3]);
      r01_im = level * (v[1] * v[2] - v[0] * v[3]);
      if (i % 5 == 0) begin
        r01_re = 0.0;
        r01_im = 0.0;
      end
      rfl_ref_rx::irc(hr, hi, yr, yi, r00, r11, r01_re, r01_im, x_re, x_im, sinr, g);
      $fdisplay(fd, "%.12e %.12e %.12e %.12e %.12e %.12e %.12e %.12e", hr[0][0], hi[0][0], hr[0][1],
                hi[0][1], hr[1][0], hi[1][0], hr[1][1], hi[1][1]);
      $fdisplay(fd, "%.12e %.12e %.12e %.12e %.12e %.12e %.12e %.12e", yr[0], yi[0], yr[1], yi[1],
                r00, r11, r01_re, r01_im);
      $fdisplay(fd, "%.12e %.12e %.12e %.12e %.12e %.12e %.12e %.12e", x_re[0], x_im[0], sinr[0],
                g[0], x_re[1], x_im[1], sinr[1], g[1]);
    end
    $fclose(fd);
    $display("model_export: MMSE-IRC cases written");
  endtask

  // Transceiver through the ideal receiver, error against the sent symbols
  task automatic export_loopback(int jobs);
    rfl_carrier c = new();
    rfl_job_gen gen = new(11);
    rfl_transceiver trx = new(12);
    rfl_ref_rx rx = new();
    rfl_wiener w = new();
    rfl_chan_cfg ch = new();
    rfl_job job;
    rfl_re_exp res[$];
    longint first = 0;
    real s_re, s_im, err, inv, sig;
    w.make_default();
    gen.pct_two_layers = 50;
    fd = open_file("loopback.txt");
    for (int i = 0; i < jobs; i++) begin
      c.mu = i % 2;
      c.nrb = (i % 3 == 0) ? c.max_nrb() : rng.range(20, c.max_nrb());
      c.crb0 = rng.range(0, 30);
      c.win = 8;
      ch.snr_db = 20.0;
      ch.ntaps = 4;
      ch.max_delay_samples = (c.mu == 0) ? 16.0 : 8.0;
      ch.level_dbfs = -40.0;
      ch.seed = 100 + i;
      job = gen.random_job(c, 0, i % c.slots_per_frame(), 8'(i));
      ch.prg_precoder = (i % 4 == 3) || job.layers == 2;
      trx.gen_slot(c, 0, job.slot, job, ch);
      while (trx.samples.size() > 0) rx.push(trx.samples.pop_front());
      rx.predict(c, job, first, w, res);
      first += c.slot_len();
      err = 0.0;
      inv = 0.0;
      sig = 0.0;
      foreach (res[n]) begin
        trx.tx_re(res[n].tag, res[n].sym, res[n].sc, s_re, s_im, res[n].layer);
        err += (res[n].x_re - s_re) ** 2 + (res[n].x_im - s_im) ** 2;
        sig += s_re * s_re + s_im * s_im;
        inv += 1.0 / res[n].sinr;
      end
      if (res.size() > 0)
        $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d %.3f %.4f %.4f %.4f", i, c.mu, c.nrb,
                  job.dmrs_type, job.layers, job.port0, res.size(), ch.snr_db, sig / res.size(),
                  err / res.size(), inv / res.size());
      $display("model_export: loopback job %0d mu %0d nrb %0d type %0d layers %0d port %0d prg %0d beats %0d EVM %.2f dB predicted %.2f dB",
               i, c.mu, c.nrb, job.dmrs_type, job.layers, job.port0, job.prg, res.size(),
               10.0 * $log10(err / res.size()), 10.0 * $log10(inv / res.size()));
    end
    $fclose(fd);
  endtask

  // Received slots with the job, ingress settings, coefficients and the
  // model's beats, for an independent receiver in the check script. Cases
  // from 4 on carry two layers, and cases 6 and 7 an interferer on antenna 1.
  task automatic export_receiver(int cases);
    rfl_carrier c = new();
    rfl_job_gen gen = new(21);
    rfl_transceiver trx = new(22);
    rfl_wiener w = new();
    rfl_chan_cfg ch = new();
    rfl_job job;
    rfl_re_exp res[$];
    bit [63:0] pair;
    w.make_default();
    for (int i = 0; i < cases; i++) begin
      rfl_ref_rx rx = new();
      int dc_shift = 6 + i % 4;
      int gain = 3 + i % 2;
      int nsc;
      bit [31:0] nco;
      c.mu = i % 2;
      c.nrb = (i < 2 || i == 4) ? c.max_nrb() : rng.range(20, c.max_nrb());
      c.crb0 = rng.range(0, 40);
      c.win = 4 + 4 * i;
      nsc = 12 * c.nrb;
      ch.snr_db = (i >= 6) ? 20.0 : 15.0 + 5.0 * (i % 4);
      ch.cfo_hz = 700.0 * (i % 4 - 1);
      ch.ntaps = 3 + i % 4;
      ch.max_delay_samples = 6.0 + 2.0 * (i % 4);
      ch.prg_precoder = (i >= 2);
      ch.level_dbfs = -34.0 - 2.0 * (i % 4);
      ch.dc[0][0] = (i >= 6) ? 0.0 : 20.0 * i;
      ch.dc[1][1] = (i >= 6) ? 0.0 : -15.0;
      ch.seed = 500 + i;
      ch.interference = (i >= 6);
      ch.inr_db = 10.0;
      ch.coupling = (i == 7) ? 0.5 : 0.0;
      nco = 32'($rtoi(ch.cfo_hz / 30.72e6 * 4294967296.0));
      rx.set_ingress(dc_shift, 0, gain, nco);
      gen.pct_ssb = 60;
      gen.pct_coreset = 70;
      gen.pct_rm = 60;
      gen.pct_two_layers = (i >= 4) ? 100 : 0;
      job = gen.random_job(c, 3, i % c.slots_per_frame(), 8'(40 + i));
      if (i == 0 || i >= 4) begin
        // Full allocation, touching both carrier edges
        job.alloc = 0;
        for (int r = 0; r < c.nrb; r++) job.alloc[r] = 1;
      end
      if (i >= 6) begin
        // Wideband and large groups, so the covariance comes mostly from
        // interior sets and many pilots
        job.prg = 2;
        job.rbg = 8;
        job.wset_right = job.dmrs_type == 1 ? RFL_WSET_T1_RIGHT : RFL_WSET_T2_RIGHT;
      end
      trx.gen_slot(c, job.frame, job.slot, job, ch);
      fd = open_file($sformatf("rx_case%0d.txt", i));
      $fdisplay(fd, "carrier %0d %0d %0d %0d", c.mu, c.nrb, c.crb0, c.win);
      $fdisplay(fd, "ingress %0d 0 %0d %0d", dc_shift, gain, nco);
      for (int addr = 'h100; addr <= 'h144; addr += 4)
        if (addr < 'h114 || addr >= 'h120) $fdisplay(fd, "reg %0d %0d", addr, job.reg_word(addr));
      foreach (w.nbias[set]) $fdisplay(fd, "bias %0d %0d", set, w.nbias[set]);
      for (int a = 0; a < 768; a++) $fdisplay(fd, "coef %0d %0d", a, $signed(w.word(a)));
      while (trx.samples.size() > 0) begin
        pair = trx.samples.pop_front();
        rx.push(pair);
        $fdisplay(fd, "pair %0d %0d %0d %0d", to_int(pair[15:0]), to_int(pair[31:16]),
                  to_int(pair[47:32]), to_int(pair[63:48]));
      end
      rx.predict(c, job, 0, w, res);
      for (int l = 0; l < 14; l++) begin
        if (!job.pdsch_sym[l]) continue;
        $fdisplay(fd, "step %0d %.12e", l, rx.fft_step[l]);
        for (int k = 0; k < nsc; k++)
          $fdisplay(fd, "ydem %0d %0d %.12e %.12e %.12e %.12e", l, k, rx.y_re[0][l * nsc + k],
                    rx.y_im[0][l * nsc + k], rx.y_re[1][l * nsc + k], rx.y_im[1][l * nsc + k]);
        if (!job.dmrs_sym[l]) continue;
        for (int layer = 0; layer < job.layers; layer++)
          for (int k = 0; k < nsc; k++)
            if (job.rb_allocated(c, k / 12))
              $fdisplay(fd, "est %0d %0d %0d %.12e %.12e %.12e %.12e", l, k, layer,
                        rx.h_re[layer][0][l * nsc + k], rx.h_im[layer][0][l * nsc + k],
                        rx.h_re[layer][1][l * nsc + k], rx.h_im[layer][1][l * nsc + k]);
        foreach (rx.cov00[l][g])
          $fdisplay(fd, "cov %0d %0d %.12e %.12e %.12e %.12e", l, g, rx.cov00[l][g], rx.cov11[l][g],
                    rx.cov01_re[l][g], rx.cov01_im[l][g]);
      end

      // True covariance per RB group, the mean over its subcarriers
      if (ch.interference)
        for (int g = 0; g < (c.nrb + job.rbg - 1) / job.rbg; g++) begin
          real sum[4], v[4];
          int n = 0;
          foreach (sum[j]) sum[j] = 0.0;
          for (int k = 12 * job.rbg * g; k < 12 * job.rbg * (g + 1) && k < nsc; k++) begin
            trx.true_cov(c, gain, k, v[0], v[1], v[2], v[3]);
            foreach (sum[j]) sum[j] += v[j];
            n++;
          end
          $fdisplay(fd, "truecov %0d %.12e %.12e %.12e %.12e", g, sum[0] / n, sum[1] / n, sum[2] / n,
                    sum[3] / n);
        end
      foreach (res[n])
        $fdisplay(fd, "beat %0d %0d %0d %0d %.12e %.12e %.12e %.12e %.12e %.12e %.12e", res[n].sym,
                  res[n].sc, res[n].layer, res[n].tag, res[n].x_re, res[n].x_im, res[n].sinr,
                  res[n].q, res[n].g, res[n].row_sum, res[n].x_norm);
      $fclose(fd);
      $display("model_export: receiver case %0d (%s) with %0d beats written", i, job.sprint(), res.size());
    end
  endtask

  initial begin
    int jobs = 12;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "model_export: +outdir=<folder> is required");
    void'($value$plusargs("loopback=%d", jobs));
    rng = new(2024);
    export_gold();
    export_numerology();
    export_sync();
    export_ofdm(0, 52, 16);
    export_ofdm(1, 51, 24);
    export_wiener();
    export_mrc();
    export_mmse();
    export_receiver(8);
    export_loopback(jobs);
    $display("model_export: done");
    $finish;
  end
endprogram
