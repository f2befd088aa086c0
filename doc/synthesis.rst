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
is optimized across a unit's ports, a path between two units is mapped in
two parts. Layout lists the unit outputs that are not plain flip-flop
outputs.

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

The figures below come from two full runs of ``make synth``, both with
each unit kept as a module: one on this release and one on the previous
release, which differs from it in the records that the equalizer reads.
On this release the equalizer takes the phase and the window timing of
each record and the window timing difference modulo 2^16, in place of the
saturated difference of the timing records.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - This release
     - Previous release
   * - Storage (coarse synthesis), target at most 640,000 bits
     - 638,951 bits
     - 638,951 bits
   * - Of which in memories
     - 606,963 bits
     - 606,963 bits
   * - Of which flip-flops
     - 31,988 bits
     - 31,988 bits
   * - Real multipliers of 12 bits or wider, target at most 32
     - 24
     - 24
   * - Cells after flow synthesis
     - 492,323, of which 117 macros and 59,208 flip-flops
     - 491,739, of which 117 macros and 59,208 flip-flops
   * - Worst setup slack before placement, slow corner, resets excluded
     - +278.2 ps (``u_ssb_detect``), no failing endpoint of 62,779
     - +278.2 ps (``u_ssb_detect``), no failing endpoint of 62,779
   * - Wall time of ``make synth``
     - 33 min 14 s beside a running ``make check``
     - 18 min 5 s beside other simulations

.. list-table:: Worst setup slack by unit before placement
   :header-rows: 1
   :widths: 22 14 14 10 20 20

   * - Unit
     - Cells
     - Endpoints
     - Failing
     - Worst ps, this release
     - Worst ps, previous release
   * - ``u_ssb_detect``
     - 86,928
     - 8,152
     - 0
     - 278.2
     - 278.2
   * - ports
     - -
     - 192
     - 0
     - 315.2
     - 315.2
   * - ``u_ingress``
     - 29,120
     - 3,105
     - 0
     - 431.6
     - 431.6
   * - ``u_equalizer``
     - 60,766
     - 6,638
     - 0
     - 486.1
     - 370.1
   * - ``u_chest``
     - 88,575
     - 8,719
     - 0
     - 577.0
     - 577.0
   * - ``u_control``
     - 25,333
     - 4,155
     - 0
     - 634.6
     - 633.8
   * - ``u_fft``
     - 16,408
     - 2,572
     - 0
     - 744.6
     - 724.0
   * - ``u_tracking``
     - 21,554
     - 2,656
     - 0
     - 788.7
     - 781.2
   * - ``u_pss_search``
     - 100,255
     - 16,324
     - 0
     - 830.5
     - 830.5
   * - ``u_seqgen``
     - 3,646
     - 155
     - 0
     - 959.3
     - 959.3
   * - ``u_buffers``
     - 14,251
     - 2,997
     - 0
     - 960.0
     - 959.8
   * - ``u_chest_pdcch``
     - 20,507
     - 2,884
     - 0
     - 1,041.3
     - 1,041.3
   * - ``u_cstream``
     - 2,235
     - 394
     - 0
     - 1,179.5
     - 1,179.3
   * - ``u_symbol_timing``
     - 22,740
     - 3,836
     - 0
     - 1,222.2
     - 1,196.5

The tightest path is inside SSB detection, from bit 0 to bit 28 of the
SSS search's best correlation ``sss_best_corr`` (+278.2 ps), on both
releases. The equalizer's worst path, inside ``rfl_eq_terms``, whose RTL
did not change, is at +486.1 ps. The equalizer has 438 more cells and
tracking 146 more than on the previous release, although the change
removed the saturation of the timing difference. The cause was not looked
into. Note that the slack of an unchanged unit moves by tens of
picoseconds from one run to the next, because technology mapping sees the
whole netlist.

Known issues
~~~~~~~~~~~~

* The wrappers rely on macros whose read data holds while they are not read,
  which the fake macros do not state.
* Placement and routing are run unit by unit or by sub-module (see Layout),
  and the paths between units are timed only before placement.

Layout
------

The flat ``rfl_top`` is too large to place and route on the project's
machines. Routing runs at about 30,000 cells an hour, and 60,000 cells take
about 18 GB, against 24 GB per machine. The layout is therefore done unit by
unit with the OpenROAD flow, from synthesis to the final report, using the
same ``syn/config.mk`` and ``syn/constraint.sdc`` as ``make synth``::

    make pnr UNIT=chest

