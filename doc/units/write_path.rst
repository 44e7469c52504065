Write path
==========

The write path (``crz_write_path``) takes sector data from the controller over AXI4-Stream,
encodes it completely into one of two sector buffer slots, and writes it to the medium when the
write gate rises. A sector passes through these steps:

1. CRC-32 over the 4,096 data bytes (``crz_crc32``).
2. The rate-16/17 modulation encoder (``crz_mod_encoder``, two instances, one per 16-bit half of
   an AXI word).
3. The systematic QC-LDPC encoder, which accumulates the information syndrome one block column at
   a time and then solves the 15 parity blocks.
4. The serializer, which emits the sector fields with the parity groups placed between the
   codewords.
5. The NRZI precoder and the pattern-dependent write precompensation.

The modulation code is described in its own page, and the LDPC code, its table and its encoding
rule in the LDPC code page. This page gives what lies between them and around them.

Sector contents
---------------

The user bit stream *u* is built from the 1,024 AXI words as given in the interface
specification: byte *b* of the sector is bits 8(*b* mod 4)+7 to 8(*b* mod 4) of word *b*/4, and
every byte is taken least significant bit first, so bit *i* of word *n* is ``u[32n + i]``. The
CRC-32 is the standard reflected CRC-32 (polynomial ``0x04C11DB7``, initial value
``0xFFFFFFFF``, reflected input and output, final xor ``0xFFFFFFFF``) over the 4,096 bytes. Its
value is appended as a 1,025th word, so CRC bit *i* is ``u[32768 + i]``.

Modulation word *m* (0 to 2,049) takes ``u[16m]`` to ``u[16m + 15]`` with ``u[16m]`` as its bit
15. Its codeword bits, bit 16 first, form ``v[17m]`` to ``v[17m + 16]``. The LDPC codeword holds
222 zeros followed by *v* in its information part, and the encoder appends the parity bits
``p[0]`` to ``p[3839]``.

Data field layout
-----------------

The data field contains 38,690 bits: 128 blocks of 302 bits, then the last two codewords. A block
holds 16 codewords, and a parity group of two bits follows each of its first 15 codewords:

.. code-block:: text

   cw, p p, cw, p p, ..., cw, p p, cw

Block *b* holds codewords 16 *b* to 16 *b* + 15 and parity groups 15 *b* to 15 *b* + 14. Group
*g* is ``p[2g]`` followed by ``p[2g + 1]``. Codewords 2,048 and 2,049 end the field, with no
parity after them. For example, the field starts with codeword 0 (17 bits), ``p[0]``, ``p[1]``,
codeword 1, ``p[2]``, ``p[3]``, and block 1 starts at data bit 302 with codeword 16.

The sector written on the medium is, in code bits *c* and in recording order:

.. list-table::
   :header-rows: 1

   * - Field
     - First bit
     - Bits
     - Content
   * - Preamble
     - 0
     - 160
     - 0, 1, 0, 1, ...
   * - Sync mark A
     - 160
     - 32
     - ``SYNC_MARK_A``, bit 31 first
   * - Gap
     - 192
     - 160
     - 0, 1, 0, 1, ...
   * - Sync mark B
     - 352
     - 32
     - ``SYNC_MARK_B``, bit 31 first
   * - Data
     - 384
     - 38,690
     - as above
   * - Postamble
     - 39,074
     - 24
     - 0, 1, 0, 1, ...

Precoder and precompensation
----------------------------

The NRZ bit is ``x(k) = c(k) xor x(k-1)`` with ``x(-1) = 0`` at every sector. The
precompensation code of bit *k* is 0 when ``c(k) = 0``. When ``c(k) = 1`` it is entry *h* of the
table ``cfg.bank[tag.bank].wr.precomp``, where *h* is the 3-bit number with ``c(k-1)`` as bit 0,
``c(k-2)`` as bit 1 and ``c(k-3)`` as bit 2. Bits before the first preamble bit count as
``c = 0``. Every code is 0 while ``cfg.glb.precomp_enable`` is 0. The bank is the one carried by
the gate's tag at its start, and the table is read from it throughout the sector.

Limits of the written data field
--------------------------------

The modulation code keeps MTR 4, *k* 14 and *I* 15 across codeword boundaries. A parity group adds
two unconstrained bits between two codewords, and it places one bit in each interleave because
it is two bits long. The worst cases inside the data field are:

