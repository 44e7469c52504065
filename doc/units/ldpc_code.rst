LDPC code
=========

The sector is protected by a quasi-cyclic LDPC code designed for this channel. Its parity-check
matrix ``H`` is built from a base matrix of 15 rows and 152 block columns, in which every entry
is either a zero block or a 256 x 256 circulant permutation. Block columns 0 to 136 carry
information and block columns 137 to 151 carry parity, so that ``n = 38,912`` and
``k = 35,072``. The first 222 codeword bits are known zeros that are never recorded, and the
code is used at rate 34,850 / 38,690 = 0.9007.

Codeword bit ``j`` (0 to 38,911) lies in block column ``j / 256`` at position ``j % 256``. Bits
0 to 221 are the shortened zeros, bits 222 to 35,071 are the modulation-coded stream ``v`` in
order (``v[i]`` is bit ``222 + i``), and bits 35,072 to 38,911 are the parity bits ``p[0]`` to
``p[3839]``. Where the parity bits are placed in the data field is given by the sector format.

Circulants
----------

A block at base row ``r`` and block column ``c`` with shift ``s`` connects check ``256 r + i``
to codeword bit ``256 c + ((i + s) mod 256)``, for ``i`` from 0 to 255. In the rest of this page
a block of 256 bits is a vector ``u[0..255]``, and the rotation

.. code-block:: text

   rot(u, s)[i] = u[(i + s) mod 256]

gives the contribution of block ``u`` to the 256 checks of a base row through a circulant of
shift ``s``. A zero block is stored as shift -1.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Property
     - Value
   * - Circulant size ``Z``
     - 256
   * - Base matrix
     - 15 rows x 152 block columns
   * - Nonzero circulants (edges of the base graph)
     - 442
   * - Information block columns 0 to 136
     - weight 3, at three base rows that lie at least three layers apart in the decoder's
       schedule
   * - Parity block column 137 (``P0``)
     - weight 3: rows 0, 7 and 14 with shifts ``x``, 0 and ``x``, where ``x = 177``
   * - Parity block columns 138 to 151 (``P1`` to ``P14``)
     - weight 2: block column ``137 + j`` has shift 0 at rows ``j - 1`` and ``j``
   * - Row degrees
     - 29 or 30 circulants
   * - Girth of the lifted graph
     - 8 (no 4-cycles and no 6-cycles)
   * - Rank of the parity part
     - 3,840 (full)

The parity part is dual-diagonal. Block column 137 closes the staircase formed by block columns
138 to 151, which makes the parity part invertible and lets the encoder run in linear time.

The shifts of the information block columns were drawn from a fixed seed, one column at a time,
and a draw was kept only if it closed no 4-cycle or 6-cycle with the columns already placed. The
three rows of each information column were chosen so that two layers that share a block column
are never processed within two layers of each other, which keeps read-after-write stalls out of
the decoder.

Encoding
--------

Split the 35,072 information bits into the blocks ``U[0]`` to ``U[136]`` (``U[c]`` holds
codeword bits ``256 c`` to ``256 c + 255``, with the shortened zeros in ``U[0]``). First form
the information syndrome of every base row:

.. code-block:: text

   S[r] = XOR over c in 0..136 with shift(r, c) >= 0 of rot(U[c], shift(r, c))

The order in which the information circulants are accumulated is free. The parity blocks are
then computed in this order:

.. code-block:: text

   P0  = S[0] xor S[1] xor ... xor S[14]
   P1  = S[0] xor rot(P0, x)
   Pj+1 = S[j] xor Pj              for j = 1..13, j != 7
   P8  = S[7] xor P7 xor P0

Parity block ``Pj`` holds ``p[256 j]`` to ``p[256 j + 255]``, so that ``P0`` is codeword
block column 137 and ``P14`` is block column 151. Row 14 is then satisfied without further work:
``S[14] xor rot(P0, x) xor P14`` is zero for every correct encoder, which makes it a useful
self-check. An encoder that processes one circulant per clock needs 411 clocks for the
information syndromes and 15 block operations for the parity.

Reduced lifting size
--------------------

The decoder and its tests can also be built for a smaller circulant size ``Z``, to lay the
decoder out whole and to run its unit tests quickly. Such a reduced code exists only for layout
and unit tests. It is never written to the medium, and no sector format is defined for it.

A reduced code keeps the base matrix, the layer schedule and the edge order of the table. Only
the lifting changes:

