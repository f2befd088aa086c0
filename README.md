# Rafaela-OFDM

Rafaela-OFDM is the inner receiver of a two-antenna 5G NR RedCap downlink modem,
written by hand in Verilog-2005 for one 460.8 MHz clock. It takes both antennas'
samples at 30.72 Msps, demodulates the OFDM symbols that firmware schedules with
per-slot jobs, estimates the channel from the PDSCH DMRS and sends equalized
resource elements with their post-SINR to the demapper over AXI4-Stream.

```
 in pairs --> ingress --> symbol timing --> FFT --> RE buffer --> RE enumerator --> chest --> equalizer --> data stream
 (30.72 Msps)  DC, NCO,     grid, CP,       radix-2,  4 slots,     rate matching,    LS, OCC,   MRC,         AXI4-Stream
               power, gain  window, slips   BFP       2 antennas   nearest DMRS      Wiener     post-SINR
                                                          ^                            |  ^
                                                          +---- DMRS symbols ----------+  +-- seqgen (Gold, jump-ahead)
 APB4 --> control: registers, job FIFO, two job contexts, PDSCH attach, status FIFO, events, soft reset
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
On a clean clone with eight cores `make check` takes about 16 minutes (lint and
elab about a minute, `make test` about 9 minutes, `make mutants` about 6
minutes), which misses the aim of 10 minutes.
Verilator 5.052, slang, Yosys, Python 3 with NumPy and py3gpp are used.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the top and on every unit build |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | every unit test, the register-header and py3gpp cross-checks, and the top-level tests, on fixed seeds |
| `make test-<unit>` | one unit's tests |
| `make test-top` | the top-level tests |
| `make synth` | storage bits per array, every multiplier with its operand widths, and ASAP7 synthesis with RAM macros and timing before placement (`doc/synthesis.rst`) |
| `make mutants` | the one-line faults of `dv/mutants/mutants.tsv` against their unit tests |

## Features in this release

- Ingress: 16-entry input FIFO with overrun counting, per-antenna DC removal,
  power and clip statistics for the AGC firmware, one NCO derotating both
  antennas with a continuous phase, gain with saturation to 12 bits, and a
  sample-time counter.
- Symbol timing: grid placed at a programmed sample time, long and normal CPs
  at 15 and 30 kHz, FFT window at a fixed advance into the CP with its samples
  numbered from N - w so the advance puts no phase ramp on the subcarriers,
  slips of one sample per symbol that move the whole grid, numerology and
  window changes through the commit protocol, and only the needed symbols
  sent on.
- FFT: one radix-2 butterfly with one registered complex multiply, four
  banked one-port memories scheduled without bank conflicts, block floating
  point, bit-reversed readout of the carrier's subcarriers, holding and
  dropping of symbols when the RE buffer is full, 1024-point windows packed
  into one memory so that a change of numerology loses nothing, and SSB jobs
  (rotated copy from the capture buffer, 256-point transforms of both
  antennas, 240 subcarriers out) in the engine's spare time. PSS search and
  SSB detection are not built, so the SSB ports are tied off in the top.
- Buffers: four-slot RE buffer, two estimate sets, slot manager with holding
  for a pending PDSCH and release on abort, RE enumeration with DMRS CDM
  groups, SSB, CORESET and rate-matching rectangles, and the nearest-DMRS rule.
- Sequence generator: Gold sequence with GF(2) jump-ahead, 24 bits per cycle,
  round-robin between users.
- Channel estimation: LS with FD-OCC despreading for DMRS types 1 and 2,
  smoothing and noise variance per RB group, Wiener interpolation from eight
  programmable coefficient sets with edge sets at allocation and PRG
  boundaries, and removal of the DMRS power offset.
- Equalizer: one-layer MRC with a shared pipelined reciprocal, post-SINR, and
  the data stream with full backpressure, abort beats and a clean soft reset.
- Control: APB4 registers, programmed and active banks, four-deep job FIFO,
  two in-flight contexts, late-job dropping, PDSCH attach, status FIFO, sticky
  events with a masked interrupt, and the soft reset.

The specification is `doc/interface.rst`. Each unit's microarchitecture is in
`doc/<unit>.rst`, the unit-to-unit interfaces in `doc/microarchitecture.rst`,
the review findings in `doc/design_review.rst`, the reference model in
`doc/verification_model.rst` and the top-level test plan in
`doc/verification.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Storage | at most 640,000 bits | 644,590 bits (615,479 in memories, 29,111 in flip-flops, all counted), over target | `make synth` |
| Real multipliers of 12 bits or wider | at most 32 | 24 | `make synth` |
| Setup slack at 460.8 MHz, slow corner | not negative after routing (`make pnr`) | -144.1 ps before placement, resets excluded, 58 failing endpoints (SSB detection and channel estimation) | `make synth` |
| Last equalized element after the slot's last sample, 106 RB, both worst cases of the latency table in Rafaela-OFDM architecture, section Budgets | 2 symbols, with two layers | 1.04 symbols with one layer | `make test-top` (`latency_dmrs3`, `latency_dmrs3_11`) |
| Post-equalization SINR against the model | within 0.5 dB, two layers, 200 slots at 20 dB | not measured: two layers are not built. One layer: 0.00 dB difference over 24,478 elements | `make test-top` (`e2e_30k`) |
| Cell ID and timing at -3 dB | 95 % of 100 captures | not measured: cell search is not built | none |
| FFT busy cycles per symbol | about 23,900 (15 kHz), 11,000 (30 kHz) from Rafaela-OFDM architecture, section Main path | 23,966 and 11,004, also under SSB load | `make test-fft` |
| FFT SSB job | about 3,000 cycles; 2 jobs per data symbol at 15 kHz, 1 at 30 kHz, from the same section | 3,177 cycles; 2 and 1 | `make test-fft` (`ssb_rot`, `ssb_load15`, `ssb_load30`) |
| Equalizer cycles per RE | 13 or fewer | 8.00 | `make test-equalizer` |
| Interpolator cycles per RE, one layer | 13 or fewer | 8.10 (type 1), 7.09 (type 2) | `make test-chest` |
| RE enumeration | one RE every 2 cycles or better | 1.00 cycle per RE | `make test-buffers` |

