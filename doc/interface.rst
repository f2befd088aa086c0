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
     - Low while the block is in reset and during a coefficient read. High
       otherwise.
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
     - Control stream (PDCCH and PBCH REs with estimates). Not carried in this
       release: ``m_ctrl_tvalid`` stays low.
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
   act as 4), and the pair continues as ``x - dc``. DC_FREEZE holds the
   estimate. DC_EST0 and DC_EST1 read the estimate's integer part.
#. Power statistics. Over a window of ``2^L`` pairs (``L`` the PWR_LOG2 field,
   clamped to 4 to 20) the block forms the mean of ``|x - dc|^2`` and counts the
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
slot and symbol.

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
subcarrier spacing from the centre of the sample stream, so the demodulated
value of a symbol with window samples ``r[0 .. N-1]`` is

``Y[k] = sum over n of r[n] * exp(-j 2 pi (k - 6*NRB) n / N)``.

The window advance ``w`` appears as the same phase ramp on every symbol and is
absorbed by the channel estimate. Only the symbols that a job needs are
demodulated.

Jobs
----

A job describes one slot: its target frame and slot, a tag of eight bits that
the block returns, the rectangles that rate matching must avoid (SSB, two
CORESETs) and, optionally, a PDSCH part. You write the descriptor into the job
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
its PDSCH is pending. A job without a PDSCH part needs none in this release.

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
attach, the job ends with status ATTACH_MISSED and the ATTACH_MISSED event, and
its stored symbols are released.

Job end and status
~~~~~~~~~~~~~~~~~~

A job with an attached PDSCH ends when the TLAST beat of its packet is taken,
or, when its PDSCH has no RE, once its symbols have been processed. It posts
status DONE, or ABORTED when it was aborted. A job without a PDSCH part ends at
the next slot boundary, before that boundary's FIFO processing, with status
DONE. Each ending or dropped job posts one entry (tag, status code and beat
count) into a four-deep status FIFO and sets STATUS_POSTED. An entry that finds
the FIFO full is lost and sets STATUS_LOST. STATUS reads the oldest entry and
STATUS_POP removes it.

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
       beat, and STATUS_BEATS counts every beat sent including that one.
   * - 4
     - ATTACH_MISSED
     - The pending PDSCH was not attached before its deadline.

Descriptor checks
~~~~~~~~~~~~~~~~~

JOB_PUSH is refused with PSLVERR and the INVALID_DESC event, and nothing is
queued, when the target slot is not below the slots per frame of the active
numerology, when PENDING is set without PDSCH, or when PDSCH is set without
PENDING and the PDSCH part is invalid. ATTACH applies the same PDSCH-part check.
A PDSCH part is invalid when

* the allocation is empty or has an RB at or above the active NRB,
* the PDSCH or the DMRS symbol mask is empty, or a DMRS symbol is not a PDSCH
  symbol,
* LAYERS asks for two layers (not supported in this release),
* the port is above 3 for DMRS type 1 or above 5 for type 2, CDM is 0, CDM is 3
  for type 1, or the port's CDM group (port / 2) is not below CDM,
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

For each DMRS symbol and receive antenna, the block despreads each pair ``n`` of
the port into a pilot ``h = 1/2 sum over k' of w_f(k') conj(r(2n+k')) Y[kc(k')]``.
There are 3 pilots per RB for type 1 and 2 for type 2, numbered from the
allocation's lowest subcarrier.

The allocation is cut into segments: runs of contiguous allocated RBs that do
not cross a PRG boundary. PRG boundaries lie where the common RB number
``CRB0 + r`` is a multiple of 2 (PRG 0) or 4 (PRG 1). PRG 2 is wideband and
has none. A filter never uses a pilot of another segment.

The estimate at subcarrier ``k`` of RB ``r`` uses a window of ``T`` pilots of
its segment, ``T = 8`` for type 1 and 6 for type 2. With ``q`` the RB's index in
its segment, ``Q`` the segment's RBs, ``P`` the pilots per RB and ``M = PQ``,
the window starts at pilot ``s = clamp(Pq - 2, 0, max(M - T, 0))``, and

``H(k) = sum over t < T, s + t < M of c[set][k mod 12][t] h(s + t)``.

The set is the left edge set when ``q = 0``, otherwise the right edge set when
``q = Q - 1``, otherwise the interior set, all three from PD_WIENER. The eight
sets of 12 x 8 coefficients are written through WCOEF_ADDR and WCOEF_DATA as
12-bit two's complement values with 10 fractional bits, at address
``set*96 + (k mod 12)*8 + t``. You must not rewrite a set while a job in flight
uses it.

The same filter evaluated at each pilot's own position (the first subcarrier of
its pair) gives a smoothed pilot, and the residual ``e`` is the difference. The
noise variance of RB group ``g`` (carrier RBs ``g*G`` to ``g*G + G - 1``, ``G``
the RBG field) is NOISE_BIAS times the mean of ``|e|^2`` over the group's pilots
on both antennas. NOISE_BIAS is unsigned with 12 fractional bits. It must fold
in the factor between the residual power of a despread pilot and the noise per
RE, which depends on the coefficient sets.

