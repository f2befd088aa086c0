FFT
===

The FFT unit (``rfl_fft``) turns the window samples of every needed OFDM
symbol into the carrier's subcarriers for both antennas and writes them into an
RE-buffer slot, with one block exponent per antenna. It holds four data
memories of 2048 words of 24 bits (12-bit I and Q). Two of them collect the
current symbol, one per antenna, while the other two hold the previous symbol
and are transformed, antenna 0 then antenna 1, by one radix-2 butterfly with
one registered complex multiplier. The roles of the two memory pairs swap from
window to window. Transforms are 2048 points at 15 kHz and 1024 points at
30 kHz, in place and by decimation in frequency, so the results lie in
bit-reversed address order and the readout visits bit-reversed addresses to
deliver subcarriers in natural order.

In the engine's spare time the unit also runs SSB jobs for SSB detection. An
SSB job copies one SSB symbol of both antennas from the capture buffer of PSS
search into an idle memory, rotating it on the way with the same multiplier,
transforms it with 256 points and returns the 240 SSB subcarriers.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Width
     - Function
   * - ``sym_win_valid``, ``sym_win_idx``, ``sym_win_first``, ``sym_win_last``
     - 1, 11, 1, 1
     - Window sample strobe, its index ``(n - w) mod N`` for window sample
       ``n``, and the window ends
   * - ``sym_win_a0``, ``sym_win_a1``
     - 24, 24
     - Samples of antennas 0 and 1, ``{Q[11:0], I[11:0]}``
   * - ``sym_win_sym``, ``sym_win_slot``, ``sym_win_ctx``, ``sym_win_mu``
     - 4, 5, 1, 1
     - Symbol number, slot number, job context and numerology of the window
   * - ``ctl_ctx_desc``, ``ctl_ctx_abort``
     - 722, 2
     - Both context descriptors and their abort flags. The unit reads the slot
       (``RFL_D_SLOT_LSB``) and NRB (``RFL_D_NRB_LSB``) fields
   * - ``fft_slot_req``, ``fft_slot_ctx``, ``fft_slot_sym``
     - 1, 1, 4
     - RE-buffer slot request and the symbol it is for
   * - ``buf_slot_ready``, ``buf_slot_id``
     - 1, 2
     - Slot offer. A slot is taken in a cycle where request and ready are high
   * - ``fft_wr_valid``, ``fft_wr_slot``, ``fft_wr_ant``, ``fft_wr_sc``,
       ``fft_wr_data``
     - 1, 2, 1, 11, 24
     - One subcarrier word per cycle into the taken slot
   * - ``fft_sym_done``, ``fft_done_slot``, ``fft_done_exp0``,
       ``fft_done_exp1``
     - 1, 2, 4, 4
     - Symbol complete, with its slot and the exponents of antennas 0 and 1
   * - ``fft_drop``, ``fft_drop_ctx``
     - 1, 1
     - A symbol was dropped for want of a slot, with its context
   * - ``pss_cap_wr``, ``pss_cap_wr_addr``
     - 1, 10
     - Capture-buffer write announcement and the entry written (0 to 767)
   * - ``fft_cap_rd_en``, ``fft_cap_rd_addr``, ``pss_cap_rd_data``
     - 1, 10, 40
     - Capture-buffer read. The data follows one cycle after the address,
       antenna 0 in bits 19:0 as ``{Q[9:0], I[9:0]}``
   * - ``ssb_fft_req_valid``, ``fft_ssb_req_ready``
     - 1, 1
     - SSB request handshake into a one-entry queue
   * - ``ssb_fft_req_pos``, ``ssb_fft_req_rot``, ``ssb_fft_req_phase``
     - 10, 16, 16
     - Capture entry of the symbol's first useful sample, rotation per sample
       and start phase, in 2^-16 turns
   * - ``fft_ssb_skip``
     - 1
     - A queued request was dropped because its symbol would be overwritten
   * - ``fft_ssb_valid``, ``fft_ssb_ant``, ``fft_ssb_sc``, ``fft_ssb_data``
     - 1, 1, 8, 24
     - SSB subcarrier ``k`` (0 to 239) of one antenna, 12-bit I and Q
   * - ``fft_ssb_exp``, ``fft_ssb_last``
     - 4, 1
     - The antenna's block exponent, and the mark of the last word of
       antenna 1

