Interface specification
=======================

Rafaela-OFDM takes the two-antenna sample stream of a 5G NR downlink carrier at
30.72 Msps, places the OFDM symbol grid that firmware gives it, demodulates the
symbols that a job needs, estimates the channel from the PDSCH DMRS and sends
the equalized PDSCH resource elements (REs) to the demapper. Firmware programs
the block over APB and describes each slot's reception with a job descriptor.
Everything runs on one clock, ``clk``, at 460.8 MHz, which is fifteen cycles per
sample pair.

This page specifies what is seen at the ports and in the registers. It is the
reference for the testbench and for firmware. Where it says that an order is
free, the testbench must accept either outcome.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Block clock, 460.8 MHz. Every input is sampled and every output changes
       on its rising edge.
   * - ``rst_n``
     - in
     - 1
     - Hardware reset, active low, asserted asynchronously.
   * - ``in_valid``
     - in
     - 1
     - A sample pair is presented in this cycle.
   * - ``in_a0_i``, ``in_a0_q``
     - in
     - 16
     - Antenna 0 sample, two's complement.
   * - ``in_a1_i``, ``in_a1_q``
     - in
     - 16
     - Antenna 1 sample, two's complement.
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 control.
   * - ``apb_paddr``
     - in
     - 12
     - Byte address. Bits 1 and 0 must be zero.
   * - ``apb_pwdata``
     - in
     - 32
     - Write data.
   * - ``apb_pstrb``
     - in
     - 4
     - Byte strobes. A write changes only the bytes whose strobe is set.
   * - ``apb_pprot``
     - in
     - 3
     - Ignored.
   * - ``apb_prdata``
     - out
     - 32
     - Read data, valid in the cycle that completes a read.
   * - ``apb_pready``
     - out
     - 1
     - Low while the block is in reset, in the first cycle after it and
       during a coefficient read. High otherwise.
   * - ``apb_pslverr``
     - out
     - 1
     - Error response, valid in the cycle that completes a transfer.
   * - ``m_data_tvalid``, ``m_data_tready``
     - out, in
     - 1
     - Data stream handshake (AXI4-Stream).
   * - ``m_data_tdata``
     - out
     - 64
     - Data beat, see `Data stream`_.
   * - ``m_data_tlast``
     - out
     - 1
     - Last beat of a job's packet.
   * - ``m_data_tuser``
     - out
     - 16
     - Job tag and abort flag.
   * - ``m_ctrl_tvalid``, ``m_ctrl_tready``, ``m_ctrl_tdata``,
       ``m_ctrl_tlast``, ``m_ctrl_tuser``
     - out, in
     - 1, 1, 64, 1, 16
     - Control stream (PBCH and PDCCH REs with estimates), see
       `Control stream`_.
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any unmasked event is set.

Both stream outputs follow AXI4-Stream. TVALID never falls and TDATA, TLAST and
TUSER never change while TVALID is high and TREADY is low, except under the
hardware reset.

Sample input
------------

The digital front end presents one pair of samples (both antennas, 16-bit I
and Q each) with ``in_valid`` at an average of one pair every fifteen cycles.
The block accepts a pair in any cycle into a 16-entry input FIFO and drains it
at one pair every eight cycles, so bursts are absorbed. A pair that finds the
FIFO full is dropped, counted in INPUT_DROPS and raises the INPUT_OVERRUN event.

The sample time is a 32-bit counter that advances by one in every cycle with
``in_valid`` high, whether the pair is accepted, dropped or ignored during a soft
reset. The first pair after the hardware reset has time 0. Only the hardware
reset clears it. Every timing register is in this time base.

Each accepted pair goes through these steps, per antenna:

#. DC removal. Per component, the estimate follows
   ``dc <- dc + (x - dc) * 2^-s``, with ``s`` the DC_SHIFT field (values below 4
   act as 4), and the pair continues as ``x - dc``, with ``dc`` rounded to the
   nearest multiple of ``2^-4`` and the difference kept with those four
   fraction bits, saturated to the 16-bit range. DC_FREEZE holds the
   estimate. DC_EST0 and DC_EST1 read the estimate's integer part.
#. Power statistics. Over a window of ``2^L`` pairs (``L`` the PWR_LOG2 field,
   clamped to 4 to 20) the block forms the mean of ``|floor(x - dc)|^2`` and counts the
   pairs in which either input component of that antenna is -32768 or +32767.
   When a window completes, PWR0, PWR1 and CLIP take the new figures and the
   POWER_READY event is set. A change of PWR_LOG2 starts a new window.
#. Derotation by one NCO for both antennas,
   ``y = (x - dc) * exp(-j 2 pi phi / 2^32)``, where the 32-bit phase ``phi``
   advances by NCO_FREQ after every pair. A write to NCO_FREQ changes only the
   increment. The phase is continuous across every reconfiguration and is
   cleared only by the hardware and soft resets.
#. Gain. ``round(y * 2^g / 16)`` saturated to 12-bit I and Q, with ``g`` the
   GAIN field.

The sine table and its interpolation hold the derotation error below
``2^-11`` of full scale.

Symbol grid
-----------

.. list-table::
   :header-rows: 1

   * - Numerology (CARRIER.MU)
     - 0 (15 kHz)
     - 1 (30 kHz)
   * - FFT size N
     - 2048
     - 1024
   * - CP, normal and long (samples)
     - 144, 160
     - 72, 88
   * - Symbols with the long CP
     - 0 and 7 of each slot
     - 0 of each slot
   * - Slots per subframe, per frame
     - 1, 10
     - 2, 20
   * - Slot length (samples)
     - 30,720
     - 15,360
   * - Largest carrier (NRB)
     - 106
     - 51

Firmware places the grid once. You write GRID_TIME with the sample time of the
first CP sample of symbol 0 of a slot, GRID_POS with that slot's frame and slot
number, and set CTRL.GRID_START. The grid starts when the pair with that sample
time is accepted, and the GRID_STARTED event is set. If that pair is lost to an
input overrun the grid does not start, and STATE.GRID_ARMED stays high until
you start it again or reset the block. From then on the grid advances by the
nominal symbol lengths of the active numerology, counting accepted pairs. An
input overrun therefore moves the grid one sample later per lost pair, like a
slip. Frames count from 0 to 1023 and wrap.

Symbol ``l`` starts with its CP. Its FFT window begins ``w`` samples before the
end of the CP, where ``w`` is the WINDOW field, and holds N samples. The last
``w`` samples of the symbol are not used. SLOT_TIME reads the sample time of
the first sample of the current slot, and POSITION reads the current frame,
slot and symbol. These two and STATE.GRID_RUN change when the pair that moves
them (the first pair of a symbol, or the pair that starts the grid) has left
the input FIFO and passed the ingress pipeline. That is at least 14 and at
most 140 cycles after the rising edge of ``clk`` that accepts the pair. Pairs
that arrive one every fifteen cycles see 14, and only a pair that finds
fifteen others in the FIFO sees 140.

A write to SLIP asks for the grid to move by one sample: SLIP.LATE lengthens and
SLIP.EARLY shortens. Requests add to a pending count that saturates at plus or
minus seven and reads back in SLIP. At the start of each symbol one pending
slip is taken, which makes that symbol's CP one sample longer or shorter. The
window, the symbol and slot boundaries and every later event move with it,
while the window stays ``w`` samples before the end of the CP. The window
therefore moves at most one sample per symbol and always stays inside the CP.

Demodulation
~~~~~~~~~~~~

The subcarriers of a carrier of NRB resource blocks are numbered
``k = 0 .. 12*NRB - 1``. Subcarrier ``k`` sits at ``(k - 6*NRB)`` times the
subcarrier spacing from the centre of the sample stream. With ``r[0 .. N-1]``
the window samples, the demodulated value is

``Y[k] = sum over n of r[n] * exp(-j 2 pi (k - 6*NRB) (n - w) / N)``,

which is the transform of the symbol's useful part, because the ``w`` samples
taken from the end of the CP repeat the end of the useful part. The window
advance therefore puts no phase ramp across the subcarriers. Only the symbols
that a job needs are demodulated.

Jobs
----

A job describes one slot: its target frame and slot, a tag of eight bits that
the block returns, the rectangles that rate matching must avoid (SSB, two
CORESETs), which CORESETs send PDCCH output (`PDCCH output`_) and, optionally,
a PDSCH part. You write the descriptor into the job
staging registers and write JOB_PUSH, which copies it into a four-deep job
FIFO. The staging registers keep their values, so consecutive jobs need only
the fields that change.

Slot boundary
~~~~~~~~~~~~~

At every slot boundary of the running grid the block first drops every job at
the head of the FIFO whose target is earlier than the new slot, each with
status LATE and the JOB_LATE event. Then, if the head's target is the new slot,
the job starts. At most one job starts per slot. A target is earlier when
``(current - target) mod (1024 * S)`` lies between 1 and ``512 * S - 1``, with
slots counted as ``frame * S + slot`` and ``S`` the slots per frame of the
active numerology. A job whose target lies ahead stays in the FIFO. The slot at which the grid
starts is a slot boundary like any other for the job FIFO.

A starting job needs one of two in-flight contexts. It copies its descriptor and
the active CARRIER into the context, so that later changes to the registers
never alter work in flight. If both contexts are busy, the job is dropped with
status NO_CONTEXT and the NO_CONTEXT event.

The symbols a job needs are its PDSCH and DMRS symbols, or all fourteen while
its PDSCH is pending, and the symbols of each CORESET whose PDCCH flag is set
until its PDCCH output has finished. An aborted job needs none.

PDSCH attach
~~~~~~~~~~~~

A PDSCH is usually scheduled by a PDCCH in the same slot, so a job may be pushed
with JOB_FLAGS.PENDING set and its PDSCH part left out. Its symbols are then
kept in the RE buffer. To attach the PDSCH part, you write it into the attach
window (ATT_* registers, the same layout as the staging PD_* registers) and
write ATTACH with the job's tag. The attach is accepted while a job with that
tag is in flight with its PDSCH pending and symbol 4 of its slot has not ended.
An attach in the cycle in which symbol 4 ends, or later, is refused with
PSLVERR and the ATTACH_REFUSED event, and so is an attach with an invalid PDSCH
part or an unknown tag. When symbol 4 of a pending job's slot ends without an
attach, the pending PDSCH expires. The ATTACH_MISSED event is set, the job's
data output has finished, and the symbols kept for the PDSCH are released. Its
PDCCH and PBCH output go on, and the job ends with status ATTACH_MISSED when
they have finished (`Job end and status`_).

Job end and status
~~~~~~~~~~~~~~~~~~

A job ends when its output on both streams has finished. Its data output has
finished when the TLAST beat of its packet is taken, or, when its PDSCH has no
RE, once its symbols have been processed, or, for a job without a PDSCH part,
at the next slot boundary, before that boundary's FIFO processing, or, when
its pending PDSCH expires, at the end of symbol 4 (`PDSCH attach`_). Its
control-stream output has finished when each of its PBCH and PDCCH outputs has.
With JOB_FLAGS.PBCH set, its PBCH output has finished when its last PBCH
packet's TLAST beat is taken or its PBCH output has finished without one (see
`PBCH output`_). With PDCCH0 or PDCCH1 set, its PDCCH output has finished when
the TLAST beat of its last PDCCH packet is taken. That is the packet of its
last CORESET symbol or, for an aborted job, the packet that was open at the
abort, which ends with an abort beat. An aborted job with no PDCCH packet open
has finished its PDCCH output once the abort has been seen. A job posts status
ABORTED when it was aborted before it ended, otherwise ATTACH_MISSED when its
pending PDSCH expired, and DONE in every other case. Each ending or dropped
job posts one entry (tag, status code and beat counts) into a four-deep status
FIFO and sets STATUS_POSTED. An entry that finds the FIFO full is lost and sets
STATUS_LOST. STATUS reads the oldest entry and STATUS_POP removes it.
STATUS_BEATS holds the entry's data beats (15:0) and control-stream beats
(31:16). The control-stream count is the number of beats of the job's PDCCH
packets, abort beats included. PBCH beats are not counted, and the count is 0
for a job without a PDCCH flag and for a dropped job.

