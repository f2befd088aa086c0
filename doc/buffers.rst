Buffers
=======

The buffers unit (``rfl_buffers``) stores demodulated symbols between the FFT
and channel estimation, owns the two estimate sets, hands DMRS symbols to
channel estimation and CORESET symbols to the PDCCH estimator, and lists the
PDSCH resource elements (REs) of every job on the RE stream. It has no arithmetic beyond counters and comparators, so it
uses no multiplier.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``rfl_buffers``
     - RE buffer and estimate-set RAMs, port sharing, chest read return
   * - ``rfl_buffers_slots``
     - Slot table, FFT handshake, slot release
   * - ``rfl_buffers_analyzer``
     - Per-job analysis of the descriptor: data symbols, DMRS choice, last users
   * - ``rfl_buffers_jobs``
     - Job order, estimate-set ownership, DMRS jobs, enumeration commands
   * - ``rfl_buffers_pdc``
     - PDCCH jobs: CORESET symbols per context, their order and release
   * - ``rfl_buffers_enum``
     - RE enumerator, RE buffer reads and the registered RE stream
   * - ``rfl_buffers_rb``
     - Rate-matching classification of one RB (combinational)

Storage
-------

Each of the four slots is two ``rfl_ram_sp`` instances of 1272 words of 24
bits, one per antenna, with one block exponent per antenna kept in registers.
The two estimate sets are ``rfl_ram_sp`` instances of the same shape, driven
only by channel estimation through ``che_es_*``. The unit holds 244,224 bits
of RE buffer and 61,056 bits of estimate sets. The registers beyond that are
the slot and set tables, the per-job analysis (about 240 bits) and the RE
stream queue. The coarse synthesis step of ``make synth``, run by hand
without the flow, counts 1,121 bits outside the RAMs: 308 in the RE stream
FIFO (4 x 77), 128 in the analyzer's result map, 32 in the slot exponents
and 653 other flip-flops. The control-stream stage (``rfl_buffers_cstream``)
adds a 290-bit queue and 100 flip-flops.

A RAM of slot ``s`` is used by at most one of four requesters in a cycle, in
this order: an FFT write (``fft_wr_*``, never refused), a chest read
(``che_rb_*``), a PDCCH read (``pdc_rb_*``) and an enumerator read.
``buf_rb_gnt`` is low only when the FFT writes the RAM that the chest
addresses, which the slot states rule out. The chest read data leaves on
``buf_rb_rdata`` with ``buf_rb_rvalid`` two cycles after the grant. The PDCCH
estimator and the enumerator read both antennas of a slot in one cycle. A
PDCCH read is granted (``buf_pdc_rb_gnt``) unless the FFT writes either RAM of
its slot or the chest asks for the same slot in that cycle, and its words
leave on ``buf_pdc_rb_y0`` and ``buf_pdc_rb_y1`` with ``buf_pdc_rb_rvalid``
two cycles after the grant. The enumerator yields for one cycle whenever the
chest or the PDCCH estimator asks for the same slot.

The chest and the PDCCH estimator meet on one slot only when a symbol is both
a DMRS symbol and a CORESET symbol of the job. Neither starves the other or
the latency target. The chest never waits for the PDCCH estimator. The
estimator waits at most for one DMRS read-back of the chest, a few thousand
cycles, and the chest's job on that slot must end before its estimate exists
anyway. A CORESET symbol costs the enumerator at most ``15 NRB`` cycles of
reads (1,590 at 106 RB, under 5 % of a 15 kHz symbol), and only when the
symbol also carries PDSCH.

Slot life
---------

A slot is free, written or stored.

#. ``buf_slot_ready`` is high while a slot is free and ``buf_slot_id`` names
   the lowest free one. Both are registered. The handshake with
   ``fft_slot_req`` records the symbol's context and number and the slot
   becomes written.
