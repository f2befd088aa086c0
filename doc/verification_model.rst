Reference model
===============

The reference model is the SystemVerilog package ``rfl_model_pkg`` in
``dv/model``. It is written from the interface specification alone and gives
the testbench three things: a transceiver that turns job descriptors into
two-antenna sample streams, an ideal receiver that predicts every beat of the
data stream in real arithmetic, and the bounds that decide whether a beat of
the block matches its prediction. Sequences, counters, cyclic-prefix lengths
and beat order are exact. Signal values are held to the bounds of the
specification.

Classes
-------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class or function
     - Use
   * - ``rfl_carrier``
     - Numerology, NRB, CRB0 and window advance. Gives the FFT size, CP and
       start of every slot symbol, slot length, slots per frame and the CARRIER
       and WINDOW register values.
   * - ``rfl_rect``
     - Rate-matching rectangle (RB0, NRB, symbol mask) and its register image.
   * - ``rfl_job``
     - Job descriptor. ``reg_word(addr)`` returns the staging or attach
       register value, ``valid(c)`` and ``pdsch_valid(c)`` apply the
       descriptor checks, ``is_pdsch_re`` and ``segments`` give the RE set and
       the filter segments.
   * - ``rfl_job_gen``
     - Constrained-random one- and two-layer jobs from its own seeded
       generator.
   * - ``rfl_wiener``
     - Eight coefficient sets and their noise biases, with a default design.
   * - ``rfl_chan_cfg``
     - SNR, CFO, delay profile, per-PRG precoding, interferer, DC offset,
       level and seed of the channel.
   * - ``rfl_transceiver``
     - OFDM transmitter, tapped-delay-line channel, interferer and 16-bit
       quantizer.
   * - ``rfl_ref_rx``
     - Ideal receiver: ingress, demodulation, estimation, noise covariance,
       MRC and MMSE-IRC.
   * - ``rfl_re_exp``
     - One expected beat: symbol, subcarrier, layer, tag, ``x``, SINR, and
       the ``q`` and ``g`` of its bound.
   * - ``rfl_bounds_ok``
     - Compares one beat of the block with its prediction. ``why`` stays
       empty when the beat is within bounds. ``rfl_bounds_pass`` returns the
       same decision as a bit.
   * - ``rfl_decode_beat``
     - Converts a data beat into real ``x``, SINR, symbol, subcarrier and
       layer.

Every random decision draws from a splitmix64 generator owned by the object,
seeded by its constructor, so two runs with the same seeds produce the same
samples and the same predictions. ``randomize()`` is not used.

Transmitter and channel
-----------------------

``gen_slot`` builds the slot's resource grid, modulates it and appends one
slot of sample pairs to ``samples``. The first pair is the first CP sample of
symbol 0. The grid holds:

* PDSCH symbols (QPSK, 16QAM or 64QAM of TS 38.211 section 5.1, unit average
  power, order chosen per job) on exactly the REs of ``is_pdsch_re``,
* the PDSCH DMRS of every port in use on every allocated RB of every DMRS
  symbol, with the sequence, ``delta`` and ``w_f`` of the specification and
  ``sqrt(CDM)`` times the amplitude of a PDSCH layer,
* an SSB (PSS, SSS, PBCH DMRS and random PBCH QPSK) placed from subcarrier
  ``12*RB0`` of the SSB rectangle in four symbols starting at the rectangle's
  first symbol, with ``transceiver.cell_id`` and ``ssb_index``,
* PDCCH QPSK with its DMRS on subcarriers 1, 5 and 9 of every CORESET RB.

REs of the CDM groups without data and of rate-matching patterns carry
nothing. The DMRS REs are cleared before the ports are added, so a DMRS
replaces anything else placed there, and two ports of one CDM group add up on
the same REs. Subcarrier ``k`` is placed at ``(k - 6*NRB)`` times the
spacing, the symbol is scaled by ``1/sqrt(N)`` and its CP is copied from its
tail. No carrier phase is applied, so the tests leave CARRIER_PHASE at 0.