``UNIT`` takes the names of the unit tests, with ``pdcch`` for the PDCCH
estimator and ``cstream`` for the control-stream output stage. A unit
too large for one run is laid out by its sub-modules. You name the module,
its file list and, if its parent sets them, its parameters (as pairs of name
and value)::

    make pnr UNIT=chest UNIT_MODULE=rfl_chest_noise UNIT_FILES=rtl/chest/rfl_chest.f
    make pnr UNIT=equalizer UNIT_MODULE=rfl_eq_lane UNIT_FILES=rtl/equalizer/rfl_equalizer.f \
        UNIT_PARAMS="OP_W 17 ACC_W 36"

The run works in ``build/pnr/<unit>`` (or ``build/pnr/<module>``) and logs to
``flow.log`` there. ``PNR_STAGE`` stops it after an earlier stage of the flow
(``synth``, ``floorplan``, ``place``, ``cts``, ``grt`` or ``route``), and the
same command run again continues a stopped run from its last finished stage.
``NUM_CORES`` sets the flow's threads (2 by default).

.. list-table:: Flow settings of a unit
   :header-rows: 1
   :widths: 30 22 48

   * - Setting
     - Value
     - Reason
   * - Synthesis
     - hierarchical, flat for the PDCCH estimator
     - Sub-modules over 1,000 gate equivalents stay modules, so the cell
       statistics show where a large unit can be split
   * - Core utilization, aspect ratio, margin
     - 45 %, 1, 2 um
     -
   * - Placement density
     - 0.60
     - The platform's default
   * - Macro halo
     - 2 um
     - The RAM wrappers size their tiling with it
   * - Corners
     - WC for synthesis, WC and BC after it
     -
   * - Parasitics at sign-off
     - OpenRCX extraction after detailed routing
     - Each corner is timed on its own by ``syn/corner_slack.tcl``

A unit's ports have the same budget as the ports of ``rfl_top``, 30 % of the
cycle on each side, so a path from an input to an output of a unit keeps 40 %
of the cycle. For a sub-module the budget is pessimistic where its parent
registers the port.

