Channel estimation
==================

The channel estimation unit (``rfl_chest``) turns each PDSCH DMRS symbol into
pilot estimates for one or two layers, a 2 x 2 noise covariance per RB group
and two phase measurements for tracking. It then serves the RE stream to the
equalizer with four interpolated channel values for every RE. The rules that
decide the values are those of *Interface specification*, section "Receiver
processing". This page describes how the unit computes them, the number
formats between its parts and what its unit test measured.

The unit handles one DMRS job at a time and one RE stream, which run side by
side. A DMRS job reads its symbol back from the RE buffer, despreads the
pilots of the job's ports into the estimate set that the job names, measures
the phase slope on the way, and then runs a smoothing pass over those pilots
to form the noise covariance of each RB group. The RE stream reads estimates
from the set that each item names, which is never the set of the running DMRS
job.

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Function
   * - ``rfl_chest``
     - DMRS job control, block exponents, DMRS symbol and noise biases per
       job, estimate set port sharing
   * - ``rfl_chest_ls``
     - Allocation scan, sequence request, RE buffer reads, descrambling,
       OCC despreading of both ports and power-offset scaling
   * - ``rfl_chest_track``
     - Phase slope and phase against the previous DMRS symbol
   * - ``rfl_chest_smooth``
     - Walk over the allocated RBs, one or two filter requests per pilot,
       RB and group bookkeeping
   * - ``rfl_chest_noise``
     - Covariance sums per RB and group, noise bias, scaling, noise store
   * - ``rfl_chest_fir``
     - Pilot window, coefficient store and the multiplier bank, shared by
       smoothing and interpolation
   * - ``rfl_chest_interp``
     - RE stream: RB, window and group lookup per RE, filter requests, merge
       with the pass-through fields, set release
   * - ``rfl_chest_seg``
     - Segment edges, window start and tap count of one RB

Ports beyond the one-layer set
------------------------------

The unit's other ports are those of *Microarchitecture*, sections "Buffers to
channel estimation", "RE stream" and "Two layers".

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Width
     - Function
   * - ``ctl_nbias``
     - 128
     - NBIAS of coefficient set ``s`` in bits ``[s*16 +: 16]``. A DMRS job
       takes the biases of its three sets when it starts.
   * - ``che_eq_h2``, ``che_eq_h3``
     - 32
     - Layer 1 at rx 0 and rx 1, format and exponent of ``che_eq_h0``. Zero
       for a one-layer job and for end markers.
   * - ``che_eq_r00``, ``che_eq_r11``
     - 16
     - Diagonal noise terms, unsigned with bit 15 clear
   * - ``che_eq_r01``
     - 32
     - ``R01`` as ``{Q, I}``, two's complement, bits 1:0 of each part zero
   * - ``che_eq_nvar``
     - 16
     - ``(R00 + R11) / 2`` of the same word, truncated
   * - ``che_eq_nexp``
     - 6
     - Exponent of all four noise values
   * - ``che_eq_dsym``
     - 4
     - DMRS symbol whose estimate the RE uses
   * - ``che_trk_*``
     - 
     - Tracking measurements, see `Tracking measurements`_

Despreading
-----------

When a DMRS job is taken, the unit scans the allocation bitmap once (106
cycles) for its first and last RB while it forms ``c_init`` by shift and add.
It then asks the sequence generator for the bits from the first allocated RB
(``12*(CRB0 + r)`` for type 1, ``8*(CRB0 + r)`` for type 2) to the end of the
last one, and consumes four bits per pair, skipping the bits of unallocated
RBs in between.

For every pair it reads four words from the RE buffer (antenna 0 ``k'`` = 0
and 1, then antenna 1), one per granted cycle. Both descrambled words of an
antenna are kept, and their sum and difference are formed with adders only:
the sum is the pilot of an even port, the difference that of an odd port.
When both layers' ports are in one CDM group, one read of the pair gives both
pilots. When they are in two CDM groups, the pair is read a second time at the
second port's subcarriers, so a pair takes eight reads. The value ``S = sum of
w_f conj(r) y * sqrt(2)`` is scaled by ``K/4``, rounded and saturated to 12
bits, where ``K`` removes the DMRS power offset. Each of the four values of
a pair (two layers, I and Q) is multiplied by ``256 K`` in its own narrow
multiplier (15 by 10 bits), and the rounding half is added in the next stage:

