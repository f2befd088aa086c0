Symbol timing
=============

The symbol timing unit (``rfl_symbol_timing``) owns the OFDM symbol grid. Once
firmware has placed the grid at a sample time, the unit counts the pairs that
come from ingress, knows for each pair which frame, slot and symbol it belongs
to, and passes the FFT window of every symbol that a job needs on to the FFT.
It also emits the slot and symbol events that control and the other units
follow, takes the window and numerology changes of the commit protocol at slot
boundaries, and moves the grid by single-sample slips for the timing loop.

The grid counts accepted pairs, not sample times. A pair lost to an input
overrun is simply not counted, so it moves the grid one sample later, like a
slip.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Width
     - Function
   * - ``ing_smp_valid``, ``ing_smp_a0``, ``ing_smp_a1``, ``ing_smp_time``
     - 1, 24, 24, 32
     - Pairs from ingress, at least eight cycles apart
   * - ``ing_smp_carrier``
     - 16
     - Upper bits of the pair's carrier phase
   * - ``ctl_grid_start``
     - 1
     - Pulse that arms the grid with ``ctl_grid_time``, ``ctl_grid_frame`` and
       ``ctl_grid_slot``
   * - ``ctl_act_mu``, ``ctl_act_win``
     - 1, 7
     - Numerology and window placement used when the grid starts
   * - ``ctl_commit_req``, ``ctl_prog_win``
     - 1, 7
     - Window placement to adopt at the next slot start
   * - ``ctl_carrier_req``, ``ctl_prog_mu``
     - 1, 1
     - Numerology to adopt at the next subframe boundary
   * - ``ctl_slip_req``, ``ctl_slip_late``
     - 1, 1
     - One slip request from firmware, later (high) or earlier (low)
   * - ``trk_slip_req``, ``trk_slip_late``
     - 1, 1
     - One slip request from tracking, in the same form
   * - ``ctl_slot_job``, ``ctl_slot_ctx``, ``ctl_slot_need``
     - 1, 1, 14
     - Job of the current slot, its context and the symbols it needs
   * - ``sym_win_valid``, ``sym_win_a0``, ``sym_win_a1``
     - 1, 24, 24
     - Window sample
   * - ``sym_win_idx``, ``sym_win_first``, ``sym_win_last``
     - 11, 1, 1
     - FFT address of the sample, ``(n - w) mod N`` for window sample ``n``,
       and the window's end marks
   * - ``sym_win_sym``, ``sym_win_slot``, ``sym_win_ctx``, ``sym_win_mu``
     - 4, 5, 1, 1
     - Symbol, slot, context and numerology of the window
   * - ``sym_slot_start``, ``sym_slot_time``
     - 1, 32
     - Pulse on the first sample of a slot, and that sample's time
   * - ``sym_frame``, ``sym_slot``, ``sym_sym``, ``sym_mu``
     - 10, 5, 4, 1
     - Current position and numerology
   * - ``sym_sym_end``, ``sym_end_sym``
     - 1, 4
     - Pulse on the last sample of a symbol, with its number
   * - ``sym_grid_run``, ``sym_grid_armed``, ``sym_grid_started``
     - 1, 1, 1
     - Grid running, waiting for its start sample, and the start pulse
   * - ``sym_commit_take``, ``sym_carrier_take``
     - 1, 1
     - Unregistered pulses in the cycle of the pair that takes a commit or a
       numerology change
   * - ``sym_slip_pending``
     - 4
     - Pending slips, two's complement
   * - ``sym_slip_take``, ``sym_slip_take_late``
     - 1, 1
     - Pulse when a slip is taken, and its direction
   * - ``sym_cp_end``, ``sym_cp_end_time``, ``sym_cp_end_sym``
     - 1, 32, 4
     - Pulse on the first sample after a CP, its sample time and symbol
   * - ``sym_cp_end_ctx``, ``sym_cp_end_job``, ``sym_cp_end_carrier``
     - 1, 1, 16
     - ``ctl_slot_ctx``, ``ctl_slot_job`` and ``ing_smp_carrier`` of that
       sample
   * - ``sym_cpc_valid``, ``sym_cpc_value``
     - 1, 32
     - CP correlation of a sent symbol, ``{Q[15:0], I[15:0]}``
   * - ``sym_cpc_sym``, ``sym_cpc_mu``
     - 4, 1
     - Its symbol and numerology

Every output that belongs to a pair (window sample, events, counters) is
registered and appears in the cycle after that pair's ``ing_smp_valid``. The
two take pulses are the exception (`Slot events, commits and numerology
changes`_). The counters ``sym_frame``, ``sym_slot``, ``sym_sym`` and
``sym_mu`` change in the same cycle as ``sym_slot_start`` or the first sample
of the new symbol.

Grid
----

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Numerology
     - 0 (15 kHz)
     - 1 (30 kHz)
   * - FFT size N
     - 2048
     - 1024
   * - CP (samples)
     - 144
     - 72
   * - Long CP (samples) and its symbols
     - 160, symbols 0 and 7
     - 88, symbol 0
   * - Slots per frame
     - 10
     - 20
   * - Samples per slot
     - 30,720
     - 15,360

