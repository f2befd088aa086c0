Top-level verification
======================

The top-level testbench drives ``rfl_top`` at its ports only, the way the
specification describes them, and compares everything that leaves the block
with the reference model. It is class-based SystemVerilog under Verilator: a
package of plain classes (``rfl_tb_pkg``), a module ``tb_top`` that holds the
design, the interfaces and the stream protocol assertions, and one test class
per test, selected with ``+TEST``. The reference model (``rfl_model_pkg``) was
written from the specification alone, and so was the testbench.

You run every test of the list with::

    make test-top

This builds the design, the bound checkers, the model and the testbench into
``build/top`` and runs each line of ``dv/tb/tests.txt``. A line is a test name
followed by its plusargs, for example ``e2e_30k +TEST=e2e_30k +SEED=11``. A
run passes when it exits with status 0 and prints a line that starts with
``TEST PASSED``. A name that ends in ``:known`` marks a listed known issue:
it runs and reports, but its failure does not fail the target. Every such
case also has a line in ``dv/tb/known_issues.txt``.

To run one test by hand after a build::

    build/top/Vtb +TEST=attach +SEED=20

Environment
-----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Component
     - Function
   * - Clock and reset
     - 460.8 MHz clock in ``tb_top``. The hardware reset is asserted between
       clock edges and released through the design's synchronizer.
   * - Sample driver
     - Presents the transceiver model's pairs, one every 15 cycles or with a
       jitter of up to 7 cycles that is paid back on the next pair, so the
       average stays at 15. Every pair that the block takes is also pushed to
       the reference receiver, and its power and clip counts are kept for the
       AGC checks.
   * - APB driver
     - APB4 transfers with byte strobes, wait states and a PSLVERR check on
       every access.
   * - Data sink
     - AXI4-Stream sink with TREADY drawn in random runs at a set percentage,
       or held low or high by a test.
   * - Control sink
     - Keeps TREADY high and fails the test if the control stream ever shows
       TVALID, because it is not carried in this release.
   * - Firmware model
     - Services ``irq``: reads and clears EVENTS, drains the status FIFO into
       the scoreboard, and checks that ``irq`` follows the masked events. At
       setup it loads the coefficient sets and writes each set's noise bias
       to NBIAS0 to NBIAS7, read back.
   * - AGC model
     - On POWER_READY it reads PWR0, PWR1 and CLIP, checks them against the
       pairs sent, and sets GAIN at the next slot start for an output level of
       512 rms.
   * - Demapper model
     - Hard decisions on the constellation of the job's modulation, counted in
       bits against the sent symbols, for the block and for the model.
   * - FIFO and context model
     - Follows the job FIFO, the late rule and the two contexts at each slot
       boundary, and gives each job the outcomes it may end with. A context
       freed within 2,000 cycles of a boundary may go either way, as the
       specification allows.
   * - Scoreboard
     - Checks the data stream beat by beat and each job against its status.
   * - Cycle watchdog
     - Ends every test with a failure once its cycle limit is reached.

Timing in the testbench
~~~~~~~~~~~~~~~~~~~~~~~

Inputs change at the falling clock edge and outputs are sampled 1 ps before
the rising edge. Class processes wait on delays rather than on interface
signals, because Verilator re-evaluates every wait on a virtual-interface
signal in each evaluation and that cost more than the design itself.

Checks
------

For every job with a PDSCH, the scoreboard takes the expected beats from the
model's ``enumerate`` (order and tags) and ``predict`` (values). It checks:

* every beat's symbol, subcarrier and layer against the expected order, as
  the beat arrives, so every scheduled RE leaves exactly once and in order;
* TUSER carries the job's tag, bits 15 to 9 are zero, and TLAST is set on the
  job's last beat only;
* packets do not interleave, follow the order in which their jobs started, and
  nothing of a job follows its end;
* an aborted job's packet ends with exactly one beat that has TLAST, the abort
  flag, the tag and zero data;
* I, Q and SINR of each beat against the model within the specification's
  bounds (``0.02 + 0.02 |x| + 4 q g`` per component, 10 % plus 0.25 for
  SINR), once the job's status has been read and its whole slot is in the
  reference receiver;
* each status entry (tag, code, beat count) against the outcomes that the
  FIFO and context model allows, and STATUS_BEATS against the data beats seen
  for DONE;
