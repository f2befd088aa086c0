Equalizer
=========

The equalizer (``rfl_equalizer``) turns each resource element of the RE stream
into one data beat per layer. With one layer it combines both receive antennas
by maximum-ratio combining (MRC). With two layers it runs MMSE-IRC with the
2 x 2 noise covariance of the RE's resource-block group. Before either, it
turns the RE's ``y`` by the phase and window timing that tracking has recorded
for the RE's symbol and its DMRS symbol. Every value is formed in block floating
point on a time-shared datapath: seven multiply-accumulate lanes, one shared
reciprocal unit, one shared normalizer and one CORDIC rotator. An item (RE or
end marker) enters every 13 cycles at most, which is the budget of the
architecture at two layers, and one layer runs at the same rate.

Arithmetic
----------

``H0``, ``H1`` are the layer-0 channel at antennas 0 and 1, ``H2``, ``H3`` the
layer-1 channel, ``Y0``, ``Y1`` the rotated RE and ``R`` the noise covariance,
all in FFT units (see "Scale" in the microarchitecture document). ``h_l`` is
the column of layer ``l``, so ``h_0 = (H0, H1)`` and ``h_1 = (H2, H3)``.

One layer
~~~~~~~~~

* ``x = (conj(H0) Y0 + conj(H1) Y1) / (|H0|^2 + |H1|^2)``,
* ``SINR = (|H0|^2 + |H1|^2) / sigma^2``.

Two layers
~~~~~~~~~~

The specification's equalizer is ``adj(A) / det(A)`` with ``A = H H^H + R``.
The unit never forms ``A`` itself. The adjugate of a 2 x 2 matrix is linear
in it, so ``adj(A) = adj(h_0 h_0^H) + adj(h_1 h_1^H) + adj(R)``, and
``adj(h h^H) h = 0``. The column that each layer needs is therefore

* ``w_0 = adj(A) h_0 = D g_1 + adj(R) h_0`` with ``g_1 = (conj(H3), -conj(H2))``,
* ``w_1 = adj(A) h_1 = D g_0 + adj(R) h_1`` with ``g_0 = (-conj(H1), conj(H0))``,

where ``D = H0 H3 - H2 H1 = det H``. The part ``D g`` nulls the other layer
exactly, whatever the rounding of ``D``, so a nearly singular ``H`` costs no
precision. With ``s_l = h_l^H adj(R) h_l`` the unit then forms

* ``nu'_l = h_l^H w_l = |D|^2 + s_l``,
* ``det(A) - nu'_0 = det R + s_1`` and ``det(A) - nu'_1 = det R + s_0``,
* ``x_l = w_l^H Y / nu'_l``, the unbiased output,
* ``SINR_l = nu'_l / (det(A) - nu'_l)``.

Both forms of ``det(A) - nu'_l`` are equal, and the second is a sum of terms
that are not negative for a positive semidefinite ``R``, where the first is a
small difference of large numbers at high SINR.

Special cases
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Condition
     - Output of the layer
   * - ``nu'_l`` zero or negative (one layer: zero gain)
     - ``x`` and SINR zero
   * - ``det(A) - nu'_l`` zero or negative (one layer: ``nvar`` zero)
     - SINR 65535
   * - ``R = 0`` and ``det H = 0``, so ``A`` is singular
     - both layers zero, a case of the first row

Phase correction
----------------

Each RE's ``y0`` and ``y1`` are multiplied by ``exp(-j 2 pi theta)`` with

``theta = dphi / 2^16 + dtau (k - 6 NRB) / (256 N)`` turns,

where ``dphi`` and ``dtau`` are the differences of the tracking records of the
RE's symbol ``l`` and of its DMRS symbol ``d`` (``che_eq_dsym``):
``dphi = phase(l) - phase(d)`` and ``dtau = window(l) - window(d)``, both
modulo 2^16 and ``dtau`` read as a two's complement number. ``window`` is the
record's window timing in 1/256 sample pairs, which wraps, so only its
difference has a meaning. ``N`` is 2048 at 15 kHz and 1024 at 30 kHz, and
``NRB`` and the numerology come from the item's context. The unit forms
``theta`` in 2^-19 turns as ``8 dphi + dtau (k - 6 NRB)`` at 15 kHz (twice the
product at 30 kHz), which is exact.

