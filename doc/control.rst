Control unit
============

``rfl_control`` is the APB4 slave of the block. It holds the registers, the
programmed and active banks, the job FIFO, the two in-flight job contexts, the
status FIFO, the sticky events and the interrupt, and it sequences the soft
reset. It also holds the settings of the SSB path and of tracking, and it reads
their results straight from the buses of the units that keep them, so the
register file holds no second copy. Everything runs on ``clk`` and is cleared
by ``rst_n``. The unit drives ``ctl_srst`` itself and applies it to its own
job and status state.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``rfl_control``
     - APB transfer capture, register decode and read mux, general registers,
       banks and commit, noise biases, events and interrupt, soft reset,
       coefficient port
   * - ``rfl_control_stage``
     - Job staging words, the CORESET checks, and the two PDSCH parts
       (staging and attach window)
   * - ``rfl_control_pdregs``
     - One PDSCH part of ten words and its registered validity checks
   * - ``rfl_control_jobs``
     - Job FIFO (``rfl_fifo``, 4 x 383 bits), slot boundary sequence,
       contexts, attach, expiry, aborts and the PBCH and PDCCH waits
   * - ``rfl_control_ssb``
     - SSB path and search settings, search start and running flag, read
       multiplexers of the PEAK and MEAS results
   * - ``rfl_control_trk``
     - Tracking settings and the read multiplexer of the tracking results
   * - ``rfl_control_status``
     - Status holding registers, post arbitration, status FIFO
       (``rfl_fifo``, 4 x 44 bits)

The register map, the job rules and the events are those of the interface
specification. This page gives the cycle behaviour behind them and the rules
that the specification leaves open.

APB transfers
-------------

The address, write data, strobes and direction of a transfer are registered in
its setup phase, so no path runs from an APB input to ``apb_prdata`` or
``apb_pslverr`` in one cycle. If the setup phase fell into the hardware reset,
they are registered in the first access cycle instead, and that cycle has
``apb_pready`` low. ``apb_pready`` is a register that holds whether the next
cycle must wait. The reset clears it, so it is low during reset and in the
first cycle after it, and high from then on while no wait is needed. No reset
net reaches it as data.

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

Settings to other units
-----------------------

These outputs are the register fields themselves. All but
``ctl_act_carrier_phase``, which follows the active bank, change at the end of
the write cycle.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Output
     - Register field
   * - ``ctl_ssb_mu``, ``ctl_ssb_case``, ``ctl_ssb_l8``, ``ctl_ssb_shift``
     - SSB_CFG MU, CASE, L8, SHIFT
   * - ``ctl_search_len``
     - SEARCH_LEN
   * - ``ctl_search_thresh``, ``ctl_search_spacing``
     - SEARCH_THRESH THRESH, SPACING
   * - ``ctl_search_det``
     - SEARCH_DET
   * - ``ctl_serv_en``, ``ctl_serv_nid``, ``ctl_serv_index``,
       ``ctl_serv_hf``, ``ctl_serv_period``
     - SSB_SERV EN, N_ID, INDEX, HF, PERIOD
   * - ``ctl_ssb_share``
     - SSB_SHARE
   * - ``ctl_nbr_en[j]``, ``ctl_nbr_nid[j*10 +: 10]``,
       ``ctl_nbr_offset[j*16 +: 16]``
     - NBRj_CELL EN, N_ID and NBRj_OFFSET
   * - ``ctl_trk_freq_en``, ``ctl_trk_time_en``, ``ctl_trk_phase_en``,
       ``ctl_trk_kf_p``, ``ctl_trk_kf_i``, ``ctl_trk_kt_p``, ``ctl_trk_kt_i``,
       ``ctl_trk_kf_l``, ``ctl_trk_lock_th``
     - TRK_CTRL fields
   * - ``ctl_trk_hold``, ``ctl_trk_tlimit``
     - TRK_HOLD, TRK_TLIMIT
   * - ``ctl_nbias[s*16 +: 16]``
     - NBIASs
   * - ``ctl_act_carrier_phase``
     - CARRIER_PHASE_ACT

