Modulation code
===============

The channel uses a rate-16/17 code of its own design that maps each 16-bit user word to a 17-bit
codeword. The code is enumerative: the codewords are the 65,536 smallest 17-bit values that obey a
small set of word rules, taken in increasing order. The encoder (``crz_mod_encoder``) sits in the
write path in front of the LDPC encoder, and the decoder (``crz_mod_decoder``) sits in the read
output. Neither holds a codeword table. Both walk the word one bit per pipeline stage with a
count table of 17 x 64 entries.

Bit order
---------

A codeword is a 17-bit value whose bit 16 is recorded first. In this page, position *i* (0 to 16)
of a codeword is its bit 16 - *i*, so position 0 is the first bit on the medium. The user word
takes ``u[16m]`` as its bit 15, as given for the user bit stream in the interface specification.
The constraints are stated on the code bits *c*, in which a 1 is a transition.

Word rules
----------

A 17-bit word is valid when all of these hold:

1. It contains no run of more than 4 ones.
2. It starts with at most 2 ones and ends with at most 2 ones.
3. It starts with at most 7 zeros and ends with at most 7 zeros.
4. At least one of the even positions (0, 2, ..., 16) is 1, and at least one of the odd positions
   (1, 3, ..., 15) is 1.

Exactly 82,158 of the 131,072 17-bit words are valid. The codeword set is the 65,536 smallest of
them, read as unsigned integers. The largest codeword is ``0x16583``.

Encoding and decoding
---------------------

The encoder maps the user word *w* (0 to 65,535) to the valid word of rank *w*, where the smallest
valid word has rank 0. The decoder maps a codeword back to its rank. Any other 17-bit word (a word
that breaks a rule, or a valid word above ``0x16583``) decodes to ``0x0000``. A C model can build
both directions by scanning the 17-bit values in increasing order and numbering the valid ones.

.. list-table:: Examples
   :header-rows: 1

   * - User word
     - Codeword
     - Code bits, position 0 first
   * - ``0x0000``
     - ``0x00201``
     - 00000001000000001
   * - ``0x0001``
     - ``0x00203``
     - 00000001000000011
   * - ``0x1234``
     - ``0x01A2C``
     - 00001101000101100
   * - ``0x8000``
     - ``0x0B170``
     - 01011000101110000
   * - ``0xFFFF``
     - ``0x16583``
     - 10110010110000011

Limits of the coded stream
--------------------------

Because every codeword obeys the word rules, any concatenation of codewords keeps the limits
below. The interleave limit *I* counts zeros in the even and in the odd positions of the coded
stream *v*, counted from ``v[0]``. Because a codeword has 17 bits, the two interleaves of one
codeword continue in the opposite interleaves of the next.

.. list-table:: Limits achieved across codeword boundaries
   :header-rows: 1

   * - Constraint
     - Limit
     - Worst case
   * - MTR *j* (consecutive ones)
     - 4
     - a run of 4 inside a codeword. Across a boundary, at most 2 trailing and 1 leading one.
   * - *k* (consecutive zeros)
     - 14
     - 7 trailing zeros followed by 7 leading zeros, or a run of 14 inside a codeword
   * - *I* (consecutive zeros in one interleave)
     - 15
     - 8 zeros at the end of an even interleave followed by 7 at the start of an odd interleave

These limits are reached by some pairs of codewords, so they are exact. The limits of the written
data field, where parity bits sit between codewords, are given in :doc:`write_path` (Limits of
the written data field).

Implementation
--------------

Both units walk the codeword from position 0 to position 16 with a prefix state. The state has a
run code (4 bits: 0 for the empty prefix, 1 to 4 for a run of that many ones, 5 to 12 for a run of
1 to 8 or more zeros) and two flags that record a 1 seen in the even and in the odd positions. A
bit is allowed at position *i* unless it would break rule 1, 2 or 3 for the prefix. Rule 4 and
the trailing runs are checked on the complete word.

The table ``MOD_ZERO_COUNT[i][s]`` holds the number of valid words that continue the prefix in
state *s* with a 0 at position *i*. It is 0 when a 0 is not allowed there. The script
``dv/scripts/mod_count_table.py`` computes it and writes ``rtl/modcode/crz_mod_count_pkg.sv``.

The encoder keeps a remainder, starting at *w*. At position *i* it outputs 1 when the remainder is
at least ``MOD_ZERO_COUNT[i][s]`` and then subtracts that count, and it outputs 0 otherwise. The
decoder adds ``MOD_ZERO_COUNT[i][s]`` for every position that holds a 1, marks the word bad when a
bit is not allowed, and checks rule 4, the trailing runs and a sum below 65,536 at the end. Each
pipeline stage holds one table look-up and one 17-bit subtract or add.

Ports
-----

.. list-table:: crz_mod_encoder
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Channel clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, clears the valid pipeline
   * - ``in_valid``
     - in
     - 1
     - A user word is presented
   * - ``in_word``
     - in
     - 16
     - User word
   * - ``out_valid``
     - out
     - 1
     - A codeword is presented
   * - ``out_code``
     - out
     - 17
     - Codeword, bit 16 recorded first

.. list-table:: crz_mod_decoder
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Channel clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, clears the valid pipeline
   * - ``in_valid``
     - in
     - 1
     - A code word is presented
   * - ``in_code``
     - in
     - 17
     - Received 17-bit word, bit 16 recorded first
   * - ``out_valid``
     - out
     - 1
     - A user word is presented
   * - ``out_word``
     - out
     - 16
     - Decoded user word, ``0x0000`` for a word outside the codeword set

Both units take one word per clock without stalls. A word presented with ``in_valid`` in clock
*n* leaves with ``out_valid`` in clock *n* + 17 (``MOD_ENC_LATENCY``), and the decoder has the same
latency. Words keep their order, and a clock without ``in_valid`` gives a clock without
``out_valid`` 17 clocks later. Data registers are not reset. Only the valid pipeline is.

Verification
------------

The bound checker ``crz_mod_encoder_checker`` follows the encoder's output stream since reset and
asserts the MTR, *k* and *I* limits above on every codeword, together with the fixed latency. The
test ``dv/unit/mod_exhaustive`` encodes all 65,536 user words with random gaps and compares each
codeword with a reference that ranks the valid words by scanning all 17-bit values. It checks the
word rules on every codeword, decodes every codeword back to its user word, and decodes all
131,072 17-bit words against the same reference.

The proof in ``dv/formal/modcode`` shows that the encoder's output stream never breaks the three
limits for any input sequence, with any gaps between words and any reset. A wrapper counts the
runs of ones, the runs of zeros and the zero runs of each interleave across the words that leave
the encoder. The ``prove`` task uses ``abc pdr``, so the result is unbounded, and it passes in
about 30 seconds. The ``cover`` task reaches each of the three limits exactly, which shows that
the monitors are not vacuous and that the limits are tight. Run both from the proof directory:

.. code-block:: text

   sby -f modcode.sby prove
   sby -f modcode.sby cover