The rotator first turns ``y`` by the nearest quarter turn, which is exact, and
then by the residual of at most an eighth of a turn in thirteen CORDIC
iterations. Its gain is removed by a sum of seven powers of two
(``K = 2^-1 + 2^-3 - 2^-6 - 2^-9 - 2^-12 + 2^-14 + 2^-16``, within 1.1e-6) and
the result keeps three fraction bits. When the residual is zero, in particular
when both differences are zero, the iterations and the gain step are skipped
and the rotated ``y`` is ``8 y`` exactly. One-layer results with the records at
zero are therefore those of MRC without rotation.

The records are read when an RE's context, symbol or DMRS symbol differs from
those of the RE before it, and after a job's last RE, an end marker or a reset.
In the first cycle after the item is taken the unit reads the record of ``l``
and in the second that of ``d``. Each comes back in the following cycle on
``trk_rec_phase`` and ``trk_rec_window``. Because the RE stream is in symbol
order, a full symbol costs one pair of reads. The records of a symbol must not
change while its REs are in the unit.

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
     - Job contexts. Tag, ``LAYERS``, ``NRB`` and ``MU`` of the item's context
       are read when the item is accepted
   * - ``che_eq_valid``, ``eq_che_ready``
     - 1
     - RE stream handshake
   * - ``che_eq_kind``, ``che_eq_abort``, ``che_eq_last``
     - 1
     - RE (kind 0) or end marker (kind 1), abort flag of an end marker, last
       RE of the job
   * - ``che_eq_ctx``, ``che_eq_sym``, ``che_eq_sc``, ``che_eq_dsym``
     - 1, 4, 11, 4
     - Context, symbol, subcarrier and DMRS symbol of the RE
   * - ``che_eq_y0``, ``che_eq_y1``
     - 24
     - ``{Q[11:0], I[11:0]}`` of antenna 0 and 1
   * - ``che_eq_yexp0``, ``che_eq_yexp1``
     - 4
     - Unsigned exponents, ``Y = y * 2^yexp``
   * - ``che_eq_h0`` to ``che_eq_h3``
     - 32
     - ``{Q[15:0], I[15:0]}`` of ``H0`` to ``H3``
   * - ``che_eq_hexp``
     - 6
     - Signed exponent, ``H = h * 2^hexp``
   * - ``che_eq_nvar``
     - 16
     - One-layer noise variance, unsigned
   * - ``che_eq_r00``, ``che_eq_r11``, ``che_eq_r01``
     - 16, 16, 32
     - Noise covariance: diagonal unsigned, ``r01`` as ``{Q, I}``
   * - ``che_eq_nexp``
     - 6
     - Signed exponent of ``nvar`` and of ``R``
   * - ``eq_trk_rd_en``, ``eq_trk_rd_ctx``, ``eq_trk_rd_sym``
     - 1, 1, 4
     - Record read
   * - ``trk_rec_phase``, ``trk_rec_window``
     - 16, 16
     - Record, valid the cycle after the read: phase in 2^-16 turns and
       window timing in 1/256 sample pairs, both modulo 2^16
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
     - 0, or 1 for the second beat of a two-layer RE

A two-layer RE gives its layer-0 beat and then its layer-1 beat, and TLAST of
the job's last RE is on the layer-1 beat. TUSER carries the job tag in bits
7:0 and the abort flag in bit 8. Bits 15:9 are zero.

Item period and schedule
------------------------

A slot counter runs from 0 to 12, and ``eq_che_ready`` can only be high in
slot 12. The counter rests at slot 12 during a reset. A flag that the
hardware reset clears and the first clock after it sets holds the ready low,
and the counter at slot 12, through the hardware reset and its first cycle,
so an item presented then is taken one cycle later. The soft reset is a registered output of the control
unit and gates the ready directly, so an item presented in the first cycle
after a soft reset is taken at once. Below, cycle ``c`` counts from the cycle after the item was taken,
so step ``c`` happens in slot ``c mod 13``. The item's registers move on at
every period end, and each step reads the copy of its age, so no stage needs a
valid of its own. The steps of one layer are those of the two-layer schedule
that it needs, with ``w_0 = h_0``, ``nu'_0`` the gain and the denominator
``sigma^2``.

