Equalizer
=========

The equalizer (``rfl_equalizer``) turns each resource element of the RE stream
from channel estimation into one beat of the data stream. In this release it
equalizes one layer by maximum-ratio combining over the two receive antennas
and reports the post-equalization SINR of every element. The arithmetic is
time-shared: an item enters at most once every eight cycles, and within those
eight cycles a bank of two real multipliers, driven by a short microprogram,
forms every product of the element, while one pipelined reciprocal unit serves
both divisions.

With ``H0``, ``H1``, ``Y0``, ``Y1`` and ``sigma^2`` in FFT units (see
"Scale" in the microarchitecture document), the unit computes

* ``x = (conj(H0) Y0 + conj(H1) Y1) / (|H0|^2 + |H1|^2)``,
* ``SINR = (|H0|^2 + |H1|^2) / sigma^2``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Width
     - Function
   * - ``ctl_ctx_desc``
     - 2 descriptors
     - Job contexts. Only the tag field is read, when an item is accepted
   * - ``che_eq_valid``, ``eq_che_ready``
     - 1
     - RE stream handshake
   * - ``che_eq_kind``, ``che_eq_abort``, ``che_eq_last``
     - 1
     - RE (kind 0) or end marker (kind 1), abort flag of an end marker, last
       RE of the job
   * - ``che_eq_ctx``, ``che_eq_sym``, ``che_eq_sc``
     - 1, 4, 11
     - Context, symbol and subcarrier of the RE
   * - ``che_eq_y0``, ``che_eq_y1``
     - 24
     - ``{Q[11:0], I[11:0]}`` of antenna 0 and 1
   * - ``che_eq_yexp0``, ``che_eq_yexp1``
     - 4
     - Unsigned exponents, ``Y = y * 2^yexp``
   * - ``che_eq_h0``, ``che_eq_h1``
     - 32
     - ``{Q[15:0], I[15:0]}`` of the layer-0 channel at antenna 0 and 1
   * - ``che_eq_hexp``
     - 6
     - Signed exponent, ``H = h * 2^hexp``
   * - ``che_eq_nvar``, ``che_eq_nexp``
     - 16, 6
     - Noise variance ``nvar * 2^nexp``, ``nvar`` unsigned, ``nexp`` signed
   * - ``m_data_*``
     - 64, 16
     - Data stream master (AXI4-Stream), full backpressure
   * - ``eq_job_done``, ``eq_job_ctx``, ``eq_job_aborted``, ``eq_job_beats``
     - 1, 1, 1, 16
     - Job report
   * - ``eq_out_idle``
     - 1
     - No packet open and no beat presented

Data beat
---------

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Bits
     - Field
     - Format
   * - 15:0, 31:16
     - I and Q of ``x``
     - Signed Q3.12 (value times 4096), rounded, saturated to 16 bits
   * - 47:32
     - SINR
     - Unsigned Q12.4 (value times 16), rounded, saturated at 65535
   * - 51:48, 62:52
     - symbol, subcarrier
     - Copied from the item
   * - 63
     - layer
     - 0

TUSER carries the job tag in bits 7:0 and the abort flag in bit 8. Bits 15:9
are zero. When ``|H0|^2 + |H1|^2`` is zero, ``x`` and the SINR are zero. When
``nvar`` is zero and the gain is not, the SINR is 65535.

Item period and microprogram
----------------------------

A free-running slot counter divides time into periods of eight cycles, and
``eq_che_ready`` can only be high in the last slot. An accepted item is loaded
into the input registers, which the bank reads during the following period.
Every later step of that item happens at a fixed slot of one of the next two
periods, so the item's registers move on at each period end and no stage
needs a valid of its own. Each multiply lane loads its operand registers from the
sources that the microprogram word of the current slot selects, so the product
stage holds the multiplier alone, and has a register after the product. One
adder after the product registers forms the sum or difference of the two lanes
into the register that the word names.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - Slot
     - Lane 0
     - Lane 1
     - Sum
   * - 0
     - ``h0i h0i``
     - ``h0q h0q``
     - ``|h0|^2``
   * - 1
     - ``h1i h1i``
     - ``h1q h1q``
     - ``|h1|^2``
   * - 2
     - ``h0i y0i``
     - ``h0q y0q``
     - real part of ``conj(h0) y0``
   * - 3
     - ``h0i y0q``
     - ``h0q y0i``
     - imaginary part, difference
   * - 4, 5
     - as 2, 3 for antenna 1
     -
     -
   * - 6
     - ``gm rn`` (SINR)
     - idle
     - none
   * - 7
     - ``zm_I rg``
     - ``zm_Q rg``
     - none

