Interface specification
=======================

Cierzo-RDC connects to the analog front end (AFE) on one side and to the disk controller on the
other. It is delivered as two top modules with flat ports: ``crz_rdc8`` takes eight samples per
clock (3.4 GS/s at 425 MHz) and ``crz_rdc4`` takes four (1.7 GS/s). Both have the same ports
except for the widths that scale with the lane count (``LANES`` below). Everything that is seen
at these ports and in the registers is specified here. The unit pages describe how the block
reaches that behaviour.

Ports
-----

Every port is synchronous to ``clk``. Within a clock, lane 0 carries the earliest sample or bit.

.. list-table::
   :header-rows: 1
   :widths: 22 6 14 58

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Channel clock, 425 MHz. It is the interpolated sampling clock divided by ``LANES``. APB
       uses it as PCLK.
   * - ``rst_n``
     - in
     - 1
     - Synchronous active-low reset of the whole block.
   * - ``adc_data``
     - in
     - LANES x 6
     - ADC samples, two's complement. Lane *i* is in bits [6i+5:6i]. A sample arrives every clock
       and the read gate qualifies it.
   * - ``afe_gain_code``
     - out
     - 8
     - VGA gain code, dB-linear with 0.1 dB per step. Code 128 is the nominal gain.
   * - ``afe_phase_code``
     - out
     - 7
     - Phase-interpolator code, 128 steps per bit period. A larger code samples later. The code
       wraps, so a change from 127 to 0 is a step of +1.
   * - ``afe_ta_flag``
     - out
     - 1
     - Thermal-asperity flag, asserted while the front end detects an asperity.
   * - ``wr_nrz``
     - out
     - LANES
     - NRZ write bits. A 1 records magnetization +1.
   * - ``wr_precomp``
     - out
     - LANES x 3
     - Write precompensation code of each bit (lane *i* in bits [3i+2:3i]). The transition of a
       bit is delayed by code x T/32. The code is 0 on a bit without a transition.
   * - ``wr_enable``
     - out
     - 1
     - Write current enable. It is high exactly while a sector's bits are on ``wr_nrz``.
   * - ``rd_gate``
     - in
     - 1
     - Read gate. One assertion frames one sector.
   * - ``wr_gate``
     - in
     - 1
     - Write gate. One assertion frames one sector.
   * - ``s_axis_wr_*``
     - in
     - 32
     - AXI4-Stream sector write data (``tvalid``, ``tready``, ``tdata``, ``tlast``).
   * - ``m_axis_rd_*``
     - out
     - 32
     - AXI4-Stream sector read data (``tvalid``, ``tready``, ``tdata``, ``tlast``).
   * - ``m_axis_st_*``
     - out
     - 64
     - AXI4-Stream sector status (``tvalid``, ``tready``, ``tdata``). Every transfer is one
       complete status, so the stream has no ``tlast``.
   * - ``paddr`` .. ``pslverr``
     - 
     - 
     - APB4 completer: ``paddr`` [15:0], ``psel``, ``penable``, ``pwrite``, ``pwdata`` [31:0],
       ``pstrb`` [3:0], ``pprot`` [2:0], ``pready``, ``prdata`` [31:0], ``pslverr``.
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of the enabled interrupt causes.

Clock and reset
---------------

The block has one clock domain. Because ``clk`` is derived from the interpolated sampling clock,
its period moves with the phase code. The timing loop limits a phase-code change to
PHASE_STEP_MAX = 2 x LANES codes per clock (16 at 8 lanes, 8 at 4 lanes) in every clock, a soft
channel reset included. The shortest clock period is therefore 63/64 of the nominal period in
both builds, shortened further by the largest frequency offset of 1000 ppm to 2.314 ns against
2.353 ns. The constraints in ``syn/`` carry this difference as 40 ps of clock uncertainty.

