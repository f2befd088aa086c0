// Control-stream sink and checker

localparam int CS_KIND_CORESET0 = 0;
localparam int CS_KIND_CORESET1 = 1;
localparam int CS_KIND_PBCH = 2;

// One packet of the control stream, decoded
class rfl_cs_packet;
  int kind;
  bit [7:0] tag;
  int exponent;
  int sym = -1;
  bit aborted = 0;
  bit closed = 0;
  rfl_beat beats[$];
  longint unsigned first_cycle;
  longint unsigned last_cycle;

  // Decoded REs, one entry per complete RE
  int sc[$];
  real y_re[2][$];
  real y_im[2][$];
  real h_re[2][$];
  real h_im[2][$];
  real noise[$];

  function string name();
    string kinds[4] = '{"CORESET 0", "CORESET 1", "PBCH", "kind 3"};
    return $sformatf("%s packet tag %0d symbol %0d", kinds[kind], tag, sym);
  endfunction

  function int res();
    return sc.size();
  endfunction
endclass

virtual class rfl_cs_listener;
  pure virtual function void on_packet(rfl_cs_packet p);
endclass

class rfl_cs_checker;
  virtual rfl_axis_if vif;
  virtual rfl_sys_if sys;
  rfl_rng rng;
  rfl_cs_listener listener;

  // Ready pattern, as in the data sink
  int ready_pct = 100;
  int max_run = 1;
  bit hold_low = 0;

  // Packets seen, the open one, and figures
  rfl_cs_packet open;
  rfl_cs_packet packets[$];
  longint unsigned beats = 0;
  longint unsigned stall_cycles = 0;
  int aborts = 0;
  int errors = 0;
  int last_pbch_sym[int];
  int last_pdcch_sym[int];
  longint unsigned last_cycle_of_tag[int];

  function new(virtual rfl_axis_if vif, virtual rfl_sys_if sys, int unsigned seed);
    this.vif = vif;
    this.sys = sys;
    rng = new(seed);
  endfunction

  function void set_backpressure(int ready_pct, int max_run = 1);
    this.ready_pct = ready_pct;
    this.max_run = max_run;
  endfunction

  function void fail(string msg);
    errors++;
    rfl_log::error({"control stream: ", msg});
  endfunction

  // Packets of one kind and tag, in order of arrival
  function void find(int kind, bit [7:0] tag, output rfl_cs_packet list[$]);
    list.delete();
    foreach (packets[i]) if (packets[i].kind == kind && packets[i].tag == tag) list.push_back(packets[i]);
  endfunction

  task run();
    bit ready = 1'b1, next;
    bit held = 0;
    bit [80:0] held_payload;
    int run_left = 0;
    vif.tready = 1'b1;
    rfl_clock::to_sample();
    forever begin
      if (sys.rst_n !== 1'b1) begin
        // The hardware reset may cut a packet
        open = null;
        held = 0;
      end else begin
        // Hold a presented beat until it is taken
        if (held && (vif.tvalid !== 1'b1 || {vif.tdata, vif.tlast, vif.tuser} !== held_payload))
          fail("beat withdrawn or changed before it was taken");
        if (vif.tvalid === 1'b1 && ready) begin
          rfl_beat beat = new();
          beat.tdata = vif.tdata;
          beat.tlast = vif.tlast;
          beat.tuser = vif.tuser;
          beat.cycle = rfl_log::now();
          beats++;
          on_beat(beat);
          held = 0;
        end else if (vif.tvalid === 1'b1) begin
          stall_cycles++;
          held = 1;
          held_payload = {vif.tdata, vif.tlast, vif.tuser};
        end else held = 0;
      end

      // Draw the next ready value, applied in the middle of the cycle with
      // the other inputs rather than in a time slot of its own
      if (hold_low) next = 1'b0;
      else if (ready_pct >= 100) next = 1'b1;
      else if (run_left > 0) begin
        run_left--;
        next = ready;
      end else begin
        next = rng.range(0, 99) < ready_pct;
        run_left = rng.range(0, max_run - 1);
      end
      if (next != ready) begin
        #(rfl_clock::Period - rfl_clock::Rise + 1);
        vif.tready = next;
        ready = next;
        #(rfl_clock::Rise - 1);
      end else #(rfl_clock::Period);
    end
  endtask

  // Beat format, packet boundaries and order within each source
  function void on_beat(rfl_beat beat);
    int kind = int'(beat.tuser[10:9]);
    int exponent = int'($signed(beat.tuser[15:11]));
    bit second;
    real v0_re, v0_im, v1_re, v1_im, noise;
    int sym, sc;

    if (kind == 3) fail($sformatf("beat with kind 3, TUSER 0x%04h", beat.tuser));

    // A new packet starts only after a TLAST
    if (open == null) begin
      if (beat.abort()) begin
        fail($sformatf("abort beat of tag %0d kind %0d with no packet open", beat.tag(), kind));
        return;
      end
      open = new();
      open.kind = kind;
      open.tag = beat.tag();
      open.exponent = exponent;
      open.first_cycle = beat.cycle;
    end else if (kind != open.kind || beat.tag() != open.tag) begin
      fail($sformatf("beat of kind %0d tag %0d inside the open %s", kind, beat.tag(),
                     open.name()));
    end
    open.beats.push_back(beat);
    open.last_cycle = beat.cycle;
    last_cycle_of_tag[int'(open.tag)] = beat.cycle;

    if (beat.abort()) begin
      aborts++;
      open.aborted = 1;
      if (!beat.tlast) fail($sformatf("%s: abort beat without TLAST", open.name()));
      if (beat.tdata != 0) fail($sformatf("%s: abort beat with data 0x%016h", open.name(),
                                          beat.tdata));
      close();
      return;
    end
    if (exponent != open.exponent)
      fail($sformatf("%s: exponent %0d changes to %0d inside the packet", open.name(),
                     open.exponent, exponent));

    // Beats alternate, y with position first, then h with the noise variance
    second = (open.beats.size() % 2) == 0;
    if (beat.tdata[63] != second)
      fail($sformatf("%s: beat %0d has bit 63 %0d", open.name(), open.beats.size() - 1,
                     beat.tdata[63]));
    rfl_ctrl_decode(beat.tdata, open.exponent, v0_re, v0_im, v1_re, v1_im, sym, sc, noise);
    if (!second) begin
      if (open.sym < 0) begin
        open.sym = sym;
        if (open.kind == CS_KIND_PBCH ? (sym < 1 || sym > 3) : (sym > 13))
          fail($sformatf("%s: symbol %0d out of range", open.name(), sym));
      end else if (sym != open.sym) fail($sformatf("%s: RE of symbol %0d", open.name(), sym));
      if (open.sc.size() > 0 && sc <= open.sc[$])
        fail($sformatf("%s: subcarrier %0d after %0d", open.name(), sc, open.sc[$]));
      if (open.kind == CS_KIND_PBCH ? sc > 239 : sc > 1271)
        fail($sformatf("%s: subcarrier %0d out of range", open.name(), sc));
      open.sc.push_back(sc);
      open.y_re[0].push_back(v0_re);
      open.y_im[0].push_back(v0_im);
      open.y_re[1].push_back(v1_re);
      open.y_im[1].push_back(v1_im);
      if (beat.tlast) fail($sformatf("%s: TLAST on the first beat of an RE", open.name()));
    end else begin
      open.h_re[0].push_back(v0_re);
      open.h_im[0].push_back(v0_im);
      open.h_re[1].push_back(v1_re);
      open.h_im[1].push_back(v1_im);
      open.noise.push_back(noise);
    end
    if (beat.tlast) close();
  endfunction

  function void close();
    rfl_cs_packet p = open;
    int key = int'(p.tag);
    open = null;
    p.closed = 1;

    // Packets of one source leave in the order of their symbols
    if (p.kind == CS_KIND_PBCH && p.sym >= 0) begin
      if (last_pbch_sym.exists(key) && p.sym <= last_pbch_sym[key])
        fail($sformatf("%s after PBCH symbol %0d of the same tag", p.name(), last_pbch_sym[key]));
      last_pbch_sym[key] = p.sym;
    end else if (p.sym >= 0) begin
      if (last_pdcch_sym.exists(key) && p.sym < last_pdcch_sym[key])
        fail($sformatf("%s after PDCCH symbol %0d of the same tag", p.name(), last_pdcch_sym[key]));
      last_pdcch_sym[key] = p.sym;
    end
    packets.push_back(p);
    if (listener != null) listener.on_packet(p);
  endfunction

  // Forget the order state of a tag that is used again
  function void reuse_tag(bit [7:0] tag);
    last_pbch_sym.delete(int'(tag));
    last_pdcch_sym.delete(int'(tag));
  endfunction

  // The open packet at a soft reset must be closed by the block
  function bit idle();
    return open == null;
  endfunction
endclass