The channel used for the PDSCH is ``H(k) / sqrt(n)``, which removes the DMRS
power offset.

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

With ``H0`` and ``H1`` the PDSCH channel of the RE at antennas 0 and 1, ``Y0``
and ``Y1`` its demodulated values and ``sigma^2`` the noise variance of its RB
group, the block sends

* ``x = (conj(H0) Y0 + conj(H1) Y1) / (|H0|^2 + |H1|^2)``,
* ``SINR = (|H0|^2 + |H1|^2) / sigma^2``.

Every value on the stream is held to these definitions within the bounds below,
which cover the fixed-point datapath.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bound against the reference model
   * - I and Q of ``x``
     - ``0.02 + 0.02 |x|`` per component
   * - SINR
     - 10 % of the model's value plus 0.25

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
     - 0 in this release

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
     - NOISE_BIAS
     - RW, banked
     - Noise bias (15:0), unsigned, 12 fractional bits. Reset value 0x1000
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
     - NOISE_BIAS_ACT
     - RO
     - Active NOISE_BIAS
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
     - Beat count (15:0) of the oldest entry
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
     - PDSCH (0), PENDING (1), PBCH (2, no effect in this release)
   * - 0x108
     - JOB_SSB
     - RW
     - Rectangle: RB0 (6:0), NRB (12:8), symbol mask (29:16)
   * - 0x10C, 0x110
     - JOB_CORESET0, JOB_CORESET1
     - RW
     - Rectangle: RB0 (6:0), NRB (14:8), symbol mask (29:16)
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

Writes to CARRIER with NRB 0 or above the largest carrier of its numerology, and
to WINDOW above 64, are refused with PSLVERR.

Banked registers
~~~~~~~~~~~~~~~~

CARRIER, WINDOW and NOISE_BIAS are written to a programmed bank. Setting
CTRL.COMMIT copies WINDOW and NOISE_BIAS to the active bank at the first slot
boundary after the commit, and CARRIER at the first subframe boundary (1 ms)
after it. The copy takes the programmed values present at that boundary.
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

An event raised in the same cycle as a write that clears it stays set.

Resets
------

The hardware reset ``rst_n`` is asserted asynchronously and released through a
two-stage synchronizer. It clears all state, including every register and the
sample-time counter. While it is asserted and until the second rising edge of
``clk`` after its release, the block accepts no input pair, ``apb_pready`` is
low, both TVALIDs are low and ``irq`` is low. An input pair or an APB access
presented in the cycle after that second edge is taken.

Setting CTRL.SOFT_RESET starts a soft reset. It clears the datapath, the job
FIFO, both contexts, the status FIFO, the NCO phase, the DC estimates, the power
statistics and INPUT_DROPS, and it stops the grid, which you must start again.
It keeps every RW register, the active bank, EVENTS, the coefficient sets and
the sample-time counter. A COMMIT pending at the soft reset is applied at once.
Jobs queued or in flight post no status. During the soft reset no input pair is
accepted (none is counted as dropped), and APB stays usable, except that
JOB_PUSH, ATTACH and GRID_START are refused with PSLVERR (a refused ATTACH also
sets ATTACH_REFUSED). Coefficient writes are stored, and a coefficient read
waits until the soft reset ends.

The data stream output finishes cleanly: a beat already presented stays until
it is taken, and if a packet is open (beats of a job sent without TLAST), one
closing beat with TLAST, the abort flag and that job's tag follows. The soft
reset lasts at least eight cycles and ends once that is done. CTRL.SOFT_RESET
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
     - The attach is refused and the job ends with ATTACH_MISSED.
   * - COMMIT and a slot boundary
     - The copy happens at the next slot boundary.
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
   * - A slip request and a symbol start
     - Order free: the slip is taken at that symbol or the next one.

Rules for units not yet built
-----------------------------

The following rules bind the units of later releases and are stated here so
that firmware and tests can be planned.

* Carrier phase. NR restarts the carrier phase at the start of each symbol's
  useful part, so a receiver with a free-running oscillator sees a phase step
  between symbols that depends on the carrier frequency. A carrier phase word
  (the carrier frequency divided by 30.72 MHz, as a fraction of a turn per
  sample) will be programmed with CARRIER. The block will accumulate it over
  the sample stream, record its value at the end of each symbol's CP, and
  rotate every symbol by the recorded phase before equalization and before any
  DMRS or SSB phase comparison. The transmitter model applies the same phase.
* PBCH drops. When PBCH output of an occasion is dropped or skipped, an open
  PBCH packet is closed with one beat that has TLAST and the abort flag, and the
  PBCH output counts as finished for the job's end.
* SSB jobs in the FFT. An SSB job is started only when it will also finish,
  readout included, before sample collection into its memory begins. The CP
  gap before a symbol is not a starting point for a full SSB job.
* Cell search. A peak with a better normalized metric replaces the candidate
  under detection while the new peak's PSS is still in the capture buffer, and
  detection restarts from it.
* Neighbour measurement. On a programmed share of SSB occasions one neighbour's
  PSS and SSS jobs take priority over the serving cell, rotating through the
  neighbours, so that every neighbour is measured within a bounded number of
  occasions.
