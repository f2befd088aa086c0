// SSB model export for the Python cross-check

program ssb_export;
  import rfl_model_pkg::*;

  string outdir;
  int fd;
  rfl_rng rng;

  function automatic int open_file(string name);
    int handle = $fopen({outdir, "/", name}, "w");
    if (handle == 0) $fatal(1, "ssb_export: cannot write %s/%s", outdir, name);
    return handle;
  endfunction

  function automatic rfl_chan_cfg flat_channel();
    rfl_chan_cfg ch = new();
    ch.ntaps = 1;
    ch.max_delay_samples = 0.0;
    return ch;
  endfunction

  // SSB grids for a spread of cell IDs and i_SSB-bar
  task automatic export_grid();
    real g_re[], g_im[];
    string line;
    int ids[$] = '{0, 1, 2, 3, 4, 335, 503, 1007};
    for (int i = 0; i < 8; i++) ids.push_back(rng.range(0, 1007));
    fd = open_file("ssb_grid.txt");
    foreach (ids[i]) begin
      int issb = i % 8;
      rfl_ssb_grid(ids[i], issb, rng, g_re, g_im);
      line = "";
      foreach (g_re[n]) line = {line, $sformatf(" %.9f %.9f", g_re[n], g_im[n])};
      $fdisplay(fd, "%0d %0d%s", ids[i], issb, line);
    end
    $fclose(fd);
    $display("ssb_export: %0d SSB grids written", ids.size());
  endtask

  // Burst timing of every case and L, and the i_SSB-bar rule
  task automatic export_timing();
    rfl_ssb_cfg cfg = new();
    fd = open_file("ssb_timing.txt");
    for (int ssb_case = 0; ssb_case < 3; ssb_case++)
      for (int l8 = 0; l8 < 2; l8++) begin
        cfg.mu = (ssb_case == RFL_SSB_CASE_A) ? 0 : 1;
        cfg.ssb_case = ssb_case;
        cfg.l8 = l8[0];
        for (int i = 0; i < cfg.max_ssb(); i++)
          $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cfg.mu, ssb_case,
                    l8, i, cfg.first_symbol(i), cfg.ssb_start(i), cfg.useful_start(i, 0),
                    cfg.useful_start(i, 1), cfg.useful_start(i, 2), cfg.useful_start(i, 3),
                    cfg.ssb_span(i), cfg.issb_bar(i, 0), cfg.issb_bar(i, 1));
      end
    $fclose(fd);
    $display("ssb_export: burst timing written");
  endtask

  // Transmitted waveform of one SSB for both spacings, whole and half shifts
  task automatic export_wave();
    int shifts[4] = '{0, 12, -7, 3};
    fd = open_file("ssb_wave.txt");
    for (int c = 0; c < 4; c++) begin
      rfl_ssb_cfg cfg = new((c < 2) ? 0 : 1, (c < 2) ? RFL_SSB_CASE_A : RFL_SSB_CASE_C, 0,
                            shifts[c]);
      rfl_ssb_cell serving = new(rng.range(0, 1007), rng.next32(), flat_channel());
      rfl_ssb_occasion o;
      serving.ssb_mask = 8'h02;
      o = serving.occasion(cfg, 0, 1);
      $fdisplay(fd, "case %0d %0d %0d %0d %0d %0d %0d", cfg.mu, cfg.ssb_case, cfg.shift,
                serving.cell_id, o.index, o.start, o.w_re.size());
      foreach (o.g_re[n]) $fdisplay(fd, "g %.9f %.9f", o.g_re[n], o.g_im[n]);
      foreach (o.w_re[n]) $fdisplay(fd, "w %.9e %.9e", o.w_re[n], o.w_im[n]);
    end
    $fclose(fd);
    $display("ssb_export: SSB waveforms written");
  endtask

  // A faded capture through the ingress: received pairs, transform, PBCH
  // expectation and truth, for the NumPy reference
  task automatic export_capture();
    rfl_chan_cfg ch = new();
    rfl_ssb_cfg cfg;
    rfl_ssb_air air;
    rfl_ssb_cell serving;
    rfl_ref_rx rx;
    rfl_ssb_truth t;
    rfl_pbch_exp e;
    rfl_ssb_occasion o;
    bit [63:0] pairs[$];
    real scale, noise_var, y_re[], y_im[];
    longint useful[4];
    real snr_db[2] = '{40.0, 6.0};
    fd = open_file("ssb_capture.txt");
    for (int c = 0; c < 4; c++) begin
      cfg = new(c % 2, (c % 2) ? RFL_SSB_CASE_B : RFL_SSB_CASE_A, 0, (c < 2) ? 0 : 2 * c - 3);
      ch.ntaps = 4;
      ch.max_delay_samples = 10.0;
      air = new(cfg);
      serving = new(rng.range(0, 1007), rng.next32(), ch);
      serving.hf_first = 1000 + rng.range(0, 3000);
      serving.hf_bit = c % 2;
      serving.ssb_mask = 8'h01;
      air.cells.push_back(serving);
      rfl_ssb_capture::make(air, snr_db[c/2], 0.0, -40.0, 40000, rng.next32(), pairs, scale,
                            noise_var);
      rx = new();
      rx.set_ingress(10, 1, 4, 0);
      foreach (pairs[m]) rx.push(pairs[m]);
      t = serving.truth(cfg, 0, 0, scale, 1.0, noise_var);
      o = serving.occasion(cfg, 0, 0);
      for (int s = 0; s < 4; s++) useful[s] = serving.hf_first + cfg.useful_start(0, s);
      rfl_pbch_expect(rx, cfg, useful, serving.cell_id, o.issb_bar, 0.0, o, e);
      $fdisplay(fd, "capture %0d %0d %0d %0d %0d %0d %.9e %.9e %.9e %.9e %.9e", cfg.mu,
                cfg.ssb_case, cfg.shift, serving.cell_id, o.issb_bar, serving.hf_first, scale,
                noise_var, t.rsrp, t.sinr, t.mean_delay);
      for (int a = 0; a < 2; a++)
        foreach (serving.chan.path_delay[a][0][p])
          $fdisplay(fd, "path %0d %.9e %.9e %.9e", a, serving.chan.path_delay[a][0][p],
                    serving.chan.path_re[a][0][p], serving.chan.path_im[a][0][p]);
      for (int a = 0; a < 2; a++)
        foreach (serving.fir_re[a][n])
          $fdisplay(fd, "fir %0d %.9e %.9e", a, serving.fir_re[a][n], serving.fir_im[a][n]);
      for (int m = -cfg.fft_size(); m < cfg.ssb_span(0) + cfg.fft_size(); m++) begin
        longint slot = serving.hf_first + cfg.ssb_start(0) + m;
        $fdisplay(fd, "x %0d %.6f %.6f %.6f %.6f", slot, rx.buf_re[0][slot], rx.buf_im[0][slot],
                  rx.buf_re[1][slot], rx.buf_im[1][slot]);
      end
      for (int a = 0; a < 2; a++)
        for (int s = 0; s < 4; s++) begin
          rfl_ssb_transform(rx, cfg, useful[s], a, 0.0, y_re, y_im);
          $fdisplay(fd, "useful %0d %0d", s, useful[s]);
          foreach (y_re[k]) $fdisplay(fd, "y %0d %0d %0d %.9e %.9e", a, s, k, y_re[k], y_im[k]);
        end
      for (int s = 0; s < 3; s++) begin
        $fdisplay(fd, "noise %0d %.9e", s + 1, e.noise[s]);
        foreach (e.res[s][i])
          $fdisplay(fd, "pbch %0d %0d %.9e %.9e %.9e %.9e %.9e %.9e %.9e %.9e %.3f %.3f",
                    e.res[s][i].sym, e.res[s][i].sc, e.res[s][i].y_re[0], e.res[s][i].y_im[0],
                    e.res[s][i].y_re[1], e.res[s][i].y_im[1], e.res[s][i].h_re[0],
                    e.res[s][i].h_im[0], e.res[s][i].h_re[1], e.res[s][i].h_im[1],
                    e.res[s][i].tx_re, e.res[s][i].tx_im);
      end
      $fdisplay(fd, "end");
    end
    $fclose(fd);
    $display("ssb_export: captures written");
  endtask

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    rng = new(20250);
    export_grid();
    export_timing();
    export_wave();
    export_capture();
    $display("ssb_export: done");
    $finish;
  end
endprogram
