# Rafaela-OFDM

Rafaela-OFDM is the inner receiver of a two-antenna 5G NR RedCap downlink modem,
written by hand in Verilog-2005 for one 460.8 MHz clock. It takes both antennas'
samples at 30.72 Msps, finds cells and measures them from their SSBs, tracks
frequency and timing, demodulates the OFDM symbols that firmware schedules with
per-slot jobs, estimates the channel from the PDSCH DMRS and sends equalized
resource elements of one or two layers with their post-SINR to the demapper over
AXI4-Stream. PBCH and PDCCH resource elements with their estimates leave on a
second stream for the decoders.

```
 in pairs --> ingress --> symbol timing --> FFT --> RE buffer --> RE enumerator --> chest --> equalizer --> data stream
 (30.72 Msps)  DC, NCO,     grid, CP,       radix-2,  4 slots,     rate matching,    LS, OCC,   phase,       AXI4-Stream
               power, gain  window, slips,  BFP,      2 antennas   nearest DMRS      Wiener,    MRC or IRC,
                  |         CP correlation  SSB jobs                                 R per RBG  post-SINR
                  |              |             ^  |                                    |   ^          ^
                  |              v             |  +-- SSB symbols --+                  |   +-- seqgen (Gold, jump-ahead)
                  |          tracking <--------|--------------------|----- slope, DMRS phase      |
                  |          loops, records ---|--------------------|---------------------------- +
                  v                            |                    v
               PSS search --> capture buffer --+              SSB detection --> PBCH --> control stream
               mixer, half-band, correlator, peaks            SSS, PBCH DMRS, timing,     AXI4-Stream
                                                              RSRP, SINR, neighbours
 APB4 --> control: registers, job FIFO, two job contexts, PDSCH attach, search, results, status FIFO, events, soft reset
```

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | one folder per unit, `rtl/include` with the shared localparams, `rtl/common` with the RAM, FIFO, skid-buffer and reset-synchronizer wrappers, and `.f` file lists (`rtl/rfl_top.f` for the whole block) |
| `dv/` | bound assertion checkers, unit testbenches, the reference model, the top-level testbench, Python cross-checks and the mutant table |
| `doc/` | the interface specification, the microarchitecture of each unit, the design review and the verification plan |
| `sw/` | the C register header |
| `scripts/` | the thin scripts behind the make targets |
| `syn/` | synthesis settings, the flow configuration and constraints for ASAP7, and the RAM macro tiling |

## Building and testing

The test command is

```
make check
```

which runs `make lint`, `make test` and `make elab` side by side and fails
if any of them fails. CI runs it through `.ci/run`, which first installs the
packages it uses (make, a C++ compiler, ccache, Python 3 with NumPy and
py3gpp). After the check, `.ci/run` runs the whole mutant table with `make
mutants` and prints how many rows were killed, proved equivalent, waived and
failed. A failed row fails CI as a failed test does.

`make check` starts the top-level build on every core and runs its lines
first, longest first, with lint and elab beside them and the unit builds and
tests and the cross-checks at a lower priority. The top-level model is
compiled twice: an instrumented build runs the two short lines of
`dv/tb/train.txt`, and the final build uses their branch profile, which takes
about a fifth off every top-level line. Both builds also optimize at link
time. Most unit builds compile their test programs, which gcc takes minutes to
optimize, at `-O0`.

CI prints the CPU seconds of the check apart from the mutant rows. On this
release the check took 6,212 CPU seconds and 20 minutes from a clean clone
with an empty `HOME`, on an eight-core machine with nothing else running,
and the whole CI run, check and mutant rows, 10,825 CPU seconds and 42
minutes 52 seconds. The figure varies with the machine: an earlier
release's check took 12,730 CPU seconds on a machine of the same kind with
nothing else running. The phase-by-phase breakdown is in Top-level
verification, section Running the whole check.

