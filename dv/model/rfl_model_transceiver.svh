// Transmitter, channel and sample quantization

class rfl_transceiver;
  bit [63:0] samples[$];

  // SSB content
  int cell_id;
  int ssb_index = 0;

  // Optional SSB rectangle for slots without a job (NRB 0 for none)
  rfl_rect idle_ssb;

  // Cells of the SSB model added to the received signal, and whether the
  // job's SSB rectangle also gets an SSB in the carrier grid
  rfl_ssb_air air;
  bit grid_ssb = 1;

  // Last channel drawn, per receive and transmit antenna
  real path_delay[2][2][$];
  real path_re[2][2][$];
  real path_im[2][2][$];

  // Last slot before the channel, per transmit antenna
  real tx_time_re[2][];
  real tx_time_im[2][];

  // Last slot's scaling and interferer: amplitude scale to input LSBs,
  // noise power per sample before scaling, interferer power, its filter tap
  // and its coupling into antenna 0
  real last_scale;
  real last_noise_power;
  real last_intf_power;
  real intf_tap_re;
  real intf_tap_im;
  real intf_coup_re;
  real intf_coup_im;

  rfl_rng rng;
  rfl_rng chan_rng;
  rfl_rng pdcch_rng;
  int unsigned slot_count;
  longint sample_count;

  // Sample time of the first generated pair, the carrier offset's phase in
  // turns and the delay of the sample-clock drift in samples
  longint time_offset = 0;
  real cfo_turns = 0.0;
  real drift_delay = 0.0;
  real hist_re[2][$];
  real hist_im[2][$];
  real pdsch_re[int][];
  real pdsch_im[int][];
  bit pdsch_set[int][];

  localparam int SincHalf = 8;
  localparam int HistLen = 256;

  function new(int unsigned seed);
    rng = new(seed);
    chan_rng = new(seed ^ 32'h5A5A1234);
    pdcch_rng = new(seed ^ 32'h0C0C3E75);
    cell_id = rng.range(0, 1007);
    idle_ssb = new();
    slot_count = 0;
    sample_count = 0;
  endfunction

  // OFDM modulation of a slot grid g[l * 12 * NRB + k] into t (slot length)
  // with unit power per RE at unit power per sample spread over N
  static function void ofdm_modulate(rfl_carrier c, ref real g_re[], ref real g_im[],
                                     ref real t_re[], ref real t_im[]);
    int n = c.fft_size();
    int nsc = 12 * c.nrb;
    int pos = 0, cp, bin;
    real scale = 1.0 / $sqrt(real'(n));
    real b_re[], b_im[];
    t_re = new[c.slot_len()];
    t_im = new[c.slot_len()];
    b_re = new[n];
    b_im = new[n];
    for (int l = 0; l < 14; l++) begin
      foreach (b_re[i]) begin
        b_re[i] = 0.0;
        b_im[i] = 0.0;
      end
      for (int k = 0; k < nsc; k++) begin
        bin = (k - 6 * c.nrb + n) % n;
        b_re[bin] = g_re[l * nsc + k];
        b_im[bin] = g_im[l * nsc + k];
      end
      rfl_fft::run(b_re, b_im, 1);
      cp = c.cp_len(l);
      for (int i = 0; i < cp; i++) begin
        t_re[pos + i] = scale * b_re[n - cp + i];
        t_im[pos + i] = scale * b_im[n - cp + i];
      end
      for (int i = 0; i < n; i++) begin
        t_re[pos + cp + i] = scale * b_re[i];
        t_im[pos + cp + i] = scale * b_im[i];
      end
      pos += cp + n;
    end
  endfunction

  // Restart the carrier phase at every symbol's useful part. A receiver with
  // a free-running oscillator sees symbol l turned by -CARRIER_PHASE times
  // the sample time of its first useful sample.
  function void apply_carrier_phase(rfl_carrier c, ref real t_re[], ref real t_im[]);
    bit [31:0] theta;
    real angle, cs, sn, re, im;
    if (c.carrier_phase == 0) return;
    for (int l = 0; l < 14; l++) begin
      theta = c.carrier_phase * 32'(sample_count + time_offset + c.sym_start(l) + c.cp_len(l));
      angle = -2.0 * RFL_PI * real'(theta) / 4294967296.0;
      cs = $cos(angle);
      sn = $sin(angle);
      for (int i = c.sym_start(l); i < c.sym_start(l + 1); i++) begin
        re = t_re[i] * cs - t_im[i] * sn;
        im = t_re[i] * sn + t_im[i] * cs;
        t_re[i] = re;
        t_im[i] = im;
      end
    end
  endfunction

  // Index of a layer's RE in the per-tag records
  static function int re_index(int sym, int sc, int layer);
    return (layer * 14 + sym) * 1272 + sc;
  endfunction

  function bit tx_sent(bit [7:0] tag, int sym, int sc, int layer);
    return pdsch_set.exists(tag) && pdsch_set[tag][re_index(sym, sc, layer)];
  endfunction

  function void tx_re(bit [7:0] tag, int sym, int sc, output real re, output real im,
                      input int layer = 0);
    int idx = re_index(sym, sc, layer);
    if (!tx_sent(tag, sym, sc, layer)) begin
      $error("rfl_transceiver: no PDSCH symbol sent for tag %0d symbol %0d subcarrier %0d layer %0d",
             tag, sym, sc, layer);
      re = 0.0;
      im = 0.0;
      return;
    end
    re = pdsch_re[tag][idx];
    im = pdsch_im[tag][idx];
  endfunction

  // SSB of 240 subcarriers from subcarrier k0 in symbols l0 to l0 + 3
  function void put_ssb(rfl_carrier c, rfl_rect rect, ref real g_re[], ref real g_im[]);
    int nsc = 12 * c.nrb;
    int k0 = 12 * rect.rb0;
    int l0 = -1;
    int nid1 = cell_id / 3, nid2 = cell_id % 3;
    int v = cell_id % 4;
    int pss[], sss[];
    bit dmrs_bits[];
    int m = 0, l, k;
    real re, im;
    for (int i = 13; i >= 0; i--) if (rect.sym[i]) l0 = i;
    if (l0 < 0) return;
    rfl_pss(nid2, pss);
    rfl_sss(nid1, nid2, sss);
    rfl_gold(rfl_pbch_dmrs_cinit(cell_id, ssb_index), 0, 288, dmrs_bits);
    for (int s = 0; s < 4; s++) begin
      l = l0 + s;
      for (int kk = 0; kk < 240; kk++) begin
        bit pbch_re = 0;
        re = 0.0;
        im = 0.0;
        if (s == 0 && kk >= 56 && kk <= 182) re = pss[kk - 56];
        else if (s == 2 && kk >= 56 && kk <= 182) re = sss[kk - 56];
        else if (s == 1 || s == 3 || (s == 2 && (kk < 48 || kk >= 192))) pbch_re = 1;
        if (pbch_re) begin
          if (kk % 4 == v) begin
            rfl_qpsk(dmrs_bits[2 * m], dmrs_bits[2 * m + 1], re, im);
            m++;
          end else rfl_qpsk(rng.range(0, 1), rng.range(0, 1), re, im);
        end
        k = k0 + kk;
        if (l < 14 && rect.sym[l] && k < nsc) begin
          g_re[l * nsc + k] = re;
          g_im[l * nsc + k] = im;
        end
      end
    end
  endfunction

  // PDCCH with its DMRS on subcarriers 1, 5 and 9 of every CORESET RB. With
  // PDCCH output the DMRS takes the CORESET's own identity, and each segment
  // of its precoder granularity gets its own random phase, so an estimator
  // that interpolates across a segment edge fails.
  function void put_coreset(rfl_carrier c, rfl_job job, int cs, ref real g_re[],
                            ref real g_im[]);
    rfl_rect rect = job.coreset[cs];
    int nsc = 12 * c.nrb;
    int nid = job.pdcch[cs] ? job.cs_nid[cs] : cell_id;
    int size = job.cs_gran[cs] ? rect.nrb : rfl_pdcch_model::bundle_rbs(job.cs_bundle[cs]);
    real seg_re[], seg_im[];
    bit bits[];
    int n, k;
    real re, im, angle;
    seg_re = new[rect.nrb];
    seg_im = new[rect.nrb];
    for (int q = 0; q < rect.nrb; q++) begin
      seg_re[q] = 1.0;
      seg_im[q] = 0.0;
      if (!job.pdcch[cs]) continue;
      if (q % size == 0) angle = 2.0 * RFL_PI * pdcch_rng.uniform();
      seg_re[q] = $cos(angle);
      seg_im[q] = $sin(angle);
    end
    for (int l = 0; l < 14; l++) begin
      if (!rect.sym[l] || rect.nrb == 0) continue;
      rfl_gold(rfl_pdcch_dmrs_cinit(job.slot, l, nid), 0, 6 * (c.crb0 + c.nrb), bits);
      for (int r = rect.rb0; r < rect.rb0 + rect.nrb && r < c.nrb; r++) begin
        for (int i = 0; i < 12; i++) begin
          k = 12 * r + i;
          if (i % 4 == 1) begin
            n = 3 * (c.crb0 + r) + i / 4;
            rfl_qpsk(bits[2 * n], bits[2 * n + 1], re, im);
          end else rfl_qpsk(rng.range(0, 1), rng.range(0, 1), re, im);
          g_re[l * nsc + k] = re * seg_re[r - rect.rb0] - im * seg_im[r - rect.rb0];
          g_im[l * nsc + k] = re * seg_im[r - rect.rb0] + im * seg_re[r - rect.rb0];
        end
      end
    end
  endfunction

  // Draw the tapped delay lines of every antenna pair
  function void draw_channel(rfl_chan_cfg ch);
    real decay = ch.max_delay_samples / 2.0 + 1.0;
    real total, delay, power;
    real delays[$];
    real powers[$];
    int ntaps = (ch.ntaps < 1) ? 1 : ch.ntaps;
    total = 0.0;
    for (int p = 0; p < ntaps; p++) begin
      delay = (p == 0) ? 0.0 : ch.max_delay_samples * chan_rng.uniform();
      power = $exp(-delay / decay);
      delays.push_back(delay);
      powers.push_back(power);
      total += power;
    end
    for (int a = 0; a < 2; a++)
      for (int t = 0; t < 2; t++) begin
        path_delay[a][t].delete();
        path_re[a][t].delete();
        path_im[a][t].delete();
        for (int p = 0; p < ntaps; p++) begin
          real amp = $sqrt(powers[p] / total / 2.0);
          path_delay[a][t].push_back(delays[p]);
          path_re[a][t].push_back(amp * chan_rng.gauss());
          path_im[a][t].push_back(amp * chan_rng.gauss());
        end
      end
  endfunction

  // FIR of one antenna pair, fractional delays by a Hann-windowed sinc
  function void channel_fir(int a, int t, int length, ref real h_re[], ref real h_im[],
                            input real extra_delay = 0.0);
    real x, w, s;
    h_re = new[length];
    h_im = new[length];
    foreach (h_re[n]) begin
      h_re[n] = 0.0;
      h_im[n] = 0.0;
    end
    foreach (path_delay[a][t][p]) begin
      for (int n = 0; n < length; n++) begin
        x = n - path_delay[a][t][p] - extra_delay;
        if (x <= -SincHalf || x >= SincHalf) continue;
        if (x > -1.0e-9 && x < 1.0e-9) s = 1.0;
        else s = $sin(RFL_PI * x) / (RFL_PI * x);
        w = 0.5 * (1.0 + $cos(RFL_PI * x / SincHalf));
        h_re[n] += path_re[a][t][p] * s * w;
        h_im[n] += path_im[a][t][p] * s * w;
      end
    end
  endfunction

  // Random 2x2 unitary matrix from a Gaussian one by Gram-Schmidt
  function void random_unitary(output real u_re[2][2], output real u_im[2][2]);
    real norm, dot_re, dot_im;
    foreach (u_re[t, l]) begin
      u_re[t][l] = chan_rng.gauss();
      u_im[t][l] = chan_rng.gauss();
    end
    norm = $sqrt(u_re[0][0] ** 2 + u_im[0][0] ** 2 + u_re[1][0] ** 2 + u_im[1][0] ** 2);
    for (int t = 0; t < 2; t++) begin
      u_re[t][0] /= norm;
      u_im[t][0] /= norm;
    end
    dot_re = 0.0;
    dot_im = 0.0;
    for (int t = 0; t < 2; t++) begin
      dot_re += u_re[t][0] * u_re[t][1] + u_im[t][0] * u_im[t][1];
      dot_im += u_re[t][0] * u_im[t][1] - u_im[t][0] * u_re[t][1];
    end
    for (int t = 0; t < 2; t++) begin
      u_re[t][1] -= dot_re * u_re[t][0] - dot_im * u_im[t][0];
      u_im[t][1] -= dot_re * u_im[t][0] + dot_im * u_re[t][0];
    end
    norm = $sqrt(u_re[0][1] ** 2 + u_im[0][1] ** 2 + u_re[1][1] ** 2 + u_im[1][1] ** 2);
    for (int t = 0; t < 2; t++) begin
      u_re[t][1] /= norm;
      u_im[t][1] /= norm;
    end
  endfunction

  // Precoder w[t][l] per RB: one per PRG when precoding, else fixed. One
  // layer keeps unit power on one vector, two layers share it equally.
  function void draw_precoders(rfl_carrier c, rfl_job job, rfl_chan_cfg ch,
                               ref real w_re[2][2][], ref real w_im[2][2][]);
    int prg_rbs = job.prg_rbs();
    int last_prg = -1, prg_index;
    real u_re[2][2], u_im[2][2];
    real norm;
    real amp = (job.layers == 2) ? $sqrt(0.5) : 1.0;
    foreach (w_re[t, l]) begin
      w_re[t][l] = new[c.nrb];
      w_im[t][l] = new[c.nrb];
    end
    for (int r = 0; r < c.nrb; r++) begin
      prg_index = (prg_rbs == 0) ? 0 : (c.crb0 + r) / prg_rbs;
      if (!ch.prg_precoder) begin
        foreach (u_re[t, l]) begin
          u_re[t][l] = (t == l) ? 1.0 : 0.0;
          u_im[t][l] = 0.0;
        end
      end else if (prg_index != last_prg) begin
        if (job.layers == 2) random_unitary(u_re, u_im);
        else begin
          u_re[0][0] = chan_rng.gauss();
          u_im[0][0] = chan_rng.gauss();
          u_re[1][0] = chan_rng.gauss();
          u_im[1][0] = chan_rng.gauss();
          norm = $sqrt(u_re[0][0] ** 2 + u_im[0][0] ** 2 + u_re[1][0] ** 2 + u_im[1][0] ** 2);
          for (int t = 0; t < 2; t++) begin
            u_re[t][0] /= norm;
            u_im[t][0] /= norm;
          end
        end
      end
      last_prg = prg_index;
      foreach (u_re[t, l]) begin
        w_re[t][l][r] = amp * u_re[t][l];
        w_im[t][l][r] = amp * u_im[t][l];
      end
    end
  endfunction

  // Add one layer's value on RE index i of both transmit grids
  static function void put_precoded(ref real g_re[2][], ref real g_im[2][], input int i,
                                    input real re, input real im, input real wt_re[2],
                                    input real wt_im[2]);
    for (int t = 0; t < 2; t++) begin
      g_re[t][i] += re * wt_re[t] - im * wt_im[t];
      g_im[t][i] += re * wt_im[t] + im * wt_re[t];
    end
  endfunction

  // True noise and interference covariance per RE at subcarrier k of the
  // last slot, in the units of the demodulated values for an ingress gain
  function void true_cov(rfl_carrier c, int gain, int k, output real r00, output real r11,
                         output real r01_re, output real r01_im);
    real units = real'(c.fft_size()) * (last_scale * $pow(2.0, real'(gain)) / 16.0) ** 2;
    real f = 2.0 * RFL_PI * real'(k - 6 * c.nrb) / real'(c.fft_size());
    real resp_re = 1.0 + intf_tap_re * $cos(f) + intf_tap_im * $sin(f);
    real resp_im = intf_tap_im * $cos(f) - intf_tap_re * $sin(f);
    real pi = last_intf_power * (resp_re ** 2 + resp_im ** 2) /
        (1.0 + intf_tap_re ** 2 + intf_tap_im ** 2);
    r00 = units * (last_noise_power + pi * (intf_coup_re ** 2 + intf_coup_im ** 2));
    r11 = units * (last_noise_power + pi);
    r01_re = units * pi * intf_coup_re;
    r01_im = units * pi * intf_coup_im;
  endfunction

  function void gen_slot(rfl_carrier c, int frame, int slot, rfl_job job, rfl_chan_cfg ch);
    int nsc = 12 * c.nrb;
    int len = c.slot_len();
    bit two_tx = ch.prg_precoder || (job != null && job.pdsch && job.layers == 2);
    int ntx = two_tx ? 2 : 1;
    real drift_end = drift_delay + ch.drift_ppm * 1.0e-6 * real'(c.slot_len());
    int fir_len = int'($ceil(ch.max_delay_samples + ((drift_end > drift_delay) ? drift_end :
                                                     drift_delay))) + SincHalf + 1;
    real hs_re[14][2][2][], hs_im[14][2][2][];
    int sym_of[];
    real cfo_now;
    real g_re[2][], g_im[2][];
    real w_re[2][2][], w_im[2][2][];
    real h_re[2][2][], h_im[2][2][];
    real x_re[2][], x_im[2][];
    real air_re[2][], air_im[2][];
    real snr = $pow(10.0, ch.snr_db / 10.0);
    real noise_sd = $sqrt(1.0 / snr / 2.0);
    real scale = 32768.0 * $pow(10.0, ch.level_dbfs / 20.0) / $sqrt(real'(nsc) / c.fft_size() + 1.0 / snr);
    real intf_sd = 0.0, intf_norm = 1.0;
    real intf_prev_re = 0.0, intf_prev_im = 0.0, i_re, i_im, u_re, u_im;
    real re, im, acc_re, acc_im, phase;
    real wt_re[2], wt_im[2];
    bit [15:0] q[2][2];

    slot_count++;
    chan_rng.reseed(ch.seed * 32'd2654435761 + slot_count);

    for (int t = 0; t < 2; t++) begin
      g_re[t] = new[14 * nsc];
      g_im[t] = new[14 * nsc];
      foreach (g_re[t][i]) begin
        g_re[t][i] = 0.0;
        g_im[t][i] = 0.0;
      end
    end

    // SSB and CORESETs on the first transmit antenna
    if (job != null) begin
      if (job.ssb.nrb > 0 && grid_ssb) put_ssb(c, job.ssb, g_re[0], g_im[0]);
      foreach (job.coreset[i]) put_coreset(c, job, i, g_re[0], g_im[0]);
    end else if (idle_ssb.nrb > 0 && grid_ssb) put_ssb(c, idle_ssb, g_re[0], g_im[0]);

    if (job != null && job.pdsch) begin
      draw_precoders(c, job, ch, w_re, w_im);

      // PDSCH symbols of every layer, kept per tag for tx_re
      pdsch_re[job.tag] = new[2 * 14 * 1272];
      pdsch_im[job.tag] = new[2 * 14 * 1272];
      pdsch_set[job.tag] = new[2 * 14 * 1272];
      for (int l = 0; l < 14; l++)
        for (int k = 0; k < nsc; k++) begin
          if (!job.is_pdsch_re(c, l, k)) continue;
          for (int layer = 0; layer < job.layers; layer++) begin
            int idx = re_index(l, k, layer);
            rfl_qam(job.qm, 6'(rng.next32()), re, im);
            pdsch_re[job.tag][idx] = re;
            pdsch_im[job.tag][idx] = im;
            pdsch_set[job.tag][idx] = 1;
            for (int t = 0; t < 2; t++) begin
              wt_re[t] = w_re[t][layer][k / 12];
              wt_im[t] = w_im[t][layer][k / 12];
            end
            put_precoded(g_re, g_im, l * nsc + k, re, im, wt_re, wt_im);
          end
        end

      // DMRS of every port in use with the power offset of the CDM groups
      // without data, precoded like its layer. The DMRS REs are cleared
      // first, so the DMRS replaces anything else placed there, and ports of
      // one CDM group add up.
      for (int l = 0; l < 14; l++) begin
        bit bits[];
        int p = job.pilots_per_rb();
        int n, k;
        real amp = $sqrt(real'(job.cdm));
        if (!job.dmrs_sym[l]) continue;
        rfl_gold(rfl_pdsch_dmrs_cinit(job.slot, l, job.nid, job.nscid), 0,
                 4 * p * (c.crb0 + c.nrb) + 4, bits);
        for (int layer = 0; layer < job.layers; layer++)
          for (int r = 0; r < c.nrb; r++) begin
            if (!job.rb_allocated(c, r)) continue;
            for (int j = 0; j < p; j++)
              for (int kp = 0; kp < 2; kp++)
                for (int t = 0; t < 2; t++) begin
                  g_re[t][l * nsc + 12 * r + job.pilot_re(j, kp, job.port_of(layer))] = 0.0;
                  g_im[t][l * nsc + 12 * r + job.pilot_re(j, kp, job.port_of(layer))] = 0.0;
                end
          end
        for (int layer = 0; layer < job.layers; layer++) begin
          int port = job.port_of(layer);
          for (int r = 0; r < c.nrb; r++) begin
            if (!job.rb_allocated(c, r)) continue;
            for (int t = 0; t < 2; t++) begin
              wt_re[t] = w_re[t][layer][r];
              wt_im[t] = w_im[t][layer][r];
            end
            for (int j = 0; j < p; j++)
              for (int kp = 0; kp < 2; kp++) begin
                n = p * (c.crb0 + r) + j;
                k = 12 * r + job.pilot_re(j, kp, port);
                rfl_qpsk(bits[2 * (2 * n + kp)], bits[2 * (2 * n + kp) + 1], re, im);
                re *= amp * job.wf(port, kp);
                im *= amp * job.wf(port, kp);
                put_precoded(g_re, g_im, l * nsc + k, re, im, wt_re, wt_im);
              end
          end
        end
      end
    end

    // OFDM modulation per transmit antenna
    for (int t = 0; t < ntx; t++) begin
      ofdm_modulate(c, g_re[t], g_im[t], tx_time_re[t], tx_time_im[t]);
      apply_carrier_phase(c, tx_time_re[t], tx_time_im[t]);
    end
    if (ntx == 1) begin
      tx_time_re[1] = new[len];
      tx_time_im[1] = new[len];
      foreach (tx_time_re[1][i]) begin
        tx_time_re[1][i] = 0.0;
        tx_time_im[1][i] = 0.0;
      end
    end

    // Channel taps, a new draw for every slot unless the slot keeps them
    if (!ch.keep_paths || path_delay[0][0].size() == 0) draw_channel(ch);
    for (int a = 0; a < 2; a++)
      for (int t = 0; t < ntx; t++) channel_fir(a, t, fir_len, h_re[a][t], h_im[a][t]);

    // Channel of every symbol under sample-clock drift, delayed as at its start
    sym_of = new[len];
    for (int l = 0; l < 14; l++) begin
      for (int i = c.sym_start(l); i < c.sym_start(l + 1); i++) sym_of[i] = l;
      if (ch.drift_ppm != 0.0 || drift_delay != 0.0) begin
        if (drift_delay < 0.0) $fatal(1, "rfl_transceiver: drift delay %.3f below zero", drift_delay);
        for (int a = 0; a < 2; a++)
          for (int t = 0; t < ntx; t++)
            channel_fir(a, t, fir_len, hs_re[l][a][t], hs_im[l][a][t], drift_delay);
      end
      drift_delay += ch.drift_ppm * 1.0e-6 * real'(c.cp_len(l) + c.fft_size());
    end

    // Interferer of this slot
    last_scale = scale;
    last_noise_power = 1.0 / snr;
    last_intf_power = 0.0;
    intf_tap_re = 0.0;
    intf_tap_im = 0.0;
    intf_coup_re = 0.0;
    intf_coup_im = 0.0;
    if (ch.interference) begin
      real angle;
      last_intf_power = $pow(10.0, ch.inr_db / 10.0) / snr;
      intf_tap_re = 0.8 * (chan_rng.uniform() - 0.5);
      intf_tap_im = 0.8 * (chan_rng.uniform() - 0.5);
      angle = 2.0 * RFL_PI * chan_rng.uniform();
      intf_coup_re = ch.coupling * $cos(angle);
      intf_coup_im = ch.coupling * $sin(angle);
      intf_norm = $sqrt(1.0 + intf_tap_re ** 2 + intf_tap_im ** 2);
      intf_sd = $sqrt(last_intf_power / 2.0);
    end

    // Input with the previous slot's tail in front
    for (int t = 0; t < ntx; t++) begin
      x_re[t] = new[fir_len + len];
      x_im[t] = new[fir_len + len];
      for (int i = 0; i < fir_len; i++) begin
        int back = hist_re[t].size() - fir_len + i;
        x_re[t][i] = (back >= 0) ? hist_re[t][back] : 0.0;
        x_im[t][i] = (back >= 0) ? hist_im[t][back] : 0.0;
      end
      for (int i = 0; i < len; i++) begin
        x_re[t][fir_len + i] = tx_time_re[t][i];
        x_im[t][fir_len + i] = tx_time_im[t][i];
      end
      hist_re[t].delete();
      hist_im[t].delete();
      for (int i = len - HistLen; i < len; i++) begin
        hist_re[t].push_back(i >= 0 ? tx_time_re[t][i] : 0.0);
        hist_im[t].push_back(i >= 0 ? tx_time_im[t][i] : 0.0);
      end
    end

    // SSB cells through their own channels
    if (air != null) air.render(sample_count, len, air_re, air_im);

    // Channel, noise, interference, CFO, level, DC and quantization
    if (fir_len > HistLen) $fatal(1, "rfl_transceiver: channel of %0d taps", fir_len);
    for (int m = 0; m < len; m++) begin
      cfo_now = (ch.cfo_step_at >= 0 && m >= ch.cfo_step_at) ? ch.cfo_step_hz : ch.cfo_hz;
      phase = 2.0 * RFL_PI * cfo_turns;
      cfo_turns += cfo_now / RFL_FS_HZ;
      cfo_turns -= $floor(cfo_turns);
      i_re = 0.0;
      i_im = 0.0;
      if (ch.interference) begin
        u_re = intf_sd * chan_rng.gauss();
        u_im = intf_sd * chan_rng.gauss();
        i_re = (u_re + intf_tap_re * intf_prev_re - intf_tap_im * intf_prev_im) / intf_norm;
        i_im = (u_im + intf_tap_re * intf_prev_im + intf_tap_im * intf_prev_re) / intf_norm;
        intf_prev_re = u_re;
        intf_prev_im = u_im;
      end
      for (int a = 0; a < 2; a++) begin
        acc_re = noise_sd * chan_rng.gauss();
        acc_im = noise_sd * chan_rng.gauss();
        if (air != null) begin
          acc_re += air_re[a][m];
          acc_im += air_im[a][m];
        end
        if (a == 1) begin
          acc_re += i_re;
          acc_im += i_im;
        end else begin
          acc_re += intf_coup_re * i_re - intf_coup_im * i_im;
          acc_im += intf_coup_re * i_im + intf_coup_im * i_re;
        end
        for (int t = 0; t < ntx; t++)
          if (hs_re[sym_of[m]][a][t].size() > 0)
            for (int n = 0; n < fir_len; n++) begin
              re = x_re[t][fir_len + m - n];
              im = x_im[t][fir_len + m - n];
              acc_re += hs_re[sym_of[m]][a][t][n] * re - hs_im[sym_of[m]][a][t][n] * im;
              acc_im += hs_re[sym_of[m]][a][t][n] * im + hs_im[sym_of[m]][a][t][n] * re;
            end
          else
            for (int n = 0; n < fir_len; n++) begin
              re = x_re[t][fir_len + m - n];
              im = x_im[t][fir_len + m - n];
              acc_re += h_re[a][t][n] * re - h_im[a][t][n] * im;
              acc_im += h_re[a][t][n] * im + h_im[a][t][n] * re;
            end
        re = scale * (acc_re * $cos(phase) - acc_im * $sin(phase)) + ch.dc[a][0];
        im = scale * (acc_re * $sin(phase) + acc_im * $cos(phase)) + ch.dc[a][1];
        q[a][0] = quantize(re);
        q[a][1] = quantize(im);
      end
      samples.push_back({q[1][1], q[1][0], q[0][1], q[0][0]});
    end
    sample_count += len;
  endfunction

  static function bit [15:0] quantize(real value);
    real r = $floor(value + 0.5);
    if (r > 32767.0) r = 32767.0;
    if (r < -32768.0) r = -32768.0;
    return 16'(int'(r));
  endfunction
endclass