.. list-table::
   :header-rows: 1

   * - Quantity
     - At lifting size ``Z``
   * - ``Z``
     - A power of two from 8 to 256
   * - Circulant shift
     - ``shift(r, c) mod Z``, for every entry of the table (zero blocks stay zero)
   * - Codeword length ``n``
     - ``152 Z``
   * - Information bits ``k``
     - ``137 Z``
   * - Known zeros at the start of block column 0
     - ``floor(222 Z / 256)``, for example 6 at ``Z = 8``
   * - Parity shift ``x``
     - ``177 mod Z``

Everything else on this page holds with 256 replaced by ``Z``. The encoding rule is unchanged,
because the three circulants of block column 137 still cancel in the sum of all rows. Because
``Z`` divides 256, ``LDPC_EDGE_OTHER_SHIFT`` taken modulo ``Z`` is the relative shift of the
reduced code, and a hardware rotator takes the low ``log2 Z`` bits of every table shift. The
girth and spacing checks of the table apply to the product code only. A reduced code can have
4-cycles, which changes how well it decodes but not what a bit-exact decoder computes.

Table files
-----------

The table is generated by ``dv/scripts/ldpc_code.py`` from a fixed seed. The script writes the
SystemVerilog package and the C header below. You must never edit either file by hand. Run the
script again and then the checker instead.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rtl/ldpc/crz_ldpc_code_pkg.sv``
     - package ``crz_ldpc_code_pkg``
   * - ``dv/model/crz_ldpc_code.h``
     - the same table for the C models, with ``crz_ldpc_`` names

.. list-table:: Package ``crz_ldpc_code_pkg``
   :header-rows: 1

   * - Name
     - Contents
   * - ``LDPC_SHIFT[15][152]``
     - Shift of every block, -1 for a zero block
   * - ``LDPC_EDGES``
     - 442
   * - ``LDPC_LAYERS``, ``LDPC_MAX_DEGREE``, ``LDPC_BANKS``
     - 15 layers, at most 30 circulants in a layer, 4 APP memory banks
   * - ``LDPC_LAYER_ROW[15]``
     - Base row of each layer in decoding order: 0, 2, 4, 6, 8, 10, 12, 14, 1, 3, 5, 7, 9,
       11, 13
   * - ``LDPC_LAYER_FIRST[15]``, ``LDPC_LAYER_DEGREE[15]``
     - Index of the first edge of each layer and its number of edges
   * - ``LDPC_EDGE_ROW``, ``LDPC_EDGE_COL``, ``LDPC_EDGE_SHIFT``
     - Base row, block column and shift of every edge, grouped by layer in decoding order. Within
       a layer the edges are in the order in which the decoder processes them.
   * - ``LDPC_EDGE_OTHER_ROW[442][2]``
     - The other base rows of the edge's block column (-1 where there are none)
   * - ``LDPC_EDGE_OTHER_SHIFT[442][2]``
     - For each other row ``o``, ``(shift(o, c) - shift(r, c)) mod 256``

The C header holds ``crz_ldpc_shift[15][152]``, ``crz_ldpc_layer_row[15]`` and the three edge
arrays ``crz_ldpc_edge_row``, ``crz_ldpc_edge_col`` and ``crz_ldpc_edge_shift``, in the same
order as the package, together with the constants ``CRZ_LDPC_Z``, ``CRZ_LDPC_ROWS``,
``CRZ_LDPC_COLS``, ``CRZ_LDPC_INFO_COLS``, ``CRZ_LDPC_SHORTEN`` and ``CRZ_LDPC_EDGES``.

Checking the table
------------------

``dv/scripts/ldpc_check.py`` reads both files and checks them without using the construction
script. It exits with a non-zero status on any failure.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Agreement
     - The package and the header hold the same shifts, schedule and edge lists
   * - Edge list
     - Every nonzero circulant appears once, grouped by layer in schedule order
   * - Column weights
     - Every information column has weight 3 or more
   * - Parity part
     - Column 137 and the staircase exactly as in the structure table
   * - Schedule spacing
     - Two layers that share a block column are at least 3 layers apart, cyclically
   * - Girth
     - No 4-cycle (exact test on the shifts), and the number of 6-cycles is reported
   * - Rank
     - The 3,840 x 3,840 parity part has full rank over GF(2)
   * - Encoding
     - Random shortened words encoded by the rule above have a zero syndrome under the
       expanded ``H``

Run it from the repository root:

.. code-block:: text

   python3 dv/scripts/ldpc_check.py

It passes on the committed table, reports girth 8 and finishes in a few seconds.