.. list-table::
   :header-rows: 1

   * - Code
     - Status
     - Meaning
   * - 0
     - DONE
     - The job completed. STATUS_BEATS counts its data beats.
   * - 1
     - LATE
     - Dropped at a slot boundary after its target.
   * - 2
     - NO_CONTEXT
     - Dropped at its slot boundary because both contexts were busy.
   * - 3
     - ABORTED
     - A symbol found no RE-buffer slot in time. The packet ends with an abort
       beat, and STATUS_BEATS counts every beat sent including that one. A job
       whose data output had ended before the abort keeps its data count.
   * - 4
     - ATTACH_MISSED
     - The pending PDSCH was not attached before its deadline.

Progress bound
~~~~~~~~~~~~~~

With pairs arriving at one every fifteen cycles and TREADY held high on both
streams, every job that starts ends, with whatever status, within one slot and
two symbols of its start. A symbol counts here as N samples plus the normal
CP (2,192 samples at 15 kHz, 1,096 at 30 kHz), so the bound is 35,104 samples
(526,560 cycles) at 15 kHz and 17,552 samples (263,280 cycles) at 30 kHz. Each
slip that the grid takes in the two symbols after the slot adds one sample.

The bound follows from the way a job ends. A job starts a few cycles after its
own slot boundary, so its slot ends less than one slot after the start. A job
without a PDSCH part finishes its data output at that slot's end, and a
pending PDSCH that is not attached finishes it at the end of symbol 4. Every
output of the job (its data packet, its PDCCH packets and its PBCH output)
finishes within two symbols of the slot's last sample. For the data packet
this is the latency target at full allocation with two layers, the worst
case. The job ends in the cycle in which its last output finishes, and its
status entry is posted a few cycles later. Under backpressure, an input
overrun or a soft reset the bound does not apply.

Descriptor checks
~~~~~~~~~~~~~~~~~

JOB_PUSH is refused with PSLVERR and the INVALID_DESC event, and nothing is
queued, when the target slot is not below the slots per frame of the active
numerology, when PENDING is set without PDSCH, when PDSCH is set without
PENDING and the PDSCH part is invalid, or when PDCCH0 or PDCCH1 is set and
that CORESET's rectangle is invalid. ATTACH applies the same PDSCH-part check.
A CORESET rectangle with its PDCCH flag set is invalid when its NRB is 0, its
symbol mask is empty, or ``RB0 + NRB`` is above the active NRB. Without the flag
the rectangle is not checked.
A PDSCH part is invalid when

* the allocation is empty or has an RB at or above the active NRB,
* the PDSCH or the DMRS symbol mask is empty, or a DMRS symbol is not a PDSCH
  symbol,
* a port in use (PORT0, and PORT1 when LAYERS is set) is above 3 for DMRS
  type 1 or above 5 for type 2, CDM is 0, CDM is 3 for type 1, or the port's
  CDM group (port / 2) is not below CDM,
* LAYERS is set and PORT1 equals PORT0,
* PRG is 3, or RBG is below 2 or above 16.

JOB_PUSH is refused with PSLVERR and the PUSH_REFUSED event when the FIFO is
full.

Receiver processing
-------------------

This section gives the rules that decide every value on the data stream. The
testbench's reference model follows them in real arithmetic.

PDSCH REs
~~~~~~~~~

The PDSCH REs of a job's PDSCH symbol ``l`` are the subcarriers
``k = 12r + i`` of every allocated RB ``r``, except

* in a DMRS symbol, the subcarriers of the CDM groups without data: the CDM
  field ``n`` removes groups 0 to ``n-1``. For DMRS type 1 group ``g`` holds
  the subcarriers with ``i mod 2 = g``. For type 2 group ``g`` holds
  ``i = 2g, 2g+1, 2g+6, 2g+7``;
* every RB in ``[RB0, RB0 + NRB)`` of the SSB rectangle, CORESET 0, CORESET 1,
  rate-matching pattern 0 and rate-matching pattern 1, in the symbols of that
  rectangle's mask. A rectangle with NRB 0 is empty.

DMRS
~~~~

The DMRS is single-symbol, in the symbols of the DMRS mask, on the allocated RBs
only. With ``n_s`` the job's slot number, ``N_ID`` and ``n_SCID`` from PD_NID
and PD_DMRS, the sequence of symbol ``l`` is generated from

``c_init = (2^17 (14 n_s + l + 1)(2 N_ID + 1) + 2 N_ID + n_SCID) mod 2^31``

by the Gold sequence ``c(n)`` of TS 38.211 (section 5.2.1), as
``r(m) = ((1 - 2c(2m)) + j(1 - 2c(2m+1))) / sqrt(2)``. With ``kc = k + 12 CRB0``
counted from common RB 0, port ``p`` carries ``w_f(k') r(2n + k')`` at

* type 1: ``kc = 4n + 2k' + delta``, ``delta = p / 2``,
* type 2: ``kc = 6n + k' + delta``, ``delta = 2 (p / 2)``,

with ``k'`` 0 or 1, ``w_f = (+1, +1)`` for even ``p`` and ``(+1, -1)`` for odd
``p``. The DMRS REs carry ``sqrt(n)`` times the amplitude of the PDSCH REs,
where ``n`` is the CDM field.

Channel estimate
~~~~~~~~~~~~~~~~

Layer 0 is sent on PORT0 and, with LAYERS set, layer 1 on PORT1. For each
DMRS symbol, receive antenna ``a`` and port ``p`` in use, the block despreads
each pair ``n`` of the port into a pilot
``h_ap(n) = 1/2 sum over k' of w_f(k') conj(r(2n+k')) Y_a[kc(k')]``, with the
port's own ``delta`` and ``w_f``. There are 3 pilots per RB for type 1 and 2
for type 2, numbered from the allocation's lowest subcarrier.

The allocation is cut into segments: runs of contiguous allocated RBs that do
not cross a PRG boundary. PRG boundaries lie where the common RB number
``CRB0 + r`` is a multiple of 2 (PRG 0) or 4 (PRG 1). PRG 2 is wideband and
has none. A filter never uses a pilot of another segment.

The estimate at subcarrier ``k`` of RB ``r`` uses a window of ``T`` pilots of
its segment, ``T = 8`` for type 1 and 6 for type 2. With ``q`` the RB's index in
its segment, ``Q`` the segment's RBs, ``P`` the pilots per RB and ``M = PQ``,
the window starts at pilot ``s = clamp(Pq - 2, 0, max(M - T, 0))``, and

``H_ap(k) = sum over t < T, s + t < M of c[set][k mod 12][t] h_ap(s + t)``.

The set is the left edge set when ``q = 0``, otherwise the right edge set when
``q = Q - 1``, otherwise the interior set, all three from PD_WIENER. The eight
sets of 12 x 8 coefficients are written through WCOEF_ADDR and WCOEF_DATA as
12-bit two's complement values with 10 fractional bits, at address
``set*96 + (k mod 12)*8 + t``. You must not rewrite a set or its noise bias
while a job in flight uses it.

The same filter evaluated at each pilot's own position (the first subcarrier of
its pair) gives a smoothed pilot, and the residual ``e_ap(n)`` is the
difference. With ``e_p(n) = (e_0p(n), e_1p(n))`` the residual vector of both
antennas, the noise covariance of RB group ``g`` (carrier RBs ``g*G`` to
``g*G + G - 1``, ``G`` the RBG field) is

``R = mean over the group's pilots n and the ports p in use of b(n) e_p(n) e_p(n)^H``,

where ``b(n)`` is the noise bias NBIAS of the set that smoothed pilot ``n``
(unsigned, 12 fractional bits). The bias folds in the factor between the
residual power of a despread pilot and the noise per RE, which depends on the
coefficient set. The noise variance of one layer is ``sigma^2 = (R00 + R11) / 2``.
Each DMRS symbol has its own ``R`` per RB group, used with its estimate.

The channel used for the PDSCH is ``H_ap(k) / sqrt(n)``, which removes the DMRS
power offset for one and two layers alike.

Choice of DMRS
~~~~~~~~~~~~~~

A DMRS symbol uses its own estimate. For another PDSCH symbol ``l``, let
``d_p`` be the latest DMRS symbol before ``l`` and ``d_n`` the earliest after
it. Without ``d_p``, ``l`` uses ``d_n``. Without ``d_n``, it uses ``d_p``.
Otherwise it uses ``d_n`` only if ``d_n - l < l - d_p`` and at most three PDSCH
symbols lie in ``[l, d_n]``, and ``d_p`` in every other case. Symbols that wait
for a later DMRS are held in the RE buffer.

Equalization
~~~~~~~~~~~~

For an RE, let ``Y = (Y0, Y1)`` be its demodulated values, ``H`` the 2 x L
PDSCH channel (``H[a][l]`` from antenna ``a`` and layer ``l``'s port), ``R``
the noise covariance and ``sigma^2`` the noise variance of its RB group, from
the DMRS symbol that the RE uses.

With one layer (``h`` the one column of ``H``) the block sends

* ``x = h^H Y / |h|^2``,
* ``SINR = |h|^2 / sigma^2``.

With two layers it uses MMSE-IRC. With ``A = H H^H + R``,
``nu_l = (H^H A^-1 H)[l][l]`` and the unbiased equalizer
``G = diag(1/nu_0, 1/nu_1) H^H A^-1``, it sends for layer ``l``

* ``x_l = (G Y)[l]``,
* ``SINR_l = nu_l / (1 - nu_l)``.

The block forms ``A^-1`` as ``adj(A) / det(A)`` and ``SINR_l`` as
``nu'_l / (det(A) - nu'_l)`` with ``nu'_l = det(A) nu_l``, evaluated in forms
that avoid the cancellation of large terms. Where ``nu'_l`` is not positive
(a singular ``A``), the beat carries ``x = 0`` and SINR 0. SINR saturates at
65535.

Every value on the stream is held to these definitions within the bounds below,
which cover the fixed-point datapath and, statistically, the FFT's error.
``g`` is the norm of the RE's row of the unbiased equalizer (``h^H / |h|^2``
for one layer, row ``l`` of ``G`` for two), and ``q`` is the FFT rounding
step of the RE's symbol: the larger over both antennas of ``P_a / 256``,
where ``P_a`` is the largest I or Q part, in FFT units, of the exact N-point
transform of antenna ``a``'s window. ``S`` is the model's SINR of the RE and
layer, taken as at least 1/16 (one step of the SINR field).

The terms in ``q`` allow for the FFT's own error, which the equalizer divides
by the channel gain (``4 q g``) and which the estimate carries over from the
DMRS REs (the terms in ``C`` and ``u`` below). The FFT bounds its error on an
I or Q part by 16 LSBs of its output (FFT, section Accuracy), which is
``F = 2^(e+4)`` FFT units with ``e`` the larger block exponent of the symbol's
two antennas. The FFT keeps the peak of its output at 256 LSBs or more
unless it returns the symbol at exponent 0. With its error on the peak part
within ``F``, one LSB is then at most ``1.07 q`` and ``F`` at most
``256 q / 15``, and ``F`` is 16 at exponent 0. The FFT's error is
noise-like, without bias or gain error, and on the parts that
``make test-fft`` compares it reaches at most 2.4e-3 of the full scale,
about 5 LSBs (FFT, section Verification). The bounds count it as ``4 q``
per part of ``Y``, which is less than ``F`` wherever the symbol's peak is
below about 1,024 LSBs of the FFT's output. Like the FFT's own bound, the
terms in ``q`` are therefore statistical. Where the FFT's error exceeds
them, a value lies outside its bound by no more than the following:

* Each part of ``x`` takes the FFT's error on the RE's four parts of ``Y``
  through weights whose norm is ``g``, which the FFT's bound allows up to
  ``2 F g``. The term ``4 q g`` holds that error together with the
  equalizer's own rounding of ``Y`` (Equalizer, section Accuracy), so a part
  of ``x`` can lie outside by up to ``(2 F - 4 q) g`` plus that rounding.
* The terms in ``C`` and ``u`` allow a pilot error of about ``q`` per part,
  as described below. With the FFT's bound a pilot can be off by up to
  ``sqrt(2) F`` from its DMRS REs and ``F / 16`` from its own rounding, less
  than ``1.5 F`` per part (``F`` of its DMRS symbol), and those terms hold
  with ``1.5 F`` in place of ``q``.