.. list-table::
   :header-rows: 1

   * - Constraint
     - Limit
     - Worst case
   * - MTR *j*
     - 5
     - 2 trailing ones of a codeword, a parity group of 11, and 1 leading one
   * - *k*
     - 16
     - 7 trailing zeros, a parity group of 00, and 7 leading zeros
   * - *I*
     - 16
     - 8 zeros at the end of one interleave of a codeword, the parity bit of that interleave,
       and 7 zeros at the start of the next codeword's part of the same interleave

Interleaves are counted by bit position, and the data field starts at an even position. These
limits hold only inside the data field. At its two edges the field meets sync mark B and the
postamble, which are fixed patterns. The testbench monitor ``crz_write_field_monitor`` recovers
*c* from the written NRZ bits of every sector and checks these three limits.

Write port timing
-----------------

A write starts when an accepted gate start (``gate.start``) finds an encoded sector in the buffer.
``wr_enable`` rises 3 clocks after the clock in which ``gate.start`` is high, with the first
preamble bit in lane 0. From then on ``LANES`` bits per clock are sent without a gap, for 4,888
clocks at 8 lanes and 9,775 clocks at 4 lanes. In the last clock only the first 2 lanes carry
sector bits, and the other lanes carry ``wr_nrz = 0`` and code 0. After the last clock
``wr_enable`` is low and every bit and code is 0.

If ``gate.gate`` is low in a clock while the sector is still being sent, ``wr_enable`` and every
bit and code are 0 from the next clock, and the gate reports ``GATE_ERROR``. A gate that falls
while the last clock of the sector is on the port has written the whole sector.

Data input and buffer
---------------------

``wr.tready`` is high when the next packet has somewhere to go. Words of a packet that is stored
are accepted at one per clock for as long as the controller offers them. ``tready`` is low in
these cases:

* Both slots hold sectors (encoded, being encoded, or being written).
* The encoder is still finishing the previous sector. This lasts about 36 clocks after its TLAST.
* For one clock after the 1,024th word, while the CRC word enters the encoder.
* During a hard reset, during the 16 clocks of a soft reset, and for up to 19 clocks after a soft
  reset while the modulation encoders drain. A packet that is being discarded is still taken
  during those 19 clocks.

When the words arrive every clock, the encoder finishes a sector 1,061 clocks after its first
word, and the slot is ready one clock later. One slot can be filled while the other is written.

Pairing packets with gates
--------------------------

Gates and packets are paired by order. Every gate that the gate unit reports (an accepted start or
an ignored rise) is paired with exactly one packet. The first gate after a reset is paired with
the first packet that starts after that reset. The pair's outcome depends on where the packet is
when its gate arrives.

.. list-table::
   :header-rows: 1

   * - Packet when its gate arrives
     - Accepted gate
     - Ignored gate
   * - Encoded, correct length
     - Written. ``GOOD``, or ``GATE_ERROR`` if the gate falls early.
     - Discarded. The gate's ``ignore_result``.
   * - Ended with a length other than 1,024 words
     - Not written. ``LENGTH_ERROR``.
     - The gate's ``ignore_result``.
   * - Arriving, or received and still encoding
     - Not written. ``UNDERRUN``. The rest of the packet is discarded through its TLAST.
     - The gate's ``ignore_result``. The rest is discarded through its TLAST.
   * - Not started
     - Not written. ``UNDERRUN``. The packet is discarded through its TLAST when it arrives.
     - The gate's ``ignore_result``. The packet is discarded when it arrives.

A packet is too short when TLAST comes before word 1,024, and too long when word 1,024 has no
TLAST. A long packet is accepted and discarded through its TLAST. The first outcome that reaches
a pair decides it, so a gate that underran on a packet that later turns out too long still
reports ``UNDERRUN``.

As an example, take packets A, B and C and their gates. Gate A rises 100 clocks before packet A
has been encoded. Nothing is written, gate A reports ``UNDERRUN`` and packet A is discarded when
it completes. Gate B then writes packet B and gate C writes packet C. Had gate A risen before
packet A started, packet A would have been discarded in the same way on its arrival.

Status and bank release
-----------------------