The PDSCH layers and the DMRS of their ports go through a precoder ``W`` of
two transmit antennas. Without ``prg_precoder`` one layer goes out on the
first antenna and two layers on one antenna each. With ``prg_precoder`` each
PRG of the job (2 RB, 4 RB or the whole carrier) draws its own precoder, so
that every PRG sees a different effective channel: a random unit-norm vector
for one layer, and for two layers a random 2 x 2 unitary matrix (Gram-Schmidt
on a Gaussian matrix). Two layers share the power, so ``W`` carries a factor
``1/sqrt(2)`` and ``snr_db`` keeps its meaning of total received power over
noise. The SSB and PDCCH go out on the first transmit antenna only. Each (receive,
transmit) antenna pair gets its own tapped delay line, drawn again for every
slot. The first path has delay 0 and the others uniform delays up to
``max_delay_samples`` with an exponential power profile. Fractional delays
use a Hann-windowed sinc of eight samples each side. The tail of the previous
slot is kept, so consecutive slots join without a gap.

With ``interference`` set, an interferer is added before the CFO: white
Gaussian noise ``inr_db`` above the noise power, filtered by a two-tap filter
``(1, b)`` drawn for every slot (``|Re b|`` and ``|Im b|`` below 0.4, so its
power varies by a few dB across the carrier and from one RB group to the
next), received at antenna 1 and, times ``coupling`` with a random phase, at
antenna 0. ``true_cov`` gives the resulting noise covariance per RE in the
units of the demodulated values, for the checks of the estimate.

After the channel the transceiver adds white Gaussian noise, applies the CFO
as a phase ramp that runs on across slots, scales to the level, adds the DC
offset in input LSBs, rounds and saturates to 16 bits. The figures are
defined as follows:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Figure
     - Definition
   * - ``snr_db``
     - Ratio of the mean RE power (unit-power symbols through a channel of
       unit mean gain) to the noise power per RE, at each receive antenna.
   * - ``level_dbfs``
     - RMS of signal plus noise at full allocation, relative to 32768.
   * - ``dc``
     - Offset added to each antenna's I and Q after scaling, in LSBs.

``tx_re(tag, sym, sc, re, im, layer)`` returns the PDSCH symbol sent on a
layer of an RE of the last slot generated with that tag, before precoding. It
stops with an error for an RE that carried no PDSCH.

With the reset gain (GAIN 4) the 12-bit ingress output saturates at 2047, so
keep the level near -40 dBFS or lower the gain. Otherwise the block and the
model both clip, and the EVM stops reflecting the SNR.

Ideal receiver
--------------

Call ``push`` for every pair that the block accepts, in order, and
``set_ingress`` whenever ING_CTRL or NCO_FREQ changes. ``soft_reset`` clears
the NCO phase and the DC estimates as both resets do. The receiver keeps the
last 262,144 pairs, which is more than eight slots at 15 kHz. ``predict``
stops with a fatal error if it needs a pair that was not pushed or has been
overwritten.

The ingress follows the arithmetic of the specification's Sample input. Per
component the pair continues as ``x - dc``, with the estimate from before
this pair rounded to the nearest multiple of ``2^-4`` and the difference
saturated to -32768 and 32767.9375. The estimate is kept in real arithmetic
and then updated by ``(x - dc) * 2^-s`` with its unrounded value. The
derotation uses the phase before this pair's increment, so the first pair
after a reset is not rotated. The gain's output is rounded to whole units and
saturated to -2048 and 2047. Both roundings take halves up, because the
specification does not say how a tie is rounded and the Ingress document
states halves up.

The gain's output is rounded only while ``round_output`` is set, which tells
the receiver that it derotates at the block's own NCO phase. Rounding at any
other phase would add a second rounding noise, independent of the block's,
so the receiver then keeps the unrounded value, which is the mean of the
block's. The testbench clears ``round_output`` while ``ideal_nco_offset`` is
not zero, and from the first TRK_CTRL write with FREQ_EN set to the end of
the test, because the loop's frequency stays in the NCO after FREQ_EN is
cleared.