With two layers the unbiasing divides the biased MMSE output, and with it any
error of the block's estimates, by ``nu_l = S / (1 + S)``, so the constant term
of the bound on ``x`` grows by the same factor. The SINR bound allows ``nu_l``
a relative error of ``0.1 / (1 + S)``, which the division passes on to ``x``
as a relative error.

The estimate carries rounding of its own. Each despread pilot holds the FFT's
error on its two DMRS REs, and the block may round the stored pilot by up to
one LSB of the FFT's output per part, about ``q``, so a pilot is off by about
``q`` per part, or 1.4 ``q`` in amplitude. The residuals are formed from the
stored pilots, so this pilot error is the rounding that enters the noise
covariance. In a group with few residuals it does not average out and moves the
noise estimate by up to about 1.4 ``q`` in amplitude, so the SINR bound scales
the model's value by ``(1 +- u)^-2`` with ``u = q g sqrt(2 S)``, the pilot
error relative to the noise amplitude.

The coefficient row that forms ``H_ap(k)`` passes the pilot error on
multiplied by up to ``C``, the sum of the magnitudes of the row's
coefficients over the taps that the window uses. C is 1 for a row of positive taps that sum to one,
and larger for a row that extrapolates beyond its pilots. An error ``dH`` of the channel moves the unbiased output
by ``G dH x``, with ``x`` the vector of the RE's layers, which is large
where the two layers' columns are nearly parallel. The bound on ``x``
therefore has the term ``4 q g C ||x||``, with ``C`` of the row used at the
RE's subcarrier (the same for both antennas and ports) and ``||x||`` the norm
of the model's ``x`` over the RE's layers. The term allows a pilot error of
about 1.4 ``q`` per part. It leaves out the path by which the MMSE weights
also pass ``dH`` on through the noise in ``Y``, which matters at layers
whose ``S`` is below about 1.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bound against the reference model
   * - I and Q of ``x``, one layer
     - ``0.02 + 0.02 |x| + 4 q g (1 + C ||x||)`` per component
   * - I and Q of ``x``, two layers
     - ``0.02 (1 + S) / S + (0.02 + 0.1 / (1 + S)) |x| + 4 q g (1 + C ||x||)``
       per component
   * - SINR
     - from ``S / (1 + u)^2`` to ``S / (1 - u)^2`` (no upper limit when
       ``u >= 1/2``), each end widened by 10 % of ``S`` plus 0.25

Data stream
-----------

Each job with an attached PDSCH sends one packet on the data stream. The packet
holds one beat per PDSCH RE and layer, in symbol order, subcarriers ascending
within a symbol, layer 0 first. Packets follow the order in which their jobs
started. TLAST is set on the job's last beat.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 15:0
     - I of ``x``
     - signed, 12 fractional bits, saturated
   * - 31:16
     - Q of ``x``
     - signed, 12 fractional bits, saturated
   * - 47:32
     - SINR
     - unsigned, 4 fractional bits, saturated at 65535
   * - 51:48
     - symbol
     - 0 to 13
   * - 62:52
     - subcarrier ``k``
     - 0 to 1271
   * - 63
     - layer
     - 0 or 1

.. list-table::
   :header-rows: 1

   * - TUSER bits
     - Field
   * - 7:0
     - job tag
   * - 8
     - abort
   * - 15:9
     - zero

When a job is aborted, its REs stop and its packet ends with exactly one beat
that has TLAST and the abort flag, the job's tag and zero data. This beat is
sent even when no RE of the job had left, and nothing more of that job follows.

Control stream
--------------

The control stream carries PBCH and PDCCH resource elements with their
channel estimates to the decoders. Each RE takes two beats, and the REs of one
symbol of one channel form one packet, subcarriers ascending, with TLAST on
the packet's last beat. Packets of the two sources are merged at packet
boundaries, so the beats of one packet are never interleaved with another's.
The order between packets of different sources is free. Within one source,
packets leave in the order of their symbols.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - first
     - 23:0, 47:24
     - ``y0`` and ``y1``, the RE's values at antennas 0 and 1, 12-bit I (low
       half) and Q (high half)
   * -
     - 51:48
     - symbol (PDCCH: 0 to 13 of the slot, PBCH: 1 to 3 of the SSB)
   * -
     - 62:52
     - subcarrier (PDCCH: ``k`` of the carrier, PBCH: 0 to 239 of the SSB)
   * -
     - 63
     - 0
   * - second
     - 23:0, 47:24
     - ``h0`` and ``h1``, the channel estimates at antennas 0 and 1, in the
       format of ``y``
   * -
     - 62:48
     - noise variance ``v``, unsigned
   * -
     - 63
     - 1

A word ``w`` of ``y`` or ``h`` stands for ``w * 2^E``, and the noise variance
for ``v * 2^(2E) / 64`` in PDCCH packets and ``v * 2^(2E + 4)`` in PBCH
packets, where ``E`` is the packet's common exponent in TUSER. The noise
variance saturates at 32767.
PBCH values are in the units of the SSB transform (`SSB transform`_), PDCCH
values in FFT units.

.. list-table::
   :header-rows: 1

   * - TUSER bits
     - Field
   * - 7:0
     - job tag
   * - 8
     - abort
   * - 10:9
     - kind: 0 PDCCH of CORESET 0, 1 PDCCH of CORESET 1, 2 PBCH
   * - 15:11
     - common exponent ``E``, two's complement

A packet whose output is dropped or aborted after its first beat ends with
exactly one beat that has TLAST, the abort flag, the packet's kind and tag,
and zero data. A packet that has not started is not sent. The control stream
never stalls the FFT or the SSB path: REs that cannot wait are dropped as
`PBCH output`_ describes.

PDCCH output
------------

A job with JOB_FLAGS.PDCCH0 or PDCCH1 set sends the resource elements of
CORESET 0 or 1 on the control stream, each with a channel estimate and a noise
variance formed from that CORESET's own DMRS in the same symbol. The CORESET is
the rectangle of JOB_CORESET0 or JOB_CORESET1 (carrier RBs ``RB0`` to
``RB0 + NRB - 1`` in the symbols of its mask), and JOB_CS0_PDCCH or
JOB_CS1_PDCCH gives its DMRS identity ``N_ID``, its REG bundle width ``B`` in
RBs and its precoder granularity. The rectangle still takes part in the rate
matching of the PDSCH.

Packets
~~~~~~~

Every symbol ``l`` in the mask of CORESET ``c`` with its flag set gives one
packet of kind ``c``. The packet holds the subcarriers ``k = 12r + i`` of every
RB ``r`` of the CORESET with ``i`` other than 1, 5 and 9, which is 9 REs per RB,
subcarriers ascending. Every such RE is sent, whether or not another rectangle
or the PDSCH allocation covers it. A job's packets leave in symbol order, CORESET
0 before CORESET 1 within a symbol, and after the PDCCH packets of every job
that started before it.

DMRS
~~~~

The DMRS of CORESET ``c`` in symbol ``l`` occupies subcarriers ``i = 1, 5, 9`` of
each of its RBs. With ``n_s`` the job's slot number and ``N_ID`` from
JOB_CSc_PDCCH, its sequence is generated from

``c_init = (2^17 (14 n_s + l + 1)(2 N_ID + 1) + 2 N_ID) mod 2^31``

