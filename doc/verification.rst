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
``TEST PASSED``. A name that ends in ``:known`` marks a listed known issue.
Its entry in ``dv/tb/known_issues.txt`` gives the reason and the ERROR lines
that the run prints, and the line is reported as KNOWN, without failing the
target, only when the run fails in exactly that way. A time-out, a crash, an
assertion, a watchdog or any other ERROR line fails it, and a known line that
passes is reported as passing. The file's header gives the entry format, and
the unit lists under ``dv/unit`` use the same file.

To run one test by hand after a build::

    build/top/Vtb +TEST=attach +SEED=20

Within one build, a run's stimulus depends on its ``+SEED`` alone, and a line
gives the same run every time. The top-level environment draws from generator
objects of its own, each seeded from ``+SEED``. The cell-search captures and
the jobs and channels of the SINR slots use fixed seeds of their own, and so
do the captures of ``ssb_half_sc``, ``ssb_half_sc30``, ``ssb_reset`` and
``search_results``, so their lines vary little or not at all with the seed. A
unit testbench either draws from such a generator or draws with ``$urandom``.
In the second case every process that draws seeds its own generator from
``+SEED`` before its first draw, on a stream of its own, with ``seed_process``
of ``dv/unit/common/tb_seed.svh``, and forked processes inherit their parent's
generator. Note that ``$urandom(seed)`` alone is not enough. Under Verilator
it reseeds only the generator that the processes without one of their own
share, never the calling process's own.

Every register and memory that has no reset starts a run with a random value
(``--x-initial unique`` with ``+verilator+rand+reset+2``). The values are
drawn from the Verilator seed (``+verilator+seed``), which the test runner
sets for each line to the checksum that ``cksum`` prints for the line's name
plus ``VL_SEED_OFFSET``, reduced to the range 1 to 2,147,483,646. A unit
line is named with its unit, as in the known-issue list
(``control/regs_s1``), so every line of every list starts from an initial
state of its own, and the same line starts from the same state in every run.
Marking a line ``:known`` does not change its seed. Set ``VL_SEED_OFFSET``
to sample other initial states of the same lines, for example::

    make test-control VL_SEED_OFFSET=1000

The first line of each run's log is the command that ran it, with its seed.
You repeat a run by hand by giving the same plusargs, for example::

    build/unit_control/Vtb +verilator+rand+reset+2 +verilator+seed+1219098869 \
        +OUTDIR=build/unit_control +TEST=regs +SEED=1

The stimulus does not depend on the Verilator seed, because every process
and object that draws seeds its own generator from ``+SEED``. Every line of
the twelve unit lists, and seven top-level lines (``regs``, ``e2e_30k``,
``attach``, ``hw_reset``, ``pdcch_noise``, ``trk_drift`` and ``ssb_reset``),
printed the same log under two Verilator seeds with the initial state
zeroed. A line that fails with one Verilator seed and passes with another
therefore points at the initial state. To confirm it, repeat the failing run
with ``+verilator+rand+reset+0`` added at the end, which zeroes the initial
state.

Note that a reset that is low from time 0 has no falling edge, so the
registers of the design keep their random values until the first rising
edge of ``clk``. The top-level and equalizer testbenches therefore start
``rst_n`` high and pull it low at time 0, and the top-level testbench holds
it low until its first hardware reset ends. The reset synchronizer of the
block can still power up at 0, which leaves the reset of the design's own
registers without a falling edge. The top-level check that the outputs are
quiet while ``rst_n`` is asserted therefore skips the first clock edge.

Running the whole check
~~~~~~~~~~~~~~~~~~~~~~~

``make check`` runs what CI runs: ``make lint``, ``make test`` and ``make
elab``. The top-level build starts first, and its lines follow at full
priority in list order, which puts the longest lines first. Lint and elab run
beside the build. The unit builds and tests, two runs per unit at a time, and
the cross-checks run at nice 5. ``JOBS`` (default the core count) sets the
compile jobs of the top-level build, the top-level lines run at a time and the
units built at a time. Every run has a wall-time limit of 900 seconds
(``RUN_TIMEOUT``), and a run that reaches it fails as timed out. Keep the long
lines at the head of ``dv/tb/tests.txt`` when you add tests. The mutant rows
are not part of the check. CI runs them after it with ``make mutants`` (see
`Mutants`_), and a row that fails fails CI.

CI runs on the machine that submits the change, which may have only two
cores, and a run that takes more than two hours does not land. The whole check
must therefore stay within 9,000 CPU seconds, build included, so that two
cores finish it in about 80 minutes. Measure it with ``time make check`` from
a clean clone on an otherwise idle machine and add user and system time,
because load from other jobs inflates the figure.

Nearly all of the time is spent in the evaluation of the design. A profile
with perf of three ``sinr`` slots puts about 86 % of the samples in the
design, its bound assertions and Verilator's scheduler, about 4 % in the copy
of every signal that an assertion samples, which is made once per time slot,
and about 4 % in the testbench and model classes. Four measures keep the
time down:

* The testbench uses two time slots per cycle. Inputs, TREADY included,
  change in the middle of the cycle, and the clock falls 1 ps before it rises,
  in the slot where the sinks sample the outputs. Only the rising edge is used
  by the design and the checkers.
* The top-level model is compiled twice. The first, instrumented build runs
  the two short lines of ``dv/tb/train.txt`` (one cell-search capture and one
  PDSCH slot), and the second build uses their branch profile
  (``-fprofile-use -fprofile-partial-training``). This takes about 22 % off
  every top-level line, including those that the training does not run. Both
  builds also optimize across files at link time (``-flto``), which takes a
  further 4 % off and costs no more compile time than it saves.
* Verilator copies every variable that a concurrent assertion reads at the
  start of every time slot, whole arrays included. A checker that indexes an
  array therefore does the lookup in a continuous assignment and asserts on
  the result, and marks the result ``public_flat_rd`` so that Verilator does
  not fold the lookup back into the assertion. The FFT checker's write and
  capture arrays (6 KB) were two thirds of that copy before it did so.
* A unit test program (the ``initial`` block of a unit testbench with every
  task it calls inlined) compiles to coroutines of up to 160,000 lines of C++,
  which gcc needs minutes to optimize. The unit build therefore compiles the
  generated files that hold only such coroutines at ``-O0``
  (``VL_TB_OPT``) and the rest at ``-O2``. The ``ssb_detect`` and ``control``
  testbenches carry ``no_inline_module`` so that their test programs get
  files of their own, apart from the scheduler. The PSS search testbench
  keeps its test program in the root files, at ``-O2``, because it computes
  its reference correlations there and its tests ran two to six times slower
  at ``-O0``.

The Verilator runtime is compiled once per build folder and shared through
ccache, which ``.ci/run`` installs. The cache lives in the build folder, so it
works with an empty ``HOME`` and starts empty in a clean clone.

Assertions stay on, and every run starts from a random initial state.

The table gives the CPU seconds (user and system) of each phase of the check
before and after the link-time optimization and the FFT checker change. They
were measured on one eight-core machine that other work shared at the time,
with ccache installed as in CI. Wherever the two columns differ, the runs of
both trees were made side by side, so that both saw the same load. The whole
``make check`` was not run for these figures, and the total is the sum of the
phases. The unit lists ran while the machine was at its busiest, so their
figure is the least accurate. Every one of the 128 top-level logs and the 32
FFT unit logs was the same in both trees line for line, apart from the
wall-time and CPU lines of Verilator's closing report.

.. list-table::
   :header-rows: 1
   :widths: 24 12 12 52

   * - Phase
     - Before
     - After
     - Measured as
   * - Top-level build and training
     - 366 s
     - 352 s
     - ``make build/top/Vtb`` with ``VL_BUILD_JOBS=1`` in two clean trees
   * - Top-level lines
     - 3,746 s
     - 3,303 s
     - every line of ``dv/tb/tests.txt`` run alone, summed
   * - Unit builds
     - 459 s
     - 459 s
     - the build step of ``make test-<unit>`` for each unit in turn with
       ``VL_BUILD_JOBS=1``, after column not measured again because only the
       FFT checker changed
   * - Unit lists
     - 1,630 s
     - 1,622 s
     - ``scripts/run_tests.sh`` on each list with ``RUN_JOBS=1``, the FFT list
       again in both trees (94.5 s and 86.4 s). The ``ssb_detect`` list takes
       1,250 s of the total
   * - Cross-checks
     - 107 s
     - 107 s
     - ``scripts/check_model.sh`` in a new build folder,
       ``check_reg_header.py`` and ``check_seqgen_py3gpp.py``
   * - Lint and elab
     - 22 s
     - 22 s
     - ``make lint`` and ``make elab``
   * - Total
     - 6,330 s
     - 5,865 s
     -

Other options were measured on a sample of seven top-level lines and not
taken. ``-O3`` took 1 % off the lines for about 100 s more compile time, and
Verilator's own ``-O3`` made no difference. clang 14 with its own branch
profile ran about as fast as gcc with link-time optimization and compiled
about 50 s longer. Three more training lines (an SSB order line, a PDCCH line
and a drift line) took about 2 % off the lines that they resemble for 65 s
more training. A branch profile for the ``ssb_detect`` unit took 16 % off its
lines (142.5 s to 120.0 s on four of them) but costs about 165 s of build and
training, which is about what it saves on the whole list.

CI times the check apart from the mutant rows and prints its CPU seconds
(user and system of every process that the check waited for). On this
release, from a clean clone with an empty ``HOME``, the check took 6,212
CPU seconds and 20 minutes 15 seconds on an eight-core machine with nothing
else running, within the budget, and 6,599 CPU seconds with ``make synth``
running beside it. The whole CI run, check and mutant rows, took 10,825 CPU
seconds and 42 minutes 52 seconds. The figure depends on the machine: the check of an
earlier release took 12,730 CPU seconds on a machine of the same kind with
nothing else running, and 8,267 on another under load, with ``cellsearch``
lines about twice as slow on the idle one. A two-core machine therefore
meets the budget only if it is about as fast per core as the machine of
this figure.

The first two measures were timed on single lines, each pair of runs side by
side on the same loaded machine. The branch profile took ``cellsearch``
(capture 0) from 26.0 to 20.2 CPU seconds and ``e2e_30k``, which the training
does not run, from 43.0 to 32.0. The two time slots per cycle took
``cellsearch`` (capture 0) from 21.6 to 21.0 and ``e2e_30k`` from 41.6 to
40.6, with the same log line for line. The second compile and the training
cost about 330 CPU seconds (a top-level compile at ``-O2`` takes about 300 s),
against about 1,800 s that the profile saves on the top-level lines, so it
pays for itself on two cores as well.

A new top-level line costs about 10 CPU seconds per millisecond of simulated
time: about 17 s per cell-search capture, about 4.5 s per PDSCH slot at 30 kHz
and 35 s for ``trk_drift``. Keep the sum under 9,000 CPU seconds when you add
lines, and keep each stimulus to what its checks need, because an idle cycle
costs as much as a busy one.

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
   * - Control-stream checker
     - AXI4-Stream sink with its own TREADY pattern or a hold. It checks that
       a presented beat stays until taken, decodes every packet and keeps
       it for the tests, see `Control stream`_.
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
  bounds (Equalization section), once the job's status has been read and its whole slot is in the
  reference receiver;
* each status entry (tag, code, beat count) against the outcomes that the
  FIFO and context model allows, and STATUS_BEATS against the data beats seen
  for DONE;
* after a soft reset, no status for the flushed jobs and a flushed packet
  closed by exactly one abort beat when it was open.

``tb_top`` holds concurrent assertions that TVALID stays high and TDATA,
TLAST and TUSER stay stable until a beat is taken on both streams, and that
the outputs are quiet while ``rst_n`` is low from the second clock edge of
the run on. Every test also fails on an event it does not expect and on a non-zero
INPUT_DROPS.

Tracking in the model
~~~~~~~~~~~~~~~~~~~~~

The transmitter model restarts the carrier phase at every symbol: symbol
``l`` is turned by ``-CARRIER_PHASE`` times the sample time of its first
useful sample, on the transmitter's own sample count. It can also step its
frequency offset at a given sample and delay the signal by a sample-clock
drift, one delay per symbol. The reference receiver derotates with NCO_FREQ
plus the part of the stimulus offset that a test tells it tracking should
remove, and forms the records of the specification from its own grid: the
carrier phase at each CP end with the slips taken out, and one sample pair of
timing per slip less the signal's delay. It rotates each symbol onto its DMRS
symbol with these records, as the equalizer does.

With the loops off, the records depend only on the registers and the slips,
so the model predicts them exactly and every beat is held to the usual
bounds. The equalizer turns a data symbol by the difference of the window
timings of its own window and its DMRS symbol's window, which move only with
the slips and the TRK_TDRIFT steps. A timing measurement corrects TRK_TIME
but moves no window, so it must never reach the ramp. The ``trk_ramp_slip``
and ``trk_ramp_move`` lines and their ``_late`` forms run the timing loop
alone with KT_I 15, where TRK_TDRIFT stays near zero. The windows then move
only with the slips, and the model predicts every beat with no fit, as with
the loops off. These lines fail if the TRK_TDRIFT read in each symbol could
have moved the windows by more than 1/64 sample pair between a DMRS symbol
and its data symbols, which the model leaves out. With other loop
settings, the block's records also carry the loop's residual phase and
timing. Only the ``trk_drift_selective`` and ``trk_sel_*`` lines predict
both, from the tracking registers read in every symbol (see below).
``trk_ramp_drift`` predicts the ramp in the same way and fits the phase,
and the other tracking tests fit both within limits. ``trk_pull_in``,
``trk_indep_slots``, ``trk_indep_symbols``, ``trk_numerology`` and
``trk_drift_selective`` hold NCO_FREQ plus TRK_FREQ to the specification's
frequency error bound, 0.8 % of the subcarrier spacing, in every read where
its conditions hold: TRK_STATE.LOCK reads 1, 14 symbols have ended since the
last gain change, and the slots carry jobs as the bound asks. They set
LOCK_TH to 6 with KF_L 0, which leaves the loop unchanged and makes LOCK
readable. A read where the bound does not apply is printed with the reason,
and a test in which it applies to no read fails. The other tracking tests
hold NCO_FREQ plus TRK_FREQ, once settled, within their own 50 Hz of the
stimulus offset. For every symbol the scoreboard
then fits the common phase and the subcarrier ramp between the block's
values and the model's, fails the job if the phase exceeds 0.05 rad plus the
phase of 50 Hz over the distance to the DMRS symbol or the ramp reaches a
quarter of a sample pair (half a pair in ``trk_drift``), and removes both
before applying the bounds. The test prints the largest fitted phase and
timing. Beats of the slots in which a loop is still pulling in are checked
for order, tags and count but not for value, and the test says which.