Slots 0 to 5 belong to the item that entered at the start of the period,
slots 6 and 7 to the item that entered one period earlier. Between the two,
fixed-function stages do the following.

1. The two matched-filter terms are aligned on the larger y exponent ``e``.
   The term with the smaller exponent is shifted right with one guard bit, and
   the sum is rounded.
2. The gain ``g = |h0|^2 + |h1|^2`` (33 bits) and ``nvar`` go through the
   reciprocal unit in slots 5 and 1.
3. The I and Q parts of the matched filter ``z`` are each brought to a 16-bit
   mantissa ``zm`` by their own right shift ``a``, rounded.
4. The output scale is collected in shift amounts,
   ``sx = a + e - hexp - kg - 3`` for ``x = zm rg 2^sx`` and
   ``ss = kg - kn + 2 hexp - nexp - 25`` for ``SINR = gm rn 2^ss``, where
   ``kg`` and ``kn`` are the leading-one positions of ``g`` and ``nvar``.
5. The final stage shifts each product right with rounding, or saturates it
   when the shift is to the left, because a nonzero product then lies beyond
   the output range.

The result is written into a four-entry output queue in slot 3, 20 cycles after
the item was accepted.

Reciprocal unit
---------------

``rfl_eq_recip`` is a seven-stage pipeline that takes one argument per cycle.
It normalizes the argument to a 16-bit mantissa ``m`` in [1, 2) with its
leading-one position ``k``, looks up a 10-bit seed from a 128-entry table
indexed by the seven bits below the leading one, and refines it with one Newton
step, ``r1 = r0 (2 - m r0)``. The result is ``rg = round(2^15 / m)``, held to
32767. The table (``rfl_eq_recip_table``) is a case statement with a
registered output, generated by ``scripts/gen_eq_recip_table.py``. With
``--report`` the script runs every 16-bit mantissa through the same integer
steps. The largest relative error is 4.3e-5. The normalized mantissa leaves
after two stages and the result after seven, and the equalizer captures each
at its fixed slot.

Later releases add the phase rotation of ``y`` and the two-layer MMSE-IRC
(``A = H H^H + R``, ``adj(A) / det(A)``) as further microprogram words and
fixed-function stages on the same bank and reciprocal unit, with more lanes and
a longer period.

Output stage and job reports
----------------------------

``rfl_eq_out`` holds the output queue and the beat register that drives the
data stream. An item is accepted only when the queue has room for it and for
every item still in the pipeline, so the pipeline never stalls and the queue
never overflows. TVALID stays high and the beat stays unchanged until it is
taken.

Every RE becomes a beat, with TLAST on the job's last RE. An end marker with
the abort flag becomes one beat with TLAST, the abort flag, the job's tag and
zero data. An end marker without the abort flag makes no beat.

``eq_job_done`` pulses with the context, the abort flag and the number of beats
sent for the job (including the closing beat) in the cycle the job's TLAST beat
is taken. For an end marker without the abort flag it pulses when the marker
reaches the output stage, about 20 cycles after it was accepted and in order
with the beats of earlier jobs, with a beat count of zero. The output stage
takes such a marker only while no beat is presented, so two reports never fall
in one cycle.

Soft reset
----------

While ``srst`` is high, ``eq_che_ready`` is low and the pipeline and the queue
are cleared. The beat register is not cleared. A beat already presented stays
until it is taken, and if a packet is then open (beats of a job sent without
TLAST), the output stage sends exactly one closing beat with TLAST, the abort
flag and that job's tag. ``eq_out_idle`` goes high when no packet is open and
no beat is presented, and control ends the soft reset after that. No
``eq_job_done`` is pulsed for a job cut by the soft reset, including a TLAST
beat taken during it. The closing beat also follows when ``srst`` is high for
a single cycle, ahead of any new beat. The hardware reset clears everything at
once, including TVALID.

Accuracy
--------

