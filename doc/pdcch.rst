PDCCH estimation
================

The PDCCH estimator (``rfl_chest_pdcch``) turns every CORESET symbol with PDCCH
output into one control-stream packet. It reads the symbol back from the RE
buffer twice. The first pass reads the CORESET's DMRS, forms the noise variance
from the second differences of the least-squares estimates and picks the
packet's exponent. The second pass reads every subcarrier of the CORESET in
ascending order and sends each PDCCH RE with both antennas' values, their
interpolated channel estimates and the noise variance. The rules that decide
every value are those of the interface specification (section PDCCH output).
This page gives the implementation behind them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Function
   * - ``rfl_chest_pdcch``
     - Job sequence, ``c_init`` and the sequence store, slot reads, item
       queues and the subcarrier count, aborts, final packets and beat counts
   * - ``rfl_chest_pdcch_walk``
     - Read order of one pass, with the segment and pilot position of each
       read (instantiated twice, for the requests and for the returns)
   * - ``rfl_chest_pdcch_dp``
     - Rounding, least squares, pilot registers, interpolation and the
       multiplication by ``1/sqrt(2)`` in two lanes, one antenna per cycle
   * - ``rfl_chest_pdcch_noise``
     - Residuals, squares, accumulation, division and the packet exponent

Interfaces
----------

The unit connects to the buffers (``buf_pdc_*`` jobs and the ``pdc_rb_*``
read port), to sequence generator user 2, to the control-stream stage
(``che_cs_*``) and to control (``pdc_none``, ``pdc_cs_beats``), as the
microarchitecture document describes. It reads the CORESET fields, the slot
number, the tag and CRB0 from the context descriptor of the job.

Job sequence
------------

A job runs through these steps, one job at a time.

#. The job is taken when the unit is idle. The unit latches the descriptor
   fields and forms ``E0 = max(e0, e1) + 1``.
#. ``c_init`` needs ``(14 n_s + l + 1)(2 N_ID + 1)`` modulo 2^14 only, because
   the product is shifted left by 17 in a 31-bit field. The unit forms it by
   shift and add over the nine bits of the first factor, in at most nine
   cycles, and then asks the sequence generator for ``ceil(NRB / 4)`` words
   from bit ``6 (CRB0 + RB0)``. The words go into a store of 27 x 24 bits,
   and the pilots take two bits each from it in order.
#. Pass 1 reads the ``3 NRB`` DMRS REs, one every second cycle, so that one
   pair of squarers serves both antennas.
#. The noise unit divides and chooses the exponent (about 50 cycles).
#. Pass 2 reads pilot 1 of the first RB and then, per RB, data RE 0,
   pilot 5, data REs 2 to 4, pilot 9, data REs 6 to 8, pilot 1 of the next
   RB (when there is one) and data REs 10 and 11. Each pilot is read just
   ahead of the first data RE that needs it and after the last one that
   needs the pilot it replaces, so three pilot registers serve every RE and
   no subcarrier is read twice. ``pdc_buf_done`` pulses once the last read
   has returned.
#. The job ends when its last item has been taken by the control-stream
   stage.

In pass 2 a data RE is read only when both item queues have room for every
data RE in flight (a credit of eight) and never in the cycle after another
data RE, because the interpolation takes each data RE in two halves. The
pilots fill the cycles between data reads, so an RB takes 18 cycles, which
is the control stream's own rate of two beats per RE. With an open stream a
106-RB CORESET symbol takes about 2,900 cycles in all (see Results).

Arithmetic
----------

Every stored word is first rounded to the exponent it is used at, to the
nearest with ties upward: pilots to ``E0``, data REs to the packet exponent
``E``. After that shift every part lies within plus or minus 1024.

The least-squares estimate is formed times ``sqrt(2)``, as
``L' = y (a - jb)`` with ``a, b = 1 - 2c``, which needs adds only. Its parts
lie within plus or minus 2048.

The residual of pilot ``n`` is ``e'' = 2 L'(n) - L'(n-1) - L'(n+1)``, which is
``2 sqrt(2)`` times the residual of the specification, so

``64 sigma^2 / 2^(2 E0) = 16 S / (3 C)``,

with ``S`` the sum of ``|e''|^2`` over both antennas and ``C`` the number of
antenna residuals. Each part of ``e''`` (at most 8192 in magnitude) is cut to
an 11-bit mantissa and a shift of 0 to 3 before it is squared, so the two
squarers are 11 x 11 bits and below the multiplier budget's threshold. The
cut lowers a square by less than 0.2 %. ``16 S`` is divided by ``3 C`` in a
restoring divider, one quotient bit per cycle, 44 cycles. The exponent is
raised by ``s`` steps while the quotient needs more than 15 bits after a
shift by ``2 s``, and stops at 15.

