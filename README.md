# Rafaela-OFDM

Rafaela-OFDM is the inner receiver of a two-antenna 5G NR RedCap downlink modem,
written by hand in Verilog-2005 for one 460.8 MHz clock. It takes both antennas'
samples at 30.72 Msps, finds cells and measures them from their SSBs, tracks
frequency and timing, demodulates the OFDM symbols that firmware schedules with
per-slot jobs, estimates the channel from the PDSCH DMRS and sends equalized
resource elements of one or two layers with their post-SINR to the demapper over
AXI4-Stream. PBCH resource elements with their estimates leave on a second
stream for the decoder.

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

which runs `make lint`, `make elab`, `make test` and `make mutants` in turn.
CI runs it through `.ci/run`, which first installs the Python packages it needs.
The run time of `make check` on a clean clone was not measured for this
release. On a machine shared with other builds, `make test` took 55 minutes
and `make mutants` 23 minutes, so the aim of 10 minutes for lint, test and
elab is likely missed. Verilator 5.052, slang, Yosys, Python 3 with NumPy and py3gpp are used.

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
  between DMRS symbols of one job and the PBCH-DMRS phase of the serving SSB,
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
  tracking.
- Equalizer: the per-symbol phase and timing correction from the tracking
  records, MRC for one layer and MMSE-IRC for two with a closed-form inverse
  and one shared pipelined reciprocal, unbiased outputs and post-SINR per
  layer, and the data stream with full backpressure, abort beats and a clean
  soft reset.
- Control stream: AXI4-Stream with two beats per RE, one packet per symbol and
  channel, merge at packet boundaries, abort beats and a clean soft reset.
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
| Storage | at most 640,000 bits | 644,590 bits (615,479 in memories, 29,111 in flip-flops, all counted): over the limit | `make synth` |
| Real multipliers of 12 bits or wider | at most 32 | 24 | `make synth` |
| Setup slack at 460.8 MHz, slow corner | not negative after routing (`make pnr`) | -144.1 ps before placement, resets excluded, 58 failing endpoints (SSB detection and channel estimation) | `make synth` |
| Last equalized element after the slot's last sample, 106 RB, two layers, both worst cases of the latency table in Rafaela-OFDM architecture, section Budgets, and the PDSCH attached at its deadline | 2 symbols | 1.23 symbols (40,391 cycles) in all three | `make test-top` (`latency2_dmrs3`, `latency2_dmrs3_11`, `latency2_attach`) |
| Post-equalization SINR against the model, 2x2, two layers, 200 slots at 20 dB (30 kHz, 51 RB) | within 0.5 dB | reported SINR -0.02 dB, measured against the sent symbols -0.01 dB; 11,980 of 1,255,148 beats outside the per-beat bounds (known issue) | `make test` (`sinr_0` to `sinr_7`, summed by `scripts/sinr_target.py`) |
| Correct cell ID and half-frame timing within 2 samples, 100 captures of 2 ms at -3 dB per-antenna SNR, up to 20 kHz offset | at least 95 of 100 | 92 of 100 (missed): 5 half-frame times 2.2 to 4.5 samples off, 1 wrong SSB index, 1 peak not declared detected, 1 capture without a peak | `make test` (`cellsearch_0` to `cellsearch_12`, summed by `dv/py/cellsearch_figure.py`) |
| FFT busy cycles per symbol | about 23,900 (15 kHz), 11,000 (30 kHz) from Rafaela-OFDM architecture, section Main path | 23,966 and 11,004, also under SSB load | `make test-fft` |
| FFT SSB job | about 3,000 cycles; 2 jobs per data symbol at 15 kHz, 1 at 30 kHz, from the same section | 3,177 cycles; 2 and 1 | `make test-fft` (`ssb_rot`, `ssb_load15`, `ssb_load30`) |
| Equalizer cycles per RE | 13 or fewer | 13.00 with one and with two layers | `make test-equalizer` |
| PSS search band edges | SSB subcarriers 8 to 231 within 0.5 dB, PSS within 1 dB but for its four outer subcarriers each side (up to 6.1 dB), from the Interface specification, section SSB transform | 0.17 dB, 0.76 dB, outer 6.03 dB at 15 kHz (0.11, 0.73, 6.01 at 30 kHz) | `make test-pss_search` |
| RE enumeration | one RE every 2 cycles or better | 1.00 cycle per RE | `make test-buffers` |