``ctl_search_start`` pulses for one cycle in the cycle after a SEARCH write
with START set that finds no search running and no soft reset. The write sets
the running flag that SEARCH.START reads at the end of its cycle, and the flag
falls at the end of the cycle in which ``ssb_search_done`` is high and at the
start of a soft reset. A START write during a search or a soft reset completes
without PSLVERR and has no effect. ``pss_search_busy`` is only watched by the
bound checker, which expects it low whenever the flag is low outside a soft
reset.

Results
-------

The PEAKn, MEASc and tracking result registers are multiplexed from the
units' buses in the cycle of the read (``pss_peak_*``, ``ssb_res_*``,
``ssb_meas_*``, ``trk_*``, entry ``e`` in bits ``[e*W +: W]``). In PEAKn_CELL
the SSB index, the half-frame bit and N_ID, and the whole of PEAKn_HF_TIME,
PEAKn_RSRP and PEAKn_SINR, read zero while ``ssb_res_detected[n]`` is low, so a
result that the detection unit still holds for an entry never shows before it
is detected again. Every other field is passed as the bus holds it. A write to
any of these registers is refused with PSLVERR, like every read-only register.

Registers and events
--------------------

CTRL.GRID_START reads 1 from the cycle after the write until the grid starts,
that is while ``ctl_grid_start`` or ``sym_grid_armed`` is high. A SOFT_RESET
write during a soft reset is accepted and has no effect. A SLIP write with
LATE and EARLY both set, or neither, requests nothing, and SLIP writes during a
soft reset are ignored.

EVENTS take their sources at the end of the cycle in which the source pulses,
and a W1C clear in the same cycle loses against it. Bits 12 to 17 are set by
``ssb_search_done``, ``ssb_meas_post``, ``ssb_skipped``, ``ssb_pbch_drop``,
``trk_lost_ev`` and ``trk_unlock_ev``. ``irq`` is a register equal to the OR
of EVENTS and IRQ_MASK at all times, so it follows an event, a clear or a mask
write in the cycle after the transfer.

Banks and commit
----------------

COMMIT while the grid runs raises ``ctl_commit_req`` and ``ctl_carrier_req``
together. WINDOW is copied in the cycle of ``sym_commit_take``, and CARRIER
and CARRIER_PHASE in the cycle of ``sym_carrier_take``, each from the
programmed values of that cycle, and the request falls in the next cycle.
Symbol timing pulses both takes in the cycle of the slot's first pair, one
cycle before ``sym_slot_start``, and samples ``ctl_prog_win`` and
``ctl_prog_mu`` in that same cycle. A write that completes in the take cycle
lands after both copies, so the grid, CARRIER_ACT and the job checks at the
boundary always agree on the numerology. CARRIER is copied at the subframe boundary even when it was not changed, so
CTRL.COMMIT and STATE.CARRIER_PEND can read 1 for up to 1 ms. A COMMIT while
``sym_grid_run`` is low or during a soft reset copies the whole bank at the
end of the write cycle. When a soft reset starts, each waiting copy is made at
once and both requests fall. The noise biases NBIAS0 to NBIAS7 are not
banked, like the coefficient sets.

Jobs
----

JOB_PUSH checks the staged descriptor against the active CARRIER of its
completion cycle. With LAYERS set, PORT1 goes through the same port checks as
PORT0 and must differ from it. The part of the check that depends only on the
staging registers is registered one cycle after every staging write, which is
always in time because two APB completions are at least two cycles apart. The
CORESET checks of a job with a PDCCH flag (NRB 0, an empty symbol mask, and
``RB0 + NRB`` against the active NRB) are formed from the staging registers
in the cycle of the push. A queued entry holds the descriptor without the
carrier fields, 383 bits.

Slot boundary
~~~~~~~~~~~~~

The boundary sequence runs in these cycles after ``sym_slot_start`` in cycle
``t``:

#. In cycle ``t`` the slot's job loses the slot. If it has no PDSCH part and
   its data output has not ended yet, its data output ends with DONE (ABORTED
   if it was aborted), and the job frees its context unless it waits for its
   PBCH or PDCCH end. The FIFO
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

At the deadline the PDSCH of a pending job expires: PDSCH and PENDING are
cleared in its descriptor, ``ctl_attach_expire`` pulses and the job's data
output ends with ATTACH_MISSED, all in the next cycle. The job itself ends
when its PBCH and PDCCH outputs have also ended (see below).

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