``rst_n`` resets every control register. Ports return to their idle values in the clock after
``rst_n`` is sampled low: ``wr_enable`` low, every ``tvalid`` low, ``pready`` low, ``irq`` low,
the gain and phase codes at their reset values. No port accepts a transfer while ``rst_n`` is low
(``s_axis_wr_tready`` is low). An APB access or a gate rise in the first clock after reset ends is
handled normally, with one exception: a gate that is already high when the reset ends is
ignored, without a status, until it falls.

The soft channel reset (the ``CHAN_RESET`` bit of the ``CONTROL`` register) empties the datapath
and keeps the registers, the zone table and the statistics. It lasts 16 clocks. Because the AXI
links are not reset, their protocol is kept:

* A read data packet that has started is padded with zero words to its 1,024th word, which
  carries TLAST. Its status reports ``ABORTED``.
* Every gate that is owed a status receives one with result ``ABORTED``, in gate order.
* Write data is discarded up to the next TLAST only if a write packet was partly accepted when
  the reset began. A packet that had not started is kept for the next write gate.
* A gate that is high when the soft reset ends is ignored, without a status, until it falls.
* ``s_axis_wr_tready`` is low during the 16 clocks and for up to 19 clocks after them
  (:doc:`units/write_path`, Data input and buffer).

Sector format
-------------

A sector on the medium is the following sequence of code bits *c*. The NRZ bits written are
x(k) = c(k) xor x(k-1), starting from x(-1) = 0 at every write gate rise. The read side
recovers c(k) = x(k) xor x(k-1), so the polarity of the read signal does not matter.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - Preamble
     - 160
     - c = 0, 1, 0, 1, ... (a 2T pattern in NRZ)
   * - Sync mark A
     - 32
     - ``SYNC_MARK_A`` = 0x31EE6C16, bit 31 first
   * - Gap
     - 160
     - c = 0, 1, 0, 1, ...
   * - Sync mark B
     - 32
     - ``SYNC_MARK_B`` = 0xC27B0352, bit 31 first
   * - Data
     - 38,690
     - 2,050 modulation codewords of 17 bits with 3,840 LDPC parity bits interleaved
   * - Postamble
     - 24
     - c = 0, 1, 0, 1, ...
   * - Total
     - 39,098
     - 4,887.25 clocks at 8 lanes, 9,774.5 clocks at 4 lanes

The gap is longer than the longest erased span (a 128-bit defect plus guard bands of 16 bits on
each side), so one defect cannot hide both sync marks.

The data field is 128 blocks of 302 bits followed by the last two codewords (34 bits). A block is
16 codewords, with a group of two parity bits after each of its first 15 codewords. Parity group
*g* carries parity bits p(2g) and p(2g+1). Block *b* holds codewords 16b to 16b+15 and parity
groups 15b to 15b+14.

User data, CRC and modulation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A sector carries 4,096 bytes, sent as 1,024 AXI words. Byte *b* is word b/4, bits
[8(b mod 4)+7 : 8(b mod 4)]. The user bit stream *u* is the bytes in order, each byte least
significant bit first. The CRC is the standard reflected CRC-32 (polynomial 0x04C11DB7, initial
value 0xFFFFFFFF, reflected input and output, final XOR 0xFFFFFFFF) over the 4,096 bytes. Its
value follows as four bytes, least significant byte first, giving 32,800 bits of *u*. In other
words, bit *i* of AXI word *w* is u(32w + i), and the CRC value is word 1024 in the same packing.

The rate-16/17 modulation code takes u in 16-bit words. Word *m* is u(16m) .. u(16m+15), with
u(16m) as its most significant bit. Its 17-bit codeword is recorded from bit 16 down to bit 0.
The code and its run-length limits are described in :doc:`units/modulation`.

The LDPC codeword has 38,912 bits in 152 block columns of 256. Codeword bit *j* is in block
column j/256. Bits 0 to 221 are known zeros that are never recorded (shortening). Bits 222 to
35,071 are the 34,850 modulation-coded bits in recording order, and bits 35,072 to 38,911 are
the parity bits p(0) to p(3,839). The code is described in :doc:`units/ldpc_code`.

