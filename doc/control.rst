Control unit
============

``rfl_control`` is the APB4 slave of the block. It holds the registers, the
programmed and active banks, the job FIFO, the two in-flight job contexts, the
status FIFO, the sticky events and the interrupt, and it sequences the soft
reset. Everything runs on ``clk`` and is cleared by ``rst_n``. The unit drives
``ctl_srst`` itself and applies it to its own job and status state.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``rfl_control``
     - APB transfer capture, register decode and read mux, general registers,
       banks and commit, events and interrupt, soft reset, coefficient port
   * - ``rfl_control_stage``
     - Job staging words and the two PDSCH parts (staging and attach window)
   * - ``rfl_control_pdregs``
     - One PDSCH part of ten words and its registered validity checks
   * - ``rfl_control_jobs``
     - Job FIFO (``rfl_fifo``, 4 x 341 bits), slot boundary sequence,
       contexts, attach, expiry and aborts
   * - ``rfl_control_status``
     - Status holding registers, post arbitration, status FIFO
       (``rfl_fifo``, 4 x 28 bits)

The register map, the job rules and the events are those of the interface
specification. This page gives the cycle behaviour behind them and the rules
that the specification leaves open.

APB transfers
-------------

The address, write data, strobes and direction of a transfer are registered in
its setup phase, so no path runs from an APB input to ``apb_prdata`` or
``apb_pslverr`` in one cycle. If the setup phase fell into the hardware reset,
they are registered in the first access cycle instead, and that cycle has
``apb_pready`` low. ``apb_pready`` is the synchronized reset itself while no
wait is needed, so it is low during reset and high in the first cycle after.

Every access completes in its first access cycle, except a read of
WCOEF_DATA. A read returns the register values of its completion cycle, and a
write takes effect at the end of it. ``apb_prdata`` and ``apb_pslverr`` are
zero outside the completion cycle.

A read of WCOEF_DATA pulses ``ctl_wcoef_re`` with the address in the cycle
after its first access cycle and waits for ``che_wcoef_rvalid``. It completes
one cycle after ``che_wcoef_rvalid``, so ``apb_pready`` is low for the
store's latency plus two cycles. A read that starts during a soft reset waits
until the soft reset ends before it pulses ``ctl_wcoef_re``. A write of
WCOEF_DATA pulses ``ctl_wcoef_we`` in the next cycle with the address before
the increment, also during a soft reset, so the channel estimator must take
coefficient writes while ``ctl_srst`` is high.

A transfer completes with PSLVERR in these cases, and then changes nothing
except the event listed.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Transfer
     - Event
   * - Read or write of an unmapped or misaligned address
     -
   * - Write to a read-only register
     -
   * - CARRIER with NRB 0 or above 106 (MU 0) or 51 (MU 1), WINDOW above 64,
       WCOEF_ADDR above 767 (all after the strobes are applied)
     -
   * - CTRL with GRID_START and without SOFT_RESET while the grid runs or
       during a soft reset. The whole write is refused, COMMIT included
     -
   * - JOB_PUSH during a soft reset
     -
   * - JOB_PUSH with a full FIFO, with an invalid descriptor, or both
     - PUSH_REFUSED, INVALID_DESC, or both
   * - ATTACH refused for any reason, also during a soft reset
     - ATTACH_REFUSED

Byte strobes apply to every write. A read-write register keeps the bytes whose
strobe is clear. A write-only register and the W1C and W1S registers take the
bytes whose strobe is clear as zero, so such bytes clear, set or request
nothing. JOB_PUSH and STATUS_POP act on every write whatever the data, and
ATTACH takes its tag from byte 0. A WCOEF_DATA write stores zero in the bits
of a byte whose strobe is clear. A range check sees the value after the
strobes are applied.

Registers and events
--------------------

CTRL.GRID_START reads 1 from the cycle after the write until the grid starts,
that is while ``ctl_grid_start`` or ``sym_grid_armed`` is high. A SOFT_RESET
write during a soft reset is accepted and has no effect. A SLIP write with
LATE and EARLY both set, or neither, requests nothing, and SLIP writes during a
soft reset are ignored.