The interpolated estimate in quarters, ``(4 - w) L'_lo + w L'_hi`` with
``w`` from 0 to 4, is multiplied by ``1/sqrt(2)`` as the sum
``2^-1 + 2^-3 + 2^-4 + 2^-6 + 2^-8 + 2^-14 + 2^-16`` (within 10^-6 of the
constant), with the rounding constant of the final shift added in the same
tree. The three adder levels and the shift each have their own stage.

.. list-table::
   :header-rows: 1

   * - Stage
     - Pass 1
     - Pass 2
   * - 1
     - round to ``E0``
     - round to ``E0`` (pilots) or ``E`` (data), data REs' ``y`` into the
       first queue
   * - 2
     - ``L'``
     - ``L'`` into the pilot registers, or pick the two pilots and ``w``
   * - 3
     - ``e''``
     - quarters ``(4 - w) L'_lo + w L'_hi``, antenna 0 then antenna 1
   * - 4 to 6
     - antenna 0 then 1: mantissa, square, align and add
     - three adder levels of the constant multiplication, one antenna per
       cycle in two lanes
   * - 7
     - accumulate
     - shift to ``E``, antenna 0 then 1, and the estimate into the second
       queue

The rounded values of a data RE enter the first queue as soon as stage 1
has them, and its estimate enters the second queue seven cycles later. Both
queues have eight entries and leave together. The subcarrier of the head
item is counted at the queue's output, because items leave in subcarrier
order and skip the DMRS at ``i = 1, 5, 9``. After an abort the first queue
may hold values whose estimates were flushed, so it is cleared once the
abort has gone quiet.

Aborts
------

When the job's context is aborted, the unit stops reading, lets the reads in
flight return, empties its pipeline and its queues, and keeps an item that the
control-stream stage has already been offered until it is taken. If a packet
is open, one abort item with the final flag closes it. Otherwise the packet
was never started, and since the job's PDCCH output has not finished, the
unit pulses ``pdc_none`` for the context once it has left the job. A job
offered for an aborted context is taken and ended at once. ``pdc_none`` also
covers an abort that arrives while no job of the context is in the unit.

The unit keeps, per context, whether the job still owes its final packet
(set at ``ctl_job_start`` for a job with a PDCCH flag, cleared when a final
last item or abort item is taken or ``pdc_none`` is sent) and the count of its
control-stream beats, two per RE item and one per abort item.

Resets
------

``rst_n`` and ``srst`` return the unit to idle and clear the queues, the
pipeline and the per-context state. ``pdc_buf_ready`` is low during a soft
reset and rises in the first cycle after it, and after the hardware reset it
rises one cycle after ``rst_n`` is released.

Storage and multipliers
-----------------------

The coarse synthesis step of ``make synth`` (``syn/synth.ys`` and
``scripts/synth_report.py``, run by hand without the flow) counts 3,096 bits
of storage in the unit: 648 in the sequence store (27 x 24), 776 in the two
item queues (8 x 49 and 8 x 48), 128 in two small constant tables of the
read order and 1,544 flip-flops, of which 807 are in the least-squares and
interpolation datapath and 459 in the noise unit. This was counted on the
unit alone, and a full ``make synth`` run was not made. The arrays are within
the 4,096 bits of the plan's control-channel estimation window. The unit has
two 11 x 11 multipliers, the squarers, and no multiplier of 12 bits or wider.

Verification
------------

``make test-pdcch`` builds ``tb_pdcch`` with the bound checker
``rfl_chest_pdcch_checker`` and runs ``dv/unit/pdcch/tests.txt``. The
testbench plays control (contexts, job starts, aborts at random times and
after a random number of REs), the buffers (PDCCH jobs in job order with
random block exponents from 0 to 13, a slot memory with a two-cycle read and
random grants), the sequence generator (a bit-serial Gold sequence from the
requested ``c_init``) and the control-stream stage (random ready, long
stalls). The slot words come from a channel of one to three paths with
noise at a random SNR. For every packet the testbench checks:

* the sequence request against ``c_init`` of the specification, the start
  bit and the word count,
* every item bit for bit against a fixed-point reference written from this
  page, and the item order, flags, tag, kind, symbol and exponent,
* ``h`` against the real-valued estimate of the interface specification
  within ``2^(E+1)`` per part, and the noise against the real-valued
  ``sigma^2`` within ``0.01 sqrt(sigma^2) + 2^(E+1)``, the specification's
  bounds with ``q = 0`` because the words are exact,
* that an aborted packet ends with exactly one abort item only when it had
  started, that no RE offered after the abort is sent, that ``pdc_none``
  comes exactly when no final could, and the beat counts,
* that reads stay inside the CORESET and slot, and that no read is in flight
  at ``pdc_buf_done``.

