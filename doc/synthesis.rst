Synthesis
=========

``make synth`` synthesizes ``rfl_top`` twice. A coarse Yosys pass keeps
memories and multipliers as cells and counts them against the storage and
multiplier targets of the requirements. The OpenROAD flow then synthesizes the
design for ASAP7 at 460.8 MHz, with every RAM over 4,096 bits built from the
platform's macros, and OpenSTA times the netlist before placement. The report
is printed and written to ``build/synth/report.txt``.

You run it with::

    make synth

or ``make BUILD=<folder> synth`` to work in another build folder.
``FLOW_HOME`` must point to the ``flow`` folder of the OpenROAD flow scripts,
and Yosys, OpenSTA (``sta``), Verilator and slang must be on ``PATH``. The
target is not part of ``make check``. It takes half an hour or more, nearly all
of it in the flow's technology mapping.

Steps
-----

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Step
     - Tool
     - Output in ``build/synth``
   * - RAM wrapper test, behavioural and macro branches
     - Verilator
     - ``ram_array/run.log``, ``ram_macros/run.log``
   * - Lint of the macro branch at every array shape of the design
     - Verilator ``-Wall``, slang
     - ``lint_*.log``
   * - Coarse synthesis
     - Yosys (``syn/synth.ys``)
     - ``coarse.json``, the storage and multiplier sections of the report
   * - Flow synthesis
     - OpenROAD flow (``syn/config.mk``, ``syn/constraint.sdc``)
     - ``flow/results/asap7/rfl_top/base/1_2_yosys.v`` and ``1_synth.odb``,
       log in ``flow.log``
   * - Timing before placement
     - OpenSTA (``scripts/synth_timing.tcl``)
     - ``timing.txt`` (every endpoint with its worst path),
       ``worst_path.txt``
   * - Report
     - ``scripts/synth_report.py``
     - ``report.txt``

The target fails when a step fails, when the report misses a section or meets
a line it cannot parse, when a writable array over 4,096 bits is left outside
the macros, or when storage or multipliers are over target. Negative slack is
reported but does not fail ``make synth``: timing is signed off by
``make pnr`` after placement and routing.

Storage and multipliers
-----------------------

Storage counts the logical bits of every RAM, ROM, register file and
flip-flop in the coarse netlist, before any macro mapping, so the macros'
unused bits are not counted. Flip-flop bits are listed per unit. Multipliers
are listed with their operand widths after width reduction, in three groups:
real multipliers with both operands 12 bits or wider (the counted ones),
narrower multipliers (the PSS and SSB arithmetic among them), and
multipliers by a constant.

Storage savings
~~~~~~~~~~~~~~~

The changes below keep storage under the target with room for the other
units. None of them changes what a unit computes. All but one keep the timing
of the unit's outputs, and the sequence generator's jump now takes a fixed
nine cycles (see the sequence generator document). Each saving is the
difference in the coarse count of ``make synth`` before and after the change.

.. list-table::
   :header-rows: 1
   :widths: 64 14 22

   * - Change
     - Unit
     - Bits saved
   * - The twiddle table holds residuals from straight lines instead of the
       rounded values, first 7 bits from four lines per part (from 23 bits
       after synthesis), then one bit per part from sixteen lines, with the
       lines in a 16 x 36 table
     - FFT
     - 4,800
   * - The jump of the Gold generator squares and shifts over the bits of the
       distance, so the 1,344-bit jump table and its 62-bit output register
       are gone
     - sequence generator
     - 1,403
   * - The reciprocal seeds are held as a line per 16 seeds and a 2-bit rest
       per seed (from 9 bits per seed)
     - equalizer
     - 896
   * - The input FIFO keeps the low 8 bits of each pair's sample time, and
       the pair pipeline restores the upper 24 from the counter
     - ingress
     - 384
   * - The rotator reads its arctangent table once per step, where the add
       and the subtract each had a copy
     - equalizer
     - 272
   * - The DC estimator forms the rounded error beside the difference, which
       removes one 33-bit register per component
     - ingress
     - 132
   * - The jump polynomial and the sequence window share one register per
       LFSR
     - sequence generator
     - 62
   * - Total
     -
     - 7,949

RAM macros
----------

The wrappers ``rfl_ram_sp`` (one port) and ``rfl_ram_1r1w`` (one read and
one write port) hold a behavioural array unless ``RFL_ASAP7_MACROS`` is
defined, and only ``syn/config.mk`` defines it. With the define, an array
over 4,096 bits is built by ``rfl_ram_sp_macros`` or ``rfl_ram_1r1w_macros``
(in ``syn/rtl``) from a grid of macros, tiled in depth and in width:

* ``rfl_ram_sp`` uses the platform's fakeram macros, which have one port and
  no write mask.
* ``rfl_ram_1r1w`` uses the fakeregfile macros, which have one read and one
  write port. Their write mask is tied to all ones.

