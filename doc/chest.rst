Channel estimation
==================

The channel estimation unit (``rfl_chest``) turns each PDSCH DMRS symbol into
pilot estimates and a noise variance per RB group, and then serves the RE
stream to the equalizer with an interpolated channel for every RE. The rules
that decide the values are those of *Interface specification*, section
"Receiver processing". This page describes how the unit computes them, the
number formats between its parts and what its unit test measured.

The unit handles one DMRS job at a time and one RE stream, which run side by
side. A DMRS job reads its symbol back from the RE buffer, despreads the
pilots of the job's first port into the estimate set that the job names, and
then runs a smoothing pass over those pilots to form the noise variance of
each RB group. The RE stream reads estimates from the set that each item
names, which is never the set of the running DMRS job.

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Function
   * - ``rfl_chest``
     - DMRS job control, block exponents per set, estimate set port sharing
   * - ``rfl_chest_ls``
     - Allocation scan, sequence request, RE buffer reads, descrambling,
       OCC despreading and power-offset scaling
   * - ``rfl_chest_smooth``
     - Walk over the allocated RBs, one filter request per pilot, group
       bookkeeping
   * - ``rfl_chest_noise``
     - Residual power per RB group, mean and bias, noise store
   * - ``rfl_chest_fir``
     - Pilot window, coefficient store, multiplier bank and result scaling,
       shared by smoothing and interpolation
   * - ``rfl_chest_interp``
     - RE stream: RB, window and group lookup per RE, filter requests, merge
       with the pass-through fields, set release
   * - ``rfl_chest_seg``
     - Segment edges, window start and tap count of one RB

Despreading
-----------

When a DMRS job is taken, the unit scans the allocation bitmap once (106
cycles) for its first and last RB while it forms ``c_init`` by shift and add.
It then asks the sequence generator for the bits from the first allocated RB
(``12*(CRB0 + r)`` for type 1, ``8*(CRB0 + r)`` for type 2) to the end of the
last one, and consumes four bits per pair, skipping the bits of unallocated RBs
in between.

