Read output
===========

The read output (``crz_read_output``) turns decoded sectors into read data and status. It owns the
two-slot output buffer that the LDPC decoder writes, removes the parity and the shortened bits,
runs the modulation decoder and the CRC check, and sends one status per read gate in sector order.

Output buffer
-------------

Each slot holds the hard decisions of block columns 0 to 136 of one codeword, one 256-bit word per
column, with codeword bit 256c + i in bit *i* of word *c*. A slot is a single-port RAM of 137 words
of 256 bits (one ``fakeram7_256x256`` macro), so the decoder can write one slot while the other is
read. The decoder writes a slot only after the sector manager has allocated it, and the read
output returns the slot to the sector manager (``free_valid``) as soon as it has read the last
column, before the sector's data has left the port.

Sector sequence
---------------

Descriptors arrive from the sector manager in sector order, one per read gate, and are taken one
at a time. A descriptor without data produces its status at once. For a descriptor with data, the
read output reads the columns of its slot in order and extracts one pair of codewords per clock.
Pair *t* (0 to 1,024) holds codewords 2t and 2t+1, which start at codeword bit 222 + 34t. Within a
codeword, the bit that was recorded first becomes bit 16 of the 17-bit code. Two modulation
decoders turn the pair into two 16-bit words, which form one 32-bit user word with the first
recorded bit in bit 0, as in the user-data packing of the interface. Pairs 0 to 1,023 are the 1,024
data words. Pair 1,024 is the received CRC and is not sent.

The data words go through a 24-word FIFO to the read data port. A pair is started only when the
FIFO has room for it and for every pair still in the extraction stage and the decoders, so
backpressure never loses a word. Without backpressure a pair's FIFO room can be used again 20
clocks after the pair is started, and the FIFO is deeper than that round trip, so the port sends
one word per clock. TLAST is set on word 1,023, the last of the sector.

While the read data port is stalled, the FIFO fills and the column reads stop, so the slot being
read and the slot behind it both stay allocated. The sector manager then holds the stop times of
the sectors that wait for a slot, so that a stall alone never makes a sector uncorrectable (see
:doc:`sector_manager`, Read-data stall).

The CRC of the 1,024 data words is computed as they enter the FIFO and compared with the received
CRC. After the last word has been accepted, the status is sent with the fields of the descriptor
and this result:

.. list-table::
   :header-rows: 1

   * - Descriptor
     - Result
   * - No data
     - The descriptor's result (a descriptor without data never reports ``GOOD``)
   * - Data, cut off by a soft reset
     - ``ABORTED``
   * - Data, zero syndrome and matching CRC
     - ``GOOD``
   * - Data, any other case
     - ``UNCORRECTABLE``

The rule that only a zero syndrome with a matching CRC gives ``GOOD`` sits in one small module
(``crz_status_judge``). It is proved with SymbiYosys and checked by a concurrent assertion on
every status that leaves the unit.

Soft reset
----------

A soft channel reset stops the column reads. Pairs already in the decoders are finished. If at
least one word of the sector has entered the FIFO, the packet is padded with zero words up to word
1,023, which carries TLAST, so the controller never sees a packet without its end. The sector's
status then reports ``ABORTED``. This also holds when the reset begins in the clock in which the
last pair leaves the modulation decoders, although no word is then missing. A reset that begins
later leaves the status as judged. If no word had entered the FIFO, only the ``ABORTED`` status is
sent. A status that is already waiting for ``tready`` when the reset begins is sent unchanged. The
slot of an interrupted sector is not returned, because the sector manager frees every slot during
the reset. Descriptors are not accepted while the reset lasts.

Latency
-------

The table gives the timing of a sector with data when the read data port and the status port are
always ready and no write status is waiting. Clocks count from the clock edge at which the read
output accepts the descriptor, and every event is the clock edge at which it is sampled.

.. list-table::
   :header-rows: 1

   * - Event
     - Clock
   * - Pair *t* started
     - 6 + *t*
   * - First word accepted (word 0)
     - 25
   * - Slot returned (``free_valid``)
     - 1,003
   * - Last word accepted (word 1,023)
     - 1,048
   * - Status valid at the read output
     - 1,050
   * - Status accepted at the chip's status port
     - 1,051

A word leaves 19 clocks after its pair is started. Most of that time is the modulation decoder,
whose latency is 17 clocks (see :doc:`modulation`). The status follows the last word by 3 clocks at
the chip's status port. The read output raises its own status valid in the clock after the last
word is accepted, and the status merge adds one register.

Under backpressure, a pair is started only while fewer than 24 of the pairs started so far have not
yet left the read data port, and the slot is returned 3 clocks after pair 994 is started. The
status still follows the last word by the same 3 clocks. The out_sector test checks the first
word, the slot return, the packet length and the status clock against these figures.

Operating limits
----------------

Column reads stop once the column queue and the read in flight reach 2, so the third entry of the
column queue is never written. ``a_column_queue_never_full`` in the cover module asserts it, and
the storage could be removed.