Verilator 5.052, slang, Yosys, Python 3 with NumPy and py3gpp are used.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the top and on every unit build |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | every unit test, the register-header, py3gpp and NumPy cross-checks, the top-level tests on fixed seeds, and the cell-search and SINR figures summed over their parallel runs |
| `make test-<unit>` | one unit's tests |
| `make test-top` | the top-level tests |
| `make synth` | storage bits per array, every multiplier with its operand widths, and ASAP7 synthesis with RAM macros and timing before placement (`doc/synthesis.rst`) |
| `make mutants` | the one-line faults of `dv/mutants/mutants.tsv` against their unit tests |
| `make formal` | SymbiYosys proofs of the job FIFO and contexts, the RE buffer slot manager and the slot-boundary progress bound |
| `make coverage` | line, toggle and functional coverage over the unit and top-level tests, merged and reported per unit |
| `make pnr UNIT=<unit>` | the OpenROAD flow on one unit or sub-module for ASAP7 at 460.8 MHz, to routing and both corners, with `scripts/pnr_report.py` |
| `make cellsearch-study` | the floating-point study of the SSB timing estimators over the 100 cell-search captures |

## Features in this release

- Ingress: 16-entry input FIFO with overrun counting, per-antenna DC removal,
  power and clip statistics for the AGC firmware, one NCO derotating both
  antennas with a continuous phase and the tracking loop's frequency added at
  symbol boundaries, the carrier-phase accumulator, gain with saturation to 12
  bits, and a sample-time counter.
- PSS search: SSB mixer in 7.5 kHz steps, half-band chain of constant
  coefficients to the SSB and PSS rates with the headroom of a full-scale
  ingress pair and every rounding half to even, 768-entry capture buffer of
  both antennas, 8-lane correlator with four segments per hypothesis and antenna on
  every PSS-rate sample, normalized metric without a divider, the four best
  peaks with a minimum spacing, and the fractional frequency offset from the
  segment phases.
- SSB detection: SSB symbols through the FFT with the candidate's offset
  removed, coherent SSS search over the 336 N_ID1 hypotheses, PBCH-DMRS search
  over the 8 hypotheses, fine timing from the phase slope of references
  smoothed over 15 subcarriers and the PBCH-DMRS slope, half-frame time,
  SS-RSRP and SS-SINR with the signal power from a lag correlation of the SSS
  channel, each candidate's SSS scaled by its own exponent and taken again
  with the refined offset when the PSS's offset was far off, candidate
  replacement, search results in registers, the serving cell and up to four
  neighbours in connected mode, with the serving cell's symbols never
  delayed by a neighbour's outside a share occasion, PBCH REs with local
  estimates on the control stream under an exponent taken from the serving
  cell's RSRP, and references for tracking.
- Symbol timing: grid placed at a programmed sample time, long and normal CPs
  at 15 and 30 kHz, FFT window at a fixed advance into the CP with its samples
  numbered from N - w so the advance puts no phase ramp on the subcarriers,
  slips of one sample per symbol from firmware or tracking that move the whole
  grid, the CP correlation of every transformed symbol, numerology and window
  changes through the commit protocol, and only the needed symbols sent on.
- FFT: one radix-2 butterfly with one registered complex multiply, four
  banked one-port memories scheduled without bank conflicts, block floating
  point, bit-reversed readout of the carrier's subcarriers, holding and
  dropping of symbols when the RE buffer is full, 1024-point windows packed
  into one memory so that a change of numerology loses nothing, and SSB jobs
  (rotated copy from the capture buffer, 256-point transforms of both
  antennas, 240 subcarriers out) in the engine's spare time.
- Tracking: a second-order frequency loop on the CP correlation, the phase
  between DMRS symbols of one job with each pilot rotated by the timing
  difference of the two symbols' windows (every slip and drift step between
  them), and the PBCH-DMRS phase of the serving SSB, with a lock that moves
  the loop's weight from the CP correlation to the references once the drift
  has settled,
  a timing loop on the estimates' phase slope with sample-clock drift and
  slips, hold-over, tracking lost and timing unlock, and per-symbol phase,
  timing and window-timing records that include the carrier phase.
