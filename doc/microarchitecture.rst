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
pending, the PDSCH and DMRS symbols once attached, none after an expiry or an
abort, and none for a job without PDSCH. They are valid from a few cycles after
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
  ``sym_slot`` already holding the new slot. ``sym_commit_take`` is pulsed with
  it when ``ctl_commit_req`` was high, and the unit adopts ``ctl_prog_win``.
  ``sym_carrier_take`` is pulsed with it at a subframe boundary when
  ``ctl_carrier_req`` was high, and the unit adopts ``ctl_prog_mu`` from that
  slot on. Slot numbers restart at ``subframe * 2^mu`` after a change.
* The window samples of every needed symbol on ``sym_win_*``: ``sym_win_idx``
  runs from 0 to N-1, ``sym_win_first`` and ``sym_win_last`` mark the ends, and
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
``seq_out_last`` on the last word.
