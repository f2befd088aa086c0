Microarchitecture
=================

The receiver is one clock domain. Every unit is a module ``rfl_<unit>`` under
``rtl/<unit>/`` and every signal it drives carries the unit's prefix. The
connections are made by name in ``rfl_top``, which is the reference for the
port lists below. Shared widths, descriptor fields and register offsets are
localparams in ``rtl/include/rfl_defs.vh`` and ``rtl/include/rfl_regs.vh``.

Each unit has the ports ``clk``, ``rst_n`` (asynchronous, active low, already
synchronized in the top) and ``srst`` (synchronous soft reset, active high,
held for at least one cycle). Control state is reset by both. Data registers
that need no reset are left without one.

Conventions
-----------

Complex words are packed with the real part in the low half: a 24-bit word is
``{Q[11:0], I[11:0]}`` and a 32-bit word is ``{Q[15:0], I[15:0]}``. All
values are two's complement.

A stream between units is a valid/ready handshake. The data is held stable
while valid is high and ready is low, and a transfer happens in a cycle where
both are high. Sample paths that cannot stall carry a valid strobe only.

Scale
~~~~~

The FFT output of a sample stream ``x[n]`` (12-bit ingress output) is the
unnormalized transform ``X[k] = sum x[n] exp(-j 2 pi k n / N)``. A word ``v``
stored with block exponent ``e`` stands for ``v * 2^e`` in these units, which
are called FFT units below.

For a data RE, ``y = H x + n`` in FFT units, where ``x`` is the transmitted
PDSCH symbol with unit average power, ``H`` is the channel seen by the PDSCH
(after the DMRS power offset is removed) and ``n`` has variance ``sigma^2``
per RE. Channel estimation hands the equalizer ``H`` as ``h * 2^hexp`` and
``sigma^2`` as ``nvar * 2^nexp``, both in FFT units.

Job contexts
------------

Control owns two in-flight contexts. ``ctl_ctx_desc`` carries both packed
descriptors, context ``c`` in bits ``[c*RFL_D_W +: RFL_D_W]``, with the field
offsets ``RFL_D_*`` of the include file. ``ctl_ctx_valid[c]`` is high while a
job owns context ``c``, and ``ctl_ctx_abort[c]`` is high from the abort of that
job until its context is freed. The descriptor of a valid context changes only
when a PDSCH part is attached (``ctl_attach`` pulse) or expires
(``ctl_attach_expire`` pulse, after which ``PDSCH`` and ``PENDING`` are both
low).

A context can be reused one slot after it was freed. A symbol is tagged with
its context and slot number, and a unit treats a symbol as stale, and drops it,
when its slot number differs from the slot in the context's descriptor.

``ctl_slot_job``, ``ctl_slot_ctx`` and ``ctl_slot_need`` describe the job that
owns the current slot and the symbols it needs: all fourteen while its PDSCH is
pending, the PDSCH and DMRS symbols once attached, none after an expiry and
none for a job without PDSCH, and in every case the symbols of each CORESET
with its PDCCH flag until the job's PDCCH output has finished. An aborted job
needs none. They are valid from a few cycles after
``sym_slot_start`` and can change inside the slot.

Ingress to symbol timing
------------------------

``ing_smp_valid`` strobes one sample pair at most every 8 cycles with its
sample time ``ing_smp_time``. ``ing_smp_a0`` and ``ing_smp_a1`` are 12-bit I/Q
after DC removal, derotation and the gain shift.

Symbol timing
-------------

The unit starts the grid on ``ctl_grid_start``: the first pair whose sample
time equals ``ctl_grid_time`` is the first CP sample of symbol 0 of slot
``ctl_grid_slot`` in frame ``ctl_grid_frame``. It then emits, per symbol:

* ``sym_slot_start`` on the first sample of each slot, with ``sym_frame`` and
  ``sym_slot`` already holding the new slot. ``sym_commit_take`` is pulsed,
  unregistered, in the cycle before it when ``ctl_commit_req`` is high, and
  the unit adopts that cycle's ``ctl_prog_win``. ``sym_carrier_take`` is
  pulsed in the same cycle at a subframe boundary when ``ctl_carrier_req`` is
  high, and the unit adopts that cycle's ``ctl_prog_mu`` from that slot on.
  Control copies the programmed bank on the pulses, so both units take one
  cycle's value. Slot numbers restart at ``subframe * 2^mu`` after a change.
