// AXI4-Stream sinks

class rfl_beat;
  bit [63:0] tdata;
  bit        tlast;
  bit [15:0] tuser;
  longint unsigned cycle;

  function bit [7:0] tag();
    return tuser[7:0];
  endfunction

  function bit abort();
    return tuser[8];
  endfunction
endclass

virtual class rfl_beat_listener;
  pure virtual function void on_beat(rfl_beat beat);
endclass

class rfl_axis_sink;
  virtual rfl_axis_if vif;
  string name;
  rfl_rng rng;
  rfl_beat_listener listener;

  // Ready pattern: percentage of ready cycles, drawn in runs of random length
  int ready_pct = 100;
  int max_run = 1;
  bit hold_low = 0;
  bit hold_high = 0;
  longint unsigned beats = 0;
  longint unsigned last_beat_cycle = 0;
  longint unsigned stall_cycles = 0;

  function new(string name, virtual rfl_axis_if vif, int unsigned seed);
    this.name = name;
    this.vif = vif;
    rng = new(seed);
  endfunction

  function void set_backpressure(int ready_pct, int max_run = 1);
    this.ready_pct = ready_pct;
    this.max_run = max_run;
  endfunction

  task run();
    bit ready = 1'b1;
    bit next;
    int run_left = 0;
    vif.tready = 1'b1;
    rfl_clock::to_sample();
    forever begin
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
        rfl_beat beat = new();
        beat.tdata = vif.tdata;
        beat.tlast = vif.tlast;
        beat.tuser = vif.tuser;
        beat.cycle = rfl_log::now();
        beats++;
        last_beat_cycle = beat.cycle;
        if (listener != null) listener.on_beat(beat);
      end else if (vif.tvalid === 1'b1) begin
        stall_cycles++;
      end

      // Draw the next ready value, applied in the middle of the cycle with
      // the other inputs rather than in a time slot of its own
      if (hold_low) next = 1'b0;
      else if (hold_high || ready_pct >= 100) next = 1'b1;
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
endclass