#. ``fft_sym_done`` records the two exponents and the slot becomes stored.
#. A stored slot is released when neither the PDSCH nor the PDCCH of its job
   has further use for it. The PDSCH has none:

   * when its context is aborted, freed, or holds no job that the buffers
     track for PDSCH (a job whose PDSCH expired, a job that has sent its last
     item, a job without PDSCH),
   * otherwise, once the job's analysis is complete and its PDSCH is no longer
     pending, when channel estimation has finished with it if it is a DMRS
     symbol (``che_buf_done``) and the enumerator has read its last RE if it
     has PDSCH REs.

   The PDCCH has none when the context is aborted or freed, when the symbol
   is in no CORESET with a PDCCH flag, or once the PDCCH estimator has
   finished with it (``pdc_buf_done``) for each such CORESET.

A slot whose DMRS job is with the chest is held until ``che_buf_done``, and a
slot whose PDCCH job is with the estimator until ``pdc_buf_done``, also when
the job is aborted, because they may still read it. A written slot
is held until ``fft_sym_done``, so the FFT must finish every slot it takes,
aborted or not. While a job's PDSCH is pending, all of its stored symbols are
kept until the attach or the expiry.

Job analysis
------------

Jobs are tracked per context from ``ctl_job_start``, in start order, when the
descriptor has PDSCH or PENDING set in that cycle. Once a job is not pending,
the analyzer walks the descriptor in about 120 cycles: one cycle per RB (106) to find
the symbols in which some allocated RB survives the five rectangles, then one
cycle per symbol from 13 down to 0 to pick each symbol's DMRS and to mark the
last symbol that uses each DMRS. A symbol is a data symbol of the job when it
is a PDSCH symbol with at least one PDSCH RE. An attach or expiry restarts the
analysis of its context.

The DMRS of data symbol ``l`` follows the rule of the interface specification
(section "Choice of DMRS"). The count of PDSCH symbols in ``[l, d_n]`` is
carried down from the later DMRS, so no symbol is visited twice. RBs at or
above the carrier's NRB are ignored, and a PDSCH part without a DMRS symbol is
treated as having no RE.

Estimate sets and DMRS jobs
---------------------------

A set is free, written, ready or draining. DMRS jobs leave on ``buf_che_*`` in
job order and symbol order. The next DMRS symbol is sent once it is stored and
a set is free. The set becomes written and is named in the job with the slot's
exponents. At ``che_buf_done`` (done pulses are taken in the order the jobs
were sent, at most two outstanding) the set becomes ready, or free when no data
symbol uses that DMRS or its job was aborted. The enumerator marks the last RE
that uses a set with ``buf_re_set_last``. The set drains from the moment that
RE is read from the RE buffer and becomes free at ``che_set_free``. A ready set
of an aborted job is freed at once, unless the job's REs had started to read
it (see Aborts).

PDCCH jobs
----------

At ``ctl_job_start`` a job with PDCCH0 or PDCCH1 set records, per CORESET, the
symbols of its mask. Its PDCCH jobs leave on ``buf_pdc_*`` in job start order,
symbols ascending and CORESET 0 before CORESET 1 in one symbol, one at a time:
the next one is offered once its symbol is stored and the estimator has
pulsed ``pdc_buf_done`` for the previous one. ``buf_pdc_final`` marks the
job's last CORESET symbol. An aborted or freed context sends no further
PDCCH job. This tracking is separate from the PDSCH job queue, so a job
without PDSCH, or one whose PDSCH has expired or ended, still gets every
CORESET symbol. Control keeps such symbols needed (``ctl_slot_need``) until
the job's PDCCH output has finished.

RE stream
---------

For the head job, the enumerator takes the lowest data symbol not yet sent,
waits until that symbol is stored and its DMRS set is ready, and walks it. A
scanner classifies one RB per cycle and keeps the next non-empty RB in a
register, so one RE leaves per cycle while the RBs are contiguous and a gap of
``n`` empty RBs costs at most ``n`` cycles. Each RE carries both antenna words,
the slot's exponents, the context, symbol, subcarrier and set. The output
queue holds four items behind the read stage and feeds a registered skid
stage, and a read is issued only when the queue has room for it.