Gates
-----

The controller frames each sector with one assertion of ``rd_gate`` or ``wr_gate``. A gate must
stay low for at least 8 clocks between sectors. A read gate stays high for the sector's length
(4,888 clocks at 8 lanes, 9,775 clocks at 4 lanes) or longer. A write gate stays high for at least
4,890 clocks at 8 lanes and 9,777 at 4 lanes, the sector's length plus 2, because ``wr_enable``
rises 5 clocks after the gate and writing stops when the gate, seen 2 clocks behind the pin, is
low (:doc:`units/write_path`, Write port timing). On the read side, the first sample of the
sector window is lane 0 of the first clock in which ``rd_gate`` is high. The read path looks for
the preamble and the sync marks inside the window, so the sector need not start at lane 0.

.. list-table:: Gate outcomes
   :header-rows: 1

   * - Case
     - Outcome
   * - A gate rises while the other gate is high
     - The gate is ignored. It gets a status with result ``GATE_OVERLAP``, and the interrupt
       cause ``GATE_OVERLAP`` is set. If both gates rise in the same clock, the read gate is taken and
       the write gate is ignored.
   * - A gate rises while a requested zone load is not complete
     - The gate is ignored with result ``ZONE_NOT_READY``.
   * - A read gate falls before the sector's postamble has been read
     - The sector ends with result ``GATE_ERROR`` and no data.
   * - A write gate falls before the sector has been written
     - Writing stops in the next clock (``wr_enable`` low). Result ``GATE_ERROR``.
   * - A gate is high when a reset ends
     - Ignored until it falls, without a status.

On the write side, ``wr_enable`` rises 5 clocks after the first clock in which ``wr_gate`` is
high, with the first preamble bit on lane 0 of ``wr_nrz``. It stays high for 4,888 clocks at 8
lanes and 9,775 clocks at 4 lanes. In the last of these clocks only the lanes that still carry
sector bits (lanes 0 and 1 in either build) carry data, and the other lanes carry NRZ 0 with
code 0. When the write gate falls early, ``wr_enable`` and every bit and code
are 0 from about 3 clocks after the pin falls.

Every gate that is not ignored by a reset produces exactly one status transfer, with the two
exceptions below. Read statuses come out in read gate order and write statuses in write gate
order. The two directions are merged with alternating priority, so the order between a read
status and a write status is free.

The write side holds at most 4 write statuses that the port has not taken, besides the one in the
port's output register. A write status that is decided while those 4 are waiting and the port
takes none of them is dropped, because write gates can't be held back. The dropped status is
never sent, and its sequence number is missing from the stream. The interrupt cause
``WR_STATUS_LOST`` is set and ``STAT_WR_STATUS_LOST`` counts the status, both by the third clock
after the drop. With ``m_axis_st_tready`` held low and no read status waiting, the first 5
write statuses are kept and every later one is dropped. The exact rule is given in the write
path page.

The read side owes a status to every read gate. The sector manager queues 16 read descriptors
that the read output has not yet taken, besides the one in its output register and the one the
read output is sending. A read status whose record arrives while those 16 are waiting is
dropped, together with its read data, because read gates can't be held back either. No data
packet ever goes out without its status. The interrupt cause ``RD_STATUS_LOST`` is set and
``STAT_RD_STATUS_LOST`` counts the status, both by the third clock after the drop. When
``m_axis_rd_tready`` stays low from the middle of a data packet, the statuses of the 18 gates
from that packet on are kept and every later one is dropped. The exact rule is given in the
sector manager page.

Write data stream
-----------------

The controller sends one packet of exactly 1,024 words per sector, TLAST on the last. The write
path takes at most one word per clock and deasserts ``tready`` while both sector buffer slots are
full. Each accepted write gate is paired with exactly one packet, in order. A sector is written
only when its packet has been received and encoded completely before the gate rises.

