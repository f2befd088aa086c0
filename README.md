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

which runs `make test` with `make lint`, `make elab` and `make mutants`
beside it, the mutants at a lower priority, and fails if any of them fails.
CI runs it through `.ci/run`, which first installs ccache and the Python
packages it needs. Test binaries and mutant copies are built at `-O2`
(`VL_OPT`), and ccache, when installed, lets a mutant copy reuse every
compiled file that its fault leaves unchanged.

`make check` starts the top-level build on every core and runs its lines
first, longest first, with lint and elab beside them, the unit builds and
tests and the cross-checks at a lower priority and the mutants lower still.
A mutant row that names an equivalence proof is settled by the proof without
a build. Nine tenths of a top-level line's time is spent evaluating the
design and its bound assertions in Verilator's scheduler, not in the
testbench. On this release `make check` took 37 minutes 51 seconds on an
idle eight-core machine from a clean clone (16,136 CPU seconds, the
top-level tests done after 36 minutes), over the aim of 30 minutes for the
whole check and well over the 10 minutes for lint, test and elab. On two
cores it would take more than two hours.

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

## Features in this release

- Ingress: 16-entry input FIFO with overrun counting, per-antenna DC removal,
  power and clip statistics for the AGC firmware, one NCO derotating both
  antennas with a continuous phase and the tracking loop's frequency added at
  symbol boundaries, the carrier-phase accumulator, gain with saturation to 12
  bits, and a sample-time counter.
- PSS search: SSB mixer in 7.5 kHz steps, half-band chain of constant
  coefficients to the SSB and PSS rates, 768-entry capture buffer of both
  antennas, 8-lane correlator with four segments per hypothesis and antenna on
  every PSS-rate sample, normalized metric without a divider, the four best
  peaks with a minimum spacing, and the fractional frequency offset from the
  segment phases.
- SSB detection: SSB symbols through the FFT with the candidate's offset
  removed, coherent SSS search over the 336 N_ID1 hypotheses, PBCH-DMRS search
  over the 8 hypotheses, fine timing from the phase slope, half-frame time,
  SS-RSRP and SS-SINR, candidate replacement, search results in registers, the
  serving cell and up to four neighbours in connected mode, PBCH REs with local
  estimates on the control stream, and references for tracking.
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
  between DMRS symbols of one job with each pilot rotated by its symbol's
  timing record, and the PBCH-DMRS phase of the serving SSB, with a lock
  that moves the loop's weight from the CP correlation to the references,
  a timing loop on the estimates' phase slope with sample-clock drift and
  slips, hold-over, tracking lost and timing unlock, and per-symbol phase and
  timing records that include the carrier phase.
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
  timing records.
- Equalizer: the per-symbol phase and timing correction from the tracking
  records, MRC for one layer and MMSE-IRC for two with a closed-form inverse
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
| Storage | at most 640,000 bits | 636,680 bits (605,147 in memories, 31,533 in flip-flops, all counted), by the coarse synthesis step of `make synth` on this release | `make synth` |
| Real multipliers of 12 bits or wider | at most 32 | 24 | `make synth` |
| Setup slack at 460.8 MHz, slow corner | not negative after routing (`make pnr`) | +88.3 ps before placement on this release, resets excluded, no failing endpoint of 60,337 (458,494 cells, 117 of them RAM macros); the tightest paths are the PSS correlator's sample counter and the chest's noise collection | `make synth` |
| Last equalized element after the slot's last sample, 106 RB, two layers, both worst cases of the latency table in Rafaela-OFDM architecture, section Budgets, and the PDSCH attached at its deadline | 2 symbols | 1.23 symbols (40,389 cycles) in all three | `make test-top` (`latency2_dmrs3`, `latency2_dmrs3_11`, `latency2_attach`) |
| Post-equalization SINR against the model, 2x2, two layers, 200 slots at 20 dB (30 kHz, 51 RB) | within 0.5 dB | reported SINR -0.01 dB, measured against the sent symbols -0.01 dB, over 1,255,148 beats; one beat outside the per-beat bounds (`sinr_4`, known issue) | `make test` (`sinr_0` to `sinr_7`, summed by `scripts/sinr_target.py`) |
| Correct cell ID and half-frame timing within 2 samples, 100 captures of 2 ms at -3 dB per-antenna SNR, up to 20 kHz offset | at least 95 of 100 | 92 of 100 (missed): 5 half-frame times 2.2 to 4.5 samples off, 1 capture without a peak, 1 not detected, 1 wrong SSB index | `make test` (`cellsearch_0` to `cellsearch_12`, summed by `dv/py/cellsearch_figure.py`) |
| FFT busy cycles per symbol | about 23,900 (15 kHz), 11,000 (30 kHz) from Rafaela-OFDM architecture, section Main path | 23,966 and 11,004, also under SSB load | `make test-fft` |
| FFT SSB job | about 3,000 cycles; 2 jobs per data symbol at 15 kHz, 1 at 30 kHz, from the same section | 3,177 cycles; 2 and 1 | `make test-fft` (`ssb_rot`, `ssb_load15`, `ssb_load30`) |
| Equalizer cycles per RE | 13 or fewer | 13.00 with one and with two layers | `make test-equalizer` |
| PSS search band edges | SSB subcarriers 8 to 231 within 0.5 dB, PSS within 1 dB but for its four outer subcarriers each side (up to 6.1 dB), from the Interface specification, section SSB transform | 0.17 dB, 0.76 dB, outer 6.03 dB at 15 kHz (0.11, 0.73, 6.01 at 30 kHz) | `make test-pss_search` |
| RE enumeration | one RE every 2 cycles or better | 1.00 cycle per RE | `make test-buffers` |
| Half-band alias attenuation onto SSB subcarriers 8 to 231 | at least 40 dB, from the Interface specification, section SSB transform | 42.0 dB at 15 kHz, 41.6 dB at 30 kHz (largest alias, both antennas, tones over the whole alias band) | `make test-pss_search` |