* after a soft reset, no status for the flushed jobs and a flushed packet
  closed by exactly one abort beat when it was open.

``tb_top`` holds concurrent assertions that TVALID stays high and TDATA,
TLAST and TUSER stay stable until a beat is taken on both streams, that the
control stream stays idle, and that the outputs are quiet while ``rst_n`` is
low. Every test also fails on an event it does not expect and on a non-zero
INPUT_DROPS.

Post-equalization SINR is measured against the sent symbols, for the block
and for the model, over every compared beat of a test, and printed at its
end.

SINR target
~~~~~~~~~~~

The requirement's target, the block's post-equalization SINR within 0.5 dB of
the model's at 20 dB SNR over 200 fixed-seed slots with two layers, is
measured by the eight lines ``sinr_0`` to ``sinr_7`` of the test list. Each
runs 25 slots (``+FIRST`` and ``+COUNT``) of test ``sinr`` at 30 kHz, on 51 RB
with CRB0 3 and WINDOW 16, because a 30 kHz slot takes half the simulation
time of a 15 kHz one. Slot ``i`` draws its job from a job generator seeded
with 9000 + ``i`` and its channel from seed 7000 + ``i``: two layers, random
DMRS type, ports, CDM groups, allocation, rate matching and PRG (2 RB, 4 RB
or wideband), a random 2 x 2 unitary precoder per PRG, six paths of up to 10
samples, 20 dB SNR and -36 dBFS at the input. TREADY stays high.

Two figures are formed over every compared beat of the 200 slots, both as the
block's value minus the model's:

* reported SINR: the mean of ``10 log10`` of the beat's SINR field (the
  model's value saturated like the field), each floored at 1/16, the field's
  LSB;
* measured SINR: ``10 log10`` of the sent symbols' power over the power of
  ``x`` minus the sent symbol.