``make pnr`` ends with the layout report. ``python3 scripts/pnr_report.py
build/pnr/*`` prints it for every run at once, one line per run with the
last finished stage and its figures. The report reads the flow's logs, its
metrics and ``6_corner_slack.rpt``, and fails on a missing file, line or
figure.

.. list-table:: Columns of the layout report
   :header-rows: 1
   :widths: 22 78

   * - Column
     - Content
   * - stage
     - Last finished stage of the flow
   * - cells, area, util
     - Cells (macros included, fill cells left out) with their area and
       core utilization. At the ``synth`` stage the synthesized cells
   * - setup WNS, setup TNS, hold WNS
     - In ps. After the final stage, setup at WC and hold at BC with
       extracted parasitics. At an earlier stage the flow's figure for that
       stage, the worst of both corners with estimated parasitics (after
       detailed routing, those of global routing)
   * - hold WC
     - Hold at WC after the final stage, which can be the tighter of the
       two corners
   * - DRC
     - Violations left by the detailed router
   * - time, peak GB
     - Sum of the run times of the stages, and the largest peak memory of
       any stage
   * - comb out
     - Outputs with logic between their flip-flop and the port, or reached
       from an input

The output check (``scripts/pnr_outputs.tcl``) runs after synthesis. It
follows the worst path to each output and writes the outputs with logic in
front of them to ``outputs.txt`` in the work folder, with the start point and
slack before placement. Buffers and inverters do not count as logic, because
synthesis often takes a flip-flop's inverted output and inverts it again.

Units and their outputs
~~~~~~~~~~~~~~~~~~~~~~~

Each unit's own synthesis by ``make pnr`` (stage ``synth``) gives the cells
below, macros included. The sum is larger than the cells of ``rfl_top``
because nothing is optimized across the ports of a unit synthesized on its
own. The PDCCH estimator is synthesized flat, because Yosys crashes on it in
hierarchical synthesis, and ``syn/config.mk`` sets this for it.

The outputs columns come from the output check. Most outputs that are not
plain flip-flop outputs are valid, ready and status flags, or read data
behind a FIFO or RAM read multiplexer. The ones reached from an input are
ready and grant handshakes and a few status flags. They are timed by
``make synth`` when the units are joined, and their tightest slack before
placement is given with its input.

.. list-table:: Cells and outputs per unit, measured by ``make pnr`` (stage synth)
   :header-rows: 1
   :widths: 18 11 11 10 10 10 30

   * - Unit
     - Cells
     - Area um2
     - Registered outputs
     - With logic
     - From an input
     - Tightest output from an input, slack before placement
   * - ``control``
     - 28,263
     - 3,642.3
     - 1,392
     - 47
     - 33
     - ``apb_pslverr`` from ``cs_final_ctx``, +251.4 ps
   * - ``ingress``
     - 30,843
     - 3,980.3
     - 323
     - 0
     - 0
     -
   * - ``symbol_timing``
     - 23,068
     - 3,123.4
     - 235
     - 0
     - 0
     -
   * - ``fft``
     - 18,826
     - 10,647.8
     - 110
     - 0
     - 0
     -
   * - ``buffers``
     - 14,430
     - 18,878.7
     - 189
     - 51
     - 3
     - ``buf_pdc_rb_gnt`` from ``che_rb_slot``, +662.2 ps
   * - ``cstream``
     - 2,235
     - 323.2
     - 85
     - 4
     - 3
     - ``cs_che_ready`` from ``che_cs_valid``, +615.3 ps
   * - ``seqgen``
     - 3,670
     - 459.9
     - 25
     - 4
     - 2
     - ``seq_req_ready`` from ``usr_req_valid``, +507.4 ps
   * - ``chest``
     - 90,721
     - 12,329.9
     - 468
     - 68
     - 41
     - ``che_re_ready`` from ``ctl_ctx_abort``, +175.6 ps
   * - ``pdcch``
     - 20,530
     - 2,738.8
     - 102
     - 146
     - 2
     - ``pdc_buf_ready`` from ``srst``, +643.6 ps
   * - ``equalizer``
     - 65,995
     - 8,611.1
     - 81
     - 21
     - 20
     - ``eq_job_beats`` from ``m_data_tready``, +531.2 ps
   * - ``pss_search``
     - 96,356
     - 15,373.7
     - 439
     - 41
     - 0
     -
   * - ``ssb_detect``
     - 88,994
     - 12,847.1
     - 1,175
     - 125
     - 1
     - ``ssb_seq_out_ready`` from ``srst``, +585.3 ps
   * - ``tracking``
     - 19,369
     - 2,518.7
     - 153
     - 49
     - 1
     - ``trk_che_rec_gnt`` from ``eq_trk_rd_en``, +687.6 ps

Under the port budget an output reached from an input has 40 % of the cycle
inside the unit. In the joined design such a path runs from a flip-flop of
one unit through the logic of the next, and only ``make synth`` times it.
The chest's ``che_re_ready`` follows the abort request through eleven cells,
the longest such path found by the check.

Layout results
~~~~~~~~~~~~~~

The four units with the least slack before placement (channel estimation,
equalizer, SSB detection and PSS search) have 66,000 to 96,000 cells each
after their own synthesis, too many for one run. Each is laid out by the
sub-module that holds its tightest paths:

* ``rfl_chest_noise``, the noise collection of channel estimation
* ``rfl_eq_terms``, the channel terms with three of the equalizer's seven
  multiply-accumulate lanes, whose accumulator is among the tightest paths
* ``rfl_ssb_sss``, the SSS correlation of SSB detection
* ``rfl_pss_corr``, the PSS correlator with its sample counter and its two
  delay-line macros

The sub-modules follow the tightest paths of the flat ``rfl_top`` before
placement (see Measured results).

The other units are laid out whole. The sequence generator and the
control-stream stage went first, to try the flow out, and the others were
taken one after another to global routing. The table gives the last stage
each run had finished when this document was written. Timing at a stage
before ``finish`` is the flow's estimate at that stage, with the worst of
both corners.

.. list-table:: Layout by unit, measured by ``make pnr``, slack in ps
   :header-rows: 1
   :widths: 13 17 7 8 9 7 8 8 7 7 5 6 6

   * - Unit
     - Design
     - Stage
     - Cells
     - Area um2
     - Util
     - Setup WNS
     - Setup TNS
     - Hold WNS
     - Hold WC
     - DRC
     - Time h:mm
     - Peak GB
   * - ``seqgen``
     - ``rfl_seqgen``
     - finish
     - 4,002
     - 475.4
     - 47.2 %
     - 491.2
     - 0.0
     - 12.8
     - 8.2
     - 0
     - 1:16
     - 1.8
   * - ``cstream``
     - ``rfl_buffers_cstream``
     - finish
     - 2,851
     - 360.7
     - 51.0 %
     - 493.2
     - 0.0
     - 12.4
     - 5.0
     - 0
     - 0:42
     - 1.6
   * - ``chest``
     - ``rfl_chest_noise``
     - grt
     - 19,899
     - 2,566.1
     - 47.1 %
     - 457.0
     - 0.0
     - 20.1
     -
     -
     - 0:51
     - 0.8
   * - ``equalizer``
     - ``rfl_eq_terms``
     - finish
     - 11,816
     - 1,409.5
     - 48.6 %
     - 678.0
     - 0.0
     - 22.1
     - 35.2
     - 0
     - 1:51
     - 3.6
   * - ``ssb_detect``
     - ``rfl_ssb_sss``
     - grt
     - 16,133
     - 1,932.5
     - 46.3 %
     - 432.2
     - 0.0
     - 20.1
     -
     -
     - 0:32
     - 0.7
   * - ``pss_search``
     - ``rfl_pss_corr``
     - grt
     - 20,381
     - 3,125.0
     - 47.2 %
     - 230.0
     - 0.0
     - 20.7
     -
     -
     - 0:47
     - 0.9
   * - ``tracking``
     - ``rfl_tracking``
     - grt
     - 22,359
     - 2,747.0
     - 49.3 %
     - 457.4
     - 0.0
     - 20.7
     -
     -
     - 0:44
     - 0.8
   * - ``ingress``
     - ``rfl_ingress``
     - cts
     - 33,694
     - 4,207.1
     - 47.8 %
     - 566.5
     - 0.0
     - 0.0
     -
     -
     - 0:20
     - 0.8
   * - ``pdcch``
     - ``rfl_chest_pdcch``
     - synth
     - 20,530
     - 2,738.8
     -
     -
     -
     -
     -
     -
     - 0:02
     - 0.3
   * - ``fft``
     - ``rfl_fft``
     - synth
     - 18,826
     - 10,647.8
     -
     -
     -
     -
     -
     -
     - 0:02
     - 0.3
   * - ``control``
     - ``rfl_control``
     - synth
     - 28,263
     - 3,642.3
     -
     -
     -
     -
     -
     -
     - 0:02
     - 0.4
   * - ``buffers``
     - ``rfl_buffers``
     - synth
     - 14,430
     - 18,878.7
     -
     -
     -
     -
     -
     -
     - 0:01
     - 0.3
   * - ``symbol_timing``
     - ``rfl_symbol_timing``
     - synth
     - 23,068
     - 3,123.4
     -
     -
     -
     -
     -
     -
     - 0:02
     - 0.3

Run times were measured on a machine shared with other jobs, with several
times more runnable threads than cores, so they are longer than on an idle
machine. Every run that reached ``finish`` met setup and hold at both corners
with no routing violation.

Layout known issues
~~~~~~~~~~~~~~~~~~~

* Not yet routed, each stopped at the stage given in the table: the
  sub-modules of channel estimation, SSB detection and PSS search, and the
  units ``tracking``, ``ingress``, ``pdcch``, ``fft``, ``control``,
  ``buffers`` and ``symbol_timing``. Only the sequence generator, the
  control-stream stage and the equalizer's ``rfl_eq_terms`` are routed.
  Detailed routing of ``rfl_pss_corr`` was still running when this document
  was written. The detailed routes of ``rfl_pss_corr``, ``rfl_ssb_sss`` and
  ``rfl_chest_noise`` were stopped once each when the shared machine ran
  short of memory.
* The four largest units are laid out only by the sub-module named above.
  Their other sub-modules, and the paths between sub-modules, have no
  layout yet.
* Paths between units are timed only by ``make synth``, before placement.
* The fast-corner Liberty file of the simple cells has timing arcs of the
  XOR, XNOR and half-adder cells that OpenSTA cannot match with the slow
  corner's (warning STA-1111). Hold at BC through those cells may not be
  timed with the fast corner's delays.
* Before placement the flow times the recovery of the unbuffered reset
  input, so the figures of a run stopped at ``floorplan`` can be negative
  (``rfl_ssb_sss`` showed -224.7 ps there). Placement buffers the reset and
  clears them.
