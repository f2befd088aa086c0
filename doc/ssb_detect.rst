SSB detection
=============

SSB detection (``rfl_ssb_detect``) identifies and measures cells from the
SSB symbols that the FFT transforms out of the capture buffer. In a search it
takes the PSS candidates of PSS search one at a time, asks the FFT for the
candidate's four SSB symbols, finds N_ID1 from the SSS and the SSB index from
the PBCH DMRS, and reports the cell, its half-frame timing, frequency offset,
SS-RSRP and SS-SINR per peak-list entry. With the grid running it measures the
serving cell and up to four neighbours in every SSB occasion, gives tracking
its phase and timing references, and sends the serving cell's PBCH resource
elements with their channel estimates on the control stream.

All arithmetic works on 10-bit I/Q, except the window ramp removal, which
rotates the FFT's 12-bit words by 11-bit sines. No product has both operands
of 12 bits or wider, so the unit adds no multiplier to the budget of 12-bit
multipliers. Long accumulations are add-only, and the few divisions run
through one serial divider.

The unit is built from these modules:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - ``rfl_ssb_seq``
     - Sequencer: one job at a time (a search candidate or a connected-mode
       occasion), SSB requests to the FFT, the order of the search steps
   * - ``rfl_ssb_cand``
     - Candidate acceptance and replacement, peak-list results, search end
   * - ``rfl_ssb_sched``
     - Occasions of the serving cell on the grid, neighbour order, PBCH jobs
   * - ``rfl_ssb_derot``
     - Removal of the phase ramp of a connected-mode window's advance
   * - ``rfl_ssb_front``
     - Exponent alignment to 10 bits, RE classification, PSS and SSS signs
   * - ``rfl_ssb_sss``
     - Correlation over the 336 N_ID1 hypotheses
   * - ``rfl_ssb_smooth``
     - In-place smoothing of a stored channel reference
   * - ``rfl_ssb_stats``
     - Signal correlation over eight subcarrier lags, noise and phase slope per cell
   * - ``rfl_ssb_dmrs``
     - PBCH DMRS sequences and the search over the 8 SSB-index hypotheses
   * - ``rfl_ssb_final``
     - SSS test, timing, frequency offset, RSRP and SINR (one CORDIC, one
       serial divider)
   * - ``rfl_ssb_store``
     - The three RAMs of the working store and the choice of their users
   * - ``rfl_ssb_pbch``
     - Serving-cell PBCH store, RB estimates, noise variance, output items,
       tracking phase
   * - ``rfl_ssb_meas``
     - MEAS result sets and tracking references
   * - ``rfl_ssb_mseq``
     - Lookup of the PSS and SSS m-sequences, computed at elaboration. One
       lookup of ``x0`` and ``x1`` serves the input stage, the smoothing, the
       passes and the SSS correlation, which never run at the same time

The control-stream output stage ``rfl_buffers_cstream`` is described at the
end of this page.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 14 54

   * - Port
     - Width
     - Function
   * - ``pss_cand_valid``, ``pss_cand_entry``, ``pss_cand_pos``,
       ``pss_cand_nid2``, ``pss_cand_rot``, ``pss_cand_metric``
     - 1, 2, 10, 2, 16, 16
     - Candidate strobe, cannot be refused. ``pss_cand_time`` is not used:
       windows are placed from the capture writes
   * - ``pss_peak_new``
     - 4
     - Entries that receive a new peak or move down one place; their results
       move with them, and the new peak's entry starts without one
   * - ``pss_cap_wr``, ``pss_cap_wr_addr``, ``pss_cap_wr_time``
     - 1, 10, 32
     - Capture writes, the time base of every window
   * - ``pss_search_busy``, ``pss_search_end``
     - 1
     - Search window; a rising ``pss_search_busy`` clears all results
   * - ``ctl_search_det``
     - 16
     - DET_THRESH
   * - ``ctl_ssb_mu``, ``ctl_ssb_case``, ``ctl_ssb_l8``
     - 1, 2, 1
     - SSB_CFG
   * - ``ctl_serv_*``, ``ctl_nbr_*``, ``ctl_ssb_share``
     - see SSB_SERV, NBRj
     - Connected-mode cells
   * - ``ctl_slot_job``, ``ctl_slot_ctx``, ``ctl_ctx_desc``
     - 1, 1, 2 descriptors
     - Job of the current slot, for its PBCH flag and tag
   * - ``sym_slot_start``, ``sym_frame``, ``sym_slot``, ``sym_slot_time``,
       ``sym_mu``
     - 1, 10, 5, 32, 1
     - Grid
   * - ``sym_win_valid``, ``sym_win_first``, ``sym_win_last``,
       ``sym_win_mu``
     - 1, 1, 1, 1
     - Main windows as symbol timing sends them to the FFT, for the room
       left for neighbour symbols
   * - ``ssb_fft_req_*``, ``fft_ssb_req_ready``
     - 1, 10, 16, 16
     - SSB request: position, rotation and start phase
   * - ``fft_ssb_skip``, ``fft_ssb_valid``, ``fft_ssb_ant``, ``fft_ssb_sc``,
       ``fft_ssb_data``, ``fft_ssb_exp``, ``fft_ssb_last``
     - 1, 1, 1, 8, 24, 4, 1
     - SSB result words; ``fft_ssb_exp`` is unsigned, a word ``w`` stands
       for ``w * 2^exp`` in units of the SSB transform
   * - ``ssb_seq_req_*``, ``seq_req_ready``, ``seq_out_*``,
       ``ssb_seq_out_ready``
     - 31, 17, 7, 24
     - Sequence generator user 1
   * - ``ssb_res_detected``, ``ssb_res_nid``, ``ssb_res_index``,
       ``ssb_res_half``, ``ssb_res_hf_time``, ``ssb_res_rsrp``,
       ``ssb_res_sinr``, ``ssb_res_ffo``
     - per entry: 1, 10, 3, 1, 32, 32, 16, 32
     - Peak results, entry ``e`` at ``[e*W +: W]``; fields other than
       DETECTED are valid only with DETECTED
   * - ``ssb_search_done``
     - 1
     - The window has ended and its last candidate is finished
   * - ``ssb_meas_valid``, ``ssb_meas_time``, ``ssb_meas_rsrp``,
       ``ssb_meas_sinr``, ``ssb_meas_count``, ``ssb_meas_skipped``
     - per cell: 1, 32, 32, 16, 16, 1
     - MEAS sets, cell 0 serving and 1 to 4 neighbours
   * - ``ssb_meas_post``, ``ssb_skipped``
     - 1
     - A result was posted, or a cell was skipped
   * - ``ssb_trk_valid``, ``ssb_trk_phase``, ``ssb_trk_slope``,
       ``ssb_trk_time``
     - 1, 32, 32, 32
     - Tracking references of a serving occasion
   * - ``ssb_pbch_drop``, ``ssb_pbch_none``, ``ssb_pbch_none_ctx``
     - 1, 1, 1
     - PBCH_DROP event; a PBCH job ended without a final packet
   * - ``ssb_cs_*``, ``cs_ssb_ready``
     - item
     - PBCH items to the control-stream stage