The macro shape is chosen from the wrapper's parameters: the one whose tiling
takes the least floor area, counting each macro's LEF footprint grown by the
2 um placement halo on every side, and on a tie the one with fewer tiles.
The halo is ``MACRO_PLACE_HALO`` of ``syn/config.mk`` and is repeated in the
two tiling modules, so the two must change together. The address bits above
the macro depth select a row of macros. A row-select register, loaded on each
read, steers the read data, so a depth-tiled array has a multiplexer after
the macro outputs. The padding bits of the last column are written as zero
and never read. Smaller arrays stay behavioural and become flip-flops.

.. list-table:: Macro mapping, measured by ``make synth``
   :header-rows: 1
   :widths: 34 12 22 12 10

   * - Array
     - Depth x width
     - Macro
     - Rows x columns
     - Macros
   * - RE buffer slots and estimate sets (``u_buffers``, 10 arrays)
     - 1272 x 24
     - ``fakeram7_256x32``
     - 5 x 1
     - 50
   * - FFT memory banks (``u_fft``, 16 arrays)
     - 512 x 24
     - ``fakeram_512x8``
     - 1 x 3
     - 48
   * - Wiener coefficient sets (``u_chest.u_fir.u_coef_ram``)
     - 768 x 12
     - ``fakeram_512x8``
     - 2 x 2
     - 4
   * - Noise covariance (``u_chest.u_noise.u_noise_ram``)
     - 106 x 64
     - ``fakeregfile_128x64``
     - 1 x 1
     - 1
   * - SSB capture buffer (``u_pss_search.u_capture.u_ram``)
     - 768 x 40
     - ``fakeregfile_128x64``
     - 6 x 1
     - 6
   * - PSS correlator delay line (``u_pss_search.u_corr.u_line``)
     - 144 x 32
     - ``fakeregfile_128x64``
     - 2 x 1
     - 2
   * - SSB detection working store (``u_ssb_detect``, 3 arrays)
     - 256 x 20
     - ``fakeregfile_128x64``
     - 2 x 1
     - 6

The fake macros carry timing and layout views only. The wrappers rely on two
properties that the memories replacing them must have: the read data holds
while a macro is not read, including during a write, and a register-file read
of the word written in the same cycle returns the old word. The behavioural
models in ``syn/macros`` have exactly these properties. They are used in
simulation only, because the flow takes the macros from their Liberty and LEF
views.

The flow keeps its own limit of 4,096 bits for an array outside the macros
(``SYNTH_MEMORY_MAX_BITS``), and the report checks on its own that no
writable array over that size is left in the flow's netlist. The largest
arrays that stay in logic are the ingress sine table and the CP buffer, 3,072
bits each.

Wrapper test
~~~~~~~~~~~~

``dv/unit/common/tb_ram.sv`` runs one tester per array shape of the design
(the seven shapes of the table) and one small 48 x 48 array that stays
behavioural. Each tester keeps its own reference array and checks the read
port after every clock edge. It writes every word, reads every word back in
both orders, holds the read data through idle cycles and through a write to
the word just read, and then runs 20,000 random operations with addresses
drawn more often at the ends and near multiples of 32 and 64 (the macro row
boundaries). The one-read one-write testers also read and write the same word
in one cycle. ``make synth`` builds the testbench twice, with and without
``RFL_ASAP7_MACROS`` (the macro build adds ``dv/unit/common/macros.f``), and
both must pass. The test checks the tiling logic against the behavioural
models of the macros, not the macros themselves.

The top-level tests ``e2e_30k`` and ``e2e_15k`` also pass on the macro
branch, built like ``make test-top`` with ``+define+RFL_ASAP7_MACROS`` and
``-f dv/unit/common/macros.f`` added. ``make synth`` does not run them.

Constraints
-----------

``syn/constraint.sdc`` gives the clock and the delays of every port. Times are
in ps.

.. list-table::
   :header-rows: 1
   :widths: 24 12 12 52

   * - Item
     - Max
     - Min
     - Reason
   * - ``clk`` period
     - 2170
     -
     - 460.8 MHz, fifteen cycles per sample pair
   * - Input delay, every input but ``clk``
     - 651
     - 30
     - Inputs come from flip-flops in the neighbouring blocks. Their
       clock-to-q and the wiring across the SoC may take 30 % of the cycle.
       The earliest change is the fastest clock-to-q at the fast corner,
       about 34 ps, with no wire delay credited.
   * - Output delay, every output
     - 651
     - -30
     - Outputs go to flip-flops in the neighbouring blocks. Their wiring,
       input logic and setup may take 30 % of the cycle. The minimum is the
       receiving flip-flop's hold time at the fast corner, up to about 30 ps.
   * - Input drive
     -
     -
     - ``BUFx2_ASAP7_75t_R``, so input slews are not ideal
   * - Output load
     -
     -
     - 4 fF, about four buffer inputs

The asynchronous reset ``rst_n`` reaches only the reset synchronizer and has
the same delays as the other inputs. There are no timing exceptions.

Timing before placement
-----------------------