.. list-table::
   :header-rows: 1

   * - CDM groups without data ``n``
     - ``256 K``
     - Block exponent of the pilots
   * - 1
     - 181 (``1/sqrt(2)``)
     - ``exp + 1``
   * - 2
     - 256
     - ``exp``
   * - 3
     - 209 (``sqrt(2/3)``)
     - ``exp``

Here ``exp`` is the RE buffer exponent of the antenna. A stored pilot word
``m`` (12-bit I and Q) with block exponent ``p`` therefore stands for
``m * 2^p = h / sqrt(n)``, the PDSCH channel at the pilot in FFT units. Both
constants are within 1.1e-4 of their exact values. The unit keeps one block
exponent per set and antenna, which serves both layers.

Pilot ``j`` of layer ``l`` at rx ``a`` is written to set word
``(a*2 + l)*318 + j``. With two layers in one CDM group an antenna's two
pilots are written in consecutive cycles, layer 0 first. The next pair's
first write is at least two cycles later, so the set's one port is never
asked twice.

Filter bank
-----------

Smoothing and interpolation share one filter engine. A request names the set,
the first pilot ``s`` of the window, the number of taps (the window clipped to
the segment), the coefficient row and whether the set holds one layer or two.
The engine keeps a window of eight pilots in registers, indexed by pilot
number modulo 8, each entry holding the four values rx 0 and rx 1 of layers 0
and 1. A new request that starts at or after the previous one keeps the pilots
already loaded, so only the pilots that enter the window are read (two set
reads per pilot for one layer, four for two). A request with an earlier start,
another set or another layer count reloads the window, and so does one whose
set was released or taken by a DMRS job since the window was loaded. The last
rule matters because the buffers can release a set without passing it through
the RE stream (an aborted DMRS job, a DMRS symbol that no data symbol uses).

Each cycle one tap is issued to eight multipliers, one per lane (layer, rx,
I or Q), with the coefficient from the coefficient store as the shared
operand. These are the unit's only multipliers with both operands 12 bits or
wider: eight, of 15 by 12 bits. The products are registered and accumulated,
and the sum starts from the rounding half of the result's shift, so one more
stage shifts and saturates it.

.. list-table:: Result formats
   :header-rows: 1

   * - Result
     - Format
   * - Interpolated channel ``h0`` to ``h3``
     - ``round(acc * 2^-(10 + d))`` saturated to 16 bits, with
       ``hexp = p_max - 2``, ``p_max`` the larger block exponent of the two
       antennas and ``d = p_max - p`` for the antenna
   * - Residual of a pilot
     - ``round(acc * 2^-8)`` saturated to 16 bits, in 1/16 pilot LSB

``acc`` is the sum of the coefficient (shifted to 12 fraction bits) times the
pilot words, so ``h * 2^hexp`` is the interpolated PDSCH channel within half
an output LSB. For the smoothing pass the coefficient at the pilot's own tap
has 1.0 subtracted, so the same sum is the residual ``e = hs - h`` of each of
the four values.

A smoothing request's residuals are fed back into the bank as one covariance
operation per layer, which takes priority over taps. With ``a + jb`` the
residual at rx 0 and ``c + jd`` at rx 1, its eight lanes form ``a^2``,
``b^2``, ``c^2``, ``d^2``, ``ac``, ``bd``, ``bc`` and ``ad``, and the next
stage sums them into ``|e0|^2``, ``|e1|^2`` and ``e0 conj(e1)``. The four
residuals are cut to the 12-bit operands with one right shift of 0 to 4,
chosen from the largest of them, and the sums are shifted back by twice that,
so a residual keeps 11 significant bits whatever its size. This matters at
high SNR, where a residual is often below one pilot LSB. The sums keep eight
fraction bits of a pilot LSB squared and are aligned to ``p_max`` by
shifting right by ``2 d0``, ``2 d1`` and ``d0 + d1``.