Scale and the input stage
-------------------------

Every word ``w`` of a cell (12-bit I and Q, exponent ``e``) is brought to a
common scale as

``v = round(w * 2^(e - r - 3))``, half to even and saturated to 10 bits,

so ``v`` stands for ``v * 2^(r + 3)`` of the FFT's SSB words. The FFT
transforms the capture words, which are a quarter of the ingress samples, so
one FFT unit is four units of the SSB transform of the specification.

The reference ``r`` of a symbol is the cell's reference exponent ``eref``
once that is set, and before that the exponent of the first word of the
cell's PSS symbol. A search candidate and a neighbour set ``eref`` at the
first word of their SSS symbol, because another cell's symbol over the PSS
can raise the PSS symbol's block exponent by several steps while the
SS-RSRP and SS-SINR statistics come from the SSS symbol alone. A neighbour
takes the SSS word's own exponent. A candidate takes the smaller of that
exponent and its PSS symbol's, so its SSS and later symbols sit on the finer
of the two scales, and the PSS channel ``H0`` stays ``d = e_PSS - eref``
steps coarser. The slope passes scale every product of the SSS channel by
``2^(-2d)``, rounded half to even, so the PSS and SSS terms keep the weights
of one common scale. The SSS correlation and its test are ratios of sums
that each come from one symbol, so ``d`` does not change them. The serving
cell sets ``eref`` at its first word unless its last RSRP has set it (see PBCH
output), because its PSS symbol feeds the tracking slope together with the
SSS symbol.

The three bits of headroom protect the later arithmetic, which is sized for
10-bit words. A word of a symbol whose exponent is at most one above ``r``
has ``|w * 2^(e - r - 3)| <= 2048 / 4 = 512``, so it fits 10 bits and only
the value 512 saturates, to 511. A symbol can saturate only when it comes
back two or more exponents above ``r``, which needs a cell several times
stronger on that symbol than on the symbol that set ``r``. The SSS words of a
candidate whose SSS exponent is the smaller sit on their own scale, and
``H0`` is never shifted up, so neither grows past its own symbol's headroom.
The slope accumulator only receives terms scaled down.

The rounding adds ``2^(s - 1)`` for a shift ``s`` and clears the result's
lowest bit when no dropped bit is left, so a tie goes to even and the words
carry no mean error. The stage also gives each word its band index
``n = k - 56`` (PSS and SSS on ``k`` = 56 to 182), its RB, its PBCH DMRS flag
(``k mod 4 = N_ID mod 4`` in the PBCH region) and its PBCH data index, and the
signs of the PSS and SSS sequences at ``n``.

Windows
-------