For every pair of the port it reads four words from the RE buffer (antenna 0
``k'`` = 0 and 1, then antenna 1), one per granted cycle. Descrambling and the
OCC sum use adders only. The sum ``S = sum of w_f conj(r) y * sqrt(2)`` is
scaled by ``K/4``, rounded and saturated to 12 bits, where ``K`` removes the
DMRS power offset:

.. list-table::
   :header-rows: 1

   * - CDM groups without data ``n``
     - ``K`` (shift and add)
     - Block exponent of the pilots
   * - 1
     - ``2^-1 + 2^-3 + 2^-4 + 2^-6 + 2^-8`` (``1/sqrt(2)``)
     - ``exp + 1``
   * - 2
     - 1
     - ``exp``
   * - 3
     - ``2^-1 + 2^-2 + 2^-4 + 2^-8`` (``sqrt(2/3)``)
     - ``exp``

Here ``exp`` is the RE buffer exponent of the antenna. A stored pilot word
``m`` (12-bit I and Q) with block exponent ``p`` therefore stands for
``m * 2^p = h / sqrt(n)``, the PDSCH channel at the pilot in FFT units. Both
constants are within 1.1e-4 of their exact values. The unit keeps one block
exponent per set and antenna. Both ports of a job come from the same symbol and
power offset, so that exponent serves the second port too.

Filter bank
-----------

Smoothing and interpolation share one filter engine. A request names the set,
the first pilot ``s`` of the window, the number of taps (the window clipped to
the segment) and the coefficient row. The engine keeps a window of eight
pilots per antenna in registers, indexed by pilot number modulo 8. A new
request that starts at or after the previous one keeps the pilots already
loaded, so only the pilots that enter the window are read (two one-port RAM
reads per pilot). A request with an earlier start, another set, or a set that
was released since, reloads the window.

Each cycle one tap is issued to four multipliers (antenna 0 and 1, I and Q),
with the coefficient read from the coefficient store. These are the unit's
only multipliers with both operands 12 bits or wider: four, of 15 by 12 bits.
The products are registered, accumulated, and scaled in two more stages.

.. list-table:: Result formats
   :header-rows: 1

   * - Result
     - Format
   * - Interpolated channel ``h0``, ``h1``
     - ``round(acc * 2^-(10 + d))`` saturated to 16 bits, with
       ``hexp = p_max - 2``, ``p_max`` the larger block exponent of the two
       antennas and ``d = p_max - p`` for the antenna
   * - Residual of a pilot
     - ``round(acc * 2^-12)`` saturated to 12 bits, in pilot LSBs

``acc`` is the sum of the coefficient (shifted to 12 fraction bits) times the
pilot words, so ``h * 2^hexp`` is the interpolated PDSCH channel within half an
output LSB. For the smoothing pass the coefficient at the pilot's own tap has
1.0 subtracted, so the same sum is the residual ``e = hs - h``. The residual is
fed back into the bank as one more operation, whose four products are its
squares.

Noise variance
--------------

The squares of both antennas are aligned to ``p_max`` (shifted down by
``2d``) and summed per RB group. When a group closes, the noise unit forms

``nvar = bias * n * S / (2 * P * nrb) * 2^(2 p_max)``

one bit per cycle (about 38 cycles per group): ``S`` normalized to 16 bits,
times a 12-bit reciprocal of ``P * nrb`` from a 32-entry table, times
NOISE_BIAS, normalized again. ``n`` restores the power offset, so the
residual power is that of the despread pilots. The smoothing pass holds back
the first pilot of a new group while two groups wait for the noise unit.

The noise store holds one word per set and group (2 x 64 words of 21 bits):
a 15-bit mantissa, normalized so that its bit 14 is set, and a 6-bit two's
complement exponent. ``che_eq_nvar`` carries the mantissa with bit 15 clear,
``che_eq_nexp`` the exponent, and ``nvar * 2^nexp`` is the noise variance per
RE in FFT units squared. A value above ``32767 * 2^31`` saturates there, and
zero, or a value below ``2^-18``, reads as mantissa and exponent zero. A residual beyond 2047 pilot LSBs is
saturated before it is squared.

The store is sized for one layer. The two-layer equalizer needs the 2 x 2
covariance (two powers and one complex cross term), which widens each word to
four mantissas with one exponent, within the plan's budget for both sets.

RE stream
---------

An RE item is taken when the pass-through FIFO (four items) has room. Its
subcarrier goes through a seven-stage lookup: RB and position by a bit-serial
division of ``k/4`` by three, segment flags from the two neighbours on each
side and the PRG phase, pilot count below the RB by a population count of the
allocation, RB group by multiplication with ``ceil(2^11/G)``, and a read of
the noise store. The filter request then goes to the bank. Smoothing requests
have priority, so the interpolator waits while a smoothing pass runs.

The output register joins the pass-through fields (kind, abort, last, context,
symbol, subcarrier, ``y0``, ``y1`` and their exponents) with the estimate and
the noise word in stream order. End markers pass through with zero estimates.
``che_set_free`` pulses once the last filter request of an item flagged
``buf_re_set_last`` has read its pilots, or when an end marker with that flag
reaches the filter stage and no request of the stream is still reading.

.. list-table:: Storage
   :header-rows: 1

   * - Store
     - Bits
   * - Coefficient store, 768 x 12, one-port RAM
     - 9,216
   * - Noise store, 128 x 21, one read and one write port
     - 2,688
   * - Pilot window, 2 x 8 x 24
     - 384
   * - Pass-through FIFO 4 x 75, estimate and metadata FIFOs 2 x 64 and
       2 x 27, group FIFO 2 x 43
     - 568

The estimate sets themselves are RAMs of the buffers unit.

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
sequence. When ``ctl_ctx_abort`` rises later, the despreading stops
issuing reads, takes the words of the sequence request that are still due and
waits for its reads to return, and the smoothing pass stops issuing requests
and closes its open group. ``che_buf_done`` then pulses. A soft reset returns
every part to idle. Neither port takes a transfer while ``srst`` is high.

Verification
------------

The unit test (``make test-chest``, testbench ``dv/unit/chest/tb_chest.sv``)
models the RE buffer with its two-cycle read port and random grant gaps, a
serial Gold generator for the sequence requests, the two estimate set RAMs,
the coefficient register port, the RE stream with random gaps and the
equalizer with random backpressure. The channel is random per PRG (amplitude,
phase and slope), so that a filter that takes a pilot across a boundary
fails.

Expected values come from a model in real arithmetic written from the
specification:

* every sequence request (``c_init``, start bit, word count),
* every stored pilot against the despread model pilot divided by
  ``sqrt(n)``, within 0.5 LSB plus 2.5e-4 of the value, and the number of
  estimate writes,
* every interpolated ``h0`` and ``h1`` against the filter on the model pilots
  (bound: 0.76 pilot LSB times the sum of the absolute taps, plus half an
  output LSB) and against the filter on the stored pilots (half an output
  LSB), exactly for the identity sets,
* every noise value against the model on the model pilots and on the stored
  pilots, with bounds for the pilot rounding, the residual rounding and
  alignment, and 1e-3 of the value,
* every pass-through field, end markers, set releases (one per last item, never
  early) and ownership of the set RAMs (no write outside the DMRS job, no read
  of a released set),
* coefficient writes and read-back, including reads in the middle of traffic,
  a write during a soft reset and a read in the first cycle after each reset,
* in the single-set tests, the number of estimate reads of the interpolator,
  which must be two per pilot that enters the window (a window that starts
  below the previous one, or beyond what is loaded, loads in full).

Concurrent assertions in ``rfl_chest_checker`` cover the stream handshakes,
the read return timing, one user per set port, no RE for a set being written,
no transfer during a soft reset, the internal FIFOs and the coefficient port
timing.

.. list-table:: Tests (``dv/unit/chest/tests.txt``)
   :header-rows: 1

   * - Tests
     - Scenario
   * - ``smoke``, ``random_*``
     - random jobs (types, ports, CDM, PRG, RB groups, allocations, exponents
       of both antennas), with and without gaps and backpressure, several
       noise levels
   * - ``type1_*``, ``type2_*``
     - each DMRS type with ``n`` = 1, 2 (type 1) and 1, 2, 3 (type 2)
   * - ``prg2_*``, ``prg4_*``, ``wide_*``, ``edges_*``
     - allocation gaps with each PRG size, single-RB and two-RB segments,
       allocations touching both carrier edges
   * - ``coef_random``, ``hot``, ``saturate``
     - small random taps, near full-scale inputs, taps that saturate the
       output (noise checks are skipped where a residual saturates)
   * - ``abort_*``
     - DMRS jobs aborted during the scan, the despreading or the smoothing,
       and RE streams cut by an abort marker, often just after the first RE
       of an RB
   * - ``one_set_*``
     - every job on one estimate set, small and large allocations, with the
       read count check
   * - ``srst_*``, ``rst_*``
     - soft and hardware reset in the middle of traffic, then new jobs
   * - ``throughput``
     - full 106-RB allocation, two symbols of 1272 REs, no stalls

.. list-table:: Measured (``make test-chest``, ``throughput_s26``)
   :header-rows: 1

   * - Figure
     - Type 1
     - Type 2
     - Target
   * - Cycles per RE, one layer, 106 RBs
     - 8.10
     - 7.09
     - 13 or fewer
   * - Cycles from a DMRS job taken to ``che_buf_done``, 106 RBs, no read or
       sequence gaps
     - 4,325
     - 2,521
     - none set (the plan allows 0.15 of a 32,880-cycle symbol for smoothing)

The whole test list takes about 20 s of processor time. The unit's coarse netlist
(the ``make synth`` flow applied to ``rfl_chest`` alone) has 4 multipliers with
both operands 12 bits or wider, 13,480 bits in memories and tables and 2,413
flip-flops.

Limitations
-----------

* One layer: pilots, window and noise use the job's first port only. The
  address space, exponents and loops carry a port bit for the second layer.
  Two layers at 13 cycles per RE need a fifth and sixth multiplier in the bank,
  since four give 16 cycles per RE for type 1.
* The phase slope and DMRS-to-DMRS phase for tracking and the PDCCH DMRS are
  not built.
* Rewriting a coefficient set while a job uses it changes that job's values.
  The test writes coefficients only between runs.