The specification allows the derotation an error below ``2^-11`` of full
scale, so near a tie the block may round the other way. At NCO phase 0 the
block rounds positive ties down. With NCO_FREQ 0 and a DC estimate whose
rounded fraction is one half, every sample of that component is a tie, and
the model's samples then differ from the block's by one unit on about half
of them. The difference lands on the subcarriers near the carrier's centre
(see ``pdcch_overlap_60`` in the README's known issues).

``predict(c, job, slot_first_pair, w, res)`` demodulates every PDSCH symbol
of the job from the window ``w`` samples before the end of its CP, counting
``slot_first_pair`` in pushed pairs, and rotates bin ``m`` of the N-point
transform by ``exp(+j 2 pi m w / N)``, which is the specification's
transform of the useful part. ``predict_shifted`` takes an extra per-symbol
shift for slips and lost pairs within the slot. For every DMRS symbol and
port in use it then forms the despread pilots with the port's ``delta`` and
``w_f``, the segment filter with the left, right and interior sets, and the
residuals. Each residual vector adds ``b(n) e e^H`` to the noise covariance
``R`` of its RB group, with ``b(n)`` the noise bias of the set that smoothed
the pilot, and ``R`` is the mean over the group's pilots of both ports. Each
PDSCH symbol uses the DMRS symbol of the specification's nearest-DMRS rule,
for both the channel and the covariance. One layer is equalized by MRC with
``sigma^2 = (R00 + R11) / 2``, two layers by MMSE-IRC with
``A = H H^H + R``, the inverse as ``adj(A) / det(A)``, the unbiased ``G``
and ``SINR = nu / (1 - nu)``. The result lists one ``rfl_re_exp`` per beat in
stream order. The last prediction's demodulated grid, estimates per layer and
antenna, covariances, noise variances, FFT steps and DMRS choice stay
readable in ``y_re``, ``h_re``, ``cov00`` to ``cov01_im``, ``noise_var``,
``fft_step`` and ``dmrs_used`` for diagnosis.

``enumerate(c, job, res)`` gives the same beats with values zero and needs no
samples. Tests that only check order and tags use it.

Where the specification leaves a choice, the model takes the following one.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Model
   * - DC estimate used for a pair
     - The estimate before this pair's update.
   * - Noise variance for a data symbol
     - From the same DMRS symbol as its channel estimate.
   * - ``P_a`` of the FFT rounding step ``q``
     - The largest I or Q part over all N bins of the transform of the
       Demodulation formula, window advance removed, before any bin is
       dropped.
   * - SINR when ``nu`` reaches 1 or the noise is 0
     - 10^12, which the beat format saturates.
   * - Filter at a pilot for the residual
     - The set and window of the pilot's own RB, row ``k mod 12`` of the
       first subcarrier of its pair.
   * - PDSCH symbols counted for the nearest-DMRS rule
     - Every symbol of the PDSCH mask in ``[l, d_n]``, whether or not it
       carries a PDSCH RE.
   * - RB group without pilots
     - Covariance 0, which never reaches a beat because such a group has no
       PDSCH RE.

Tracking measurements
---------------------

The ideal receiver forms the two tracking measurements that a test can
predict from its own samples, on windows that the test gives it.

``cp_error_hz(c, first, l, sd)`` returns the frequency error of the CP
correlation of symbol ``l`` whose CP starts at pair ``first``, as the
specification's Tracking section defines it: the CP samples before the
window on both antennas against the samples N later, each part rounded to
8 bits as ``round(x / 16)`` and saturated. The samples carry no offset, so
the result is the noise of the measurement, to which the test adds the
residual that the block's TRK_FREQ left. ``sd`` is the deviation that the
two sides' independent 8-bit rounding gives the error.

``dmrs_phase_turns(c, job, p, d, first_p, first_d, time_p, time_d, sd,
pilot, power)`` returns the angle in turns of the DMRS phase between DMRS
symbols ``p < d`` whose windows start at pairs ``first_p`` and
``first_d``. It demodulates both symbols, despreads every pilot with the
port's ``w_f``, turns it by the symbol's window timing ``time_p`` or
``time_d`` (1/256 sample pairs) at the middle subcarrier of its CDM pair,
and sums the turned pilots per antenna, layer and 8-RB chunk of the
carrier. The angle is that of the sum over chunks, antennas and layers of
``S_d conj(S_p)``. ``sd`` is the deviation that the FFT rounding of both
symbols gives the angle, with each pilot off by ``q^2 / 12`` per part.
``pilot`` returns the angle of the same products taken pilot by pilot, and
``power`` the power of symbol ``p``'s pilots per chunk, which the tests
print.

The test that predicts the DMRS step (``rfl_test_trk_drift_selective``)
completes the specification's formula itself. The window timing
difference is the net slips between the two CP ends plus the TRK_TDRIFT
added at each symbol end between them, the residual phase is that which
the block's TRK_FREQ of each symbol leaves between the two window middles,
and the records add the carrier phase between the CP ends and take off
``Phi``. With PHASE_EN set the test follows ``rho``: each CP or DMRS error
``e`` moves it by ``2^-KF_P`` of the way toward ``e - e 2^-KF_P``, and
``Phi`` adds ``rho`` once per pair, with ``rho`` changing at the symbol
end. The same ``rho`` and the residual give each symbol's predicted
common phase against its DMRS symbol. The TRK_TDRIFT added at the symbol
ends between the symbol and its DMRS symbol, less the drift that the
transmitter applied over the same symbols, gives its predicted ramp.

Where the specification leaves a choice, the test takes the following one.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Model
   * - "The frequency step just taken" in the move of ``rho``
     - ``e 2^-KF_P``, the step that the error itself makes, without the
       drift step of the symbol end.
   * - When a CP error moves ``rho``
     - At the end of its symbol. A DMRS error moves it before or after the
       CP error of the step in which it lands, whichever fits.
   * - TRK_TDRIFT added at a symbol end
     - The value read in that symbol, or the next symbol's read where a
       timing measurement changed it in between, whichever fits the DMRS
       step. For the ramp of a data symbol, the middle of the two, with
       half their difference added to the ramp's tolerance.
   * - Window timing rounding
     - Real-valued, without the records' rounding to 1/256 sample pairs.

Error bounds
------------

``rfl_bounds_ok`` applies the bounds of the specification's Equalization
section to one beat in their statistical form (the FFT's error counted as
``4 q`` per part), with ``|x|`` and ``S`` the model's magnitude and SINR,
``q`` the FFT rounding step of the beat's symbol, ``g`` the norm of its
equalizer row (``1/|h|`` for one layer), ``C`` the sum of the coefficient
magnitudes of the row that formed the subcarrier's estimate (``row_sum``,
taken in ``predict`` from the same set, window and taps as the filter) and
``||x||`` the norm of the model's ``x`` over the RE's layers (``x_norm``).
Before the comparison the model's values are saturated to the beat format
(I and Q to -8 to 32767/4096, SINR to 0 to 65535/16), because the block
saturates them in the same way. The SINR figures measured against the sent
symbols use the saturated ``x`` of the model as well, because an unsaturated
value near a singular channel would count an error that no beat can carry.
A beat outside its bound is reported with ``S``, ``|x|``, ``q``, ``g``,
``C`` and ``||x||``. The testbench checks order, symbol, subcarrier, layer
and tag exactly.