The target is met when both lie within plus or minus 0.5 dB. Each line
prints both figures per slot, marks the slots that miss 0.5 dB on their own,
and writes its sums to ``sinr_<FIRST>.txt`` in its run folder.
``scripts/sinr_target.py build/top`` adds them up over the 200 slots and
fails when a slot is missing or a figure misses 0.5 dB. A line fails as any
other test does, on a beat outside the bounds or an unexpected status.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 16 48 36

   * - Test
     - Stimulus and checks
     - Cover points
   * - ``regs``
     - ID, reset values of every register, refused writes to read-only
       registers, unmapped reads and writes, field masks, byte strobes,
       CARRIER and WINDOW range checks, COMMIT with the grid stopped,
       coefficient auto-increment, sign extension and wait states, SLIP
       saturation, CARRIER_PHASE and NBIAS0 to NBIAS7, each
       invalid-descriptor case including two layers with PORT1 equal to
       PORT0, in a CDM group with data and above 3 for type 1, FIFO full,
       EVENTS W1C and ``irq``, and a soft reset that empties the FIFO
       without status.
     - 16 invalid descriptor cases, PUSH_REFUSED, INVALID_DESC
   * - ``e2e_30k``
     - Six random jobs at 30 kHz on 51 RB with random CRB0, random per-PRG
       precoding, SNR 20 to 35 dB, 70 % random TREADY and input jitter.
       The first job covers the whole carrier with an SSB over the PDSCH, and
       two jobs force PRG 2 and 4 RB with precoding.
     - DMRS types, CDM groups, ports, additional DMRS, SSB overlap, CORESET,
       rate-matching patterns, RB 0 and the last RB, PRG sizes, modulation
   * - ``e2e_15k``
     - The same at 15 kHz on 40 RB with three jobs.
     - As ``e2e_30k``
   * - ``overrun``
     - Full-carrier jobs, TREADY low from symbol 12 of a slot for 1.2 slots,
       then released. REBUF_OVERRUN, at least one ABORTED job with exactly
       one abort beat, and the jobs after the release DONE and correct.
     - REBUF_OVERRUN, ABORTED
   * - ``latency_dmrs3``
     - 15 kHz, 106 RB, PDSCH in all symbols, DMRS at 3, one layer, TREADY
       always high. The last beat's delay after the slot's last sample.
     - Latency case 1 of the plan
   * - ``latency_dmrs3_11``
     - As above with DMRS at 3 and 11, so symbols 8 to 10 wait for symbol 11.
     - Latency case 2 of the plan
   * - ``latency2_dmrs3``, ``latency2_dmrs3_11``
     - The two cases above with two layers on ports 0 and 1 (CDM 1, data in
       the DMRS symbols) and a wideband precoder. The last beat must leave
       within two symbol durations (2 x 32,880 cycles) of the slot's last
       sample, and every beat is checked against the model.
     - Latency target, design review R10
   * - ``latency2_attach``
     - ``latency2_dmrs3`` with the job pushed pending and its PDSCH part
       attached 40 pairs before the end of symbol 4.
     - Latency with a PDSCH attached at its deadline
   * - ``hw_reset``
     - ``rst_n`` asserted in the middle of a slot with jobs in flight, inside
       an open data packet, and pairs presented during the reset. Outputs low, ``apb_pready`` low on the
       first edge after release, an APB read and a pair in the first cycle
       after the second edge (the read completes without wait states, the
       pair shows in DC_EST0 and SAMPLE_TIME), reset values, then a new setup
       and jobs received correctly.
     - Hardware reset in traffic, first cycle after it
   * - ``soft_reset``
     - A soft reset in mid-traffic with a WINDOW COMMIT pending, then one with
       a beat presented and TREADY low: the soft reset lasts while the beat
       waits, JOB_PUSH, ATTACH and GRID_START are refused, the held beat and
       exactly one abort beat follow the release, CTRL is polled with a pair
       in every read cycle and the pair of the first read of 0 is the only
       one taken. The grid is started again and later jobs are received.
     - Soft reset in traffic and in a packet, pending COMMIT applied
   * - ``late``
     - Two late jobs, an on-time job and a later job in the FIFO at once.
       Both late jobs are dropped with LATE at one boundary and the on-time
       job runs in its slot.
     - JOB_LATE
   * - ``no_context``
     - TREADY low across two slot boundaries, so the third job finds both
       contexts busy. NO_CONTEXT, and the later jobs DONE.
     - NO_CONTEXT
   * - ``attach``
     - Pending jobs attached in symbol 0, in symbol 4, 40 pairs before the
       end of symbol 4 and in symbol 6 (refused, ATTACH_MISSED), one never
       attached (ATTACH_MISSED, no packet), and one with two invalid parts
       and an unknown tag refused before a good attach.
     - ATTACH_REFUSED, ATTACH_MISSED
   * - ``carrier``
     - 24 to 51 RB at 30 kHz, then to 40 RB at 15 kHz, each by COMMIT in the
       middle of the slot before a subframe boundary, with a job in every
       slot. CARRIER_PEND and COMMIT while the copy waits, CARRIER_ACT and
       POSITION after it, and every job correct.
     - Bandwidth change, numerology change
   * - ``slip_window``
     - A LATE slip in symbol 5 and two EARLY slips in symbol 9 of later
       slots, SLIP read back before and after each is taken, then WINDOW 40
       by COMMIT at a slot boundary, all under 60 % random TREADY. The model
       predicts the slipped windows.
     - Slip inside a slot, WINDOW change
   * - ``cfo``
     - A 14 kHz carrier offset (near half a subcarrier) corrected by
       NCO_FREQ, then a step to -9 kHz with a new NCO_FREQ at a slot start.
     - NCO correction, phase continuity
   * - ``dc_agc``
     - DC offsets on both antennas, the AGC model on, and level steps from
       -30 to -12, +2 (input clipping) and -20 dBFS. DC_EST against the
       model, PWR and CLIP against the pairs sent, CLIP non-zero after the
       step to +2 dBFS, every job correct.
     - DC removal, power statistics, gain changes
   * - ``layers_e2e``
     - ``e2e_30k`` with two layers in every job: the first job covers the
       whole carrier (RB 0 and RB 50) with an SSB over the PDSCH, the second
       and third force PRG 2 and 4 RB with a precoder per PRG, 70 % random
       TREADY and input jitter.
     - Two layers at both carrier edges, under backpressure
   * - ``layers_cdm``
     - Nine two-layer jobs at 30 kHz on 32 RB, one per pair of ports and CDM
       groups: type 1 ports (0, 1) with CDM 1 and (0, 2), (3, 1), (2, 3) with
       CDM 2, type 2 ports (1, 0) with CDM 1, (0, 3), (2, 1) with CDM 2 and
       (4, 5), (1, 4) with CDM 3, at 25 dB SNR and 80 % random TREADY.
     - Ports sharing a CDM group, ports in different groups, two and three
       CDM groups without data
   * - ``layers_prg``
     - Six two-layer jobs at 30 kHz on 51 RB with CRB0 3: PRG 2 RB, 4 RB and
       wideband for each DMRS type, runs of 3 to 7 RBs from odd RBs (and
       one full allocation) so PRG edges fall inside the runs, a random
       precoder per PRG, RB groups of 2 to 12.
     - Every PRG size with two layers, design review R7
   * - ``layers_irc``
     - Six jobs at 30 kHz on 51 RB at 20 dB SNR with an interferer on
       antenna 1, 6 to 21 dB over the noise, in half of them also at antenna
       0 with amplitude 0.5, through a random two-tap filter so its power
       differs between RB groups. Five jobs have two layers, one has one
       layer (MRC with ``sigma^2 = (R00 + R11) / 2``). The noise covariance
       is seen through the IRC weights and the SINR of every beat.
     - Noise covariance and SINR with colored interference
   * - ``layers_overrun``, ``layers_soft_reset``, ``layers_hw_reset``
     - ``overrun``, ``soft_reset`` and ``hw_reset`` with two-layer jobs: an
       aborted job with one abort beat, and soft and hardware reset inside a
       packet with an access in the first cycle after.
     - Abort, soft and hardware reset with two layers
   * - ``sinr_0`` to ``sinr_7``
     - 25 slots each of the SINR target, see `SINR target`_.
     - Post-equalization SINR target