.. list-table::
   :header-rows: 1

   * - Item
     - ``buf_re_kind``
     - Flags
     - Other fields
   * - PDSCH RE
     - 0
     - ``buf_re_last`` on the job's last RE, ``buf_re_set_last`` on the last RE
       that uses its set
     - all fields valid
   * - End marker of an aborted job
     - 1
     - ``buf_re_abort`` high, ``buf_re_last`` low, ``buf_re_set_last`` when
       the job's REs had started to read a set
     - context, and that set in ``buf_re_set``, the rest zero
   * - End marker of a job without PDSCH RE
     - 1
     - ``buf_re_abort`` low, ``buf_re_last`` low
     - context only, the rest zero

Normal jobs leave in start order. A pending job blocks the jobs behind it until
its attach or expiry. An expired job sends nothing, because control ends it.

Aborts
------

When ``ctl_ctx_abort`` rises, the enumerator stops reading the job's symbols in
the same cycle, its stored slots are released, and the job's end marker follows
in job order. Items already read from the RE buffer are still delivered ahead
of the marker, so up to seven REs of the job can follow the abort. These REs
still need their estimates, so the ready set that the job's REs had started to
read is kept. The end marker carries that set with ``buf_re_set_last``, the set
drains from the moment the marker is issued, and it becomes free at the chest's
``che_set_free`` for the marker. The job's other ready sets are released at
once. An abort that comes after the job's last RE was read changes nothing,
since the job is complete at the buffers.

Resets
------

``rst_n`` and ``srst`` clear every slot, set, job and the RE stream.
``buf_slot_ready`` is low during a soft reset and high in the first cycle after
it. After the hardware reset it rises one cycle after ``rst_n`` is released.

Progress
--------

The four slots and two sets cannot deadlock as long as the chest finishes its
DMRS jobs and the RE stream is drained:

* The DMRS chosen for a data symbol never decreases with the symbol, so the
  users of one DMRS are enumerated before the users of a later one.
* Take the oldest stored data symbol ``l`` that has not been read and its DMRS
  ``d``. Every set owned by an earlier DMRS has had its last user read, so it
  is draining or free, and frees without any slot. ``d`` therefore gets a set.
* If ``d`` is after ``l``, the rule lets at most three PDSCH symbols of
  ``[l, d]`` wait, ``d`` included (a DMRS symbol is always a PDSCH symbol), so
  ``d`` finds a slot beside them. Symbols that no consumer needs are released
  at once.
* Before the first DMRS there is no cap. With mapping type A the first DMRS is
  symbol 2 or 3, so at most symbols 0 to 3 are held, which is the first case of
  the plan's latency table. The attach deadline (end of symbol 4) comes before
  symbol 4's result needs a slot, so a pending PDSCH never holds more than
  symbols 0 to 3.

The only remaining waits are on the chest, the PDCCH estimator and the
consumer. A CORESET symbol is held until the estimator has read it, which
waits only on the control stream. If the consumer or the control stream stops
for several symbols, every slot fills, the FFT drops the next symbol, its job
is aborted and the slots are released. A descriptor whose first DMRS is
later than symbol 3 with PDSCH from symbol 0 needs more than four slots and
ends the same way.

Interface assumptions
---------------------

* The descriptor is valid, and ``ctl_ctx_valid`` is high, in the cycle of
  ``ctl_job_start``.
* The FFT finishes every slot it takes with ``fft_sym_done``.
* The chest reads only the slot of its current DMRS job, writes only its set,
  and pulses ``che_set_free`` for every item with ``buf_re_set_last`` that it
  has taken, also for an aborted job.