Smoothing and noise covariance
------------------------------

The smoothing pass walks the allocated RBs and issues one request per pilot,
evaluated at the pilot's own subcarrier, with the RB's window and set. When
the two layers' ports are in two CDM groups their pilots sit at different
subcarriers and take different coefficient rows, so each pilot then gets one
request per layer.

The noise unit collects the covariance terms of one RB, which all share one
bias ``b`` (NBIAS of the set that smoothed the RB). It multiplies the RB's
four sums by ``b``, two bits per cycle in eight cycles, and adds them into the
sums of the RB's group. Three times each sum is kept beside it, so each cycle
adds one selected multiple (0, 1, 2 or 3 times the shifted sum) with a
two-input adder, which keeps the 55-bit sums within one cycle at 460.8 MHz. The smoothing pass keeps at most two RBs between its
first request and the end of their multiplication, and it starts a new group
only once every closed group has been scaled and written. A group closed by
the walk therefore always finds the scaling step idle and moves into it
directly, and the last group of a pass waits for it, so no sum is
overwritten and no queue is needed. The last group may meet one group still
being scaled, because a pass aborted just after a group boundary leaves that
group's push behind an incomplete RB that only the final close completes. A closed group is scaled in 18
cycles:

#. multiply by ``n``, the CDM field, since the pilots are stored as
   ``h / sqrt(n)``,
#. shift all four terms so that the larger of ``R00`` and ``R11`` has 16
   significant bits,
#. multiply by a 12-bit reciprocal of the group's pilot count ``P * nrb``
   from a 32-entry table, bit by bit, and halve for two layers,
#. keep 15 bits of the diagonal terms and round ``R01`` to 14 bits with an
   LSB of four diagonal LSBs, and form the common exponent.

The result is ``R = n * mean of b e e^H`` over the group's pilots and layers,
the definition of the specification.

The noise store holds one 64-bit word per set and group, 106 words in all
(53 groups of 2 RBs cover 106 RBs):

.. list-table:: Noise word
   :header-rows: 1

   * - Bits
     - Field
   * - 63:58
     - Exponent ``nexp``, two's complement
   * - 57:43
     - ``R00`` mantissa, 15 bits
   * - 42:28
     - ``R11`` mantissa, 15 bits
   * - 27:14
     - ``Re R01 / 4``, 14 bits two's complement
   * - 13:0
     - ``Im R01 / 4``, 14 bits two's complement

Each value is its mantissa times ``2^nexp`` in FFT units squared, and the
larger diagonal mantissa has bit 14 set. A group whose larger diagonal term
is above ``32767 * 2^31`` reads as ``R00 = R11 = 32767`` and ``R01 = 0`` at
exponent 31. A group below ``2^-18``, or all zero, reads as zero. A residual
beyond 2047 pilot LSBs is saturated before its products are formed.

RE stream
---------

An RE item is taken when the pass-through FIFO (four items) has room. Its
subcarrier goes through a seven-stage lookup: RB and position by a bit-serial
division of ``k/4`` by three, segment flags from the two neighbours on each
side and the PRG phase, pilot count below the RB by a population count of the
allocation, and RB group by multiplication with ``ceil(2^11/G)``. The noise
store is read as the item enters the issue stage, and its read data stays
there until the item leaves, so the noise word is not carried through the
lookup. The result shifts and ``hexp`` are formed in the same step from the
block exponents of the item's set, which do not change while the stream uses
the set. One filter request then gives all four channel values.

The output register joins the pass-through fields (kind, abort, last, context,
symbol, subcarrier, ``y0``, ``y1`` and their exponents) with the estimate, the
unpacked noise word and the DMRS symbol of the item's set, in stream order.
End markers pass through with zero estimates. ``che_set_free`` pulses once
the last filter request of an item flagged ``buf_re_set_last`` has read its
pilots, or when an end marker with that flag reaches the filter stage and no
request of the stream is still reading.

The bank takes a smoothing request whenever one is waiting, so a DMRS symbol's
estimate is ready as early as possible. The interpolator takes every request
slot that the smoothing pass leaves, at RB steps of the walk and while the
pass waits for its noise sums, and its window survives the pass.