Each component of ``x`` and the SINR are held to
``0.75 + 1.5e-4 |v|`` output LSBs of the real-valued model ``v`` (after
saturation), plus, for ``x`` when the two y exponents differ, one LSB of the
matched filter at the larger exponent, ``4096 * 2^(e - hexp) / g``. The part
relative to the value covers the truncation of the gain mantissa (2^-15), the
rounding of ``zm`` (2^-15) and the reciprocal (4.3e-5). The SINR uses a 15-bit
gain mantissa (2^-14) and the reciprocal of ``nvar``. Both add up to 1.04e-4.

Verification
------------

``make test-equalizer`` builds ``tb_equalizer`` with the bound checker
``rfl_equalizer_checker`` and runs the tests below. The testbench computes
``x`` and the SINR in real arithmetic from the same integer inputs and compares
every field of every beat: the tag, abort flag and TLAST exactly, symbol,
subcarrier and layer exactly, and ``x`` and the SINR to the bounds above. It
checks every job report (context, abort flag, beat count and the cycle in which
it comes) and that no TLAST beat is taken without one.

Items are of three kinds. Realistic items draw channel components of up to
2^8 to 2^15 in magnitude, a QAM symbol from QPSK to 256QAM and noise for -5 to 35 dB
SNR, quantize ``y`` per antenna on its own exponent (sometimes raised further)
and express the noise as ``nvar * 2^nexp``. Wild items draw every field over
its whole range, so most of them saturate. Edge items set a zero channel, one
zero antenna, zero noise, zero ``y``, full-scale negative values, a tiny
channel with full-scale ``y``, very high SINR, exponents at their ends, or
channel and ``y`` of a few units scaled so that ``x`` lies between 4 and 8.
Jobs have 0 to 40 REs, one in six is aborted after a random number of REs, and
empty jobs end with an end marker with or without the abort flag.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus
   * - ``random_s1`` to ``random_s3``
     - 200 jobs of mixed items, ready at 70, 30 and 100 %, input gaps 20, 0
       and 50 %
   * - ``realistic_s4``
     - Realistic items only
   * - ``wild_s5``
     - Mostly wild items
   * - ``exponents_s6``
     - All 256 pairs of y exponents, each with five channel exponents from -32
       to 31
   * - ``throughput``
     - 2,000 REs back to back with TREADY high
   * - ``srst_directed``
     - Soft reset with TREADY low in mid-packet: the presented beat and one
       closing beat, then idle and nothing more, then a job in the first cycle
       after the reset. Then a soft reset while a TLAST beat waits (no closing
       beat, no report), one while the first beat of a new job waits (the
       closing beat carries that job's tag) and one with no packet open (no
       beat)
   * - ``srst_s9``
     - 60 soft resets at random points, often with TREADY low, some a single
       cycle long
   * - ``hwreset_s10``
     - 30 hardware resets in mid-traffic
   * - ``stalls_s11``
     - TREADY low for up to 200 cycles at a time, so the queue fills and the
       admission rule is exercised

The checker asserts that a presented beat is held unchanged until it is taken,
that TUSER bits 15:9 and the layer bit are zero, that an abort beat carries
TLAST and zero data, that ``eq_out_idle`` implies no beat presented, that the
input is ready only in the last slot and never during a soft reset, that the
queue is never full when an item is pushed, and that no job is reported during
a soft reset.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 46 30 24

   * - Figure
     - Value
     - Measured by
   * - Cycles per RE, TREADY high
     - 8.00 (target 13 or fewer)
     - ``make test-equalizer``
   * - Accepted item to beat presented
     - 22 cycles
     - ``make test-equalizer``
   * - Largest error over its bound
     - 0.67 for ``x`` and for the SINR
     - ``make test-equalizer``
   * - Largest error beyond the final rounding, relative to the value
     - 5.5e-5 for ``x``, 8.5e-5 for the SINR
     - ``make test-equalizer``
   * - Largest relative error of the reciprocal unit
     - 4.3e-5
     - ``make test-equalizer``

The unit has two real multipliers with both operands of 12 bits or more (the
16 x 16 lanes). The reciprocal's two products are 16 x 10 and 10 x 18 bits.
Its storage is the output queue, four entries of 76 bits, and the pipeline
registers.