Wiener sets
-----------

``make_default`` designs eight sets as real MMSE interpolators for delays
spread uniformly over 0 to 40/2048 of the symbol at a design SNR of 20 dB.
Every row is constrained to taps summing to one, so that a flat channel is
passed without bias. ``make_for(lo, hi, snr_db)`` designs the same layout for
another delay range given as fractions of N. Pilot positions assume the DMRS
offset ``delta = 0``, so ports with another offset see a small interpolation
error in the block and in the model alike. Set 5 is designed at 5 dB instead
of 20 dB: with two taps on the RB's own two pilots a 20 dB design nearly
reproduces each pilot, and its residual keeps only about 1 % of the pilot
noise, too little to estimate the noise from.

.. list-table::
   :header-rows: 1
   :widths: 10 15 75

   * - Set
     - DMRS type
     - Use
   * - 0
     - 1
     - Interior, eight taps, the RB's own pilots at taps 2 to 4
   * - 1
     - 1
     - Left edge, the RB's own three pilots only
   * - 2
     - 1
     - Right edge for segments of at least three RBs, own pilots at taps 5
       to 7
   * - 3
     - 1
     - Right edge for segments of two RBs, own pilots at taps 3 to 5
   * - 4
     - 2
     - Interior, six taps, own pilots at taps 2 and 3
   * - 5
     - 2
     - Left edge, the RB's own two pilots only
   * - 6
     - 2
     - Right edge for segments of at least three RBs, own pilots at taps 4
       and 5
   * - 7
     - 2
     - Right edge for segments of two RBs, own pilots at taps 2 and 3