Tracking measurements
---------------------

While a DMRS symbol is despread, every pilot written to the estimate set is
also cut to 10 bits per part (its two LSBs dropped) and measured. Both results
are complex sums over the antennas and the layers in use, with each antenna's
terms aligned to the larger block exponent.

* The phase slope is ``sum of h(k) conj(h(k+12))`` over pairs of pilots of
  one port one RB apart in one segment, so it never crosses a PRG boundary or
  an allocation gap. The earlier pilot of a pair is 3 pilots back for type 1
  and 2 for type 2, so the unit keeps the last three pilots of each antenna
  and layer, and a count of the pilots seen since the segment began.
* The phase difference is ``sum over chunks c of S_d(c) conj(S_p(c))``, where
  ``S(c)`` is the sum of a symbol's rotated pilots in chunk ``c`` (carrier RBs
  ``8c`` to ``8c + 7``), ``d`` this DMRS symbol and ``p`` the job's DMRS
  symbol just before it.

Each pilot of the phase difference is first rotated by
``-2 pi D (k - 6 NRB) / (256 N)``, where ``k`` is the subcarrier at the
middle of its CDM pair and ``D`` the window timing of its symbol less that of
the job's first DMRS symbol, in 1/256 sample pairs. Two DMRS symbols of a job
are then turned against each other by the timing difference of their
windows, every slip between them included, so a slip or drift between them
leaves no phase ramp in their product and the chunks no longer weight a ramp
by their power. At the start of a DMRS job the unit asks tracking for the
window timing of the symbol's record (``che_trk_rec_req``) and takes it from
``trk_che_rec_window`` in the cycle after the grant. A measurement that finds
no earlier symbol of its job in the summary keeps that word as the base and
turns its pilots by zero, and a later one turns them by its word less the
base, a 16-bit difference. Despreading carries each pilot's RB and pair
(``che_ls_trk_place``, 9 bits) in place of the chunk number, so the rotator
knows ``k`` also across allocation gaps.

The rotator (``rfl_chest_rotate``) takes eight stages after the pilot's
first register. The first multiplies ``D`` by an index of the pilot's place
in one 16 by 11 bit multiplier, alone in its stage. The second forms the
angle in ``2^-14`` turns with one add and takes the nearest quarter turn by
swaps and ones' complements. Five stages run ten CORDIC iterations, two
each, and the last rounds each part to 11 bits. The phase difference and the
chunk sums therefore run 8 cycles behind the slope, and a measurement closes
15 cycles after the despreading ends instead of 7.

The rotated pilot is 0.823 times the cut pilot (half the CORDIC gain), the
same for every pilot, so only the products' scale changes. By calculation
the ten iterations leave at most 0.003 rad of the angle, and the rounding
to 11 bits adds up to 0.006 rad for a pilot of 100 LSBs. With eight
iterations the residual at a zero angle is a steady 0.007 rad, which a small
timing difference would turn into a bias. The slope takes the plain pilots,
since a rotation would move it by the timing difference.

The rotation costs 470 flip-flops and no multiplier with both operands 12
bits or wider (coarse step of ``make synth`` on the whole block, 6,445
flip-flops in the chest's folder before and 6,915 after). Counted from the
RTL, 375 of these are the rotator's stages, 41 the latched record, grid and
index, 40 the wider place tags of despreading and 14 the phase path's own
valid and widened registers, now separate from the slope's.

The previous symbol's chunk sums are kept as a summary of 14 rows of 83 bits
(one 10-bit mantissa per value and part and a shift per row), 1,162 bits, so
the estimate set of the earlier symbol may be freed. Each row is replaced by
the current symbol's sums once its last pilot has used it. The phase
difference is given only when the summary belongs to the same job (context,
frame, slot, layers and ports) and to the DMRS symbol just before this one in
the job's DMRS mask. It is never formed across jobs, and an aborted DMRS job
leaves no summary.

The chunk summary costs accuracy against the per-pilot sum ``sum of
h'_d(n) conj(h'_p(n))``. For a channel that is static apart from a common
phase, both give that phase exactly, and with the rotation this also holds
under a timing change that the window timings hold. A channel that changes
across a chunk lowers its sum, so the chunks are weighted differently from
the pilots. The unit test reports the angle between the two under its own
channel (independent phase per PRG and layer, up to two samples of timing
offset per DMRS symbol, which its window timings hold exactly), see the
measured table, and the ``track_timing`` and ``track_slips`` tests hold the
measurement to the per-pilot sum.

