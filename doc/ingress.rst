Ingress
=======

The ingress unit (``rfl_ingress``) takes the two-antenna sample bus, buffers
it in a 16-entry FIFO and sends each pair through DC removal, derotation by one
shared NCO and a gain shift before it reaches symbol timing. Along the way it
keeps the power statistics that the AGC firmware reads and the sample-time
counter that every timing register of the block refers to. The arithmetic is
time-shared: one pair leaves the FIFO at most every eight cycles, and within
those eight cycles a single registered complex multiplier forms both power
squares and both derotations.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Port
     - Width
     - Function
   * - ``in_valid``, ``in_a0_i`` to ``in_a1_q``
     - 1, 16
     - Input pair, 16-bit two's complement I and Q per antenna
   * - ``ctl_ing_dc_shift``, ``ctl_ing_dc_freeze``
     - 4, 1
     - DC estimator shift ``s`` (values below 4 act as 4) and hold
   * - ``ctl_ing_pwr_log2``
     - 5
     - Power window ``L``, clamped to 4 to 20
   * - ``ctl_ing_nco_freq``
     - 32
     - NCO phase increment per pair (NCO_FREQ)
   * - ``trk_freq``, ``trk_freq_update``
     - 32, 1
     - Tracking loop's word, added to the increment, and its load strobe
   * - ``ctl_act_carrier_phase``
     - 32
     - Active CARRIER_PHASE, the carrier phase step per sample time
   * - ``ctl_ing_gain``
     - 3
     - Gain shift ``g``
   * - ``ing_smp_valid``, ``ing_smp_a0``, ``ing_smp_a1``, ``ing_smp_time``
     - 1, 24, 24, 32
     - Output pair, ``{Q[11:0], I[11:0]}`` per antenna, with its sample time
   * - ``ing_smp_carrier``
     - 16
     - Upper 16 bits of the carrier phase at the pair's sample time
   * - ``ing_time``
     - 32
     - Sample-time counter, the time of the next pair on the bus
   * - ``ing_overrun``, ``ing_drops``
     - 1, 32
     - Pulse and wrapping count of pairs dropped at a full FIFO
   * - ``ing_dc_est0``, ``ing_dc_est1``
     - 32
     - Integer part of the DC estimate, ``{Q[15:0], I[15:0]}``
   * - ``ing_pwr0``, ``ing_pwr1``, ``ing_clip0``, ``ing_clip1``
     - 32, 16
     - Mean power and clip count of the last completed window
   * - ``ing_pwr_ready``
     - 1
     - Pulse when a window completes

Input FIFO and sample time
--------------------------

A pair is written into the FIFO in any cycle in which ``in_valid`` is high and
the FIFO holds fewer than 16 pairs. The FIFO is ``rfl_fifo`` with 88-bit
entries: the four components, the low 8 bits of the pair's sample time and
the upper 16 bits of its carrier phase. A pair that finds the
FIFO full is dropped, ``ing_overrun`` pulses in the next cycle and
``ing_drops`` counts it. Note that a pair is dropped at a full FIFO even in a
cycle in which another pair leaves it.

The sample-time counter ``ing_time`` advances in every cycle with ``in_valid``
high, whether the pair is written, dropped or ignored during a soft reset, so
it follows the air interface. A pair's time stamp is the value of ``ing_time``
in the cycle it arrives, and the first pair after the hardware reset has time
0. Only the hardware reset clears the counter.

The upper 24 bits of the time stamp are restored from the counter in cycle 8
of the pair pipeline. A pair reaches that cycle at most 136 cycles after it
arrives (16 drain periods of eight cycles and eight more), so the counter has
moved on by fewer than 256 and the restored time is exact.

The head pair leaves the FIFO in the first cycle in which the FIFO is not
empty and at least eight cycles have passed since the previous pair left. A
pair written into an empty FIFO leaves in the next cycle at the earliest.
Because pairs arrive once every fifteen cycles on average, a burst of up to 16
pairs is absorbed, and no pair is ever lost while pairs arrive no faster than
one every eight cycles.

Pair pipeline
-------------

Once a pair leaves the FIFO it follows a fixed schedule. The settings
(``ctl_ing_*``) are sampled in the cycle it leaves, so a change of any setting
applies from the next pair that leaves the FIFO.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle after leaving
     - Step
   * - 0
     - Pair and settings captured, NCO phase captured, increment registered
   * - 1
     - ``x - dc`` formed and saturated, DC error formed, sine folded and read
       from the table, NCO phase advanced
   * - 2 to 5
     - DC update, sine and cosine interpolation, both power squares through
       the complex multiplier
   * - 5
     - DC estimate register updated (``ing_dc_est*`` change in cycle 5)
   * - 5 to 7
     - Power accumulation, antenna 0 then antenna 1
   * - 6 to 10
     - Derotation of antenna 0 then antenna 1 through the complex multiplier
   * - 9
     - ``ing_pwr_ready`` and the new power figures, if the pair completes a
       window
   * - 9 to 12
     - Gain shift, rounding and saturation
   * - 13
     - ``ing_smp_valid``