The left edge sets use only the RB's own pilots because a one-RB segment
leaves no other pilot in the window. The right edge set has to know where its
RB sits in the window, and that changes when a segment is shorter than the
window, hence the two variants. The generator picks the short variant for
PRG 2 RB, and for PRG 4 RB and wideband it trims every two-RB segment to one
RB (switch this off with ``sets_aware = 0``).

Each set gets its own noise bias ``2 / rho``, with ``rho`` the mean noise
factor of the residual at the RB's own pilots in the window position the set
was designed for, because a despread pilot carries half the noise power of
an RE. The firmware model writes them to NBIAS0 to NBIAS7. A set used in
another position (an interior set in a segment shorter than its window) or
on a port with ``delta`` not 0 gets a slightly different factor. The edge
sets also amplify the interpolation error of a frequency-selective channel
into the residual, so the estimate of ``R`` is reliable where interior sets
dominate (long segments, large RB groups) and too large in short segments.
The block and the model share these effects, so they do not affect the
comparison.

Random jobs
-----------

``random_job(c, frame, slot, tag)`` returns a valid job with PDSCH, with two
layers in ``pct_two_layers`` percent of the jobs.
It draws mapping type A with the DMRS at symbol 2 or 3 and zero to three
additional DMRS at the positions of TS 38.211, or mapping type B with the
DMRS on the first PDSCH symbol. Allocations are the whole carrier, one run
touching RB 0 or the last RB in some jobs, or runs with gaps. The DMRS type,
CDM groups without data (1 to 2 for type 1, 1 to 3 for type 2), port, NSCID,
N_ID, PRG, RBG (2 to 16) and modulation order are drawn uniformly. A
two-layer job draws PORT1 uniformly among the other ports of the CDM groups
without data.

CORESETs occupy symbols 0 to 2, an SSB of 20 RBs occupies four symbols, and
rate-matching patterns cover up to eight RBs anywhere. SSB and CORESET
symbols never include a DMRS symbol, because the transmitter would otherwise
overwrite DMRS REs that the specification still counts as pilots. The
percentages ``pct_pending``, ``pct_ssb``, ``pct_coreset``, ``pct_rm`` and
``pct_type_b`` set how often each feature appears.

SSB model
---------

The SSB model in ``rfl_model_ssb.svh`` generates cells as the SSB path sees
them and predicts what the block must report for them. It is used on its own
for cell-search captures and, through the transmitter's ``air`` handle, added
to the carrier's received signal in connected mode.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class or function
     - Use
   * - ``rfl_ssb_cfg``
     - SSB_CFG in model terms: spacing, case, L and SHIFT. Gives the CP and
       start of every SSB-numerology symbol of a half frame, the first symbol
       of SSB ``i`` (TS 38.213 section 4.1), ``i_SSB``-bar for an index and
       half frame, and the register word.
   * - ``rfl_ssb_grid``
     - The 240 x 4 SSB grid: PSS, SSS, PBCH DMRS from ``c_init`` of N_ID and
       ``i_SSB``-bar (TS 38.211 section 7.4.1.4.1) and random PBCH QPSK on the
       REs of section 7.4.3.1.
   * - ``rfl_ssb_cell``
     - One cell: N_ID, gain, half-frame timing and period, transmitted SSB
       indices and its own tapped delay line. ``render`` adds its received
       signal to a sample range, ``truth`` gives the expected results of one
       of its SSBs.
   * - ``rfl_ssb_air``
     - The cells on the air for one SSB_CFG.
   * - ``rfl_ssb_capture``
     - A stand-alone capture: cells, white noise, CFO, level and 16-bit
       quantization, without a carrier.
   * - ``rfl_ssb_chain``, ``rfl_ssb_transform``
     - The mixer and half-band chain of the specification in real arithmetic,
       evaluated at any sample times, and the 256-point SSB transform of the
       decimated stream, on the ingress output kept by a reference receiver
       or on any stream the model renders.
   * - ``rfl_ssb_sss_power``
     - The mean ``|Y|^2`` over the SSS REs of a set of cells alone, through
       the transform, for SS-RSRP and the interference of SS-SINR.
   * - ``rfl_pbch_expect``
     - The PBCH REs of one SSB in stream order with ``y``, the local estimate
       ``h`` and the noise variance of every packet.