with ``r(m)`` as for the PDSCH DMRS and counted from common RB 0: subcarrier
``4k' + 1`` (``k'`` 0, 1 or 2) of carrier RB ``r`` carries ``r(3 (CRB0 + r) + k')``.
The DMRS REs have the amplitude of the PDCCH REs.

Channel estimate
~~~~~~~~~~~~~~~~

Number the DMRS REs of the CORESET in the symbol ``n = 0 .. 3 NRB - 1`` from its
lowest subcarrier, so DMRS RE ``n`` lies at ``k_n = 12 (RB0 + n div 3) + 4 (n mod 3) + 1``
and carries ``r(m_n)``. For both antennas ``a`` the least-squares estimate is

``L_a(n) = Y_a[k_n] conj(r(m_n))``.

The CORESET's RBs are cut into segments. With GRAN 0 each segment is ``B``
consecutive RBs counted from ``RB0`` (the last one may be shorter). With GRAN 1
the whole CORESET is one segment. A DMRS RE belongs to the segment of its RB,
and no value below uses a DMRS RE of another segment. The estimate of a PDCCH
RE at subcarrier ``k`` of a segment whose first and last DMRS REs are ``f`` and
``g`` is

* ``H_a[k] = L_a(f)`` for ``k < k_f``,
* ``H_a[k] = L_a(g)`` for ``k > k_g``,
* ``H_a[k] = ((k_(n+1) - k) L_a(n) + (k - k_n) L_a(n+1)) / 4`` otherwise, with
  ``k_n < k < k_(n+1)``.

Every DMRS RE of a segment except its first and last has the residual

``e_a(n) = L_a(n) - (L_a(n-1) + L_a(n+1)) / 2``,

and the noise variance of the packet is the mean over both antennas and all
these residuals of the CORESET in the symbol,

``sigma^2 = (2/3) mean of |e_a(n)|^2``.

The factor 2/3 makes ``sigma^2`` unbiased for white noise when the channel is
linear in frequency over three DMRS REs. Each segment has at least one
residual. No other symbol, CORESET, slot or channel takes part.

Values and exponent
~~~~~~~~~~~~~~~~~~~

Let ``e_0`` and ``e_1`` be the block exponents of the symbol's two antennas in
the RE buffer (a stored word ``w`` of antenna ``a`` stands for ``w 2^(e_a)`` in
FFT units), and ``E0 = max(e_0, e_1) + 1``. The packet's exponent is
``E = E0 + s`` with ``s`` the smallest value from 0 up for which
``floor(64 sigma^2 / 2^(2E))`` is at most 32767, except that ``E`` stops at 15.
Every RE of the packet then carries

* ``y_a``: the stored word shifted right by ``E - e_a`` with rounding to the
  nearest, ties upward,
* ``h_a``: ``H_a[k] / 2^E``, rounded,
* ``v = min(32767, floor(64 sigma^2 / 2^(2E)))``, the same in every RE of
  the packet.

The block computes ``L``, ``H`` and ``sigma^2`` from the stored words rounded
to ``E0``, so no value saturates: every I and Q part of ``y`` lies within
plus or minus 1024 and of ``h`` within plus or minus 1448. The noise field is at least 8192 whenever ``E`` is
above ``E0``, and it saturates only at ``E = 15``.

The reference model applies the definitions above in real arithmetic to its
own demodulated values. With ``q`` the FFT rounding step of the symbol (see
`Equalization`_), the values are held to the bounds below per RE. As in
`Equalization`_, their terms in ``q`` count the FFT's error as ``4 q`` per
part and are statistical. The FFT's bound per part is ``F = 2^(E0+3)`` here,
which is at most ``2^(E+3)`` and at most the larger of 16 and ``256 q / 15``.
With ``max(4 q, F)``, ``max(6 q, 1.5 F)`` and ``max(10 q, 2.5 F)`` in place of
``4 q``, ``6 q`` and ``10 q``, the bounds hold on every RE of a symbol that
the FFT transforms within its bound per part.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bound against the reference model
   * - I and Q of ``y_a 2^E``
     - ``4 q + 2^(E-1)``
   * - I and Q of ``h_a 2^E``
     - ``6 q + 2^(E+1)``
   * - ``sqrt(v 2^(2E) / 64)`` against ``sqrt(sigma^2)``
     - ``0.01 sqrt(sigma^2) + 10 q + 2^(E+1)``, unless ``v`` is 32767 at
       ``E = 15``

Timing, backpressure and aborts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A CORESET symbol is read back from the RE buffer, so a PDCCH packet can start
only after its symbol has been demodulated, and it holds an RE-buffer slot
until the control stream has taken enough of it. Backpressure on the control
stream therefore holds CORESET symbols in the RE buffer. If it lasts until a
later symbol finds no slot, that symbol is dropped and its job aborted, as for
a stalled data stream. When a job is aborted, its PDCCH output stops: a PDCCH
packet that has started ends with exactly one beat with TLAST, the abort flag,
the packet's kind and tag and zero data, and no further PDCCH packet of the job
is sent. An abort that reaches a job after its data output has ended but while
its PDCCH output is outstanding does the same, and the job posts ABORTED with
the data beat count it had.

SSB path
--------

The SSB path finds cells and measures them. It takes the ingress output,
shifts the SSB to the centre with a mixer, decimates it through a half-band
chain and keeps it in a capture buffer. A PSS correlator searches the
decimated stream, and SSB detection demodulates the SSB symbols of a
candidate with the FFT and identifies the cell. In connected mode the same
path measures the serving cell and up to four neighbours at known times and
sends the serving cell's PBCH on the control stream.

SSB_CFG selects the SSB subcarrier spacing (MU, independent of the carrier's),
the SSB pattern (CASE, A for 15 kHz, B or C for 30 kHz), the largest number of
SSBs in a burst (L8 for 8, else 4) and the mixer shift SHIFT. The SSB's
subcarrier 120 is expected at ``SHIFT * 7.5 kHz`` from the centre of the
sample stream, which the mixer moves to 0 Hz. SSB subcarrier ``k`` (0 to 239)
then lies at ``(k - 120)`` SSB spacings, and the PSS, SSS and PBCH occupy the
subcarriers of TS 38.211 section 7.4.3.

SSB transform
~~~~~~~~~~~~~

An SSB resource element is the 256-point transform of a decimated stream,
which the block derives from the ingress output ``x_a(t)`` of antenna ``a``
(12-bit I and Q, ``t`` the sample time) with a mixer and a chain of half-band
filters. This section defines that stream in real arithmetic, so that you can
compute every SSB value from the ingress output. The block's own rounding is
listed in `SSB path arithmetic`_ and covered by the bounds of `Result bounds`_.

The mixer moves SSB subcarrier 120 to 0 Hz:

``m_a(t) = x_a(t) exp(-j 2 pi SHIFT t / 4096)``.

One step of SHIFT is 7.5 kHz, exactly 1/4096 of a turn per sample pair. The
phase at any one time is not specified (see the end of this section).

The chain has up to four stages. Each stage keeps every second sample of its
input after filtering it with a symmetric half-band filter. The first stage
(HB1) has 7 taps and the three later stages (HB2, HB3 and HB4) share one set
of 47 taps. Writing ``u`` for a stage's input at its own rate, an output
centred on input sample ``i`` is

``v = u(i) / 2 + sum over p of c_p (u(i - p) + u(i + p))``

over the odd offsets ``p`` of the table below, with the coefficients in units
of 2^-8 for HB1 and 2^-14 for the other stages.

.. list-table::
   :header-rows: 1

   * - Offset ``p``
     - HB1 (``c_p`` times 256)
     - HB2 to HB4 (``c_p`` times 16384)
   * - 1
     - 75
     - 5200
   * - 3
     - -12
     - -1696
   * - 5
     -
     - 988
   * - 7
     -
     - -664
   * - 9
     -
     - 483
   * - 11
     -
     - -356
   * - 13
     -
     - 267
   * - 15
     -
     - -202
   * - 17
     -
     - 150
   * - 19
     -
     - -108
   * - 21
     -
     - 76
   * - 23
     -
     - -87

.. list-table::
   :header-rows: 1

   * - Stage
     - Input (Msps)
     - Output (Msps)
     - Output used for
   * - HB1
     - 30.72
     - 15.36
     - HB2
   * - HB2
     - 15.36
     - 7.68
     - SSB stream at 30 kHz, HB3
   * - HB3
     - 7.68
     - 3.84
     - SSB stream at 15 kHz, PSS stream at 30 kHz, HB4
   * - HB4
     - 3.84
     - 1.92
     - PSS stream at 15 kHz

Every stage output is centred on one of its input samples, and so on one
ingress pair, whose sample time the output carries. The cascade is therefore
one symmetric filter on the 30.72 Msps stream. With ``h1`` the 7 taps of HB1
and ``h`` the 47 shared taps, the SSB stream is

``s_a(t) = sum over q of g(q) m_a(t - q)``,

where ``g = h1 * h[2]`` (99 taps, ``q`` from -49 to 49) for a 30 kHz SSB and
``g = h1 * h[2] * h[4]`` (283 taps, ``q`` from -141 to 141) for a 15 kHz SSB,
``*`` is convolution and ``h[r]`` is ``h`` with ``r - 1`` zeros between its
taps. ``s_a(t)`` is defined for every sample time ``t``. The block computes
it only at the decimated times, one in ``D`` sample pairs (``D`` 8 for a
15 kHz SSB and 4 for 30 kHz), and keeps those values in the capture buffer.
The decimation phase follows from the stages: with the pairs that reach the
chain counted ``i = 0, 1, 2, ...`` from the first one after a reset or a
change of SSB_CFG.MU, HB1 outputs are centred on pairs ``3 + 2j``, HB2 on
``49 + 4j``, HB3 on ``141 + 8j`` and HB4 on ``325 + 16j`` (``j = 0, 1, ...``),
and a stage gives no output until all its taps hold samples of the new count.
Pairs lost at an input overrun are not counted.

The response of ``g`` in its passband varies by at most 0.5 dB over SSB
subcarriers 8 to 231, every ingress frequency that aliases onto those
subcarriers is attenuated by at least 40 dB against the passband, and the
PSS correlator's stream (128 samples per PSS symbol) passes the PSS within
1 dB except its four outermost subcarriers on each side, which are
attenuated by up to 6.1 dB.

A symbol of the SSB whose useful part starts at sample time ``t0`` is
transformed as

``Y_a[k] = sum over n < 256 of s_a(t0 + D n) exp(-j 2 pi (f (t0 + D n) / 30.72 MHz + (k - 120) n / 256))``

where the term with ``f`` removes the candidate's frequency offset ``f``
continuously from the candidate's PSS on. In a search, ``t0`` is the time of
the capture entry that the block chooses for the candidate, and HF_TIME
accounts for it. In connected mode ``t0`` is the first sample of the useful
part. The block starts its window at the capture entry at or before that
sample, so it never takes samples of the next symbol, and multiplies its
values by ``exp(+j 2 pi (k - 120) d / N)``, with ``d`` the distance in sample
pairs and ``N`` 2048 or 1024, which gives the definition's values for a
signal that continues over those ``d`` pairs. The mixer runs on, so from one
SSB symbol to the next its phase moves by ``SHIFT * 274 D / 4096`` turns; the
block takes that back, in a search and in connected mode, so that SSB symbols
compare as if the mixer restarted at each useful part. The common phase of
symbol 0 is not specified.

The SSB path works on these values. With ``H_a[k]`` the contribution of the
measured cell to ``Y_a[k]`` divided by its SSS symbol ``d(k)`` (the cell's
channel, in ``Y`` units), the cell's signal power and its noise and
interference power per RE are

``S = mean over the 127 SSS REs and both antennas of |H_a[k]|^2``,

``N = mean over the same REs of |Y_a[k] - H_a[k] d(k)|^2``,

where ``Y_a[k]`` is the SSS symbol of the measured cell at its own timing.
``N`` contains the receiver noise and the energy of every other cell on
those REs, whatever those cells transmit there, as TS 38.215 section 5.1.5
defines SS-SINR. SS-RSRP is given per RE in ``|s|^2`` units,
``RSRP = S / 256``, and SS-SINR is ``S / N``.

SSB path arithmetic
~~~~~~~~~~~~~~~~~~~

The mixer rounds its phase to 2^-9 turns and its sine and cosine to 1/512,
which leaves an error about 49 dB below the signal, and rounds its output to
an integer in ingress units, half to even. Each half-band stage rounds its
output to an integer in ingress units, half to even. The shared stages form
their taps as sums of signed powers of two with 6 fraction bits and add a
constant that cancels the mean of the truncation. The capture buffer keeps
``s / 4`` rounded half to even in 10-bit I and Q, and the FFT transforms
those words.

Every value from the mixer to the SSB stream has the headroom that a
full-scale ingress pair needs, so that the ingress output is the only place
where an SSB value can be clipped before the capture buffer. A rotation
raises one part of a sample by up to ``sqrt(2)``, and a filter output by up
to the absolute sum of the coefficients that weigh the mixer output into it.
For parts of at most 2048 this gives the largest values below.

.. list-table::
   :header-rows: 1

   * - Value
     - Absolute sum of weights
     - Largest part (ingress units)
     - Width of I and Q (bits)
   * - Mixer output
     - ``sqrt(2)`` (table values 724 / 512)
     - 2,897
     - 13
   * - HB1 output
     - 1.180
     - 3,427
     - 13
   * - HB2 output
     - 1.917
     - 5,567
     - 14
   * - HB3 output
     - 1.964
     - 5,705
     - 14
   * - HB4 output
     - 1.965
     - 5,708
     - 14

The absolute sums are those of the cascade from the mixer output (``h1``,
``h1 * h[2]``, and so on), which are smaller than the products of the
stages' own sums. The values include the rounding of the earlier stages,
which adds less than 4 ingress units.
The capture buffer's 10-bit words hold the SSB stream from -2,050 to 2,045
ingress units in each part and saturate outside. A full-scale tone inside
the SSB's band can reach about 2,945 there (a pair of magnitude 2,896 times
the passband gain of at most 1.017), so the capture buffer can clip a signal that the ingress
output has not clipped. The PSS correlator's 8-bit input (`Cell search`_)
holds up to 1,022 ingress units and saturates above, which affects only the
metric of a search.

Cell search
~~~~~~~~~~~

You start a search by writing SEARCH.START. It looks for SSBs of SSB_CFG's
spacing during the next SEARCH_LEN sample pairs, whether or not the grid runs.
Connected-mode measurement pauses during a search. SEARCH.START reads 1 until
the search has ended, its last candidate has been detected and the results
are in the PEAK registers, and SEARCH_DONE is then set.

The correlator forms, for each PSS-rate sample ``t`` and each N_ID2 ``m``,
four segment sums per antenna over the 128 samples from ``t``,
``S_ams(t) = sum over i < 32 of r_a[t + 32s + i] conj(p_m[32s + i])``, with
``p_m`` the block's 4-bit replica of PSS ``m``, and from them the normalized
metric

``M_m(t) = 4 sum over a, s of |S_ams(t)|^2 / (E(t) P_m)``,

with ``E(t)`` the energy of both antennas' 128 samples from ``t`` and ``P_m``
the replica's energy. ``M`` is 1 for a clean PSS and about 1/32 for noise. A
sample is a peak when its metric exceeds THRESH / 2^16 and is the largest of
its hypothesis within SPACING PSS-rate samples on either side. The block keeps
the four best peaks of the window, ranked by ``M``. Every sample of the window
is tested. A peak keeps its detection results when a better peak moves it
to a lower-ranked PEAK register, and loses them only when it drops out of the
four.

The frequency offset of a peak comes from the phase of
``sum over a, s < 3 of S_a,m,s+1 conj(S_ams)``, which spans 32 PSS-rate
samples, so it is unambiguous to plus or minus 30 kHz for a 15 kHz SSB (60 kHz
for 30 kHz) and an offset near half a subcarrier is measured directly.

Each peak that passes the threshold is offered to detection. If detection is
idle, it starts on the peak. If it is busy and the new peak has a larger
metric while the new peak's PSS is still in the capture buffer, the new peak
replaces the candidate and detection restarts from it. Detection demodulates
the candidate's PSS, SSS and PBCH symbols with its frequency offset removed,
correlates the SSS coherently with every N_ID1 using the PSS as the channel
reference, and declares the cell detected when the best normalized SSS
correlation ``(13/16) |sum z_k d(k)| / sum |z_k|``, with
``z_k = sum over a of Y_a,SSS[k] conj(Y_a,PSS[k] d_PSS(k))``, exceeds
DET_THRESH / 2^16. The magnitude makes the test independent of the phase that
a residual frequency offset puts between the PSS and the SSS, and the weight
13/16 keeps the rate of false detections on noise close to that of the real
part. The magnitudes may be approximated to within 3 %. It then tests the 8 PBCH-DMRS hypotheses ``i`` (the
``i_SSB`` bits of TS 38.211 section 7.4.1.4.1) coherently against the SSS
channel and takes the best. With L8 clear, the SSB index is ``i mod 4`` and the
half-frame bit is ``i / 4``. With L8 set, the index is ``i``, the half-frame
bit reads 0 because it is not known, and HF_TIME is the start of the half
frame that holds the SSB. The frequency offset is then refined from the PBCH-DMRS phase
between SSB symbols 1 and 3, taken after the carrier-phase rotation of
`Carrier phase`_, and the timing from the phase slope of the PSS
and SSS channel across subcarriers. With a 15 kHz SSB the timing also takes
the phase slope of the PBCH-DMRS estimates of symbols 1 and 3 across all 240
subcarriers, whose wider band follows the power-weighted mean delay of
closely spaced paths better.

When the refined offset differs from the candidate's offset by 1/64 of a
subcarrier or more, the block transforms the SSS symbol again with the
refined offset and takes SS-RSRP and SS-SINR from that transform. Another
cell's symbol over the PSS can pull the PSS estimate that far off. The second
transform lengthens the detection of that candidate.

A candidate is not detected when its PSS or SSS symbol, or both of SSB
symbols 1 and 3, are overwritten in the capture buffer before the FFT takes
them. If only one of symbols 1 and 3 is lost, the peak is detected from the
other one, and its FFO is the PSS estimate without the refinement, to which
the FFO bound of `Result bounds`_ does not apply.

A peak that is not a cell's PSS (a noise peak or a sidelobe of another cell's
SSB, for example) can pass the SSS test as well. It is then declared detected
with an N_ID that belongs to no cell. The bounds of `Result bounds`_ hold for
the peaks of cells.