.. list-table:: Write errors
   :header-rows: 1

   * - Case
     - Outcome
   * - Write gate rises with no encoded sector ready (underrun)
     - Nothing is written (``wr_enable`` stays low). Result ``UNDERRUN``. The packet paired with
       this gate is discarded through its TLAST, whether it is still arriving or has not started.
   * - Packet of a length other than 1,024 words
     - The packet is discarded and its gate reports ``LENGTH_ERROR`` without writing.
   * - Gate ignored or cut short
     - The paired packet is discarded through its TLAST.

Read data stream
----------------

Every sector that is decoded (result ``GOOD`` or ``UNCORRECTABLE``) sends 1,024 words with TLAST
on the last, in sector order, before its status. The data of an uncorrectable sector is the
decoder's best estimate. Sectors without data (``SYNC_MISSED``, ``OVERRUN``, ``GATE_ERROR``,
``GATE_OVERLAP``, ``ZONE_NOT_READY``, ``ABORTED`` before any word was sent) send the status alone.
The read data port sends one word per clock while ``tready`` is high, except in a packet cut by a
soft reset. The read output finishes the words still in its decoders before it pads, and the port
can pause for up to 3 clocks between the last decoded word and the first zero word. You may hold ``tready`` low
for as long as you like, and the block then follows these rules:

* A sector is reported ``UNCORRECTABLE`` only when it ran out of iterations or out of decoder time
  inside the channel. A sector that is held up only because the read data port is stalled is
  never reported ``UNCORRECTABLE`` on that account.
* Sectors captured before the stall keep their buffer slots. They are decoded and delivered in
  order, with their normal iteration budget, once the port drains.
* A read sector that is framed while no buffer slot is free is not captured and reports
  ``OVERRUN``. With three sectors held, this is every sector framed during the rest of the
  stall.

The statuses of the gates that wait behind a stalled sector are held in a queue of 16 entries.
A stall during which more than 16 read gates are owed a status is outside the specification.

Status stream
-------------

A status is one 64-bit transfer.

.. list-table:: Status word
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [15:0]
     - ``seq``
     - Sequence number of the gate. Read and write gates are numbered separately from 0 after
       ``rst_n``, every gate that gets a status taking the next number. A soft channel reset does
       not restart the numbering.
   * - [19:16]
     - ``zone``
     - Zone whose parameters the sector used. For an ignored gate (``GATE_OVERLAP``,
       ``ZONE_NOT_READY``) the zone that the gate would have taken: the pending bank's zone if a
       bank is loaded and pending, otherwise the active bank's.
   * - [20]
     - ``write``
     - 1 for a write gate, 0 for a read gate.
   * - [24:21]
     - ``result``
     - Result code, below.
   * - [25]
     - ``retained``
     - The sector's samples were kept in the retained slot.
   * - [27:26]
     - ``global_iters``
     - Detector passes used (1 or 2). 0 for a sector without data.
   * - [33:28]
     - ``local_iters``
     - Decoder iterations begun in the final decoder pass (completed layer updates divided by 15,
       rounded up), saturating at 63.
   * - [47:34]
     - ``erased_bits``
     - Data bits marked as erased, saturating at 16,383.
   * - [63:48]
     - ``corrected_bits``
     - Codeword bits, of all 38,912 including parity, whose final decision differs from the sign
       of the channel LLR (an LLR of 0 counts as a 0), saturating at 65,535.