* The PDCCH estimator reads only the slot of its current PDCCH job and pulses
  ``pdc_buf_done`` once for every job it takes, also for an aborted one.

Verification
------------

The unit test (``make test-buffers``, testbench ``dv/unit/buffers``) models
control with two contexts, the FFT (random words, symbols ready 0.69 symbol
after their window, dropped after a 0.7-symbol hold) and the chest (DMRS jobs
with random delays, slot read-back with data check, set writes of a known
pattern, RE consumption with random backpressure and set free pulses). Its
reference model lists every PDSCH RE, the DMRS choice and the last user of each
set from the descriptor. It checks every item field, the words and exponents
against what the FFT wrote, the set against the DMRS job, the pattern read back
from the set, the end markers, the order of DMRS jobs, that no slot is given
again while the reference model still needs it, that no slot or DMRS job is
held more than 400 cycles after it could have moved, and at the end that all
four slots can be taken and both sets are free. The bound checker
(``dv/checkers/rfl_buffers_checker.sv``) asserts the handshakes, slot and set
ownership, and the release of slots of ended jobs within three cycles. The
abort test fails unless some abort hits a job with stored symbols and some
hits a job whose DMRS job the chest is working on, and the stall test fails
unless the FFT drops at least one symbol for want of a slot.

With ``+PDC`` the testbench gives each CORESET a PDCCH flag at that rate,
with a rectangle inside the carrier, and 30 % of them in the PDSCH's DMRS
symbols so that the chest and the PDCCH estimator read the same slot. A PDCCH
consumer model takes the PDCCH jobs with random ready, reads every subcarrier
of the CORESET through the grant and checks both antennas' words, stalls now
and then while it holds a slot, and on an abort stops reading at a random
point before ``pdc_buf_done``. The reference checks each PDCCH job against
the oldest live job with CORESET symbols left (symbol, CORESET, final flag,
slot and exponents), that a CORESET symbol is stored and kept until it has
been read, that a job is offered within 400 cycles once its symbol is stored,
and that every CORESET symbol of a job that was not aborted is read. The
checker adds the PDCCH handshake, one slot held for the estimator at a time,
the read grant against the FFT and the chest, and no enumerator read of the
slot the estimator reads. The PDCCH runs fail unless some PDCCH job, some
final job and some CORESET in a DMRS symbol occur, and the PDCCH abort run
unless an abort cuts a PDCCH job in progress.

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic
   * - ``random_s1`` to ``random_s3``
     - Random descriptors at 12, 24 and 8 RB, consumer ready 60, 30 and 12 %
   * - ``pending_s1``
     - 70 % pending PDSCH, 30 % of them expire, 25 % of jobs aborted, some
       of them before the attach deadline
   * - ``abort_s1``
     - 40 % of jobs aborted at a random time
   * - ``stall_s1``
     - Consumer stops for three to six symbols at random, FFT drops
   * - ``weird_s1``
     - Arbitrary DMRS subsets and dense rectangles
   * - ``directed_s1``
     - Eight corner descriptors in turn (DMRS without users, two of them in
       a row, PDSCH without RE, both carrier edges with SSB and CORESET
       overlap, four symbols before the first DMRS, mapping type B, the
       nearest rule, DMRS in every symbol)
   * - ``full_s1``
     - 106 RB at the real symbol length
   * - ``rate``
     - 106 RB, full allocation, consumer always ready
   * - ``srst_s1``, ``rstn_s1``
     - Soft and hardware reset in mid-traffic, slot request right after
   * - ``pdcch_s1``, ``pdcch_s2``
     - Random traffic with PDCCH on 60 and 50 % of the CORESETs, the second
       with 40 % pending jobs and a slow PDCCH consumer
   * - ``pdcch_abort_s1``, ``pdcch_stall_s1``
     - The abort and stall traffic with PDCCH, aborts also while the PDCCH
       consumer reads, and PDCCH consumer stalls
   * - ``pdcch_full_s1``
     - 106 RB at the real symbol length with PDCCH
   * - ``pdcch_srst_s1``, ``pdcch_rstn_s1``
     - Soft and hardware reset in mid-traffic with PDCCH