The carrier phase of the two symbols is not removed here. Tracking rotates
``che_trk_dphase`` by the carrier phase difference of the two symbols.

.. list-table:: Tracking ports
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Width
     - Function
   * - ``che_trk_valid``
     - 1
     - One pulse per DMRS symbol whose despreading ended without an abort,
       about 19 cycles after the despreading ends
   * - ``che_trk_ctx``, ``che_trk_sym``
     - 1, 4
     - Context and DMRS symbol of the measurement
   * - ``che_trk_slope``
     - 32
     - Phase slope, ``{Q[15:0], I[15:0]}``
   * - ``che_trk_dphase_valid``
     - 1
     - Pulses with ``che_trk_valid`` when ``che_trk_dphase`` holds a phase
       difference
   * - ``che_trk_dphase``
     - 32
     - Phase difference, ``{Q[15:0], I[15:0]}``, zero when not valid
   * - ``che_trk_dsym_prev``
     - 4
     - The earlier DMRS symbol of the phase difference
   * - ``che_trk_rec_req``
     - 1
     - Asks for the window timing, from the job's start until the grant
   * - ``che_trk_rec_ctx``, ``che_trk_rec_sym``
     - 1, 4
     - Context and symbol of the record
   * - ``trk_che_rec_gnt``, ``trk_che_rec_window``
     - 1, 16
     - Grant, and the record's window timing in the cycle after it

Both results are scaled by a power of two chosen for each measurement, the
same for I and Q, so that the larger of ``|I|`` and ``|Q|`` lies in
``[2^14, 2^15)``. Their angle is exact to the rounding of the 16-bit parts,
and their magnitude carries no meaning. A zero sum reads as zero.

Throughput
----------

A one-layer RE takes one tap cycle per filter tap (8 for type 1, 6 for type
2) and a two-layer RE the same, since the bank forms all four values at once.
Only the window loads and the smoothing passes add to that. A smoothing pass
takes about 10 bank cycles per pilot for two layers in one CDM group (8 taps
and 2 covariance operations) and 18 for two CDM groups.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Bits
   * - Coefficient store, 768 x 12, one-port RAM
     - 9,216
   * - Noise store, 106 x 64, one read and one write port
     - 6,784
   * - Tracking summary, 14 x 83 registers
     - 1,162
   * - Pilot window, 8 x 96
     - 768
   * - Pass-through FIFO 4 x 75, estimate FIFO 2 x 128, metadata FIFO 2 x 75
     - 706
   * - Tracking chunk sums 8 x 15, previous pilots 12 x 20 and pilot counts
       4 x 2
     - 368

The estimate sets themselves are RAMs of the buffers unit. Together with the
noise store they take 61,056 + 6,784 = 67,840 bits.

The coarse netlist of the unit alone (the coarse synthesis step of ``make
synth`` applied to ``rfl_chest``) holds 19,620 bits in arrays and 4,937
flip-flops, 24,557 bits in all. The slope's lag of one RB accounts for 160
bits of pilot history in the arrays and 9 of the flip-flops. The unit held
25,776 bits (19,926 and 5,850) before four changes that keep its throughput and function. The closed-group
queue (2 x 233) was removed, since the scaling step now takes a closed group
directly. The filter bank forms the covariance terms in the stage of their
sum and starts each sum from the rounding half, which removes two register
stages. The noise word is read as late as the issue stage instead of being
carried through four stages, and the despreading scales by ``K`` in a narrow
multiplier instead of three stages of partial sums. The tracking path gained
one register stage of 98 bits for timing.

Register port
-------------

A coefficient write (``ctl_wcoef_we``) is stored one cycle later. A read
(``ctl_wcoef_re``) is answered with ``che_wcoef_rvalid`` three cycles after
the request. Either access takes the coefficient store for one cycle, in which
no tap is issued. Only the hardware reset clears this port, so that you can
use it during a soft reset, and the soft reset keeps the coefficients.