Measured figures
----------------

All figures come from ``make test-top`` on the seeds in ``dv/tb/tests.txt``,
and the SINR target from ``scripts/sinr_target.py`` on its run folder. The
figures below were measured with the model of this release against a top
without two layers, so the two-layer figures are not measured yet.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Target
     - Measured
   * - Last element after the slot's last sample, DMRS at 3, 106 RB, two
       layers (``latency2_dmrs3``)
     - 2 symbols
     - not measured: the top refuses two-layer descriptors
   * - Same, DMRS at 3 and 11, nearest rule (``latency2_dmrs3_11``)
     - 2 symbols
     - not measured, as above
   * - Same, PDSCH attached at its deadline (``latency2_attach``)
     - 2 symbols
     - not measured, as above
   * - Post-equalization SINR, 200 slots at 20 dB, two layers
       (``sinr_0`` to ``sinr_7``, ``scripts/sinr_target.py``)
     - within 0.5 dB of the model, reported and measured
     - not measured, as above

Known issues
------------

The tests marked ``:known`` in ``dv/tb/tests.txt`` fail and are listed in
``dv/tb/known_issues.txt``. None of their checks was loosened.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Test
     - Stimulus and expected outcome
     - Seen
   * - ``overrun``
     - TREADY low for 1.2 slots. The job started after the release within
       the bounds.
     - 4 of 7,836 beats just outside the bounds of the earlier
       specification, which had no ``4 q g`` term. The same beats fail when
       TREADY is never held low: they lie in a faded RB, where the FFT
       rounding noise on Y is larger than the fixed bound on x allowed.
   * - ``layers_*``, ``latency2_*``, ``sinr_*``
     - Two-layer jobs received within the bounds.
     - The top of this release refuses the NBIAS registers and every
       descriptor with two layers.

The ``soft_reset`` and ``no_context`` tests failed in an earlier run of this
list. The first read DC_EST0 before the pair had passed the ingress pipeline,
which was a testbench fault. The second showed an estimate set of an aborted
job given to the next DMRS symbol while that job's REs were still in the
channel estimator, which was fixed in the buffers.

The specification settles the earlier open questions: STATUS_BEATS of an
ABORTED job counts the abort beat, and the slot at which the grid starts is a
slot boundary like any other. Which NBIAS value applies to a job whose
estimation runs after the next slot boundary is not stated beyond the rule
that a set and its bias must not be rewritten while a job in flight uses
them, so no test changes them with jobs in flight.