.. list-table:: Result codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - ``GOOD``
     - Decoded with a zero syndrome and a matching CRC. No other sector is ever reported good.
   * - 1
     - ``UNCORRECTABLE``
     - Decoded, but the syndrome is not zero after the iterations allowed or after the decoder
       time that the sector's deadline leaves, or the CRC does not match. Data is sent. A
       sector that was never decoded before its deadline reports it without data.
   * - 2
     - ``SYNC_MISSED``
     - Neither sync mark was found.
   * - 3
     - ``OVERRUN``
     - No buffer slot was free when the sector was framed, because earlier sectors were held
       by a stalled read data port.
   * - 4
     - ``UNDERRUN``
     - Write gate with no encoded sector.
   * - 5
     - ``GATE_ERROR``
     - The gate fell before the sector ended.
   * - 6
     - ``GATE_OVERLAP``
     - The gate rose while the other gate was high, and was ignored.
   * - 7
     - ``ABORTED``
     - The sector was cut off by a soft channel reset.
   * - 8
     - ``LENGTH_ERROR``
     - The write packet did not have 1,024 words.
   * - 9
     - ``ZONE_NOT_READY``
     - The gate rose while a requested zone load was incomplete, and was ignored.
   * - 10
     - ``REDECODE_REFUSED``
     - Reserved. A refused re-decode command sets the ``REDECODE_REFUSED`` interrupt cause and
       sends no status.

Erased bits
^^^^^^^^^^^

``erased_bits`` counts the data bits whose samples the front end flagged as erased. The format
unit turns the flags into up to 16 erasure ranges per sector, and the sector manager sets the
channel LLRs and the a-priori LLRs inside each range, widened by a guard of 8 data bits on each
side, to zero before the decoder or the replay pass reads them. This is done on the live pass, on
the replay pass and on a re-decode. The exact rule is given in :doc:`units/sector_manager`
(Erasure pointers).

Re-decode of the retained sector
--------------------------------

When the decode of a read sector does not converge (it runs out of iterations or of decoder
time) and no sector is retained, its samples are kept and its status has ``retained`` set. A
sector whose decode converged but whose CRC fails also ends ``UNCORRECTABLE``, and it is not
retained. ``RETAIN_STATUS`` then shows ``RETAINED`` and the sector's ``SEQ``
until you release it with ``RETAIN_RELEASE``. A later failure while a sector is retained reports
``retained`` = 0.

To re-decode the retained sector, set ``CONTROL.REDECODE_ALLOWED``, choose the parameters, and
write ``REDECODE`` with ``START`` = 1 and the retained sector's sequence number in ``SEQ``. The
re-decode takes:

* the iteration caps of ``RETRY.MODE`` at the time of the write (extended caps in mode 1, normal
  caps in every other mode),
* the zone parameters of the bank that the next read gate would take. To use another zone, write
  ``NEXT_ZONE`` and wait for ``ZONE_LOADED`` first.

The command is refused, with the ``REDECODE_REFUSED`` interrupt cause and no other effect, when
``REDECODE_ALLOWED`` is 0, when no sector is retained, when ``SEQ`` does not match the retained
sector, or when an earlier re-decode is still running (``RETAIN_STATUS.BUSY``). An accepted
command sets ``BUSY`` until the re-decode's result has been queued.

The result is an ordinary read status with the retained sector's ``seq``, the zone used,
``retained`` = 1 and ``global_iters`` = 1, preceded by its 1,024 data words when it decodes
(results ``GOOD`` and ``UNCORRECTABLE``). It is counted in the statistics like any read status.
The read statuses of gates stay in gate order. The re-decode status is placed among them where the
re-decode ends, so its position relative to the gate statuses is free, but it always follows the
write of ``REDECODE`` that started it.

A re-decode only uses resources that no live sector needs, and every live sector that is framed
while it runs cancels it. A cancelled re-decode restarts from the retained samples when no live
sector is in the channel, so under back-to-back reads it waits for a gap in the traffic. No live
sector is refused or reported differently because of a re-decode. A finished re-decode whose data
waits for the read data port holds one output slot like any decoded sector. A write of
``RETAIN_RELEASE`` while ``BUSY`` is set abandons the re-decode without a status, and a soft
channel reset ends it without a status.

Shared resources
----------------