EVENTS take their sources at the end of the cycle in which the source pulses,
and a W1C clear in the same cycle loses against it. ``irq`` is a register
equal to the OR of EVENTS and IRQ_MASK at all times, so it follows an event,
a clear or a mask write in the cycle after the transfer.

Banks and commit
----------------

COMMIT while the grid runs raises ``ctl_commit_req`` and ``ctl_carrier_req``
together. WINDOW and NOISE_BIAS are copied in the cycle of
``sym_commit_take`` and CARRIER in the cycle of ``sym_carrier_take``, each
from the programmed values of that cycle, and the request falls in the next
cycle. CARRIER is copied at the subframe boundary even when it was not
changed, so CTRL.COMMIT and STATE.CARRIER_PEND can read 1 for up to 1 ms. A
COMMIT while ``sym_grid_run`` is low or during a soft reset copies the whole
bank at the end of the write cycle. When a soft reset starts, each waiting
copy is made at once and both requests fall.

Jobs
----

JOB_PUSH checks the staged descriptor against the active CARRIER of its
completion cycle. The part of the check that depends only on the staging
registers is registered one cycle after every staging write, which is always
in time because two APB completions are at least two cycles apart. A queued
entry holds the descriptor without the carrier fields, 341 bits.

Slot boundary
~~~~~~~~~~~~~

The boundary sequence runs in these cycles after ``sym_slot_start`` in cycle
``t``:

#. In cycle ``t`` the slot's job loses the slot. If it has no PDSCH part, it
   ends with DONE (ABORTED if it was aborted) and frees its context. The FIFO
   level of cycle ``t`` is recorded, so a job pushed in cycle ``t`` or later
   is first tested at the next boundary.
#. In cycle ``t + 1`` the head is examined, and in cycle ``t + 2`` it is
   acted on. A late head is dropped with LATE, and the next recorded entry is
   examined and acted on two cycles later. A head of the current slot starts
   if a context is free and is dropped with NO_CONTEXT otherwise. A head that
   lies ahead stays, and the sequence ends.

A drop waits while the previous drop of the sequence has not yet been posted.
Without such waits the sequence ends by cycle ``t + 9``. A new
``sym_slot_start`` restarts it. Lateness uses the specification's modular
distance with the slots per frame of the active numerology at the time of the
test. A target slot at or above the slots per frame, which a queued job can
have after a change from 30 kHz to 15 kHz, counts as that slot of the frame
after its target frame.

A starting job takes context 0 if it is free, else context 1, and a context
freed in the cycle of the test is not seen. It copies the queued descriptor
and the active MU, NRB and CRB0 into the context, raises ``ctl_ctx_valid``,
pulses ``ctl_job_start`` with ``ctl_job_ctx`` and becomes the slot's job
(``ctl_slot_job``, ``ctl_slot_ctx``), all in the cycle after the test.
``ctl_slot_need`` is all fourteen symbols while the job is pending, its PDSCH
and DMRS masks once attached, and zero without PDSCH, after an abort and while
no job owns the slot. ``ctl_slot_job`` falls at the next boundary or when the
job's context is freed, whichever comes first.

Attach, expiry and aborts
~~~~~~~~~~~~~~~~~~~~~~~~~

