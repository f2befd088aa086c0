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
| `syn/` | synthesis settings |

## Building and testing

The test command is

```
make check
```

which runs `make lint`, `make elab`, `make test` and `make mutants` in turn.
CI runs it through `.ci/run`, which first installs the Python packages it needs.
Verilator 5.052, slang, Yosys, Python 3 with NumPy and py3gpp are used.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the top and on every unit build |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | every unit test, the register-header and py3gpp cross-checks, and the top-level tests, on fixed seeds |
| `make test-<unit>` | one unit's tests |
| `make test-top` | the top-level tests |
| `make synth` | storage bits per array and every multiplier with its operand widths |
| `make mutants` | the one-line faults of `dv/mutants/mutants.tsv` against their unit tests |