The ``trk_lock_*`` lines run the frequency loop with the specification's
recommended settings (FREQ_EN and PHASE_EN set, KF_P 3, KF_I 8, KF_L 2 and
LOCK_TH 6) from the start, through a pull-in, a step, drift with slips, and
hold-over to tracking lost. ``+LOCK`` selects them in ``trk_pull_in``,
``trk_step``, ``trk_drift`` and ``trk_hold``, and ``+KF_L`` and
``+LOCK_TH`` change them. In every symbol the test reads TRK_STATE,
TRK_FREQ and TRK_DRIFT, holds NCO_FREQ plus TRK_FREQ to the specification's
bound wherever LOCK reads 1 and its other conditions hold, and holds every
CP step to the loop rule with the shifts that the LOCK read in that symbol
selects. After a step of the offset the bound waits until LOCK has read 0,
because the specification leaves LOCK set until a later measurement clears
it. After each DMRS window the test decides what LOCK must read in symbol 1
of the next slot: 1 where the frequency error stayed within half the lock
threshold over symbols 2 to 11 and TRK_DRIFT within half its limit over
symbols 11 to 13, 0 where either stayed beyond twice its limit, and nothing
in between. In ``trk_lock_hold`` LOCK must also read 0 from the slot start
that makes HOLD read 1. A line in which no window decides LOCK, or in which
the bound applies to no read, fails.

The frequency tests also hold every step of the loop to the specification.
In the middle of every symbol they read TRK_FREQ and TRK_DRIFT. The model
forms the CP correlation of the symbol since the last read from its own
samples, where the offset is already removed, as the specification defines
it (the S samples before the window on both antennas, every part rounded to
8 bits), and adds the residual that the block's TRK_FREQ left in that
symbol. Applied to the last read, the loop rule gives the expected TRK_FREQ:
the last TRK_FREQ plus the last TRK_DRIFT plus ``e * 2^-KF_P``, since the
symbol's own drift increment reaches TRK_FREQ one symbol later. The block
must agree within five deviations of the difference that the two sides'
independent 8-bit rounding makes, which the model computes for each symbol.
Steps that may hold a DMRS phase (after symbol 11 of a job with two DMRS
symbols) or the stimulus step are not compared, except in
``trk_drift_selective``.

In ``trk_drift_selective`` and the ``trk_sel_*`` lines the model also
predicts the DMRS phase and, for every beat, the phase and timing
corrections of the records. The test reads the tracking registers in every
symbol just after its CP end, where TRK_TIME holds the symbol's timing
record, and finds the block's grid from SLOT_TIME and the slips taken since
the last read. These are the slips that tracking issued (TRK_STATE) less the
growth of the pending count (SLIP). A jump of TRK_TIME cannot count them,
because with KT_P 1 a timing measurement moves it by up to a sample pair as
well. Their direction is that of the pending count where one was seen, and
otherwise toward zero from the timing before the slip.

The model demodulates DMRS symbols 2 and 11 on the block's windows,
despreads the pilots, turns the pilots of symbol 11 by the window timing
difference of the two symbols at the middle of each CDM pair, and takes the
angle of the sum over 8-RB chunks, antennas and layers of the chunk sums'
product, as the specification defines it. The window timing difference is
the net slips between the two CP ends plus the TRK_TDRIFT added at each
symbol end between them. TRK_TDRIFT is read once per symbol, so where a
timing measurement changed it between two reads the model tries both symbol
ends. To the angle it adds the residual that the TRK_FREQ of each symbol
left between the two windows and the carrier-phase records, takes off the
difference of Phi and scales as the specification does.

With PHASE_EN set the model follows ``rho`` itself. Every CP error that the
model forms moves it by ``2^-KF_P`` of the way toward the error less the
frequency step that the error makes, and so does each DMRS error, and ``Phi``
adds ``rho`` once per pair. The DMRS phase lands in one of the three steps
after symbol 11, before or after that step's CP error, which sets the
``rho`` it carries. The test tries every window timing candidate and every
placement, and takes the one that fits best. That step must then hold the
error times ``2^-KF_P`` and the others nothing, each within its CP step
bound plus the drift increment ``e * 2^-KF_I``, which may reach TRK_FREQ
one symbol early. The DMRS bound adds five deviations of the rounding of
the chunk sums. ``rho`` then moves through the window with the DMRS error
in its place. The test reads the slot after the last job slot up to its
symbol 0, so the DMRS phase of every job slot is checked.

For every symbol of every job in these lines the scoreboard is given the
phase and the ramp that the block's output must show against the model's.
The phase is the residual that TRK_FREQ left between the window middles of
the symbol and its DMRS symbol, less the difference of their ``Phi``. The
ramp is the error of the window timing difference of the two symbols
against the signal's move between their windows. The slips move both alike,
so it is the TRK_TDRIFT added at the symbol ends between them less the
drift that the transmitter applied. TRK_TDRIFT is read once per symbol, and
where the next read differs the test takes the middle of the two values and
adds half their difference to the ramp's tolerance. The fit must land
within 0.05 rad of the predicted phase and within 0.02 sample pairs plus
that half difference of the predicted ramp. The 0.02 pairs cover the
rounding of the two records and the noise of the fit. ``trk_sel_phase_off``
keeps PHASE_EN clear (``+PHASE_OFF``), where ``Phi`` is zero, and the other
lines run with PHASE_EN set, as in operation. The model takes its windows
where the block's are: it starts GRID_TIME's offset late and slips where the
block's slips were counted, and at every slot start the grid's lateness
from SLOT_TIME must equal the slips counted.

The tracking tests send their job slots at -30 dBFS and 25 dB SNR with GAIN
3, which keeps each component of the ingress output more than five standard
deviations below saturation. Clipping after the derotation depends on the NCO
phase, which the loop sets. ``trk_numerology`` comes within three deviations
of full scale on one antenna, so there the model saturates each sample where
the block does: it keeps the samples unsaturated, follows the block's NCO
phase from NCO_FREQ and the TRK_FREQ read in every symbol, and clips each
sample at that phase before turning it back onto its own. ``+LEVEL_DBFS``, ``+SNR_DB`` and ``+PATHS`` change the level, the
SNR and the number of channel paths of a tracking test. The frequency tests
print NCO_FREQ plus TRK_FREQ against the offset in the middle of every
symbol.

Control stream
~~~~~~~~~~~~~~

The control-stream checker applies the beat format and packet rules of the
specification to every beat as it arrives:

* the kind is 0, 1 or 2, and a new packet starts only after a TLAST, so a
  beat of another kind or tag inside an open packet is an interleaving
  error;
* beats alternate between ``y`` with symbol and subcarrier (bit 63 clear)
  and ``h`` with the noise variance (bit 63 set), TLAST never falls on a
  first beat, the exponent stays constant, the symbol is the packet's own
  and in range, and subcarriers rise;
* an abort beat has TLAST, zero data and the packet's kind and tag, and
  only closes a packet that has sent a beat, so there is exactly one per
  dropped open packet;
* PBCH packets of one tag leave in symbol order and PDCCH packets of one
  tag in non-decreasing symbol order.