Job end with PBCH and PDCCH
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The events above end a job's data output. A job without JOB_FLAGS.PBCH,
PDCCH0 and PDCCH1 ends in that cycle. A job with PBCH also needs the end of
its PBCH output, which is ``cs_final_done`` with ``cs_final_kind`` 2 and its
context, or ``ssb_pbch_none`` with its context. A job with PDCCH0 or PDCCH1
also needs the end of its PDCCH output, which is ``cs_final_done`` with
``cs_final_kind`` 0 or 1 and its context, or ``pdc_none`` with its context.
The last of the ends it needs ends the job in its cycle, and ends in one
cycle end it in that cycle. The status is that of the data end (DONE,
ABORTED or ATTACH_MISSED with its beat count), which the context keeps while
it waits. The control-stream count of the entry is ``pdc_cs_beats`` of the
context in the cycle the job ends, or 0 for a job without a PDCCH flag.

The kept status is posted even when the job meets another data end condition
in the cycle it ends. This matters in two cases. An expired job has PDSCH
cleared, so at the next slot start it also meets the end of a job without
PDSCH, and it still posts ATTACH_MISSED when its last output ends in that
cycle. An aborted pending job keeps PENDING, so it still meets the deadline of
its slot, and it still posts ABORTED when its last output ends in the deadline
cycle. A further ``eq_job_done`` in the end cycle is ignored in the same way.

While a job waits for these ends, its context stays valid and
``ctl_ctx_abort`` keeps its value. ``ctl_slot_need`` holds the symbols of its
CORESETs with a PDCCH flag until its PDCCH output has ended, and none after
an abort. ``ctl_slot_job`` falls at the next boundary as usual. An expiry
still clears PDSCH and PENDING, pulses ``ctl_attach_expire`` and sets
ATTACH_MISSED at the deadline. Further ``eq_job_done`` for the context is
ignored. An ``fft_drop`` is ignored while the job waits only for its PBCH,
but while its PDCCH output is outstanding it aborts the job
(``ctl_ctx_abort`` rises, REBUF_OVERRUN is set) and the recorded status
becomes ABORTED with the data beat count kept, also when the drop comes in
the cycle of the data end. ``cs_final_done`` of a kind and PBCH or PDCCH ends
that the job does not wait for, or for a free context, are ignored.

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
eighth on, in which both ``eq_out_idle`` and ``cs_out_idle`` are high.
CTRL.SOFT_RESET reads ``ctl_srst``. While ``ctl_srst`` is high the job FIFO,
the contexts with their PBCH waits, the boundary sequence, the holding
registers, the status FIFO and the search running flag are cleared, no job
starts, ends or posts, and no pulse goes to the datapath other than the
coefficient writes. Registers, both banks, the noise biases, EVENTS and
WCOEF_ADDR are kept.

Storage
-------

The unit keeps its state in flip-flops. The coarse synthesis step of
``make synth`` (``syn/synth.ys`` and ``scripts/synth_report.py``, run without
the flow) counts 4,210 bits: 1,532 of job FIFO (4 x 383), 176 of status FIFO,
176 of status holding registers and 2,326 other flip-flops, among them the
two contexts, the staging registers, the attach window, the SSB path and
tracking settings and the noise biases. The results of the SSB path and
tracking take no storage here. No multiplier is used.

Verification
------------