- Buffers: four-slot RE buffer, two estimate sets, slot manager with holding
  for a pending PDSCH and release on abort, RE enumeration with DMRS CDM
  groups, SSB, CORESET and rate-matching rectangles, and the nearest-DMRS rule.
- Sequence generator: Gold sequence with GF(2) jump-ahead, 24 bits per cycle,
  round-robin between the chest and SSB detection.
- Channel estimation: LS with FD-OCC despreading for one or two ports of DMRS
  types 1 and 2, smoothing, the 2x2 noise covariance per RB group with a noise
  bias per coefficient set, Wiener interpolation from eight programmable
  coefficient sets with edge sets at allocation and PRG boundaries, removal of
  the DMRS power offset, and the phase slope and DMRS-to-DMRS phase for
  tracking, the latter on pilots rotated by a CORDIC by their symbols'
  window timing.
- Equalizer: the per-symbol phase and window-timing correction from the
  tracking records, MRC for one layer and MMSE-IRC for two with a closed-form inverse
  and one shared pipelined reciprocal, unbiased outputs and post-SINR per
  layer, and the data stream with full backpressure, abort beats and a clean
  soft reset.
- Control stream: AXI4-Stream with two beats per RE, one packet per symbol and
  channel, merge at packet boundaries, abort beats and a clean soft reset.
  PDCCH REs of up to two CORESETs leave with estimates and a noise variance
  from each CORESET symbol's own DMRS, by REG bundle or over the whole
  CORESET.
- Control: APB4 registers, programmed and active banks, four-deep job FIFO,
  two in-flight contexts, late-job dropping, PDSCH attach, cell search and
  connected-mode settings and results, tracking settings and results, noise
  biases per coefficient set, status FIFO, sticky events with a masked
  interrupt, and the soft reset.