Symbol ``l`` is ``CP_l + N`` samples long, where ``CP_l`` is the CP length of
the table plus or minus one when a slip is taken on that symbol. Every slot has
14 symbols, and frames count from 0 to 1023 and wrap.

Starting and stopping
~~~~~~~~~~~~~~~~~~~~~

A ``ctl_grid_start`` pulse stops a running grid, clears the pending slips and
arms the unit with ``ctl_grid_time``, ``ctl_grid_frame`` and ``ctl_grid_slot``.
``sym_grid_armed`` is high while the unit waits. The first pair that arrives
after the pulse with ``ing_smp_time`` equal to ``ctl_grid_time`` is the first
CP sample of symbol 0 of that slot. With it the unit pulses
``sym_grid_started`` and ``sym_slot_start``, takes ``ctl_act_mu`` and
``ctl_act_win`` as the numerology and window placement, and raises
``sym_grid_run``. A commit or numerology change is not taken at this first
slot. A pair that arrives in the same cycle as ``ctl_grid_start`` is not
compared. If the start pair is lost to an overrun, the unit stays armed until
it is started again.

The soft reset stops the grid, clears the arming, the pending slips and the
counters. You must start the grid again afterwards.

FFT window
~~~~~~~~~~

The window placement ``w`` is taken from ``ctl_act_win`` at the grid start and
from ``ctl_prog_win`` at each commit. Values above 64 act as 64. The window of
symbol ``l`` starts at sample ``CP_l - w`` of the symbol (counting from 0 at
the first CP sample) and holds N samples, so the last ``w`` samples of the
symbol are skipped. Because the window follows ``CP_l``, a slip moves the
window with the rest of the symbol, and ``w`` is never changed by a slip.

At the first window sample the unit decides whether the symbol is needed:
``ctl_slot_job`` and ``ctl_slot_need[l]`` must both be high in that cycle. It
also takes ``ctl_slot_ctx`` then. A needed symbol sends all N window samples on
``sym_win_*``, ``sym_win_first`` on the first and ``sym_win_last`` on the last.
Window sample ``n`` (counting from 0) carries ``sym_win_idx = (n - w) mod N``,
which runs from ``N - w`` up to ``N - 1``, wraps to 0 and ends at
``N - w - 1``. The FFT stores each sample at that address, so the first ``w``
samples, which repeat the end of the useful part, land at its end and the
window advance puts no phase ramp across the subcarriers. With ``w = 0`` the
index runs from 0 to ``N - 1``. Its symbol, slot, context and numerology stay
the same for the whole window. A symbol that is not needed sends nothing.

Slot events, commits and numerology changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On the first sample of every slot the unit pulses ``sym_slot_start`` and loads
``sym_slot_time`` with that sample's time. On the last sample of every symbol
it pulses ``sym_sym_end`` with ``sym_end_sym``.

At a slot start (other than the grid start) the unit samples the requests
and the programmed values in the cycle of the slot's first pair, one cycle
before ``sym_slot_start``:

* If ``ctl_commit_req`` is high, it pulses ``sym_commit_take`` in that cycle
  and uses that cycle's ``ctl_prog_win`` from this slot on.
* If ``ctl_carrier_req`` is high and the slot starts a subframe in the
  numerology in force until now (every slot at 15 kHz, even slots at 30 kHz),
  it pulses ``sym_carrier_take`` in that cycle and uses that cycle's
  ``ctl_prog_mu`` from this slot on.
  The slot number becomes ``subframe * 2^mu`` in the new numerology, so slot 7
  at 15 kHz becomes slot 14 at 30 kHz, and slot 14 at 30 kHz becomes slot 7 at
  15 kHz. A request at an odd 30 kHz slot waits for the next even one.

The two requests are independent, and both may be taken at the same slot.
Control holds a request high until it sees the matching take pulse, and it
copies the programmed bank on the pulse at the same clock edge at which this
unit adopts the sampled values. The pulses are therefore not registered. A
register write that completes in the take cycle reaches neither copy, and the
grid and the active registers hold the same value.

Slips
~~~~~

Each ``ctl_slip_req`` or ``trk_slip_req`` pulse adds one to the pending count
(``ctl_slip_late`` or ``trk_slip_late`` high) or subtracts one (low), and
pulses from both sources in one cycle both count. The count saturates at plus and minus 7 and
reads on ``sym_slip_pending``. At the first sample of every symbol, the grid
start included, one pending slip is taken when the count is not zero: the
symbol's CP becomes one sample longer for a late slip or one sample shorter for
an early one, and the count moves one step toward zero, and
``sym_slip_take`` pulses with the direction on ``sym_slip_take_late``. A
request in the same cycle as a take is added after the take.

Because a slip changes only ``CP_l``, the window start, the symbol end and
every later boundary and event move by one sample together. The window start
therefore moves at most one sample per symbol against the nominal grid, stays
at least ``CP - w - 1`` samples after the start of the CP, and always ends
``w`` samples before the end of the symbol, which keeps it inside the ISI-free
part of the CP for any drift.

