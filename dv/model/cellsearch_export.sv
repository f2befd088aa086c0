// Cell-search capture export for the timing estimator study

program cellsearch_export;
  import rfl_model_pkg::*;

  localparam int Window = 61440;
  localparam int Extra = 30720;

  string outdir;
  real snr_db = -3.0;
  int fd;

  // Transform of one window of the received pairs, offset cfo_hz removed
  // with phase zero at the capture's first pair
  function automatic void transform(ref bit [63:0] pairs[$], input rfl_ssb_cfg cfg,
                                    longint first, int ant, real cfo_hz, output real y_re[],
                                    output real y_im[]);
    int n = cfg.fft_size();
    real b_re[], b_im[], xr, xi, angle;
    b_re = new[n];
    b_im = new[n];
    for (int m = 0; m < n; m++) begin
      bit [63:0] p = pairs[first+m];
      xr = real'($signed(p[32*ant+:16]));
      xi = real'($signed(p[32*ant+16+:16]));
      angle = -2.0 * RFL_PI * cfo_hz * real'(first + m) / RFL_FS_HZ;
      b_re[m] = xr * $cos(angle) - xi * $sin(angle);
      b_im[m] = xr * $sin(angle) + xi * $cos(angle);
    end
    rfl_fft::run(b_re, b_im, 0);
    y_re = new[240];
    y_im = new[240];
    for (int k = 0; k < 240; k++) begin
      y_re[k] = b_re[(k-120+n)%n] / real'(cfg.decim());
      y_im[k] = b_im[(k-120+n)%n] / real'(cfg.decim());
    end
  endfunction

  // Draw capture n exactly as the top-level cellsearch test does
  task automatic export_capture(int n);
    int unsigned seed = 32'd7000 + 32'(n);
    rfl_rng rng = new(seed);
    rfl_rng residual_rng = new(seed ^ 32'h7E57_0FF5);
    int mu = n % 2;
    int ssb_case = (mu == 0) ? RFL_SSB_CASE_A : ((n / 2) % 2 == 0) ? RFL_SSB_CASE_B : RFL_SSB_CASE_C;
    rfl_ssb_cfg cfg = new(mu, ssb_case, rng.chance(50), 0);
    rfl_ssb_air air = new(cfg);
    rfl_ssb_cell serving;
    rfl_ssb_truth t;
    rfl_ssb_occasion o;
    bit [63:0] pairs[$];
    int cell_id = rng.range(0, 1007);
    real cfo = (rng.uniform() * 2.0 - 1.0) * 20.0e3;
    real residual, scale, noise_var, y_re[], y_im[];
    longint hf, first;
    int in_window, advance;

    do begin
      hf = longint'(rng.range(-cfg.ssb_start(cfg.max_ssb() - 1), Window - 4096));
      in_window = 0;
      for (int i = 0; i < cfg.max_ssb(); i++)
        if (hf + cfg.ssb_start(i) >= 0 && hf + cfg.useful_start(i, 1) <= Window) in_window++;
    end while (in_window == 0);
    serving = new(cell_id, seed, short_channel());
    serving.hf_first = hf;
    serving.period_hf = 4;
    serving.ssb_mask = cfg.l8 ? 8'hFF : 8'h0F;
    air.cells.push_back(serving);
    rfl_ssb_capture::make(air, snr_db, cfo, -40.0, Window + Extra, seed, pairs, scale, noise_var);
    t = serving.truth(cfg, 0, 0, scale, 1.0, noise_var);

    // Leave the residual offset of a PSS estimate, and start every window
    // four SSB samples into the CP as a search does
    residual = 1500.0 * residual_rng.gauss();
    advance = 4 * cfg.decim();
    $fdisplay(fd, "capture %0d %0d %0d %0d %0d %.3f %.3f %0d %.6f %.4f", n, cfg.mu, cfg.ssb_case,
              cfg.l8, cell_id, cfo, residual, hf, t.mean_delay, 10.0 * $log10(t.sinr));
    for (int i = 0; i < cfg.max_ssb(); i++) begin
      if (hf + cfg.ssb_start(i) < 0 || hf + cfg.useful_start(i, 3) + cfg.fft_size() > Window + Extra)
        continue;
      o = serving.occasion(cfg, 0, i);
      $fdisplay(fd, "ssb %0d %0d %0d %0d", i, o.issb_bar,
                (hf + cfg.useful_start(i, 1) <= Window) ? 1 : 0, advance);
      for (int s = 0; s < 4; s++) begin
        first = hf + cfg.useful_start(i, s) - advance;
        for (int a = 0; a < 2; a++) begin
          transform(pairs, cfg, first, a, cfo - residual, y_re, y_im);
          foreach (y_re[k]) $fdisplay(fd, "y %0d %0d %0d %.6e %.6e %.3f %.3f", s, a, k, y_re[k],
                                      y_im[k], o.g_re[s*240+k], o.g_im[s*240+k]);
        end
      end
    end
    $fdisplay(fd, "end");
  endtask

  function automatic rfl_chan_cfg short_channel();
    rfl_chan_cfg ch = new();
    ch.ntaps = 4;
    ch.max_delay_samples = 8.0;
    return ch;
  endfunction

  initial begin
    int first = 0, count = 100;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($value$plusargs("FIRST=%d", first));
    void'($value$plusargs("COUNT=%d", count));
    void'($value$plusargs("SNR=%f", snr_db));
    fd = $fopen({outdir, "/cellsearch_grids.txt"}, "w");
    if (fd == 0) $fatal(1, "cellsearch_export: cannot write %s/cellsearch_grids.txt", outdir);
    for (int n = first; n < first + count; n++) begin
      export_capture(n);
      $display("cellsearch_export: capture %0d written", n);
    end
    $fclose(fd);
    $finish;
  end
endprogram