An SSB symbol is modulated at its own spacing with ``1/sqrt(N)`` per RE
(``N`` 2048 for 15 kHz and 1024 for 30 kHz at 30.72 Msps). Subcarrier ``k``
lies at ``SHIFT * 7.5 kHz + (k - 120)`` SSB spacings, and every subcarrier's
phase restarts at the start of the symbol's useful part, as the carrier's own
symbols do. The SSB therefore needs no alignment with the carrier's grid, and
both spacings work on both carrier spacings. The cell's channel is the
transmitter's tapped delay line, drawn once per cell from its seed. A PBCH
payload is drawn from the cell's seed and the SSB's position, so the same SSB
is rebuilt exactly whenever it is needed.

Expected results
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Result
     - Model
   * - N_ID, index, half frame
     - The cell's own. ``i_SSB``-bar is ``i + 4 HF`` with L 4 and ``i`` with
       L 8.
   * - HF_TIME
     - Sample time of the half frame's first sample plus the power-weighted
       mean delay of the cell's paths over both antennas.
   * - SS-RSRP
     - The specification's ``S / 256``: the cell rendered alone through its
       channel and transformed in its own SSS window, ``|Y|^2`` averaged over
       the 127 SSS REs and both antennas, scaled by ``(s g)^2`` with ``s``
       the input LSBs per unit amplitude and ``g`` the ingress gain. The
       chain's passband response is therefore part of it.
   * - SS-SINR
     - ``S / N`` with ``N`` the receiver noise on the SSS REs (the noise per
       sample times the chain's power gain at each RE and its aliases,
       averaged over the SSS REs) plus every other cell on the air rendered
       together without noise and transformed in the measured cell's SSS
       window, as TS 38.215 section 5.1.5 counts it. Other cells whose
       symbols overlap the window only in part therefore count with the
       energy they actually put on those REs.
   * - PBCH ``y``
     - The SSB transform of the specification (SSB transform section) on the
       reference receiver's ingress output: the mixer with its phase 0 at the
       useful part's first sample, the HB1, HB2 and, for a 15 kHz SSB, HB3
       taps of the specification's table evaluated as one centred filter at
       every ``D``-th sample time from that sample on, and the 256-point
       transform of those 256 values. All of it is in real arithmetic, so the
       block's rounding, the capture's included, is left to the bounds.
   * - PBCH ``h``, noise
     - The mean of the LS estimates at the RB's three PBCH-DMRS REs, and
       ``3/2`` times the mean squared difference of the LS estimates from
       their RB's mean, over the symbol and both antennas.

The per-RE SNR of a cell is its channel power at unit amplitude over the
noise per sample, which is the transmitter's ``snr_db`` definition. In a
capture the level sets the RMS of a cell's SSB symbols plus noise.

Bounds
~~~~~~

