Design review
=============

The architecture plan was reviewed before any design work by reviewers who had
no part in it. They worked concrete cases through the plan and reported only the
faults they could show. A second reading of the plan against the requirements
added the cases C1 to C6. Every finding is listed below with the change it led
to and the test or run that covers it. "Not yet covered" means that the unit
concerned is not built in this release, and the rule is already part of the
specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 31 20

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A job pushed too late for its slot stays at the FIFO head, so every
       later job also misses its slot and no job ever runs.
     - Serious
     - At each slot boundary every late head is dropped before the next head
       is tested.
     - ``test-control`` (late and on-time mix), top tests ``late`` and
       ``events`` (a late job ahead of an on-time one)
   * - R2
     - Long backpressure aborts a job whose earlier symbols wait for an
       estimate forever, and each later dropped symbol sends another TLAST.
     - Serious
     - An abort releases all the job's slots, the FFT discards its later
       symbols, and the packet gets exactly one closing abort beat.
     - ``test-buffers``, ``test-fft``, top tests ``overrun`` (a listed known
       issue, see the README), ``pdcch_overrun`` (an abort inside an open
       PDCCH packet) and ``pdcch_ctrl_hold`` (control backpressure into the
       RE buffer)
   * - R3
     - A soft reset with TREADY low cuts a packet without TLAST, and cleared
       counters lose the committed timing base.
     - Serious
     - Output stages close an open packet with one abort beat before leaving
       reset, the sample-time counter is kept, the grid must be started again,
       and flushed jobs post no status.
     - ``test-equalizer``, ``test-control``, ``test-ssb_detect``
       (``cstream_srst_s8``), top tests ``soft_reset``,
       ``layers_soft_reset``, ``pdcch_soft_reset`` and ``pdcch_hw_reset``
       (reset inside a held PDCCH packet), and ``ssb_pbch_reset`` (soft
       reset inside a held PBCH packet)
   * - R4
     - Slips that only move the window offset run out after 64 samples of
       drift, and slot boundaries drift away from the air interface.
     - Serious
     - A slip moves the whole grid by one sample. The window placement inside
       the CP is fixed.
     - ``test-symbol_timing`` (hundreds of slips both ways), ``test-tracking``
       (``drift``, 300 ppm each way with the window-room assertion), top tests
       ``slip_window``, ``trk_drift`` and ``trk_drift_fast`` (100 ppm each
       way), and the drift lines ``trk_sel_*`` (20 to 100 ppm either way)
   * - R5
     - With a 30 kHz SSB on a 15 kHz carrier the 512-sample capture buffer is
       overwritten before the busy FFT can take the SSB symbols.
     - Serious
     - SSB jobs start at any transform boundary with an idle memory, and the
       capture buffer holds 768 samples of 10-bit I/Q.
     - ``test-fft`` (``ssb_load15``, ``ssb_load30``, longest wait against
       the overwrite), top tests ``ssb_30k_on_15k`` and ``ssb_15k_on_30k``,
       in which the serving cell is measured and its PBCH leaves on every
       occasion, and ``ssb_adjacent_30k_on_15k`` and
       ``ssb_adjacent_15k_on_30k`` with PDSCH 10 dB above the SSB in the
       RBs next to it (all four listed known issues, because the window's
       advance over the other spacing's PDSCH moves single PBCH REs outside
       their bound, see the README)
   * - R6
     - A PDSCH scheduled by a PDCCH of its own slot cannot be received because
       the job must be complete at the slot boundary.
     - Serious
     - A job may start with its PDSCH pending, firmware attaches it until
       symbol 4 ends, and channel estimation reads DMRS back from the RE
       buffer.
     - ``test-control``, ``test-buffers``, top test ``attach``
   * - R7
     - The 8-tap interpolation window spans two PRGs with different
       precoders and mixes their channels.
     - Serious
     - The PRG size is in the job, and every PRG boundary is an edge for the
       interpolator and the smoothing residuals.
     - ``test-chest`` (channel differing per PRG), top tests ``e2e_15k`` and
       ``e2e_30k`` with per-PRG precoding, and with two layers ``layers_prg``
       (PRG 2 RB, 4 RB and wideband with PRG edges inside the allocation's
       runs) and ``sinr_0`` to ``sinr_7`` (a random precoder per PRG in
       every slot, ``sinr_4`` a listed known issue for one beat)
   * - R8
     - A DMRS phase compared across slots injects up to 500 Hz into the
       frequency loop every slot.
     - Serious
     - Phases are compared only between DMRS symbols of one job or within one
       SSB. The pilots of the later DMRS symbol are turned by the timing
       difference of the two symbols' windows, which holds every slip taken
       between them and the drift of TRK_TDRIFT but no timing measurement, so
       that slips after the first symbol's record leave no ramp in the
       product.
     - ``test-chest`` (phase only within one job, ``track_slips_*`` against
       the truth and the per-pilot sum across up to four slips),
       ``test-tracking`` (``drift``: window timings against the grid's move
       across slips), top tests ``trk_drift_selective`` (seeds 86 and 87,
       every DMRS step against the model across slips), ``trk_indep_slots``
       (a new channel every slot, NCO frequency read back every symbol and
       within its bound at every slot end, every step against the model's CP
       correlation) and ``trk_indep_symbols`` (within the bound in every
       symbol)
   * - R9
     - The noise variance in PDCCH beats comes from an older PDSCH slot, or is
       zero after reset.
     - Serious
     - Each CORESET symbol's noise variance comes from its own DMRS residuals.
     - Top test ``pdcch_noise`` (PDCCH-only slots after a PDSCH
       slot and across a 12 dB level and gain step, every RE's noise within
       its bound of the model's)
   * - R10
     - The nearest-DMRS rule with DMRS at 3 and 11 and a 20-cycle equalizer
       misses the latency target.
     - Serious
     - Nearest DMRS with ties to the earlier, waiting runs capped at three
       stored symbols, and an equalizer at 13 cycles per RE or fewer.
     - ``test-buffers`` (assignment), top tests ``latency_dmrs3`` and
       ``latency_dmrs3_11``, and with two layers at 106 RB ``latency2_dmrs3``
       and ``latency2_dmrs3_11`` (both worst cases of the latency table) and
       ``latency2_attach`` (PDSCH attached at its deadline), each with every
       beat against the model
   * - R11
     - The multiplier table counted the ingress complex multiply as fewer
       than four multipliers.
     - Minor
     - Recounted, with low-precision arithmetic listed separately.
     - ``make synth`` lists every multiplier with its operand widths
   * - R12
     - FFT and estimation figures left out readout and stage bubbles.
     - Minor
     - Figures corrected to 23,900 and 11,000 busy cycles per symbol.
     - ``test-fft`` measures busy cycles per symbol
   * - R13
     - One or two SSB jobs fit beside a data symbol, so a fixed neighbour
       order skips the same cells every occasion.
     - Minor
     - Serving cell first, neighbours in rotation, results time-stamped.
     - ``test-ssb_detect`` (``share_s15``), top test ``ssb_neighbours``,
       whose rotation meets the four-occasion bound and whose SS-RSRP and
       SS-SINR meet the specification's bounds around the model's S and N
   * - R14
     - The half-band chain needs about 86 taps for 40 dB and was under
       budget.
     - Minor
     - 8 kbit budget, band-edge loss stated in the specification.
     - ``test-pss_search`` (band-edge and alias figures), top tests
       ``cellsearch_0`` to ``cellsearch_12``, and ``ssb_search_adjacent15``
       and ``ssb_search_adjacent30`` (a search beside PDSCH of the other
       spacing 10 dB above the SSB)
   * - R15
     - Nothing said what happens to a job that finds both contexts busy.
     - Minor
     - The job is dropped with a status.
     - ``test-control``, top tests ``no_context`` and ``events``
   * - R16
     - PBCH output had no buffer, so control-stream backpressure could reach
       the FFT.
     - Minor
     - PBCH REs wait in the SSB working store, and an overtaken occasion is
       dropped and reported.
     - ``test-ssb_detect`` (``pbch_drop_s13``), top test ``ssb_ctrl_hold``
       (drop, abort beat and job end as specified)
   * - R17
     - A carrier change waited for an idle boundary that never comes with a
       job in every slot.
     - Minor
     - Applied at the next 1 ms boundary, with jobs in flight keeping their
       own copy.
     - ``test-symbol_timing``, ``test-control``, ``test-fft`` (``change_s5``,
       ``change_back``, ``change_hold``, ``change_back_hold``), top tests
       ``carrier``, ``numerology_15_30``, ``numerology_30_15``,
       ``numerology_15_30_hold`` and ``numerology_30_15_hold`` (the last
       symbol before the change and the first two after it needed, with and
       without the RE buffer held)
   * - R18
     - With butterflies in natural order no four-bank map is conflict-free.
     - Minor
     - Banks by address parities, butterflies reordered within each stage,
       odd writeback latency, a bubble at each stage boundary.
     - ``test-fft`` with the bound bank-conflict assertion, also in the SSB
       tests
   * - C1
     - NR restarts the carrier phase at each symbol, so with a free-running
       oscillator at 3.5 GHz and 30 kHz the symbol after a DMRS is rotated by
       about 75 degrees, and two DMRS symbols show a false phase difference.
     - Serious
     - A programmed carrier phase word, a per-symbol phase record, and a
       rotation before equalization and before any phase comparison, with the
       same phase in the transmitter model.
     - ``test-tracking`` (records with the carrier phase), ``test-equalizer``
       (rotation by random records), top tests ``trk_carrier_30k`` and
       ``trk_carrier_15k`` (loops off, slips inside the slot), the loop
       tests ``trk_step``, ``trk_indep_slots``, ``trk_pull_in`` and
       ``trk_drift_selective`` at 3.5 GHz, where every DMRS step removes the
       carrier phase through the records, and the searches
       ``ssb_search_carrier15`` and ``ssb_search_carrier30`` at 3.5 GHz,
       whose FFO must come from the PBCH-DMRS phase after the rotation
   * - C2
     - With two CDM groups without data the DMRS is 3 dB above the PDSCH, so
       the estimate is the PDSCH channel times the square root of two, the
       output is scaled by its inverse and the SINR reads 3 dB high.
     - Serious
     - The interpolated channel is divided by the square root of the number of
       CDM groups without data after the noise residuals are formed, and the
       transmitter model applies the offset.
     - ``test-chest`` (one, two and three groups), top tests ``e2e_15k`` and
       ``e2e_30k``
   * - C3
     - A PBCH drop in mid-packet removes the TLAST beat, so the control-stream
       merge waits forever and the job never ends.
     - Serious
     - An open PBCH packet is closed with one abort beat, and the PBCH output
       counts as finished for the job's end.
     - ``test-ssb_detect`` (``pbch_drop_s13``, ``cstream_srst_s8``),
       ``test-control`` (``pbch``), top test ``ssb_ctrl_hold`` (drop, abort
       beat and job end as specified)
   * - C4
     - An SSB job started in the CP gap before a symbol still uses its memory
       when unstallable sample collection begins (1,080 cycles of CP at 30 kHz
       against about 3,000 for the job).
     - Serious
     - An SSB job starts only if it also finishes, readout included, before
       collection into its memory begins.
     - ``test-fft`` (``ssb_phase15``, ``ssb_phase30``, ``ssb_load15``,
       ``ssb_load30`` with the bound assertion ``a_ssb_window_room``), top
       test ``ssb_cp_gap``, in which SSB_SHARE 1 makes a neighbour's PSS and
       SSS jobs run on every occasion
   * - C5
     - An early weak or false PSS peak holds the detector while the strongest
       cell's PSS is overwritten in the capture buffer, on every period.
     - Serious
     - A better peak replaces the candidate under detection while its PSS is
       still in the capture buffer.
     - ``test-ssb_detect`` (``replace_s9``), top test ``ssb_weak_early``
   * - C6
     - At 30 kHz the serving cell takes every SSB job of an occasion, and a
       synchronous neighbour's PSS is overwritten 1.9 symbols after it ends,
       so neighbours are never measured.
     - Serious
     - On a programmed share of occasions one neighbour's PSS and SSS jobs
       take priority over the serving cell, rotating through the neighbours.
       The specification bounds the rotation to ``4 SHARE`` occasions and
       lets the serving cell be skipped only on an occasion with a
       neighbour's priority.
     - ``test-ssb_detect`` (``share_s15``, ``share_early_s19``), top tests
       ``ssb_neighbours`` (the rotation meets its bound) and ``ssb_cp_gap``
       (a share neighbour 300 samples ahead of the serving cell)