The unit test in ``dv/unit/control`` runs with ``make test-control``. Its
environment models the symbol grid (slot starts with frame and slot numbers,
symbol ends, armed and running flags, commit and carrier takes with the slot
renumbering of a numerology change, slips), the FFT drops, the equalizer's
``eq_job_done`` and ``eq_out_idle``, the control stream's PBCH ends, PDCCH
finals and ``cs_out_idle``, a search unit that ends each search after a random
time, the coefficient store with a random read latency, random values on the
ingress, SSB path and tracking result buses, and their event pulses. A reference model of the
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
       range checks, every unmapped word and misaligned addresses
   * - strobes
     - Byte strobes on every read-write and action register
   * - jobs
     - Job life cycle, random descriptor faults, full FIFO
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
   * - bank_race
     - CARRIER writes with a new MU from both numerologies, and WINDOW
       writes, that complete 3, 2, 1 and 0 cycles before the slot start
       while a copy waits. Each checks CARRIER_ACT or WINDOW_ACT against the
       specification's rule, and after a CARRIER write POSITION's slot and
       frame and a job pushed for the next slot in that numbering, which
       must end DONE. CARRIER_ACT and WINDOW_ACT are also read 1 and 0
       cycles before the slot start.
   * - soft_reset
     - Soft reset with ``eq_out_idle`` or ``cs_out_idle`` low or both,
       refused requests, a coefficient read held over it, accesses in the
       first cycle after it
   * - hw_reset
     - Hardware reset alone, in mid traffic with searches, PBCH waits and
       new settings, and in mid transfer, access in the first cycle after
       release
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
     - Random traffic on every register, job kind with and without PBCH,
       attach time, drop, search and event
   * - nbias
     - Reset values, ``ctl_nbias`` without a commit, strobes, soft reset,
       the holes around the block
   * - carrier_phase
     - CARRIER_PHASE taken at the subframe boundary while WINDOW is taken at
       the slot boundary before it, copy by a soft reset and with the grid
       stopped
   * - search
     - Start pulse, read-back until ``ssb_search_done``, start while running,
       start in the cycle of the end, start during a soft reset, soft reset
       in a search, the search settings
   * - ssb_regs
     - Every SSB path and tracking setting at its output, PEAK fields before
       and after detection, MEAS and tracking results, holes, kept by the
       soft reset and cleared by the hardware reset
   * - events
     - Each of events 12 to 17 alone with its mask and interrupt, set and
       clear in one cycle
   * - pbch
     - Job end with PBCH in both orders and in one cycle, with PBCH none,
       ignored PDCCH finals and other contexts, jobs without PDSCH, expiry
       and abort while the PBCH is out, soft reset, random orders
   * - two_layers
     - Valid two-layer parts pushed and attached, and each descriptor fault
       with two layers refused at push and at attach
   * - pdcch
     - CORESET checks at push (NRB 0, empty mask, one RB past the carrier,
       up to the edge, no check without the flag), JOB_CSn_PDCCH fields, job
       end with the PDCCH final first and last, PBCH finals and other
       contexts ignored, PDCCH and PBCH both, jobs without PDSCH,
       ``ctl_slot_need`` with CORESET symbols, attach missed while the PDCCH
       is out, a drop after the data end and in its cycle, the control-stream
       beat count in STATUS_BEATS, soft reset, random orders with drops
   * - expiry_end
     - An expired job's PBCH or PDCCH output ending one cycle before, in and
       one cycle after the next slot start and in the expiry cycle, a drop
       before the deadline with the PBCH end in the deadline cycle, a drop
       after the expiry with the PDCCH end at the slot start, a drop in the
       expiry cycle, and a soft reset in the cycle of the PBCH end

Results
~~~~~~~

``make test-control`` runs the 36 lines of ``dv/unit/control/tests.txt`` in
about 30 s of simulation, after a build of about 2 to 4 minutes with two build
jobs, and all of them pass. The random runs each cover 250 slots with job
starts, attaches, expiries, late and NO_CONTEXT drops, aborts, lost status
entries, PBCH and PDCCH waits, searches, soft resets, commits and coefficient
reads, and each fails if it reaches no start, attach, expiry, late drop,
status post, PBCH wait, search or PDCCH wait. The run restages its PDSCH and
attach parts for the active NRB after its own CARRIER writes change it,
because a part drawn for a wider carrier is refused. The model counts the jobs
that post their kept status in a cycle in which they also meet a slot end or a
deadline, and ``random_s108`` and ``random_s27`` each have one such job at a
slot end. The pdcch runs fail unless a job waits for its PDCCH end and a drop
aborts a job after its data end. Run on seeds 5 to 300, the random test passed
on all 296 seeds. Nine of them (27, 28, 85, 89, 108, 176, 254, 273, 280) post a
kept status at a slot end, and none meets the deadline case. Seed 181 is listed
as ``random_s181`` because it found the CARRIER copy race of an earlier
revision, in which symbol timing pulsed the takes one cycle after it sampled
``ctl_prog_mu``.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20

   * - Run
     - Checks
     - Cycles
   * - regs_s1
     - 355,082
     - 5,767
   * - strobes_s1
     - 218,575
     - 3,581
   * - jobs_s1
     - 386,781
     - 6,315
   * - late_s1
     - 940,473
     - 15,272
   * - no_context_s1
     - 497,301
     - 7,995
   * - attach_s1
     - 3,004,103
     - 49,011
   * - abort_s1
     - 534,106
     - 8,681
   * - commit_s1
     - 1,367,026
     - 22,236
   * - soft_reset_s1
     - 509,921
     - 8,311
   * - hw_reset_s1
     - 859,475
     - 13,979
   * - status_s1
     - 1,294,033
     - 21,036
   * - irq_s1
     - 133,537
     - 2,189
   * - wcoef_s1
     - 77,607
     - 1,264
   * - grid_s1
     - 142,580
     - 2,337
   * - concurrent_s1
     - 384,293
     - 6,296
   * - random_s1 to random_s4, random_s76, random_s108, random_s183,
       random_s27, random_s181
     - about 4,470,000 each
     - about 72,300 each
   * - nbias_s1
     - 8,213
     - 134
   * - carrier_phase_s1
     - 41,129
     - 674
   * - search_s1
     - 233,026
     - 3,819
   * - ssb_regs_s1
     - 120,811
     - 1,979
   * - events_s1
     - 151,762
     - 2,487
   * - pbch_s1, pbch_s2
     - about 1,250,000 each
     - about 20,200 each
   * - two_layers_s1
     - 8,233,460
     - 134,860
   * - pdcch_s1, pdcch_s2
     - about 1,410,000 each
     - about 22,800 each
   * - expiry_end_s1
     - 548,395
     - 8,908
   * - bank_race_s1
     - 626,020
     - 10,188