The complex multiplier registers its operands, its four products and its two
sums, so each product stage holds nothing but the multiply. It computes
``a * conj(b)``: with ``b = x`` this is ``|x|^2`` in the real part, and with
``b = (cos, sin)`` of the phase it is the derotation.

DC removal
----------

Each of the four components has its own estimator with 16 fractional bits.
For a pair with value ``x`` the unit forms the difference ``x - dc`` from the
current estimate and then updates the estimate by ``(x * 2^16 - dc) / 2^s``,
rounded away from zero. Rounding away from zero makes every nonzero error move the
estimate by at least one fractional step, so on a constant input the
estimate settles exactly on that value. ``ctl_ing_dc_freeze`` holds the
estimate, and ``ing_dc_est0`` and ``ing_dc_est1`` read its integer part.

The difference takes the estimate rounded to the nearest multiple of
``2^-4`` (halves up), is saturated to the 16-bit range and keeps its four
fraction bits through the derotation, so the complex multiplier's first
operand is 20 bits wide. A difference with the integer part alone would leave a mean offset of
up to one input LSB on the DC subcarrier, because the fraction of a settled
estimate is the same in every pair. The rounding leaves at most ``2^-5``
input LSB. Its half is folded into the carry of the subtraction, so the
difference still takes one adder. The power statistics square the integer
part (floor) of the difference.

Power statistics
----------------

For every pair the unit adds ``|floor(x - dc)|^2`` (up to ``2^31``) per antenna into a
52-bit sum, split into a 32-bit lower part and a 20-bit upper part that takes
the carry one cycle later. A pair counts as clipped for an antenna when either
input component of that antenna is -32768 or +32767, and the clip count
saturates at 65535. When ``2^L`` pairs have been summed, ``ing_pwr*`` take the
mean (the sum shifted right by ``L``), ``ing_clip*`` take the counts, and
``ing_pwr_ready`` pulses. The registers keep these figures until the next
window completes.

A window starts with the first pair after a completed window, after a reset,
or at the first pair whose ``ctl_ing_pwr_log2`` differs from the value the
current window started with. A change between two values that clamp to the
same length also restarts the window, and the partial window is discarded.

NCO and derotation
------------------

The 32-bit phase accumulator starts at zero and advances by
``ctl_ing_nco_freq`` plus the tracking word for every pair that leaves the
FIFO. The pair is derotated by the phase before that step, so pair ``n`` sees
the sum of the increments of pairs ``0`` to ``n-1``. The increment is formed
in the cycle the pair leaves the FIFO and registered, and the accumulator
adds the registered word in the next cycle. This keeps one 32-bit add per
cycle on the path from the control's NCO_FREQ register to the phase. Because
pairs leave at most every eight cycles, the add is always done before the
next pair reads the phase. The tracking word is a register loaded from
``trk_freq`` in the cycle after a ``trk_freq_update`` pulse, which tracking
sends at symbol boundaries, and cleared by both resets. A pair that leaves
the FIFO in the cycle of the pulse still uses the old word.

The accumulator is never loaded by configuration, so the phase is continuous
across every firmware write, loop update and numerology change, and only the
hardware reset and the soft reset clear it. The bound checker
``rfl_ingress_nco_checker`` asserts exactly this in every cycle: each pair's
increment is NCO_FREQ plus the tracking word of the pair's own cycle, the
phase moves by that increment in the next cycle and holds otherwise, no pair
leaves the FIFO in the cycle of an add, and the tracking word changes only
with its strobe.

Sine and cosine come from a quarter-wave table of 128 entries
(``rfl_ingress_sine_rom``, generated by ``scripts/gen_nco_table.py``). Each
entry holds ``round(32767 sin(pi k / 256))`` and the step to the next entry.
The top two phase bits select the quadrant, the next 7 bits the entry and the
next 12 bits the interpolation fraction, and the remaining 11 bits are
dropped. One 9 by 12 bit multiplier forms the interpolation, first for the
sine and then for the cosine.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Sine and cosine error against ``2^15 sin``, largest over every entry
       and fraction (``scripts/gen_nco_table.py --report``)
     - 2.50 LSB, plus at most 0.05 LSB from the dropped phase bits
   * - Sine error bound used by the unit test
     - 2.6 LSB, ``7.9e-5`` of full scale
   * - Derotation error bound per output component, before saturation
     - ``0.5 + 7.9e-5 (|I| + |Q|) 2^g / 16`` output LSB, with ``I`` and ``Q``
       the pair after DC removal
   * - Largest error beyond rounding, relative to ``(|I| + |Q|) 2^g / 16``,
       over every test of ``make test-ingress``
     - ``7.0e-5``
   * - Largest output phase error against the ideal phase at an output radius
       of 1875 LSB (``phase_s1`` of ``make test-ingress``)
     - ``3.8e-4`` rad

