RAM wrappers
============

Every memory in the design is reached through one of two wrappers in
``rtl/ram/``. Both are parameterized by ``WORDS`` (at least 2) and ``WIDTH``
and have no reset. An array of at most 4,096 bits is built from flops inside
the wrapper. A larger array is tiled from ASAP7 macros, which are single-port
or 1R1W and have no usable write mask. With ``ALWAYS_MACRO`` set, a smaller
array is tiled from macros too. The LDPC decoder sets it on its memories, so
that a build at a reduced lifting size keeps the product's macros.

Ports
-----

.. list-table:: ``crz_ram_sp``
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Meaning
   * - ``clk``
     - 1
     - in
     - clock
   * - ``en``
     - 1
     - in
     - access in this clock
   * - ``we``
     - 1
     - in
     - write when ``en`` is 1, read otherwise
   * - ``addr``
     - ``$clog2(WORDS)``
     - in
     - word address
   * - ``wdata``
     - ``WIDTH``
     - in
     - write data
   * - ``rdata``
     - ``WIDTH``
     - out
     - read data, one clock after the read

.. list-table:: ``crz_ram_1r1w``
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Meaning
   * - ``clk``
     - 1
     - in
     - clock
   * - ``re``
     - 1
     - in
     - read in this clock
   * - ``raddr``
     - ``$clog2(WORDS)``
     - in
     - read address
   * - ``rdata``
     - ``WIDTH``
     - out
     - read data, one clock after the read
   * - ``we``
     - 1
     - in
     - write in this clock
   * - ``waddr``
     - ``$clog2(WORDS)``
     - in
     - write address
   * - ``wdata``
     - ``WIDTH``
     - in
     - write data

Behaviour
---------

A read presents the word on ``rdata`` in the next clock. In ``crz_ram_sp``
the value is held while ``en`` stays low, and it is undefined in the clock
after a write, so a write never returns data. In ``crz_ram_1r1w`` the value
is held until the next read, and writes do not disturb it. A read and a write
of the same address in one clock of ``crz_ram_1r1w`` return the old word.
Addresses at or above ``WORDS`` must not be used. Contents after reset are
undefined.

Macro tiling
------------

Above 4,096 bits, or at any size with ``ALWAYS_MACRO``, the wrapper picks one
macro shape for the whole array. For
every shape in the table it computes ``ceil(WORDS / depth) * ceil(WIDTH /
width)`` macros and multiplies by the shape's footprint, which is the LEF size
grown by the 2 um placement halo on each side. The shape with the smallest
total wins, and on a tie the earlier row of the table wins. The address bits
above the macro depth select a row of macros, and only that row is enabled.
The wrapper registers the row of each read and selects that row's output in
the next clock. Unused high bits of a macro word are written as zero.

.. list-table:: Single-port shapes, in table order
   :header-rows: 1

   * - Macro
     - Words x bits
     - Footprint with halo (um)
   * - ``fakeram7_256x256``
     - 256 x 256
     - 37.25 x 88.00
   * - ``fakeram7_64x256``
     - 64 x 256
     - 37.25 x 50.80
   * - ``fakeram7_2048x39``
     - 2048 x 39
     - 24.33 x 170.60
   * - ``fakeram7_128x64``
     - 128 x 64
     - 20.72 x 25.60
   * - ``fakeram7_256x32``
     - 256 x 32
     - 12.36 x 46.00
   * - ``fakeram7_256x34``
     - 256 x 34
     - 12.93 x 46.00
   * - ``fakeram7_64x21``
     - 64 x 21
     - 9.51 x 15.20
   * - ``fakeram7_64x25``
     - 64 x 25
     - 17.11 x 10.00
   * - ``fakeram7_64x28``
     - 64 x 28
     - 18.63 x 10.00

.. list-table:: 1R1W shapes, in table order
   :header-rows: 1

   * - Macro
     - Words x bits
     - Footprint with halo (um)
   * - ``fakeregfile_128x64``
     - 128 x 64
     - 12.36 x 37.60
   * - ``fakeregfile_64x64``
     - 64 x 64
     - 12.36 x 32.00
   * - ``fakeregfile_32x46``
     - 32 x 46
     - 10.08 x 20.80

The 1R1W wrapper always uses the register files, because every size can be
tiled from them. A deep 1R1W array costs many small macros, so a unit that
needs a large buffer with one read and one write per clock should bank
``crz_ram_sp`` instances on its own address bits instead.

.. list-table:: Examples of the rule
   :header-rows: 1

   * - Wrapper
     - Words x bits
     - Result
   * - ``crz_ram_sp``
     - 1024 x 32
     - 4 rows of ``fakeram7_256x32``
   * - ``crz_ram_sp``
     - 256 x 100
     - 3 columns of ``fakeram7_256x34``
   * - ``crz_ram_sp``
     - 300 x 70
     - 5 rows by 3 columns of ``fakeram7_64x25``
   * - ``crz_ram_sp``
     - 64 x 256
     - 10 columns of ``fakeram7_64x28``
   * - ``crz_ram_sp``
     - 2048 x 8
     - one ``fakeram7_2048x39``
   * - ``crz_ram_1r1w``
     - 32 x 200
     - 5 columns of ``fakeregfile_32x46``

Checker
-------

``crz_ram_checker`` is bound into both wrappers outside synthesis. It asserts that every access
(``en`` of ``crz_ram_sp``, and ``re`` and ``we`` of ``crz_ram_1r1w`` on their own) uses an
address below ``WORDS``. The assertion exists only when ``WORDS`` is not a power of two, because
otherwise the address port cannot name a word past the end. Each port is checked from the clock
after it is first seen idle. The wrappers have no reset, and their controls are undefined until
the reset of the driving unit has taken effect, so accesses before that are not checked.

Simulation models
-----------------

The macros are simulated with the project's own models in ``rtl/ram/sim/``,
listed in ``rtl/ram/sim_models.f``. Synthesis reads the PDK's Liberty and LEF
views instead, so the models are not in ``rtl/ram/ram.f``. A model registers
its read data one clock after the address. The single-port model drives X on
``rd_out`` after a write, and the register-file model returns the old word
when a read meets a write to the same address. These are assumptions about the
macros, because the PDK views carry only timing.

Test
----

``dv/unit/ram_wrappers`` drives random reads and writes into 9 single-port and
10 1R1W shapes for 20,000 clocks each (three of them the decoder's memories at
a lifting size of 8, built with ``ALWAYS_MACRO``), checks every read against a behavioural
array, and checks that each shape was tiled as the rule above predicts. Reads
are biased towards a few addresses so that reads meet recent writes and, in
the 1R1W case, writes to the same address in the same clock.