Every paired gate produces one status with ``write = 1``, ``seq`` from ``gate.seq``, ``zone`` from
``gate.tag.zone`` and the result above, in gate order. The other fields are 0. A status is
produced when its gate arrives (``UNDERRUN``, ``LENGTH_ERROR``, ignored gates), when the last
clock of its sector enters the port (``GOOD``), or when writing stops (``GATE_ERROR``,
``ABORTED``).

``release_bank_valid`` pulses for one clock, with the gate's bank on ``release_bank``, once per
accepted gate. The pulse comes one clock after the status is decided, so at the end of the write
for a written sector and one clock after the gate start for a gate that writes nothing. Ignored
gates do not pulse.

Status queue
------------

Statuses wait for ``status.ready`` in a queue of 4 entries, in gate order. Because the gates come
from the controller and can't be held back, no queue depth covers a status port that is held off
for an unlimited time. A status is therefore dropped when it is decided in a clock in which the
queue holds 4 statuses and ``status.ready`` is low. The queued statuses keep their order and
contents. Every dropped status has these effects:

* ``status_lost`` is high for one clock, in the clock after the drop.
* The control unit sets the sticky interrupt cause ``WR_STATUS_LOST`` (bit 12 of ``IRQ_STATUS``),
  and ``irq`` rises if bit 12 of ``IRQ_ENABLE`` is set.
* The statistics counter read as ``STAT_WR_STATUS_LOST`` counts it.

The interrupt cause and the counter are updated by the third clock after the drop. The gate of a
dropped status still releases its bank, and its sequence number is missing from the status
stream, so you can tell which gates lost their statuses. The ``ABORTED`` status of a write
stopped by a soft reset is dropped and reported in the same way when it finds the queue full. A
hard reset empties the queue without reporting.

At the top level the status merge holds one more status in its output register. While the
controller holds ``m_axis_st_tready`` low and no read status is waiting, the block keeps the
first 5 write statuses, and the sixth and every later one is dropped until the port takes a
status. A written sector ends at most once per sector time (4,888 clocks at 8 lanes), but a gate
that writes nothing (``UNDERRUN``, ``LENGTH_ERROR``, an ignored gate) is decided when it rises,
so such gates can fill the queue within about 50 clocks.

Resets
------

A hard reset (``rst_n`` low) empties both slots, stops a write at once and clears the pairing.
The controller's AXI link is reset with the block, so no discard continues past a hard reset.

A soft channel reset (``cfg.chan_rst``) keeps the AXI protocol:

* A write in progress stops in the next clock and reports ``ABORTED``. Every status still in the
  queue is changed to ``ABORTED``.
* Both slots are emptied, including encoded sectors waiting for their gates, and pairing starts
  again with the next packet.
* A packet that was partly accepted (at least one word and no TLAST yet) is discarded through its
  TLAST. A packet that had not started is kept and is paired with the first gate after the reset.
* ``tready`` is low while ``chan_rst`` is high.

For example, if a soft reset comes while gate N is writing packet N and packet N+1 is half
received, gate N reports ``ABORTED``, the rest of packet N+1 is discarded, and the next gate
writes packet N+2.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Channel clock and synchronous reset
   * - ``cfg``
     - in
     - ``crz_cfg_if.unit``
     - Precompensation tables of both banks, ``glb.precomp_enable`` and ``chan_rst``
   * - ``gate``
     - in
     - ``crz_gate_if.dst``
     - Qualified write gate: ``gate``, ``start``, ``ignore``, ``ignore_result``, ``tag``,
       ``seq``
   * - ``wr``
     - in
     - ``crz_axis_if.dst``, 32
     - Write data, 1,024 words per packet, TLAST on the last
   * - ``wr_nrz``
     - out
     - ``LANES``
     - NRZ bits, lane 0 first
   * - ``wr_precomp``
     - out
     - ``LANES`` x 3
     - Precompensation code of each bit
   * - ``wr_enable``
     - out
     - 1
     - High while the sector's bits are sent
   * - ``status``
     - out
     - ``crz_status_if.src``
     - One write status per gate
   * - ``release_bank_valid``, ``release_bank``
     - out
     - 1, 1
     - Bank release, once per accepted gate
   * - ``status_lost``
     - out
     - 1
     - One clock per status dropped at a full status queue