Design review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Case
     - Test
     - What it checks
   * - R7
     - ``layers_prg``, also the PRG jobs of ``layers_e2e`` and every
       ``sinr_*`` slot
     - Two layers with a random precoder per PRG of 2 RB, 4 RB and
       wideband, PRG edges inside the allocation's runs. Every beat's ``x``
       and SINR, which carry the estimate and the noise covariance, within
       the bounds of the model that never filters across a PRG edge.
   * - R10
     - ``latency2_dmrs3``, ``latency2_dmrs3_11``, ``latency2_attach``
     - Both worst cases of the latency table at 106 RB with two layers, and
       the PDSCH attached at its deadline. The last beat within two symbol
       durations of the slot's last sample.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the tree and runs the unit test list of that row's unit, stopping at the first
failing run. The 30 rows were drawn once with shuf by ``scripts/mutants.py
draw`` from a seeded source, 15 from the units that are mostly control logic
(control 8, buffers 4, symbol timing 3) and 15 from the datapath units
(ingress 3, FFT 4, sequence generator 2, channel estimation 3, equalizer 3).
Each row's fault is the first operator of a fixed list that applies to its
line. A row passes when its mutant is killed, or when its note names an
equivalence proof that passes, or when its note is a waiver with its reason
(at most two).

The first run left nine survivors. Rows m01, m16 and m20 mutated resets of
registers whose reset values are never observed (``pd_alloc_top``, the NCO
cosine tags and the FFT stage shift). Those resets were removed as
unnecessary, so the rows left the table with their lines, and m31 to m33 were
drawn in their place. Row m11 was killed once the buffers kept an aborted
job's estimate set, and a directed buffers test (``lookahead_s1``) now checks
the behaviour it breaks. The remaining survivors are settled as follows.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Outcome
   * - m19
     - Equivalent. The assignment it changes in the bit-reverse function is
       always overwritten. Proved by ``scripts/mutant_equiv_comb.py``
       (Yosys ``equiv_make`` and ``equiv_simple`` on the readout module).
   * - m23, m24
     - Equivalent. Reset values of sequence generator registers that are
       loaded before every use. Proved by ``scripts/mutant_equiv.py``, an
       unbounded PDR proof of a miter of the whole unit after reset.
   * - m29
     - Equivalent. The enable of the post-SINR register only saves
       switching, because its inputs do not change between the slots that
       load it. Proved by ``scripts/mutant_equiv.py``.
   * - m22
     - Waived. The two FFT memory pairs are identical, so the reset value of
       the last-pair record only decides which pair takes the first symbol,
       and no port carries the pair index.
   * - m32
     - Waived. The extra loads of the NCO cosine register are overwritten by
       the cosine cycle before the derotator reads it. The miter proof could
       not be run on the ingress, whose netlist holds undefined bits.

The proofs run as part of ``make mutants``.

Planned tests for units not yet built
-------------------------------------

These cases from the design review wait for their units. Each becomes a
directed top-level test when the unit lands.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Case
     - Test
   * - C1
     - A transmitter model that restarts the carrier phase at every symbol for
       a 3.5 GHz carrier at 30 kHz, with DMRS at 3 and 11. The symbol after
       each DMRS must equalize within the bounds and the NCO frequency must
       stay within its error bound.
   * - C3
     - The control stream held low in the middle of a PBCH packet until the
       next PBCH symbol arrives. Exactly one abort beat closes the packet,
       PDCCH packets follow, and the job ends.
   * - C4
     - A neighbour's SSB symbol ready just as a 30 kHz data symbol ends. No
       SSB job may start in the CP gap, and every data and SSB result must be
       correct.
   * - C5
     - A weak cell whose PSS ends 40 microseconds before the strongest cell's.
       The strongest cell must be detected with its N_ID and timing.
   * - C6
     - Four synchronous neighbours at 30 kHz with the SSB in symbols 2 to 5 of
       monitored slots. Every neighbour must be measured within the programmed
       number of occasions.

Not covered here
----------------

The top-level tests do not cover cell search, tracking, the carrier phase,
PBCH and PDCCH output. CARRIER_PHASE stays 0 in every test, and the control
sink still expects an idle control stream. Coverage of the RTL's
lines and branches is not measured by this target.