The SSB tests compare the PBCH packets with the model RE by RE and the
SS-RSRP, SS-SINR, FFO and MEAS times with the specification's result bounds
(see the reference model's SSB bounds), and check that each PBCH job posts
its status only with its PBCH output finished.

When a PBCH packet has REs outside the bounds, the test also prints, per
antenna, the single window sample that best explains the packet's ``y``
error (index ``n`` and amplitude ``a`` of ``a exp(-j 2 pi (k - 120) n / 256)``
and the share of the error energy it removes). It then reports the share
removed by each of these causes, computed from the model's band-limited
decimated stream: the window one decimated sample late or early, the window
one to ``D - 1`` input pairs early with its phase ramp taken out, sample
``n`` taken from the next or the previous symbol, from anywhere in the
stream nearby, or from the other antenna, and a complex multiple of either
antenna's ``Y``. These lines are diagnostics and check nothing.

The PDCCH tests compare every PDCCH packet of a job with the model once the
job's status has been read and its CORESET symbols are in the reference
receiver. The model (``rfl_pdcch_model``) demodulates the CORESET symbol,
forms the least-squares estimates at subcarriers 1, 5 and 9 of every RB with
the DMRS of the CORESET's own N_ID, interpolates within each REG bundle or
over the whole CORESET, and takes the noise variance from the symbol's own
residuals. The check covers:

* the job's packets in symbol order, CORESET 0 before CORESET 1, and the
  packets of different jobs in job start order;
* exactly the 9 REs per RB of the CORESET, subcarriers ascending, one noise
  value per packet, words of ``y`` within 1024 and of ``h`` within 1448, and
  the exponent at most 15;
* per RE the specification's PDCCH bounds, ``4 q + 2^(E-1)`` for ``y``,
  ``6 q + 2^(E+1)`` for ``h`` and ``0.01 sigma + 10 q + 2^(E+1)`` for the
  noise deviation, in both forms. An RE outside the hard form, with
  ``max(4 q, F)``, ``max(6 q, 1.5 F)`` and ``max(10 q, 2.5 F)`` in place of
  the terms in ``q``, is an error. An RE outside the statistical form alone
  is printed and counted, and the count is printed at the end without a
  limit, because the specification gives no number for it;
* the control-stream count of STATUS_BEATS against the beats of the job's
  PDCCH packets, 0 for a job without a PDCCH flag or a dropped job, and the
  status read only after the last beat of the job on both streams;
* an ABORTED job's packets a prefix of the expected ones, the last closed by
  its only abort beat, and a flushed job's packets each closed.

``F = 2^(E0+3)`` is not seen at the ports. When the noise word is below 8192
the packet's ``E`` equals ``E0``, and the check takes ``F = 2^(E+3)``.
Otherwise it takes the largest power of two from 16 up that is at most both
``2^(E+3)`` and the larger of 16 and ``256 q / 15``, which the specification
gives as upper limits of ``F``. The hard form can then be looser than the
specification's by up to that difference.

The DMRS sequence and mapping are compared with py3gpp's pseudo-random
sequence and QPSK mapper by ``dv/py/check_pdcch_py3gpp.py`` on 44 CORESET
symbols exported by ``dv/model/pdcch_export.sv`` (``scripts/check_model.sh``),
for both the receiver model and the transmitter.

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
  ``x`` minus the sent symbol, with the model's ``x`` saturated to the beat
  format like the block's.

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
       predicts the slipped windows and the window timings that take each
       slip's ramp out of the later symbols.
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
   * - ``cellsearch_0`` to ``cellsearch_12``
     - The requirement's cell-search target, 100 captures split over 13
       lines of seven or eight by ``+FIRST`` and ``+COUNT``, so that a line
       takes about three minutes. Each capture is 2 ms at -3 dB
       per-antenna SNR with a random cell ID, a CFO uniform in plus or minus
       20 kHz, a random half-frame position that leaves at least one whole
       PSS in the window, a full burst, and a four-path channel with delays
       up to 8 samples (260 ns). Even captures use a 15 kHz SSB (case A),
       odd ones 30 kHz (cases B and C in turn), L 4 or 8 at random. A
       hardware reset precedes even captures and a soft reset odd ones. Each
       capture programs SSB_CFG and SEARCH_*, starts the search, waits for
       SEARCH.START to clear and reads the PEAK registers. The line checks
       the protocol (SEARCH reads 1 until the end, no end before the window,
       SEARCH_DONE, PEAK field rules and ranking, registers cleared by each
       reset) and prints one line per capture, hit or miss with its cause.
       A miss also lists every valid peak with its TIME error against the
       nearest SSB's first useful PSS sample through the mean delay, its FFO
       error against the stimulus, its metric, and the model's SS-SINR.
       ``dv/py/cellsearch_figure.py`` sums the lines' captures and fails
       below 95 correct, so the figure decides the target.
     - Both SSB spacings, cases A, B, C, L 4 and 8, both resets
   * - ``ssb_half_sc``
     - Searches at +7.4 and -7.6 kHz CFO with a 15 kHz SSB at 6 dB. N_ID and
       HF_TIME correct and PEAK FFO within the specification's bound at the
       model's SS-SINR (about 330 Hz here).
     - Offset near half a subcarrier
   * - ``ssb_half_sc30``
     - The same at +14.8 and -15.2 kHz with a 30 kHz SSB (case C).
     - Offset near half a subcarrier at 30 kHz
   * - ``ssb_weak_early``
     - A cell 8 dB weaker whose PSS ends 40 microseconds before the strongest
       cell's. The strongest cell is detected with its N_ID and timing and
       ranked first.
     - Candidate replacement (C5)
   * - ``ssb_reset``
     - The hardware reset and the soft reset alone and in mid-search, each
       followed by an APB access and a pair in its first cycle. PEAK
       registers and SEARCH cleared, no SEARCH_DONE from the cut search, and
       a new search finds its cell.
     - Resets alone and in mid-search
   * - ``ssb_30k_on_15k``
     - Connected mode, a 30 kHz SSB (case C, index 1) 4.5 MHz below the
       centre of a 15 kHz 106 RB carrier, SSB every 5 ms, a PDSCH job with
       PBCH on every occasion, PDSCH on every RB but the carrier's centre
       RBs, with the SSB's 40 RB rectangle (RBs 8 to 47, symbols 4 and 5)
       rate-matched out. PBCH
       leaves on every occasion and matches the model RE by RE, MEAS0
       within its bounds, every PDSCH beat within its bounds.
     - R5
   * - ``ssb_15k_on_30k``
     - A 15 kHz SSB (case A, index 1) 4.5 MHz above the centre of a 30 kHz
       51 RB carrier, PDSCH on every RB at least 2 MHz clear of the SSB and
       off the carrier's centre RBs, otherwise as above.
     - R5
   * - ``ssb_pdsch_overlap``
     - A 15 kHz SSB on RBs 10 to 29 of a 15 kHz 52 RB carrier, a PDSCH on
       every RB with the SSB rectangle, PBCH and the serving measurement in
       the same slot.
     - SSB overlapping the PDSCH
   * - ``ssb_neighbours``
     - Four neighbours 2 to 8 dB below the serving cell, coincident with it
       (PSS offsets 0, 2, -3 and 5), 30 kHz SSB in symbols 2 to 5 on a
       30 kHz carrier with a job in every monitored slot, SSB_SHARE 1, six
       occasions. Every neighbour measured in any four occasions, every
       result within its bounds. Because a neighbour goes first on every
       occasion, the serving cell may be skipped, and its PBCH then dropped.
     - R13, C6
   * - ``ssb_ctrl_hold``
     - Control TREADY held low inside the first PBCH packet of an occasion
       until past its last SSB symbol. Exactly one abort beat closes the
       packet, no later packet of the occasion, PBCH_DROP, the job ends
       DONE, and the next occasion's PBCH is complete and correct. A soft
       reset at the end must leave every MEAS word at 0.
     - R16, C3
   * - ``ssb_cp_gap``
     - Four neighbours on a 30 kHz carrier with PSS offsets of -300 to +160
       samples, changed between occasions, so that their symbols become
       ready around the data symbols' boundaries. SSB_SHARE 1 and four
       occasions, because at 30 kHz the serving cell alone would take every
       SSB job and no neighbour symbol would reach the FFT. Every neighbour
       measured within the four occasions, every data beat and every posted
       SSB result within its bounds.
     - C4
   * - ``ssb_pbch_reset``
     - Connected mode as in ``ssb_ctrl_hold``, with control TREADY held
       inside the first PBCH packet of occasion 1 and a soft reset started
       while the beat is presented. The beat stays unchanged through the
       reset, SEARCH.START written during it reads 0 and starts no search,
       and on release the held beat and exactly one abort beat close the
       packet. A CTRL read and a pair in the first cycle after the reset, the
       MEAS words at 0, then the grid started again, and occasion 2 measured
       with its PBCH complete and within the bounds.
     - Soft reset in mid-PBCH packet, SEARCH.START during a soft reset
   * - ``ssb_search_carrier15``, ``ssb_search_carrier30``
     - A search with CARRIER_PHASE of a 3.5 GHz carrier committed with the
       grid stopped, a 15 kHz (case A) or 30 kHz (case C) SSB at 6 dB and a
       CFO of 2.3 or -4.1 kHz. The model turns every SSB symbol by the word
       times the sample time of its useful part, as a receiver with a
       free-running oscillator sees it. N_ID and HF_TIME correct, PEAK FFO,
       RSRP and SINR within the specification's bounds, so the PBCH-DMRS
       phase that refines the FFO must be taken after the carrier-phase
       rotation.
     - C1 in a search
   * - ``ssb_search_adjacent15``, ``ssb_search_adjacent30``
     - A search while a carrier of the other spacing (30 kHz 51 RB or
       15 kHz 106 RB) carries PDSCH 10 dB above the SSB per RE on every RB
       around the SSB's rectangle, which is rate-matched out, so the RBs on
       both sides of the SSB are occupied. The SSB 4.5 MHz from the
       carrier's centre at 10 dB SS-SINR. N_ID and HF_TIME correct, FFO, RSRP
       and SINR within their bounds.
     - A strong signal next to the SSB's band, search
   * - ``ssb_adjacent_30k_on_15k``, ``ssb_adjacent_15k_on_30k``
     - Connected mode as in ``ssb_30k_on_15k`` and ``ssb_15k_on_30k``, with
       the serving cell 10 dB below the PDSCH per RE, the SSB's rectangle
       rate-matched out and the PDSCH on every other RB, so on both
       neighbouring RBs, at 30 dB SNR. One checked occasion: MEAS0 within its
       bounds, every PBCH ``y`` and ``h`` within the result bounds against
       the model's transform, the PBCH exponent by the specification's rule
       and every PDSCH beat within its bounds.
     - A strong signal next to the SSB's band, connected mode
   * - ``ssb_search_loaded``
     - A search with the grid running on a 15 kHz 106 RB carrier whose jobs
       demodulate every symbol of every slot (PDSCH on all RBs but the
       SSB's), so that the FFT serves SSB requests only between full data
       symbols and the detector's second request of SSB symbol 1 can find
       it overwritten. The specification's outcome either way: the cell is
       detected with its N_ID and HF_TIME within 2 samples, RSRP and SINR
       within their bounds. The FFO is held to its bound only when both
       PBCH symbols were taken, which the ports do not show, so a FFO
       outside it is printed, not failed. Every PDSCH beat within its
       bounds while the search runs.
     - Second request of SSB symbol 1 under full FFT load
   * - ``ssb_strong_neighbour``
     - Connected mode at 30 kHz with one neighbour 10 dB above the serving
       cell and aligned with it, both parities, at -46 dBFS so that the
       stronger SSB clips neither the ingress output nor the capture buffer
       and the rule's exponent (4) lies above its floor. The PBCH exponent of the
       checked occasion follows the specification's rule from MEAS0_RSRP, so
       the serving cell's RMS sits between 64 and 128 field units whatever
       the neighbour, and every PBCH ``y`` and ``h`` is within the result
       bounds. MEAS0 and any neighbour result within their bounds around the
       model's S and N, with the other cell's energy on the SSS REs counted
       as interference.
     - PBCH precision with a stronger cell
   * - ``ssb_order_30k``, ``ssb_order_30k_on_15k``
     - Connected mode with SSB_SHARE 0 and one neighbour 6 dB below the
       serving cell, its PSS 936 pairs after the serving cell's on a 30 kHz
       51 RB carrier (30 kHz SSB, case B, index 1, on RBs 16 to 35), or 800
       pairs after it on a 15 kHz 106 RB carrier (30 kHz SSB, case C, index
       1, 4.5 MHz below the centre). Each of three occasions has one job in
       its slot with PDCCH on CORESET 0 in symbols 0 and 1, PDSCH in symbols
       2 to 13 with DMRS in symbol 2, one or two layers, and JOB_FLAGS.PBCH,
       so the FFT transforms every symbol of the slot. The PDSCH covers
       the RBs at least 2 MHz clear of the SSB's band and, at 30 kHz, the
       SSB rectangle's RBs, which are rate-matched out in the SSB symbols.
       A PDSCH next to the SSB's band meets the PBCH issues of
       ``ssb_30k_on_15k`` and ``ssb_pdsch_adjacent30``. On every occasion the
       serving cell posts one result with SKIPPED clear, VALID, MEAS0_TIME
       exact and RSRP and SINR within their bounds, and its three PBCH
       packets leave with ``y`` and ``h`` within their bounds. The neighbour
       is measured within its bounds or reported skipped. No PBCH_DROP, and
       every PDCCH and PDSCH beat within its bounds. ``+NO_NEIGHBOUR`` runs
       the same slots without the neighbour.
     - Serving cell first under load
   * - ``ssb_order_walk``
     - As ``ssb_order_30k`` over seven occasions, with NBR0_OFFSET set
       between occasions to 1024, 936, -1024, 904, 300, 1000 and -96 pairs
       and JOB_FLAGS.PBCH on the first, third, fourth and sixth. A job
       without the flag sends no PBCH packet.
     - Serving cell first at every neighbour offset
   * - ``ssb_pdsch_adjacent30``
     - The slots of ``ssb_order_30k`` without the neighbour
       (``+NO_NEIGHBOUR``) and with the PDSCH on every RB (``+ADJACENT``),
       so the RBs on both sides of the SSB's band carry 30 kHz PDSCH at the
       SSB's level. The same checks.
     - SSB next to the carrier's own PDSCH at one spacing
   * - ``ssb_fill_pbch30``, ``ssb_fill_pdcch30``
     - Connected mode with SSB_SHARE 0 on a 30 kHz 51 RB carrier without
       other content, a 30 kHz SSB (case B, index 3, SSB subcarrier 0 at
       RB 2) with PERIOD 10 ms and HF 1, and four neighbours 6 to 12 dB
       below the serving cell, their PSS at -1004, 144, -877 and -956
       pairs on the first occasion and at 512, -1024, 1024 and -64 on the
       second. The job in each occasion's slot has no PDSCH part and either
       JOB_FLAGS.PBCH alone or, in the second line, PDCCH on CORESET 0 in
       symbols 0 and 1 (RBs 28 to 50), so the FFT has no main symbol
       during the occasion. On both occasions the serving cell and every
       neighbour post one result each with SKIPPED clear, VALID,
       MEASc_TIME exact and RSRP and SINR within their bounds, and
       SSB_SKIPPED stays clear. The PBCH job's three packets are within
       their bounds. The PDCCH job sends no PBCH packet, and its PDCCH
       packets are within their bounds.
     - Neighbour fill beside a job without main symbols
   * - ``ssb_fill_30k_on_15k``
     - The same checks on a 15 kHz 106 RB carrier with a 30 kHz SSB (case
       C, index 1, on RBs 4 to 43) every 5 ms, the neighbours at -1024,
       1024, -515 and 333 pairs, then at 1024, -1024, 600 and -90, and a
       PBCH-only job in the slot of each of two occasions.
     - Neighbour fill, 30 kHz SSB on a 15 kHz carrier
   * - ``ssb_fill_prev_slot``
     - The same checks on a 30 kHz carrier with a 30 kHz SSB (case B,
       index 1, in slot 0 of its half frame) every 5 ms. The only job of
       each occasion lies in the slot before it, in the previous half
       frame: a PBCH-only job on the first occasion and a PDCCH-only job on
       the second. Neither sends a PBCH packet, because their slots hold no
       occasion.
     - Neighbour fill after a job in the slot before
   * - ``ssb_fill_walk``
     - The same checks over three occasions with a random carrier
       numerology and width, SSB case (A, B or C), L, index and position,
       PERIOD 5 or 10 ms with HF, one to four enabled neighbours 4 to 12 dB
       down, and per occasion their offsets over the whole range (each end
       drawn one time in eight) and the job in the occasion's slot and in
       the slot before (none, PBCH only, or PDCCH only in symbols 0 and 1).
       A CORESET in the occasion's slot is drawn only where every
       neighbour's SSB starts a whole symbol after CORESET symbol 1 ends,
       so that the FFT has no main symbol left during the occasion. A
       neighbour whose NBRj_CELL.EN is clear must post no result. Seed
       159 draws a 15 kHz 87 RB carrier, a 30 kHz SSB (case B, index 3)
       and three neighbours, with PDCCH-only jobs in the slots of two
       occasions and a PBCH-only job in the slot before the third.
       ``+NO_JOBS`` runs any ``ssb_fill_*`` line without its jobs.
     - Neighbour fill over random occasions
   * - ``ssb_weak15``, ``ssb_weak30``
     - Connected mode with the serving cell alone, a 15 kHz SSB (case A) on
       a 15 kHz 52 RB carrier or a 30 kHz SSB (case C) on a 30 kHz 51 RB
       carrier, index 1, SSB subcarrier 0 at RB 10. The grid runs with no
       carrier content, and the job in each occasion's slot has no PDSCH
       part and JOB_FLAGS.PBCH. One path of unit gain per antenna puts 2
       ingress units on every SSB subcarrier (``|Y|`` about 512, so ``E`` is
       3) at 40 dB SNR. Three checked occasions: MEAS0 within its bounds and
       every PBCH ``y`` and ``h`` within the result bounds, subcarrier 120
       (the mixer's 0 Hz) included, where the capture's rounding noise is
       most of the bound and any mean of that rounding lands.
     - Capture rounding at a weak SSB
   * - ``ssb_pss_overlap``, ``ssb_pss_overlap_flat``
     - A search at 15 kHz (case A, index 0) over two cells with one
       frequency offset of 1.5 kHz and no carrier content, each cell through
       four paths of up to 8 samples or, in the second line, one path. Cell A (N_ID 400,
       4.3 dB stronger) has its SSB's first symbol 4,000 samples into the
       capture and cell B (N_ID 710, 20 dB SNR per RE) 6,845 samples later,
       so A's SSB symbol 3 lies over B's PSS and B's SSS is clear of A. B is
       detected with its N_ID, HF_TIME within 2 samples and its FFO, RSRP and
       SINR within their bounds. A is detected with its N_ID and HF_TIME,
       RSRP and SINR within their bounds, and its FFO only printed, because
       B's PSS over A's symbol 3 lies outside what the FFO bound assumes.
     - Another cell's energy in a candidate's PSS symbol
   * - ``trk_carrier_30k``, ``trk_carrier_15k``
     - A 3.5 GHz carrier (CARRIER_PHASE 0xEEAAAAAB) with the loops off, jobs
       on every RB with DMRS at 2, or at 2 and 11, and 64QAM. A LATE
       firmware slip in symbol 5 of one slot and two EARLY slips in symbol 8
       of the next, so data symbols lie on both sides of a slip from their
       DMRS. Every beat against the model, which restarts the carrier phase
       in the transmitter and forms the records of the specification.
       TRK_TIME reads plus and minus 256 after the slips.
     - C1, carrier phase with slips, timing records
   * - ``trk_window_30k``, ``trk_window_15k``
     - WINDOW 0 in slots 1 and 2 and WINDOW 64 from slot 3 by COMMIT, a
       3.5 GHz carrier, loops off, 64QAM on every RB with DMRS at 2 and 11,
       paths within 4 samples, a LATE slip at WINDOW 0 and an EARLY slip at
       WINDOW 64. Every beat against the model within the usual bounds.
     - Window advance at both ends of its range
   * - ``trk_unlock``
     - TRK_TLIMIT at half a sample pair. A LATE slip sets TRK_TIME to 256,
       TRK_STATE.UNLOCK and TIMING_UNLOCK through ``irq``, an EARLY slip
       clears UNLOCK. Firmware slips do not count in TRK_STATE. Then, with
       TIME_EN, two LATE slips in a slot without a job: the timing loop
       slips back once per symbol after the pending count empties and
       TRK_TIME returns to 0.
     - Timing unlock, slips at one per symbol
   * - ``trk_hold``
     - Frequency loop on, TRK_HOLD 2, jobs in slots 1 and 2, none in 3 to 5,
       one in 6. HOLD from the second slot start without a reference,
       LOST and TRACK_LOST through ``irq`` at the third and not before,
       TRK_DRIFT constant and TRK_FREQ moving by whole drift steps, one per
       symbol, during hold-over, and HOLD and LOST clear after the
       reference of slot 6.
     - Hold-over, tracking lost
   * - ``trk_pull_in``
     - 30 kHz, 3.5 GHz carrier, an offset of -5.3 kHz with NCO_FREQ set
       2 kHz away, as search could leave it. Frequency and phase loops on,
       with KF_P 2 and KF_I 6 for three slots, then the gains of the unit's
       own tests (KF_P 3, KF_I 8). NCO_FREQ plus TRK_FREQ within the
       specification's bound (240 Hz) at the end of slot 5, the end of slot 4
       being fewer than 14 symbols after the gain change. Beats of slots 1
       to 3 are not compared.
     - Frequency pull-in
   * - ``trk_step``
     - As ``trk_pull_in`` with NCO_FREQ on the offset, KF_P 2 and KF_I 6
       throughout and a 1 kHz step in symbol 6 of slot 2. Within 50 Hz
       before the step and from slot 4 on. Beats of slots 2 and 3 are not
       compared.
     - Frequency step in mid-slot
   * - ``trk_indep_slots``
     - A new channel every slot, jobs alternating one DMRS symbol and two,
       a 700 Hz offset on NCO_FREQ, KF_P 3 and KF_I 8. Within the
       specification's bound at the end of every slot, and every TRK_FREQ
       step against the model's CP correlation.
     - R8
   * - ``trk_indep_symbols``
     - ``trk_indep_slots`` with ``+EVERY_SYMBOL``: within the
       specification's bound in the middle of every symbol of every slot,
       where LOCK reads 1 in that read.
     - R8, the NCO frequency within its bound throughout
   * - ``trk_drift``
     - Sample clock 100 ppm slow from slot 1, applied by the transmitter as
       a growing delay of the signal, about 1.6 samples per slot, on one
       path so the slope measures the drift alone, with all three loops on
       (KF_P 3, KF_I 8, KT_P 1, KT_I 4). TRK_STATE polled early in every
       symbol: at most one tracking slip per symbol end. At every slot start the
       grid within one sample of the signal and the window inside the
       ISI-free part of the CP. The model slips its own grid where the
       rounded delay steps and holds the true delay in its timing records.
       Beats of slots 1 to 3 are not compared. ``+DRIFT_PPM`` and
       ``+DELAY`` set the drift and the starting delay, so a constant
       fractional delay probes the timing measurement without slips.
     - R4, slips in many slots and inside slots
   * - ``trk_drift_selective``
     - Sample clock 100 ppm slow as in ``trk_drift`` over 8 slots, a 1.3 kHz
       offset 300 Hz from NCO_FREQ and two paths up to 8 samples apart,
       kept in every slot, so the power of the three 8-RB chunks differs
       and the timing the loop settles on lies between the paths. FREQ_EN,
       TIME_EN and PHASE_EN with KF_P 3, KF_I 8, KT_P 1 and KT_I 4. Jobs
       with DMRS at 2 and 11, and tracking slips
       between them in most slots. Every TRK_FREQ step against the model's
       CP correlation, and the DMRS phase step of every slot against the
       model's chunk sums on the window timing difference. NCO_FREQ plus
       TRK_FREQ within the specification's bound at the end of slot 8,
       every symbol's phase and ramp against their prediction, at least
       one slot with a slip between the DMRS symbols and one with chunk
       powers 3 dB apart, and every beat from slot 4 on within its bounds.
     - R4, DMRS phase under a timing change and a frequency-selective channel
   * - ``trk_sel_*`` (twelve lines, see below)
     - ``trk_drift_selective`` over 3 job slots, drifts of 20 to 100 ppm
       either way, one to four paths spread over up to 8 samples, and the
       grid started up to 3 samples from the first path, PHASE_EN set but
       in ``trk_sel_phase_off``. Every DMRS step, every CP step and every
       symbol's phase and ramp against the model, and every beat from slot 2
       on within its bounds. At least one slot per line with a slip between
       the DMRS symbols, and no chunk power condition. NCO_FREQ plus
       TRK_FREQ is held to the specification's bound at the end where LOCK
       reads 1, but with the lock's drift condition LOCK may still read 0
       after three slots, so these lines pass where the bound applied to no
       read.
     - R4, slips before, between and after the DMRS symbols, PHASE_EN
   * - ``trk_ramp_slip``
     - 30 kHz, 47 RB, one path at 30 dB SNR, GAIN 4 with DC_FREEZE, and
       the grid started one sample before the signal. TIME_EN alone with
       KT_P 0 and KT_I 15, jobs in slots 1 and 2 with one layer of 16QAM on
       every RB in symbols 2 to 13 and DMRS at 2 and 11. The first DMRS
       slope slips the grid once, LATE, after DMRS symbol 2 and before its
       data symbols. The line fails unless it counts that slip from
       TRK_STATE and SLIP, SLOT_TIME shows it at the next slot start and a
       data symbol lies on a window slipped from its DMRS symbol's. Every
       beat against the model on the block's windows within its bounds,
       with no fit.
     - Ramp of a tracking slip between a DMRS symbol and its data symbols
   * - ``trk_ramp_slip_late``
     - ``trk_ramp_slip`` with the grid started one sample after the
       signal, so the slip is EARLY.
     - As ``trk_ramp_slip``
   * - ``trk_ramp_move``
     - As ``trk_ramp_slip`` with 33 RB, two layers on ports 0 and 1 and
       KT_P 2, so each DMRS slope moves TRK_TIME by a quarter of its error
       and the grid never slips in the two slots. The line fails if
       tracking issues a slip, or if no data symbol's TRK_TIME read differs
       from its DMRS symbol's by an eighth of a sample pair or more. Every
       beat within its bounds, with no fit.
     - Ramp under a timing correction that moves no window
   * - ``trk_ramp_move_late``
     - ``trk_ramp_move`` with the grid started one sample after the signal.
     - As ``trk_ramp_move``
   * - ``trk_ramp_drift``
     - 30 kHz, 47 RB, one path at 30 dB SNR, the sample clock 50 ppm slow
       and a -520 Hz offset with NCO_FREQ 0, GAIN 3. All three loops at the
       pull-in settings (KF_P 2, KF_I 6, KF_L 0, LOCK_TH 6) with KT_P 1 and
       KT_I 4, then KF_P 3, KF_I 8 and KF_L 2 once LOCK reads 1. Three job
       slots as in ``trk_ramp_slip``, the first not compared. Slips are
       counted and checked against SLOT_TIME as in ``trk_drift_selective``,
       and each symbol's ramp is predicted from the TRK_TDRIFT reads
       against the drift in the same way, while its common phase is fitted
       within the limits of the lock's frequency bound. Every beat from
       slot 2 on within its bounds.
     - Ramp under drift and a pulling timing loop
   * - ``trk_lock_pull_in``
     - ``trk_pull_in`` with the recommended settings throughout: a 2 kHz
       offset from NCO_FREQ pulled in with KF_L 2 and LOCK_TH 6 on. The
       bound in every symbol where LOCK reads 1, LOCK against every DMRS
       window that decides it.
     - Lock gear at the top level, pull-in
   * - ``trk_lock_step``
     - ``trk_step`` with the recommended settings: a 1 kHz step in symbol 6
       of slot 2 while locked. LOCK must clear at the next DMRS phase, the
       bound is held wherever LOCK reads 1 outside the interval from the
       step to that clearing, and LOCK must set again.
     - Lock gear, step in mid-slot
   * - ``trk_lock_drift``
     - ``trk_drift`` (100 ppm, slips in many slots) with the recommended
       settings, the frequency read in every symbol and held to the bound
       where LOCK reads 1.
     - Lock gear, drift with slips
   * - ``trk_lock_hold``
     - ``trk_hold`` with the recommended settings and NCO_FREQ on the
       offset, so that TRK_DRIFT meets the drift condition: LOCK after the DMRS
       window of slot 2 as that window decides, 0 from the slot start that
       makes HOLD read 1 and through tracking lost, and 1 again after the
       reference of slot 6 where the frequency held within half the
       threshold.
     - Lock gear, hold-over and tracking lost
   * - ``trk_drift_fast``
     - ``trk_drift`` with the sample clock 100 ppm fast: the signal starts
       20 samples late, the grid with it, and the delay shrinks by about 1.5
       samples a slot, so tracking slips early.
     - R4, early slips
   * - ``trk_drift_hold``
     - ``trk_drift`` with ``+GAP=2``: slots 4 and 5 without a job, so the
       timing runs on hold-over. TRK_TDRIFT held and the slips going on
       through the gap, the grid within one sample of the signal at every
       slot start, the jobs after the gap within their bounds.
     - Timing hold-over under drift
   * - ``trk_nco``
     - Loops off, NCO_FREQ written in symbol 5 of a slot with its DMRS at
       symbol 2, together with a step of the offset from 300 Hz to
       1.5 kHz. The later symbols keep the DMRS symbol's phase only if the
       NCO phase is continuous. Then the offset moves 500 Hz from NCO_FREQ
       and the loop pulls TRK_FREQ over at least 250 Hz in two slots. A soft
       reset clears TRK_FREQ, TRK_DRIFT, TRK_TIME, TRK_TDRIFT and
       TRK_STATE and keeps TRK_CTRL. With the loops off and NCO_FREQ
       written to the offset, the two jobs after the grid restarts match
       the model only if the old TRK_FREQ has left the NCO increment.
     - NCO continuity across a frequency write, tracking soft reset
   * - ``trk_numerology``
     - Frequency loop on, 30 kHz with an offset 300 Hz from NCO_FREQ, KF_P
       2 and KF_I 6 in slot 1 and KF_P 3 and KF_I 8 from slot 2, CARRIER
       changed to 15 kHz at a subframe boundary under jobs, input close to
       full scale on one antenna. NCO_FREQ plus TRK_FREQ within the
       specification's bound before the change. Slot 4 holds no job, so
       after the change only the loop rule of every step is checked and the
       error is printed. Every beat within its bounds against the model,
       which saturates at the block's NCO phase.
     - Loop across a numerology change
   * - ``pdcch_noise``
     - 30 kHz, 51 RB. A PDSCH job with a CORESET at 32 dB SNR, then
       PDCCH-only jobs at 12 dB, a 12 dB fall of the input level with the
       gain raised from 4 to 6 at the same slot boundary, and PDCCH-only
       jobs at 6 and 20 dB. Every RE's ``y``, ``h`` and noise variance
       within the PDCCH bounds of the model, which takes the noise from the
       symbol's own DMRS residuals. The CORESETs stay clear of the DC
       subcarrier. The mean noise of each slot, block and model, is printed.
     - R9, REG bundles of 1 to 6 RB and both granularities
   * - ``pdcch_dc``
     - ``pdcch_noise`` with the CORESETs over the DC subcarrier.
     - PDCCH RE on the DC subcarrier after a gain step
   * - ``pdcch_gran``
     - Two CORESETs per job in shared symbols, CORESET 0 with REG bundles of
       1, 2, 3 and 6 RB and CORESET 1 over all contiguous RBs, then the
       reverse, with PDSCH jobs in every other slot and 80 % random control
       TREADY. The transmitter gives every segment of the CORESET's
       granularity its own random phase, so an estimate that uses a DMRS
       across a segment edge falls outside the bounds.
     - Both precoder granularities, CORESET 0 before CORESET 1 in a symbol
   * - ``pdcch_edges``
     - 51 RB with CRB0 17: CORESETs on RBs 0 to 5 and 44 to 50 beside a
       whole-carrier PDSCH, a CORESET of all 51 RBs, and a one-RB CORESET on
       the last RB beside one of all 51 RBs.
     - Both carrier edges, one-RB segment, largest CORESET
   * - ``pdcch_pdsch``
     - Six jobs with a PDSCH and one or two CORESETs, 60 % random data
       TREADY, 50 % random control TREADY in runs of up to 16 cycles, input
       jitter.
     - Backpressure on both streams, job end after both streams
   * - ``pdcch_soft_reset``
     - PDCCH-only jobs with 24 RB CORESETs. The control stream is held low
       inside a PDCCH packet and the soft reset is started: the presented beat
       stays, and after the release the held beat and exactly one abort beat
       with the packet's kind and tag follow. CTRL is polled with a pair in
       every read, the pair of the first read of 0 is taken (DC_EST0), and
       later PDCCH jobs are received correctly.
     - Soft reset in a control packet, first cycle after it
   * - ``pdcch_hw_reset``
     - As above with ``rst_n``: both TVALIDs and ``apb_pready`` low from the
       first edge, an APB read of ID in the first cycle after the second
       edge, then a new setup and correct PDCCH jobs.
     - Hardware reset in a control packet, first cycle after it
   * - ``pdcch_invalid``
     - JOB_PUSH with a flagged CORESET of NRB 0, with an empty symbol mask,
       one RB beyond a 40 RB carrier, of 41 RB, from the last RB over the
       edge, and with RB0 and NRB at 127: each refused with PSLVERR and
       INVALID_DESC and the FIFO level unchanged. A CORESET ending on the
       last RB is accepted, and so are rectangles that would be invalid with
       the flag clear.
     - Every CORESET rule of the descriptor checks
   * - ``pdcch_ctrl_hold``
     - 24 RB jobs with a PDSCH and a CORESET over the whole carrier in
       symbols 0 to 2. Control TREADY held low from inside the first PDCCH
       packet to the middle of the next slot. At least one job ABORTED with
       REBUF_OVERRUN, every job's PDCCH packets complete or a prefix closed
       by one abort beat, the control count of STATUS_BEATS, and the later
       jobs DONE.
     - Control backpressure reaching the RE buffer
   * - ``pdcch_overrun``
     - The same with data TREADY held too, so the held job itself loses a
       symbol: its open PDCCH packet must end with exactly one abort beat
       after the release.
     - Abort of a job inside an open PDCCH packet
   * - ``pdcch_overlap``, ``pdcch_overlap_120``, ``pdcch_overlap_60``
     - 30 kHz, 51 RB, four PDCCH-only jobs, CORESET 0 over RB 25 (which
       holds the centre) in symbols 0 and 1 and CORESET 1 across part of it
       in symbols 1 and 2, so each CORESET's DMRS is partly overwritten by
       the other's REs. NCO_FREQ 0 and a DC offset with a fraction on every
       component, at 420, 120 and 60 ingress units per RE (``+RE_UNITS``).
       Every RE within the hard form of the PDCCH bounds. ``+DC_FREEZE``
       holds the DC estimate at zero. ``pdcch_overlap_60`` is a known issue.
     - Ingress rounding near the centre at low levels, noise-raised
       exponents
   * - ``numerology_15_30``, ``numerology_30_15``
     - COMMIT of the other numerology in slot 1. The job of slot 1 needs
       every symbol (DMRS at 2 and 7) and a CORESET, the job of the first
       slot after the change needs every symbol from 0 and two CORESETs in
       symbols 0 and 1, then a PDCCH-only job and a PDSCH job. CARRIER_ACT
       and POSITION after the change, every job DONE with every beat within
       its bounds.
     - Numerology change under load, both directions (R17)
   * - ``numerology_15_30_hold``, ``numerology_30_15_hold``
     - The same with the data TREADY low from symbol 12 of slot 1 to the
       end of symbol 1 after the change, so the RE buffer holds the last
       symbols of the old numerology across the change. Nothing may be lost.
     - Numerology change with the RE buffer held
   * - ``events``
     - 30 kHz, 24 RB, firmware idle. Each event of the specification's table
       is raised by its own cause: 48 pairs in consecutive cycles, a flagged
       CORESET of NRB 0, an ATTACH of an unknown tag, a fifth JOB_PUSH, the
       grid start, a power window, a job end, a job pushed in its own slot, a
       fifth status into a full status FIFO, a pending job never attached,
       two slot starts without a reference with TRK_HOLD 2, a search of 4096
       pairs, one late slip against TRK_TLIMIT 100, an SSB occasion with
       four coincident neighbours and SSB_SHARE 1 that skips the serving cell
       and its PBCH, and data TREADY low across two slot boundaries. For each,
       the event is cleared and read as 0 before its cause, then it must be
       set with ``irq`` low while masked, ``irq`` must rise when only that
       event is unmasked, and a write of one clears it and ``irq``.
     - All 18 events
   * - ``search_results``
     - One cell per capture, a 15 kHz SSB at 9 dB with a 3.2 kHz offset after
       a soft reset and a 30 kHz SSB at 6 dB with a -11.5 kHz offset after a
       hardware reset. The best detected peak's N_ID and HF_TIME, and its
       FFO, RSRP and SINR within the specification's result bounds at the
       model's SS-RSRP and SS-SINR, with the field rules of every PEAK set.
     - Search results against their bounds

The ``trk_sel_*`` lines run at 30 kHz with 24 RB, a 1.3 kHz offset 300 Hz
from NCO_FREQ and three job slots. The grid column gives where the grid
starts against the first path, and the slip columns count the slips that
the block took at or before DMRS symbol 2, between the DMRS symbols and
after symbol 11, summed over the line's slots. CPU seconds are the
simulator's reports in a run of these lines with three at a time on a
loaded machine, and the DMRS column the largest DMRS step difference as a
fraction of its bound, both on the RTL that turns the pilots by the timing
records.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 16 10 14 10 10

   * - Line
     - Seed
     - Drift (ppm)
     - Paths, spread (samples)
     - Grid
     - Slips before, between, after
     - DMRS
     - CPU s
   * - ``trk_sel_p100``
     - 90
     - 100
     - 2, 8
     - 0
     - 1, 3, 1
     - 0.28
     - 28
   * - ``trk_sel_m100``
     - 91
     - -100
     - 2, 8
     - 0
     - 1, 4, 0
     - 0.58
     - 28
   * - ``trk_sel_p60``
     - 92
     - 60
     - 2, 4
     - 0
     - 1, 1, 1
     - 0.28
     - 27
   * - ``trk_sel_m60``
     - 93
     - -60
     - 2, 6
     - 0
     - 0, 1, 1
     - 0.55
     - 26
   * - ``trk_sel_p20``
     - 94
     - 20
     - 2, 8
     - +2
     - 0, 3, 0
     - 0.47
     - 26
   * - ``trk_sel_m20``
     - 95
     - -20
     - 2, 2
     - -2
     - 0, 3, 0
     - 3.48
     - about 27
   * - ``trk_sel_p40``
     - 96
     - 40
     - 3, 8
     - 0
     - 0, 2, 1
     - 0.49
     - 26
   * - ``trk_sel_m40``
     - 97
     - -40
     - 2, 5
     - +3
     - 1, 3, 0
     - 1.19
     - about 27
   * - ``trk_sel_p80``
     - 98
     - 80
     - 1, 0
     - -3
     - 1, 4, 2
     - 0.39
     - about 27
   * - ``trk_sel_m80``
     - 99
     - -80
     - 4, 8
     - 0
     - 0, 4, 1
     - 16.9
     - about 27
   * - ``trk_sel_p100_5``
     - 100
     - 100
     - 2, 5
     - -2
     - 1, 6, 1
     - 1.95
     - about 27
   * - ``trk_sel_phase_off``
     - 105
     - -100
     - 2, 7
     - 0
     - 0, 4, 1
     - 0.83
     - 24

Lines that failed print no CPU report, and their time is estimated from the
others. On the RTL that turns the pilots by the window timings every DMRS
step of these lines and of ``trk_drift_selective`` came within 0.47 of its
bound, in 18 to 27 CPU seconds a line (52 for ``trk_drift_selective``). The ``trk_lock_*`` lines took 40 to 46 CPU seconds each where they
passed, ``trk_drift_selective`` about 60. In a run of all ``trk_*`` lines of
the list, three at a time, every symbol's phase came within 0.006 rad of its
prediction and its ramp within 0.049 sample pairs. Beyond the fixed 0.02
pairs, that ramp is allowed by the TRK_TDRIFT spread of symbols whose DMRS
slope changed TRK_TDRIFT between two reads. In the same run the four
static ``trk_ramp_*`` lines took 8 to 9 CPU seconds each and
``trk_ramp_drift`` 12.

Results in registers
~~~~~~~~~~~~~~~~~~~~

Every result that the block reports in registers is read by at least one
test and compared with the stimulus, the model or the specification's
bounds, except PEAKn_METRIC, which is held to its field rules only.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Registers
     - Tests
     - Check
   * - PWR0, PWR1, CLIP
     - ``dc_agc`` (AGC model on)
     - Mean power within 2 % plus 4 and the clip count exactly, against the
       pairs sent in the window
   * - DC_EST0, DC_EST1
     - ``dc_agc``
     - Against the model's DC estimate
   * - INPUT_DROPS
     - every test, ``events``
     - Zero without an overrun, and counted after a burst
   * - SAMPLE_TIME, SLOT_TIME, POSITION
     - ``regs``, ``hw_reset``, ``carrier``, ``numerology_*``, ``trk_drift``
     - Reset values, the first pair after a reset, and the position after a
       numerology change
   * - STATUS, STATUS_BEATS
     - every test with jobs
     - Tag, code and both beat counts against the FIFO and context model
   * - PEAKn_TIME, PEAKn_CELL, PEAKn_HF_TIME, PEAKn_FFO
     - ``cellsearch_*``, ``ssb_half_sc``, ``ssb_weak_early``,
       ``search_results``
     - N_ID and HF_TIME against the cell, FFO within its bound, field rules
   * - PEAKn_RSRP, PEAKn_SINR
     - ``search_results``
     - Within the result bounds. The cell-search lines print them only
   * - PEAKn_METRIC
     - every search test
     - Field rules only (at least THRESH, not above the peak ranked before
       it). No test compares the metric with a model value
   * - MEASc_TIME, MEASc_RSRP, MEASc_SINR, MEASc_STATUS
     - ``ssb_*`` connected-mode tests, ``ssb_ctrl_hold``
     - TIME exactly, RSRP and SINR within the result bounds, STATUS valid,
       every word cleared by a soft reset
   * - TRK_FREQ, TRK_DRIFT, TRK_TIME, TRK_TDRIFT, TRK_STATE
     - ``trk_*``
     - Loop frequency against the offset, timing against the slips, hold,
       lost and unlock flags, cleared by a soft reset

Measured figures
----------------

The figures come from the lines of ``dv/tb/tests.txt`` on their seeds, run
through ``scripts/run_tests.sh`` as ``make test-top`` does, and the SINR
target from ``scripts/sinr_target.py`` on the run folder of ``sinr_0`` to
``sinr_7``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Target
     - Measured
   * - Last element after the slot's last sample, 106 RB, two layers, PDSCH
       from symbol 0 and DMRS at 3 (``latency2_dmrs3``)
     - 2 symbols
     - 40,389 cycles, 1.23 symbols
   * - Same, DMRS at 3 and 11, nearest rule (``latency2_dmrs3_11``)
     - 2 symbols
     - 40,389 cycles, 1.23 symbols
   * - Same as ``latency2_dmrs3``, PDSCH attached 40 pairs before its
       deadline (``latency2_attach``)
     - 2 symbols
     - 40,389 cycles, 1.23 symbols
   * - Same, one layer (``latency_dmrs3``, ``latency_dmrs3_11``)
     - 2 symbols
     - 40,364 cycles, 1.23 symbols
   * - Post-equalization SINR, 200 slots at 20 dB, two layers
       (``sinr_0`` to ``sinr_7``, ``scripts/sinr_target.py``), block minus
       model
     - within 0.5 dB, reported and measured
     - reported -0.01 dB (13.27 against 13.28 dB), measured -0.01 dB (8.92
       against 8.93 dB), over 1,255,148 beats. No slot misses 0.5 dB on its
       own
   * - Wall time of one ``sinr_*`` line, 25 slots
     - about 3 minutes
     - 58 to 60 s of wall time per line in the timed ``make check``, see
       `Running the whole check`_. The wall time depends on the load of the
       machine
   * - Correct cell ID and timing within 2 samples, 100 captures of 2 ms at
       -3 dB per-antenna SNR, ``cellsearch_0`` to ``cellsearch_12`` summed
       by ``dv/py/cellsearch_figure.py``
     - at least 95 %
     - 93 of 100 (missed): 4 HF_TIME errors of 2.2 to 4.5 samples (three
       with a 15 kHz SSB, one with 30 kHz), 2 peaks not detected, 1 capture
       without a peak. Each line took 70 to 89 s of wall time in the timed
       ``make check``
   * - Result of the 123 lines of the test list in the timed ``make check``
     - every test passes
     - 117 pass, 6 fail as listed known issues (``layers_overrun``,
       ``sinr_4``, ``ssb_30k_on_15k``, ``ssb_adjacent_15k_on_30k``,
       ``ssb_pdsch_adjacent30``, ``trk_sel_p80``)

The latency is the same in every case because the backlog of the waiting
symbols clears well before the slot ends, so the last symbol's transform and
equalization set it. The reported SINR is the mean of per-beat dB values,
while the measured SINR is set by the weakest REs, which is why the two
differ by about 4 dB for the model as for the block.

Known issues
------------

The tests marked ``:known`` in ``dv/tb/tests.txt`` and in the unit lists
fail and are listed in ``dv/tb/known_issues.txt`` with their cases and the
ERROR lines they print. No check was loosened to fit
a result. One bound was changed with the specification's text: a few
two-layer beats of ``layers_overrun``, ``sinr_1`` and ``sinr_4``, all at
offsets 7 to 11 of RBs at a segment end and at REs whose two layer columns
are nearly parallel, were traced to the estimate's own rounding (the FFT's
rounding of the DMRS REs and the stored pilot word) passed through the
extrapolating rows of the edge sets. The channel-estimation unit test
holds the estimate to the specification's filter applied to the block's own
stored pilots within half an output LSB. The bound on ``x`` had no
term for that rounding, and now has ``4 q g C ||x||`` (Equalization
section), derived from a pilot off by about ``q`` per part rather than
from these beats. It brings 21 of the 22 beats of
``layers_overrun``, all three of ``sinr_1`` and one of the two of
``sinr_4`` within the bound. Two beats remain
outside (see below), at layers with a model SINR of 0.3 to 0.5, where the
MMSE weights also carry the estimate's error through the noise in ``y``, a
path that the first-order term ``G dH x`` leaves out.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Tests
     - Stimulus and expected outcome
     - Seen
   * - ``overrun``, ``no_context``, ``cfo`` (one layer)
     - SINR within 10 % plus 0.25 of the model.
     - In an earlier run, whole RB groups off by 10 to 36 % in groups whose
       pilots all come from left edge sets at 30 dB SNR, where the residual
       is small against the pilot. These tests passed before the
       specification gave each set its own noise bias and removed the window
       advance, and were not run again for this release. The two-layer
       tests run for this release (``layers_prg``, ``layers_e2e``,
       ``layers_overrun``, ``latency2_*`` and the eight ``sinr_*`` lines)
       show no SINR beat outside its bound.
   * - ``layers_overrun``, ``sinr_4``
     - I and Q of ``x`` within the two-layer bound, estimate-rounding term
       included.
     - One beat each, at offset 10 of an RB at a segment end, at a model
       SINR of 0.48 and 0.33: 0.25 and 0.54 off against bounds of 0.22 and
       0.40.
   * - ``ssb_30k_on_15k``, ``ssb_adjacent_15k_on_30k``
     - PBCH ``y`` and ``h`` within the result bounds against the model's
       transform of the specification (half-band cascade, window at the
       useful part), and MEAS0 within its bounds.
     - 1 to 5 REs per failing packet outside the ``y`` bound (at most five
       are printed), at the edge of the passband next to the PDSCH, worst
       error 795 against a bound of 722. In the failing packets most of the
       error energy has the shape of one sample at the window's end, and a
       window one SSB sample earlier explains about 70 % of it. The
       carrier's PDSCH of the other spacing has symbol boundaries inside the
       SSB's window, and the ``y`` bound's last term allows for that only
       for other cells. With the PDSCH 10 dB above the SSB in the next RBs
       the serving cell's SS-SINR also reads 36.3 against a lower bound of
       84.3 at 15 kHz on 30 kHz. ``ssb_15k_on_30k`` and
       ``ssb_adjacent_30k_on_15k`` pass since the capture's rounding noise
       is counted in the bounds.
   * - ``pdcch_overlap_60``
     - Every PDCCH RE within the hard form of the bounds, at 60 ingress
       units per RE with NCO_FREQ 0 and a fractional DC offset.
     - 16 of 1,602 REs outside it, the printed ones at subcarriers 274 to
       310 (the centre is 306), up to 75 FFT units off against a bound of
       34. The block rounds
       positive ties down at NCO phase 0, where the model rounds halves up,
       and the specification leaves the tie open. A diagnostic build whose
       model rounded those ties toward zero left no RE outside even the
       statistical form on this and six more seeds.
   * - ``ssb_fill_30k_on_15k``
     - Every PBCH RE equalized to the model's QPSK point where the model's
       value lies more than 0.25 from a decision boundary, with four
       neighbours 6 to 12 dB below the serving cell.
     - One RE of occasion 2, symbol 1, equalizes to another point while
       every ``y`` and ``h`` is within its bound. The serving cell's model
       SS-SINR is -0.9 dB there. Every neighbour is measured within its
       bounds.
   * - ``ssb_neighbours``, ``ssb_cp_gap``
     - SS-RSRP and SS-SINR of every measured neighbour within the result
       bounds around the model's ``S`` and ``N``, with the other cells'
       energy on the SSS REs counted as interference.
     - Cells down to -14.5 dB are within the bounds (a cell at -14.5 dB
       reads -11.1 dB). In ``ssb_neighbours`` the cell at -19.1 dB reads
       -5.8 dB and 12.2 dB high in SS-RSRP, outside both bounds (SS-SINR at
       most -8.2 dB). In ``ssb_cp_gap`` a neighbour 15 samples after the
       serving cell at -11.2 dB reads -6.3 dB, and its SS-RSRP lies 5 %
       above the upper bound.
   * - ``trk_drift_selective`` with ``+SEED=87`` (a probe, not in the list)
     - Every DMRS step in one of the steps after symbol 11, as the model's
       rotated pilots give it.
     - Five of seven slots agree (at most 0.70 of the bound). In slot 1,
       while the grid moves 4.7 samples onto the channel's timing, the model
       gives 230 Hz and the block steps as for about 1,230 Hz, and in slot
       3, where TRK_TIME moves by 0.8 sample pairs at symbol 3, right after
       DMRS symbol 2, the model gives -48 Hz and the block about -142 Hz. The
       cause, the block or the test's placement of its windows, is not
       known. The probe also fails the line's own stimulus condition, its
       chunk powers lying only 2.3 dB apart.
   * - ``trk_lock_pull_in``
     - NCO_FREQ plus TRK_FREQ within the specification's bound wherever LOCK
       reads 1, with the recommended settings from the start.
     - Within the bound in every read that it applies to. A pull-in of
       2 kHz overshoots to -281 Hz in slots 2 and 3, and the error is still
       -85 to -177 Hz through slots 4 and 5. With the lock's drift
       condition LOCK first reads 1 at the end of slot 7 (3.5 ms), so the
       bound applies to 2 reads of the line. KF_P 2 and KF_I 6 pulled the
       same offset within 50 Hz by slot 4 (``trk_pull_in``).
   * - ``trk_lock_hold``
     - Every symbol's common phase against its DMRS symbol within the
       test's own limit, 0.05 rad plus the phase of the frequency bound
       over the distance.
     - In an earlier form of the line, with NCO_FREQ 200 Hz off the offset
       and on the RTL without the drift condition, LOCK was set while the
       frequency error rose from 46 to 101 Hz across slot 2, and symbols 5
       to 8 turned by up to 0.185 rad against the model, as for about
       140 Hz, so the records' ``Phi`` followed the error only in part while
       locked. That is within the present limit, which allows the phase of
       the specification's bound, and the specification's bound leaves this
       common phase out.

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
   * - R5
     - ``ssb_30k_on_15k``, ``ssb_15k_on_30k``
     - A 30 kHz SSB on a 15 kHz carrier and the reverse, with a full-slot
       PDSCH keeping the FFT busy. The serving cell measured and its PBCH
       sent and correct on every occasion.
   * - R13, C6
     - ``ssb_neighbours``
     - Four coincident neighbours with a 30 kHz SSB in symbols 2 to 5 of
       monitored slots and SSB_SHARE 1. Every neighbour measured in any four
       occasions, every result within its bounds.
   * - R14
     - ``cellsearch_0`` to ``cellsearch_12``
     - The cell-search target, which the PSS band-edge loss of the half-band
       chain bears on.
   * - R16, C3
     - ``ssb_ctrl_hold``
     - Control stream held through an SSB occasion: one abort beat,
       PBCH_DROP, no later packet, and the job still ends.
   * - C4
     - ``ssb_cp_gap``
     - Neighbour symbols ready around a 30 kHz data symbol's boundary, taken
       on every occasion through SSB_SHARE 1. Every data beat and SSB result
       within its bounds.
   * - C5
     - ``ssb_weak_early``
     - A weak early peak ahead of the strongest cell. The strongest cell is
       detected and ranked first.
   * - R8
     - ``trk_indep_slots``, ``trk_indep_symbols``
     - A new channel in every slot with the frequency and phase loops on,
       jobs alternating one DMRS symbol and two. NCO_FREQ plus TRK_FREQ is
       read in every symbol and must stay within the specification's bound
       at every slot end (in every symbol in ``trk_indep_symbols``), and every
       step must follow the model's CP correlation, which a phase compared
       across slots would break.
   * - R4
     - ``trk_drift``, ``trk_drift_fast``, ``trk_drift_selective``,
       ``trk_sel_*``, ``trk_lock_drift``, ``slip_window``
     - Sample-clock drift of 100 ppm either way, so tracking slips the grid
       late or early in most slots and inside slots, and firmware slips
       inside slots. At most one slip per symbol, the grid within a sample
       of the signal and its window in the ISI-free part at every slot
       start, every beat in order and within its bounds once settled.
   * - C1
     - ``trk_carrier_30k``, ``trk_carrier_15k``, ``trk_pull_in``,
       ``trk_step``, ``trk_indep_slots``
     - A 3.5 GHz carrier whose phase the transmitter restarts at every
       symbol. With the loops off every beat within the bounds, also across
       slips. With the loops on, DMRS phase comparisons that include the
       carrier phase would pull the loop away from the offset.
   * - R9
     - ``pdcch_noise``
     - PDCCH-only slots after a PDSCH slot, at SNRs 80 times apart and across
       a 12 dB level and gain step. Every PDCCH RE's noise variance within
       its bound of the model's, which uses only that symbol's own DMRS.
   * - R3
     - ``pdcch_soft_reset``, ``pdcch_hw_reset``
     - A reset with the control stream held inside a PDCCH packet. After the
       soft reset the held beat and exactly one abort beat, then an access
       and a pair in the first cycle after either reset, and correct PDCCH
       jobs after the restart.
   * - R17
     - ``numerology_15_30``, ``numerology_30_15`` and their ``_hold``
       versions
     - A numerology change at the subframe boundary with jobs that need the
       last symbol before it and the first two after it, with and without
       the RE buffer held by backpressure. Every job DONE and every beat
       within its bounds.
   * - R1, R15
     - ``events``
     - A job pushed in its own slot is dropped LATE at the next boundary
       while the job behind it starts, and a job dropped NO_CONTEXT under
       backpressure across two slot boundaries.

Formal proofs
-------------

You run the proofs with::

    make formal

which is not part of CI. ``scripts/formal.sh`` runs every SymbiYosys file in
``dv/formal`` one after another and prints each task's result. A failed or
undecided proof, a missing ``sby``, a process past ``FORMAL_CPU_LIMIT`` (1,800
CPU seconds) or a file past ``FORMAL_TIMEOUT`` (7,200 seconds of wall time)
fails the target. The logs and traces go to ``build/formal``. On this
release ``make formal`` passes all four tasks, the job proof in 175 CPU
seconds and each of the others in about one.

Each proof runs on the RTL module itself, read with ``read_slang``, inside a
harness that drives every input freely except where an assumption states how
a neighbouring unit behaves. The harnesses are kept in ``dv/formal`` and not
beside the bound checkers, because their assumptions and the counters that
number the jobs would constrain a simulation. The same properties are
written as concurrent assertions in the checkers bound to the same modules
(``rfl_fifo_checker``, ``rfl_control_jobs_checker`` and
``rfl_buffers_slots_checker``), which the buffers and control unit tests and
every top-level test run. There the neighbours' behaviour that the proof
assumes is asserted as well.

.. list-table::
   :header-rows: 1
   :widths: 22 22 16 40

   * - Proof
     - Module and size
     - Engine
     - What is proved
   * - ``rfl_fifo_formal``, tasks ``depth4`` and ``depth3``
     - ``rfl_fifo``, 4-bit entries, four and three deep
     - k-induction (``smtbmc`` with yices), depth 4
     - Every pushed entry carries its sequence number. The head is always the
       oldest number not yet popped, so entries leave in push order and none
       is lost or repeated. The level equals pushes minus pops, and full and
       empty follow the level exactly.
   * - ``rfl_control_jobs_formal``
     - ``rfl_control_jobs`` with ``rfl_control_status``, at the design's
       sizes (four-deep job FIFO, two contexts, four-deep status FIFO), a
       slot of at most 32 cycles and outputs that end within 6 cycles
     - PDR (``abc pdr``), unbounded
     - Jobs leave the job FIFO in push order (their tags are sequence
       numbers), never from an empty FIFO, and each pop has exactly one
       outcome (LATE, start or NO_CONTEXT). The level is exact and full means
       four. A start takes a free context and the head's tag. A context ends
       only with a job in it, and jobs started minus jobs ended equals the
       contexts in use, so every job ends exactly once. A boundary status is
       posted only when the previous one has been taken. Progress: the slot
       boundary sequence ends within 17 cycles, a context never waits once
       all its outputs have finished, a job without PDSCH stays the slot's
       job until its data output ends, a pending job is attached or ends by
       the end of symbol 4, and every job ends within one slot plus the
       output time of its start.
   * - ``rfl_buffers_slots_formal``
     - ``rfl_buffers_slots`` at the design's size (four slots, two
       contexts, 14 symbols)
     - PDR (``abc pdr``), unbounded
     - A slot is offered and taken only while free, so no stored symbol is
       overwritten before it is released. A slot is released only when no
       reader that its job names still needs it (the chest for DMRS symbols,
       the enumerator for PDSCH symbols, the PDCCH estimator for CORESET
       symbols, none once the job has ended or been aborted, and never during
       an open read), and it is released in the first cycle in which none
       does. A freed slot is offered in the next cycle.

The control harness assumes what the register block and the symbol timing
guarantee: a push only when the FIFO is not full and no soft reset is under
way, an attach only when one is accepted, PENDING only with PDSCH, slot
boundaries at least two cycles apart, and symbol 4 ending once in each slot
after the boundary sequence, as it does thousands of cycles into every real
slot. It also assumes that every output of a job (the data end from the equalizer,
the final control-stream packets, a PBCH or PDCCH output without a packet)
finishes within the output time after the job's slot has ended. The job
bound is proved for that output time, so it carries over to the progress
bound of the specification (Interface specification, Job end and status)
only together with the latency of the data path. That latency is not
proved. The latency tests (``latency2_dmrs3``, ``latency2_dmrs3_11`` and
``latency2_attach``) measure it in the worst cases, and no checker times
every job of every test against the bound. The slot of 32 cycles is shorter than any real slot, but
the control logic counts no cycles of its own, so a longer slot only
lengthens the job bound by the same number of cycles.

The boundary sequence takes two cycles per job dropped LATE and one more to
finish, nine cycles with a full FIFO. A boundary status waits one extra
cycle when a context's status is posted ahead of it or when the status FIFO
is full and popped in that cycle. Two context statuses can go ahead, and
each of the six posts can meet a full FIFO that is popped, so the sequence
takes at most 9 + 2 + 6 = 17 cycles. A run with a bound of 16 was not decided
within its time limit, so 17 is not shown to be the least bound.

The slot harness assumes that the FFT finishes only a slot that it was given,
that the chest and the PDCCH estimator finish only a read they started, and
that each reader reads a stored slot once. The buffers checker asserts each
of these in simulation, which is where "read exactly once" is checked. The
proofs leave out the order of resource elements within a symbol and the
enumerator's order across symbols, which the top-level scoreboard checks on
every beat. They also leave out the RE buffer memories and their addressing,
the estimate sets, the abort path inside the FFT, and the datapath units
that carry a job's data, whose latency the job bound takes as given.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the tree and runs the unit test list of that row's unit one line at a time,
stopping at the first failing line. A row whose note names an equivalence
proof runs the proof first and is built and tested only when the proof
fails. A run that fails on the 3,600-second wall-time limit of a mutant run
is reported as timed out, never as a kill, and a build error is no kill
either. ``MUTANT_JOBS`` sets how many rows run at a time (default the core
count), and ``scripts/mutants.py run m06 m08`` runs single rows. A row's
test column is either the make target of its unit's list
(``test-equalizer``) or one line of that list after a slash
(``test-equalizer/srst_first_s22``), which the row then runs alone. These
are deliberate test faults, each applied only to a copy of the tree.

A row passes when its mutant is killed, when its note names an equivalence
proof that passes (``equivalent: COMMAND``), or when its note is a waiver
with its reason (``waived: REASON``). The script refuses a table with more
than two waivers. A note ``known: REASON`` marks a survivor that no test or
proof settles yet. Such a row is counted apart and does not fail the run,
and it is listed under the README's known issues. Two rows carry one today
(m60 and m63, see below).
CI runs the whole table after ``make check`` and prints the counts of
killed, proved, waived, known and failed rows, and a failed row fails CI.

Drawing the table
~~~~~~~~~~~~~~~~~

The 30 rows m01 to m30 were drawn once with shuf by ``scripts/mutants.py
draw`` from a seeded source, 15 from the units that are mostly control logic
(control 8, buffers 4, symbol timing 3) and 15 from the datapath units
(ingress 3, FFT 4, sequence generator 2, channel estimation 3, equalizer 3).
Later draws with the same script added m31 to m45 as units changed or
joined, m46 to m59 for sign-off, and m60 to m72 to bring SSB detection,
PSS search, tracking and symbol timing to five rows each. Each row's fault is the first operator
of a fixed list that applies to its line. No row has been drawn again onto
another line or given another fault.

A row follows its line as the code around it moves. The script looks for
the row's old text on the row's line, and otherwise on the one line of the
file that holds it. Where the text occurs more than once in the file, the
line column was set by hand, and it gives the line that the row mutates
today.

Rows that left the table and came back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Thirteen rows left the table while the logic they mutate was still in the
design, and every one of them is back with its original fault. New rows
drawn when they left (m31 to m33, m34 to m42 and m43) stay in the table.

* m01, m16 and m20 mutate the resets of ``pd_alloc_top``, the NCO's cosine
  tag of stage 3 and the FFT's stage shift. Those resets were once removed
  as never observed, and the rows left with their lines. The resets are
  back, and the rows are back on their original lines.
* m06, m08, m25, m26, m27, m29 and m31 left as lines gone when their lines
  had only moved. They are back at the lines they mutate today. m29's line
  moved unchanged from the equalizer's top module into
  ``rfl_eq_combine.v``. m27 mutated the reset test of the chest filter's
  stage-5 done flags, and that stage is now part of the output stage, so
  the row mutates the output stage's reset test.
* m25 and m26 were drawn on the soft-reset branches of the chest filter's
  stage-3 valid and request flag. When they came back they were put on the
  hardware-reset lines two lines above by mistake, where the chest tests
  killed them. They now mutate the soft-reset lines they were drawn on
  (``rfl_chest_fir.v`` lines 612 and 279), and m25 first survived there.
* m02, m22 and m30 left when the code around their lines was rewritten.
  Each is back with its original fault on the line that does the same job
  now. m02 set the beat-count field of control's status entry for a late or
  context-less job to ones instead of zeros. That field is now two beat
  counts wide, and the row sets the whole of it (``rfl_control_jobs.v``
  line 314). m22 set the FFT's last-pair record, the memory pair that a
  window was collected into last, in the hardware reset. The record
  scheduler keeps the record collected into last in ``coll_rec``, and the
  row sets it to all ones (``rfl_fft_sched.v`` line 355). m30 set the
  equalizer's stage-0 item valid in a soft reset, and that valid is now
  ``eq_valid_p1`` (``rfl_equalizer.v`` line 169).

Outcomes
~~~~~~~~

The whole table of 72 rows was run on this revision with ``make mutants``:
51 rows are killed, 19 are proved equivalent, none is waived and 2 are known
survivors (m60, m63), and none fails. The table below gives each row's line
today and its outcome. A killed row names the first line of its unit's list
that failed on it and how that line failed. Since every process of a unit
testbench now draws from ``+SEED`` (see the start of this document), a row's
first failing line can differ from earlier runs.

.. list-table::
   :header-rows: 1
   :widths: 8 16 34 42

   * - Row
     - Unit
     - Line
     - Outcome
   * - m01
     - control
     - ``rfl_control_pdregs.v`` 229
     - Proved equivalent
   * - m02
     - control
     - ``rfl_control_jobs.v`` 314
     - Killed by ``status_s1`` (checks)
   * - m03
     - control
     - ``rfl_control_status.v`` 52
     - Killed by ``regs_s1`` (checks)
   * - m04
     - control
     - ``rfl_control_status.v`` 57
     - Killed by ``jobs_s1`` (assertion ``a_end_not_waiting``)
   * - m05
     - control
     - ``rfl_control_jobs.v`` 349
     - Killed by ``late_s1`` (assertion ``a_bnd_avail``)
   * - m06
     - control
     - ``rfl_control_pdregs.v`` 226
     - Killed by ``jobs_s1`` (checks)
   * - m07
     - control
     - ``rfl_control_status.v`` 78
     - Killed by ``jobs_s1`` (checks)
   * - m08
     - control
     - ``rfl_control_jobs.v`` 465
     - Killed by ``regs_s1`` (checks)
   * - m09
     - buffers
     - ``rfl_buffers_enum.v`` 346
     - Killed by ``random_s1`` (checks)
   * - m10
     - buffers
     - ``rfl_buffers_slots.v`` 166
     - Killed by ``srst_s1`` (assertion ``a_release_prompt``)
   * - m11
     - buffers
     - ``rfl_buffers_analyzer.v`` 158
     - Killed by ``stall_s1`` (checks)
   * - m12
     - buffers
     - ``rfl_buffers_analyzer.v`` 173
     - Killed by ``random_s1`` (cycle watchdog)
   * - m13
     - symbol timing
     - ``rfl_symbol_timing.v`` 115
     - Killed by ``mu0_s1`` (checks)
   * - m14
     - symbol timing
     - ``rfl_symbol_timing.v`` 177
     - Killed by ``mu0_s1`` (checks)
   * - m15
     - symbol timing
     - ``rfl_symbol_timing.v`` 263
     - Killed by ``mu0_s1`` (checks)
   * - m16
     - ingress
     - ``rfl_ingress_nco.v`` 114
     - Proved equivalent
   * - m17
     - ingress
     - ``rfl_ingress_power.v`` 99
     - Killed by ``fifo_s1`` (checks)
   * - m18
     - ingress
     - ``rfl_ingress.v`` 137
     - Killed by ``fifo_s1`` (assertion ``a_time_step``)
   * - m19
     - FFT
     - ``rfl_fft_readout.v`` 140
     - Proved equivalent
   * - m20
     - FFT
     - ``rfl_fft_seq.v`` 271
     - Proved equivalent
   * - m21
     - FFT
     - ``rfl_fft_seq.v`` 173
     - Killed by ``random15_s1`` (assertion ``a_bank_conflict_free``)
   * - m22
     - FFT
     - ``rfl_fft_sched.v`` 355
     - Proved equivalent
   * - m23
     - sequence generator
     - ``rfl_seqgen.v`` 231
     - Proved equivalent
   * - m24
     - sequence generator
     - ``rfl_seqgen.v`` 224
     - Proved equivalent
   * - m25
     - channel estimation
     - ``rfl_chest_fir.v`` 612
     - Killed by ``srst_s22`` (checks)
   * - m26
     - channel estimation
     - ``rfl_chest_fir.v`` 279
     - Killed by ``srst_s22`` (cycle watchdog)
   * - m27
     - channel estimation
     - ``rfl_chest_fir.v`` 765
     - Killed by ``smoke_s1`` (cycle watchdog)
   * - m28
     - equalizer
     - ``rfl_eq_recip.v`` 145
     - Killed by ``srst_first_s22`` (checks)
   * - m29
     - equalizer
     - ``rfl_eq_combine.v`` 686
     - Killed by ``srst_first_s22`` (checks)
   * - m30
     - equalizer
     - ``rfl_equalizer.v`` 169
     - Killed by ``srst_first_s22`` (checks)
   * - m31
     - control
     - ``rfl_control_jobs.v`` 388
     - Killed by ``jobs_s1`` (assertion ``a_abort_on_valid``)
   * - m32
     - ingress
     - ``rfl_ingress_nco.v`` 164
     - Proved equivalent
   * - m33
     - FFT
     - ``rfl_fft_readout.v`` 148
     - Killed by ``random15_s1`` (checks)
   * - m34
     - channel estimation
     - ``rfl_chest_track.v`` 657
     - Killed by ``smoke_s1`` (checks)
   * - m35
     - channel estimation
     - ``rfl_chest_interp.v`` 726
     - Killed by ``smoke_s1`` (checks)
   * - m36
     - equalizer
     - ``rfl_eq_rotate.v`` 113
     - Killed by ``srst_first_s22`` (checks)
   * - m37
     - control
     - ``rfl_control_pdregs.v`` 190
     - Killed by ``jobs_s1`` (checks)
   * - m38
     - control
     - ``rfl_control.v`` 788
     - Killed by ``jobs_s1`` (assertion ``a_srst_min``)
   * - m39
     - PSS search
     - ``rfl_pss_corr.v`` 473
     - Proved equivalent
   * - m40
     - PSS search
     - ``rfl_pss_corr.v`` 486
     - Proved equivalent
   * - m41
     - tracking
     - ``rfl_trk_meas.v`` 217
     - Killed by ``srst_s1`` (checks)
   * - m42
     - SSB detection
     - ``rfl_ssb_front.v`` 299
     - Killed by ``connected_s12`` (checks)
   * - m43
     - control
     - ``rfl_control_jobs.v`` 244
     - Killed by ``jobs_s1`` (checks)
   * - m44
     - PDCCH
     - ``rfl_chest_pdcch_walk.v`` 138
     - Killed by ``random_s1`` (cycle watchdog)
   * - m45
     - PDCCH
     - ``rfl_chest_pdcch.v`` 698
     - Proved equivalent
   * - m46
     - buffers
     - ``rfl_buffers_jobs.v`` 394
     - Proved equivalent
   * - m47
     - ingress
     - ``rfl_ingress_nco.v`` 118
     - Proved equivalent
   * - m48
     - ingress
     - ``rfl_ingress_power.v`` 94
     - Proved equivalent
   * - m49
     - FFT
     - ``rfl_fft_seq.v`` 221
     - Killed by ``hold_late_s1`` (assertion ``a_abort_no_read``)
   * - m50
     - FFT
     - ``rfl_fft_sched.v`` 427
     - Killed by ``random15_s1`` (assertion ``a_write_once``)
   * - m51
     - sequence generator
     - ``rfl_seqgen.v`` 234
     - Killed by ``srst_s5`` (assertion ``a_out_dropped_by_reset``)
   * - m52
     - sequence generator
     - ``rfl_seqgen.v`` 262
     - Killed by ``directed`` (cycle watchdog)
   * - m53
     - sequence generator
     - ``rfl_seqgen.v`` 153
     - Killed by ``directed`` (checks)
   * - m54
     - equalizer
     - ``rfl_eq_combine.v`` 450
     - Killed by ``random_s1`` (checks)
   * - m55
     - equalizer
     - ``rfl_eq_out.v`` 121
     - Killed by ``srst_first_s22`` (checks)
   * - m56
     - equalizer
     - ``rfl_eq_out.v`` 156
     - Killed by ``srst_first_s22`` (checks)
   * - m57
     - PDCCH
     - ``rfl_chest_pdcch_noise.v`` 165
     - Proved equivalent
   * - m58
     - PDCCH
     - ``rfl_chest_pdcch.v`` 678
     - Killed by ``abort_s1`` (cycle watchdog)
   * - m59
     - PDCCH
     - ``rfl_chest_pdcch_dp.v`` 115
     - Killed by ``random_s1`` (checks)
   * - m60
     - SSB detection
     - ``rfl_ssb_dmrs.v`` 587
     - Known survivor
   * - m61
     - SSB detection
     - ``rfl_ssb_pbch.v`` 264
     - Killed by ``connected_s12`` (checks)
   * - m62
     - SSB detection
     - ``rfl_ssb_sss.v`` 258
     - Proved equivalent
   * - m63
     - SSB detection
     - ``rfl_ssb_seq.v`` 479
     - Known survivor
   * - m64
     - PSS search
     - ``rfl_pss_hb_engine.v`` 299
     - Killed by ``hwreset_short15_s1`` (checks)
   * - m65
     - PSS search
     - ``rfl_pss_capture.v`` 60
     - Killed by ``srst_mid15_s1`` (assertion ``a_srst_quiet``)
   * - m66
     - PSS search
     - ``rfl_pss_hb1.v`` 66
     - Killed by ``capture15_s1`` (checks)
   * - m67
     - tracking
     - ``rfl_tracking.v`` 264
     - Proved equivalent
   * - m68
     - tracking
     - ``rfl_trk_loops.v`` 246
     - Proved equivalent
   * - m69
     - tracking
     - ``rfl_trk_meas.v`` 146
     - Killed by ``hwreset_s1`` (checks)
   * - m70
     - tracking
     - ``rfl_trk_meas.v`` 153
     - Killed by ``srst_s1`` (checks)
   * - m71
     - symbol timing
     - ``rfl_symbol_timing_cpc.v`` 46
     - Killed by ``mu0_s1`` (checks)
   * - m72
     - symbol timing
     - ``rfl_symbol_timing.v`` 165
     - Proved equivalent

Rows settled by proof or a test of their own
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

m01 sets ``pd_alloc_top`` to all ones in the hardware reset. The job checks
read it only together with ``pd_static_bad`` and ``pd_alloc_empty``, which
reset to one and mark the check failed until the first clock loads all
three. ``scripts/mutant_equiv.py`` proves it on the whole control unit with
undefined constants tied to zero (``--undef-zero``). The same command fails
on m05, a fault that the control tests kill, so the proof can fail.

m16 sets the NCO's cosine tag of stage 3 in the hardware reset. The tag is
read only at stage 4 together with that stage's valid, which is zero when
the reset value gets there. The proof runs on ``rfl_ingress_nco`` alone
(``--top``), and the same command fails on m32.

m19 changes an assignment in the FFT readout's bit-reverse function that is
always overwritten. ``scripts/mutant_equiv_comb.py`` proves it with Yosys
``equiv_make`` and ``equiv_simple`` on the readout module. m23 and m24 change
the reset values of sequence generator registers that are loaded before
every use, and an unbounded PDR proof of a miter of the whole unit settles
both.

m20 sets the FFT stage shift to all ones in a reset. Every stage loads the
shift at its first issue, and a butterfly uses it several cycles after its
read, so no transform sees the reset value and no test can kill the row.
The only reader of the shift is the butterfly, which has no valid of its
own, and its results reach the memories only under the sequencer's write
enable. The proof harness ``dv/mutants/proofs/rfl_fft_seq_bfly.v`` joins the
two modules and leaves the memory read data and the twiddles free, so it
allows every value that the memories could return. ``scripts/mutant_equiv.py``
proves the row on that harness (``--with``, ``--top``) with the butterfly's
results compared only while ``seq_wr_en`` is high (``--mask``), which is
how the memories read them. Every other output of the sequencer is compared
in every cycle. The same command fails on m21, a sequencer fault that the FFT
tests kill, and it fails on m20 without the mask. A miter of the whole FFT
holds the transform memories as registers (about 520 MB of RTLIL) and was
stopped unfinished.

m22 sets the FFT scheduler's collection record (``coll_rec``) to 3 instead
of 0 in a hardware reset. Every record is idle after the reset, so the write
strobe ``coll_wr_s2``, the peak update and every layout field read through
``coll_rec`` have the same values as for record 0, and the first window that
takes memories loads ``coll_rec`` in both designs. Only ``coll_mem1``, which
is the record number itself, differs, and its one reader in ``rfl_fft.v`` is
the antenna-1 write enable that ``coll_wr_s2`` gates.
``scripts/mutant_equiv.py`` proves the row on ``rfl_fft_sched`` (``--top``)
with ``coll_mem1`` compared only while ``coll_wr_s2`` is high (``--mask``)
and every input left free, in about 10 s. The same command fails on m50, a
scheduler fault that the FFT tests kill, and it fails on m22 without the
mask in the first cycle after the reset.

m25 sets the stage-3 valid of the channel estimation filter during a soft
reset instead of clearing it. The stage-3 payload registers have no reset,
so when the soft reset ends, the filter repeats its last operation once.
After an interpolation job this puts a stale estimate into the
interpolator's result queue, and after a smoothing pass it sends a
covariance product to the noise estimator. The row survived while every
soft reset in the tests came in mid-traffic, because the repeated operation
was then an ordinary tap. The unit test ``srst_idle_s82`` resets the idle
unit once after jobs that end on interpolation and once after a job that
ends on its smoothing pass, then runs four checked jobs. On m25 the first
data element after the reset carries the previous job's last estimate, and
the test stops on the estimate errors that the reference model reports.
With the reseeded stimulus, the list's earlier line ``srst_s22`` now kills
the row as well, and ``srst_idle_s82`` run alone still does.

m32 and m47 were the table's two waivers and are now proved. m32 also
loads the NCO cosine register in the sine cycle of each pair. The ingress
reads that register only when it loads the complex multiplier's operands, 6
and 7 cycles after a pair leaves the input FIFO. The cosine cycle rewrites it
one cycle before the first read, because the drain gap keeps pairs at least
8 cycles apart. ``scripts/mutant_equiv.py`` proves the row on the whole
ingress with every input free, by k-induction 10 cycles deep. Every register
is asserted equal to its twin except ``u_nco.nco_cos`` (``--induct
u_nco.nco_cos``), and bitwuzla (``--solver``) finishes the proof in about
40 s, where yices ran out of the time limit. m47 sends one extra cosine item
through the NCO after a soft reset, which leaves stale values in the stage
registers of stages 2 to 4, the fold tag, the table output and ``nco_cos``.
The input FIFO is empty in the cycle after the reset, so the first pair after
it rewrites each of these registers before the multiplier reads them. The
same k-induction proves the row with exactly those registers left without an
assertion, in about 3 minutes. Both commands fail on m17, m18 and a fault
that loads the sine register in the cosine cycle as well (which the ingress
tests kill), and each fails on its row when ``nco_cos`` keeps its assertion.
With the sine register also left without its assertion, the sine fault still
fails at the multiplier's operand register, so a difference that the
derotator reads is found. The undefined constants of the ingress netlist are
dead branches of its process multiplexers, so ``--undef-zero`` changes no
reachable value. The table now uses neither of its two waivers.

m39 (PSS search) widens a sign extension that the assignment truncates
again, and m40 moves a saturation bound onto the value it saturates to, so
both are equivalent. ``scripts/mutant_equiv_comb.py`` proves both on the
correlator with its RAM and replica ROM. m48 widens a zero extension in the
ingress power meter that the assignment truncates again, which the same
script proves on ``rfl_ingress_power``.

m41 changes the soft-reset value of the timing that tracking keeps from the
last slot start, which an SSB slope taken before the next slot start reads.
The tracking tests ``srst_s1`` and ``srst_s2`` present an SSB slope of
angle zero in the first cycle after the reset and require TRK_TIME and
TRK_TDRIFT to stay exactly zero, which kills m41.

m45 sets the PDCCH estimator's per-context flags in a soft reset instead of
clearing them. Control clears both contexts in the soft reset, so the flags
are cleared again in the first cycle after it and nothing differs at the
ports. ``scripts/mutant_equiv.py`` proves it with the contexts' valid and
abort inputs held low after a soft reset and undefined constants (a read
beyond the end of the sequence store) tied to zero in both copies. Without
the assumption the proof fails, as it must.

m46 sets the per-context DMRS flags of the buffers' job records in a soft
reset instead of clearing them. A job start clears its context's flags
before any use, and the only output that shows them while no job is queued
is the slot field of the chest's take, which the slot manager reads only
together with the take strobe. ``scripts/mutant_equiv.py`` proves the row on
``rfl_buffers_jobs`` alone with that field compared only while its strobe is
high (``--mask``). Without the mask the proof fails on the unqualified
field, as it must.

m49 stops the abort from clearing the FFT sequencer's read enables. A
butterfly issued in the cycle of an abort is then read in the next cycle and
written back seven cycles later into the aborted transform's memory, which a
new window may already be collecting. The FFT checker asserts that no
butterfly is read in the cycle after an abort and that no writeback follows
within eight cycles (``a_abort_no_read`` and ``a_abort_no_write``), which
kill the row.

m55 sets the equalizer output stage's open-packet flag in the hardware reset.
After a hardware reset the stage then holds a packet as open that was never
started, and a soft reset before the first job sends a closing beat that
the specification does not allow. The equalizer test ``srst_first_s22``
raises the soft reset in the first cycle after the hardware reset with
TREADY high, requires TVALID low in all 20 cycles of it and no beat, and then
receives one job of 30 REs, which kills m55.

m57 sets the PDCCH noise estimator's residual counter in the hardware
reset. The estimator's parent raises ``pdc_nz_go`` only in its noise state,
which it reaches only after taking a CORESET symbol, and taking one raises
``pdc_nz_clear``, which clears the counter. ``scripts/mutant_equiv.py``
proves the row on ``rfl_chest_pdcch_noise`` alone with ``pdc_nz_go``
assumed low after each hardware reset until ``pdc_nz_clear`` has been high
(``--quiet-until``). The proof is by k-induction to depth 10 with every
register of one copy asserted equal to its twin, and the counter only
outside a reset once the clear has been seen (``--induct``). The same
command fails on a fault that the PDCCH tests kill (the counter's increment
turned into a decrement on a copy), and it fails on m57 when the assumption
is put on another input instead of ``pdc_nz_go``.

m58 stops the PDCCH estimator from ending an aborted context that has no
packet open, so the job never ends. The PDCCH testbench ends a run after
20,000 cycles without progress while a CORESET symbol is offered or in work,
or while a context holds an aborted job, which the specification ends as
soon as its abort is seen. That cycle watchdog kills m58 in ``abort_s1``.

Rows m60 to m72 were drawn for the four units that had fewer than five
rows, with ``scripts/mutants.py draw UNIT COUNT``: SSB detection 4, PSS
search 3, tracking 4 and symbol timing 2. The rows were committed before
their first run, which killed m61, m65, m66, m69, m70 and m71. m64 sets a
valid flag of the PSS half-band engine in the hardware reset. It is killed by
``hwreset_short15_s1``, which holds the reset for the two clock edges that
the block's reset synchronizer passes at least, just after the engine reads
the last pair of an SSB-rate job, and requires no chain output in the 64
cycles after it. The row's test column names that line, because the 30 kHz
line written with it passes on m64 (the chain flush after a reset removes
the stray sample there). m62, m67, m68 and m72 change reset values of
registers that are loaded before they are read, and ``scripts/mutant_equiv.py``
proves each with the command in its note. m62 and m68 need no assumption,
on ``rfl_ssb_sss`` and ``rfl_trk_loops`` alone. m67 and m72 tie undefined
reads to zero in both copies (``--undef-zero``), and m72 needs k-induction
in which ``st_grid_slot`` is asserted equal only while the grid is armed
(``--induct st_grid_slot=sym_grid_armed``), because ``ctl_grid_start``
loads it before anything reads it. Each command fails on a fault of the
same module that the tests kill, and m67 and m72 fail without
``--undef-zero``.

m60 and m63 are listed as known survivors. m60 starts the symbol-3 DMRS
sum of SSB detection at -1 instead of 0, which moves every hypothesis's sum
by one unit and the symbol-3 angle by at most about 2.6 of its 2^-16 turn
steps. The SSB tests check those results against tolerances and a
real-valued model, so a kill would need a bit-exact model of the sums and
the CORDIC. m63 sets the PBCH occasion start in the hardware reset. The
stray start reaches the PBCH stage only in the first cycle after the reset,
while no PBCH occasion is pending, so the stage stays idle and only loads a
value that it loads again before any read. The row is equivalent by that
argument, but neither PDR of the whole SSB detection unit nor k-induction
finished within the 1,200-second limit.

Coverage
--------

You measure coverage with::

    make coverage

which is not part of CI. ``scripts/coverage.sh`` builds every unit
testbench and the top-level testbench again with Verilator's line, toggle
and user coverage and the functional coverage of the testbench
(``+define+RFL_COVERAGE``) into ``build/cov``, runs each unit's list and the
top-level list with one coverage database per run, and merges them with
``verilator_coverage``. ``scripts/coverage_report.py`` then merges the points
of each source line over every instance and run and prints, per unit, the
lines, branches and toggles hit. It writes every line with no hit point to
``build/cov/unhit_lines.txt`` and every functional bin with its count to
``build/cov/functional.txt``, and it fails when a unit is below 90 % of its
lines or a bin was never hit. The annotated sources are in
``build/cov/annotated``. ``COV_UNITS`` chooses the units and
``COV_TOP_LIST`` the top-level list (``dv/tb/tests.txt`` by default), and
``COV_BUILD=0`` runs the binaries of an earlier build again. The whole
run costs the unit lists plus about 9,000 CPU seconds of top-level lines, and
coverage builds run slower than the test builds.

The functional coverage is sampled by the testbench, not by the design. The
class ``rfl_coverage`` samples every job that the block accepts: the
numerology and carrier width, the PDSCH part (none, direct or pending), PBCH,
the number of CORESETs with PDCCH output, their granularity and bundle size,
an SSB rectangle beside or overlapping the allocation, and the rate-matching
patterns. For a PDSCH it samples the first allocated RB at the lower carrier
edge and the last at the upper edge (and both together), the allocation
length, the DMRS type, port, CDM groups and number of positions, the layers
and the PRG size, with crosses of type and layers, type and CDM groups, and
numerology and layers. Every status code read from the status FIFO and every
event read from EVENTS is a bin. ``rfl_tb_cover`` in ``tb_top`` adds cover
properties for slips late, early and inside a slot, backpressure on each
stream and at a slot boundary, a soft reset with either stream's packet
open, a hardware reset with a packet open, the first cycle after a soft
reset, and SSB measurements at each pair of SSB and data spacing. Verilator
returns 0 from ``get_coverage()``, so every figure is read from the coverage
database.

A line figure counts Verilator's line points, one per statement block,
merged over every instance. ``unhit_lines.txt`` gives the source lines of
each point that no run hit.

The run on this release is partial. The coverage builds are far slower than
the test builds, and only the units below were run, each with its own unit
list and no top-level line (``COV_UNITS="seqgen control ingress buffers"
COV_TOP_LIST= make coverage``). No functional bin was therefore sampled, and
the target reports a failure. The other eight units have no figure, so the
90 % line target is not shown for them, and the full measurement is ``make
coverage`` with the defaults. The report names every unit without a
figure and fails while no covergroup has been sampled. The figures below count only the unit tests,
and ``rtl/common`` counts the instances inside these four units.

Three unit tests failed in the coverage build of this release although they
passed in the test build: the control tests ``random_s2`` (at cycle 50,143 a
job that the model starts does not start) and ``ssb_regs_s1`` (TRK_STATE reads
0x0102000B where 0x0102000A is expected), and the buffers test
``pdcch_rstn_s1`` (job 6, symbol 11 of CORESET 1 never read for PDCCH). Their
databases are missing from the figures. A line does not run the same stimulus
in the two builds: with the same seed, the control testbench's cycle engine
makes another number of draws in its first cycle in the coverage build, for a
cause not traced. Two of the failures were testbench faults that such other
stimulus exposes, and both are fixed. The directed TRK_STATE read of
``ssb_regs`` did not set ``trk_locked``, which the random results before it
can leave set. Job 6 of ``pdcch_rstn_s1`` is the job in flight at the reset in
slot 5, and the testbench expected its later CORESET symbols to be read
although the reset discards them. With the fixes and the per-process seeds,
all three lines pass in a coverage build of their unit, on other stimulus than
in the test build. The cause of the ``random_s2`` failure was not found.

The line points that no run hit are these:

* ``rfl_buffers_analyzer.v`` lines 171 and 172, and 191 and 192: the
  analysis of a context cancelled during its RB scan or its symbol pass (by
  a start, attach or expiry of that context). No buffers test reaches
  either, so both need a test.
* ``rfl_buffers_analyzer.v`` line 198, the default of the analyser's state
  case, which no reachable state takes.
* ``rfl_control_pdregs.v`` line 124, the empty default of the word select,
  which only the ten PDSCH-part words reach, because the staging block
  asserts the write enable only for them.
* ``rfl_ingress_sine_rom.v`` line 145, the default of a case that lists all
  128 table addresses.

.. list-table::
   :header-rows: 1

   * - Unit
     - Line points
     - Branches
     - Toggles
   * - buffers
     - 122 of 125 (97.6 %)
     - 201 of 206 (97.6 %)
     - 8,610 of 8,792 (97.9 %)
   * - common (``rtl/common``)
     - 13 of 13 (100.0 %)
     - 24 of 24 (100.0 %)
     - 1,350 of 1,350 (100.0 %)
   * - control
     - 130 of 131 (99.2 %)
     - 325 of 326 (99.7 %)
     - 21,072 of 22,984 (91.7 %)
   * - ingress
     - 200 of 201 (99.5 %)
     - 76 of 76 (100.0 %)
     - 6,645 of 6,828 (97.3 %)
   * - sequence generator
     - 27 of 27 (100.0 %)
     - 21 of 22 (95.5 %)
     - 560 of 562 (99.6 %)

Not covered here
----------------

CARRIER_PHASE is 0 in every test outside the tracking tests, and the SSB path is not run with a carrier
phase or with the tracking loops on. Every top-level tracking test keeps KF_L
at 0, so the lock's gains are covered by the tracking unit tests only, and
the DMRS phase step is predicted only with PHASE_EN clear. No test sets PHASE_EN without FREQ_EN,
and the SSB references of the loops are not exercised at the top level. The
NCO phase clear at a soft reset and the NCO phase across a numerology change
are not observable in the equalized data, because every slot's estimate
absorbs a constant phase, so no test checks them. ``trk_numerology`` checks
the loop frequency across the change instead. The half-band chain's
alias attenuation is measured with tones by the PSS search unit tests, but
no top-level test checks the SSB path against a strong signal just outside
the SSB's band, and the connected-mode SSB tests keep the PDSCH 2 MHz clear
of the SSB except where the SSB rectangle is rate-matched out. No PDCCH test runs a CORESET with a carrier phase, a slip or the
tracking loops on.
