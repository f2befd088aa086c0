Sequence generator
==================

The sequence generator (``rfl_seqgen``) produces the pseudo-random sequence
``c(n)`` of TS 38.211 (section 5.2.1) for the DMRS users of the block, 24 bits
per cycle, starting at any bit index. It holds one Gold generator that serves
its users one request at a time in round-robin order. Channel estimation is
user 0 (PDSCH and PDCCH DMRS). User 1 is reserved for the PBCH DMRS of SSB
detection and is tied off in the top level until that unit is built.

Instead of running both LFSRs through ``Nc + start`` steps, the generator
jumps there. The state of an LFSR with feedback polynomial ``p(x)`` after
``m`` steps is described by ``r(x) = x^m mod p(x)``, because the recurrence
gives ``x(n + m) = sum over j of r_j x(n + j)``. The generator forms ``r(x)``
for both polynomials (``x^31 + x^3 + 1`` for ``x1`` and
``x^31 + x^3 + x^2 + x + 1`` for ``x2``) by square and multiply over the bits
of ``m = Nc + start``, and then turns ``r(x)`` into the 31-bit sequence window
that starts at ``m``. Over GF(2) squaring only spreads the bits of a
polynomial, and a multiplication by ``x`` is a shift, so the jump needs no
table and no general multiplier.

Ports
-----

The module has one parameter, ``NUSER`` (2 in the top level). Request and
output fields are flattened with user ``u`` at ``[u*W +: W]``.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Port
     - Width
     - Function
   * - ``usr_req_valid``, ``seq_req_ready``
     - NUSER
     - Request handshake per user
   * - ``usr_req_cinit``
     - 31 per user
     - ``c_init``, bit ``i`` is ``x2(i)``
   * - ``usr_req_start``
     - 17 per user
     - Index of the first bit, 0 to 131071
   * - ``usr_req_words``
     - 7 per user
     - Number of 24-bit words, 0 to 127
   * - ``seq_out_valid``, ``usr_out_ready``
     - NUSER
     - Word handshake per user
   * - ``seq_out_data``
     - 24
     - Bit ``i`` of word ``w`` is ``c(start + 24w + i)``
   * - ``seq_out_last``
     - 1
     - Set on the last word of the request

Operation
---------

A request moves through four states.

1. Idle. The arbiter grants the first requesting user after the one served
   last, and ``seq_req_ready`` goes high for that user in the same cycle.
   After a reset user 0 comes first. The generator captures the request and
   sets both state polynomials to 1.
2. Jump. The generator loads the 18-bit distance ``m = start + 1600`` and
   takes it two bits at a time from the top, in nine cycles. Each cycle
   raises both polynomials to the fourth power and multiplies them by ``x^d``,
   where ``d`` is the pair of bits taken, all modulo ``p(x)``. After the last
   step the polynomials are ``x^m mod p(x)``.
3. Conversion. The window bit ``k`` is the parity of ``r_j x(j + k)`` over
   ``j``, with ``x(0)`` to ``x(60)`` the first 61 bits of the LFSR from its
   initial state. For ``x1`` those bits are constant. For ``x2`` they come from
   ``c_init`` through the recurrence. The window replaces the polynomial in the
   same 31-bit register, since the polynomial is not needed after this step.
4. Output. Each word is the XOR of the low 24 bits of the two windows, and each
   window then moves on by 24 bits. All 24 new bits of a window depend on the
   old window only, since the feedback taps reach no higher than ``x(n + 3)``.
   The word goes into the output register, which holds it until
   ``usr_out_ready`` of that user is high, and a new word can follow in every
   cycle.

A request for zero words is accepted and produces no word. The next request
can be granted once the last word of the previous one has been taken.

A jump step is two squarings and a shift of at most three, each followed by a
reduction, and the conversion is a 31 x 31 AND-XOR array. Each is an XOR
network that fits one cycle on its own, and neither contains a multiplier in
the sense of the multiplier budget.

Reset
-----

Both resets return the generator to idle and drop a request in progress,
including a word in the output register. ``seq_req_ready`` is low during a soft
reset, and a request presented in the first cycle after it ends is granted.

Verification
------------

``make test-seqgen`` builds ``tb_seqgen`` with the bound checker
``rfl_seqgen_checker`` and runs the tests below. The testbench computes every
expected word with a plain bit-serial model of both LFSRs from ``n = 0`` and
compares every word and every ``seq_out_last`` flag. It also checks that a
request is granted only when no word of the previous request is outstanding,
that a user is never served twice while the other one waits, and that no word
appears without a request.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Stimulus
   * - ``directed``
     - Start 0 and 131071, 1 and 127 words, ``c_init`` 0, 1 and all ones, a
       zero-word request, one start per bit position, both users at once
   * - ``random_s1`` to ``random_s3``
     - Both users, 150 requests each, starts over the whole range with extra
       weight at both ends, 0 to 127 words, output ready at 70, 40 and 95 %
   * - ``compete_s4``
     - Both users requesting back to back, so every grant alternates
   * - ``srst_s5``, ``hwreset_s6``
     - Soft or hardware reset during the jump or the output, with a request
       waiting in the first cycle after the reset, every other time already
       presented during the reset
   * - ``rate_s7``
     - Output always ready; every request must deliver one word per cycle

The checker asserts that grants and output valids are one-hot, that a grant
goes only to a requesting user and never during a soft reset or while a word
is outstanding, that a word is held unchanged until it is taken, and that the
output is dropped by a soft reset.

Each test also writes the words it received to
``build/unit_seqgen/seqgen_vectors_<test>_<seed>.txt`` (``c_init`` in hex,
``start``, the word count, then the words in hex). After ``make test-seqgen``,
run the check against py3gpp's ``nrPRBS`` with::

   python3 dv/py/check_seqgen_py3gpp.py build/unit_seqgen

It needs the py3gpp package (``pip install py3gpp``). It fails when py3gpp
cannot be imported, when the folder holds no vector file, when a file is empty
or malformed, or when any bit differs. ``nrPRBS`` computes the sequence bit by
bit in Python, so by default the script compares every vector of the directed
test, up to 120 vectors that need at most 3,000 sequence bits, and the vector
with the largest start of every other file. It prints how many vectors it left
out, and ``--all`` compares every vector.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Value
     - Measured by
   * - Output rate
     - one word per cycle
     - ``make test-seqgen``
   * - Request handshake to first word
     - 13 cycles
     - ``make test-seqgen``

The latency does not depend on the start. The output rate was measured in
``rate_s7``, where the output is always ready.