Symbol flow
-----------

A window sample is written into its memories two cycles after it arrives, at
address ``sym_win_idx``. Symbol timing numbers window sample ``n`` as
``(n - w) mod N``, so a window with the advance ``w`` starts at index
``N - w``, wraps to 0 after ``N - 1`` and ends at ``N - w - 1``. The memory
then holds the useful part of the symbol in its natural cyclic order and the
transform carries no phase ramp from the advance. The unit relies only on
``sym_win_first`` and ``sym_win_last`` for the window ends, never on the index
value. Samples may arrive as often as every eight cycles.

The memories for a new window are chosen on its first sample. Normally a
window takes two free memories, one per antenna, the lowest-numbered first. A
1024-point window is instead packed into one free memory, antenna 0 in its
lower half and antenna 1 in its upper half (address ``1024 + idx``, written
one cycle later), while a 2048-point symbol is still in flight or when only one
memory is free. A memory is free once its antenna has been read out, so the
memory of antenna 0 is free again while antenna 1 is still being transformed.

Three cycles after the last sample the transform of antenna 0 starts, followed
by antenna 1. When antenna 0 is done, the unit raises ``fft_slot_req`` for the
symbol. Once the slot is taken, antenna 0 is read out while antenna 1 is being
transformed, and antenna 1 follows as soon as both its transform and the
antenna-0 readout have finished. Antenna 0 of a packed symbol is read out only
after the transform of antenna 1, because both share one memory. The writes
carry subcarrier ``k`` from 0 to ``K-1`` with ``K = 12*NRB``, antenna 0 first,
one per cycle. Subcarrier ``k`` is FFT bin ``(k - K/2) mod N``, so ``k = K/2``
is the DC bin. NRB is taken from the context descriptor at the window's first
sample. ``fft_sym_done`` pulses one cycle after the last write.

Symbols are handled in window order. Transforms serve the oldest symbol that
has one left, a slot is requested for the oldest symbol that has none, and the
readout serves the oldest symbol. ``fft_slot_req`` stays high, with
``fft_slot_ctx`` and ``fft_slot_sym`` stable, until the slot is taken or the
symbol is dropped or discarded, and it is low for at least one cycle after each
slot taken. The request does not depend on ``buf_slot_ready``.

Holding, drops and discards
~~~~~~~~~~~~~~~~~~~~~~~~~~~