Abort and reset
---------------

A job whose context is aborted before its allocation scan ends asks for no
sequence. When ``ctl_ctx_abort`` rises later, the despreading stops issuing
reads, takes the words of the sequence request that are still due and waits
for its reads to return, and the smoothing pass stops issuing requests. The
noise unit closes the RB it was collecting and the open group. ``che_buf_done``
then pulses. A job aborted during its despreading gives no tracking
measurement. A soft reset returns every part to idle and empties the tracking
summary. Neither input port takes a transfer while ``srst`` is high.

Verification
------------

The unit test (``make test-chest``, testbench ``dv/unit/chest/tb_chest.sv``)
models the RE buffer with its two-cycle read port and random grant gaps, a
serial Gold generator for the sequence requests, the two estimate set RAMs,
the coefficient register port, the RE stream with random gaps and the
equalizer with random backpressure. The channel is random per PRG and layer
(amplitude, phase and slope), so that a filter that takes a pilot across a
boundary fails. The DMRS REs carry the ports in use, superposed where they
share REs, and noise that can have another power and a complex correlation on
antenna 1. Every DMRS symbol adds its own common phase and timing offset.

Expected values come from a model in real arithmetic written from the
specification:

* every sequence request (``c_init``, start bit, word count),
* every stored pilot of each layer against the despread model pilot divided
  by ``sqrt(n)``, within 0.5 LSB plus 2.5e-4 of the value, and the number of
  estimate writes,
* every interpolated ``h0`` to ``h3`` against the filter on the model pilots
  (bound: 0.76 pilot LSB times the sum of the absolute taps, plus half an
  output LSB) and against the filter on the stored pilots (half an output
  LSB), exactly for the identity sets, and zero layer 1 values for one layer,
* every ``R00``, ``R11``, ``Re R01`` and ``Im R01`` against ``n * mean of b e
  e^H`` from the model pilots and from the stored pilots, with bounds for the
  pilot rounding, the residual's rounding to 1/16 LSB and cut to its
  operand, the alignment and 1e-3 of the larger diagonal term, ``che_eq_nvar`` against ``(R00 + R11) / 2`` of the same
  word, and the saturated word above the range,
* the DMRS symbol of every RE,
* the angle of every phase slope and phase difference against the reference
  sums from the stored pilots, within a bound for the 10-bit cut (a
  measurement whose bound exceeds half its magnitude is counted as skipped),
  the scaling of both, the presence of a phase difference for every DMRS
  symbol but a job's first, and its earlier symbol,
* every pass-through field, end markers, set releases (one per last item,
  never early) and ownership of the set RAMs (no write outside the DMRS job,
  no read of a released set),
* coefficient writes and read-back, including reads in the middle of traffic,
  a write during a soft reset and a read in the first cycle after each reset,
* in the single-set tests, the number of estimate reads of the interpolator,
  which must be two per pilot and layer that enters the window (a window that
  starts below the previous one, or beyond what is loaded, loads in full).

Concurrent assertions in ``rfl_chest_checker`` cover the stream handshakes,
the read return timing, one user per set port, no RE for a set being written,
no transfer during a soft reset, the internal FIFOs, the despreading's second
write, the RB collection, the credits of the smoothing pass, the pending
covariance operations and the coefficient port timing.