The testbench holds the SSB results to the specification's result bounds
(SSB path, Result bounds). ``S`` is the model's SS-RSRP above, and ``N`` the
model's noise and interference (``S`` over the model's SS-SINR) plus 3, the
capture buffer's rounding noise of 768 divided by 256. The constant is
``CaptureNoise`` of ``rfl_test_ssb``, and ``bound_sinr`` gives the resulting
``rho``, which every bound below uses, the FFO bound included. The
specification's ``N`` adds the rounding of the whole SSB path (``Q``) and a
share of ``S``, so the testbench's ``N`` is the smaller. Its SS-RSRP, FFO
and PBCH ``y`` and ``h`` bounds are therefore narrower than the
specification's, and its SS-SINR bound lies higher, with a stricter lower
end and a looser upper end. The model's side of each check is as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Result
     - Check
   * - HF_TIME
     - Within 2 samples of the model's.
   * - PEAKn_FFO
     - Within four deviations of the true offset at that ``rho``
       (``ssb_half_sc``). In the cell-search captures it is printed, not
       checked.
   * - SS-RSRP, SS-SINR
     - Within the specification's four-deviation bounds around the model's
       ``S`` and ``N``, at every SS-SINR, in searches and in connected mode.
       For a cell at -19 dB the upper bound lies 10.4 dB above the model's
       SS-SINR, and the lower bound is 0.
   * - MEASc_TIME
     - Equal to the nominal PSS time of the grid, plus the neighbour's
       programmed offset.
   * - PBCH ``y``
     - On SSB subcarriers 8 to 231, after removing one phase and one phase
       slope per packet, within ``0.1 |v| + 0.03 rms + 2^(E+1)`` of the
       model per antenna, with ``rms`` over the packet, plus
       ``4 sqrt(768)`` for the capture's rounding and
       ``4 rms sqrt(2 D s / N)``, where ``s`` is the share of the model's
       per-RE power (serving cell, other cells and noise) that comes from
       cells whose PSS lies before the serving cell's or more than the CP
       less ``D`` samples after it. The slope is the
       window advance, searched from -16 to +16 samples in steps of 0.05 by
       the largest coherent sum of ``y y_model*``, and must lie within 1
       sample of 0, with a quarter sample for the search's step.
   * - PBCH ``h``
     - The same bound on RBs 1 to 18. RB 0 and RB 19 average DMRS outside the
       chain's passband.
   * - PBCH noise variance
     - At least 0.7 times the model's value over RBs 1 to 18 times their
       share of the symbol's DMRS REs, less one LSB, or the saturated field
       when that is smaller. PBCH words stand for ``v * 2^(2E + 4)``.
   * - PBCH decisions
     - On RBs 1 to 18, the MRC of the block's ``y`` and ``h`` falls in the
       model's QPSK quadrant wherever the model's is 0.25 or more from an
       axis.
   * - PBCH exponent
     - When MEAS0_STATUS.VALID was set and MEAS0_RSRP not 0 at the check
       after the previous occasion, every PBCH packet of the occasion has
       ``E = floor(p / 2) - 6``, limited to 3 to 15, with ``p`` the highest
       set bit of that MEAS0_RSRP. Otherwise ``E`` is free.

The phase is removed because the mixer's phase at the window is left open
by the specification.

Cross-check against py3gpp
--------------------------

``dv/model/model_export.sv`` writes the model's data into a folder,
``dv/py/check_model_py3gpp.py`` compares it with py3gpp and NumPy, and
``dv/py/check_mmse_numpy.py`` checks the two-layer equalizer and the noise
covariance against a floating-point NumPy MMSE reference.
``scripts/check_model.sh`` runs all three. By hand, from the repository root:

.. code-block:: sh

   verilator --binary --timing -Wno-lint -Wno-style -Idv/model \
       dv/model/rfl_model_pkg.sv dv/model/model_export.sv \
       --top-module model_export -Mdir build/model
   mkdir -p build/model/out
   build/model/Vmodel_export +outdir=build/model/out
   python3 dv/py/check_model_py3gpp.py build/model/out
   python3 dv/py/check_mmse_numpy.py build/model/out

The scripts need py3gpp and NumPy (``pip install py3gpp numpy``). It exits
with a non-zero status if a file is missing, empty or unparsable, if py3gpp
cannot be imported, or if any comparison exceeds its tolerance.

