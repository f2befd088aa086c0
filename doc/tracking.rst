Tracking
========

The tracking unit (``rfl_tracking``) keeps the receiver on the cell's
frequency and timing once the grid runs. It turns every reference it gets
into an angle, removes from it what is already known (the carrier phase and
the prediction of its own records), scales it into a frequency or timing
error and feeds two loops. The frequency loop drives the NCO of ingress
through ``trk_freq``. The timing loop moves the grid by single-sample slips
through symbol timing. For every symbol of a job the unit writes a record of
phase, timing and window timing. The equalizer reads the phase and the window
timing to rotate the symbol onto its DMRS estimate.

References are rare against the clock (a few per symbol at most), so one
engine serves them all in turn: one CORDIC, one 17 by 18 bit multiplier and a
few adders. The loops run on adders and shifts.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Port
     - Width
     - Function
   * - ``ctl_trk_freq_en``, ``ctl_trk_time_en``, ``ctl_trk_phase_en``
     - 1 each
     - Loop enables and the residual part of the phase records (TRK_CTRL)
   * - ``ctl_trk_kf_p``, ``ctl_trk_kf_i``, ``ctl_trk_kt_p``, ``ctl_trk_kt_i``
     - 4 each
     - Loop gains as right shifts
   * - ``ctl_trk_kf_l``, ``ctl_trk_lock_th``
     - 4, 4
     - Shift moved from the CP correlation to the references while locked,
       and the lock threshold
   * - ``ctl_trk_hold``, ``ctl_trk_tlimit``
     - 16, 16
     - Hold-over limit in slots, timing limit in 1/256 sample pairs
   * - ``ctl_act_carrier_phase``, ``ctl_ssb_mu``
     - 32, 1
     - Carrier phase word and the SSB subcarrier spacing
   * - ``ing_smp_valid``
     - 1
     - One pair, for the residual phase
   * - ``sym_grid_run``, ``sym_grid_started``, ``sym_mu``
     - 1, 1, 1
     - Grid state
   * - ``sym_slot_start``, ``sym_slot_time``, ``sym_sym_end``
     - 1, 32, 1
     - Slot and symbol boundaries
   * - ``sym_slip_pending``, ``sym_slip_take``, ``sym_slip_take_late``
     - 4, 1, 1
     - Pending slips and every slip taken
   * - ``sym_cp_end``, ``sym_cp_end_sym``, ``sym_cp_end_ctx``,
       ``sym_cp_end_job``, ``sym_cp_end_carrier``
     - 1, 4, 1, 1, 16
     - CP end of a symbol, for its record
   * - ``sym_cpc_valid``, ``sym_cpc_mu``, ``sym_cpc_value``
     - 1, 1, 32
     - CP correlation of a sent symbol
   * - ``che_trk_valid``, ``che_trk_slope``
     - 1, 32
     - DMRS slope of symbol ``che_trk_sym`` of context ``che_trk_ctx``
   * - ``che_trk_dphase_valid``, ``che_trk_dphase``, ``che_trk_ctx``,
       ``che_trk_sym``, ``che_trk_dsym_prev``
     - 1, 32, 1, 4, 4
     - DMRS phase product of two DMRS symbols of one job
   * - ``ssb_trk_valid``, ``ssb_trk_phase``, ``ssb_trk_slope``,
       ``ssb_trk_time``
     - 1, 32, 32, 32
     - PBCH-DMRS phase product and slope of the serving SSB
   * - ``eq_trk_rd_en``, ``eq_trk_rd_ctx``, ``eq_trk_rd_sym``
     - 1, 1, 4
     - Record read from the equalizer
   * - ``che_trk_rec_req``, ``che_trk_rec_ctx``, ``che_trk_rec_sym``
     - 1, 1, 4
     - Window timing read from the chest, held until granted
   * - ``trk_che_rec_gnt``, ``trk_che_rec_window``
     - 1, 16
     - Grant of the chest's read, and the record's window timing in the
       next cycle
   * - ``trk_rec_phase``, ``trk_rec_window``
     - 16, 16
     - Phase and window timing of the record, from the cycle after the read
       until the next read
   * - ``trk_freq``, ``trk_freq_update``
     - 32, 1
     - NCO word and its strobe at every symbol end
   * - ``trk_slip_req``, ``trk_slip_late``
     - 1, 1
     - Slip request to symbol timing
   * - ``trk_drift``, ``trk_time``, ``trk_tdrift``
     - 32 each
     - TRK_DRIFT, TRK_TIME and TRK_TDRIFT
   * - ``trk_locked``, ``trk_hold``, ``trk_lost``, ``trk_unlock``,
       ``trk_slips``
     - 1, 1, 1, 1, 16
     - TRK_STATE
   * - ``trk_lost_ev``, ``trk_unlock_ev``
     - 1, 1
     - TRACK_LOST and TIMING_UNLOCK events