Where requests meet on one resource inside the block, the outcome is fixed as follows.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Resource
     - Rule
   * - LLR slot (3)
     - A framed read sector takes the lowest free slot. When none is free it reports
       ``OVERRUN``. A re-decode takes a slot only while no live sector holds one, and a live grant
       cancels it.
   * - Sample slot (4, one retained)
     - Taken with the LLR slot. The retained slot is never given to a live sector while retained.
   * - Replay detector
     - Live sectors that wait for a second pass go first by earliest deadline. A re-decode uses
       it only while no live sector holds an LLR slot.
   * - Decoder
     - The ready job with the earliest deadline, chosen when the decoder can take a job. A
       re-decode job has no deadline and is chosen only when no live job is ready.
   * - A-priori slot (2)
     - Live first passes only. A re-decode never takes one.
   * - Output slot (2)
     - Taken by the oldest captured sector without a final result, or by a younger one when that
       sector already holds a slot or both are free. A slot is returned when the read output
       has read it, so a stalled read data port holds both slots.
   * - Descriptor queue, status port
     - Gate order for every read gate. A re-decode status joins where the re-decode ends. Read
       and write statuses are merged with alternating priority.

AFE interface timing
--------------------

The AFE applies a new gain or phase code to the samples that it delivers two clocks later.
Because the phase code never changes by more than PHASE_STEP_MAX codes in one clock (Clock and
reset), a zero-phase start of 64 codes is spread over 4 or 8 clocks.

A hard reset sets the gain code to 128 and the phase code to 0 at once, in the clock after
``rst_n`` is sampled low. A soft reset walks the phase code to 0 instead, so that the step limit
holds. Here reset clock 1 is the clock after the access clock of the ``CONTROL`` write, the first
of the 16 clocks. From reset clock 2 on, the gain code is 128, and the phase code moves by the
shorter way: codes 1 to 63 move down and codes 64 to 127 move up by PHASE_STEP_MAX codes per
clock, and a code within PHASE_STEP_MAX codes of 0 (the wrap counted) moves to 0 in one clock. The
phase code is therefore 0 from reset clock 5 (8 lanes) or 9 (4 lanes) at the latest and at the
end of the 16 reset clocks. ``TIMING_FREEZE`` does not hold the walk, and ``rst_n`` low still
clears the code at once. The rule on the phase accumulator is given in :doc:`units/loops`
(Reset).

At the start of a read
sector the frequency register takes the zone's default frequency and the gain code is kept,
unless the sector's retry mode freezes the loops. The acquisition then moves both codes during
the preamble and the gap field, and the loops close on the decisions after it
(:doc:`units/loops`). ``CONTROL.GAIN_FREEZE`` and ``TIMING_FREEZE`` hold them. Every sector
whose acquisition ends in a frequency load starts its data field with the integral gain of the
timing loop raised above the zone's shifts, four times for the first 192 decision-directed
updates and twice for the next 192, so that a frequency left by a short fit is pulled in early.
The proportional gain and the gain loop keep the zone's shifts.

``afe_ta_flag`` is high in every clock in which a sample leaving the front end carries the
asperity erasure flag. It trails the samples on ``adc_data`` by the front-end latency and the two
alignment registers, 11 clocks at 8 lanes and 17 at 4 lanes. From ``adc_data`` to an FDTS
decision takes 19 clocks at 8 lanes and 25 at 4 lanes.

Configuration
-------------

The APB4 completer runs on ``clk``. ``pready`` is high only in the last clock of an access phase,
and low in every other clock and while ``rst_n`` is low. Register reads and writes and zone-table
writes complete with no wait state. Zone-table reads take one wait state. ``pstrb`` and ``pprot``
are ignored, and every write writes the whole word. ``pslverr`` is asserted, with no other
effect, for an unmapped or unaligned address, a write to a read-only register, or a retry mode
above 4. The register map is given in :doc:`registers`. Zone parameters are shadowed: a write of the
``NEXT_ZONE`` register loads that zone into a pending bank in the background, and the next gate to
rise takes it. The live units change parameters exactly when the new sector reaches them, and the
units working on older sectors use the copy in each sector's context. An APB write to the zone in
use therefore affects only sectors whose gates rise after the zone is loaded again.