.. list-table::
   :header-rows: 1

   * - Test (``make test-buffers``)
     - Jobs
     - Aborted
     - PDSCH REs checked
     - PDCCH jobs checked
     - Result
   * - ``random_s1``
     - 23
     - 1
     - 9,996
     - 0
     - pass
   * - ``random_s2``
     - 11
     - 1
     - 13,256
     - 0
     - pass
   * - ``random_s3``
     - 33
     - 1
     - 11,878
     - 0
     - pass
   * - ``pending_s1``
     - 24
     - 5
     - 4,276
     - 0
     - pass
   * - ``abort_s1``
     - 26
     - 6
     - 4,516
     - 0
     - pass
   * - ``stall_s1``
     - 27
     - 13 (8 FFT drops)
     - 1,735
     - 0
     - pass
   * - ``weird_s1``
     - 27
     - 2 (2 FFT drops)
     - 4,092
     - 0
     - pass
   * - ``directed_s1``
     - 13
     - 3
     - 17,268
     - 0
     - pass
   * - ``full_s1``
     - 3
     - 0
     - 17,268
     - 0
     - pass
   * - ``rate``
     - 2
     - 0
     - 25,596
     - 0
     - pass
   * - ``srst_s1``
     - 12
     - 0
     - 4,288
     - 0
     - pass
   * - ``rstn_s1``
     - 11
     - 1
     - 4,290
     - 0
     - pass
   * - ``lookahead_s1``
     - 12
     - 0
     - 1,616
     - 0
     - pass
   * - ``pdcch_s1``
     - 26
     - 0
     - 9,142
     - 99
     - pass
   * - ``pdcch_s2``
     - 19
     - 1
     - 11,562
     - 88
     - pass
   * - ``pdcch_abort_s1``
     - 27
     - 15
     - 3,102
     - 59
     - pass
   * - ``pdcch_stall_s1``
     - 29
     - 14 (13 FFT drops)
     - 2,703
     - 93
     - pass
   * - ``pdcch_full_s1``
     - 3
     - 0
     - 17,208
     - 9
     - pass
   * - ``pdcch_srst_s1``
     - 12
     - 0
     - 3,956
     - 32
     - pass
   * - ``pdcch_rstn_s1``
     - 11
     - 1
     - 3,730
     - 40
     - pass

The 20 runs took 99 s in all when last run, three at a time on a shared machine.

.. list-table::
   :header-rows: 1

   * - Figure (``make test-buffers``)
     - Target
     - Measured
   * - RE rate with the consumer ready, 106 RB
     - at least one RE per two cycles
     - 1.000 cycles per RE in every symbol (``rate``)

These are deliberate test bugs. Each one-line fault below was applied to a
copy of the RTL, never to the product, and the copy was run against the seven
``pdcch`` lines of the test list.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Fault
     - Failing runs
     - First
   * - A CORESET symbol released without waiting for the PDCCH estimator
     - 7 of 7
     - pdcch_s1
   * - CORESET 1 offered before CORESET 0 in one symbol
     - 6 of 7
     - pdcch_s1
   * - PDCCH read granted while the chest reads the same slot
     - 7 of 7
     - pdcch_s1
   * - The slot's PDCCH hold never cleared by ``pdc_buf_done``
     - 7 of 7
     - pdcch_s1

Known limitations
-----------------

* A DMRS symbol that no data symbol uses and that is stored after the job's
  last RE has been read is released without a DMRS job.
* The chest-priority path of the enumerator never triggers under the protocol,
  because the enumerator reads a DMRS slot only after ``che_buf_done``, so the
  unit test does not exercise it.