The contents of the reference sums are defined in the microarchitecture
(section Tracking). The unit reads only their angles.

Measurements
------------

``rfl_trk_meas`` holds one captured reference of each kind: DMRS slope, DMRS
phase, SSB slope, SSB phase and CP correlation. A capture that arrives while
the previous one of its kind still waits would overwrite it, and the bound
checker asserts that this never happens. When the engine is idle it takes the
waiting reference of highest priority in that order. ``rfl_trk_cordic`` folds
the sum into the right half plane and runs sixteen vectoring iterations, one
per cycle, with a 20-bit angle rounded to 2^-16 turns. A zero sum is dropped.
While the angle forms, the engine reads the phase and timing records of the
DMRS symbols involved. Then, in three more cycles, it corrects the angle,
multiplies it by a scale factor (the product alone in its stage) and adds an
offset. An item takes about 22 cycles.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Kind
     - Angle correction
     - Result
   * - CP correlation
     - negated
     - frequency error, the angle times ``2^16 / N``
   * - DMRS phase
     - less the difference of the two phase records, which removes the
       carrier phase and the residual the records already hold
     - frequency error, times ``2^26 / ((d - p) T) / 2^10``, plus the residual
       when both records hold it
   * - SSB phase
     - plus ``(CARRIER_PHASE - rho) dT`` over the two symbols
     - frequency error, times ``2^26 / (2 T) / 2^10``, plus the residual
   * - DMRS slope
     - negated
     - timing, times ``N / 12``, less the DMRS symbol's timing record
   * - SSB slope
     - negated
     - timing, times 64 (``N / D`` at the SSB path's lag ``D``), less the
       timing at the start of its slot

``T`` is the normal-CP symbol length (2192 or 1096 sample pairs) and ``dT``
is two SSB symbols (4384 or 2192), formed with three shifted adds. The
reciprocals ``2^26 / (d T)`` for both spacings and distances 1 to 13 are a
constant table (``rfl_trk_recip_rom``), generated by
``scripts/gen_trk_recip_table.py``. Using ``T`` also for a distance that
holds a long CP makes a frequency measurement up to 0.8 % small, which only
scales the loop gain. With ``--report`` the script prints these errors.

The chest forms the DMRS phase from pilots that it has turned by the timing
difference of their two windows (see the chest's section Tracking
measurements), so that a slip or drift between the two DMRS symbols leaves
no phase ramp in the product. Without that rotation the ramp is weighted by
the channel's power across the band and does not cancel. With 24 RB at
30 kHz, chunk powers of 2, 1 and 0.5 and one sample of timing change over 9
symbols, it moved the frequency measurement by about 130 Hz.

This rotation and the equalizer's ramp (see Records) both stand for the
move of a window between two symbols, so both take the difference of window
timings (see Loops), never of timing records. The timing ``tau`` also moves
when a timing measurement corrects it. When the slope of the first DMRS
symbol finds the grid off, its correction and the slips it starts come after
that symbol's record and before the next one's. The correction changes what
the unit believes about the signal but moves no window, while the window
timing holds exactly the slips between the two windows. Its drift part is
only as good as TRK_TDRIFT, so while the timing loop pulls in, a DMRS phase
and the ramp of a data symbol far from its DMRS symbol still carry the
loop's drift error over the distance. Only the slope measurements are
compared with ``tau``, because they measure where the signal lies.

Removing the prediction before the angle is wrapped means a DMRS phase over
up to 13 symbols measures only what the records did not foresee, so it is
unambiguous as long as the residual is known to within half a turn over the
distance.

Loops
-----

``rfl_trk_loops`` holds the state. A frequency error ``e`` is shifted by the
gains in the cycle after it arrives and applied in the next.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Event
     - Action
   * - Frequency error ``e``
     - With FREQ_EN: loop frequency plus ``e >> KF_P``, TRK_DRIFT plus
       ``e >> KF_I``. The residual ``rho`` moves by ``>> KF_P`` of the way to
       ``e`` less the step just taken (``e`` itself without FREQ_EN). While
       locked, the shifts of a CP error grow by KF_L and those of a DMRS or
       SSB error shrink by the smaller of KF_L and KF_P (see Lock).
   * - Timing error ``d``
     - With TIME_EN: ``tau`` plus ``d >> KT_P``, TRK_TDRIFT plus ``d``
       clipped to TRK_TLIMIT ``>> KT_I``, both in 2^-16 sample pairs. A jump
       beyond the limit moves the timing at once but teaches the drift no
       more than the limit.
   * - Symbol end of a running grid
     - TRK_FREQ takes the loop frequency and ``trk_freq_update`` pulses. With
       FREQ_EN the loop frequency adds TRK_DRIFT. With TIME_EN ``tau`` and
       the window timing add TRK_TDRIFT, and in the next cycle a slip is
       requested when no slip is pending and ``tau``, with that step, is
       beyond three quarters of a sample pair.
   * - Slip taken by the grid
     - ``tau`` and the window timing move one sample pair, later for a late
       slip. Firmware slips count like tracking slips.
   * - Grid start
     - ``tau`` and the window timing cleared.
   * - Every pair
     - The residual phase ``Phi`` adds ``rho``.

The window timing is a 24-bit register in ``2^-16`` sample pairs that wraps,
because only its differences within one slot are used. Its upper 16 bits
go into the records.

Both the drift and the frequency update run at the symbol rate, the rate of
the CP correlation, which makes the loop an ordinary second-order loop per
symbol. Leaving out the one symbol that a measurement takes to reach the
NCO, the reset gains (``KF_P`` 4, ``KF_I`` 8) put its poles at a magnitude of
0.97 per symbol with a damping of 0.5, and the gains of the tests (``KF_P`` 3,
``KF_I`` 8) make it critically damped with a time constant of 16 symbols. The residual ``rho`` is smoothed with the proportional gain so that
the noise of single CP correlations stays out of the records.

The CP correlation sets the noise of the frequency loop, because it comes
every symbol and sums only ``S`` products per antenna. The specification
(section Tracking, Accuracy) gives its scatter and the loop's. In one run of
the ``trk_pull_in`` top-level line the CP measurements scattered by 64 to
145 Hz RMS per slot, the largest in a slot whose channel fades over much of
the band. Where the SNR is low and the DMRS phase is available, you should
take the gains one step lower. The correlation has no bias of its own beyond
a few hertz, because its span ends at the window start, ``w`` samples inside
the ISI-free part of the CP, and a carrier phase that is constant over the
symbol drops out of ``r[n] conj(r[n+N])``.

Lock
~~~~

The DMRS phase of one job scatters far less than one CP correlation,
because it sums every pilot of two symbols over nine or so symbols of
phase, while the CP correlation sums ``S`` products of one symbol. At
24 RB, 30 kHz and 25 dB the CP correlation scatters by about 60 Hz and the
DMRS phase by a few hertz. Once the loop is near the offset, the DMRS should
steer it and the CP correlation should only fill the symbols between. The
lock does this with one flag and two shift offsets.

A DMRS or SSB phase error ``e`` sets ``trk_locked`` when ``e >>> (LOCK_TH +
8)`` is 0 or -1 and, with KF_L above 0, ``TRK_DRIFT >>> (LOCK_TH + 3)`` is
too, and clears it otherwise. The flag is also cleared by the
slot counter of hold-over once it reaches 2, and by both resets. With KF_L
0 it only reports the lock, which lets you check the loop against the
specification's bound without the lock's gains. It is
decided in the cycle in which the error leaves the engine, and the
counter is already clear in the next cycle, so the hold-over clear never
meets the reference that set it. While the flag is set, a CP error is
shifted by ``KF_P + KF_L`` and ``KF_I + KF_L``, and a reference error by
``KF_P - b`` and ``KF_I - b`` (not below 0), with ``b`` the smaller of KF_L
and KF_P. The residual uses the same proportional shift as the frequency
step, so the shift is kept with the error for the residual's stage. The
shift amounts come from the static settings and the flag through 4-bit
adders and a multiplexer ahead of the barrel shifters, and the residual's
difference is formed one stage later as ``e - step - rho`` so that no adder
follows the shifter in the first stage.

With KF_L 0 the lock changes nothing in the loop. ``dv/py/trk_loop_noise.py`` models
the loop at symbol level, with the DMRS phase of symbols 2 and 11 in every
slot scattering by a thirtieth of one CP measurement and a lock threshold of
twice that measurement's RMS ``sigma_1``. Over 3,000 slots with a random
channel power per slot it gives these frequency errors in units of
``sigma_1``:

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - KF_P, KF_I, KF_L
     - RMS, several paths
     - RMS, one path
     - largest, one path
   * - 3, 8, 0
     - 0.33
     - 0.42
     - 4.41
   * - 3, 8, 2
     - 0.14
     - 0.17
     - 1.34
   * - 3, 8, 3
     - 0.08
     - 0.10
     - 0.75
   * - 2, 6, 0
     - 0.53
     - 0.68
     - 7.50
   * - 2, 6, 3
     - 0.16
     - 0.20
     - 1.52

The one-path channel fades flat on both antennas, which gives the long tail
without the lock. A lock taken with KF_P 2 during a large pull-in can ring
for a few slots before it settles, so you should raise KF_P to 3 before you
set KF_L. In a copy of the ``trk_numerology`` top-level test that set KF_L 2
with KF_P 2 and KF_I 6 (not the committed test), the record phase of slot 2
turned 0.11 to 0.17 rad against the model, beyond the test's limits of 0.095
to 0.117 rad, so the specification's bound asks KF_L 0 with those gains.

The drift condition is there because of the drift that a pull-in leaves
in TRK_DRIFT. At the unlocked gains the CP correlation removes it within
about a slot. The locked loop is roughly half as fast: per slot its
proportional gain is about one half from the DMRS phase plus 14 times
``2^-(KF_P+KF_L)`` from the CP correlation, against 14 times ``2^-KF_P``
unlocked, and likewise for the drift. While it works the drift off, it
holds the frequency off by about the drift of one slot. Before the drift
condition, a run of the ``trk_pull_in`` top-level line on a copy of its
test that set KF_L 2 (not the committed test) locked at the end of slot 3
with TRK_DRIFT at -757 (about -76 Hz per slot), and the error stayed at
-37 to -92 Hz over slots 4 and 5 while TRK_DRIFT fell only to -432. The
drift limit of ``2^(LOCK_TH+3)``, 512 at LOCK_TH 6, is a drift of about
half the lock threshold per slot. The unit test ``gear`` measures the ratio
on the RTL (see Verification).

The specification recommends a pull-in at KF_P 2, KF_I 6 and KF_L 0, and
KF_P 3, KF_I 8, KF_L 2 and LOCK_TH 6 for tracking once LOCK reads 1
(section Tracking, Settings). The unit test ``lock_acq`` runs that sequence,
and ``lock`` runs the tracking settings from the start. In ``lock`` the loop
pulls in from 3,200 Hz under 100 ppm of drift, takes the lock in slot 7 once
TRK_DRIFT has come below 512, and keeps the frequency error within 39.8 Hz
in every symbol that ends while locked, a 1 kHz step included once the lock
has fallen and returned. At the top level, with the channel of
``trk_pull_in``, the tracking settings from the start pulled in from 2 kHz
only to an error of 100 to 300 Hz over slots 2 to 5 and never took the lock,
which is why the pull-in uses the faster gains.

The slip threshold of three quarters of a sample leaves a quarter of a sample
of hysteresis after each slip, so noise does not make the grid step back and
forth. A slip is requested two cycles after a symbol end and is taken at the
next symbol start, so at most one is requested per symbol. The compare waits
the extra cycle so that it sees the drift step of that symbol end, because a
compare before it would leave every slip one symbol late under drift. The
symbol timing checker asserts that the grid moves at most one sample per symbol and that
each window stays ``w`` samples before the end of its CP.

Records
-------

At the CP end of every symbol of a slot with a job the unit writes the
record of that context and symbol into one array of 28 words (context times
14 plus symbol). The phase record is the upper 16 bits of ``Phi`` (zero with
PHASE_EN clear) less the carrier phase of ``sym_cp_end_carrier`` corrected
for slips, the timing record is ``tau / 256`` saturated to 16 bits, and the
window timing is the upper 16 bits of its register. A slip is taken at a
symbol start, before both the window and the CP end of that symbol, so the
window timing written at the CP end is that of the window the symbol's
samples come from. The
slip correction is a 32-bit sum that adds CARRIER_PHASE for every late slip
and subtracts it for every early one. Each word also keeps whether PHASE_EN was set. A valid bit per
record, cleared by both resets, makes an unwritten record read zero.

The array has one read port, shared by the equalizer, the engine and the
chest. The equalizer's read always has the port and returns the phase and
the window timing in the next cycle, and a 32-bit register holds them from
then until the equalizer reads again, because a later read changes the
array's output. The timing field goes to the engine alone, for the DMRS
slope. The engine's read waits in any cycle in which the equalizer reads. The chest reads the window
timing of each DMRS symbol it measures, once, at the start of its job, in a
cycle that neither of the others takes, and ``trk_che_rec_window`` carries it
in the next cycle only. The chest's first pilot comes more than 100
cycles later, and the chest's checker asserts that the record is in by
then. The equalizer reads at most two
cycles in a row, once per element period, so an engine read waits at most
two cycles, and its two reads still finish long before the 16 angle steps.
The engine leaves the angle step only when both the angle and the two record
words are in, so a longer wait would only delay the item. The bound checker
asserts the two-cycle limit.

Hold-over and status
--------------------

A 17-bit counter counts slot starts and is cleared by every DMRS or SSB
measurement. HOLD is set while it is 2 or more, and LOST, with a one-cycle
``trk_lost_ev``, once it exceeds TRK_HOLD. UNLOCK is set while the magnitude
of TRK_TIME exceeds TRK_TLIMIT, with ``trk_unlock_ev`` as it rises. During
hold-over no reference arrives, so the frequency keeps adding its drift every
symbol and the timing its own drift, and slips go on as the timing asks.

The SSB timing reference is compared with the timing at the start of its
slot, which leaves out the sample-clock drift over the SSB's distance from
the slot start. At 10 ppm and 30 kHz that is under 0.01 sample pairs per
symbol of distance, but at the exaggerated drift of the ``ssb`` test it shows
as a record timing error of up to 0.17 sample pairs.

Resets
------

Both resets clear the loops, their results, the slip correction, the record
valid bits, the equalizer's held record, the captured references and the
engine. The first cycle after a
reset takes a reference and a record read like any other.

Area
----

The plan gives the CP buffer and the tracking records 6,144 bits together.
The chest's read of the records costs tracking one flip-flop, which holds
whether the record read was written since the last reset. The lock costs a
flag and the 5-bit shift kept for the residual's stage, and its two 4-bit
fields in TRK_CTRL cost control 8 flip-flops. To pay for them, the engine
reads the SSB capture's time in place instead of copying it into the item
(32 flip-flops). The bound checker's assertion that no SSB capture arrives
while the previous one's phase item still waits keeps that time stable
while the slope item uses it.

The window timing costs 16 bits in each of the 28 records (448), its 24-bit
register in tracking, and the 16-bit base in the chest, 488 bits in all.
The coarse synthesis of ``make synth`` counted 637,168 bits of storage for
the whole block with it, against 636,680 before and the limit of 640,000 in
the requirements. Only differences of window timings within one slot are
used, which lets the register and the records wrap instead of growing with
the drift.

The table counts every bit that tracking and symbol timing hold, arrays and
flip-flops, as the coarse synthesis of ``make synth`` (``syn/synth.ys``)
counts them. The records are kept once, and the engine shares their read
port with the equalizer, because a second copy would hold nothing new. A
measured item keeps only whether its sum was zero, not the sum itself, and
the unlock compare keeps the timing magnitude in 17 bits.

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - Item
     - Bits
   * - Records, 28 x 49
     - 1,372
   * - CP buffer in symbol timing, 96 x 32
     - 3,072
   * - Records and CP buffer, against the 6,144 bits of the plan
     - 4,444
   * - Flip-flops of tracking
     - 1,251
   * - Flip-flops of symbol timing
     - 695
   * - Everything the two units hold
     - 6,390

The CP buffer is as large as the CP correlation needs, 96 pairs of 8-bit
I/Q at 15 kHz. Ingress, with its own budget of 5,120 bits for the FIFO and
the NCO table, holds the FIFO of 16 x 112 bits (1,792) and 1,746 flip-flop
bits. Of these, 33 register the NCO increment for timing, and the four
fraction bits of ``x - dc`` add 48 in the differences and the complex
multiplier.

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - Multipliers
     - Count
   * - Tracking, 12 bits or wider (17 by 18)
     - 1
   * - CP correlator in symbol timing (8 by 8)
     - 4

Verification
------------

``make test-tracking`` builds ``tb_tracking`` around ``rfl_ingress``,
``rfl_symbol_timing`` and ``rfl_tracking`` in a closed loop, with the bound
checkers of all three (``rfl_ingress_nco_checker`` for the NCO continuity,
``rfl_symbol_timing_checker`` for the one-sample and ISI-free window rules and
``rfl_tracking_checker``). Its transmitter draws random QPSK on 288
subcarriers, builds each symbol with an inverse transform and its CP, restarts
the carrier phase at every useful part on its own sample count, adds a
frequency offset per received pair, two flat antennas and noise at about
26 dB, and delays the signal by a sample-clock drift: whole samples are
inserted or dropped between symbols and the fraction is applied to the
symbol as a cyclic delay. Its chest model transforms every received window,
forms the LS estimates against the transmitted symbol, and sends the DMRS
slope of symbols 2 and 11 at a lag of 12 subcarriers and their phase
product, or SSB products from symbols 3 and 5 with the slope at the SSB
path's lag of ``N / 64`` subcarriers. All references thus come from the
samples the units delivered.

The testbench checks the loops against the truth it applied. After settling,
the frequency error at every slot start must stay below 40 Hz (60 Hz in
``hold``), the grid must stay within one sample pair of the signal (1.25 under
the 300 ppm drift, 1.5 in ``window_wrap``) and every window must lie inside
the CP. For every symbol it reads the symbol's and DMRS symbol 2's records
through the equalizer's port, rotates the symbol's estimate as the equalizer
would, with the phase and window timing read, and requires the remaining
common phase against the DMRS estimate below 0.07 rad and the remaining
timing below 0.2 sample pairs. Between its own reads the testbench
reads random records through the same port, two cycles in a row and at least
eleven cycles apart as the equalizer does, so that the engine's record reads
have to wait. Every test must see at least 10 engine reads that wait.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Stimulus and checks
   * - ``open``
     - Loops off, 1,200 Hz offset, 3.5 GHz carrier. Every frequency
       measurement against the true residual (DMRS phase 10 Hz, SSB phase
       40 Hz, CP 100 Hz), every timing measurement against the true grid
       position (0.1 sample pairs), and every pair of records read back: the
       phase records must differ by the carrier word times the distance of
       their CP ends, to one LSB, and the window timings must be zero
   * - ``pull_in``
     - 3,200 Hz to pull in, then a 1 kHz step, 30 kHz
   * - ``pull_in_mu0``
     - 2 kHz, then a -700 Hz step, 15 kHz
   * - ``drift``
     - 3.5 GHz carrier, grid starting 2 samples late, sample clock 300 ppm
       off one way and then the other, many slips of both directions. In
       every settled slot the window timings of symbols 2 and 11 must differ
       by the grid's move against the signal, slips included, to within
       0.08 sample pairs plus nine times the error of TRK_TDRIFT against the
       true drift
   * - ``ssb``
     - SSB references only, every slot, 2.1 GHz carrier, 30 ppm drift
   * - ``hold``
     - A frequency ramp of 25 Hz per slot, then 8 slots without a job.
       TRACK_LOST must rise after exactly TRK_HOLD + 1 slot starts, the
       frequency must move by exactly 14 drift steps per slot, and LOST must
       clear when references return
   * - ``unlock``
     - A jump of 12 samples with TRK_TLIMIT at 2 samples: TIMING_UNLOCK must
       rise, and tracking must lock again
   * - ``gear``
     - KF_L 4 and LOCK_TH 6, noise three times as strong as in the other
       tests, 3.5 GHz carrier, 600 Hz to pull in. From slot 10 to 39 the lock must hold at
       every slot start and the RMS frequency error over every symbol must
       stay within 0.2 of the RMS error of the CP measurements over the same
       slots. The model above puts the loop at 0.33 without the lock and
       below 0.14 with it. Slots 40 to 42 have no job, and the lock must be
       clear at every slot start with HOLD set. An 800 Hz step in slot 52
       must clear the lock within two slots and the lock must return within
       eight. A soft reset in slot 60 must find LOCK set and clear it, with
       the checks of ``srst`` in the first cycle after it
   * - ``lock``
     - The recommended settings (KF_P 3, KF_I 8, KF_L 2, LOCK_TH 6), 3,200
       Hz to pull in, 100 ppm of drift with slips, 3.5 GHz carrier and a
       1 kHz step in slot 16. The lock must first rise by slot 10 and stay
       set for more than half of the settled symbols, it may rise only with
       TRK_DRIFT within its limit, and the frequency error must stay within
       240 Hz in every symbol that ends while it is set, except from the
       step until the lock has fallen
   * - ``lock_acq``
     - As ``lock``, but pulling in at KF_P 2, KF_I 6 and KF_L 0 and
       changing to the tracking settings when LOCK first reads 1
   * - ``window_wrap``
     - Loops off. From the middle of slot 3 the signal moves one sample
       later at every symbol, and a late SLIP at every symbol end makes the
       grid follow it, so the window timing passes 128 sample pairs (0x7FFF
       to 0x8000 in the record) in slot 12 while the timing record stays at
       0x7FFF. At least 3 pairs of records read must lie across that wrap.
       The estimates are not compared with the records, because the window
       timing follows the slips but not the signal's own move
   * - ``srst``, ``hwreset``
     - A reset of 1 to 30 cycles in slot 10 under drift and offset. In the
       first cycle after it a record read must return zero and every result
       must be clear. An SSB reference presented in that cycle must give
       exactly one timing and one frequency measurement, and its phase must
       reach TRK_DRIFT. Its slope sum lies on the positive real axis, so the
       timing error is zero and TRK_TIME and TRK_TDRIFT must stay exactly
       zero. The grid is started again and the loops must lock again

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - Figure (``make test-tracking``, seed 1)
     - Value
   * - Largest frequency error once settled, over ``pull_in``, ``pull_in_mu0``,
       ``drift``, ``ssb``, ``unlock``, ``srst`` and ``hwreset``
     - 25.7 Hz (``srst``, ``hwreset``)
   * - Largest common phase left after the record correction, all tests
     - 0.064 rad (``pull_in``), 0.043 rad (``drift``)
   * - Largest timing left after the record correction
     - 0.169 sample pairs (``unlock``), 0.134 (``ssb``), 0.063 (``drift``)
   * - Equalizer reads whose record's timing differs from its window timing
     - 759 of 771 (``drift``), 71 of 331 (``window_wrap``)
   * - Record pairs read across the 16-bit wrap, ``window_wrap``
     - 5
   * - Slips in ``drift``, with the window inside the CP throughout
     - 166
   * - Window timings of symbols 2 and 11 against the grid's move, ``drift``
     - 0.056 sample pairs at most over 20 slots, each with slips between
       the two symbols
   * - ``lock``: first slot with the lock, symbols ended while locked,
       largest frequency error while locked
     - slot 7, 256, 39.8 Hz against 240 Hz
   * - ``lock_acq``: the same
     - slot 3 (the change of gains), 298, 151.3 Hz against 240 Hz
   * - Measurement errors with the loops open (``open``): DMRS phase, SSB
       phase, CP correlation, DMRS slope, SSB slope
     - 6.5 Hz, 24.8 Hz, 75.8 Hz, 0.031 and 0.016 sample pairs
   * - Checker failures (NCO continuity, one slip per symbol, window inside
       the ISI-free part, no lost reference, engine read waits)
     - 0

The unit testbench holds no chest and no SSB detection, so the DMRS and SSB
sums in these tests come from the testbench's own estimates. Its chest model
turns the estimates of symbol 11 by the window timing difference to symbol
2 before their product, as the chest does. The testbench keeps its own window
timing from the slips that the grid takes and the TRK_TDRIFT steps at symbol
ends. Every read through the equalizer's port of a record it checks must
return exactly that window timing, or zero for a record not written since
the last reset, and every test must compare at least 40 such reads. The
testbench also keeps TRK_TIME at each CP end, saturated to 16 bits, as the
record's timing, and counts the reads in which it differs from the window
timing. ``drift`` and ``window_wrap`` must see at least 10 of them. It reads
every record it checks a second time through the chest's port, 1 to 24
cycles later, where it requires its own window timing for that record,
unless a CP end came in between. Every test must compare at least 10 such
reads.
The list runs every test on seed 1 and ``drift``, ``ssb``, ``srst`` and
``lock`` also on seed 2. The figures above are from one run of the list on
this RTL.

In ``gear`` (seed 1) the CP measurements scattered by 77.9 Hz RMS over slots
10 to 39 and the loop by 3.7 Hz, a ratio of 0.047. The lock held at all 30
slot starts, fell at slot 53 after the step and returned at slot 57, the
reset in slot 60 cleared it, and the largest record phase left was
0.029 rad. Run with ``+KF_L=0``, which keeps the loop's gains as without
the lock, the same test failed before the lock's drift condition was added:
nine record phase errors of 0.070 to 0.111 rad against the bound of 0.07 rad
and a frequency error of 49.0 Hz against 40 Hz, in slots 11 to 28, stopped
it at ten errors before the ratio was taken.
