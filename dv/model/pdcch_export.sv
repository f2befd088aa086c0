// PDCCH DMRS export for the Python cross-check

program pdcch_export;
  import rfl_model_pkg::*;

  string outdir;
  int fd;
  rfl_rng rng;

  // One CORESET symbol: the receiver model's r(m_n) and the transmitter's grid
  task automatic export_case(int mu, int nrb_carrier, int crb0, int slot, int sym, int nid,
                             int rb0, int nrb);
    rfl_carrier c = new();
    rfl_job job = new();
    rfl_transceiver tx = new(32'(nid + 1));
    real r_re[], r_im[], g_re[], g_im[];
    string line = "";
    int nsc;
    c.mu = mu;
    c.nrb = nrb_carrier;
    c.crb0 = crb0;
    nsc = 12 * c.nrb;
    job.slot = slot;
    job.coreset[0].rb0 = rb0;
    job.coreset[0].nrb = nrb;
    job.coreset[0].sym = 14'(1 << sym);
    job.cs_nid[0] = nid;
    rfl_pdcch_model::dmrs(c, job, 0, sym, r_re, r_im);

    // The transmitter takes the cell's identity when the flag is clear
    tx.cell_id = nid;
    g_re = new[14 * nsc];
    g_im = new[14 * nsc];
    tx.put_coreset(c, job, 0, g_re, g_im);
    foreach (r_re[n]) begin
      int k = rfl_pdcch_model::dmrs_sc(job, 0, n);
      line = {line, $sformatf(" %0d %0d %0d %0d %0d", k, (r_re[n] > 0.0) ? 1 : -1,
                              (r_im[n] > 0.0) ? 1 : -1, (g_re[sym * nsc + k] > 0.0) ? 1 : -1,
                              (g_im[sym * nsc + k] > 0.0) ? 1 : -1)};
    end
    $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d%s", slot, sym, nid, crb0, rb0, nrb, nrb_carrier,
              line);
  endtask

  initial begin
    int count = 0;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    rng = new(32'h9DCC);
    fd = $fopen({outdir, "/pdcch_dmrs.txt"}, "w");
    if (fd == 0) $fatal(1, "pdcch_export: cannot write %s/pdcch_dmrs.txt", outdir);

    // Directed corners: identities 0 and 65535, both carrier edges, last slot
    export_case(0, 106, 0, 0, 0, 0, 0, 6);
    export_case(0, 106, 0, 9, 13, 65535, 100, 6);
    export_case(1, 51, 274, 19, 2, 1007, 45, 6);
    export_case(1, 51, 12, 7, 1, 40000, 0, 51);
    count = 4;

    // Random cases
    for (int i = 0; i < 40; i++) begin
      int mu, nrb_carrier, rb0;
      mu = rng.range(0, 1);
      nrb_carrier = rng.range(6, (mu == 0) ? 106 : 51);
      rb0 = rng.range(0, nrb_carrier - 1);
      export_case(mu, nrb_carrier, rng.range(0, 274), rng.range(0, (mu == 0) ? 9 : 19),
                  rng.range(0, 13), rng.range(0, 65535), rb0, rng.range(1, nrb_carrier - rb0));
      count++;
    end
    $fclose(fd);
    $display("pdcch_export: %0d CORESET symbols written", count);
    $finish;
  end
endprogram