.. list-table::
   :header-rows: 1

   * - Result (PEAKn registers)
     - Definition
   * - TIME
     - Sample time of the first useful sample of the peak's PSS, at the
       PSS rate's resolution
   * - CELL
     - N_ID2 always. N_ID (``3 N_ID1 + N_ID2``), SSB index and half-frame
       bit once detected
   * - HF_TIME
     - Sample time of the first sample of the SSB's half frame, within
       plus or minus 2 samples of the arrival through the channel's
       power-weighted mean delay, once detected
   * - FFO
     - Frequency offset in NCO_FREQ units. Adding it to NCO_FREQ removes the
       offset
   * - RSRP, SINR
     - SS-RSRP and SS-SINR of the candidate's SSB, once detected
   * - METRIC
     - ``M`` of the peak

The symbol times of an SSB follow TS 38.213 section 4.1: with the half frame
starting at ``T``, the first symbol of SSB ``i`` starts at symbol ``2, 8`` plus
``14 j`` (case A and C) or ``4, 8, 16, 20`` plus ``28 j`` (case B) of the SSB
spacing, counting the long CP of the first symbol of every half subframe.

Connected mode
~~~~~~~~~~~~~~

With the grid running and SSB_SERV.EN set, the serving cell's SSB index INDEX
is measured in its occasions: half frame HF of the frames whose number is a
multiple of PERIOD / 10 ms, or every half frame when PERIOD is 5 ms. The
serving cell is the cell of the grid, so its half frame starts at the grid's
slot boundary of slot ``5 HF 2^MU`` of that frame (``MU`` the carrier's).
Neighbour ``j`` (NBRj_CELL.EN) has its PSS NBRj_OFFSET sample pairs after the
serving cell's, within plus or minus 1024.

Per occasion the serving cell's four symbols are taken first. Its results are
its SS-RSRP and SS-SINR, a phase and timing reference for tracking and, with a
job that asks for it, its PBCH. Each neighbour's PSS and SSS are taken in
rotation, as many as the FFT's SSB capacity allows, and give its SS-RSRP and
SS-SINR. On every SHAREth occasion (SSB_SHARE, 0 for never) the next
neighbour in rotation is taken ahead of the serving cell. A cell whose symbols
were overwritten in the capture buffer before they were taken is reported
skipped for that occasion. Each result goes to the MEAS registers of its cell
with the sample time of its PSS, and sets SSB_MEAS, or SSB_SKIPPED when
skipped. With SHARE not 0, every enabled neighbour is measured at least once
in any ``4 SHARE`` consecutive occasions, and the serving cell is skipped only
on an occasion that gives a neighbour priority.

The FFT takes SSB symbols between the main symbols it transforms during the
occasion: up to two per data symbol at 15 kHz, one at 30 kHz, and as many as
needed while it transforms none. A job without a PDSCH part and without a
CORESET, such as one for PBCH alone, gives the FFT no main symbol.

PBCH output
~~~~~~~~~~~

A job with JOB_FLAGS.PBCH set sends the PBCH of the serving cell's occasion
whose PSS lies in the job's slot, as three packets of kind 2, one per SSB
symbol 1, 2 and 3. The PBCH REs are those of TS 38.211 section 7.4.3.1 without
the PBCH DMRS (``k mod 4 = N_ID mod 4``). An RE's estimate ``h`` is the mean of
the LS estimates at the three PBCH-DMRS REs of its RB in its symbol, and the
packet's noise variance is ``3/2`` times the mean of the squared differences
between those LS estimates and their RB's mean, over the symbol and both
antennas.

The common exponent ``E`` of an occasion's PBCH packets is set from the
serving cell's own SSB power, so that its REs keep their precision when
other cells are stronger. With ``R`` the value of MEAS0_RSRP before the
occasion, as an unsigned integer, and ``p`` the position of its highest set
bit,

``E = floor(p / 2) - 6``, limited to 3 to 15,

which places the serving cell's RMS per RE (``sqrt(R)`` in ``Y`` units)
between 64 and 128 in the units of ``y`` and ``h``. Their parts are
multiples of 4 and saturate at -2048 and 2044, 24 dB above that RMS. When
MEAS0_STATUS.VALID is clear or ``R`` is 0 before the occasion (the first
occasion after SSB_SERV.EN is set or after a reset), the block chooses ``E``
from the total power of the serving cell's SSB window, and only the bounds
of `Result bounds`_ apply to it.

A packet waits in the SSB path's store until the control stream takes it. If
the next PBCH symbol is ready before the previous packet has been sent, or the
serving cell is skipped, the rest of the occasion's PBCH is dropped: an open
packet ends with one abort beat, the remaining packets are not sent, and
PBCH_DROP is set. A job whose slot holds no occasion, or whose PBCH was
dropped, has finished its PBCH output.

Result bounds
~~~~~~~~~~~~~

The SSB path's measurements are estimates from one occasion, so they are
held to bounds rather than to exact values. The bounds below follow from the
definitions of `SSB transform`_ and from the block's rounding.

The block rounds every SSB value several times between the ingress output and
the statistics, and each rounding leaves a noise on every SSB RE that the
definitions do not contain. The table gives each one in ``Y`` units squared
per RE at the smallest reference exponent ``r = 0`` (see below), for a 15 kHz
SSB and, in parentheses where it differs, for 30 kHz. One FFT unit is 4 ``Y``
units.

.. list-table::
   :header-rows: 1

   * - Rounding
     - Step
     - Noise per RE
   * - Mixer output
     - 1 ingress unit at 30.72 Msps
     - 5 (11)
   * - HB1 output
     - 1 ingress unit at 15.36 Msps
     - 11 (21)
   * - HB2 output of a 15 kHz SSB
     - 1 ingress unit at 7.68 Msps
     - 21
   * - Output of the last stage (HB3, or HB2 at 30 kHz)
     - 1 ingress unit
     - 43
   * - Capture buffer
     - 4 ingress units
     - 768
   * - FFT readout
     - 1 FFT unit
     - 3
   * - Phase removal, on a turned symbol
     - 2 FFT units
     - 11
   * - Input stage of SSB detection
     - 8 FFT units
     - 192 (176 on a symbol that is not turned)
   * - Copy of an SSB job in a search
     - 2 ingress units
     - 171

Every rounding ahead of the capture buffer adds white noise with a mean
square of 1/12 per part. The 256-point transform sums it over 256 samples,
and of a rounding at ``M`` times the rate of the SSB stream only the share
``1 / M`` in the SSB's band remains, which gives ``256 / (6 M)`` per RE. The
stream that reaches the capture buffer is already an integer, so the
capture's error in each part is 0, 1 or -1 unit, or 2 units on a tie, with a
mean square of 3/2 (``256 * 2 * 3/2 = 768``). At ``r = 0`` the input stage
likewise rounds words that are integers, or even numbers after the phase
removal, to multiples of 8, which leaves 5.5 or 6 FFT units squared per part
rather than the 16/3 of a continuous error. SSB detection turns every symbol
of a search, and in connected mode a symbol whose window starts ahead of its
useful part or whose mixer phase differs from symbol 0's by other than whole
turns, and halves the turned words. Only a search rotates the capture
samples in its copy, and a connected-mode copy is exact.

The transform spreads the roundings ahead of it evenly over the subcarriers.
At ``r = 0`` the capture's noise alone has an RMS of about 0.6 of the input
stage's step, so that stage's errors are not correlated between subcarriers
either, and the SS-SINR's noise estimate counts all of these noises as it
counts receiver noise. In connected mode they add up to 1,030 to 1,055 at
``r = 0``, and to about 1,160 when the FFT returns a turned symbol one
exponent above ``r``, because the halved words' step is then 4 FFT units
and half of the input stage's roundings are ties. The input stage's step is
``2^(r+3)`` FFT units, so its noise grows fourfold with every step of ``r``.
The bounds take

``Q = 1,100 + 190 (4^r - 1)`` in ``Y`` units squared,

and 171 more in a search.

The reference exponent ``r`` of the serving cell is ``E - 3``, with ``E`` the
PBCH exponent that `PBCH output`_ derives from MEAS0_RSRP at the start of
the occasion, so ``r`` is 0 while the last reported SS-RSRP is below 4,096.
While MEAS0 holds no result, ``r`` is the exponent at which the FFT returns
antenna 0 of the cell's PSS symbol. For a neighbour it is that of the cell's
SSS symbol, and for a search candidate the smaller of the two. The FFT
returns a symbol at exponent 0 unless a part of its 256-point transform
reaches 2,048 ``Y`` units, and never above ``log2(M / 1024)`` for a largest
part ``M``. From ``r = 3`` on, a channel that is smooth across subcarriers
at a high SNR leaves the input stage's errors correlated between
neighbouring subcarriers, and the noise estimate counts only part of them.

The block's other roundings (the mixer's sine table, the FFT's stages and
twiddles, and the phase removal's table) scale with the signal in the
window. So does the part of the cell's next symbol that the half-band chain
spreads into the window's last samples, which the noise estimate counts and
the definition does not. Together they come to about 0.0002 of ``S`` (37 dB
below it), and the bounds count them as ``S / 5,000``.

In the bounds, ``S`` is the definition's signal power per RE and ``N`` the
definition's noise and interference power per RE plus ``Q`` and
``S / 5,000``, both divided by 256. ``S`` is therefore the SS-RSRP, ``N`` is
the definition's value plus ``Q / 256`` (4.3 at ``r = 0`` in connected mode)
and ``S / 5,000``, and ``rho = S / N`` is the SS-SINR that the bounds use.
``f`` is the true frequency offset, and ``D`` is 8 for a 15 kHz SSB and 4
for 30 kHz. A signal power estimate that correlates the cell's SSS channel
across neighbouring subcarriers, over the 254 SSS REs of both antennas and
eight subcarrier lags, deviates from ``S`` by

``sigma_S = S sqrt(2 / (254 rho) + 1 / (4064 rho^2))``,

and a noise and interference estimate from the same REs deviates from ``N``
by 0.09 of ``N``. The signal estimate may take the magnitude of its
correlation to within 3 % below and 1 % above. The bounds hold for a cell
whose arrival lies within the window's first 4 decimated samples, through a
channel whose delay spread is within the CP.

Every bound is four deviations wide. The factor 0.89 covers the passband
loss of 0.5 dB with the magnitude's 3 %, and 1.01 the magnitude's 1 %.

.. list-table::
   :header-rows: 1

   * - Result
     - Bound
   * - RSRP (PEAKn, MEASc)
     - ``0.89 S - 4 sigma_S <= RSRP <= 1.01 (S + 4 sigma_S)``, plus one LSB
   * - SINR (PEAKn, MEASc)
     - ``(0.89 S - 4 sigma_S) / (1.36 N) <= SINR <= 1.01 (S + 4 sigma_S) / (0.64 N)``,
       plus one LSB, and within the register's range
   * - MEASc_TIME
     - Sample time of the first useful sample of the cell's PSS as the grid
       places it (the serving cell's nominal PSS, plus NBRj_OFFSET for
       neighbour ``j``), exactly
   * - FFO of a detected peak
     - ``|FFO - f| <= 4 sigma_f``, plus one NCO_FREQ LSB, with
       ``sigma_f = 1 / (2 pi T sqrt(64 rho))`` and ``T = 548 D / 30.72 MHz``,
       the time from SSB symbol 1 to symbol 3
   * - HF_TIME of a detected peak
     - Plus or minus 2 samples of the arrival (`Cell search`_)
   * - PBCH ``y``
     - ``|y - Y| <= 0.1 |Y| + 0.03 Y_rms + 2^(E+1) + 4 sqrt(Q) + 4 sqrt(2 D I / N)`` on
       subcarriers 8 to 231, with ``Y`` of the definition, ``Y_rms`` its RMS
       over the packet and ``I`` the power per RE, in ``Y`` units, of the
       other cells whose symbols end inside the window or less than ``D``
       samples before the useful part, after a common phase and the linear
       phase of a window offset of at most 1 sample, for the chain's
       alignment, are removed
   * - PBCH ``h``
     - The same bound against the definition's mean of three LS estimates,
       on RBs 1 to 18 of the SSB
   * - PBCH noise variance
     - At least 0.7 times the definition's value over RBs 1 to 18, times
       their share of the symbol's DMRS REs, less one LSB, or 32767 when
       that is smaller. No upper bound is given, because the response at
       subcarriers 0 to 7 and 232 to 239 is not specified

The relative term of ``y`` covers the passband loss, and the RMS term the
stopband and the FFT's rounding. The term ``4 sqrt(Q)`` is four deviations
of the rounding noise on one RE, with ``Q`` taken at ``r = 0`` (about 133 in
``Y`` units) whatever ``E`` is. The input stage's share grows with the
exponent, and so does ``2^(E+1)``, which is half of that stage's step. The
term does not shrink with the SSB's level, so it makes up most of the bound
of a weak SSB. At ``|Y| = 512`` and ``E = 3``, for example, the bound is
215, of which the other terms give 83. Under the
root of the last term, ``N`` is the window's length in ingress samples,
``256 D``. The block's window
starts up to ``D`` samples before the useful part, and taking back the ramp
of that advance is exact only for signals that continue over it. Another
cell's symbol that ends inside the window therefore differs from the
definition in about ``2 D`` of the ``N`` samples, which the last term of
``y`` covers. The edge RBs' estimates
use subcarriers outside the passband and are not bounded.

Carrier phase
-------------

NR restarts the carrier phase at the start of each symbol's useful part, so a
receiver that downconverts with a free-running oscillator sees every symbol
rotated by a phase that depends on the carrier frequency. The block keeps a
32-bit carrier phase ``theta`` that is 0 after the hardware reset and advances
by the active CARRIER_PHASE with every sample time, so with a constant word
``theta(t) = CARRIER_PHASE * t mod 2^32`` at sample time ``t``. It records
``theta`` at the first sample after each symbol's CP, and rotates the symbol's
REs by ``exp(+j 2 pi theta / 2^32)`` before equalization and before every DMRS
or SSB phase comparison. The soft reset keeps ``theta``, like the sample time.
With CARRIER_PHASE 0 nothing is rotated.

A slip moves the grid but not the symbol on the air, so the phase recorded at
a CP end is ``theta`` there less one CARRIER_PHASE for every late slip and plus
one for every early slip taken since the last reset. A new word takes effect
with the first pair that arrives after its copy at the subframe boundary, a
few sample times after the boundary's first sample, so records inside one slot
differ by exactly the word times their sample-time difference. Records keep the
upper 16 bits.

Tracking
--------

Tracking keeps the block locked once the grid runs. A frequency loop of
second order (frequency and drift) takes the CP correlation of every
transformed symbol, the phase between DMRS symbols of one job with the same
ports, and the PBCH-DMRS phase within one SSB of the serving cell. It never
compares a phase across jobs or slots. It adds its frequency TRK_FREQ to
NCO_FREQ at symbol boundaries, so the NCO phase stays continuous. A timing
loop takes the phase slope of the DMRS and serving SSB estimates across
subcarriers, keeps the sample-clock drift, issues slips of one sample as a
SLIP write would, and keeps the fractional remainder. Every symbol's residual
phase, timing and window timing are recorded, and each RE is rotated by the
difference between its symbol's record and its DMRS symbol's record (common
phase plus the subcarrier ramp of the window timing difference) before
equalization.

Without a DMRS or SSB reference the loops hold their frequency and drift.
After TRK_HOLD slots without one, TRACK_LOST is set and TRK_STATE.LOST reads
1 until a reference arrives. A timing error beyond TRK_TLIMIT sets
TIMING_UNLOCK, and slips continue at one per symbol.

**Measurements.** Each reference gives an angle in 2^-16 turns.

* CP correlation of a transformed symbol: the angle of the sum of
  ``r[n] conj(r[n+N])`` over both antennas and over the CP samples ``n`` from
  ``max(1, CP_l - w - S)`` to ``CP_l - w - 1``, with ``S`` 96 at 15 kHz and 48
  at 30 kHz, each part of ``r`` first rounded to 8 bits as
  ``round(x / 16)`` saturated to -128 and 127. The frequency error is
  ``e = -angle * 2^16 / N`` in NCO_FREQ units.
* DMRS phase between DMRS symbols ``p < d`` of one job: the angle of
  ``sum over c of S_d(c) conj(S_p(c))``, less the difference of the two
  symbols' phase records, wrapped to half a turn, times
  ``2^16 / ((d - p) T)`` with ``T`` 2192 (15 kHz) or 1096 (30 kHz) sample
  pairs, plus the residual ``rho`` when both records were written with
  PHASE_EN set. ``S_l(c)`` is the sum of the rotated pilots
  ``h'_l(k) = h_l(k) exp(-j 2 pi D_l (k - 6 NRB) / (256 N))`` of symbol
  ``l`` in carrier RBs ``8c`` to ``8c + 7``, formed for every antenna and
  layer and multiplied only with the same antenna and layer of the other
  symbol. ``k`` is the subcarrier at the middle of the pilot's CDM pair,
  and ``D_l = omega(l) - omega(f)`` is the window timing of symbol ``l``
  (see Records) less that of the job's first DMRS symbol ``f``, a 16-bit
  difference in 1/256 sample pairs. The rotation therefore turns every
  pilot of ``d`` against the pilot of ``p`` at the same subcarrier by the
  timing difference of their two windows, ``omega(d) - omega(p)``, which
  holds every slip that the grid took between the two windows and the drift
  steps of TRK_TDRIFT between them. A timing measurement that moves ``tau``
  between the two symbols does not enter it, because it corrects the
  estimate of where the signal lies and does not move a window. With the pilots so
  aligned the chunk product has the angle of the per-pilot sum
  ``sum h'_d conj(h'_p)`` to within its noise, whatever the channel's power
  across the band. What is left is a ramp of the drift that TRK_TDRIFT
  misses over the distance, under which the two sums can differ.