`make mutants` kills 24 of the 30 one-line faults of `dv/mutants/mutants.tsv`;
four are proved equivalent and two are waived with their reasons (see the
mutants section of `doc/verification.rst`).

Timing at 460.8 MHz has been checked only on the synthesized netlist before
placement (`make synth`, see `doc/synthesis.rst`). The place-and-route flow
(`make pnr`) does not exist yet.

## Known issues

Each line is a missing feature, a failing test kept in the suite, or a
weakness found by a test or by reasoning.

- Two layers and MMSE-IRC are not built. A descriptor asking for two layers is
  refused, and the two-layer SINR target is not measured.
- Cell search (PSS search, SSS and PBCH-DMRS detection), tracking, the
  per-symbol phase rotation and the carrier phase compensation are not built.
  The grid and the NCO frequency are programmed by firmware (known timing).
- The control stream carries nothing: PDCCH and PBCH output are not built, so
  CORESET and SSB rectangles only take part in rate matching, and the PBCH
  flag of a job has no effect.
- Top-level test `overrun` fails (listed known issue): in a faded RB the FFT
  rounding noise on Y, within the FFT's own accuracy bound, exceeds the fixed
  bound on x of the specification. The bound on x needs to allow for the
  channel power of the RE, or the FFT needs more precision.
- The top-level data tests fail against the reference model, which still
  demodulates each window from its first sample instead of numbering it from
  N - w as the specification's Demodulation section requires, so the model
  keeps the window advance's phase ramp and its estimates are worse than the
  block's. With the model aligned the same way, `e2e_30k` still fails its
  post-SINR bound at about 28 dB (586 against 668, bound 67).
- NOISE_BIAS is one value for all jobs. With the default coefficient sets it
  fits DMRS type 1 interior RBs, so the reported SINR is off by about 1 dB for
  type 2 and by more in two-RB segments.
- The chest flushes its pilot window only on a set release that passes through
  the RE stream. A set released otherwise (an aborted DMRS job, a DMRS symbol
  no data symbol uses) could leave stale pilots for the next smoothing pass of
  a short segment. Found by reasoning, not by a test.
- While a smoothing pass runs (up to about 4,300 cycles per DMRS symbol) the
  interpolator gets no multiplier cycles.
- Coverage, formal proofs and the place-and-route flow are not yet set up;
  they join once every unit runs at the top level.