.. list-table:: Tests (``dv/unit/chest/tests.txt``)
   :header-rows: 1

   * - Tests
     - Scenario
   * - ``smoke``, ``random_*``, ``two_random_*``
     - random jobs (types, layers, ports, CDM, PRG, RB groups, allocations,
       exponents of both antennas), with and without gaps and backpressure,
       several noise levels
   * - ``type1_*``, ``type2_*``, ``two_same_*``, ``two_diff_*``,
       ``two_t1_cdm1_*``
     - each DMRS type with ``n`` = 1, 2 (type 1) and 1, 2, 3 (type 2), one
       layer, and two layers with both ports in one CDM group or in two
   * - ``prg2_*``, ``prg4_*``, ``wide_*``, ``edges_*``, ``two_prg*``,
       ``two_wide_*``, ``two_edges_*``
     - allocation gaps with each PRG size, single-RB and two-RB segments,
       allocations touching both carrier edges
   * - ``color_*``
     - noise with another power and a correlation on antenna 1, one and two
       layers, high and low noise
   * - ``coef_random``, ``hot``, ``saturate``, ``two_hot``, ``two_saturate``
     - small random taps, near full-scale inputs, taps that saturate the
       output (noise checks are skipped where a residual saturates)
   * - ``abort_*``, ``two_abort_*``, ``abort_unused_*``
     - DMRS jobs aborted during the scan, the despreading or the smoothing,
       and RE streams cut by an abort marker, often just after the first RE
       of an RB
   * - ``one_set_*``, ``two_one_set_*``
     - every job on one estimate set, small and large allocations, with the
       read count check
   * - ``flush_*``
     - every job on one set, half of them with a DMRS symbol that no data
       symbol uses, which the buffers release without the RE stream
   * - ``small_residual_*``
     - small channel and little noise, one-RB segments, so that most
       residuals are below a few pilot LSBs
   * - ``track_*``
     - jobs with two or three DMRS symbols (in three, the first serves no
       data symbol), both types, one and two layers, PRG sizes
   * - ``track_timing_*``
     - the same with 2 RB PRGs of independent power and phase, little
       noise, and 15 and 30 kHz. Every phase difference must lie within 0.01
       rad plus five times the RMS angle of the pilots' roundings of the true
       phase change at the carrier centre, and within the same bound of the
       per-pilot sum of the specification on the stored pilots. With the
       rotation removed (its timing input held at zero on a copy of the RTL
       in which it still took the timing records) both tests failed, by up
       to 2.79 and 3.07 rad
   * - ``track_slips_*``
     - the same checks with the later DMRS symbols of a job moved by up to
       four whole slips and a quarter sample of drift from the one before,
       and the window timings on a random 16-bit base, so that their
       differences also wrap
   * - ``srst_*``, ``rst_*``, ``two_srst_*``, ``two_rst_*``
     - soft and hardware reset in the middle of traffic, then new jobs
   * - ``throughput``
     - three full 106-RB jobs, each a DMRS symbol and two symbols of 1272
       REs without stalls, so that two smoothing passes run beside the
       stream, for each type with one layer and with two layers in one and
       in two CDM groups

The flush tests fail on the unit as it was before the pilot window was
flushed on a DMRS job's take: the next job on the set reused the stale pilots
for its smoothing pass and its REs. The ``small_residual`` tests, and the
covariance checks of most random tests, fail on the unit as it was when a
residual was rounded to a whole pilot LSB before its products, with terms
off by 1 to 3 % of their value (``small_residual_s80``: ``R00`` 3.32e8
against 3.22e8 from the stored pilots, bound 5.2e6).

.. list-table:: Measured (``make test-chest``, ``throughput_s26``)
   :header-rows: 1

   * - Figure
     - Type 1
     - Type 2
     - Target
   * - Cycles per RE, 106 RBs, two smoothing passes per 7,632 REs, one layer
     - 8.85
     - 7.21
     - 13 or fewer
   * - The same, two layers in one CDM group
     - 9.58
     - 7.96
     - 13 or fewer
   * - The same, two layers in two CDM groups
     - 10.27
     - 7.82
     - 13 or fewer
   * - Cycles from a DMRS job taken to ``che_buf_done``, 106 RBs, beside a
       stream, one layer
     - 4,310
     - 3,702
     - none set (the plan allows 0.15 of a 32,880-cycle symbol)
   * - The same, two layers in one CDM group
     - 5,167
     - 5,274
     - none set
   * - The same, two layers in two CDM groups
     - 9,081
     - 5,272
     - none set