Each lane has an operand register pair, a product register and an
accumulator, and a chain of products adds up in the accumulator. The
microprogram word of the slot selects the operands, starts a chain or adds a
product with its sign. A chain's sum is taken three cycles after its last
product.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Lanes
     - Cycles
     - Chains
   * - A0 to A2 (17 x 17)
     - 0 to 12
     - ``D`` real and imaginary (four products each), the eight components
       of ``adj(R) h_0`` and ``adj(R) h_1`` (three each), ``det R`` (three),
       the timing ramp ``dtau (k - 6 NRB)`` (one) and ``|D|^2`` (two)
   * - B0, B1 (16 x 16)
     - 9 to 21
     - The eight components of ``D g_1`` and ``D g_0`` (two each), then
       ``s_0`` and ``s_1`` (four each). One layer: ``|H0|^2 + |H1|^2``
   * - C0, C1 (16 x 16)
     - 23 to 31, 45 to 47
     - ``conj(w_l) y`` per antenna, layer 0 on C0 and layer 1 on C1 (two
       products for each part), then ``x`` of both layers and both SINRs

Between the lanes, fixed-function steps keep every term in block floating
point.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycles
     - Step
   * - 0 to 2
     - Record reads and the differences ``dphi``, ``dtau``
   * - 6, 7
     - ``D`` normalized to a 16-bit mantissa ``D_m`` by the shared normalizer
   * - 7, 8
     - Angle, then the rotator loads ``y`` with the quarter turn and the first
       iteration. Iterations in cycles 9 to 20, gain in 21 and 22
   * - 11, 12 and 16, 17
     - ``adj(R) h_0`` and ``adj(R) h_1`` normalized, one exponent per layer
   * - 17, 18
     - ``det R`` normalized
   * - 16, 17 and 20, 21
     - Align-add of ``D g`` and ``adj(R) h`` into ``w_0``, ``w_1``
   * - 18, 19 and 22, 23
     - ``w_0``, ``w_1`` normalized to 16-bit mantissas
   * - 25, 26
     - Align-add of ``nu'_0``, ``nu'_1``, ``det R + s_1`` and ``det R + s_0``
   * - 27 to 38
     - Antenna terms aligned on the larger y exponent, summed per layer and
       brought to 16-bit mantissas ``zm`` (I and Q each on its own shift)
   * - 36 to 46
     - Reciprocals of ``nu'_0``, ``nu'_1`` and both denominators, one per
       cycle from cycle 36
   * - 47 to 52
     - Output shifts, rounding and saturation
   * - 53, 54
     - Layer-0 beat (or the end marker's entry), then the layer-1 beat, into
       the output queue

The shared normalizer finds the leading one of up to four values together
and shifts them, left or right, so that the largest magnitude has its leading
one in bit 14. It rounds when bits leave and saturates the one case that rounds
up to 2^15. The align-add gives both terms four guard bits, shifts the one with
the smaller exponent right and keeps the sum with its guard bits. A term that
is zero takes no part, so it cannot shift the other term away. For the weights
the test is made on the layer's four components together, since they share
one exponent.

Word widths
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Value
     - Bits
     - Note
   * - Lane operands, groups A and B, C
     - 17, 16, 16
     - Group A takes the unsigned diagonal of ``R`` exactly
   * - Accumulators
     - 36
     - Every chain fits 34 bits
   * - ``D_m``, ``adj(R) h`` and ``w`` mantissas, ``det R`` mantissa
     - 16
     - Normalized, leading one in bit 14
   * - Align-add sums, ``nu'`` and denominators
     - 40
     - Four guard bits
   * - Rotator iterations, angle
     - 21, 19
     - Seven fraction bits, angle in 2^-19 turns
   * - Rotated ``y``
     - 16
     - Three fraction bits
   * - Exponents and shifts
     - 11
     - Signed

Reciprocal unit
---------------

``rfl_eq_recip`` is a seven-stage pipeline that takes one argument per cycle,
here of 40 bits. It normalizes the argument to a 16-bit mantissa ``m`` in
[1, 2) with its leading-one position ``k``, looks up a 10-bit seed from a
128-entry table indexed by the seven bits below the leading one, and refines
it with one Newton step, ``r1 = r0 (2 - m r0)``. The result is
``r = round(2^15 / m)``, held to 32767. The seeds are not stored whole. The
table (``rfl_eq_recip_table``, generated by ``scripts/gen_eq_recip_table.py``)
holds a line for each run of 16 seeds, a 10-bit base and an 8-bit slope in
sixteenths, and a 2-bit rest per seed above its line. The seed is
``base - floor(slope * x / 16) + rest`` with ``x`` the low four index bits,
formed in the stage of the table read, and the generator asserts that it
equals the rounded seed for every entry. With ``--report`` the script runs every
16-bit mantissa through the same integer steps. The largest relative error is
4.3e-5. The normalized mantissa leaves after two stages and the result after
seven. With ``x = zm r 2^sx``, ``SINR = gm r_den 2^ss`` and the exponents of
the terms, the output shifts are

* ``sx = a + e_w + ye - e_nu - k_nu - 6`` for each part of ``x``,
* ``ss = k_nu - k_den + e_nu - e_den - 25``,

where ``a`` is the shift of ``zm``, ``e_w``, ``e_nu``, ``e_den`` the exponents
of the weights, of ``nu'`` and of the denominator, ``ye`` the larger y
exponent and ``gm`` the 15-bit mantissa of ``nu'``. A positive shift
saturates a nonzero result.

Output stage and job reports
----------------------------

``rfl_eq_out`` holds a ten-entry output queue and the beat register that
drives the data stream. An item is accepted only when the queue has room for
two beats of it and of every item still in the pipeline (four at most), so the
pipeline never stalls and the queue never overflows. Ten entries are exactly
that reservation. With TREADY high the queue is empty when the next item
comes, because the beats of an item enter it in cycles 53 and 54 and leave
one per cycle, so the item period stays at 13 cycles. Under backpressure the
queue holds no beat beyond the reservation. TVALID stays high and the beat
stays unchanged until it is taken.

Every RE becomes one beat per layer, with TLAST on the job's last beat. An end
marker with the abort flag becomes one beat with TLAST, the abort flag, the
job's tag and zero data. An end marker without the abort flag makes no beat.

``eq_job_done`` pulses with the context, the abort flag and the number of beats
sent for the job (two per RE with two layers, including the closing beat) in
the cycle the job's TLAST beat is taken. For an end marker without the abort
flag it pulses when the marker reaches the output stage, in order with the
beats of earlier jobs, with a beat count of zero. The output stage takes such
a marker only while no beat is presented, so two reports never fall in one
cycle.

Soft reset
----------

While ``srst`` is high, ``eq_che_ready`` is low, the pipeline and the queue are
cleared and the next RE reads the records again. The beat register is not
cleared. A beat already presented stays until it is taken, and if a packet is
then open (beats of a job sent without TLAST), the output stage sends exactly
one closing beat with TLAST, the abort flag and that job's tag. ``eq_out_idle``
goes high when no packet is open and no beat is presented, and control ends
the soft reset after that. No ``eq_job_done`` is pulsed for a job cut by the
soft reset, including a TLAST beat taken during it. The closing beat also
follows when ``srst`` is high for a single cycle, ahead of any new beat. The
hardware reset clears everything at once, including TVALID.

Accuracy
--------

The unit is held to the datapath bounds below, in output LSBs against the
model's value ``v`` of the same integer inputs. ``g`` is the norm of the RE's
equalizer row, ``|Y|`` the larger magnitude of the two rotated ``Y`` and ``e``
the larger y exponent.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Bound per part of ``x``, and for the SINR
   * - One layer, not rotated
     - ``x``: 0.75 + 1.5e-4 ``|v|``, plus one LSB of the matched filter at the
       larger exponent, ``4096 * 2^(e - hexp) / gain``, when the y exponents
       differ. SINR: 0.75 + 1.5e-4 of the value
   * - Two layers, or rotated
     - ``x``: 1 + 2^-11 ``|v|`` + ``4096 g (2^-12 |Y| + 2^(e-2))``, and
       2^-11 of ``|x|`` more when rotated. SINR of two layers: 0.75 +
       ``(2^-12 + 2^-14 c)`` of the value, with
       ``c = lambda_max(R) |h_o|^2 / (det R + s_o)`` for the other layer
       ``o``

The terms come from these steps.

* Output rounding: half an LSB of ``x`` and of the SINR.
* Mantissas: ``D_m``, the ``adj(R) h`` and ``w`` mantissas round to 2^-16 of
  their largest component, which perturbs the equalizer row by about 2^-15 of
  its norm and gives at most ``2^-15 g |Y|``. ``nu'`` and the denominators sum
  terms that are not negative and keep about 2^-14.
* The reciprocal (4.3e-5), the 15-bit ``nu'`` mantissa of the SINR and the
  ``zm`` rounding (2^-15) add up to about 1e-4 of the value.
* The rounding of ``adj(R) h_o`` to 16 bits moves ``s_o`` by up to about
  ``2^-15 lambda_max(R) |h_o|^2``. Against the denominator ``det R + s_o`` this
  is the factor ``c``, which is large only for a nearly singular ``R`` (a
  strong interferer). In ``interferer_s21``, with interference up to 50 dB
  over the noise, the SINR error stayed near 0.1 % of the value.
* Rotation: the CORDIC residual of at most ``atan(2^-12)`` turns ``x`` as a
  whole by 2.4e-4 rad, and the iterations and the three fraction bits round
  each part of ``y`` by less than a quarter of a y LSB.

Against the specification's bound, ``0.02 + 0.02 |x| + 4 q g`` per part, the
constant and relative terms above are below 1.2 % and 5 % of the
specification's, and ``4096 g 2^-12 |Y|`` is below 2.2 % of ``4 q g``, since
``q`` is at least an RE's own largest part over 256. The rounding of the
rotation, ``4096 g 2^(e-2)``, stays below ``4 q g`` whenever the symbol's FFT
peak is at least 16 LSBs of its exponent. The FFT keeps the peak of a symbol
whose exponent is above zero at 256 LSBs or more. The SINR terms take 19 % of
the specification's 0.25 and 0.3 % of its 10 %. The rest of the bound is left
to the FFT and the channel estimate.

Verification
------------

``make test-equalizer`` builds ``tb_equalizer`` with the bound checker
``rfl_equalizer_checker`` and runs the tests below. The testbench computes
every beat in real arithmetic from the same integer inputs, with its own
reference written from the specification: MRC for one layer and, for two
layers, ``A = H H^H + R``, ``adj(A) h_l``, ``nu'_l = h_l^H adj(A) h_l`` and
``det(A)`` evaluated exactly in wide integers, and only the products with the
rotated ``Y`` in real arithmetic. An inverse in real arithmetic would lose the
nulling of the other layer for a nearly singular ``A``. It compares every
field of every beat: tag, abort flag, TLAST, symbol, subcarrier and layer
exactly, ``x`` and the SINR to the datapath bounds above and to the
specification's bound. For the latter ``q`` is taken as the RE's own largest
I or Q part over 256, one LSB of its exponent when that is above zero, and at
least 1/16 of an LSB of the larger exponent, since below that the FFT's own
rounding of half an LSB already exceeds ``4 q``. The testbench checks every
job report (context, abort flag, beat count and the cycle in which it comes)
and that no TLAST beat is taken without one.

A record model answers each read with the record of the context and symbol
read, one cycle later, and drives random values in every other cycle, so a
capture in the wrong cycle shows. Tests without resets count the reads
against the read rule.

One-layer items are realistic, wild or edge items. Realistic items draw
channel components of up to 2^8 to 2^15, a QAM symbol from QPSK to 256QAM and
noise for -5 to 35 dB SNR. Wild items draw every field over its whole range,
so most of them saturate. Edge items set a zero channel, zero noise, zero
``y``, full-scale values, a tiny channel with full-scale ``y``, very high SINR
or exponents at their ends. Two-layer items draw a random channel, an
ill-conditioned one (layer 1 parallel to layer 0 within 2^-2 to 2^-10) or a
nearly singular one (within 2^-16, SNR 35 to 50 dB), the second layer
sometimes up to 36 dB weaker, and white or colored noise (correlation up to
0.9999, diagonal ratio 0.2 to 5, with ``R`` quantized and kept positive
semidefinite). The received ``y`` carries both layers and noise of
covariance ``R``. Two-layer edge items set a zero layer, ``R = 0`` (zero
forcing), ``R = 0`` with parallel columns (singular ``A``), a diagonal or
full-scale ``R``, zero ``y``, exponents at their ends or tiny integers. Jobs
have 0 to 40 REs in symbol order, one in six is aborted after a random number
of REs, empty jobs end with an end marker with or without the abort flag, and
the layer count, numerology and ``NRB`` are drawn per job.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus
   * - ``random_s1`` to ``random_s3``
     - 200 jobs of mixed items, half of them two-layer jobs, ready at 70, 30
       and 100 %, input gaps 20, 0 and 50 %
   * - ``realistic_s4``
     - Realistic items only
   * - ``wild_s5``
     - Mostly wild items
   * - ``exponents_s6``
     - All 256 pairs of y exponents, each with five channel exponents from -32
       to 31, one and two layers
   * - ``throughput``, ``throughput2``
     - 2,000 REs of one layer, and of two layers, back to back with TREADY
       high
   * - ``srst_directed``
     - Two-layer jobs. Soft reset with TREADY low in mid-packet: the presented
       beat and one closing beat, then idle and nothing more, then a job whose
       first item is taken in the first cycle after the reset. Then a soft
       reset while a TLAST beat waits (no closing beat, no report), one while
       the first beat of a new job waits (the closing beat carries that job's
       tag) and one with no packet open (no beat)
   * - ``srst_first_s22``
     - Soft reset in the first cycle after a hardware reset, with TREADY
       high: TVALID stays low and no beat leaves, then one 30-RE job
   * - ``srst_s9``
     - 60 soft resets at random points, often with TREADY low, some a single
       cycle long
   * - ``hwreset_s10``
     - 30 hardware resets in mid-traffic, each followed by an item presented
       in the first cycle after the reset, which must be taken exactly one
       cycle later
   * - ``stalls_s11``
     - TREADY low for up to 200 cycles at a time, so the queue fills and the
       admission rule is exercised
   * - ``irc_s13``
     - Two-layer jobs of realistic items, 30 % ill-conditioned or nearly
       singular
   * - ``ill_s14``
     - Two-layer jobs, all ill-conditioned or nearly singular
   * - ``irc_mixed_s15``
     - Two-layer jobs of realistic, wild and edge items
   * - ``one_layer_s16``
     - One-layer jobs of mixed items
   * - ``phase_s17``, ``ramp_s18``, ``phase_ramp_s19``
     - Mixed jobs with new random records per job: a common phase only, a
       timing ramp only, and both
   * - ``phase_one_layer_s20``
     - One-layer jobs with random records of both kinds
   * - ``window_wrap_s22``, ``window_wrap_irc_s23``
     - Mixed jobs, and two-layer jobs of realistic items, whose records hold
       a random phase and window timings that pass from 0x7FFF to 0x8000 (or
       from 0xFFFF to 0) between two symbols, moving by up to two sample
       pairs per symbol. At least 100 items must use two window timings
       across the wrap
   * - ``interferer_s21``
     - Two-layer jobs of realistic items where half of the colored noise is
       one interferer up to 50 dB over white noise, ``sigma^2 (I + p v v^H)``

The checker asserts that a presented beat is held unchanged until it is taken,
that TUSER bits 15:9 are zero, that an abort beat carries TLAST and zero data,
that a layer-1 beat follows the layer-0 beat of the same RE, that
``eq_out_idle`` implies no beat presented, that the input is ready only in the
last slot and never during a soft reset, that the queue is never full when an
entry is pushed, and that no job is reported during a soft reset. The
testbench also checks that the input is not ready during the hardware reset.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 46 30 24

   * - Figure
     - Value
     - Measured by
   * - Cycles per RE, TREADY high, one and two layers
     - 13.00 (target 13 or fewer)
     - ``make test-equalizer``
   * - Accepted item to beat presented
     - 56 cycles
     - ``make test-equalizer``
   * - Largest error over the datapath bound, one layer
     - 0.67 for ``x`` and for the SINR
     - ``make test-equalizer``
   * - Largest error over the datapath bound, two layers
     - 0.50 for ``x``, 0.67 for the SINR
     - ``make test-equalizer``
   * - Largest error over the specification's bound
     - 0.38 for ``x``, 0.12 for the SINR
     - ``make test-equalizer``
   * - Largest relative error of the reciprocal unit
     - 4.3e-5
     - ``make test-equalizer``

The datapath has seven lanes, three of 17 x 17 bits and four of 16 x 16 bits,
and the reciprocal's two products are 16 x 10 and 10 x 18 bits (the seed's
line step, at most 8 x 4 bits, is narrower). ``make synth``
lists each of them with its operand widths after width reduction, so a lane
whose operands the top ties to constants drops out of its list. The rotator,
the normalizer and the align-add use adders and shifters only.

The coarse netlist of the unit alone (the coarse synthesis step of ``make
synth`` applied to ``rfl_equalizer``) holds 5,004 flip-flops and 2,212 bits
in arrays, among them the output queue (10 x 76) and the seed rests
(128 x 2), 7,216 bits in all. A twelve-entry queue counted 151 bits more.