`make mutants` runs 28 of the 30 rows of `dv/mutants/mutants.tsv`: 24 are
killed, 3 proved equivalent and 1 waived with its reason. Nine rows whose
lines changed in this release were dropped and nine new rows were drawn across
the changed and new units (see the mutants section of `doc/verification.rst`).

Timing at 460.8 MHz has been checked only on the synthesized netlist before
placement (`make synth`, see `doc/synthesis.rst`). The place-and-route flow
(`make pnr`) does not exist yet.

## Known issues

Each line is a missing feature, a failing test kept in the suite, a missed
target, or a weakness found by a test or by reasoning.

- Two-layer beats outside the bounds (`layers_*`, `latency2_dmrs3`,
  `sinr_*`, and one-layer `cfo`, `no_context`, `overrun`): the SINR of whole
  RB groups is 10 to 36 % off the model's where all the group's pilots are
  smoothed by a left edge set, and since the noise bias became one per
  coefficient set. I and Q fall outside where a layer's model SINR is below
  about 0.4, and on the DC subcarrier. `cfo`, `no_context` and `overrun`
  passed before the noise bias per set.
- Tracking at the top level (`trk_pull_in`, `trk_numerology`, `trk_drift`):
  the frequency loop settles 40 to 110 Hz off the offset where the tests
  expect 50 Hz (the specification gives no accuracy), and under 100 ppm of
  sample-clock drift the grid lags the signal by 1.5 to 2.1 samples while
  TRK_TIME reads under 0.9, which lowers the reported SINR.
- The cell-search target is missed (92 of 100). Five misses are half-frame
  times 2.2 to 4.5 samples off with closely spaced paths and SS-SINR of
  -3.8 to -8.6 dB, the others a wrong SSB index, a peak not declared detected
  and a capture without a peak, all below -9 dB SS-SINR.
- A 15 kHz SSB's symbol 1 is requested by SSB detection only after the SSS
  test, about 14,000 cycles before the capture buffer overwrites it. A search
  whose SSB requests wait longer at the FFT, for example behind data symbols
  with the grid running, loses the candidate.
- Connected mode: the top-level tests `ssb_30k_on_15k`, `ssb_15k_on_30k`,
  `ssb_pdsch_overlap`, `ssb_neighbours`, `ssb_ctrl_hold` and `ssb_cp_gap`
  fail. PBCH y and h differ in phase across subcarriers from the model
  (connected-mode windows start at a capture entry, 4 or 8 samples apart),
  and a serving cell skipped in an occasion loses its PBCH packets.
- The control stream's noise-variance field (15 bits with 6 fractional bits
  at the packet's exponent) saturates for PBCH below about 30 dB SNR. The
  format needs more range.
- CARRIER_PHASE is not removed from SSB symbols, so the SSB tracking phase
  includes it. No top-level test runs the SSB path with a carrier phase.
- The PDCCH path (CORESET read-back, PDCCH DMRS estimation, PDCCH packets) is
  not in this release, so CORESET rectangles only take part in rate matching.
- Storage is 644,590 bits by `make synth`, 4,590 over the limit of 640,000; the flip-flops (29,111, every pipeline register included) have grown most with the new units, counting every flip-flop as storage.
- PSS search unit test `pss_edge64_s1` fails against the 6 dB band-edge figure
  that the specification stated before (6.03 dB measured at a quarter of the
  stage rate, where every half-band filter is 6.02 dB down); the
  specification now allows 6.1 dB and the test's bound is still 6 dB.
- SSB detection unit test `neighbours_s14` fails: a neighbour measured below
  about 0 dB SINR reads 3.3 dB high, because the noise estimate misses part
  of another cell's overlapping SSB.
- One layer now runs at 13 cycles per RE like two layers, which raised its
  latency from 1.04 to 1.23 symbols (within the target).
- Mutant rows m39 and m40 (PSS search) survive their unit tests without a
  proof or a new test, so PSS search is not yet in `make mutants`.
- Setup timing before placement fails at 460.8 MHz by up to 144 ps on 58
  endpoints: the magnitude step of SSB detection's PBCH-DMRS search and the
  DMRS phase accumulation of the chest's tracking measurement each need one
  more pipeline stage (`make synth`).
- Coverage, formal proofs and the place-and-route flow are not set up yet.