The specification is `doc/interface.rst`. Each unit's microarchitecture is in
`doc/<unit>.rst`, the unit-to-unit interfaces in `doc/microarchitecture.rst`,
the review findings in `doc/design_review.rst`, the reference model in
`doc/verification_model.rst` and the top-level test plan in
`doc/verification.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Storage | at most 640,000 bits | 638,951 bits (606,963 in memories, 31,988 in flip-flops, all counted), by the coarse synthesis step of `make synth` on this release | `make synth` |
| Real multipliers of 12 bits or wider | at most 32 | 24 | `make synth` |
| Setup slack at 460.8 MHz, slow corner, before placement | not negative | +278.2 ps, resets excluded, no failing endpoint of 62,779 (492,323 cells, 117 of them RAM macros), each unit kept as a module | `make synth` |
| Setup and hold after routing at 460.8 MHz, WC and BC corners | not negative, no router DRC violation | routed: `rfl_seqgen` (+491.2 ps setup, +8.2 ps hold), `rfl_buffers_cstream` (+493.2 ps, +5.0 ps) and the equalizer's `rfl_eq_terms` (+678.0 ps, +22.1 ps), 0 DRC each; every other unit and sub-module stopped at an earlier stage (see the synthesis document, section Layout results) | `make pnr` |
| Last equalized element after the slot's last sample, 106 RB, two layers, both worst cases of the latency table in Rafaela-OFDM architecture, section Budgets, and the PDSCH attached at its deadline | 2 symbols | 1.23 symbols (40,389 cycles) in all three | `make test-top` (`latency2_dmrs3`, `latency2_dmrs3_11`, `latency2_attach`) |
| Post-equalization SINR against the model, 2x2, two layers, 200 slots at 20 dB (30 kHz, 51 RB) | within 0.5 dB | reported SINR -0.01 dB, measured against the sent symbols -0.01 dB, over 1,255,148 beats; one beat outside the per-beat bounds (`sinr_4`, known issue) | `make test` (`sinr_0` to `sinr_7`, summed by `scripts/sinr_target.py`) |
| Correct cell ID and half-frame timing within 2 samples, 100 captures of 2 ms at -3 dB per-antenna SNR, up to 20 kHz offset | at least 95 of 100 | 93 of 100 (missed): 4 half-frame times 2.2 to 4.5 samples off, 2 peaks not detected, 1 capture without a peak | `make test` (`cellsearch_0` to `cellsearch_12`, summed by `dv/py/cellsearch_figure.py`) |
| FFT busy cycles per symbol | about 23,900 (15 kHz), 11,000 (30 kHz) from Rafaela-OFDM architecture, section Main path | 23,966 and 11,004, also under SSB load | `make test-fft` |
| FFT SSB job | about 3,000 cycles; 2 jobs per data symbol at 15 kHz, 1 at 30 kHz, from the same section | 3,177 cycles; 2 and 1 | `make test-fft` (`ssb_rot`, `ssb_load15`, `ssb_load30`) |
| Equalizer cycles per RE | 13 or fewer | 13.00 with one and with two layers | `make test-equalizer` |
| PSS search band edges | SSB subcarriers 8 to 231 within 0.5 dB, PSS within 1 dB but for its four outer subcarriers each side (up to 6.1 dB), from the Interface specification, section SSB transform | 0.17 dB, 0.76 dB, outer 6.03 dB at 15 kHz (0.11, 0.73, 6.01 at 30 kHz) | `make test-pss_search` |
| RE enumeration | one RE every 2 cycles or better | 1.00 cycle per RE | `make test-buffers` |
| Half-band alias attenuation onto SSB subcarriers 8 to 231 | at least 40 dB, from the Interface specification, section SSB transform | 42.0 dB at 15 kHz, 41.6 dB at 30 kHz (largest alias, both antennas, tones over the whole alias band) | `make test-pss_search` |
| SSB path headroom | a full-scale ingress pair passes the mixer and half-band chain unsaturated, from the Interface specification, section SSB path arithmetic | largest part 5,115 and 5,166, worst error against the specified cascade 2.5 and 3.1 ingress units | `make test-pss_search` (`fullscale15_s3`, `fullscale30_s4`) |
| DMRS-to-DMRS phase under drift and slips | every step within its bound of the model | every step of 13 drift lines (20 to 100 ppm either way, up to 8 samples of spread, slips before, between and after the DMRS symbols) and of seed 87 within 0.47 of its bound | `make test-top` (`trk_sel_*`, `trk_drift_selective`, `trk_drift_selective_87`) |
| `make check` | at most 9,000 CPU seconds, build included | 6,212 CPU seconds, 20 min on eight idle cores (6,599 beside `make synth`); an earlier release took 12,730 on an idle machine of the same kind | `bash .ci/run` (its `make check took` line) |

`make mutants` runs every row of `dv/mutants/mutants.tsv`, and CI runs it
after the check. On this revision the table holds 72 rows: 51 are killed, 19
proved equivalent, none waived and 2 known survivors of SSB detection (m60,
m63), and none fails (`make mutants`, 21 min 34 s and 4,271 CPU seconds on
eight cores). Thirteen rows that had left the table while their logic was
still in the design are back with their original faults, m02, m22 and m30
on the lines that do their jobs today. m25 and m26 are back on the
soft-reset lines they were drawn on, and a new channel estimation test
(`srst_idle_s82`) was written for m25. The two former waivers, m32 and m47,
are proved by k-induction on the whole ingress, and m60 to m72 bring SSB
detection, PSS search, tracking and symbol timing to five rows each. The
mutants section of `doc/verification.rst` gives every row's outcome and how
each proof works.

`make formal` proves, by k-induction or unbounded PDR, that the job FIFO
keeps push order and its full and empty flags exact, that every job ends
exactly once, that the RE buffer's slot manager takes only free slots and
releases each when no reader needs it, and that the slot-boundary sequence
ends within 17 cycles (see the Formal proofs section of
`doc/verification.rst`).

Timing after routing is known only for the three designs in the table. The
place-and-route flow (`make pnr`) lays out one unit or sub-module at a time,
because the whole top (492,323 cells after synthesis) does not fit the machine.


## Known issues

Each line is a missing feature, a failing test kept in the suite, a missed
target, or a weakness found by a test or by reasoning. A failing test line
is flagged `:known` in its list, and its entry in `dv/tb/known_issues.txt`
states the ERROR lines it prints. It fails the check on any other outcome,
a time-out or crash included, and a missed figure counts as known only at
the value its entry states.

- Two-layer x on a few REs at the ends of segments, where the two layers'
  columns are nearly parallel, carries the estimate's own rounding through
  the edge sets' extrapolating rows. The specification's bound on x has a
  term for it, which leaves one beat outside in each of `layers_overrun`
  and `sinr_4` (model SINR 0.48 and 0.33), where the MMSE weights also pass
  the error on through the noise.
- The check met its CPU budget on one machine (6,212 of 9,000 CPU seconds)
  but missed it on an idle machine of the same kind on an earlier release
  (12,730). A two-core CI machine meets it only if it is about as fast per
  core.
- The cell-search target is missed: 93 of 100 captures against at least 95.
  Four misses are half-frame times 2.2 to 4.5 samples off with the right
  cell ID. Two of them (83 and 92) miss in the floating-point study without
  noise as well, because their paths lie closer than the SSB resolves. The
  other two (32 and 84) have three SSBs in the window, and combining a
  cell's SSBs is not built. Two peaks at -11.7 and -9.2 dB SS-SINR are not
  detected, and one capture at -11.1 dB has no peak.
- The SSB detection unit test `search_s3` fails: a 30 kHz SSB through one
  path faded to -14 dB takes a wrong N_ID1 after the references were
  smoothed over 15 subcarriers.
- With PBCH at one subcarrier spacing and the carrier's PDSCH at the
  other, single PBCH REs fall outside the y bound (`ssb_30k_on_15k`,
  `ssb_adjacent_15k_on_30k`). The PDSCH symbols end inside the SSB's window,
  and the specification's y bound allows for that only for other cells.
  In the failing packets most of the error energy has the shape of one
  sample at the window's end, and a window one SSB sample earlier explains
  about 70 % of it, so the cause is not settled. With the PDSCH 10 dB
  above the SSB in the next RBs, the serving cell's SS-SINR also reads low
  at 15 kHz on 30 kHz.
- The capture buffer's 10-bit words still clip a full-scale signal inside
  the SSB band (up to about 2,945 ingress units against 2,045), so ingress
  is not yet the only place that clips. Wider words cost 6,144 bits and a
  change to the FFT's SSB copy.
- The SS-SINR of a neighbour at -19.2 dB reads -13.3 dB in
  `ssb_neighbours`, within the specification's new bound.
- Two roundings still drop bits without cancelling their mean: the PSS
  correlator's input and segment sums, which feed only the search metric,
  and the final SS-RSRP and SS-SINR fields, which are floored within the
  one LSB that the result bounds allow. Found by reading the RTL, not by a
  test.
- With a 30 kHz SSB and SSB_SHARE 0, a neighbour's symbol is taken before
  the serving cell's symbol 3 only while the FFT has room for it among its
  main symbols. When the occasion's job has the FFT transform every symbol
  (PDCCH and PDSCH in `ssb_order_walk`), a neighbour within 1024 input pairs
  of the serving cell is therefore always reported skipped, because the
  loaded FFT takes exactly the SSB symbols that the serving cell needs. The
  specification allows this, and SSB_SHARE gives neighbours occasions of
  their own.
- `ssb_order_walk` with seed 203 (not a list line) measures the serving
  cell on every occasion, but 2 and 1 REs of two symbol 3 PBCH packets
  equalize to another QPSK point than the model's while every y and h is
  within its bounds. `ssb_fill_30k_on_15k` (a 30 kHz SSB on a 15 kHz
  carrier with four neighbours, serving cell at -0.9 dB SS-SINR) shows the
  same with one RE of a symbol 1 packet, on the previous release's RTL as
  well. The cause is not known.
- No register tells whether a search's frequency offset was refined from
  the PBCH DMRS. With the FFT fully loaded by data symbols a 15 kHz SSB's
  symbol 1 is lost before its second request, the peak is detected from
  symbol 3 alone, and `ssb_search_loaded` can only print the offset (176 Hz
  off, against the refined bound of 57 Hz).
- At -11 dB SS-SINR the SS-RSRP lower bound is below zero, so a zero
  result passes.
- The top-level testbench holds the SSB results to the result bounds with
  the capture buffer's rounding noise of 768 alone in N, not the
  specification's Q of 1,100 and more and its term of S / 5,000. Its SS-RSRP,
  FFO and PBCH bounds are therefore narrower than the specification's, but
  its SS-SINR bound lies higher, with a looser upper end, so an SS-SINR that
  reads too high by up to that difference would pass.
- The testbench holds every PDSCH beat to the statistical form of the
  specification's bounds, with the FFT's error counted as 4 q per part, and
  checks no hard form for them. A block within the specification can
  therefore fail a PDSCH line where the FFT's error on a part exceeds 4 q.
  PDCCH REs fail only outside the hard form. Those outside the statistical
  form alone are printed and counted without a limit, because the
  specification gives no number for them (87 in `pdcch_overlap_60`, 5 in
  `pdcch_overlap_120`). The check cannot see E0, so where the noise word
  reaches 8192 it takes the largest F that the specification allows.
- The specification's Sample input does not say how the gain's rounding
  treats a tie, and it allows the derotation an error below 2^-11 of full
  scale. The reference model rounds halves up, as the Ingress document
  states, but at NCO phase 0 the block rounds positive ties down. With
  NCO_FREQ 0 and a DC estimate whose fraction after rounding to 2^-4 is one
  half, every sample of that component is a tie, and the difference lands on
  the subcarriers near the carrier's centre. `pdcch_overlap_60` (60 ingress
  units per RE) has 16 PDCCH REs outside the hard form there. In a
  diagnostic build whose model rounded those ties toward zero, that line
  and six more seeds at the same level had none outside even the
  statistical form. The specification must either fix the tie at phase 0 or
  let the PDCCH bounds carry the ingress error near the centre.
- The reference model rounds the ingress output only while it derotates
  at the block's NCO phase. Under the frequency loop, or with an offset
  beyond NCO_FREQ, it keeps the unrounded value, so the block's rounding is
  a noise that the model leaves out on those lines.
- With SSB_SHARE 1 at 30 kHz and a job in every occasion's slot, the FFT
  takes one SSB symbol per data symbol, which is too few for a neighbour
  and the serving cell together: in `ssb_cp_gap` the serving cell is
  skipped on all four occasions. The specification allows this, but
  tracking then gets no SSB reference from those occasions.
- With 30 kHz PDSCH in the RBs next to a 30 kHz SSB, a PBCH RE at the top
  of the passband lies close to the y bound (`ssb_pdsch_adjacent30`). It
  was 0.2 % beyond it with the model's unrounded ingress output, and passes
  since the model rounds the ingress output.
- The DMRS phase sums the rotated pilots per 8-RB chunk before the
  product, not per pilot, because per-pilot products would need the
  earlier symbol's pilots (about 25 kbit at 106 RB) or a second read of its
  estimate set. With the windows aligned the two agree to within the noise
  (at most 0.032 rad in the chest unit tests), and the specification states
  the chunk form. Its drift part is only as good as TRK_TDRIFT: while the
  timing loop pulls in (seed 87, slot 2) it read about 119 Hz against a
  residual of -8.7 Hz, within its bound.
- With the lock's tracking settings from the start, a 2 kHz pull-in
  overshoots to -281 Hz and LOCK first reads 1 at the end of slot 7
  (`trk_lock_pull_in`). The specification therefore recommends pulling in
  at KF_P 2, KF_I 6 and KF_L 0 and changing to the tracking settings once
  LOCK reads 1. The tracking unit test `lock_acq` runs that sequence, and
  `trk_ramp_drift` runs it at the top level under a 50 ppm drift.
- With KF_L 0, LOCK does not compare TRK_DRIFT, so it can be set while
  TRK_DRIFT still holds most of a pull-in. Firmware that then changes to
  the tracking settings, as the specification recommends, unwinds that
  drift only slowly. In a 50 ppm, -520 Hz run (one path, 30 dB, KT_P 1,
  KT_I 4) LOCK was set with TRK_DRIFT at -2,732 against a limit of 512,
  the frequency error then rose from 70 to 239 Hz within the next slot,
  and the phase records lagged the signal by up to 0.16 rad on symbol 8.
  Comparing TRK_DRIFT whatever KF_L, or changing gains only once
  TRK_DRIFT is within that limit, kept the error below 0.05 rad there.
  The block meets its specification, and neither change has been made.
  Found by a scratch run of the top-level testbench, not by a listed line;
  `trk_ramp_drift` passes its bounds.
- The frequency-loop tests and the `trk_drift` lines fit each symbol's
  timing ramp against the model within a quarter of a sample pair (half in
  the `trk_drift` lines) before the bounds apply, so a ramp error below
  that passes them, even with TIME_EN clear where the ramp is known
  exactly. `trk_drift` passes on an equalizer that turns by the timing
  records, which the `trk_ramp` lines catch. Only those lines,
  `trk_drift_selective` and `trk_sel_*` hold the ramp to the window
  timings. Found by reading the testbench and by that run.
- `trk_sel_p80` (80 ppm, one path, grid 3 samples early) reads post-SINR
  about 3 dB above the model on the symbols of slot 3 that use DMRS symbol
  11. The excess does not depend on the grid error, and the phases and
  ramps lie within their prediction, so the noise estimate of that DMRS
  symbol is the suspect. The cause is not known.
- Two mutant rows of SSB detection survive and are listed as known (m60,
  m63). m60 moves the symbol-3 DMRS sum by one unit, below every tolerance
  of the SSB tests, which have no bit-exact model of those sums. m63 is
  equivalent by argument, but its proofs did not finish within the limit.
- The SSB detection unit test `sss_reject_weak_s37` fails: at DET_THRESH
  0.5 two weak cells whose SSS correlation by the interface specification
  is 0.374 and 0.427 are detected. The unit correlates the SSS against a
  PSS reference smoothed over 15 subcarriers, while the specification's
  `z_k` takes the PSS as received. The smoothed values (0.556 and 0.566)
  predict every decision of the line. The specification and the unit
  disagree, and neither has been changed. The smoothing also raises the
  value on noise (a model of the noise candidates gave a mean of 0.25
  against 0.21), so false detections at a given DET_THRESH are likelier
  than the formula states.
- Only `sss_reject_s36` and `sss_reject_weak_s37` run SSB detection above
  the DET_THRESH that noise candidates reach. Every other unit line uses
  0x2000, and the top-level testbench keeps the reset value of
  SEARCH_DET. A fault that turns off the SSS normalization pass, tried on
  a copy and not a row of the table, is caught by `sss_reject_s36` (10
  noise and non-SSS candidates detected); no top-level line was run on it.
- Coverage has run only over the unit lists of the buffers, control,
  ingress and sequence generator (97.6 to 100 % of line points). No
  functional bin has been sampled, and control `random_s2` and
  `ssb_regs_s1` and buffers `pdcch_rstn_s1` fail only in the coverage
  build, cause not found.
- The formal progress proof covers the slot-boundary sequence. That every
  job ends within one slot and two symbols relies on the datapath's
  latency, which is not proved, and the order of resource elements within
  a symbol is left to simulation.
- Only three designs are routed. The chest, SSB detection, PSS search and
  tracking sub-modules or units stopped at global routing, ingress at
  clock-tree synthesis, and the PDCCH estimator, FFT, control, buffers and
  symbol timing after synthesis. Paths between units are timed only before
  placement. The PDCCH estimator is synthesized flat,
  because Yosys fails on it in hierarchical synthesis. The chest's
  `che_re_ready` is combinational from `ctl_ctx_abort` through 11 cells
  (+175.6 ps before placement).
- One layer runs at 13 cycles per RE like two layers, which raised its
  latency from 1.04 to 1.23 symbols (within the target).