* The window samples of every needed symbol on ``sym_win_*``: ``sym_win_idx``
  is ``(n - w) mod N`` for window sample ``n``, so it starts at ``N - w`` and
  wraps, ``sym_win_first`` and ``sym_win_last`` mark the ends, and
  ``sym_win_sym``, ``sym_win_slot``, ``sym_win_ctx`` and ``sym_win_mu`` are
  stable for the whole window. A symbol is needed when ``ctl_slot_job`` and its
  bit of ``ctl_slot_need`` are high at the window's first sample.
* ``sym_sym_end`` on the last sample of each symbol, with ``sym_end_sym``.

A slip request (``ctl_slip_req``, ``ctl_slip_late`` high to lengthen) adds to a
pending count ``sym_slip_pending`` (signed, saturating at plus or minus 7).
At the start of each symbol one pending slip is taken, which makes that
symbol's CP one sample longer or shorter. The window still starts
``w`` samples before the end of the CP.

FFT to buffers
--------------

Before it writes a symbol, the FFT takes a buffer slot with the handshake
``fft_slot_req``/``buf_slot_ready``, naming the symbol's context and number on
``fft_slot_ctx`` and ``fft_slot_sym``. ``buf_slot_id`` is the slot taken. The
FFT then writes every subcarrier of both antennas (``fft_wr_*``, subcarrier
``k`` from 0 to ``12*NRB-1`` of the context's carrier) and pulses
``fft_sym_done`` with the slot and the two block exponents. Writes cannot be
refused. A symbol whose job is aborted, or whose context no longer matches, is
discarded by the FFT without taking a slot. A symbol that finds no slot before
its memory must collect again is dropped and ``fft_drop`` is pulsed with its
context, and control aborts that job.

Buffers to channel estimation
-----------------------------

A DMRS job (``buf_che_*``) names the RE buffer slot holding a DMRS symbol, the
context, the symbol number, the estimate set to write and the slot's two
exponents. The chest reads the slot through the RE-buffer read port: a request
(``che_rb_req`` with slot, antenna and subcarrier) is taken in a cycle where
``buf_rb_gnt`` is high, and its word comes back two cycles later with
``buf_rb_rvalid``, in order. It writes pilot estimates into the named set
through the raw RAM port of that set (``che_es_*``, one-cycle read latency) and
pulses ``che_buf_done`` when it has finished with the slot and the set. It
pulses ``che_buf_done`` also when it abandons the job because it was aborted.

Estimate set words are addressed ``(rx*2 + port)*318 + pilot``, where
``pilot`` counts the despread pilots of the allocation from its lowest
subcarrier.

PDCCH estimation
----------------

The buffers hand every CORESET symbol with PDCCH output to ``rfl_chest_pdcch``
as a PDCCH job (``buf_pdc_valid``/``pdc_buf_ready``): ``buf_pdc_slot``,
``buf_pdc_ctx``, ``buf_pdc_sym``, ``buf_pdc_cs`` (the CORESET), the slot's
exponents ``buf_pdc_exp0`` and ``buf_pdc_exp1``, and ``buf_pdc_final`` on the
job's last PDCCH symbol. Jobs leave in job start order, symbols ascending and
CORESET 0 first within a symbol. The estimator pulses ``pdc_buf_done`` when it
has finished reading the slot, also when it abandons an aborted job, and the
buffers offer the next PDCCH job only after that pulse.

The estimator reads the slot through its own request port: ``pdc_rb_req``
with ``pdc_rb_slot`` and ``pdc_rb_sc`` is taken in a cycle where
``buf_pdc_rb_gnt`` is high, and both antennas' words come back two cycles
later on ``buf_pdc_rb_y0`` and ``buf_pdc_rb_y1`` with ``buf_pdc_rb_rvalid``, in
order. A slot RAM serves one requester per cycle: an FFT write first, then a
chest read, then a PDCCH read, then an enumerator read. ``buf_pdc_rb_gnt`` is
low when the FFT writes either RAM of the slot or the chest reads the same
slot.

The estimator uses sequence generator user 2 (``pdc_seq_*``) and reads its
CORESETs from the context descriptors. Its packets go to the control-stream
stage as ``che_cs_*`` items of kind 0 or 1. It pulses ``pdc_none`` with
``pdc_none_ctx`` when an aborted job with PDCCH output has no PDCCH packet
open and has not sent its final packet, which ends that job's PDCCH output
without a ``cs_final_done``. ``pdc_cs_beats`` holds, per context
(``[c*16 +: 16]``), the control-stream beats of the job's PDCCH packets
pushed so far. It is cleared at ``ctl_job_start`` for that context and control
reads it when the job ends.

RE stream
---------

The RE enumerator sends, per job and in order, every PDSCH RE of every data
symbol (``buf_re_*``), symbols ascending and subcarriers ascending within a
symbol. ``buf_re_kind`` is 0 for an RE and 1 for an end marker, which carries
no RE. The job's last RE has ``buf_re_last``. An aborted job's REs stop and an
end marker with ``buf_re_abort`` follows. A job whose PDSCH has no RE sends
one end marker without ``buf_re_abort``. ``buf_re_set`` names the estimate
set to use, and ``buf_re_set_last`` marks the last item that uses it. The
chest pulses ``che_set_free`` with ``che_set_free_id`` once it has read the
estimates for such an item, and the buffers may then reuse the set.

The chest passes every item on to the equalizer (``che_eq_*``) in the same
order, adding ``h0`` (rx 0) and ``h1`` (rx 1) for layer 0 with their exponent
and the noise variance of the RE's resource-block group.

Equalizer
---------

The equalizer turns every RE into one data beat per layer and every end
marker with ``che_eq_abort`` into one closing beat with TLAST and the abort
flag. It pulses ``eq_job_done`` with the context, the abort flag and the
number of beats sent, in the cycle the job's TLAST beat is taken. An end marker
without abort (a job without REs) is reported with a count of 0 when it reaches
the output stage, in order with the jobs ahead of it. ``eq_out_idle`` is high
when no packet is open at the output; during a soft reset the output stage
first closes an open packet with one aborted beat.

Sequence generator
------------------

A user asks for ``words`` 24-bit words of the Gold sequence with
``c_init`` starting at bit ``start``; bit ``i`` of word ``w`` is
``c(start + 24*w + i)``. Requests are served one at a time in round-robin
order, and the words come back on ``seq_out_*`` with the user's valid bit,
``seq_out_last`` on the last word. User 0 is the chest, user 1 SSB detection
and user 2 the PDCCH estimator.

Two layers
----------

With two layers the chest adds ``h2`` (rx 0) and ``h3`` (rx 1) of layer 1 on
``che_eq_h2`` and ``che_eq_h3``, in the format and exponent of ``h0`` and
``h1``. It also hands over the noise covariance of the RE's RB group,
``che_eq_r00`` and ``che_eq_r11`` (real, unsigned) and ``che_eq_r01``
(complex), all with the exponent ``che_eq_nexp`` of ``che_eq_nvar``, which
stays the one-layer noise variance ``(R00 + R11) / 2``. The equalizer reads
the layer count from the context's descriptor. ``che_eq_dsym`` names the DMRS
symbol whose estimate the RE uses, for the phase correction.

The equalizer reads the tracking records of an RE's symbol and of its DMRS
symbol through ``eq_trk_rd_*`` in the two cycles after it takes the first RE
of a new symbol, DMRS symbol or context. A symbol's records must therefore not
change while its REs are in the equalizer.

The noise biases of the eight coefficient sets reach the chest as
``ctl_nbias``, set ``s`` in bits ``[s*16 +: 16]``.

SSB path
--------

PSS search takes the ingress samples (``ing_smp_*``) and the SSB settings from
control: ``ctl_ssb_mu``, ``ctl_ssb_shift``, ``ctl_search_start`` (pulse),
``ctl_search_len``, ``ctl_search_thresh``, ``ctl_search_spacing``. It writes
one capture-buffer entry per SSB-rate sample and announces it with
``pss_cap_wr`` (strobe), ``pss_cap_wr_addr`` (0 to 767, wrapping) and
``pss_cap_wr_time``, the sample time that the entry stands for with the
chain's delay removed. The FFT reads the buffer through ``fft_cap_rd_en`` and
``fft_cap_rd_addr``; ``pss_cap_rd_data`` holds both antennas, antenna 0 in
bits 19:0 as ``{Q[9:0], I[9:0]}``, one cycle later. The FFT is the only
reader.

Every peak that passes the threshold is offered to SSB detection with the
strobe ``pss_cand_valid``, which cannot be refused: ``pss_cand_entry`` (the
peak-list entry it occupies), ``pss_cand_time``, ``pss_cand_pos`` (capture
address of the PSS's first useful sample), ``pss_cand_nid2``,
``pss_cand_rot`` (the rotation per SSB-rate sample that removes the offset,
in 2^-16 turns) and ``pss_cand_metric``. The peak list is read by control on
``pss_peak_valid``, ``pss_peak_time``, ``pss_peak_nid2``, ``pss_peak_ffo``
(NCO_FREQ units) and ``pss_peak_metric``, four entries packed entry-major.
``pss_peak_new[e]`` pulses when entry ``e`` is written with a new peak or
receives the peak of entry ``e - 1``, and detection moves its results with the
peaks, so only the new peak's entry starts without one. ``pss_search_busy`` is
high from the start until the window ends, and ``pss_search_end`` pulses at
its end.

SSB detection asks the FFT for one symbol at a time with
``ssb_fft_req_valid``/``fft_ssb_req_ready``: ``ssb_fft_req_pos`` (capture
address of the first useful sample), ``ssb_fft_req_rot`` and
``ssb_fft_req_phase`` (rotation per sample and start phase, 2^-16 turns, the
FFT multiplies sample ``n`` by ``exp(-j 2 pi (phase + n rot) / 2^16)``). A
request is made no earlier than the cycle in which the symbol's last sample
is written. The FFT takes the request into its one-entry queue at once when
the queue is empty, starts it when it can also finish it before its memory is
needed for collection, and copies the 256 samples before the entry at
``pos`` is overwritten (768 entries later), or else drops it and pulses
``fft_ssb_skip``. The result comes back without flow control on
``fft_ssb_valid`` with ``fft_ssb_ant``, ``fft_ssb_sc`` (0 to 239, ascending,
antenna 0 first), ``fft_ssb_data`` (12-bit I/Q), ``fft_ssb_exp`` (the
antenna's block exponent) and ``fft_ssb_last`` on the last word of antenna 1.
At most one word per cycle arrives.

SSB detection uses sequence generator user 1 (``ssb_seq_*``) for the PBCH
DMRS. It reads the job of the current slot from ``ctl_slot_job``,
``ctl_slot_ctx`` and the context descriptors, and the grid from
``sym_slot_start``, ``sym_frame``, ``sym_slot`` and ``sym_slot_time``. It
also follows the FFT's main symbols on ``sym_win_valid``, ``sym_win_first``,
``sym_win_last`` and ``sym_win_mu``, the windows that symbol timing sends the
FFT. Its
results go to control as packed buses (``ssb_res_*`` per peak entry,
``ssb_meas_*`` per cell) with the event strobes ``ssb_search_done``,
``ssb_meas_post``, ``ssb_skipped`` and ``ssb_pbch_drop``. For tracking it
pulses ``ssb_trk_valid`` per serving occasion with the PBCH-DMRS phase
product ``ssb_trk_phase`` and the subcarrier slope product ``ssb_trk_slope``
(see `Tracking`_).

Control stream
--------------

The control-stream output stage ``rfl_buffers_cstream`` takes RE items from
two sources with valid/ready handshakes: PBCH from SSB detection (``ssb_cs_*``)
and PDCCH from the chest (``che_cs_*``). An item carries ``kind``, ``tag``,
``ctx``, ``exp``, ``sym``, ``sc``, ``y0``, ``y1``, ``h0``, ``h1`` and
``nvar``, with ``last`` on the packet's last RE, ``abort`` on a closing item
that carries no RE, and ``final`` on the last packet of the job from that
source. The stage turns each RE into two beats, switches source only after a
packet's last beat, and pulses ``cs_final_done`` with ``cs_final_ctx`` and
``cs_final_kind`` when the TLAST beat of a final packet is taken.
``ssb_pbch_none`` with ``ssb_pbch_none_ctx`` tells control that a job with
PBCH set has finished its PBCH output without a final packet.
``cs_out_idle`` is high when no control packet is open; during a soft reset
the stage first closes an open packet with one aborted beat.

Tracking
--------

Ingress carries the carrier phase with every pair: ``ing_smp_carrier`` holds
the upper 16 bits of the carrier phase at ``ing_smp_time``. Ingress adds
``trk_freq`` to NCO_FREQ from the pair after a ``trk_freq_update`` pulse.

Symbol timing pulses ``sym_cp_end`` on the first sample after each CP with
``sym_cp_end_time``, ``sym_cp_end_sym``, ``sym_cp_end_ctx`` and
``sym_cp_end_job`` (``ctl_slot_ctx`` and ``ctl_slot_job`` in that cycle) and
``sym_cp_end_carrier`` (that pair's ``ing_smp_carrier``). It pulses
``sym_slip_take`` with ``sym_slip_take_late`` when a slip of either source is
taken, and adds ``trk_slip_req`` (``trk_slip_late`` high to lengthen) to the
pending count like ``ctl_slip_req``. For every symbol it sends,
``sym_cpc_valid`` carries the CP correlation on ``sym_cpc_value``
(``{Q[15:0], I[15:0]}``, the sum halved until both parts fit 16 bits) with
``sym_cpc_sym`` and ``sym_cpc_mu``, a few cycles after the last sample of the
span.

References come as complex sums ``{Q[15:0], I[15:0]}`` of any common scale,
because tracking uses only their angle. A zero sum is ignored. None of them
may be sent again before tracking has taken the previous one of its kind,
which takes under 30 cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signals
     - Content
   * - ``che_trk_valid``, ``che_trk_slope``
     - Sum of ``h(k) conj(h(k+12))`` over the pilots of DMRS symbol
       ``che_trk_sym`` of context ``che_trk_ctx``, both antennas and the
       ports in use, pilot pairs 12 subcarriers apart inside one PRG
   * - ``che_trk_dphase_valid``, ``che_trk_dphase``
     - Sum of ``h'_d(k) conj(h'_p(k))`` over the same pilots, for DMRS symbol
       ``d = che_trk_sym`` against the job's previous DMRS symbol
       ``p = che_trk_dsym_prev`` with the same ports, both of context
       ``che_trk_ctx``, each estimate rotated by its symbol's window timing
       and no carrier phase removed
   * - ``ssb_trk_valid``, ``ssb_trk_phase``
     - Sum over the PBCH-DMRS REs and both antennas of ``h_3(k) conj(h_1(k))``
       of the serving cell's SSB symbols 3 and 1, with the SSB path's own
       rotation and mixer phase removed and the carrier phase left in
   * - ``ssb_trk_slope``
     - Sum of ``h(k) conj(h(k+D))`` over the serving cell's PSS and SSS
       channels, both antennas, at the fine-timing lag ``D`` of 32 SSB
       subcarriers (15 kHz) or 16 (30 kHz)
   * - ``ssb_trk_time``
     - Sample time of the first useful sample of SSB symbol 1, placed from
       the start of its slot without the grid's later slips

The equalizer reads records with ``eq_trk_rd_en``, ``eq_trk_rd_ctx`` and
``eq_trk_rd_sym``, and ``trk_rec_phase`` and ``trk_rec_window`` hold the
record's phase and window timing from the cycle after the read until the
next read. The chest asks for the window timing of each DMRS symbol it
measures by holding ``che_trk_rec_req`` with ``che_trk_rec_ctx`` and
``che_trk_rec_sym``. Tracking grants it with ``trk_che_rec_gnt`` in a cycle
in which neither the equalizer nor its own engine reads, and
``trk_che_rec_window`` carries the window timing in the next cycle only. The
timing field of a record is read only by the engine of tracking. Results go
to control on ``trk_freq``, ``trk_drift``, ``trk_time``, ``trk_tdrift``,
``trk_locked``, ``trk_hold``, ``trk_lost``, ``trk_unlock``, ``trk_slips`` and
the event strobes ``trk_lost_ev`` and ``trk_unlock_ev``. Tracking also reads ``ctl_ssb_mu``,
``ctl_act_carrier_phase`` and ``ing_smp_valid``.