OpenSTA reads the flow's netlist with the slow-corner (WC) libraries and the
macros' Liberty views, and reports the setup slack of every endpoint: the
data pins of flip-flops, the input pins of the macros and the outputs. The
clock is ideal and wires have no parasitics. Reset recovery and removal
checks are not timed, because the reset nets get their buffer trees only at
placement.

The flow keeps each unit a module of its own (``SYNTH_KEEP_MODULES`` in
``syn/config.mk``) and flattens everything inside it, so the flow's cell
statistics give the cells and area of every unit. The reset synchronizer and
the glue between the units are flattened into ``rfl_top``. Because no logic
is optimized across a unit's ports, a path between two units is mapped as
two halves. The units' outputs are registered or nearly so (see Layout), so
this costs little.

Each endpoint is given to the unit of its first hierarchy level under
``rfl_top`` (``u_fft``, ``u_chest`` and so on). Outputs go to ``ports``. A
few flip-flops lose their names in synthesis and are listed as
``(unnamed)``. The report gives, per unit, the cells and area, the number of
endpoints, the failing ones, the worst slack and the total negative slack,
then the worst path of each unit and the 20 worst paths overall, with start
and end points. The report fails when the cells of the units and of
``rfl_top`` do not add up to the cells timed.
The full report of the worst path is in ``build/synth/worst_path.txt``.

There is no separate ``make synth-timing``. The timing step needs the flow's
netlist, and the flow's synthesis takes nearly all of the run, so a separate
target would save little.

Measured results
----------------

The figures of this release come from a full run of ``make synth``. A full
run was also made on the revision just before this release's storage
savings, which already holds the DMRS pilot rotation and the PBCH-DMRS
timing slope of cell search. Commit aa23e73 is older than both of those
changes.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Figure
     - This release
     - Before the savings
     - aa23e73
   * - Storage (coarse synthesis), target at most 640,000 bits
     - 636,680 bits
     - 639,770 bits
     - 638,318 bits
   * - Of which in memories
     - 605,147 bits
     - 608,363 bits
     - 608,167 bits
   * - Of which flip-flops
     - 31,533 bits
     - 31,407 bits
     - 30,151 bits
   * - Real multipliers of 12 bits or wider, target at most 32
     - 24
     - 24
     - 24
   * - Cells after flow synthesis
     - 458,494, of which 117 macros and 56,753 flip-flops
     - 458,556, of which 117 macros and 56,557 flip-flops
     - 443,420, of which 117 macros and 55,164 flip-flops
   * - Worst setup slack before placement, slow corner, resets excluded
     - +88.3 ps (``u_pss_search``), no failing endpoint of 60,337
     - -15.9 ps (``u_chest``), 1 failing endpoint of 60,140
     - +120.5 ps (``u_chest``), no failing endpoint of 58,749

.. list-table:: Worst setup slack by unit before placement, commit aa23e73
   :header-rows: 1
   :widths: 30 25 20 25

   * - Unit
     - Endpoints
     - Failing
     - Worst ps
   * - ``u_chest``
     - 7,884
     - 0
     - 120.5
   * - ``u_equalizer``
     - 6,597
     - 0
     - 148.7
   * - ``u_ssb_detect``
     - 6,829
     - 0
     - 149.8
   * - ``u_pss_search``
     - 15,016
     - 0
     - 161.0
   * - ports
     - 192
     - 0
     - 225.8
   * - ``u_tracking``
     - 2,192
     - 0
     - 255.9
   * - ``u_ingress``
     - 3,108
     - 0
     - 305.2
   * - ``u_chest_pdcch``
     - 2,875
     - 0
     - 538.4
   * - ``u_fft``
     - 2,527
     - 0
     - 571.8
   * - ``u_control``
     - 4,147
     - 0
     - 593.0
   * - ``u_buffers``
     - 2,995
     - 0
     - 656.1
   * - ``u_symbol_timing``
     - 3,798
     - 0
     - 883.5
   * - ``u_cstream``
     - 394
     - 0
     - 1,157.5
   * - ``u_seqgen``
     - 176
     - 0
     - 1,219.2

The tightest path runs from the chest's covariance output ``che_fir_cov_im``
into the noise accumulator ``col_im`` of ``rfl_chest_noise``. The other units
within 200 ps are the equalizer's lane accumulator, the SSS front end of SSB
detection and the PSS correlator's sample counter. Note that the slack of an
unchanged unit moves by tens of picoseconds from one run to the next, because
technology mapping sees the whole netlist.

Known issues
~~~~~~~~~~~~

* The wrappers rely on macros whose read data holds while they are not read,
  which the fake macros do not state.
* No placement or routing has been run, so wire delay, clock skew and hold are
  not yet known.
* On the revision before this release's savings one endpoint failed by
  15.9 ps: the three-term add of the chest's noise accumulator, from
  ``ser_r11`` into ``grp_r11`` of ``rfl_chest_noise``. This release keeps
  three times each term beside it, so the add has two inputs, and the run
  of this release times no failing endpoint. Its tightest paths are the PSS
  correlator's sample counter (+88.3 ps), the chest's noise collection
  (+96.7 ps) and the SSS front end of SSB detection (+125.6 ps).