When no slot is offered, the symbol is held in its memories and later symbols
are transformed meanwhile. When a window starts and too few memories are free,
the oldest symbol in flight is dropped if it has no slot yet, and the window
takes its memories. Then ``fft_drop`` pulses two cycles after the window's
first sample with the dropped symbol's context. If the oldest symbol has
already taken its slot and is still being written, it keeps its memories and
the new window is dropped instead, with ``fft_drop`` naming the new window's
context. The new window is also dropped when it needs two memories and the
oldest symbol is packed into one. A memory released in the cycle of the first
sample (by a discard, the end of a readout or a symbol's last write) counts as
free. Control aborts the job named by ``fft_drop``.

In a steady stream, the symbol before last must take its slot about
``T - 2K`` cycles after its last sample at the latest (``T`` the symbol
period), about 21,000 cycles after its slot request at 15 kHz and 11,000 at
30 kHz. At 30 kHz a window that finds the memory of antenna 0 read out but
antenna 1 still being written is packed into that memory instead of being
dropped.

A symbol is discarded silently, without a slot request or a drop, when its
context is aborted (``ctl_ctx_abort``) or stale (the descriptor's slot field no
longer equals the symbol's slot number). This is checked at the window's
first sample, in which case the window is not collected, and in every cycle
after it until the symbol takes a slot. A slot taken in the same cycle wins,
and a symbol with a slot is always written completely and ends with
``fft_sym_done``.

Change of numerology
~~~~~~~~~~~~~~~~~~~~

A 2048-point symbol takes about 24,000 cycles from its last sample to its last
write, but after a change to 30 kHz the second 30 kHz window starts about
17,800 cycles after that last sample. The first 30 kHz windows are therefore
packed, one memory each, while the last 15 kHz symbol keeps its two memories
for as long as it is held, and the first unpacked 30 kHz window follows once
it is gone. A packed symbol takes about 11,600 cycles from its last sample to
its last write instead of 11,004. In the other direction the first 2048-point
window finds the memories of the 30 kHz symbol before last free. A change in
either direction loses no symbol, also while every symbol waits for its slot
for up to two thirds of what a steady stream tolerates (tests ``change`` and
``change_hold``).

SSB jobs
--------

A job computes, for each antenna ``a``,

``Y_a[k] = sum over n < 256 of s_a[pos + n] exp(-j 2 pi (phase + n rot) / 2^16) exp(-j 2 pi (k - 120) n / 256)``

with the capture entries taken modulo 768, and returns ``k`` from 0 to 239.
Subcarrier ``k`` is bin ``(k - 120) mod 256``.

Requests
~~~~~~~~

A request enters the one-entry queue in the cycle it is offered when the queue
is empty. ``fft_ssb_req_ready`` is a register, high whenever the queue is
empty and the unit is out of reset, so a request offered while a job waits in
the queue is taken in the cycle after that job starts or is skipped.

The unit follows the capture buffer's writes on ``pss_cap_wr`` and counts the
writes left before entry ``pos`` is written again: ``(pos - last) mod 768`` at
the request, with ``last`` the entry written last, then one less per write. A
complete symbol that has not been overwritten has at most 513 writes left, so
a request with more (its symbol overwritten or not yet complete) has none. A
job starts only with at least 10 writes left, because its copy takes 514
cycles, during which at most 9 entries are written at 7.68 Msps. A queued
request whose count falls below 10 is dropped, and ``fft_ssb_skip`` pulses in
the next cycle. After a reset the write position is unknown, so a queued
request waits for the next capture write before it can start or be dropped.

Schedule
~~~~~~~~

Main symbols keep priority. A job is started only where it delays no main
transform and where its memory is not needed before its last word, because
the C4 case of the design review (a job started in the CP gap before a window
collects into its memory) must not happen. The transform boundaries are the
candidates: after the engine has finished a transform and no main transform
waits, the queued request starts when

* no main transform waits or runs, and either no window is in collection or
  the window in collection still needs at least 338 samples, which at one
  pair per 8 cycles leave the engine free for the job's 2,700 cycles before
  that window ends, and
* an idle memory exists, and either three memories are idle (two remain for
  any window that starts during the job) or a window is in collection and
  still needs enough samples, counting a gap of 7 samples to the next window,
  for the whole job of 3,200 cycles to end before the next window can start.

A job never starts in the cycle in which a window takes its memories, so the
two choices never meet on one memory.

Because main transforms run back to back from the end of a window, a job in
practice starts after antenna 1 of a symbol, in the engine's idle time before
the next window ends. Between antenna 0 and antenna 1 a main transform always
waits, so no job starts there. The bounds take the fastest input of one pair
per 8 cycles and the shortest gap between windows (a 30 kHz CP of 72 less one
slip and a window advance raised to 64), so they hold for any sample timing
the window protocol allows.

A job runs in these steps, one at a time, in the lowest-numbered idle memory:

#. Copy: 512 items, antenna 0 then antenna 1 of each sample, read from entry
   ``pos + n`` and written to address ``256 a + n``. The butterfly forms
   ``(x - 0) W`` or ``(0 - x) W`` with the table entry nearest to the phase,
   ``W = exp(-j 2 pi t / 2048)`` with ``t = ((phase + 16 + n rot) mod 2^16) / 32``
   rounded down, the sample's sign inverted for ``t`` of 1024 and more. The
   words are scaled by 2, exactly, so a word is ``round(2 x W)``.
#. The 256-point transform of antenna 0 at addresses 0 to 255, then of
   antenna 1 at 256 to 511, with the stage scaling of main symbols. The
   first stage of each antenna takes the peak of its own copy words.
#. The readout of antenna 0 and then antenna 1 through a second readout of
   the same design, one word per cycle, into ``fft_ssb_*``.

Once a job has started it runs to its end and holds the engine from its copy
to the end of antenna 1. A job takes 3,177 cycles from its start to its last
word and the engine 2,685 of them. The unit can run two jobs per data symbol
at 15 kHz and one at 30 kHz with every symbol needed, and one every 3,178
cycles in a slot without a job (``make test-fft``, see Verification).

Memories and bank schedule
--------------------------

Each memory is four one-port banks of 512 x 24 bits (``rfl_ram_sp``). Address
``x`` lives in bank ``{^x, ^(x & 11'h555)}`` (parity of all bits, parity of the
even bits) at bank address ``x[10:2]``.

A butterfly of stage bit ``b`` reads ``x`` and ``x + 2^b``. The two words sit
in a pair of banks fixed by the parity of the even address bits when ``b`` is
odd, and of the odd address bits when ``b`` is even. The sequencer counts
butterflies with ``c`` and steers ``c[0]`` onto address bit 0 (``b`` odd) or
bit 1 (``b`` even), so consecutive butterflies alternate between the two bank
pairs. Writeback follows the read by 7 cycles, an odd number, so the two reads
and two writebacks of every cycle fall in four different banks. Each stage
ends with a bubble of 7 cycles, which also lets the last writes of a stage
land before the next stage reads. An N-point transform therefore takes
``log2(N) * (N/2 + 7)`` cycles, 11,341 for 2048 points and 5,190 for 1024.

The upper half of a memory (address bit 10, an even bit) maps every address
to the bank of its lower-half twin with both bank bits inverted, so a 1024-point
transform in the upper half keeps the same conflict-free sequence. Address bit
8 does the same for antenna 1 of an SSB job, and the 256-point sequence is the
same pattern at a smaller size. A copy writes one word per cycle and its
readout reads one, so neither can meet another access in a bank.

Collection, transform and readout never share a memory.

Butterfly and twiddles
----------------------

Stage ``s`` (span ``h = N/2^(s+1)``) replaces ``a = X[x]`` and ``b = X[x+h]``
by ``a + b`` and ``(a - b) W``, with ``W = exp(-j 2 pi t / 2048)`` and
``t = ((x mod h) * 2^s) * (2048/N)``. The pipeline is: read, operand
registers, sum and difference (13 bits), four 13 x 13 products, the two sums
of products, scaling, rounding and writeback. These are the unit's four real
multipliers.

The twiddles are cos and sin of ``2 pi r/2048`` for ``r`` from 0 to 255, each
``round(2048 * value)`` as an unsigned 12-bit number. The other octants of the
half circle follow by symmetry. The two angles the eighth wave cannot reach,
``pi/4`` and ``3 pi/4``, use 1448 for both parts. The multiplier sees signed
13-bit values from -2048 to 2048.

To save area the values are not stored whole. Each sixteenth of the eighth
wave (``q = r[7:4]``, ``x = r[3:0]``) has a straight line for each part, and
a generated table (``rfl_fft_twiddle_rom``, written by
``scripts/gen_fft_twiddle.py``) of 256 entries of 2 bits holds what the line
leaves, one bit for the sine and one for the cosine:

* ``sin = Bs[q] + floor(Ss[q] * x / 16) + rs[r]``
* ``cos = Bc[q] - floor(Sc[q] * x / 16) - rc[r]``

The generator picks each slope (7 bits) so that the residual fits one bit and
writes the 16 lines into the same file as a second constant table. The line
is evaluated with two 4 x 7 multipliers beside the table read, and the
residual is added in the next cycle together with the symmetry, so the lookup
keeps its latency of three cycles. The result is the same as a full table of
rounded values, which the generator asserts for every entry.

Block floating point
--------------------

Every transform has its own exponent. A stored word ``v`` with exponent ``e``
stands for ``v * 2^e`` of the unnormalized DFT of the 12-bit input samples,
or for an SSB job of the rotated 10-bit capture samples.

Each stage is scaled by ``2^-d``, where ``d`` depends on the peak ``P`` of the
stage's input. ``P`` is the bitwise OR of ``|v|`` over all I and Q parts, with
``|v|`` taken as ``-v-1`` for negative ``v``. For stage 0 it is gathered while
the window is collected, for later stages while the previous stage writes
back. ``d`` is the position of the highest set bit of ``P`` minus 8, and -8 for
``P = 0``, so ``d`` runs from -8 to 2 and the scaled peak lies in [256, 512].
Because a radix-2 stage grows a part by at most ``2 sqrt(2)``, no stored word
ever exceeds 1,449 in magnitude, so there is no overflow and no saturation.
The last stage's twiddle is 1, and for each part the larger of ``|a + b|``
and ``|a - b|`` is at least the larger of ``|a|`` and ``|b|``, so the output's
peak over all N bins is at least 256 LSBs of the exponent, unless the
readout rounds a negative exponent to 0.
A negative ``d`` is an exact left shift, so inputs a few LSB in size keep
their precision through the transform.

Both outputs of a butterfly carry 11 fraction bits before scaling, the sum
shifted up and the rotated difference from the 2^11 twiddles. The scaling by
``2^-(11+d)`` rounds half to even.

The exponent ``E`` is the sum of the stage values ``d``. It is at most 13.
For an SSB job it starts at -1, which takes back the factor 2 of the copy,
and it is at most 15 (8 stages of at most 2). A copy word is at most
``2 * 512 * sqrt(2)`` rounded, 1,449, so the copy does not overflow either.
When ``E`` is negative the readout rounds the words by ``2^E`` (half to even,
with the shift limited to 15) and reports ``e = 0``. Otherwise it reports
``e = E``.

Accuracy
~~~~~~~~

Every stage adds rounding noise of at most half an LSB of its own scale, the
twiddles are within 2^-12 of exact, and the normalization keeps each stage's
input peak between 256 and 512 after scaling, so each stage's noise is small
against the signal it carries. The unit is specified to the following bound,
which the unit test checks on every written subcarrier against an exact DFT:

* every I and Q part is within ``2^-7 * 2^(11+e)`` of the exact value (2^-7 of
  the output full scale), and
* the RMS error over the carrier's subcarriers is at most 2^-6 of their RMS
  value plus ``2^e``, one LSB of the output.

An SSB job is held to the same bound against the exact rotated transform above,
with 2.5 added to the RMS term. The copy rounds each rotated sample to a
quarter of the input LSB, which comes to 2.3 of the output's units in RMS
over 256 points. The table's phase step of 2^-11 turns adds at most 0.15 % of
the value, within the relative term.

The bound is statistical. It holds with a wide margin for noise-like inputs,
tones, impulses, constants and inputs of a few LSB, which the test uses. It is
not a worst case over every input, since rounding errors that add up
coherently over all stages could in principle exceed it. The worst cases
measured by ``make test-fft`` are listed under Verification.

Resets
------

``srst`` and ``rst_n`` clear every symbol in flight and all control state: the
symbol records, the slot request, the sequencer, both readouts, the SSB queue
and the SSB job. A job cut by a reset sends nothing more and no skip. The
memories and data registers keep their contents, which no later symbol reads
before writing. A window whose first sample arrives in the first cycle after a
reset is collected. ``fft_ssb_req_ready`` is low during a reset and rises in
the second cycle after it, and a request taken then starts after the next
capture write.

Area
----

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Item
     - Count
     - Budget
   * - Real multipliers, both operands 12 bits or wider (13 x 13), shared
       by main transforms and SSB copies and transforms
     - 4
     - 4
   * - Data memories, 16 banks of 512 x 24 bits
     - 196,608 bits
     - 196,608 bits
   * - Twiddle residual table, 256 x 2 bits
     - 512 bits
     - 6,144 bits

Transform sequencer and records
-------------------------------

The transform sequencer (``rfl_fft_seq``) takes a request naming a memory, a
base address (0, 256 or 1024), ``log2 N``, the input peak and the starting
exponent, runs the stages and returns the exponent. A copy request instead
runs the 512 copy items of an SSB job as one pass and returns the peak of
each antenna's words. A main request can be aborted, which also cancels the
writebacks in flight.

The schedule (``rfl_fft_sched``) keeps one record per symbol in flight. A
record is numbered by the memory that holds its antenna 1 and holds the memory
of antenna 0, whether it is packed, and the symbol's progress. A 4 x 4 age
matrix orders the records, so the oldest symbol of any group is found without
a search. No main transform starts in the cycle in which a window takes its
memories, which keeps the window's choice of memories off the paths into the
sequencer. The SSB control (``rfl_fft_ssb``) holds the request queue, the
capture write count and the job's steps, and a job holds the sequencer from
its copy to the end of antenna 1.

Verification
------------

You run the unit test with ``make test-fft``. It builds ``tb_fft`` with the
bound checker ``rfl_fft_checker`` and runs the tests below. The testbench drives windows the way symbol timing
does: pairs arrive every 15 cycles on average with jitter, never closer than 8
cycles, each slot has its own window advance ``w`` from 0 to 64 with the
indices numbered from ``N - w``, and windows are separated by the CP of the next symbol (144 or 160
samples at 15 kHz, 72 or 88 at 30 kHz, long on symbols 0 and 7 at 15 kHz and
symbol 0 at 30 kHz). It models the buffers' slot offer with holds and release
delays, and the control's descriptors and aborts.

Its own reference model follows the symbol flow above one cycle behind the
unit, using only the unit's ports. It predicts every drop and discard, checks
every drop pulse, and checks that each needed window ends written, dropped or
discarded as the test expects. A slot request must name the oldest symbol
without a slot, must not come before that symbol's antenna-0 transform can be
done, and must come within 32 cycles of the time its antenna-0 transform ends,
at the transform rate above and with transforms in window order, or of the
older symbol taking its slot. Every written word is
compared with a bit-exact model of the arithmetic above and, through its
exponent, with an exact DFT in real arithmetic against the accuracy bound. Both
references transform the window as the specification's Demodulation section
defines it, sample ``n`` taken at ``n - w``.
Every subcarrier must be written exactly once and into the slot its symbol
took.

For SSB jobs the testbench models the capture buffer: it writes one entry of
random, tone or tiny samples per 60 cycles (7.68 Msps), answers reads one cycle
later, and offers requests as SSB detection would, for the newest complete
symbol or one a few entries older, with random rotation and phase, holding
each request until it is taken. It checks that a copy reads exactly entries
``pos`` to ``pos + 255`` in order and none of them after it was written again,
that every job ends with 480 words in order with the last mark and one
exponent per antenna, and compares them with a bit-exact model of the copy
and the transform and with the exact rotated DFT against the bound above. A
skip must name the queued request and come only when fewer than 12 writes
are left before its symbol is overwritten, and a request with fewer than 10
left when it is taken must never produce a result. The main checks above run
unchanged alongside, so an SSB job that delayed a main transform would fail
the slot-request timing.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus
   * - ``random15``, ``random30``
     - Back-to-back symbols of one size, random, tiny and tone inputs, NRB
       106, 51 and 24
   * - ``directed15``, ``directed30``
     - Tones at the carrier edges, at DC and outside the carrier, impulses,
       constant -2048, zero, tiny and full-scale inputs, NRB 106, 51 and 1
   * - ``nrb``, ``sizes``
     - NRB 1, 24, 51 and 106, both sizes back to back with long and normal CPs
   * - ``fast``
     - Pairs every 8 cycles throughout, so that transforms fall behind the
       windows and symbols are dropped in the middle of their transform
   * - ``hold_ok``
     - Slot withheld until shortly before the deadline (written), once while
       the next symbol is discarded in collection, so that the window after
       it takes the freed memories
   * - ``hold_late``
     - Slot withheld past the deadline (dropped), also with the new window in
       another context. Once the held job is aborted in the deadline cycle
       (discarded, no drop), and once the window at the deadline belongs to an
       aborted job (no drop, the held symbol is written later)
   * - ``hold_edge``
     - Slot taken shortly before the deadline (written, the new window
       dropped). The slot is also timed so that the last write (of antenna 0
       when the new window has 1024 points and could be packed), or the
       taking of the slot, falls one cycle before, in or one cycle after the
       deadline cycle, and once the new window belongs to an aborted job
   * - ``abort``, ``stale``
     - Abort or context reuse at window start, in collection, in the transform,
       while held, in the cycle the slot is taken and after it
   * - ``srst``, ``reset``
     - Soft or hardware resets before a window, in collection and in the
       transform, with a window in the first cycle after the reset
   * - ``random_ready``
     - Random slot offers, long slot use and random holds
   * - ``change``, ``change_back``
     - A 15 kHz slot ending with needed symbols followed by a 30 kHz slot
       with every symbol needed, and a 30 kHz slot followed by 15 kHz symbols
       0 to 4, nothing lost
   * - ``change_hold``, ``change_back_hold``
     - The same with every symbol's slot withheld until 22,000 cycles (15 kHz)
       or 10,500 cycles (30 kHz) after its last sample, nothing lost
   * - ``ssb_rot``
     - 40 SSB jobs back to back at random rotations and phases, in a slot
       without windows
   * - ``ssb_phase15``, ``ssb_phase30``
     - Every symbol needed, SSB requests every 17,700 cycles so that they
       meet every phase of the main schedule, none may be skipped
   * - ``ssb_load15``, ``ssb_load30``
     - Every symbol needed and a request always waiting, then a slot without
       windows; at least 2 (15 kHz) or 1 (30 kHz) jobs must start between the
       last samples of every two consecutive symbols
   * - ``ssb_skip``
     - Requests whose symbol has 1 to 8 writes left when offered (skipped at
       once) or 20 to 80 (skipped unless started in time), between normal ones
   * - ``ssb_srst``, ``ssb_reset``
     - Soft or hardware resets of 1 to 6 cycles in the middle of back-to-back
       SSB jobs, with a request waiting in the first cycle after each reset,
       which must then be served

The checker asserts that no bank sees two accesses in one cycle and that each
memory has one owner, that a slot request is held until it is taken or its
symbol is dropped or discarded, that slots are taken free and written only
while taken, that every subcarrier of a slot is written once and each
antenna exactly ``K`` times, that the exponents stay within 13, that drops
follow a window's first sample, and the window protocol. For SSB jobs it
asserts that no main transform waits while a job holds the engine, that no
window collects into a job's memory, that a window starting during a job finds
two other memories free, that a request is held until taken, and that the last
mark sits on subcarrier 239 of antenna 1.

Results of ``make test-fft``:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Measured
     - Plan
   * - Busy cycles per 15 kHz symbol, NRB 106, last sample to last write
     - 23,966
     - about 23,900
   * - Busy cycles per 30 kHz symbol, NRB 51, last sample to last write
     - 11,004
     - about 11,000
   * - The same for a packed 30 kHz symbol
     - 11,622
     - none
   * - Busy cycles per main symbol under SSB load (``ssb_load15``,
       ``ssb_load30``)
     - 23,966 and 11,004
     - unchanged
   * - SSB job, start to last word, and the engine's part of it
     - 3,177 and 2,685
     - about 3,000
   * - SSB jobs per data symbol, fewest over 12 (15 kHz) and 26 (30 kHz)
       symbols with every symbol needed
     - 2 and 1
     - 2 and 1
   * - SSB jobs in a slot without windows (``ssb_rot``)
     - one every 3,178 cycles
     - all requests
   * - Longest wait of an SSB request, 30 kHz SSB on 15 kHz data
       (``ssb_phase15``), against 30,780 cycles to its overwrite
     - 28,458
     - none
   * - SSB worst error of a part, fraction of full scale
     - 4.3e-3
     - 7.8e-3 (bound)
   * - SSB worst RMS error, fraction of its bound
     - 0.63
     - 1 (bound)
   * - Worst error of a part, fraction of full scale
     - 2.4e-3
     - 7.8e-3 (bound)
   * - Worst RMS error, fraction of its bound
     - 0.38
     - 1 (bound)

Known issues
~~~~~~~~~~~~

* When two symbols wait for the engine, the oldest is served first. No test
  is known to reach that state, which needs windows faster than the average
  sample rate together with a change of numerology, so a fault that serves a
  younger symbol first could go unnoticed.
* The SSB start bounds assume the slowest case of one pair per 8 cycles. At
  30 kHz the job after antenna 1 therefore fits only while the window in
  collection still needs 393 samples, about 165 cycles after antenna 1 ends
  at the nominal rate. A request that arrives later waits for the next
  symbol, which at 30 kHz can cost up to one symbol of waiting.
* The unit follows the capture buffer's write position on ``pss_cap_wr`` and
  assumes consecutive writes advance by one entry. PSS search, which is not
  built yet, has to keep to that.
* The unit has been linted (Verilator, slang) and elaborated in Yosys on its
  own. Its timing at 460.8 MHz has not been checked by synthesis.