Because ``|I| + |Q|`` is at most ``sqrt(2)`` times the magnitude, the bound
stays below 0.83 LSB for any output whose I and Q are both inside the 12-bit
range. That is within the ``2^-11`` of full scale (1 LSB) that the
specification allows.

Carrier phase
-------------

A second 32-bit accumulator holds the carrier phase of the specification. It
advances by ``ctl_act_carrier_phase`` in every cycle with ``in_valid`` high,
exactly like the sample-time counter, so a pair that is dropped or arrives
during a soft reset still advances it. Only the hardware reset clears it. The
upper 16 bits of the phase at a pair's sample time travel with the pair
through the FIFO and the pipeline and leave on ``ing_smp_carrier``. Because
the phase is taken when the pair arrives, a new word applies from the first
pair that arrives after the copy at the subframe boundary, while the grid
sees that boundary up to the FIFO's depth of pairs earlier.

Gain
----

The derotated sum carries 15 fractional bits from the table. The gain stage
shifts it right by ``18 - g``, adds one and shifts right by one more bit, which
gives ``round(y * 2^g / 16)`` with halves rounded up, and then saturates I and
Q to 12 bits.

Resets
------

The soft reset ``srst`` is a level. While it is high no pair is written (and
none is counted as dropped), and at its first cycle the unit empties the FIFO
and the pipeline, clears the DC estimates, the NCO phase, the power window,
the power and clip registers, ``ing_drops`` and ``ing_overrun``. The
sample-time counter keeps counting. A pair that arrives in the first cycle
after ``srst`` falls is written. The hardware reset ``rst_n`` clears
everything, the sample-time counter included.

Area
----

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Item
     - Count
     - Budget
   * - Real multipliers, both operands 12 bits or wider (complex multiplier,
       20 by 16)
     - 4
     - 5
   * - Interpolation multiplier (9 by 12)
     - 1
     -
   * - Storage: FIFO 16 x 88 bits and table 128 x 24 bits
     - 4,480 bits
     - 5,120 bits

Verification
------------

``make test-ingress`` builds ``tb_ingress`` with the bound checker
``rfl_ingress_checker`` and runs the tests below. The testbench holds its own
model of the unit: a cycle model of the FIFO and its drain rule, the DC
estimator and power statistics in exact integer arithmetic, the phase as the
integral of the increments (NCO_FREQ plus the tracking word taken at its
strobe), the carrier phase as the sum of the words over the sample times, and
the derotation of ``x - dc``, with the estimate rounded to ``2^-4``, and the
gain in real arithmetic. It compares every output in every cycle. The sample
counters, the FIFO order and timing, the DC estimates and the power and clip
figures must match exactly, and the output pairs must stay within the
derotation error bound above. With the integer difference in the derotation
instead, ``datapath_s1`` fails at its first pairs with errors of up to one
output LSB at gain 4. Output phases are also compared with the ideal phase wherever the
output is large and not saturated.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus
   * - ``fifo``
     - Bursts, random and paced traffic. Every overflow pair must be dropped
       and counted, and none may be dropped while pairs come no faster than
       one every eight cycles
   * - ``datapath``
     - Random data with DC offsets and clipped values, random shift, freeze,
       gain and frequency changes
   * - ``power``
     - Short windows with frequent changes of the window setting, many
       clipped values
   * - ``power_long``
     - Pairs every eight cycles through windows of ``2^16`` and ``2^17``
       pairs, with enough clipped pairs to saturate the clip count
   * - ``phase``
     - Constant-envelope input and over 5,000 frequency changes and 1,000
       tracking word updates at random cycles, with word changes that come
       without the strobe, and carrier word changes, DC estimator frozen
   * - ``srst``, ``hwreset``
     - Soft or hardware resets of 1 to 50 cycles in mid-traffic, with a pair
       in the first cycle after each, tracking word and carrier word changes
   * - ``random``
     - All of the above together

The checker asserts the FIFO level bound, that pairs are dropped exactly when
the FIFO is full, the drain spacing, that the shared stages hold one pair at a
time, the counter steps and that a soft reset leaves the unit empty. The
``ing_smp_carrier`` of every pair is compared bit for bit with the model.

The sine interpolation rounds its product to the nearest step. A fault that
truncates it instead stays within the error bound and is not caught by the
unit test. Windows of ``2^18`` pairs and longer are started by the random
tests but never complete within their length, so the mean of those window
lengths is not checked.