Internal units
--------------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``crz_crc32``
     - CRC-32 of one AXI word per clock
   * - ``crz_write_encoder``
     - Modulation encoders, block column assembly, information syndrome, parity solution
   * - ``crz_write_serializer``
     - Field sequencing, parity placement, precoder, precompensation, write port registers
   * - ``crz_ram_sp``
     - Per slot, a code RAM of 1,024 words of 34 bits (two codewords). The 1,025th pair of each
       slot is held in a register.
   * - ``crz_ram_1r1w``
     - The row RAM of 32 words of 256 bits, 16 per slot, which holds the syndrome rows while a
       sector is encoded and its parity blocks after that

``crz_crc32`` has the ports ``clk``, ``rst_n``, ``clear``, ``valid``, ``data[31:0]`` (byte 0 in
bits 7 to 0) and ``crc[31:0]``. ``clear`` restarts the CRC and may come with the first word.
``crc`` is the final, inverted value of every word taken so far, and it is valid in the clock
after the last word.

Every information column has weight 3. For each completed block column the encoder adds its
three circulants to the syndrome rows in the row RAM, one circulant per clock, by reading the row,
adding the rotated block and writing it back. A row reads as zero until the sector first writes
it, so the RAM is never cleared. Block columns complete at least 7 clocks apart, so an update
never meets a row that is still being written. The sum of all syndrome rows is kept in a register
for the first parity block.

The parity blocks are then solved in 15 clocks in the order given by the LDPC code page. Step
*k* reads syndrome row *k* for the next step and writes parity block *k* over row *k* - 1, which
it no longer needs, so block 0 is stored in row 14. The row 14 check is asserted on every sector
against a register copy of that syndrome row, which is used by the checker only and is removed
in synthesis.

The encoder has the read port of the row RAM whenever it reads. The serializer reads the parity
of the slot being written in the other clocks, and its spare parity block covers the wait, which
is at most 14 clocks.

Verification
------------

The bound checker ``crz_write_path_checker`` asserts the following in every simulation:

* The AXI source holds TVALID, TDATA and TLAST until TREADY, and TREADY is low in either reset.
* The status stream holds a status until it is taken. A status decided while the queue is full
  and not being read is dropped with ``status_lost``, and ``status_lost`` is never raised
  otherwise.
* Every gate gets exactly one status, and no status is produced without a gate.
* Every accepted gate releases its bank exactly once.
* At most one slot is being written, a new packet only takes a free slot, and the serializer only
  runs on the slot being written.
* The write port carries only zeros while ``wr_enable`` is low.
* The parity of every encoded sector satisfies base row 14, which the parity solution does not
  use.
* The serializer's bit queue never runs dry in the data field, and the next parity block is
  loaded before it is needed.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Contents
   * - ``dv/unit/write_crc``
     - Four known vectors and eight random sectors against a bytewise reference, with random
       gaps between words
   * - ``dv/unit/write_path``
     - 8 lanes, seeds 1 to 3. Four random sectors back to back at the minimum gate gap, then the
       error cases and the resets below, with random AXI valid gaps and status backpressure.
       Last, ``status.ready`` is held low while seven ignored gates finish. The first 4 statuses
       must come out in order once it is released, and ``status_lost`` must pulse exactly 3
       times.
   * - ``dv/unit/write_path_4``
     - The same at 4 lanes, seed 1
   * - ``dv/unit/write_encode_time``
     - Three sectors at one word per clock, encoded within 1,100 clocks, with 1,025 code words
       and 15 parity words stored for each

The error cases are an underrun before the packet starts, a packet of 1,000 words, a packet of
1,030 words, an ignored gate, a gate that falls after 2,000 clocks, and an underrun while the
packet arrives. The reset cases are a soft reset during a write with the next packet half
received, a soft reset between packets, and a hard reset in the middle of a packet with the next
packet offered in the first clock after the reset. Every written sector is compared bit for bit,
NRZ bits and precompensation codes, with a reference in the testbench that ranks the modulation
codewords by scanning all 17-bit values, computes the parity from the base matrix, and checks
every one of the 3,840 parity checks of the codeword before it is used. The same sectors are
compared with the project's C model of the write path. Each status is compared with the expected
result, and ``crz_write_field_monitor`` checks the data field limits above on every sector.
