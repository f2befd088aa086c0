// Functional coverage of the slots a test runs

`ifdef RFL_COVERAGE
class rfl_coverage;
  rfl_job job;
  rfl_carrier c;
  int first_rb;
  int last_rb;
  int alloc_rbs;
  int dmrs_count;
  int coresets;
  int rm_count;
  int ssb_kind;
  int status_code;
  int event_index;

  covergroup cg_job;
    cp_mu : coverpoint c.mu {bins khz15 = {0}; bins khz30 = {1};}
    cp_nrb : coverpoint c.nrb {bins narrow = {[1:24]}; bins middle = {[25:51]}; bins wide = {[52:106]};}
    cp_pdsch : coverpoint {job.pdsch, job.pending} {bins none = {2'b00}; bins direct = {2'b10};
                                                     bins pending = {2'b11};}
    cp_pbch : coverpoint job.pbch {bins off = {0}; bins on = {1};}
    cp_coresets : coverpoint coresets {bins none = {0}; bins one = {1}; bins two = {2};}
    cp_gran0 : coverpoint job.cs_gran[0] iff (job.pdcch[0]) {bins bundle = {0}; bins all_rbs = {1};}
    cp_gran1 : coverpoint job.cs_gran[1] iff (job.pdcch[1]) {bins bundle = {0}; bins all_rbs = {1};}
    cp_bundle : coverpoint job.cs_bundle[0] iff (job.pdcch[0]) {bins size[] = {[0:3]};}
    cp_ssb : coverpoint ssb_kind {bins none = {0}; bins beside = {1}; bins overlap = {2};}
    cp_rm : coverpoint rm_count {bins none = {0}; bins one = {1}; bins two = {2};}
    x_mu_pdsch : cross cp_mu, cp_pdsch;
  endgroup

  covergroup cg_pdsch;
    cp_mu : coverpoint c.mu {bins khz15 = {0}; bins khz30 = {1};}
    cp_start : coverpoint first_rb {bins carrier_low = {0}; bins interior = {[1:105]};}
    cp_end : coverpoint (last_rb == c.nrb - 1) {bins interior = {0}; bins carrier_high = {1};}
    cp_length : coverpoint alloc_rbs {
      bins one = {1}; bins short_run = {[2:12]}; bins mid_run = {[13:50]}; bins long_run = {[51:106]};
    }
    x_edges : cross cp_start, cp_end;
    cp_type : coverpoint job.dmrs_type {bins type1 = {1}; bins type2 = {2};}
    cp_port0 : coverpoint job.port0 {bins port[] = {[0:5]};}
    cp_cdm : coverpoint job.cdm {bins groups[] = {[1:3]};}
    cp_dmrs : coverpoint dmrs_count {bins positions[] = {[1:4]};}
    cp_layers : coverpoint job.layers {bins one = {1}; bins two = {2};}
    cp_prg : coverpoint job.prg {bins rb2 = {0}; bins rb4 = {1}; bins wideband = {2};}
    x_type_layers : cross cp_type, cp_layers;
    x_type_cdm : cross cp_type, cp_cdm;
    x_mu_layers : cross cp_mu, cp_layers;
  endgroup

  covergroup cg_status;
    cp_code : coverpoint status_code {
      bins done = {0}; bins late = {1}; bins no_context = {2}; bins aborted = {3}; bins attach_missed = {4};
    }
  endgroup

  covergroup cg_event;
    cp_event : coverpoint event_index {bins index[] = {[0:EV_COUNT-1]};}
  endgroup

  static rfl_coverage single;

  // One collector for the whole test
  static function rfl_coverage get();
    if (single == null) single = new();
    return single;
  endfunction

  function new();
    cg_job = new();
    cg_pdsch = new();
    cg_status = new();
    cg_event = new();
  endfunction

  // Sample an accepted job with its carrier
  function void sample_job(rfl_job j, rfl_carrier carrier);
    job = j;
    c = carrier;
    first_rb = -1;
    last_rb = -1;
    alloc_rbs = 0;
    for (int r = 0; r < carrier.nrb; r++)
      if (j.alloc[r]) begin
        if (first_rb < 0) first_rb = r;
        last_rb = r;
        alloc_rbs++;
      end
    dmrs_count = $countones(j.dmrs_sym);
    coresets = int'(j.pdcch[0]) + int'(j.pdcch[1]);
    rm_count = int'(j.rm[0].nrb > 0) + int'(j.rm[1].nrb > 0);
    ssb_kind = 0;
    if (j.ssb.nrb > 0) begin
      ssb_kind = 1;
      for (int r = j.ssb.rb0; r < j.ssb.rb0 + j.ssb.nrb && r < 106; r++)
        if (j.alloc[r] && (j.ssb.sym & j.pdsch_sym) != 0) ssb_kind = 2;
    end
    cg_job.sample();
    if (j.pdsch && !j.pending && alloc_rbs > 0) cg_pdsch.sample();
  endfunction

  function void sample_status(int code);
    status_code = code;
    cg_status.sample();
  endfunction

  function void sample_events(bit [31:0] events);
    for (int i = 0; i < EV_COUNT; i++)
      if (events[i]) begin
        event_index = i;
        cg_event.sample();
      end
  endfunction
endclass
`endif