The noise tests also compare the real-valued estimate with the noise that
was added, on a flat channel. The checker asserts the stable handshakes,
the exponent range, one done per job, at most three reads in flight, that
neither queue overflows and the estimate queue never runs ahead of the values
queue, the pass-1 pilot spacing, the pass-2 data spacing, abort items only
for open packets and ``pdc_none`` only for aborted contexts that owe a final
packet.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus
   * - ``random_s1``, ``random_s2``
     - Random CORESETs and jobs at 24 and 51 RB, grants at 85 and 50 %
   * - ``edges_s1``, ``edges_s2``
     - CORESETs of the whole carrier, at both carrier edges and of one RB,
       at 106 and 24 RB
   * - ``noise_s1``, ``noise_s2``
     - Flat channel, SNR 0 to 30 and 25 to 45 dB
   * - ``abort_s1``, ``abort_s2``
     - Half of the jobs aborted
   * - ``backpressure_s1``
     - Control stream stalled for up to 3,000 cycles
   * - ``srst_s1``, ``rstn_s1``
     - Soft and hardware reset in mid-packet
   * - ``rate_s1``
     - 106-RB carrier, stream ready half of the time, grants always
   * - ``rate_s2``
     - 106-RB carrier, stream ready every second cycle (``+PACE=2``, the rate
       of the control stream), grants always

Results
~~~~~~~

``make test-pdcch`` runs the 13 lines of ``dv/unit/pdcch/tests.txt``, about
3 s of simulation in all when last run, after a build of several minutes
with two build jobs on a loaded machine. All of them pass.

.. list-table::
   :header-rows: 1

   * - Run
     - CORESET symbols
     - REs checked
     - Aborts (abort items, ends without a final)
     - Checks
   * - ``random_s1``
     - 128
     - 5,157
     - 0
     - 51,308
   * - ``random_s2``
     - 126
     - 17,496
     - 0
     - 190,366
   * - ``edges_s1``
     - 133
     - 31,959
     - 0
     - 313,162
   * - ``edges_s2``
     - 226
     - 14,247
     - 0
     - 140,696
   * - ``noise_s1``
     - 276
     - 14,067
     - 0
     - 139,492
   * - ``noise_s2``
     - 190
     - 18,360
     - 0
     - 180,837
   * - ``abort_s1``
     - 253
     - 12,385
     - 26 (18, 8)
     - 126,480
   * - ``abort_s2``
     - 268
     - 8,980
     - 27 (21, 6)
     - 113,943
   * - ``backpressure_s1``
     - 92
     - 5,706
     - 0
     - 385,107
   * - ``srst_s1``
     - 90
     - 4,280
     - 0
     - 42,595
   * - ``rstn_s1``
     - 57
     - 2,803
     - 0
     - 27,876
   * - ``rate_s1``
     - 81
     - 22,014
     - 0
     - 228,458
   * - ``rate_s2``
     - 81
     - 22,014
     - 0
     - 215,140

.. list-table::
   :header-rows: 1

   * - Figure (``make test-pdcch``)
     - Measured
   * - Largest error of ``h`` against the real-valued estimate, all runs
     - 1.21 LSB of the packet's exponent (bound 2)
   * - Largest error of ``sqrt(v)`` against the real-valued noise, all runs
     - 0.55 LSB (bound 2)
   * - Noise estimate over the noise added, flat channel, mean
     - 0.997 at 0 to 30 dB (``noise_s1``), 1.007 at 25 to 45 dB (``noise_s2``),
       where the words' own rounding adds to the noise
   * - Cycles from the job to its last RE per CORESET RB, stream ready half of
       the time, 106-RB carrier
     - 29.7 on average, 133 at most for the smallest CORESETs (``rate_s1``)
   * - The same with the stream taking one RE every second cycle
     - 27.4 on average, 129 at most (``rate_s2``)

These are deliberate test bugs. Each one-line fault below was applied to a
copy of the RTL, never to the product, and the copy was run against the 12
lines the test list had then. They were run on the RTL before pass 2 took
its two-lane datapath and were not run again since.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Fault
     - Failing runs
     - First
   * - Subcarrier 0 interpolated across a segment edge
     - 12 of 12
     - random_s1
   * - Divisor ``3 C`` formed as ``3 C + 1``
     - 12 of 12
     - random_s1
   * - Abort item sent also for a packet that had not started
     - 2 of 12
     - abort_s1
   * - ``pdc_none`` sent while a job of the context is in the unit
     - 2 of 12
     - abort_s1
   * - Packet exponent not capped at 15
     - 10 of 12
     - random_s1

Known limitations
-----------------

* The estimate is the linear interpolation of the raw least-squares
  estimates, as the specification defines it, with no smoothing across DMRS
  REs, so its noise is 0.5 to 0.625 times the noise per RE. A smoothing filter
  would lower it at the cost of a bias on frequency-selective channels.
* Pass 2 never reads two data REs in consecutive cycles. That matches the
  control stream, but a read port that refuses grants now costs more time:
  at 40 % grants (``edges_s2``) a CORESET RB takes 57 cycles on average.
* One job is in the unit at a time, so the pass 1 of the next CORESET symbol
  does not overlap the pass 2 of the previous one.
* The fixed-point reference of the unit test was written from this page by
  the author of the RTL. The real-valued bounds come from the interface
  specification alone.