* PBCH-DMRS phase of SSB symbol 3 against symbol 1: the angle plus
  ``(CARRIER_PHASE - rho) dT / 2^16``, wrapped, times ``2^16 / dT``, plus
  ``rho``, with ``dT`` 4384 or 2192 sample pairs for a 15 or 30 kHz SSB.
* Slope of ``sum h(k) conj(h(k+D))`` over subcarriers ``D`` apart: the
  timing ``tau_m = -angle * N / D`` in 2^-16 sample pairs, ``N`` of the
  estimate's subcarrier spacing. ``D`` is 12 for the DMRS. For the SSB it is
  the lag of the SSB path's fine timing, 32 at 15 kHz and 16 at 30 kHz, so
  ``N / D`` is 64 at either spacing. A DMRS slope is compared with the timing
  record of its symbol, an SSB slope with the timing at the start of its
  slot.

**Loops.** The timing ``tau`` is the position of the grid against the signal,
positive when the grid is late, and TRK_TIME reads ``tau / 256``.

* A frequency error ``e`` adds ``e * 2^-KF_P`` to the loop frequency and
  ``e * 2^-KF_I`` to TRK_DRIFT when FREQ_EN is set. The residual ``rho``
  moves by ``2^-KF_P`` of the way toward ``e`` less the frequency step just
  taken. While TRK_STATE.LOCK is set, the shifts move weight from the CP
  correlation to the DMRS and SSB phases, which scatter far less. The error
  of a CP correlation then uses ``KF_P + KF_L`` and ``KF_I + KF_L`` in place
  of ``KF_P`` and ``KF_I`` in all three, and a DMRS or SSB phase uses
  ``KF_P - b`` and ``KF_I - b``, with ``b`` the smaller of KF_L and KF_P and
  ``KF_I - b`` no less than 0. LOCK is the value in the cycle in which the
  error is formed.
* A DMRS or SSB phase measurement sets LOCK when its error ``e`` lies from
  ``-2^k`` to ``2^k - 1`` with ``k = LOCK_TH + 8`` and, when KF_L is not 0,
  TRK_DRIFT in the same cycle lies from ``-2^(k-5)`` to ``2^(k-5) - 1``. It
  clears LOCK otherwise. The first slot start that makes HOLD read 1 clears
  it, and so do both resets. With KF_L 0 the lock has no effect on the loop
  and the drift is not compared. The drift condition keeps the locked gains
  off while TRK_DRIFT still holds what a pull-in or a step has put into it.
  At the unlocked gains the CP correlation takes that drift out within about
  a slot, while the locked gains would take several slots over it and
  meanwhile hold the frequency off by about the drift of one slot.
* At every symbol end of a running grid TRK_FREQ takes the loop frequency,
  TRK_DRIFT is then added to the loop frequency when FREQ_EN is set, and the
  NCO uses NCO_FREQ plus TRK_FREQ from the next pair on. A drift step
  therefore reaches the NCO one symbol after it is added.
* A timing error ``d`` (the measured timing less its reference) adds
  ``d * 2^-KT_P`` to ``tau``, and ``d`` clipped to plus or minus TRK_TLIMIT
  times ``2^-KT_I`` to TRK_TDRIFT when TIME_EN is set.
* At every symbol end of a running grid with TIME_EN set, TRK_TDRIFT is added
  to ``tau``, and when no slip is pending and ``tau`` is more than three
  quarters of a sample pair off, one slip toward zero is requested. Every slip
  taken by the grid, from tracking or from SLIP, moves ``tau`` by one sample
  pair, and a grid start clears ``tau``.
* The window timing ``omega``, in 2^-16 sample pairs, follows the windows
  alone. Every slip taken by the grid moves it by one sample pair like
  ``tau``, later for a late slip, and at every symbol end of a running grid
  with TIME_EN set it adds TRK_TDRIFT, in the same cycle as ``tau``. It
  takes no timing error ``d``. A grid start and both resets clear it.

**Records.** At the CP end of every symbol of a slot with a job, the record of
the job's context and that symbol is written: the phase
``Phi - theta'``, the timing ``tau / 256`` saturated to 16 bits and the
window timing ``omega / 256`` rounded down and kept modulo 2^16, where
``theta'`` is the recorded carrier phase and ``Phi`` accumulates ``rho`` once
per pair (0 while PHASE_EN is clear), both in 2^-16 turns. Slips are taken
at a symbol start, so the window timing in the record of a symbol is that of
the window from which its samples were collected. Two window timings of one
slot differ by 256 times the net slips taken between their CP ends (late
slips positive) plus the TRK_TDRIFT steps added at the symbol ends between
them, over 256, to within the rounding of each record. The window timing is
not readable at the ports. The equalizer
rotates an RE of symbol ``l`` using DMRS symbol ``d`` by
``exp(-j 2 pi ((P(l) - P(d)) / 2^16 + (R(l) - R(d)) (k - 6 NRB) / (256 N)))``
with ``P`` the phase record and ``R`` the window timing of the record.
``R(l) - R(d)`` is taken modulo 2^16 as a two's complement number from
-32768 to 32767. The ramp therefore holds the slips and TRK_TDRIFT steps
between the two windows, and a timing error that moved ``tau`` between the
two CP ends does not turn the RE. A record not written since the last reset
reads as zero.