.. list-table::
   :header-rows: 1
   :widths: 24 50 26

   * - Check
     - Compared with
     - Tolerance
   * - Gold sequence
     - ``nrPRBS`` for 40 random ``c_init`` and offsets up to 6000
     - exact
   * - PDSCH DMRS ``c_init``
     - the formula of the specification in Python integers
     - exact
   * - PSS, SSS
     - ``nrPSS``, ``nrSSS`` for 17 cell IDs
     - exact
   * - PBCH DMRS, modulation
     - ``nrPBCHDMRS``, ``nrSymbolModulate`` for QPSK, 16QAM and 64QAM
     - 1e-6
   * - CP lengths, symbol starts, slot length, slots per frame
     - ``nrOFDMModulate`` information at 30.72 Msps, ``nrCarrierConfig``
     - exact
   * - OFDM modulation of a slot
     - ``nrOFDMModulate`` times ``sqrt(N)``, both numerologies
     - 1e-6 of RMS
   * - Demodulated grid
     - ``nrOFDMDemodulate`` per symbol at the same window (which also takes
       the window advance out), and the sent grid
     - 1e-6 of RMS
   * - Default Wiener sets
     - row sums, unused taps zero, and each set's noise bias recomputed
       from the exported taps
     - 4/1024, 1 LSB
   * - MRC
     - NumPy unbiased one-layer MMSE, 200 random 2x1 cases
     - 1e-9 relative
   * - MMSE-IRC (``check_mmse_numpy.py``)
     - NumPy ``inv`` of ``H H^H + R``, the unbiased equalizer, and the SINR
       again from the MMSE error covariance ``(I + H^H R^-1 H)^-1``, 300
       random 2x2 cases with random Hermitian ``R``
     - 1e-9 relative
   * - Receiver cases
     - a NumPy receiver written from the specification, fed with eight
       received slots (four of one layer, four of two, two of them with an
       interferer), from ingress with DC, NCO and gain through demodulation,
       despreading per port, filter, covariance, DMRS choice, MRC or
       MMSE-IRC (``numpy.linalg.inv``) to ``q``, ``g``, ``C`` and
       ``||x||``, stage by stage and beat by beat
     - order exact, values 1e-6 relative
   * - Noise covariance (``check_mmse_numpy.py``)
     - the true covariance of noise and interferer per RB group, two
       slots with an interferer, full allocation, wideband, RB groups of 8
     - mean over the groups within 0.1 of the trace, every group within 0.5
   * - Transceiver loopback
     - the transmitted symbols, 12 random slots at 20 dB SNR, about half of
       them with two layers
     - mean of measured minus predicted error power within 4 dB, every
       slot's EVM below -8 dB with one layer and -5 dB with two

The SSB model has its own export, ``dv/model/ssb_export.sv``, and script,
``dv/py/check_ssb_py3gpp.py``. ``scripts/check_model.sh`` builds and runs
both after the checks above.

.. list-table::
   :header-rows: 1
   :widths: 24 50 26

   * - Check
     - Compared with
     - Tolerance
   * - SSB grid
     - ``nrPSS``, ``nrSSS``, ``nrPBCHDMRS`` at ``nrPSSIndices``,
       ``nrSSSIndices`` and ``nrPBCHDMRSIndices``, PBCH QPSK at exactly
       ``nrPBCHIndices``, 16 cell IDs
     - 1e-6
   * - Burst timing
     - TS 38.213 section 4.1 written again in Python, with the CP lengths of
       ``nrOFDMModulate``, cases A, B and C with L 4 and 8, and ``i_SSB``-bar
     - exact
   * - SSB waveform
     - a direct NumPy sum for whole and fractional shifts at both spacings,
       and ``nrOFDMModulate`` times ``sqrt(N)`` where the shift is a whole
       number of subcarriers
     - 1e-6 of RMS
   * - SSB transform, PBCH REs, estimates and noise
     - a NumPy DFT of the exported ingress output after the same band limit,
       and the specification's formulas, RE order of ``nrPBCHIndices``, four
       faded captures
     - 1e-6
   * - Truth
     - mean delay, RSRP and SINR recomputed from the exported paths and taps,
       and at 6 dB against the RSRP and noise measured on the SSB's own
       transform (its empty REs)
     - 1e-6, then 1 dB and 1.5 dB
   * - PBCH loopback
     - the transmitted PBCH QPSK at 40 dB
     - every RE decided right

Another export, ``dv/model/cellsearch_export.sv``, draws the 100 captures of
the top-level cell-search test exactly as the test does and writes the
model's transform of every SSB in them, for the floating-point study of the
SSB timing estimators in ``dv/py/cellsearch_timing.py`` (``make
cellsearch-study``). It is a design study, not a check, and is not part of
``scripts/check_model.sh``.

The NumPy receiver follows the same reading of the specification as the
model, so it catches coding faults but not a misreading shared by both. The
SINR identity of the MMSE-IRC check does not use the specification's
formula, so it also checks that reading. The loopback check is a sanity
check of the whole chain. Its predicted error power (the mean of
``1/SINR``) leaves out the estimation error and carries the noise-bias
effects described above, so the tolerance is loose. With two layers the
error power is set by the few REs whose 2 x 2 channel is nearly singular,
hence the looser EVM limit.

The two-layer checks were also run on a copy of the model with the sign of
the imaginary part of ``A01`` flipped in ``irc``. The MMSE-IRC check, the four
two-layer receiver cases and the loopback then fail, with relative errors of
``x`` up to 8, so a fault of the model's equalizer does not pass unseen.