The cycle figures given on this page (a coefficient read held for the
store's latency plus two cycles, the boundary sequence, the post latency, the
soft reset of at least eight cycles) are those the reference model predicts
and the runs of ``make test-control`` confirm cycle by cycle.

Fault probes
~~~~~~~~~~~~

These are deliberate test bugs. Each one-line fault below was applied to a
copy of the RTL, never to the product, and the copy was run against the test
list. The first seventeen were run against the test list of the previous
release, before the SSB path, tracking and PBCH rules were added, and were not
run again. The last twelve were run against the list of that time, 27 runs,
eleven of them before the directed drop step described below was added to the
pbch test. The table gives the first failing run in list order.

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
   * - A job with PBCH never waits for its PBCH end
     - hw_reset_s1
   * - Any kind of ``cs_final_done`` taken as a PBCH end
     - random_s1
   * - Soft reset released without ``cs_out_idle``
     - soft_reset_s1
   * - PORT1 allowed to equal PORT0
     - random_s1
   * - CARRIER_PHASE not copied at the subframe boundary
     - commit_s1
   * - SEARCH.START pulses again while a search runs
     - hw_reset_s1
   * - PEAKn_CELL half-frame bit not gated by DETECTED
     - regs_s1
   * - PBCH_DROP set by ``ssb_skipped``
     - irq_s1
   * - TRK_STATE LOST and UNLOCK swapped
     - regs_s1
   * - ``fft_drop`` taken while a job waits for its PBCH end
     - pbch_s1
   * - An NBRj_CELL write also writes NBRj_OFFSET
     - regs_s1
   * - ``ctl_slot_need`` kept while a job waits for its PBCH end
     - random_s2
   * - A job with PDCCH ends without its PDCCH end
     - random_s1
   * - ``fft_drop`` ignored after the data end while the PDCCH is out
     - random_s4
   * - CORESET end checked with ``>=`` against NRB, one RB too strict
     - random_s1

The last three faults were run against the current list of 29 runs, after
the PDCCH rules were added. They failed 6, 3 and 6 of the runs.

The ``fft_drop`` fault first survived every run, because the random drops
rarely met a job waiting for its PBCH end. The pbch test gained a directed
drop and a second ``eq_job_done`` in that state, and the fault then failed
pbch_s1 and pbch_s2.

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
  contract is not exercised. It also sends ``eq_job_done`` at most once per
  job and a PBCH end at most once per job with PBCH, and ``ssb_search_done``
  only while a search runs, except in directed steps of the search and
  events tests.
* The SSB path and tracking result buses carry random values. The tests check
  where each value appears in the registers, not what it means.
* ``pss_search_busy`` has no effect on the unit's outputs and is checked only
  by the bound assertion.
* The testbench's coefficient store is cleared by the hardware reset, which
  the interface specification implies but does not state for the coefficient
  sets.