ATTACH is accepted when a valid, pending, not aborted context holds the tag,
the attach window passes the PDSCH-part check against the active NRB, no soft
reset runs, and neither the deadline (``sym_sym_end`` with ``sym_end_sym`` 4
for the slot's job) nor an ``fft_drop`` for that context falls in the same
cycle. The PDSCH part is copied into the context and PENDING cleared at the
end of the write cycle, and ``ctl_attach`` pulses in the next.

At the deadline a pending job ends with ATTACH_MISSED: PDSCH and PENDING are
cleared in its descriptor, its context is freed and ``ctl_attach_expire``
pulses, all in the next cycle.

``fft_drop`` for a valid context raises ``ctl_ctx_abort`` in the next cycle
and sets REBUF_OVERRUN. An attached job then ends through ``eq_job_done``. A
pending job ends one cycle later with ABORTED, so ``ctl_ctx_abort`` is high
for exactly one cycle before its context is freed. A drop in the deadline
cycle of a pending job ends it with ATTACH_MISSED. A job without PDSCH that
was aborted ends at the next boundary with ABORTED. A drop for a free context
is ignored.

``eq_job_done`` for a valid context ends its job with DONE, or ABORTED when
``eq_job_aborted`` or the context's abort flag is set, and the beat count of
``eq_job_beats``. It is ignored for a free context.

Status posting
~~~~~~~~~~~~~~

An ending job and a boundary drop each load a holding register, and one entry
is posted per cycle in the next cycle or later: context 0's end first, then
context 1's, then the boundary's drop. A post that finds the FIFO full is
lost and sets STATUS_LOST only, unless STATUS_POP completes in that cycle.
Then the pop is made and the post waits one cycle, so it is kept. A post sets
STATUS_POSTED.

Soft reset
----------

A CTRL write with SOFT_RESET raises ``ctl_srst`` from the next cycle. It stays
high for at least eight cycles and falls after the first cycle, from the
eighth on, in which ``eq_out_idle`` is high. CTRL.SOFT_RESET reads
``ctl_srst``. While ``ctl_srst`` is high the job FIFO, the contexts, the
boundary sequence, the holding registers and the status FIFO are cleared, no
job starts, ends or posts, and no pulse goes to the datapath other than the
coefficient writes. Registers, both banks, EVENTS and WCOEF_ADDR are kept.

Storage
-------

The unit keeps its state in flip-flops. By count of the RTL declarations it
holds 1,364 bits of job FIFO, 722 of contexts, 341 of staging registers, 233 of
attach window, 196 of status FIFO and holding registers and about 300 of other
registers and control state, about 3,150 bits in all. No multiplier is used.
These counts are read from the RTL and were not measured by ``make synth``.

Verification
------------

The unit test in ``dv/unit/control`` runs with ``make test-control``. Its
environment models the symbol grid (slot starts with frame and slot numbers,
symbol ends, armed and running flags, commit and carrier takes with the slot
renumbering of a numerology change, slips), the FFT drops, the equalizer's
``eq_job_done`` and ``eq_out_idle``, the coefficient store with a random read
latency, and the ingress figures and event pulses. A reference model of the
specification and of the rules on this page, written as a class, steps with
every cycle and predicts every output of the unit in every cycle: the read
data, PSLVERR and PREADY of each transfer, the interrupt, every register and
pulse output, the context descriptors and the status entries. Directed
checks, written by hand from the specification, back it up in each test. The
bound checker adds concurrent assertions on the APB protocol, the FIFO levels,
the contexts, the soft reset and the interrupt.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Content
   * - regs
     - Reset value and access type of every register, read-only writes,
       range checks, unmapped and misaligned addresses
   * - strobes
     - Byte strobes on every read-write and action register
   * - jobs
     - Job life cycle, every descriptor check, full FIFO
   * - late
     - Late and on-time jobs mixed in the FIFO, the half-period limit
   * - no_context
     - Jobs finding both contexts busy
   * - attach
     - Attach before, at and after the deadline and never, wrong tag, invalid
       part
   * - abort
     - Drops on pending, attached and idle contexts, drop with attach and with
       the deadline
   * - commit
     - Takes, immediate copy, commit in a boundary cycle, numerology change
       with queued jobs, commit applied by a soft reset
   * - soft_reset
     - Soft reset with ``eq_out_idle`` low, refused requests, a coefficient
       read held over it, accesses in the first cycle after it
   * - hw_reset
     - Hardware reset in mid traffic and in mid transfer, access in the first
       cycle after release
   * - status
     - Overflow, pop and post in one cycle with a full and a non-full FIFO,
       two contexts ending in one cycle
   * - irq
     - Masks, event and clear in one cycle
   * - wcoef
     - Address wrap, reads with several latencies
   * - grid
     - Grid start, refused restart, slips
   * - concurrent
     - The cases of the specification's concurrent-request table that reach
       this unit
   * - random
     - Random traffic on every register, job kind, attach time, drop and event

Results
~~~~~~~

``make test-control`` runs the nineteen lines of ``dv/unit/control/tests.txt``
in about 15 s of simulation, after a build of about two minutes. All of them
pass. The random runs each cover 250 slots with job starts, attaches,
expiries, late and NO_CONTEXT drops, aborts, lost status entries, soft resets,
commits and coefficient reads, and each fails if it reaches no start, attach,
expiry, late drop or status post.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20

   * - Run
     - Checks
     - Cycles
   * - regs_s1
     - 155,394
     - 4,909
   * - strobes_s1
     - 70,350
     - 2,265
   * - jobs_s1
     - 195,615
     - 6,241
   * - late_s1
     - 510,321
     - 16,250
   * - no_context_s1
     - 243,244
     - 7,636
   * - attach_s1
     - 1,538,161
     - 49,070
   * - abort_s1
     - 315,330
     - 10,016
   * - commit_s1
     - 748,867
     - 23,724
   * - soft_reset_s1
     - 312,775
     - 9,958
   * - hw_reset_s1
     - 191,494
     - 6,175
   * - status_s1
     - 706,833
     - 22,549
   * - irq_s1
     - 66,193
     - 2,135
   * - wcoef_s1
     - 40,908
     - 1,304
   * - grid_s1
     - 77,094
     - 2,486
   * - concurrent_s1
     - 203,905
     - 6,570
   * - random_s1 to random_s4
     - about 2,270,000 each
     - about 72,000 each

The cycle figures given on this page (a coefficient read held for the
store's latency plus two cycles, the boundary sequence, the post latency, the
soft reset of at least eight cycles) are those the reference model predicts
and the runs of ``make test-control`` confirm cycle by cycle.

Fault probes
~~~~~~~~~~~~

These are deliberate test bugs. Each one-line fault below was applied to a
copy of the RTL, never to the product, and the copy was run against the test
list until the first failing run.

.. list-table::
   :header-rows: 1
   :widths: 62 38

   * - Fault
     - First failing run
   * - Late test ``bnd_df < HALF_FRAMES`` becomes ``<=``
     - late_s1
   * - Free context picked from context 1 first
     - jobs_s1
   * - Status post priority reversed
     - status_s1
   * - Soft reset released after seven cycles
     - jobs_s1
   * - CDM check for type 1 uses ``>=``
     - jobs_s1
   * - WINDOW range check uses ``>=``
     - regs_s1
   * - Attach deadline at symbol 5
     - late_s1
   * - Every aborted job ends at once as if pending
     - abort_s1
   * - STATUS code field read one bit off
     - jobs_s1
   * - JOB_SSB keeps one bit too many
     - regs_s1
   * - Slot job kept after its context is freed
     - late_s1
   * - A post to a full FIFO is lost despite a pop
     - status_s1
   * - Attach accepted in the cycle of a drop
     - abort_s1
   * - Attach accepted in the deadline cycle
     - attach_s1
   * - PREADY high during reset
     - regs_s1
   * - Target slot wrap tested with ``>``
     - random_s3
   * - Soft reset does not apply a waiting CARRIER copy
     - commit_s1
   * - PUSH_REFUSED also during a soft reset
     - none, see below
   * - COMMIT during a soft reset waits for the grid
     - none, see below

The two faults that survive change the unit only in the first cycle of a soft
reset, when no APB transfer can complete and ``sym_grid_run`` is still high.
They are equivalent as long as APB completions are two cycles apart and the
symbol timing unit stops the grid under ``ctl_srst``.

Limits of the test
~~~~~~~~~~~~~~~~~~

* The reference model encodes the cycle rules of this page, which were
  written together with the RTL. A misreading of the interface specification
  shared by both would pass. The directed checks, written from the interface
  specification alone, cover the main outcomes of each test but not every
  cycle.
* The environment follows the unit contract of the microarchitecture
  document: it pulses ``sym_commit_take`` and ``sym_carrier_take`` only while
  the request is high, sends ``eq_job_done`` only for attached jobs and
  ``fft_drop`` only for contexts with a PDSCH part. Behaviour outside that
  contract is not exercised.
* The testbench's coefficient store is cleared by the hardware reset, which
  the interface specification implies but does not state for the coefficient
  sets.
