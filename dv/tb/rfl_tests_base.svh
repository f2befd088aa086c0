// Test base and shared steps

virtual class rfl_test;
  rfl_env env;
  string name;

  function new(rfl_env env, string name);
    this.env = env;
    this.name = name;
  endfunction

  pure virtual task run();

  function rfl_carrier carrier(int mu, int nrb, int crb0 = 0, int win = 16);
    rfl_carrier c = new();
    c.mu = mu;
    c.nrb = nrb;
    c.crb0 = crb0;
    c.win = win;
    return c;
  endfunction

  // Cover points of the jobs that completed and were compared
  function void report_cover();
    int type1 = 0, type2 = 0, add_dmrs = 0, ssb_overlap = 0, coreset = 0, rm = 0;
    int low_edge = 0, high_edge = 0, prg2 = 0, prg4 = 0, wide = 0, precoded = 0;
    int cdm[4], ports[6], qm[7], pending = 0, n = 0;
    foreach (cdm[i]) cdm[i] = 0;
    foreach (ports[i]) ports[i] = 0;
    foreach (qm[i]) qm[i] = 0;
    foreach (env.sb.by_push[i]) begin
      rfl_tb_job j = env.sb.by_push[i];
      rfl_job r = j.rx_job;
      int dmrs_count = 0;
      bit overlap = 0;
      if (!j.checked || !j.status_seen || j.code != ST_DONE || r == null || !r.pdsch) continue;
      n++;
      if (r.dmrs_type == 1) type1++;
      else type2++;
      for (int l = 0; l < 14; l++) if (r.dmrs_sym[l]) dmrs_count++;
      if (dmrs_count > 1) add_dmrs++;
      for (int rb = r.ssb.rb0; rb < r.ssb.rb0 + r.ssb.nrb; rb++)
        if (r.rb_allocated(j.c, rb) && (r.ssb.sym & r.pdsch_sym) != 0) overlap = 1;
      if (overlap) ssb_overlap++;
      if (r.coreset[0].nrb > 0 || r.coreset[1].nrb > 0) coreset++;
      if (r.rm[0].nrb > 0 || r.rm[1].nrb > 0) rm++;
      if (r.alloc[0]) low_edge++;
      if (r.alloc[j.c.nrb-1]) high_edge++;
      if (r.prg == 0) prg2++;
      else if (r.prg == 1) prg4++;
      else wide++;
      if (j.plan.ch.prg_precoder && r.prg != 2) precoded++;
      cdm[r.cdm]++;
      ports[r.port0]++;
      qm[r.qm]++;
      if (j.job.pending) pending++;
    end
    rfl_log::info($sformatf({"cover: %0d jobs, type 1 %0d, type 2 %0d, additional DMRS %0d, ",
                             "SSB overlap %0d, CORESET %0d, RM pattern %0d, RB 0 %0d, last RB %0d, ",
                             "PRG 2 %0d, PRG 4 %0d, wideband %0d, precoded per PRG %0d, ",
                             "CDM 1/2/3 %0d/%0d/%0d, ports 0-5 %0d/%0d/%0d/%0d/%0d/%0d, ",
                             "QPSK/16QAM/64QAM %0d/%0d/%0d, attached %0d"},
                            n, type1, type2, add_dmrs, ssb_overlap, coreset, rm, low_edge,
                            high_edge, prg2, prg4, wide, precoded, cdm[1], cdm[2], cdm[3],
                            ports[0], ports[1], ports[2], ports[3], ports[4], ports[5], qm[2],
                            qm[4], qm[6], pending));
  endfunction

  // Count the finished jobs with a status code
  function int count_code(int code);
    int n = 0;
    foreach (env.sb.by_push[i])
      if (env.sb.by_push[i].status_seen && env.sb.by_push[i].code == code) n++;
    return n;
  endfunction

  function rfl_tb_job job_of(rfl_slot_plan p);
    if (p.job == null || !env.sb.jobs.exists(int'(p.job.tag))) return null;
    return env.sb.jobs[int'(p.job.tag)];
  endfunction

  // Expect a job of a plan to have finished with a code
  function void expect_code(rfl_slot_plan p, int code);
    rfl_tb_job j = job_of(p);
    if (j == null) rfl_log::error($sformatf("slot %0d: no job was pushed", p.seq));
    else if (!j.status_seen)
      rfl_log::error($sformatf("%s: no status, expected %s", j.name(), rfl_status_name(code)));
    else if (j.code != code)
      rfl_log::error($sformatf("%s: status %s, expected %s", j.name(), rfl_status_name(j.code),
                               rfl_status_name(code)));
    else rfl_log::info($sformatf("%s: %s as expected", j.name(), rfl_status_name(code)));
  endfunction

  function void expect_event(int ev);
    if (!env.fw.seen_events[ev])
      rfl_log::error($sformatf("event %s expected, never seen", rfl_event_name(ev)));
    else rfl_log::info($sformatf("event %s seen as expected", rfl_event_name(ev)));
  endfunction
endclass