Timing
~~~~~~

The unit relies on the ingress rate: pairs arrive at least eight cycles apart.
In the three cycles after the first sample of a symbol it computes that
symbol's CP length, window start, window end and symbol end, one adder per
stage, and the counters of the following symbol are prepared between samples.
The per-sample work is then a few comparisons of the 12-bit position. The
take pulses are formed from the pair's valid, the position compare and the
request in a few gates, and in control they drive only the enables of the
active bank and the clear of the request. That leaves most of the cycle for
the wires between the two units.

CP end and CP correlation
-------------------------

On the first sample after the CP of every symbol, at position ``CP_l``, the
unit pulses ``sym_cp_end`` with the sample's time and carrier phase and with
the slot's job and context in that cycle. Tracking records each symbol's
carrier phase and timing there.

For the frequency loop the unit keeps a CP buffer (``rfl_symbol_timing_cpc``,
one ``rfl_ram_1r1w`` of 96 words of 32 bits). Every part of the pairs at CP
positions ``n`` from ``max(1, CP_l - w - S)`` to ``CP_l - w - 1`` is rounded
to 8 bits as ``round(x / 16)``, saturated to -128 and 127, and written at
address ``n`` less the span's start, with ``S`` 96 at 15 kHz and 48 at
30 kHz. The span ends where the window starts, so a grid that is late by up
to ``w`` samples still pairs every sample with its copy, and the first CP
sample is left out because the span is only known three cycles after it. For
a symbol that is sent, each pair N positions later is rounded the same way
and multiplied with its stored copy: one complex multiplier of 8 by 8 bits
forms ``a conj(b)`` for antenna 0 and then antenna 1, with registers after the
operands, the products and the sums, and two 25-bit accumulators add the
results. After the last pair the sum is halved until both parts fit 16 bits,
one bit per cycle, and ``sym_cpc_valid`` pulses with it between 8 and 17
cycles after that pair. Symbols that are not sent give no correlation.

Verification
------------

``make test-symbol_timing`` builds ``tb_symbol_timing`` with the bound checker
``rfl_symbol_timing_checker`` and runs the tests below. The testbench drives
pairs with random gaps of 8 to 20 cycles (8 to 10 in ``slip_run``), starts the
grid at a chosen sample time, and holds its own model of the grid, which keeps
every boundary as an absolute sample count from the start. Every event, counter
and window sample (index, marks, tags and data) is compared bit for bit with
the model in the cycle it is due, and the cycles between pairs are checked for
the absence of events and for unchanged counters. The first grid start of every
test is placed at the last slot of a frame, so that frame and slot wrapping is
exercised.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Stimulus
   * - ``mu0``, ``mu1``
     - One numerology, every symbol needed
   * - ``need``
     - Random job, needed symbols and context, pairs lost to overruns
   * - ``commit``
     - Window changes through the commit protocol, including values above 64
   * - ``carrier``
     - Numerology changes in both directions, with commits
   * - ``prog_race``
     - Commits and numerology changes with ``ctl_prog_mu`` and
       ``ctl_prog_win`` changed at random steps, the take cycles and the
       cycles after them included. The run fails with fewer than three takes
       whose programmed value changed in their own cycle.
   * - ``slips``
     - Random slip requests in both directions, pending count saturating
   * - ``slip_run``
     - One late slip per symbol for 150 symbols, then one early slip per
       symbol for 150 symbols, at 30 kHz with every window sent
   * - ``srst``, ``hwreset``
     - Soft resets of 1 to 40 cycles or hardware resets of 1 to 20 cycles in
       mid-traffic, each followed by a new grid start, sometimes in the first
       cycle after the reset ends
   * - ``random``
     - All of the above together

The model also forms every CP correlation from the pairs it drove, with the
rounding and halving above, and a monitor compares each ``sym_cpc_value``
bit for bit, whenever it comes. ``sym_cp_end`` with its time, symbol, job,
context and carrier phase, and every ``sym_slip_take``, are compared in the
cycle they are due, and the take pulses just before the clock edge that ends
their cycle. ``slip_run`` sends its late slips from tracking and its
early ones from firmware, and the random tests mix both sources. ``mu1`` and
``slip_run`` drive pairs that repeat the pair of 1024 samples earlier half of
the time, so the correlation has a large and exact value.

The checker asserts the invariants on the outputs alone: each symbol is at
most one sample longer or shorter than nominal, each window starts exactly
``w`` samples before the end of its CP and never before ``CP - w - 1``, ends
inside its symbol, holds exactly N samples numbered from ``N - w`` and
wrapping at N with stable tags, and window samples and symbol ends come only from pairs of a running
grid. It also asserts the eight-cycle input spacing.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure (``make test-symbol_timing``)
     - Value
   * - Slips taken in ``slip_run``, late and early
     - 150 and 150
   * - Largest grid offset from the nominal grid in ``slip_run``
     - 150 samples
   * - Checker failures (one-sample and ISI-free invariants) over all tests
     - 0