**Accuracy.** The CP correlation sets the noise of the frequency loop. One
CP measurement scatters by about ``sigma_1 = 1 / (2 pi sqrt(2 S rho))`` of a
subcarrier spacing RMS, with ``rho`` the SNR per sample pair, which is the
SNR per subcarrier times the fraction of the N subcarriers that the carrier
fills. With a transformed symbol in every symbol, the loop frequency
scatters by about 0.31 ``sigma_1`` with KF_P 3 and KF_I 8, and by 0.50
``sigma_1`` with KF_P 2 and KF_I 6. While LOCK is set, KF_L lowers this by
about ``2^(-KF_L/2)`` or more, down to the far smaller noise of the DMRS
phase. At 30 kHz with 24 RB and 25 dB SNR, ``sigma_1`` is about 52 Hz and
the loop scatters by about 17 Hz RMS with KF_P 3 and KF_I 8, and by about
4 Hz with KF_L 3 as well. These figures are calculated, as RMS over
channels, with a symbol-level model of the loop. In a slot whose channel
fades over much of the carrier the CP measurement and the loop scatter two
to three times as much.

The window timing holds the sample-clock drift only through TRK_TDRIFT, so
a data symbol ``n`` symbols from its DMRS symbol keeps a timing ramp of
``n`` times the error of TRK_TDRIFT. After a pull-in or a grid error of
several samples that error rings for several slots, because the timing
loop is of second order.

**Settings.** For tracking the recommended settings are FREQ_EN and
PHASE_EN set, KF_P 3, KF_I 8, KF_L 2 and LOCK_TH 6, which is a lock
threshold of 117 Hz and a drift limit of 512 NCO_FREQ units (3.7 Hz) per
symbol, at either subcarrier spacing. Pull in with KF_P 2, KF_I 6 and KF_L
0 at LOCK_TH 6, and change to the tracking settings once LOCK reads 1. At
KF_P 3 and KF_I 8 a pull-in of a few kilohertz charges TRK_DRIFT so far that
the error can stay above the lock threshold for several slots. After the
change the next DMRS or SSB phase also compares TRK_DRIFT, and keeps LOCK
only once the drift has settled. A step of the received carrier's offset is
followed by the unlocked gains once a DMRS or SSB phase has cleared LOCK.

The frequency error, NCO_FREQ plus TRK_FREQ against the offset of the
received carrier, stays within 0.8 % of the subcarrier spacing (240 Hz at
30 kHz, 120 Hz at 15 kHz) in every symbol that ends while LOCK reads 1,
under these conditions:

* FREQ_EN is set and LOCK_TH is 6 or less (a lock threshold of 117 Hz or
  less), with KF_P 2 and KF_I 6 and KF_L 0, or with KF_P 3 and KF_I 8 and
  KF_L 0 to 3.
* Every slot has a job with two DMRS symbols, or every second slot has one
  and the other slots a job with one.
* Fifteen times the loop's RMS from the paragraph above lies within the
  bound, which is five RMS in a slot that fades to three times the typical
  scatter. With KF_P 3, KF_I 8 and KF_L 0 this asks ``sigma_1`` of at most
  0.0017 of the spacing, that is ``rho`` of 89 at 30 kHz and 45 at 15 kHz
  (25 dB SNR per subcarrier for 24 RB at either spacing). Each step of KF_L
  halves the ``rho`` needed, so KF_L 2 asks 19 dB for 24 RB. KF_P 2 and
  KF_I 6 ask 4 dB more than KF_P 3 and KF_I 8 at the same KF_L.
* At least 14 symbols have ended since the last change of KF_P, KF_I or
  KF_L.
* The offset of the received carrier has not changed since the start of
  the earlier of the two symbols compared by the DMRS or SSB phase
  measurement that last set LOCK. A step of the offset leaves LOCK set
  until a later measurement clears it, and the bound does not apply in
  between.

At 30 kHz with 24 RB and 25 dB SNR, KF_P 3, KF_I 8 and KF_L 2, the loop
scatters by about 7 Hz RMS, and fifteen times that, about 110 Hz, lies
well within 240 Hz.

The bound is set by the inter-carrier interference of a residual offset. An
offset of a fraction ``eps`` of the spacing leaks about ``(pi eps)^2 / 3`` of
every subcarrier's power into the others, which at 0.8 % is -36.8 dB. Against
the noise at 20 dB SNR, the point of the post-equalization SINR target, that
costs 0.09 dB, a fifth of the 0.5 dB that the target allows against the
real-valued reference receiver. The
common phase that the same error turns between a data symbol and its DMRS
symbol is not part of this bound. The equalizer removes it through the
records as far as ``rho`` follows the error.

**Hold-over.** Slot starts are counted from the last DMRS or SSB measurement.
TRK_STATE.HOLD reads 1 while the count is 2 or more, and LOST is set with
TRACK_LOST when it reaches TRK_HOLD + 1. A reference clears both. UNLOCK
reads 1 while ``|TRK_TIME|`` exceeds TRK_TLIMIT, and TIMING_UNLOCK is set as
it rises. The soft reset clears the loops, their results, the state and the
records.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Function
   * - 0x300
     - TRK_CTRL
     - RW
     - FREQ_EN (0), TIME_EN (1), PHASE_EN (2), frequency loop shifts KF_P
       (11:8) and KF_I (15:12), timing loop shifts KT_P (19:16) and KT_I
       (23:20), lock shift KF_L (27:24) and lock threshold
       LOCK_TH (31:28). Reset value: shifts 4, 8, 4 and 8, KF_L and LOCK_TH
       0, enables 0
   * - 0x304
     - TRK_HOLD
     - RW
     - Hold-over limit (15:0) in slots. Reset value 20
   * - 0x308
     - TRK_TLIMIT
     - RW
     - Timing error limit (15:0) in 1/256 sample pairs. Reset value 1024
   * - 0x310
     - TRK_FREQ
     - RO
     - Frequency loop output in NCO_FREQ units, two's complement
   * - 0x314
     - TRK_DRIFT
     - RO
     - Frequency drift in NCO_FREQ units per symbol, two's complement
   * - 0x318
     - TRK_TIME
     - RO
     - Timing error in 1/256 sample pairs, two's complement
   * - 0x31C
     - TRK_TDRIFT
     - RO
     - Sample-clock drift in 2^-16 sample pairs per symbol, two's complement
   * - 0x320
     - TRK_STATE
     - RO
     - LOCK (0), HOLD (1), LOST (2), UNLOCK (3), slips issued by tracking
       (31:16, wrapping)

Registers
---------

All registers are 32 bits wide at word addresses. A read of an unmapped address
and a write to an unmapped address or to a read-only register complete with
PSLVERR and change nothing. A refused write to CTRL changes none of its bits.
On write-only registers a byte whose strobe is clear is written as zero. Write-only registers read as zero. Fields not listed
read as zero and ignore writes. Every register resets to zero except where the
table says otherwise, and the active bank resets to the values of the
programmed bank.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Function
   * - 0x000
     - ID
     - RO
     - 0x52464C31
   * - 0x004
     - CTRL
     - RW1S
     - SOFT_RESET (bit 0), COMMIT (bit 1), GRID_START (bit 2). Writing 1 starts
       the action. Each bit reads 1 until its action is complete. Writing 0 has
       no effect.
   * - 0x008
     - STATE
     - RO
     - GRID_RUN (0), GRID_ARMED (1), job FIFO level (4:2), status FIFO level
       (7:5), context busy (9:8), CARRIER_PEND (10)
   * - 0x00C
     - EVENTS
     - W1C
     - Sticky events, see `Events`_
   * - 0x010
     - IRQ_MASK
     - RW
     - Events that drive ``irq``
   * - 0x014
     - SAMPLE_TIME
     - RO
     - Sample-time counter
   * - 0x018
     - SLOT_TIME
     - RO
     - Sample time of the current slot's first sample
   * - 0x01C
     - POSITION
     - RO
     - Slot (4:0), symbol (11:8), frame (25:16)
   * - 0x020
     - INPUT_DROPS
     - RO
     - Dropped input pairs, wrapping
   * - 0x040
     - CARRIER
     - RW, banked
     - MU (0), NRB (14:8), CRB0 (27:16). Reset value: NRB 106
   * - 0x044
     - WINDOW
     - RW, banked
     - W (6:0), window advance into the CP, 0 to 64. Reset value 16
   * - 0x048
     - CARRIER_PHASE
     - RW, banked
     - Carrier frequency divided by 30.72 MHz, in turns per sample pair times
       2^32, see `Carrier phase`_
   * - 0x050
     - GRID_TIME
     - RW
     - Sample time at which the grid starts
   * - 0x054
     - GRID_POS
     - RW
     - Slot (4:0), frame (25:16) of the slot that starts at GRID_TIME
   * - 0x058
     - SLIP
     - W, RO
     - Write LATE (bit 0) or EARLY (bit 1). Reads the pending count (3:0), two's
       complement
   * - 0x060
     - CARRIER_ACT
     - RO
     - Active CARRIER
   * - 0x064
     - WINDOW_ACT
     - RO
     - Active WINDOW
   * - 0x068
     - CARRIER_PHASE_ACT
     - RO
     - Active CARRIER_PHASE
   * - 0x080
     - ING_CTRL
     - RW
     - DC_SHIFT (3:0), DC_FREEZE (4), GAIN (10:8), PWR_LOG2 (20:16). Reset
       value: DC_SHIFT 10, GAIN 4, PWR_LOG2 12
   * - 0x084
     - NCO_FREQ
     - RW
     - Phase increment per pair, two's complement
   * - 0x088, 0x08C
     - DC_EST0, DC_EST1
     - RO
     - DC estimate, I (15:0) and Q (31:16)
   * - 0x090, 0x094
     - PWR0, PWR1
     - RO
     - Mean power of the last window
   * - 0x098
     - CLIP
     - RO
     - Clipped pairs of the last window, antenna 0 (15:0) and 1 (31:16),
       saturating
   * - 0x0A0
     - WCOEF_ADDR
     - RW
     - Coefficient address (9:0), 0 to 767. A write above 767 is refused
       with PSLVERR
   * - 0x0A4
     - WCOEF_DATA
     - RW
     - A write stores the coefficient (11:0) at WCOEF_ADDR and increments it.
       A read returns the coefficient at WCOEF_ADDR, sign-extended, with wait
       states
   * - 0x0C0
     - JOB_PUSH
     - W
     - Push the staged descriptor
   * - 0x0C4
     - ATTACH
     - W
     - Attach the window's PDSCH part to the job with tag (7:0)
   * - 0x0C8
     - STATUS
     - RO
     - Oldest status entry: tag (7:0), code (11:8), valid (31)
   * - 0x0CC
     - STATUS_BEATS
     - RO
     - Beat counts of the oldest entry: data stream (15:0), control stream
       (31:16)
   * - 0x0D0
     - STATUS_POP
     - W
     - Remove the oldest entry. No effect when the FIFO is empty
   * - 0x100
     - JOB_TARGET
     - RW
     - Tag (7:0), slot (12:8), frame (25:16)
   * - 0x104
     - JOB_FLAGS
     - RW
     - PDSCH (0), PENDING (1), PBCH (2), PDCCH0 (3), PDCCH1 (4)
   * - 0x108
     - JOB_SSB
     - RW
     - Rectangle: RB0 (6:0), NRB (14:8), symbol mask (29:16)
   * - 0x10C, 0x110
     - JOB_CORESET0, JOB_CORESET1
     - RW
     - Rectangle: RB0 (6:0), NRB (14:8), symbol mask (29:16)
   * - 0x114, 0x118
     - JOB_CS0_PDCCH, JOB_CS1_PDCCH
     - RW
     - PDCCH of CORESET 0 and 1: N_ID (15:0), BUNDLE (17:16, REG bundle width
       of 1, 2, 3 or 6 RBs for 0 to 3), GRAN (20, 0 for the REG bundle, 1 for
       all contiguous RBs)
   * - 0x120 to 0x12C
     - PD_ALLOC0 to PD_ALLOC3
     - RW
     - RB bitmap, RB ``r`` in bit ``r mod 32`` of word ``r / 32``, RBs 0 to 105
   * - 0x130
     - PD_SYMBOLS
     - RW
     - PDSCH symbol mask (13:0), DMRS symbol mask (29:16)
   * - 0x134
     - PD_DMRS
     - RW
     - TYPE (0, 0 for type 1), LAYERS (1, 0 for one layer), PORT0 (6:4),
       PORT1 (10:8), CDM (13:12, groups without data), NSCID (16), PRG (21:20,
       0 for 2 RB, 1 for 4 RB, 2 for wideband), RBG (28:24)
   * - 0x138
     - PD_NID
     - RW
     - N_ID (15:0)
   * - 0x13C
     - PD_WIENER
     - RW
     - Interior set (2:0), left edge set (6:4), right edge set (10:8)
   * - 0x140, 0x144
     - PD_RM0, PD_RM1
     - RW
     - Rate-matching rectangles: RB0 (6:0), NRB (14:8), symbol mask (29:16)
   * - 0x160 to 0x184
     - ATT_ALLOC0 to ATT_RM1
     - RW
     - Attach window, the layout of 0x120 to 0x144
   * - 0x1C0 to 0x1DC
     - NBIAS0 to NBIAS7
     - RW
     - Noise bias (15:0) of coefficient set 0 to 7, unsigned, 12 fractional
       bits. Reset value 0x1000
   * - 0x200
     - SSB_CFG
     - RW
     - MU (0), CASE (2:1, 0 A, 1 B, 2 C), L8 (3), SHIFT (31:16, two's
       complement, 7.5 kHz steps)
   * - 0x204
     - SEARCH
     - RW1S
     - START (0) starts a search and reads 1 until it has ended
   * - 0x208
     - SEARCH_LEN
     - RW
     - Search window (23:0) in sample pairs. Reset value 61440 (2 ms)
   * - 0x20C
     - SEARCH_THRESH
     - RW
     - THRESH (15:0), PSS metric threshold, 16 fractional bits. SPACING
       (23:16), PSS-rate samples. Reset value: THRESH 0x1800, SPACING 16
   * - 0x210
     - SEARCH_DET
     - RW
     - DET_THRESH (15:0), SSS correlation threshold, 16 fractional bits.
       Reset value 0x4000
   * - 0x214
     - SSB_SERV
     - RW
     - N_ID (9:0), INDEX (18:16), HF (19), PERIOD (22:20, 0 to 5 for 5, 10,
       20, 40, 80 and 160 ms), EN (31)
   * - 0x218
     - SSB_SHARE
     - RW
     - SHARE (3:0), neighbour priority on every SHAREth occasion, 0 for never
   * - 0x220, 0x228, 0x230, 0x238
     - NBR0_CELL to NBR3_CELL
     - RW
     - N_ID (9:0), EN (31)
   * - 0x224, 0x22C, 0x234, 0x23C
     - NBR0_OFFSET to NBR3_OFFSET
     - RW
     - PSS offset from the serving cell's (15:0), two's complement sample
       pairs, plus or minus 1024
   * - 0x240 + 0x20 n
     - PEAKn_TIME
     - RO
     - Search result ``n`` (0 best to 3), see `Cell search`_: PSS sample time
   * - 0x244 + 0x20 n
     - PEAKn_CELL
     - RO
     - N_ID2 (1:0), SSB index (6:4), half-frame bit (7), N_ID (25:16), VALID
       (30, a peak is present), DETECTED (31)
   * - 0x248 + 0x20 n
     - PEAKn_HF_TIME
     - RO
     - Half-frame start sample time, once detected
   * - 0x24C + 0x20 n
     - PEAKn_FFO
     - RO
     - Frequency offset in NCO_FREQ units, two's complement
   * - 0x250 + 0x20 n
     - PEAKn_RSRP
     - RO
     - SS-RSRP, unsigned, 8 fractional bits, saturated
   * - 0x254 + 0x20 n
     - PEAKn_SINR
     - RO
     - SS-SINR (15:0), unsigned linear ratio, 6 fractional bits, saturated
   * - 0x258 + 0x20 n
     - PEAKn_METRIC
     - RO
     - PSS metric ``M`` (15:0), 16 fractional bits, saturated
   * - 0x300 to 0x33C
     - tracking registers
     - 
     - See `Tracking`_. The words of the range that its table does not list
       (0x30C and 0x324 to 0x33C) are unmapped and complete with PSLVERR
   * - 0x400 + 0x10 c
     - MEASc_TIME
     - RO
     - Cell ``c`` (0 serving, 1 to 4 neighbours 0 to 3): sample time of the
       first useful sample of the PSS of the last result
   * - 0x404 + 0x10 c
     - MEASc_RSRP
     - RO
     - SS-RSRP, format of PEAKn_RSRP
   * - 0x408 + 0x10 c
     - MEASc_SINR
     - RO
     - SS-SINR, format of PEAKn_SINR
   * - 0x40C + 0x10 c
     - MEASc_STATUS
     - RO
     - Results posted (15:0, wrapping), SKIPPED (16, the last occasion was
       skipped), VALID (31)