.. list-table:: Measured (``make test-chest``, ``track_*``)
   :header-rows: 1

   * - Test
     - Phase differences checked (skipped)
     - Chunk sums against the exact per-pilot sum, mean and largest angle
     - Largest distance from the true phase change
   * - ``track_two_s66``
     - 20 (0)
     - 0.0048 rad, 0.0162 rad
     -
   * - ``track_three_s67``
     - 31 (0)
     - 0.0041 rad, 0.0147 rad
     -
   * - ``track_three_groups_s68``
     - 25 (0)
     - 0.0052 rad, 0.0244 rad
     -
   * - ``track_wide_s69``
     - 30 (0)
     - 0.0041 rad, 0.0179 rad
     -
   * - ``track_type2_s70``
     - 33 (0)
     - 0.0060 rad, 0.0445 rad
     -
   * - ``track_timing_s71``
     - 20 (0)
     - 0.0038 rad, 0.0079 rad
     - 0.0084 rad (bound at least 0.0100)
   * - ``track_timing_two_mu1_s72``
     - 31 (0)
     - 0.0042 rad, 0.0131 rad
     - 0.0143 rad (bound at least 0.0100)

The reference of the phase difference cuts and rotates each pilot as the
rotator does, bit for bit, so its error bound holds only the chunk summary's
mantissas and the alignment of the terms. The exact per-pilot sum rotates the
stored pilots in real arithmetic. Before the rotation the same five
``track_*`` tests gave a mean of 0.013 to 0.121 rad and a largest angle of
0.049 to 0.570 rad against the unrotated per-pilot sum.

Every run also prints the mean ratio of the block's ``R00`` and ``R11`` to
those from the model pilots before their rounding to 12 bits:
0.9988 over 8,764 values in ``small_residual_s80`` (``make test-chest``).

The whole test list takes about 2 minutes of processor time. The unit's coarse
netlist (the ``make synth`` flow applied to ``rfl_chest`` alone) has 8
multipliers with both operands 12 bits or wider (the bank, 15 by 12 bits), 4
of 10 by 10 bits and 4 of 11 by 10 bits for tracking, one of 16 by 11 bits for
the rotator's angle, 4 of 15 by 10 bits for ``K`` and one of 7 by
11 bits for the group index, with the storage given under Storage. The plan
gave the
unit 6 multipliers. The bank needs 8 to form both layers of a tap in one
cycle, because 4 would take 16 cycles per RE for type 1 and 6 would take 12
cycles per RE before any smoothing pass.

Limitations
-----------

* The interpolator gets bank cycles during a smoothing pass only where the
  pass leaves them, so the RE stream slows for the length of a pass, up to
  about 6,000 cycles (type 1, two CDM groups). The measured cycles per RE
  include these passes.
* A DMRS symbol whose smoothing pass overlaps the stream takes longer than a
  pass on an idle bank, since a request taken in a gap of the pass holds the
  bank for its taps.
* Rewriting a coefficient set while a job uses it changes that job's values.
  The test writes coefficients only between runs.
* A pilot word keeps 12 bits per part with its LSB at the RE buffer
  exponent (one above it for CDM 1), which a despread sum of two full-scale
  REs needs. Its rounding error is at most ``2^exp`` for CDM 1 and half of
  that otherwise. For a symbol whose exponent is above zero this is at most
  1.07 times the FFT rounding step ``q`` of the specification, because the
  FFT then keeps the symbol's peak at 256 LSBs or more and its error within
  16 LSBs.
  When that peak sits low in its mantissa range, the pilot's rounding is as
  large as the FFT's own rounding of the two REs.
* Rows that extrapolate beyond the last pilot of an edge RB pass every pilot
  error on with a larger gain than interior rows. For the sets that the
  testbench's firmware writes, the sum of the squared taps of rows 8 to 11
  of the type 2 short right set is 1.4 to 3.4, against 0.3 (type 1) and 0.4
  (type 2) for every row of the interior sets. The estimate there stays the filter of the stored
  pilots, within half an output LSB, but it lies further from the filter of
  exact pilots. Where the two layers' channels are nearly parallel, the
  unbiased ``x`` of the weaker layer moves with this error, in
  ``layers_overrun`` (``make test-top``) by 0.15 to 0.3 at a model SINR near 1 and by up to 3.9
  near 0.01.
* The PDCCH DMRS of a CORESET is estimated by ``rfl_chest_pdcch``, described
  in *PDCCH estimation*.
