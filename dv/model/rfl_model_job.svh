// Job descriptor and random job generator

// Default coefficient set numbers, see rfl_wiener::make_default
localparam int RFL_WSET_T1_INTERIOR = 0;
localparam int RFL_WSET_T1_LEFT = 1;
localparam int RFL_WSET_T1_RIGHT = 2;
localparam int RFL_WSET_T1_RIGHT_SHORT = 3;
localparam int RFL_WSET_T2_INTERIOR = 4;
localparam int RFL_WSET_T2_LEFT = 5;
localparam int RFL_WSET_T2_RIGHT = 6;
localparam int RFL_WSET_T2_RIGHT_SHORT = 7;

class rfl_job;
  bit [7:0] tag;
  int frame;
  int slot;
  bit pdsch;
  bit pending;
  bit pbch;
  rfl_rect ssb;
  rfl_rect coreset[2];
  rfl_rect rm[2];

  // PDCCH output of each CORESET: flag, DMRS identity, bundle and granularity
  bit pdcch[2];
  int cs_nid[2];
  int cs_bundle[2];
  bit cs_gran[2];
  bit [105:0] alloc;
  bit [13:0] pdsch_sym;
  bit [13:0] dmrs_sym;
  int dmrs_type = 1;
  int layers = 1;
  int port0;
  int port1;
  int cdm = 1;
  int nscid;
  int nid;
  int prg;
  int rbg = 2;
  int wset_interior;
  int wset_left;
  int wset_right;

  // Transmitter only: bits per PDSCH symbol (2, 4 or 6), not a register field
  int qm = 2;

  function new();
    ssb = new();
    foreach (coreset[i]) coreset[i] = new();
    foreach (rm[i]) rm[i] = new();
  endfunction

  function bit [31:0] reg_word(int addr);
    bit [31:0] value = 0;
    if (addr >= 'h160 && addr <= 'h184) addr -= 'h40;
    case (addr)
      'h100: begin
        value[7:0] = tag;
        value[12:8] = slot[4:0];
        value[25:16] = frame[9:0];
      end
      'h104: value[4:0] = {pdcch[1], pdcch[0], pbch, pending, pdsch};
      'h108: value = ssb.word();
      'h10C: value = coreset[0].word();
      'h110: value = coreset[1].word();
      'h114, 'h118: begin
        int cs = (addr - 'h114) / 4;
        value[15:0] = cs_nid[cs][15:0];
        value[17:16] = cs_bundle[cs][1:0];
        value[20] = cs_gran[cs];
      end
      'h120: value = alloc[31:0];
      'h124: value = alloc[63:32];
      'h128: value = alloc[95:64];
      'h12C: value[9:0] = alloc[105:96];
      'h130: begin
        value[13:0] = pdsch_sym;
        value[29:16] = dmrs_sym;
      end
      'h134: begin
        value[0] = (dmrs_type == 2);
        value[1] = (layers == 2);
        value[6:4] = port0[2:0];
        value[10:8] = port1[2:0];
        value[13:12] = cdm[1:0];
        value[16] = nscid[0];
        value[21:20] = prg[1:0];
        value[28:24] = rbg[4:0];
      end
      'h138: value[15:0] = nid[15:0];
      'h13C: begin
        value[2:0] = wset_interior[2:0];
        value[6:4] = wset_left[2:0];
        value[10:8] = wset_right[2:0];
      end
      'h140: value = rm[0].word();
      'h144: value = rm[1].word();
      default: value = 0;
    endcase
    return value;
  endfunction

  // Port and CDM-group check of one port in use
  function bit port_valid(int port);
    if (dmrs_type == 1 && port > 3) return 0;
    if (dmrs_type != 1 && port > 5) return 0;
    if (cdm == 0) return 0;
    if (dmrs_type == 1 && cdm == 3) return 0;
    if (port / 2 >= cdm) return 0;
    return 1;
  endfunction

  // PDSCH-part check of JOB_PUSH and ATTACH
  function bit pdsch_valid(rfl_carrier c);
    if (alloc == 0) return 0;
    for (int r = c.nrb; r < 106; r++) if (alloc[r]) return 0;
    if (pdsch_sym == 0 || dmrs_sym == 0) return 0;
    if ((dmrs_sym & ~pdsch_sym) != 0) return 0;
    if (!port_valid(port0)) return 0;
    if (layers == 2 && (!port_valid(port1) || port1 == port0)) return 0;
    if (prg == 3) return 0;
    if (rbg < 2 || rbg > 16) return 0;
    return 1;
  endfunction

  // Descriptor check of JOB_PUSH
  function bit valid(rfl_carrier c);
    if (slot >= c.slots_per_frame()) return 0;
    if (pending && !pdsch) return 0;
    if (pdsch && !pending && !pdsch_valid(c)) return 0;
    foreach (coreset[cs])
      if (pdcch[cs] && (coreset[cs].nrb == 0 || coreset[cs].sym == 0 ||
                        coreset[cs].rb0 + coreset[cs].nrb > c.nrb))
        return 0;
    return 1;
  endfunction

  function rfl_job copy();
    rfl_job other = new();
    other.tag = tag;
    other.frame = frame;
    other.slot = slot;
    other.pdsch = pdsch;
    other.pending = pending;
    other.pbch = pbch;
    other.ssb = ssb.copy();
    foreach (coreset[i]) other.coreset[i] = coreset[i].copy();
    foreach (rm[i]) other.rm[i] = rm[i].copy();
    other.pdcch = pdcch;
    other.cs_nid = cs_nid;
    other.cs_bundle = cs_bundle;
    other.cs_gran = cs_gran;
    other.alloc = alloc;
    other.pdsch_sym = pdsch_sym;
    other.dmrs_sym = dmrs_sym;
    other.dmrs_type = dmrs_type;
    other.layers = layers;
    other.port0 = port0;
    other.port1 = port1;
    other.cdm = cdm;
    other.nscid = nscid;
    other.nid = nid;
    other.prg = prg;
    other.rbg = rbg;
    other.wset_interior = wset_interior;
    other.wset_left = wset_left;
    other.wset_right = wset_right;
    other.qm = qm;
    return other;
  endfunction

  function string sprint();
    return $sformatf({"tag %0d frame %0d slot %0d pdsch %0d pending %0d alloc %h sym %h dmrs %h ",
                      "type %0d layers %0d ports %0d/%0d cdm %0d nscid %0d nid %0d prg %0d rbg %0d ",
                      "sets %0d/%0d/%0d ",
                      "ssb %0d+%0d/%h cs0 %0d+%0d/%h cs1 %0d+%0d/%h rm0 %0d+%0d/%h rm1 %0d+%0d/%h"},
                     tag, frame, slot, pdsch, pending, alloc, pdsch_sym, dmrs_sym, dmrs_type, layers,
                     port0, port1, cdm, nscid, nid, prg, rbg, wset_interior, wset_left, wset_right, ssb.rb0,
                     ssb.nrb, ssb.sym, coreset[0].rb0, coreset[0].nrb, coreset[0].sym,
                     coreset[1].rb0, coreset[1].nrb, coreset[1].sym, rm[0].rb0, rm[0].nrb,
                     rm[0].sym, rm[1].rb0, rm[1].nrb, rm[1].sym);
  endfunction

  // Derived quantities of the receiver processing

  function int pilots_per_rb();
    return (dmrs_type == 1) ? 3 : 2;
  endfunction

  function int filter_taps();
    return (dmrs_type == 1) ? 8 : 6;
  endfunction

  // Port of a layer
  function int port_of(int layer);
    return (layer == 0) ? port0 : port1;
  endfunction

  // Subcarrier offset delta of a port
  function int delta(int port);
    return (dmrs_type == 1) ? port / 2 : 2 * (port / 2);
  endfunction

  // Weight w_f(k') of a port
  function real wf(int port, int kp);
    return (port % 2 == 1 && kp == 1) ? -1.0 : 1.0;
  endfunction

  // CDM group of subcarrier i (0 to 11) of an RB
  function int cdm_group(int i);
    return (dmrs_type == 1) ? i % 2 : (i % 6) / 2;
  endfunction

  // PRG size in RBs, 0 for wideband
  function int prg_rbs();
    return (prg == 0) ? 2 : (prg == 1) ? 4 : 0;
  endfunction

  // Offset in an RB of the first subcarrier of pilot pair j of a port
  function int pilot_offset(int j, int port);
    return (dmrs_type == 1) ? 4 * j + delta(port) : 6 * j + delta(port);
  endfunction

  // Offset in an RB of subcarrier k' of pilot pair j of a port
  function int pilot_re(int j, int kp, int port);
    return pilot_offset(j, port) + ((dmrs_type == 1) ? 2 * kp : kp);
  endfunction

  function bit rb_allocated(rfl_carrier c, int r);
    return r >= 0 && r < c.nrb && r < 106 && alloc[r];
  endfunction

  function bit rate_matched(int r, int l);
    return ssb.covers(r, l) || coreset[0].covers(r, l) || coreset[1].covers(r, l) ||
           rm[0].covers(r, l) || rm[1].covers(r, l);
  endfunction

  // Subcarrier k of symbol l is a PDSCH RE
  function bit is_pdsch_re(rfl_carrier c, int l, int k);
    int r = k / 12;
    if (!pdsch || !pdsch_sym[l]) return 0;
    if (!rb_allocated(c, r)) return 0;
    if (dmrs_sym[l] && cdm_group(k % 12) < cdm) return 0;
    if (rate_matched(r, l)) return 0;
    return 1;
  endfunction

  // Segments: runs of allocated RBs cut at PRG boundaries
  function void segments(rfl_carrier c, output int first[$], output int count[$]);
    int size = prg_rbs();
    first.delete();
    count.delete();
    for (int r = 0; r < c.nrb; r++) begin
      if (!rb_allocated(c, r)) continue;
      if (r > 0 && rb_allocated(c, r - 1) && !(size != 0 && ((c.crb0 + r) % size) == 0))
        count[count.size() - 1]++;
      else begin
        first.push_back(r);
        count.push_back(1);
      end
    end
  endfunction
endclass

class rfl_job_gen;
  rfl_rng rng;

  // Shares of jobs with each optional feature, in percent
  int pct_pending = 0;
  int pct_ssb = 30;
  int pct_coreset = 50;
  int pct_rm = 30;
  int pct_type_b = 20;
  int pct_two_layers = 0;

  // Keep to allocations whose segments suit the default coefficient sets
  bit sets_aware = 1;

  function new(int unsigned seed);
    rng = new(seed);
  endfunction

  function bit [13:0] sym_range(int first, int count);
    bit [13:0] mask = 0;
    for (int l = first; l < first + count && l < 14; l++) mask[l] = 1;
    return mask;
  endfunction

  function bit [105:0] random_alloc(rfl_carrier c);
    bit [105:0] alloc = 0;
    int mode = rng.range(0, 9);
    int lo, hi, r;
    if (mode == 0) begin
      for (r = 0; r < c.nrb; r++) alloc[r] = 1;
    end else if (mode <= 3) begin
      lo = rng.chance(40) ? 0 : rng.range(0, c.nrb - 1);
      hi = rng.chance(40) ? c.nrb - 1 : rng.range(lo, c.nrb - 1);
      for (r = lo; r <= hi; r++) alloc[r] = 1;
    end else begin
      // Runs with gaps, often from RB 0 or to the last RB
      r = rng.chance(50) ? 0 : rng.range(0, 8);
      while (r < c.nrb) begin
        int run = rng.range(1, 10);
        for (int i = 0; i < run && r < c.nrb; i++) alloc[r++] = 1;
        r += rng.range(1, 6);
      end
      if (rng.chance(50)) alloc[c.nrb - 1] = 1;
    end
    if (alloc == 0) alloc[rng.range(0, c.nrb - 1)] = 1;
    return alloc;
  endfunction

  // Trim two-RB segments under PRG 4 RB or wideband to one RB, because the
  // long right edge set assumes a window of at least T pilots.
  function void fit_segments(rfl_carrier c, rfl_job job);
    int first[$], count[$];
    if (job.prg == 0) return;
    job.segments(c, first, count);
    foreach (first[i])
      if (count[i] == 2) begin
        if (first[i] + 1 == c.nrb - 1) job.alloc[first[i]] = 0;
        else job.alloc[first[i] + 1] = 0;
      end
  endfunction

  function void random_dmrs(rfl_job job);
    int first, length, l0, extra;
    int positions[$];
    if (rng.chance(pct_type_b)) begin
      // Mapping type B, DMRS on the first PDSCH symbol
      length = rng.range(4, 12);
      first = rng.range(0, 14 - length);
      job.pdsch_sym = sym_range(first, length);
      job.dmrs_sym = 0;
      job.dmrs_sym[first] = 1;
      if (length >= 7 && rng.chance(60)) job.dmrs_sym[first + rng.range(4, length - 1)] = 1;
      return;
    end
    // Mapping type A
    l0 = rng.range(2, 3);
    first = rng.range(0, l0);
    length = rng.chance(70) ? 14 - first : rng.range(l0 - first + 2, 14 - first);
    job.pdsch_sym = sym_range(first, length);
    extra = rng.range(0, 3);
    case (extra)
      1: positions = '{l0, 11};
      2: positions = '{l0, 7, 11};
      3: positions = '{l0, 5, 8, 11};
      default: positions = '{l0};
    endcase
    job.dmrs_sym = 0;
    foreach (positions[i]) if (job.pdsch_sym[positions[i]]) job.dmrs_sym[positions[i]] = 1;
    job.dmrs_sym[l0] = 1;
  endfunction

  // Two distinct ports of the CDM groups without data
  function void random_ports(rfl_job job);
    job.layers = 2;
    job.port1 = rng.range(0, 2 * job.cdm - 2);
    if (job.port1 >= job.port0) job.port1++;
  endfunction

  function void random_rect(rfl_carrier c, rfl_rect rect, int max_rbs, bit [13:0] mask);
    rect.rb0 = rng.range(0, c.nrb - 1);
    rect.nrb = rng.range(1, max_rbs);
    if (rect.rb0 + rect.nrb > c.nrb) rect.nrb = c.nrb - rect.rb0;
    rect.sym = mask;
    if (mask == 0) rect.nrb = 0;
  endfunction

  function rfl_job random_job(rfl_carrier c, int frame, int slot, bit [7:0] tag);
    rfl_job job = new();
    int starts[$];
    int length;
    bit [13:0] mask;
    job.tag = tag;
    job.frame = frame;
    job.slot = slot;
    job.pdsch = 1;
    job.pending = rng.chance(pct_pending);
    job.pbch = 0;
    job.layers = 1;
    job.qm = 2 * rng.range(1, 3);

    // DMRS and ports
    job.dmrs_type = rng.range(1, 2);
    random_dmrs(job);
    job.cdm = (job.dmrs_type == 1) ? rng.range(1, 2) : rng.range(1, 3);
    job.port0 = rng.range(0, 2 * job.cdm - 1);
    job.port1 = job.port0;
    if (pct_two_layers > 0 && rng.chance(pct_two_layers)) random_ports(job);
    job.nscid = rng.range(0, 1);
    job.nid = rng.range(0, 65535);
    job.prg = rng.range(0, 2);
    job.rbg = rng.range(2, 16);

    // Allocation
    job.alloc = random_alloc(c);
    if (sets_aware) fit_segments(c, job);

    // Coefficient sets of rfl_wiener::make_default
    if (job.dmrs_type == 1) begin
      job.wset_interior = RFL_WSET_T1_INTERIOR;
      job.wset_left = RFL_WSET_T1_LEFT;
      job.wset_right = (job.prg == 0) ? RFL_WSET_T1_RIGHT_SHORT : RFL_WSET_T1_RIGHT;
    end else begin
      job.wset_interior = RFL_WSET_T2_INTERIOR;
      job.wset_left = RFL_WSET_T2_LEFT;
      job.wset_right = (job.prg == 0) ? RFL_WSET_T2_RIGHT_SHORT : RFL_WSET_T2_RIGHT;
    end

    // CORESETs in the first symbols, clear of the DMRS
    if (rng.chance(pct_coreset)) begin
      mask = sym_range(0, rng.range(1, 3)) & ~job.dmrs_sym;
      random_rect(c, job.coreset[0], 48, mask);
      if (rng.chance(30)) begin
        mask = sym_range(rng.range(0, 1), rng.range(1, 2)) & ~job.dmrs_sym;
        random_rect(c, job.coreset[1], 24, mask);
      end
    end

    // SSB of 20 RBs in four symbols clear of the DMRS
    if (c.nrb >= 20 && rng.chance(pct_ssb)) begin
      for (int l = 0; l <= 10; l++) if ((sym_range(l, 4) & job.dmrs_sym) == 0) starts.push_back(l);
      if (starts.size() > 0) begin
        job.ssb.rb0 = rng.range(0, c.nrb - 20);
        job.ssb.nrb = 20;
        job.ssb.sym = sym_range(starts[rng.range(0, starts.size() - 1)], 4);
      end
    end

    // Rate-matching patterns anywhere
    foreach (job.rm[i])
      if (rng.chance(pct_rm)) begin
        length = rng.range(1, 6);
        random_rect(c, job.rm[i], 8, sym_range(rng.range(0, 14 - length), length));
      end
    return job;
  endfunction
endclass