`make mutants` runs all 32 rows of `dv/mutants/mutants.tsv` for the enabled
units: 25 are killed, 6 proved equivalent and 1 waived with its reason (see
the mutants section of `doc/verification.rst`).

Timing at 460.8 MHz has been checked only on the synthesized netlist before
placement (`make synth`, see `doc/synthesis.rst`). The place-and-route flow
(`make pnr`) does not exist yet.

## Known issues

Each line is a missing feature, a failing test kept in the suite, a missed
target, or a weakness found by a test or by reasoning.

- Two-layer x on a few REs at the ends of segments, where the two layers'
  columns are nearly parallel, carries the estimate's own rounding through
  the edge sets' extrapolating rows. The specification's bound on x now has
  a term for it, which leaves one beat outside in each of `layers_overrun`
  and `sinr_4` (model SINR 0.48 and 0.33), where the MMSE weights also pass
  the error on through the noise.
- The lock of the frequency loop slows the recovery from the drift that a
  pull-in leaves in TRK_DRIFT. With KF_L 2 and LOCK_TH 6 set in a copy of
  `trk_pull_in`, the error stayed at -37 to -92 Hz over slots 4 and 5 while
  TRK_DRIFT still held about -50 Hz per slot from the pull-in (within the
  specification's 240 Hz, see the tracking document, section Lock). Every
  top-level tracking test keeps KF_L at 0, so the lock's gains are exercised
  only by the tracking unit tests.
- The DMRS phase removes a timing change between its two DMRS symbols only
  as far as the timing records hold it. The timing loop's own error still
  enters, weighted by the channel's power across the band. A record is
  written at its CP end, so when the slope of the first DMRS symbol later
  finds the grid samples off and slips follow before the second, the records
  miss those slips. The block then sums the rotated pilots per 8-RB chunk
  before the product, which departs from the specification's per-pilot sum
  under such a ramp. `trk_drift_selective` (seed 86) predicts every DMRS step
  from the block's own records and windows and passes. A probe with seed 87
  (100 ppm drift, two paths 4.7 samples apart, not a list line) found two
  slots of seven whose DMRS step differs from the model's by 90 Hz or more
  (slot 1 about 1,234 Hz against 230.5 Hz), both with TRK_TIME moving by 0.8
  sample pairs or more between the DMRS symbols. The top-level tests leave
  PHASE_EN clear while checking the DMRS step.
- The cell-search target is missed: 92 of 100 captures against at least 95.
  Five misses are half-frame times 2.2 to 4.5 samples off with the right
  cell ID, four of them with a 15 kHz SSB at -3.8 to -8.6 dB model SS-SINR
  (the half-frame time now averages the PSS and SSS slope with the
  PBCH-DMRS slope over the whole SSB), one with a 30 kHz SSB. The others
  are a capture without a peak at -11.1 dB SS-SINR, one not detected with a
  5.5 kHz offset error left after the PSS at -9.2 dB, and one wrong SSB
  index at -11.7 dB.
- With a 15 kHz SSB the detector requests SSB symbol 1 again after the SSS
  test for the PBCH-DMRS slope; by the specification's count this leaves a
  margin of about 14,000 cycles before the capture buffer overwrites that
  symbol, smaller than at 30 kHz (see the SSB detection document). An FFT
  that holds the request longer leaves the peak detected from symbol 3
  alone, with the PSS offset estimate as its FFO.
- No top-level test runs a search with a carrier phase; the SSB detection
  unit test `carrier` does.
- No top-level test drives a strong signal just outside the SSB's band; the
  half-band chain's alias attenuation is measured with tones by the PSS
  search unit tests.
- Connected mode: the top-level tests `ssb_30k_on_15k`, `ssb_15k_on_30k`
  and `ssb_pdsch_overlap` fail on single PBCH REs. The windows and the
  PBCH noise variance agree with the model, and the FFT checker's
  capture-read assertions hold. A fit of the failing packets' errors with
  one wrong window sample removes only 15 to 76 % of their energy, so no
  single sample explains them. In the mixed-spacing tests they are largest
  at the SSB edge next to the PDSCH, in the half-band chain's transition
  band, and they remain at a 10 dB lower input level, so they are not
  clipping; their cause is not known. The model's transform also differs
  from the specification's 256-point definition by up to 5 % of the RMS.
  In `ssb_pdsch_overlap` the ingress output clips (GAIN 4 with PDSCH on
  every RB), and the block's mixer and half-band stages saturate the
  clipped pairs again where the model works in real arithmetic; at a 10 dB
  lower level the test passes. With other cells stronger than the serving
  cell the PBCH values keep only a few bits, and the specification gives
  no rule for the PBCH exponent.
- With SSB_SHARE 1 at 30 kHz and a job in every occasion's slot, the FFT
  takes one SSB symbol per data symbol, which is too few for a neighbour
  and the serving cell together: in `ssb_cp_gap` the serving cell is
  skipped on all four occasions. The specification allows this, but
  tracking then gets no SSB reference from those occasions.
- The SS-SINR of a neighbour well below the serving cell reads high, inside
  the specification's result bounds but by up to 13.4 dB for a cell at
  -19 dB in `ssb_neighbours`, because the second-difference noise estimate
  does not see all of another cell's overlapping SSB.
- One layer now runs at 13 cycles per RE like two layers, which raised its
  latency from 1.04 to 1.23 symbols (within the target).
- Coverage, formal proofs and the place-and-route flow are not set up yet.