Every request names the capture address of the symbol's first window sample.
In a search the window starts 4 SSB samples into the CP (the advance ``A``),
which keeps it clear of the next symbol for timing errors of up to 4 samples.
The derotator multiplies every word of a search by
``exp(+j 2 pi (k - 120) A / 256)``, the ramp of that advance (1024 in 2^-16
turns per subcarrier, exact in the table's 256 phases per turn). The channel
references then sit within a few SSB samples of zero delay, where the
smoothing passes them with little loss.

In connected mode the useful part's start ``t_u`` is known to the sample, but
a window can start only at a capture entry, 8 samples apart at 15 kHz and 4 at
30 kHz. The window starts at the last entry at or before ``t_u``, so it lies
``d`` samples ahead of the useful part with ``0 <= d < R`` (``R`` the samples
per entry) and never takes samples of the next symbol. The derotator
(``rfl_ssb_derot``) multiplies every word of such a symbol by
``exp(+j 2 pi (k - 120) d / (256 R))``, which takes back the ramp of that
advance, so the PBCH values and the slope are those of a window at the useful
part, as the SSB transform is defined. A larger advance would buy nothing
against the serving cell's own symbols but would let the window see more of
the edge of an unsynchronized neighbour's symbol than the transform at the
useful part does. The ramp per subcarrier, ``256 d / R`` in 2^-16 turns, is accumulated over the subcarriers and rounded
to 256 phases per turn (at most 0.7 degrees of error). The sine and cosine
come from one table of the first octant (32 entries, generated by
``scripts/gen_ssb_tables.py``), folded onto the other seven. A rotation can
lift a part of a word by up to ``sqrt(2)``, so a rotated word is halved,
rounded to 12 bits and given an exponent one higher (a word already at
exponent 15 is rotated in place and may saturate). The rotated word is
rounded half to even. The input stage counts a halved word with its exponent
before the halving, so the halving costs the 10-bit words no resolution.

The mixer runs on, so each SSB symbol also carries the mixer's phase at its
useful part, and from one symbol to the next that phase moves by
``SHIFT * 274 R / 4096`` turns, which is not a whole number of turns in
general (0.094 turns for SHIFT 600 at 15 kHz). The derotator adds
``j * 137 SHIFT / 256`` turns (15 kHz) or ``j * 137 SHIFT / 512`` turns
(30 kHz) to every word of symbol ``j``, in a search as well, so symbols
compare as if the mixer restarted at each one. The SSS test, the frequency
refinement and ``ssb_trk_phase`` then see only the channel and the residual
offset.

The symbols
of one SSB are 274 SSB samples apart: the long CP of the first symbol of each
half subframe never falls inside an SSB of case A, B or C (case A SSBs start
at symbol 2 or 1 modulo 7, case B and C ones at 2, 4, 6 or 8 modulo 14, and
each spans four symbols), so symbols 1 to 3 are always at 274, 548 and 822
samples from the PSS.

With ``t_win`` the sample time of the window start of symbol 0, a symbol
``j`` is requested once the capture has written the entry 274 ``j`` + 255
after it, and is not requested when the entry 274 ``j`` has been overwritten
(768 entries later). The entry count comes from the newest capture write:
``(time - t_win)`` divided by 8 at 15 kHz and by 4 at 30 kHz. Requests carry
``rot`` and the start phase ``274 j rot``, so the rotation is continuous from
the PSS on; connected-mode requests use zero rotation.

Search
------

Candidates
~~~~~~~~~~

A candidate is taken when detection is idle. While a candidate is under
detection, a new one replaces it when its metric is larger and its window's
first entry is still in the capture buffer.

A new peak at rank ``r`` moves the entries from ``r`` on down one place, and
the results move with them, so a cell detected from an earlier SSB of the
burst keeps its result when a later SSB ranks above it. A candidate under
detection moves with its peak and posts its result to the peak's new entry.
Only a peak that falls out of entry 3 loses its result, and if it is under
detection, the job is abandoned. A replaced or abandoned job stops at the next
safe point: a request the FFT has taken is drained (its words are ignored),
the SSS correlation is stopped, and a running DMRS search or result step is
finished and discarded.

Steps of one candidate
~~~~~~~~~~~~~~~~~~~~~~

The working store is three RAMs of 256 words of 20 bits. The steps run in the
order of the table, where symbol 1 has a row for each spacing. With a 15 kHz
SSB, symbol 1 is requested after the SSS test, when ``N_ID mod 4`` is known,
so that RAM C can hold its DMRS REs over the whole band instead of the centre
band. At the real capture rate the SSS correlation takes about 93 entries
(11,200 cycles), so with an FFT that serves the requests at once the SSS test
ends near entry 920, and symbol 1 stays in the capture buffer until entry
1042. A 30 kHz SSB fills the entries twice as fast, so its symbol 1 would be
overwritten before the SSS test ends.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Step
     - Work
   * - Symbol 0
     - ``H0 = d_PSS(n) v`` into RAM A, then smoothed in place
   * - Symbol 1 (30 kHz)
     - ``v`` of the centre band into RAM C
   * - Symbol 2
     - ``Y2 = v`` of the centre band into RAM B
   * - SSS correlation
     - 42 passes over RAM A and B, N_ID1 and the SSS test
   * - Symbol 1 (15 kHz)
     - The 60 DMRS REs of each antenna into RAM C
   * - Power pass
     - RAM B with the detected ``d_SSS``: power and noise
   * - Smoothing
     - ``H2 = d_SSS Y2`` smoothed in place in RAM B
   * - Slope passes
     - RAM A then B at lag 8, then at the fine lag
   * - Symbol 3
     - The 60 DMRS REs of each antenna into RAM A
   * - DMRS search
     - 8 hypotheses over RAM A, B and C
   * - DMRS slope (15 kHz)
     - RAM A and C at the fine lag with the best hypothesis
   * - Results
     - Angles, timing, offset, RSRP, SINR
   * - Symbol 2 again
     - Only when the refined offset has moved (see SSB index and frequency):
       ``Y2`` with the refined rotation into RAM B, power pass, RSRP and SINR

A candidate ends without a result when symbol 0 or 2 is lost, when symbols 1
and 3 are both lost, or when the SSS test fails. A lost symbol 1 or 3 leaves
its DMRS sums at zero, so the index and, with a 15 kHz SSB, the DMRS slope
come from the other one, and the frequency offset is not refined. A lost
symbol 1 does not stop the steps that follow it.

Smoothing
~~~~~~~~~

A stored reference is replaced by the sum of the 15 references centred on it
over 16, rounded half to even, per antenna, reading ahead and writing 7 positions behind. The seven
references at each band edge keep their value. The sum follows the window of
15 words as it shifts, adding the entering word and dropping the leaving one,
and the window is cleared at the start of each run. Averaging 15 subcarriers
divides the noise of the channel reference by about 15. Because the advance's
ramp has been removed, it costs under 0.5 dB of signal for a channel up to 3
SSB samples from the advance and 0.8 dB at 4 (a 30 kHz candidate one PSS
sample off, plus the channel's spread).

SSS correlation
~~~~~~~~~~~~~~~

With ``z_n = sum over a of Y2_a[n] conj(H0_a[n])`` (smoothed ``H0``), the unit
forms ``C = sum over n of z_n d(n)`` for every N_ID1 and tests its magnitude.
The offset that the PSS estimate leaves at low SNR (1 to 5 kHz in the
cell-search captures) turns the SSS against the PSS by up to half a turn over
the 548 SSB samples between them, so the real part of ``C`` could lose the
cell. A pass reads all 254 ``(n, a)`` pairs and serves 8 hypotheses of one
``m0`` (``m1`` = base to base + 7) with one complex accumulator each. Three
values of ``m0`` and 14 bases make 42 passes of 254 cycles, each followed by a
scan of the 8 lanes. The lanes' signs
come from a window of eight consecutive bits of ``x1`` that runs the
sequence's recurrence, one step per ``n`` and eight more during the scan, so
no lane needs a table of its own. The first pass also sums
``|z_n|``, with ``|z|`` approximated by ``max(L, 7/8 L + 1/2 S)`` (``L`` and
``S`` the larger and smaller part), which lies within -3.0 % and +0.8 % of
``|z|``. The scan after each pass forms ``|C|`` of the eight lanes with the
same approximation (one's-complement parts) in a four-stage pipeline and keeps
the largest. The best ``|C|`` is then weighted by 13/16. Over the 336
hypotheses, the largest magnitude of a noise sum is about 2.41 times its rms
value, and the largest real part about 1.94 times, so the weight keeps the
false detection rate at a given DET_THRESH close to that of a test on the real
part. The cell is detected when ``floor(2^16 * 13/16 |C| / sum |z_n|)``, from
the serial divider, is at least DET_THRESH.

Timing
~~~~~~

The slope passes sum ``P(D) = sum h(n-D) conj(h(n))`` over the smoothed PSS
and SSS channels of both antennas, at ``D = 8`` and at the fine lag ``D = 32``
(15 kHz) or 16 (30 kHz). A delay of ``tau`` SSB samples after the window start
turns ``P(D)`` by ``2 pi D (tau - A) / 256``, since the derotator has taken
out the advance's ramp. With the angles in turns from the CORDIC, the coarse
lag gives ``tau`` within plus or minus 16 samples of ``A`` and selects the
period of the fine one:

``tau = A + (256 / D) (angle_fine + p)``, ``p`` the integer nearest to
``(angle_coarse - angle_fine D_coarse / D)``, scaled to whole periods.

The CORDIC takes the coarse sum when its pass ends and forms its angle while
the fine pass runs, so the sum needs no register of its own.

The PSS time is ``t_win + tau`` (8 samples per SSB sample at 15 kHz, 4 at
30 kHz, rounded), and the half-frame start is the PSS time minus the PSS
offset of the SSB index: the start symbol of TS 38.213 section 4.1 (case A and
C: 2, 8, 16, 22, 30, 36, 44, 50; case B: 4, 8, 16, 20, 32, 36, 44, 48) times
2192 (1096 at 30 kHz), plus 16 per long CP before it, plus the symbol's CP of
144 (72).

The fine lag is a trade between noise and multipath. With unresolved paths the
phase slope follows the group delay of the composite channel, which departs
from the power-weighted mean delay of the paths in deep fades, and less so the
wider the band the slope is taken over.

With a 15 kHz SSB the PSS and SSS span only 1.9 MHz, so the fine angle is
combined with that of a slope over the PBCH DMRS of symbols 1 and 3, which
spans the 3.6 MHz of the whole SSB. Once the hypothesis search has chosen
``i``, the unit requests that hypothesis's sequence again and forms the LS
estimates ``L(m) = sqrt(2) Y(4m + v) conj(r(m))`` of DMRS REs ``m`` = 0 to 59.
Groups of seven, ``U(m) = L(m) + ... + L(m+6)``, span 28 subcarriers, the
DMRS counterpart of the PSS and SSS smoothing. The slope is

``Q = sum over a, s and m = 0 to 45 of U_s,a(m) conj(U_s,a(m+8))``,

over symbols ``s`` 1 and 3, at 32 subcarriers, the fine lag, so ``Q`` has the
fine slope's period. The fine angle moves three quarters of the shorter arc
towards the angle of ``Q``, in two steps of half the remaining arc, before
the coarse angle selects the period. The hypothesis's ``c_init`` is stepped
up from the first hypothesis's in at most seven cycles. The run reads the 14
REs of the two groups for every ``m``, 1,288 cycles over both antennas, and
scales the group sums by 1/16 to the 10-bit operands of the DMRS search's
multipliers, which it reuses with their accumulators.

The DMRS angle takes the larger share because its band is wider. With
unresolved paths, the lag product follows the delay centroid of the
band-limited channel, whose cross terms between paths fall with the band, so
the DMRS slope departs less from the power-weighted mean delay in a fade.
Its noise is the larger, so the PSS and SSS angle keeps a quarter.

The estimator was chosen in a floating-point study over the 100 captures of
the top-level cell-search test, which ``make cellsearch-study`` runs.
``dv/model/cellsearch_export.sv`` writes the model's transforms of every SSB
in each capture with the search's window advance and a residual offset of
1.5 kHz rms, and ``dv/py/cellsearch_timing.py`` runs both estimators on them
in real arithmetic. The table counts the first SSB of each capture whose
half-frame time is more than 2 samples from the power-weighted mean delay,
with the captures' noise and again at 60 dB:

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Estimator
     - Captures
     - SSBs
     - Noise-free captures
   * - PSS and SSS at lags 8 and 32 (7-term smoothing), averaged with the DMRS
       slope of pairs
     - 6 of 100
     - 5.4 % of 298
     - 2 of 100
   * - Window ramp removed, 15-term smoothing, DMRS groups of seven, 3/4 share
     - 2 of 100
     - 1.3 % of 298
     - 2 of 100

The two captures that remain (83 and 92 of the test) miss by 3.6 and 2.5
samples without noise as well. Their paths lie closer than the SSB resolves,
and the delay centroid that any slope over the SSB's band measures is not
their power-weighted mean. Averaging the half-frame times of the several
SSBs of a cell in the window does not help there, because the channel, and
with it this error, is the same for all of them.

SSB index and frequency
~~~~~~~~~~~~~~~~~~~~~~~

For each of the 8 hypotheses the unit requests 12 words of the Gold sequence
(``c_init`` of TS 38.211 section 7.4.1.4.1) and sums, over the centre-band
DMRS REs of symbols 1 and 3 and both antennas,
``A_s = sum Y_s conj(H2) conj(r)`` with the smoothed SSS channel ``H2``. The
best hypothesis has the largest ``|A_1| + |A_3|`` (same magnitude
approximation, formed over two cycles per sum from one's-complement absolute
values), which tolerates the residual frequency offset between the symbols.
The offset is refined from ``angle(A_3) - angle(A_1)``, two symbols of 274
samples, and reported with the candidate's rotation in NCO_FREQ units:
``rot 2^16 / R + dphi 2^16 / (548 R)``, with ``R`` 8 or 4.

Symbols 1 and 3 carry the carrier phase of their useful parts, which differ
by CARRIER_PHASE times the ``548 R`` sample times between them. That advance,
the upper 16 bits of ``CARRIER_PHASE * 548 R`` modulo 2^32 as a three-term
shift-add, is added to ``angle(A_3)``. The sum is loaded into the angle's
register while the CORDIC works on ``A_3``, so the sum and the angle's
addition sit in different cycles and no register is added. The other search
steps compare symbols only by magnitude or within one symbol, so they need no
carrier phase.

With L8 clear, the index is ``i mod 4`` and the half-frame bit ``i / 4``; with
L8 set, the index is ``i`` and the half-frame bit reads 0.

The refined offset is also rounded to a rotation. When it is 4 steps of
``rot`` (1/64 of a subcarrier) or more from the candidate's rotation, the
SSS symbol is requested again with the refined rotation and the start phase
of that rotation, and the power pass, RSRP and SINR are repeated on it. The
other results stay those of the first take. A symbol transformed off its
offset by ``e`` subcarriers leaks about ``(pi e)^2 / 3`` of its power into
the other subcarriers, which the noise estimate counts, so an offset 1 kHz
off at 15 kHz would hold the SS-SINR near 18 dB. This matters when another
cell's symbol lies over the candidate's PSS and pulls the PSS estimate
(``ssb_pss_overlap`` of the top-level tests). Below 4 steps the leakage is
under -30 dB. The SSS symbol is overwritten 1,316 entries after the window
start, about 240 entries after symbol 3 is captured. If it has been
overwritten by the time of the second request, the first take's results are
posted. A candidate that is replaced during the second take ends without a
result, as in any other step.

RSRP and SINR
~~~~~~~~~~~~~

The signal power is estimated by correlating the SSS channel
``H(n) = d_SSS(n) v(n)`` with its own neighbouring subcarriers, which the
channel shares and the noise and the other cells' signals do not. For each
antenna the statistics unit keeps the sum ``B(n)`` of the previous eight
channel values (fewer at the start of the band, none for ``n = 0``), from an
eight-word delay line and a running sum, and accumulates

``C = sum over n and both antennas of H(n) conj(B(n))``,

1,960 products in all. A complex multiply of 10 x 13 bits, registered after
the products and after the sum, forms each term. The timing phase between
subcarriers turns ``C`` but hardly shortens it, so the signal is the
magnitude ``S = |C| / 1960``, taken as ``max(M, 7/8 M + 1/2 m)`` of the larger
and smaller part (3 % low to 0.8 % high).

The noise and interference per RE come from second differences of the same
channel (before smoothing), ``N = mean |H(n-1) - 2 H(n) + H(n+1)|^2 / 6``,
which removes a linear phase across subcarriers. The other cells' signals on
the SSS REs differ from one subcarrier to the next once multiplied by the
cell's own SSS sequence, so the second differences count them as
interference. The differences centred within one subcarrier of the sample
stream's DC (SSB subcarrier ``120 - SHIFT / 2`` at 15 kHz,
``120 - SHIFT / 4`` at 30 kHz) are left out, because the ingress DC-offset
removal notches the RE at DC and, less, its neighbours. The mean is still
taken over 250 terms, so with the DC inside the SSS, ``N`` reads up to 2.4 %
low. The results are

* RSRP register ``= 16 S`` in SSB transform units (``RSRP = 16 S / 256``, 8
  fractional bits, the 16 for the capture's quarter scale), saturated to 32
  bits,
* SINR register ``= floor(64 S / N)``, saturated to 65535.

The signal no longer comes from the mean power less the noise estimate. At a
low SINR that difference carried the noise estimate's whole error into the
signal, so a cell 19 dB below the others could read 13 dB high. The
correlation's own error is about a sixth of that (``sigma_S`` of the
specification).

Connected mode
--------------

Occasions
~~~~~~~~~

At every slot start, while no search runs, the scheduler tests whether the
serving cell's PSS lies in the new slot: the frame is a multiple of
PERIOD / 10 ms (every half frame at 5 ms), and the slot is the half frame's
first slot (``5 HF 2^mu``) plus the whole slots of the PSS offset. The PSS time
is the slot time plus the rest of the offset. Sixteen cycles later it samples
the slot's job. A job with the PBCH flag is bound to the occasion, or, when
the slot has none, reported with ``ssb_pbch_none``.

Order of the cells
~~~~~~~~~~~~~~~~~~

The occasion lists the cells in priority order: on every SHAREth occasion the
share neighbour first, then the serving cell, then the other enabled
neighbours from the rotation pointer on. The rotation pointer moves to the
next enabled neighbour after every occasion, the share pointer after an
occasion in which its neighbour was measured. A neighbour needs symbols 0 and
2, the serving cell all four.

The share neighbour and the serving cell form the main line, which is
requested in rounds of symbols: symbol 0 of both, then symbol 1, symbol 2 and
symbol 3. A share neighbour with a negative offset takes its symbol 2 in the
round of symbol 1, ahead of the serving cell's symbol 1. With the FFT busy at
30 kHz (one SSB symbol per data symbol) such a neighbour, whose symbols end
before the serving cell's, would otherwise lose its SSS to the capture buffer
while the serving cell's symbol 1 is taken. The serving cell can then lose
symbol 1 instead, which the specification allows on an occasion that gives a
neighbour priority. A share neighbour at offset 0 or later keeps the plain
order, because its SSS outlasts the serving cell's.

The other neighbours are filled in while the serving cell waits for a symbol
that the capture buffer does not hold yet. Up to one entry before that
symbol is complete, the sequencer takes the next symbol (PSS, then SSS) of
the first of these neighbours whose symbol is already captured, so a fill can
delay a serving symbol by one SSB job at most. A loaded FFT takes an SSB job
every 1,096 sample pairs (two per data symbol at 15 kHz, one at 30 kHz), and
the job itself lasts about 200 pairs (3,000 cycles). A serving symbol stays
in the capture buffer for 503 entries after it is complete, which is 4,024
pairs with a 15 kHz SSB and 2,012 with a 30 kHz SSB.

With a 15 kHz SSB a fill therefore costs the serving cell nothing, even if
the loaded FFT has to wait a whole data symbol for its next job. The delay
does not grow along the serving cell's symbols, because no fill is taken
while a serving symbol is captured and waiting. With a 30 kHz SSB
the loaded FFT's one job per 1,096 pairs is exactly what the serving cell's
four symbols need, and a neighbour symbol that waits behind a main symbol can
push a serving symbol out of the buffer. A fill is then taken only when the
FFT can run it at once and still start the serving symbol's job before a
main symbol needs the engine, which holds when

* no main transform is in flight, and
* the main window in collection, if there is one, ends at least 768 pairs
  after the serving symbol is captured.

The 768 pairs cover the fill's job (about 212 pairs at 15 cycles per pair),
which delays the serving symbol's job, and the 393 samples that the FFT wants
left in a window before it starts that job, with about 160 pairs to spare. A window that ends
with the serving symbol therefore stops the fills, and one that ends a 15 kHz
symbol later (1,096 pairs less the window advance) does not.

The scheduler follows the main symbols on the windows that symbol timing
sends the FFT, which are exactly the symbols that some job needs. It counts
the samples that the window in collection still needs, and from each
window's last sample it times the window's two transforms,
``log2(N) (N/2 + 7)`` cycles each, plus 512 cycles for their start. A job for
PBCH alone and the previous slot's job therefore leave the fills open, and a
PDSCH or CORESET that ends before the SSB closes them only until its last
transform ends. A job whose symbols cover the serving cell's closes them
throughout, so that a neighbour within the offset range is then measured only
on occasions that give it priority. The rule is conservative. A fill is not
taken while a main transform runs, even where the serving symbol would have
to wait for that transform anyway, nor where it would delay the serving
symbol by one main symbol and still leave that symbol in the capture buffer.
On a share occasion there are no fills until the share neighbour is measured
or skipped.

After the serving cell's symbol 3 the remaining neighbours are requested in
rounds: symbol 0 of every neighbour that still needs it, then symbol 2. A
symbol that is lost (skipped by the FFT or overwritten before its request)
marks its cell skipped: its later symbols are not requested, and
``ssb_skipped`` pulses with the cell's SKIPPED bit set.

Measurement
~~~~~~~~~~~

The PSS and SSS channels of every cell stream through the statistics unit as
they arrive, with the signal correlation and the second-difference noise of
the SSS (1,960 and 250 terms) as in a search. The PSS is left out of the noise because a
neighbour with the same N_ID2 adds a PSS that the second differences take for
channel, so the SS-SINR of a weaker cell would read high. A neighbour's result
is formed right after its SSS, so the statistics keep two sets of sums, one
for the serving cell and one that each neighbour clears when its SSS is
requested. A cell's result is posted after its last symbol, with the sample
time of its PSS. The serving cell's tracking
references follow its result:

* ``ssb_trk_phase``, the sum over the 60 DMRS REs of symbols 1 and 3 and both
  antennas of ``LS_3 conj(LS_1)``,
* ``ssb_trk_slope``, ``P(D)`` of the unsmoothed PSS and SSS channels at
  ``D = 32`` (15 kHz) or 16 (30 kHz),

each shifted right by a common power of two until both parts fit 16 bits.

PBCH output
~~~~~~~~~~~

The serving cell's symbols 1 to 3 are stored as they arrive: y of the data
REs of antenna 0 in RAM A and of antenna 1 in RAM B at the data index, the RB
estimate ``h`` (mean of the three LS estimates of the RB) at word 192 + RB, and
symbol 1's DMRS LS estimates in RAM C for the tracking phase. The noise
variance sums ``|3 U_i - sum U|^2`` over the DMRS REs, with
``U = sqrt(2) LS``, so that ``nvar = sum / (72 NRB)``. The division is a
multiply by 2913 (20 RBs) or 7282 (8 RBs) in units of 2^-22. The product's
floor and its round-up bit are registered one cycle before the packet's noise
variance is loaded, when the last squares are already in the sum, and added
at the load, so no adder follows the multiply.

Once a symbol is stored, its packet is read out: per RB one cycle for ``h``,
then its nine data REs, at most one read in flight beyond the two-item output
queue. Items carry ``E = eref + 3`` (two for the shift and two for the
capture's quarter scale), ``y`` and ``h`` as the 10-bit words shifted up by
two, ``v = nvar`` in units of the 10-bit word squared, ``2^(2E + 4)``
(rounded half to even and saturated to 15 bits), symbol 1 to 3, ``k`` and FINAL on
symbol 3's packet. The field then covers a noise of up to 181 words rms,
which is above the signal's rms at any SNR that the store's 10 bits can
carry. With 10-bit capture words ``eref`` stays below 8, so ``E`` fits its
field.

The serving cell's ``eref`` follows the specification's rule for the PBCH
exponent whenever MEAS0 holds a result. ``rfl_ssb_meas`` finds the highest
set bit ``p`` of MEAS0_RSRP and offers ``eref = floor(p / 2) - 9`` (at least
0), and the sequencer loads it for cell 0 when an occasion starts, before the
first word arrives. The serving cell's RMS per RE then lies between 16 and 32
10-bit words, 24 dB below the words' limit, whatever the other cells in the
window add. Without a result the first word's exponent sets ``eref``. The same ``eref`` scales the serving cell's RSRP and slope
sums, so they are unchanged by the rule.

The next PBCH symbol overtakes a packet that is still being read: the reads
stop, the items already queued are sent, an abort item closes the packet if
any item of it was queued, the later symbols are not stored, and
``ssb_pbch_drop`` pulses. A skipped serving cell drops the same way. A packet
still being read when another job needs the store (a search, or the next
occasion) is dropped as well. A job whose PBCH ends without a final item gets
``ssb_pbch_none`` once its items have left the queue.

Working store
-------------

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - RAM
     - Search
     - Connected mode
   * - A
     - ``H0`` at ``{a, n}``, later symbol 3's DMRS at ``{a, 0, m}``
     - y of antenna 0 at the data index, ``h`` at 192 + RB
   * - B
     - ``Y2``, later the smoothed ``H2``, at ``{a, n}``
     - y and ``h`` of antenna 1
   * - C
     - ``Y1`` at ``{a, n}`` (30 kHz), or symbol 1's DMRS at ``{a, 0, m}``
       (15 kHz)
     - symbol 1's DMRS LS at ``{a, 0, m}``

The three RAMs hold 15,360 bits. A search and an occasion never overlap.

Resets
------

``srst`` and ``rst_n`` return every module to idle and clear the results, the
MEAS sets and the occasion state. No request is made and no item is offered
from the cycle after ``srst`` rises, and nothing pulses during it. A request
taken by the FFT before the reset is not waited for, since the FFT is reset
with the unit.

Control-stream output stage
---------------------------

``rfl_buffers_cstream`` merges PBCH items from this unit and PDCCH items from
channel estimation into the control stream. It picks a source only at a
packet boundary (round robin when both offer) and keeps it until that source's
item with LAST or ABORT. Items go through a two-entry queue, so the sources'
ready depends on registered state only. Each RE becomes two beats, and a
closing item one beat with TLAST, the abort flag, the packet's kind and tag,
and zero data and exponent. An abort item for a packet that has not started is
taken and makes no beat.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Function
   * - ``ssb_cs_*``, ``che_cs_*``
     - Items: valid, ready, kind, tag, ctx, exp, sym, sc, y0, y1, h0, h1,
       nvar, last, abort, final
   * - ``m_ctrl_*``
     - Control stream, full backpressure
   * - ``cs_final_done``, ``cs_final_ctx``, ``cs_final_kind``
     - The TLAST beat of a FINAL packet was taken
   * - ``cs_out_idle``
     - No packet open and no beat presented

During a soft reset neither source is ready and the queue is cleared. A beat
already presented stays until it is taken; if a packet is then open, one
closing abort beat follows. ``cs_out_idle`` goes high after that, and no final
report is made for a packet cut by the reset. Control must hold the soft reset
until both ``eq_out_idle`` and ``cs_out_idle`` are high.

Verification
------------

The unit testbench ``dv/unit/ssb_detect`` drives the real sequence generator
and the real control-stream stage around the unit, with a capture-buffer model
and an FFT model that transforms the captured samples in real arithmetic. Its
SSB reference uses the PSS, SSS, Gold sequence and PBCH DMRS functions of the
project's reference model, with random PBCH data, a per-antenna Rayleigh
channel of up to four paths (fractional delays, power-weighted mean delay
known), a frequency offset and white noise. The FFT model starts each request
after a random delay, skips it when the window has been overwritten, and
returns the words with a random block exponent. A candidate is offered within
2 SSB samples of the true PSS and with a rotation error of 300 Hz rms. The
search tests write the capture buffer at the real rate, one entry per 120
cycles for a 15 kHz SSB and per 60 for 30 kHz, because a 15 kHz SSB's symbol 1
is requested only after the SSS. The other tests write an entry every 24
cycles unless ``+CAP_PERIOD`` sets another period.

Every search trial whose result has the right N_ID and index also runs the
timing estimator of this page in real arithmetic on the words the FFT model
sent for the four windows, and compares the unit's half-frame time with it.
A difference of more than one sample fails ``search``, ``offset`` and
``carrier``. ``sensitivity`` and ``paths`` fail when more than 2 % of their
trials differ by more than one sample, because at -3 dB a fine angle near
the end of its period can fall in the next period on the 10-bit words and
not in the real-valued model.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and checks
   * - ``search``
     - 12 cells at 10 dB, random spacing, case, L8, offset up to 20 kHz, one
       path. N_ID, index, half frame exactly, half-frame time within 2
       samples, FFO within the specification's bound; RSRP and SINR reported
       against the truth
   * - ``sensitivity``
     - 100 cells at -3 dB per antenna, 15 kHz, offset up to 20 kHz, fading
       with paths up to 8 samples. Prints the rate and each miss; fails below
       85 %, a floor of this test, not the cell-search target
   * - ``paths``
     - 200 cells at 30 dB, 15 kHz, four paths within 16 samples with the power
       profile of the top-level channel. Fails when fewer than 92 % of
       the half-frame times are within 2 samples, a floor that the PSS and SSS
       slope alone does not reach
   * - ``replace``
     - A weak candidate replaced by a stronger one, and a strong one kept
       against a weaker later one. The replaced or refused entry has no
       result; the kept one is checked
   * - ``overlap``
     - Cell B (N_ID 710) at 20 dB, flat channel, offered 3 SSB samples
       ahead of its useful part, and cell A (N_ID 400) ``+ADB`` dB above it
       (4.3 by default) starting 855.625 SSB samples earlier, so that A's
       symbol 3 lies over B's PSS and B's SSS is clear of A. Index 0 and one
       offset for both, 15 kHz, case A. B's N_ID, index and timing as
       ``search``, and its SS-RSRP and SS-SINR against the specification's
       bounds with noise as the only interference. ``+FFT_PEAK`` sets the
       largest word part of the FFT model (1,449 by default). The lines use
       181, so that B's SSS words have about the size they have at the top
       level (about 150 rms). ``+ALONE`` leaves A out. ``+ROT_OFF`` offers B
       with its rotation that many Hz above the offset in even trials and
       below it in odd ones, as A's symbol over B's PSS leaves the PSS
       estimate (1,300 Hz in ``overlap_rot_s27``)
   * - ``offset``
     - 12 cells at 10 dB, one path, both spacings, with the candidate's
       rotation 1 to 4 kHz (15 kHz SSB) or 1 to 5.5 kHz (30 kHz) off the
       offset, the range that the PSS estimate leaves at -3 dB. Checked as
       ``search``
   * - ``move``
     - Five cells detected one after the other at ranks that move the
       earlier results down, then a peak whose PSS is overwritten ranked
       first while the last cell is detected. Every result is checked at its
       peak's new entry, the cell under detection keeps its detection when it
       moves from entry 2 to 3 and is abandoned when it falls out of entry 3,
       and results that fall out are gone
   * - ``skip``
     - Each of the four requests lost in turn (15 kHz, symbols 0, 2, 1, 3). No
       result without symbol 0 or 2; a full result without symbol 1 or 3
   * - ``sss_reject``
     - Search windows at DET_THRESH 0x8000, alternately 15 and 30 kHz, each
       with four candidates offered one after the other in random order: a
       cell at -1.5 to 0 dB per RE, whose SSS correlation lies just above
       DET_THRESH, a cell at 4 to 10 dB and two peaks without a valid SSS
       (noise alone, QPSK on the SSS REs, the SSS of another N_ID2, or the
       PSS with empty SSS REs), all on flat channels. The testbench forms the
       specification's normalized SSS correlation from the words that the
       FFT model sent for symbols 0 and 2, and expects DETECTED where that
       value clears DET_THRESH by the error of two magnitudes each 3 % off (a
       factor of 1.03 / 0.97, plus one LSB). A candidate inside that margin
       is counted and not judged. A rejected entry must read DETECTED clear,
       the other entries must keep their results, and a detected cell must
       carry its N_ID. The test fails with fewer than 8 judged rejections or
       8 judged detections. ``+WEAK`` puts a cell at -7 to -4 dB in place of
       one peak per window (``sss_reject_weak_s37``, a known issue, because
       the unit's SSS test uses a smoothed PSS reference and passes weak
       cells whose correlation by the specification's definition lies below
       DET_THRESH)
   * - ``carrier``
     - As ``search``, with a CARRIER_PHASE word of a random carrier from 0.4
       to 6 GHz applied to every SSB symbol as the specification defines it.
       N_ID, index, half-frame time and FFO within the specification's bound
   * - ``reset``
     - Soft or hardware reset at a random point of a detection, results
       cleared, no stray done or request, then a normal search
   * - ``connected``
     - Serving cell and two weaker neighbours over several occasions, PBCH
       jobs in every occasion and one in a slot without an occasion. Every
       result's time, RSRP and SINR (interference of the other cells
       included), tracking phase and slope, every PBCH beat (RE set, order,
       y, h and noise variance against the words the FFT model sent), the
       PBCH exponent's rule, the final reports and the PBCH-none report
   * - ``interference``
     - Serving cell and ``+NBRS`` neighbours ``+NBRDB`` dB above or below it
       on the same SSS REs, SHARE 0, eight occasions with PBCH jobs. Every
       RSRP and SINR against the specification's result bounds, with the
       other cells counted as interference, and every PBCH packet's exponent
       against the rule from MEAS0_RSRP at the occasion's start. One line has
       a neighbour 10 dB above the serving cell, one has two neighbours about
       19 dB below it
   * - ``pbch_drop``
     - Control stream held through one occasion: exactly one packet closed
       by an abort beat, one drop, the other occasions complete
   * - ``neighbours``
     - Four neighbours near the serving level, SHARE 2 and a slow FFT; every
       neighbour measured within any 8 occasions
   * - ``share_early``
     - One neighbour 600 samples ahead of the serving cell, SHARE 1, an FFT
       that takes one SSB symbol per symbol time and a capture at the real
       15 kHz rate; the neighbour measured on every occasion
   * - ``order_load``
     - One neighbour at +936, +800, +1024, -600, +200 and -1024 pairs from
       the serving cell, three occasions each, with an FFT model that takes
       one SSB symbol per about 16,400 cycles and jobs that send the FFT
       every symbol (``+IDLE`` without jobs, ``+SHARE`` with a share). With
       ``+MAIN`` the jobs send the FFT the symbols of that mask (0 for PBCH
       alone, 3 for a CORESET in symbols 0 and 1), with a random window
       advance, and the FFT model starts an SSB symbol only where the FFT's
       schedule allows it, with its margin of 10 writes. ``+CARRIER30``
       puts the grid at 30 kHz. The serving cell measured with its three
       PBCH packets on every occasion, the neighbour measured or reported
       skipped, and measured on every occasion with ``+NBR_ALL`` or a share.
       The serving cell's RSRP within 1 dB, its SINR within a factor of 1.6
       and its tracking slope are checked while the cell is above the
       others. On an occasion where it has faded below them, the
       neighbours' tolerances (3 dB and 2.5) apply and the slope is printed
       unchecked, because a neighbour with the same N_ID2 adds a PSS that
       the slope takes for channel
   * - ``pbch_nvar``
     - The noise sum of each PBCH symbol forced at its last word to ties
       with even and odd floors, fractions either side of one half, zero and
       values at the field's top. Every packet's noise variance equals the
       sum times its scale, rounded half to even and saturated
   * - ``cstream``, ``cstream_srst``
     - The stage alone with two random sources and random TREADY: beat
       format, no interleaving, abort beats, final reports, soft resets with
       TREADY low, an item in the first cycle after the reset

The checkers ``rfl_ssb_detect_checker`` and ``rfl_buffers_cstream_checker``
assert one outstanding SSB request, held requests and items, no words without
a request, quiet outputs after a soft reset starts, one user per port of the
working store, main windows that never overlap, no fill with a 30 kHz SSB
while a main transform is in flight, and for the stage held beats, abort
beats with TLAST and zero data, one ready source, no ready or final report in
reset and no queue overflow.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Value
     - Measured by
   * - Cells detected with N_ID, index and half-frame time within 2 samples
       at -3 dB per antenna, fading, ideal candidates (``sensitivity_s4``)
     - 96 of 100
     - ``make test-ssb_detect``
   * - Half-frame times within 2 samples at 30 dB, four paths within 16
       samples, 15 kHz (``paths_s18``)
     - 185 of 200
     - same
   * - Working store (three RAMs)
     - 15,360 bits
     - coarse synthesis of the unit alone with the script of ``make synth``
   * - All storage of the unit inside ``rfl_top``: 16,832 bits of RAMs,
       ROMs and register arrays and 6,454 flip-flops
     - 23,286 bits
     - coarse step of ``make synth`` on ``rfl_top``
   * - Multipliers with both operands 12 bits or wider
     - 0
     - same

The test of the SSS magnitude added 471 bits to the unit (23,316 bits with
the real part), and the PBCH DMRS slope 270 flip-flops net (23,787 bits
before). The carrier-phase term and the symbol 1 flag removed 3 flip-flops
net (24,108 bits before), because the index and half-frame bit are now read
from the held best hypothesis instead of being registered again. The present
timing estimator added 143 bits (the 15-word smoothing window and its sum,
the wider DMRS group sums and step counters) and then gave back 166: the
smoothing writes from its second stage, the coarse slope goes straight to the
CORDIC, the three-quarter share takes two halving steps instead of a register,
and the slope run steps the best hypothesis's ``c_init`` up again instead of
keeping it, so the unit is 23 bits smaller than before (24,105 bits). The
coarse synthesis step of ``make synth`` counts 636,657 bits for the whole
design. The second take of the SSS symbol adds 18 flip-flops (the rounded
rotation, its flag and the sequencer's bit), counted from the RTL, and
``make synth`` has not been run since. The room for neighbour symbols adds 26
flip-flops net (the window's sample count, the transform timer and the room
flag, less the previous slot's job flag and the two load flags that they
replace), also counted from the RTL.

The testbench draws the FFT model's delay for every request from the
generator that also draws the trials, so the second take's request changes
the trials that follow it. The revision before the second take read 97 of
100 in ``sensitivity_s4`` and 189 of 200 in ``paths_s18`` on its own draws.

The eight misses of ``sensitivity_s4`` are six wrong N_ID1, one wrong index
and one half-frame time 3 samples off, all in deep fades of both antennas. The test
read 91 of 100 with the PSS and SSS slope alone, when it still wrote the
capture buffer every 24 cycles. The revision before the DMRS slope, run with
the same testbench, has 179 of 200 half-frame times within 2 samples in
``paths_s18``, below the test's floor of 92 %. The cell-search target of the
requirements is measured at the top level with the PSS search in front of
this unit and is not claimed here.

Every search result that the unit tests compared with the estimator in real
arithmetic (``search_s1``, ``search_s2``, ``search_s3`` and ``offset_s17``,
both spacings) had exactly the model's half-frame time. At the top level the
eight captures that missed with the previous estimator were run alone on
this revision (the ``cellsearch`` test of ``make test-top`` with
``+FIRST=n +COUNT=1``): capture 90 is now correct, 68 is not detected instead
of taking a wrong SSB index, and 32, 83, 84 and 92 still miss by 2.2, 2.9,
2.4 and -4.5 samples. 83 and 92 are the two captures that the study misses
without noise. Lines ``cellsearch_0`` to ``cellsearch_8`` (captures 0 to 71)
ran in full, with 68 correct and the misses 4, 13, 32 and 68.

Limitations
-----------

* In connected mode CARRIER_PHASE is not removed from SSB symbols, because
  tracking adds the carrier phase's advance over the 548 SSB samples to
  ``ssb_trk_phase``'s angle. In a search it is removed from the frequency
  refinement with the word active when the result is formed, so a word
  committed between symbols 1 and 3, or a slip of a running grid between
  them, puts the difference into the offset. The top-level tests do not run a
  search with a carrier phase (the unit test ``carrier`` does).
* The PBCH noise variance has a resolution of one word squared, so at a
  signal to noise above about 35 dB it reads only a few units.
* With unresolved paths every slope over the SSB's band measures the delay
  centroid of the band-limited channel, which departs from the power-weighted
  mean delay of the paths when close paths cancel. Two of the 100 cell-search
  captures miss the 2-sample bound for this reason even without noise (see
  Timing).
* A 30 kHz SSB keeps the PSS and SSS slope alone, over 3.8 MHz, because its
  symbol 1 would be overwritten before the SSS test ends.
* A 15 kHz SSB's symbol 1 is requested after the SSS test, about 120 capture
  entries (14,000 cycles) before the buffer overwrites it. An FFT that holds
  the request longer, for example behind data symbols while a search runs
  with the grid, loses symbol 1. The peak is then detected from symbol 3
  alone, with a noisier index and DMRS slope, and its FFO is the PSS
  estimate, to which the specification's FFO bound does not apply.
* The frequency offset is refined only from the PBCH DMRS, whose phase
  between symbols 1 and 3 is ambiguous beyond plus or minus 3.5 kHz for a
  15 kHz SSB (7 kHz for 30 kHz). The SSS phase is not used to resolve it.