Writes to CARRIER with NRB 0 or above the largest carrier of its numerology, and
to WINDOW above 64, are refused with PSLVERR.

Banked registers
~~~~~~~~~~~~~~~~

CARRIER, CARRIER_PHASE and WINDOW are written to a programmed bank. Setting
CTRL.COMMIT copies WINDOW to the active bank at the first slot boundary after
the commit, and CARRIER and CARRIER_PHASE at the first subframe boundary (1 ms)
after it. The copy takes the programmed values of the last cycle in which
POSITION reads the previous slot, and the active registers change together
with POSITION. A write to the programmed bank that completes in that cycle or
later is left for the next COMMIT. The grid, the active registers and the
checks of the jobs at that boundary therefore always use one value.
STATE.CARRIER_PEND is high while the CARRIER copy waits, and CTRL.COMMIT reads
1 until every copy is done. While the grid is not running, COMMIT copies the
whole bank at once. A started job keeps its own copy of CARRIER, so a change
never alters a job in flight. After a numerology change the slot number
restarts at ``subframe * 2^MU``.

Events
~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
     - Set when
   * - 0
     - INPUT_OVERRUN
     - an input pair is dropped
   * - 1
     - REBUF_OVERRUN
     - a symbol is dropped because no RE-buffer slot, or no FFT memory at a
       numerology change, was free in time, and its job is aborted
   * - 2
     - JOB_LATE
     - a job is dropped as late
   * - 3
     - PUSH_REFUSED
     - JOB_PUSH finds the FIFO full
   * - 4
     - NO_CONTEXT
     - a job is dropped for want of a context
   * - 5
     - INVALID_DESC
     - JOB_PUSH is refused for an invalid descriptor
   * - 6
     - ATTACH_REFUSED
     - ATTACH is refused
   * - 7
     - ATTACH_MISSED
     - a pending PDSCH reaches its deadline
   * - 8
     - STATUS_POSTED
     - a status entry is posted
   * - 9
     - STATUS_LOST
     - a status entry finds the FIFO full
   * - 10
     - POWER_READY
     - a power-statistics window completes
   * - 11
     - GRID_STARTED
     - the grid starts
   * - 12
     - SEARCH_DONE
     - a search has ended and its results are in the PEAK registers
   * - 13
     - SSB_MEAS
     - a connected-mode result is posted to a MEAS register set
   * - 14
     - SSB_SKIPPED
     - a cell's SSB symbols were overwritten before they were taken
   * - 15
     - PBCH_DROP
     - PBCH output of an occasion is dropped
   * - 16
     - TRACK_LOST
     - tracking has had no reference for TRK_HOLD slots
   * - 17
     - TIMING_UNLOCK
     - the timing error exceeds TRK_TLIMIT

An event raised in the same cycle as a write that clears it stays set.

Resets
------

The hardware reset ``rst_n`` is asserted asynchronously and released through a
two-stage synchronizer. It clears all state, including every register and the
sample-time counter, except the Wiener coefficient sets. Their RAM is not
reset, so the sets hold no defined value until you write them (a WCOEF_DATA
read after the reset returns whatever the RAM held). While it is asserted
and until the second rising edge of ``clk`` after its release, the block
accepts no input pair, ``apb_pready`` is low, both TVALIDs are low and ``irq``
is low. ``apb_pready`` stays low for one more cycle, because it is a register.
An input pair or the setup phase of an APB transfer presented in the cycle
after that second edge is taken, and the transfer completes without a wait
state.

The assertion of ``rst_n`` clears the port registers without waiting for a
clock edge. A stream consumer sees TVALID fall without a handshake, and a
packet open at the reset gets neither TLAST nor an abort beat. That packet is
left unterminated and must be discarded. The next beat after the reset starts a
new packet. An APB transfer in progress sees ``apb_pready`` fall, waits
through the reset and completes after it, on the registers in their reset
state. You should therefore assert ``rst_n`` together with the resets of the
stream consumers and the APB bridge (as a shared ARESETn and PRESETn would
be), or synchronously to ``clk`` while they are idle.

Setting CTRL.SOFT_RESET starts a soft reset. It clears the datapath, the job
FIFO, both contexts, the status FIFO, the NCO phase, the DC estimates, the power
statistics and INPUT_DROPS, and it stops the grid, which you must start again.
It also ends a running search without SEARCH_DONE, clears the PEAK and MEAS
results and the tracking loops, and drops PBCH output in progress. It keeps
every RW register, the active bank, EVENTS, the coefficient sets and noise
biases and the sample-time counter. A COMMIT pending at the soft reset is applied at once.
Jobs queued or in flight post no status. During the soft reset no input pair is
accepted (none is counted as dropped), and APB stays usable, except that
JOB_PUSH, ATTACH and GRID_START are refused with PSLVERR (a refused ATTACH also
sets ATTACH_REFUSED). Coefficient writes are stored, and a coefficient read
waits until the soft reset ends.

Both stream outputs finish cleanly: a beat already presented stays until it is
taken, and if a packet is open (beats sent without TLAST), one closing beat
with TLAST, the abort flag and that packet's tag (and kind, on the control
stream) follows. The soft reset lasts at least eight cycles and ends once both
streams have done so. CTRL.SOFT_RESET
reads 1 until it ends. A read of CTRL in the first cycle after the end returns
0, and an input pair or a JOB_PUSH in that cycle is taken.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - JOB_PUSH and a slot boundary
     - The boundary sees the FIFO as it was before the push. The pushed job is
       first tested at the next boundary. A full FIFO refuses the push even if
       the boundary drops a job.
   * - ATTACH and the end of symbol 4 of the job's slot
     - The attach is refused and the pending PDSCH expires (ATTACH_MISSED).
   * - COMMIT and a slot boundary
     - The copy happens at the next slot boundary.
   * - A CARRIER, WINDOW or CARRIER_PHASE write and a slot boundary
     - The boundary copies the value from before the write
       (`Banked registers`_).
   * - A context freed and a slot boundary
     - Order free: the boundary's job may or may not find that context.
   * - STATUS_POP and a status post
     - Both happen. A post to a full FIFO with a pop in the same cycle is kept.
   * - An event and its W1C clear
     - The event stays set.
   * - SOFT_RESET and any other CTRL bit in one write
     - The soft reset is started and the other bits are ignored.
   * - SOFT_RESET during a stream transfer
     - The presented beat completes. An open packet gets one closing abort
       beat. No beat is cut.
   * - An RE-buffer drop for a job and the TLAST beat of its last PDCCH
       packet
     - Order free: the job posts DONE or ABORTED.
   * - A slip request and a symbol start
     - Order free: the slip is taken at that symbol or the next one.
   * - A SLIP write and a tracking slip
     - Both are added to the pending count.
   * - SEARCH.START while a search runs
     - No effect.
   * - SEARCH.START during a soft reset
     - No effect. No search starts and SEARCH.START reads 0.
   * - A write to NCO_FREQ and a tracking update
     - Both apply. The increment is NCO_FREQ plus TRK_FREQ.
