Sector manager
==============

The sector manager (``crz_sector_manager``) owns the sector buffers and decides what the LDPC
decoder works on. A sector framed by the format unit takes a sample slot and a channel LLR slot.
Its samples are stored from the live frame, and its live LLRs are stored in LDPC codeword order.
When the LLR slot is full, the LLRs inside the sector's erasure ranges are set to zero and the
sector becomes a decoding job. The decoder always takes the ready job with the earliest deadline,
and a job that would miss its deadline is stopped and reported uncorrectable. Descriptors go to the
read output strictly in gate order. The manager also keeps one failed sector's samples for
software and re-decodes them on command, using only resources that no live sector needs.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Channel clock and synchronous active-low reset
   * - ``cfg``
     - in
     - Only ``chan_rst`` is used. The sector's own parameters come from ``frame.ctx``.
   * - ``fmt``
     - in/out
     - ``crz_fmt_mgr_if.mgr``: slot requests and records from the format unit
   * - ``frame``
     - in
     - The live frame (monitor), written into the sample slot
   * - ``live_llr``, ``replay_llr``
     - in
     - LLRs from the live and replay soft detectors, in recording order
   * - ``replay``
     - out
     - Stored samples and a-priori LLRs to the replay soft detector
   * - ``job``
     - out/in
     - Decoding jobs, one stop line per LLR slot (``stop_slots``) and done
   * - ``llr_rd``
     - in/out
     - Column reads of the channel LLR buffer by the decoder
   * - ``ext``
     - in
     - Decoder extrinsic LLRs, one block column per write, into the a-priori buffer
   * - ``desc``
     - out/in
     - Descriptors to the read output and output slot release
   * - ``retain``
     - in/out
     - Retained-sector commands and state. With ``redecode_cmd`` the register block also gives
       ``redecode_bank``, ``redecode_zone`` and ``redecode_retry`` (see Re-decode).
   * - ``status_lost``
     - out
     - One-clock pulse in the clock after a record was dropped at a full descriptor queue

Buffers
-------

.. list-table::
   :header-rows: 1

   * - Buffer
     - Slots
     - Word
     - Banking
   * - Sample buffer
     - 4 (3 in flight, 1 retained)
     - One frame clock: ``LANES`` x (erase, ``y``), erase above ``y``
     - One ``crz_ram_sp`` per slot. The slot being written is never the slot being replayed.
   * - Channel LLR buffer
     - 3
     - One block column: 256 LLRs, codeword bit ``256j + i`` in lane ``i``
     - Per slot, columns 0 to 136 and columns 137 to 151 sit in separate ``crz_ram_sp``
   * - A-priori buffer
     - 2
     - One block column of extrinsic LLRs
     - One ``crz_ram_sp`` per slot
   * - Output buffer
     - 2
     - Kept in the read output
     - The manager only allocates these slots

Slot allocation
---------------

The manager answers every ``fmt.alloc_req`` in the next clock with ``alloc_ack``. The request is
granted (``alloc_ok = 1``) when a sample slot and an LLR slot are both free, and the lowest free
slot number of each kind is taken. The clock of ``alloc_ack`` is the grant clock ``G`` of the
sector. If a slot of either kind is missing, the request is refused, the format unit reports the
sector as ``OVERRUN`` and nothing of it is stored. A re-decode never causes a refusal, because
it runs only while no live sector holds an LLR slot and every grant cancels it (see Re-decode).

Frames arrive in the order of the grants. Frame clock ``k`` is written to word ``k`` of the
granted sample slot, and the sector's ``frame.ctx`` is kept beside it.

Channel LLR buffer
------------------

The soft detectors deliver the LLRs of the 38,690 data bits in recording order, ``LANES`` per
clock, with ``llr_slot`` naming the slot. The manager stores data bit ``d`` at codeword bit
``j(d)``:

* For ``d < 38,656``, let ``b = d / 302``, ``o = d mod 302``, ``s = o / 19`` and
  ``r = o mod 19``. If ``r < 17``, the bit is modulation code bit ``17 (16b + s) + r`` and
  ``j = 222 + 17 (16b + s) + r``. Otherwise it is parity bit ``2 (15b + s) + r - 17`` and
  ``j = 35,072 + 2 (15b + s) + r - 17``.
* For ``d >= 38,656``, ``j = 222 + 34,816 + (d - 38,656)``.

For example, data bits 0, 16, 17, 18, 19 and 301 go to codeword bits 222, 238, 35,072, 35,073,
239 and 493.

A column read names ``llr_rd.slot`` and ``llr_rd.col`` with ``llr_rd.en`` high, and
``llr_rd.data`` holds the column ``LLR_RD_LATENCY`` = 2 clocks later. Lane ``i`` is codeword bit
``256 col + i``. Codeword bits 0 to 221 always read as +31. A slot is read only by the job that
owns it, after its last LLR has been stored, so reads never meet writes.

The buffer and its live and replay writers form one module (``crz_manager_llr_store``). The
number of slots is the manager's parameter ``SLOTS`` (see Reduced size).

The slot is full when the clock with ``last`` for that slot has been stored. The LLRs of a
frame that was cut short by a falling gate are discarded, and its slot is freed at that ``last``.
Every soft detector must therefore end the LLR output of every frame, short or not, with
``last``.

Erasure pointers
----------------

The record of a completed frame carries up to 16 erasure ranges in data bits (see the format
unit). The manager keeps them with the sector and widens each range by ``ERASE_GUARD`` = 8 data
bits on each side. Range ``r`` (``r < rec_range_count``) covers the data bits

``max(first - 8, 0)`` to ``min(last + 8, 38,689)``

and the erased set ``Z`` of the sector is the union of these intervals. The guard covers bits whose
LLRs were formed from erased samples through the detector memory, because the soft detector only
zeroes the LLRs of the flagged samples themselves.

For every data bit ``d`` in ``Z``, the LLR at codeword bit ``j(d)`` is set to 0:

* in the channel LLR slot after the live pass, before the first-pass job can read it,
* in the channel LLR slot after the replay pass, before the second-pass job can read it,
* in the a-priori slot after the first-pass job has written its extrinsic, before the replay reads
  it, so that the ``apriori`` lane of bit ``d`` in the replay frame is 0.

Every other LLR is left as written, and codeword bits 0 to 221 still read as +31. A re-decode uses
the ranges of the retained sector in the same way.

The zeroing is done by one erase engine (``crz_manager_erase``) that reads, masks and writes
back every block column that an interval touches. The info bits of an interval form one run of
codeword bits from 222 on, and its parity bits form one run from 35,072 on, so a short interval
touches only a few columns. The engine finds the ends of both runs from the data bit positions
with constant reciprocals of the block length (302) and the segment length (19), which are exact
over the whole data field. It serves one slot at a time, channel LLR passes before a-priori
passes and the lowest LLR slot first. A sector with no ranges skips the pass. The job of a
sector becomes ready, and a waiting replay may start, only when its pass has ended, and a sector
is never closed at ``S`` while the engine works on its slot.

The length of a pass is exact. From the clock edge that samples the start to the one that samples
``done``, it takes 2 clocks, and each range adds 8 clocks, 3 clocks per column of its info run and
of its parity run, and 1 more clock when it has a parity run. A column that two ranges touch is
written once for each. A sector with ranges that fails its first pass goes through the engine
three times before its second pass: after the live pass, on its a-priori slot after the first
pass, and after the replay.

The status reports ``erased_bits`` from the record, which counts the flagged data bits without
the guard.

Records and descriptors
-----------------------

Every record from the format unit takes an entry in the descriptor queue, in arrival order, which
is gate order. The queue holds 16 entries. The head entry is moved to an output register and
offered on ``desc`` as soon as it is complete, so the output register is not one of the 16. A
record without ``has_data`` is complete on arrival. A captured sector is complete when its final
decode has finished. The entry of a captured sector is noted with its LLR slot when the record
arrives, and the final decode is written into that entry. When that entry is at the head of the
queue and the read output is idle, the read output accepts the descriptor 2 clocks after the clock
edge that samples the final ``done_valid``.

A record that arrives while the queue holds 16 entries is dropped, even when the head entry
leaves the queue in the same clock. Its status is never sent and its sequence number is missing
from the status stream. A captured sector whose record is dropped is discarded like a sector
without data: its sample slot is freed at once, its LLR slot when its last LLR has been stored,
and it is never decoded, so no read data goes out for it. ``status_lost`` pulses in the clock
after the drop. The register block sets ``IRQ_STATUS.RD_STATUS_LOST`` and counts the drop in
``STAT_RD_STATUS_LOST``, both by the third clock after the drop. A drop in the clock before a
soft reset is still reported. A re-decode descriptor is never dropped, because it waits for a
clock without a record and with room in the queue.

.. list-table::
   :header-rows: 1

   * - Field
     - Decoded sector
     - Sector without data
   * - ``seq``, ``zone``
     - ``ctx.seq``, ``ctx.zone``
     - ``rec_seq``, ``rec_zone``
   * - ``has_data``
     - 1
     - 0
   * - ``out_slot``
     - output slot holding the decisions
     - 0
   * - ``result``
     - ``GOOD`` when the syndrome is zero, otherwise ``UNCORRECTABLE``
     - ``rec_result`` (``ABORTED`` after a soft reset)
   * - ``syndrome_ok``
     - ``done.syndrome_ok`` of the final pass
     - 0
   * - ``global_iters``
     - 1, or 2 after a replay
     - 0
   * - ``local_iters``
     - ``done.iters`` of the final pass
     - 0
   * - ``erased_bits``
     - ``rec_erased_bits``
     - 0
   * - ``corrected_bits``
     - ``done.corrected_bits`` of the final pass
     - 0
   * - ``retained``
     - 1 when its samples became the retained slot
     - 0

Note that ``GOOD`` here only means that the syndrome is zero. The read output still checks the
CRC.

Decoding jobs and deadlines
---------------------------

A free-running 16-bit clock count gives every sector a deadline ``D = G + DEADLINE_CLOCKS`` and
a stop time ``S = D - STOP_MARGIN``. ``DEADLINE_CLOCKS`` is three nominal sector periods (the
sector and the minimum gate gap) less a guard for the sync windows, so the sector three behind
needs the LLR slot no earlier than ``D``. ``STOP_MARGIN`` covers the decoder's time from
``job.stop`` to ``done_valid``, output writes included.

.. list-table::
   :header-rows: 1

   * - Constant
     - 8 lanes
     - 4 lanes
   * - ``DEADLINE_CLOCKS``
     - 14,600
     - 29,200
   * - ``STOP_MARGIN``
     - 600
     - 600
   * - ``REPLAY_CLOCKS``
     - 5,243
     - 10,085
   * - ``MIN_DECODE_CLOCKS``
     - 900
     - 900

A sector's first-pass job is ready when its LLR slot is full, its record has arrived with
``has_data`` and its erase pass has ended. The cap is ``ctx.dec.cap_first``, or
``ctx.dec.cap_first_ext`` when ``ctx.retry = RETRY_EXTENDED``.

The decoder may hold several jobs, for example one loading while another iterates. It raises
``job.req_ready`` whenever it can take one more, and ``req_ready`` never depends on
``req_valid``. In a clock after one in which ``req_ready`` was high and no job was on offer, the
manager chooses among the ready jobs the one with the smallest ``D``, reserves an output slot for
it, and offers it on ``job.req``. The offer holds until ``req_ready``. Choosing this late keeps
the earliest-deadline choice for the moment the decoder can take the job. A re-decode has no
deadline and is chosen only when no live job is ready. ``job.done`` names the LLR slot of the job
it ends, and jobs may end in any order.

A job may take a free output slot only if its sector is the oldest captured sector without a
final result, or that sector already holds an output slot, or both output slots are free. A job
that finds no slot under this rule waits. A sector keeps its output slot until the read output
returns it on ``desc.free_valid``, so a slow controller holds up decoding. When all LLR slots are
held as a result, new sectors report ``OVERRUN``.

``job.stop_slots[s]`` is high from clock ``S`` of the sector in LLR slot ``s`` while its job is
in the decoder, until its ``done_valid``. It is also raised to cancel a re-decode. ``job.stop`` is
the OR of ``stop_slots`` for a decoder that holds one job. A job that ends with
``syndrome_ok = 0`` after a stop is final and reported uncorrectable.

A sector whose LLR slot is full but which is still waiting at clock ``S`` (for its first pass, for
the replay detector or for its second pass) is closed then as uncorrectable, so that it frees its
LLR slot in time. A sector that was decoded once reports the result of its first pass
(``global_iters`` 1). A sector that was never decoded reports ``UNCORRECTABLE`` without data
(``has_data`` 0, ``global_iters`` 0). A waiting sector is never offered to the decoder after its
``S``.

Read-data stall
---------------

A sector is reported ``UNCORRECTABLE`` only when it ran out of iterations or out of decoder time.
A stall of the read-data port must never make a sector uncorrectable. An output slot is held by
the port when its sector has its final result and the read output has not yet returned the slot.
In every clock in which both output slots are held by the port, the stop time ``S`` and the
deadline ``D`` move one clock later for every sector that waits for its first pass (LLR slot
full, record arrived) and has no output slot.
Such a sector therefore keeps its LLR slot through the stall, and when a slot comes back it is
decoded with the time it had left when the stall began. Sectors behind it find no free LLR slot
and report ``OVERRUN``, as the read data stream specifies.

Only these waiting sectors move. A sector whose LLRs are still arriving, or which waits for the
replay detector or for its second pass, keeps its ``S``. In the example of ``rd_overrun_8``, the
sectors captured before the stall decode after it and are delivered in order, and the sectors
that are framed while all three LLR slots are held report ``OVERRUN``.

Every gate of a stall is owed a status, and the statuses wait in the descriptor queue. With the
read-data port held low, the read output holds the sector whose packet has stopped, the output
register holds the next final descriptor, and the queue holds 16 more. The status of every later
gate is dropped as described in Records and descriptors, until the port takes data again. In
``rd_status_lost_8`` and ``rd_status_lost_4``, 19 gates are read under the stall, and the
status of the last one is dropped.

When ``done_valid`` arrives, the sector's decisions are in its output slot. With
``syndrome_ok = 1`` the result is final. With ``syndrome_ok = 0`` after the first pass, a replay
follows if the first-pass job wrote its extrinsic (see below) and
``now + REPLAY_CLOCKS + MIN_DECODE_CLOCKS <= S``. Otherwise the result is final. The LLR slot is
freed with the final ``done_valid``.

Second global iteration
-----------------------

A first-pass job is sent with ``write_ext = 1`` and an a-priori slot when an a-priori slot is free
and ``now + job time + REPLAY_CLOCKS + MIN_DECODE_CLOCKS <= S`` at the start of the job, where the
job time is ``152 + 540 x cap`` clocks. A cap of 0 is timed as a cap of 1, because the decoder
runs one iteration for it. The a-priori slot is freed when that job ends with a zero
syndrome or when no replay follows. When a replay follows, the erase pass of the a-priori slot
runs first, and the sector waits for the replay detector only after it.

A replay runs on the replay soft detector, which the manager feeds from the sector's sample slot
through the ``replay`` frame: the same clocks, lanes, ``first``, ``last`` and short last clock as
the live frame, ``ctx`` as stored, ``llr_slot`` of the sector, and ``apriori`` lane ``i`` equal to
the extrinsic LLR of codeword bit ``j(d)`` for the data bit ``d`` in that lane (0 for frame bits
0 to 23 and for the postamble). The replay LLRs refill the LLR slot through ``replay_llr``. The
second-pass job is then ready with ``second = 1`` and the cap ``ctx.dec.cap_second``
(``cap_second_ext`` in ``RETRY_EXTENDED``), and it keeps the output slot of the first pass.

The replay detector takes one sector at a time. It is held from the start of a replay until the
last replay LLR of that sector is stored, and the a-priori slot is freed at the same time. The
erase pass of the LLR slot follows, and the second-pass job is ready when it ends. When
several sectors wait for it, the one with the smallest ``D`` goes first. A waiting replay is
checked against the rule above again when it would start, and if the rule no longer holds, the
sector is closed as uncorrectable with the result of its first pass.

Worst-case schedule
-------------------

The table gives the schedule of a sector when every sector fails its first pass, at 540 decoder
clocks per iteration plus 152 load clocks and about 150 output clocks per pass, and a soft
detector latency of 250 clocks. Times count from the grant.

.. list-table::
   :header-rows: 1

   * - Step
     - 8 lanes
     - 4 lanes
   * - Live frame and LLRs complete
     - 5,093
     - 9,935
   * - First pass, cap 4
     - 7,555
     - 12,397
   * - Replay complete
     - 12,648
     - 22,332
   * - Second pass stopped at ``S``
     - 14,000
     - 28,600
   * - Deadline ``D``
     - 14,600
     - 29,200

In the 4-lane build a second pass of 4 iterations ends near 24,800, well inside the deadline. In
the 8-lane build the replay is limited to ``LANES`` samples per clock, so the second pass gets
1,352 clocks before ``S``. At the decoder's 442 clocks per iteration that is 3 iterations, the
figure that ``rd_deadline_8`` must reach. When the first pass of a later sector holds the
decoder, a second pass starts later and the stop at ``S`` shortens it further.

In the 4-lane build the live and the replay frames share one soft detector, and its latency
depends on how their windows meet in the engines (see :doc:`soft_detector`, Latency). It lies
between the 118 clocks of an engine that starts window 301 at once, as on the 8-lane instances,
and the largest values measured on the shared instance, 179 clocks for a live frame and 257 for
a replay. A reference that times both passes with those largest values therefore gives the
latest start of a second pass. The design can start it up to 200 clocks (61 + 139) sooner, so a
second pass that is stopped at ``S`` completes between 0 and 7 layers more than such a reference
predicts (200 clocks at 442 clocks per 15 layers). This holds only while the detector latencies
stay within the measured range.

The iteration count of such a pass follows from its own layer count by the rule of the decoder
(:doc:`ldpc_decoder`, Stopping), layers divided by 15 and rounded up. When the reference
stops after ``L`` layers, the pass therefore reports between ``ceil(L / 15)`` and
``ceil((L + 7) / 15)`` iterations. It reports one iteration more than the reference only when
``L`` is a multiple of 15 or leaves a remainder of 9 to 14. The corrected bits, the result and the
data are those of the decoder run for the layer count that the pass completed. The status does
not carry the layer count, so you can check a stopped pass by running the reference decoder for
every layer count from ``L`` to ``L + 7`` that gives the reported iteration count. One of them
must give the status and the data exactly.

Reset caps
----------

Both builds reset every zone bank to the caps below (``DEC_CAP_*`` in the zone table). The
first-pass cap is the largest for which a failing 8-lane sector still gets its replay. With the
first pass taken at about 5,095 clocks after the grant, ``S - now`` is 8,905 clocks, and a cap
of 4 needs ``152 + 5,243 + 900 + 540 x 4`` = 8,455 of them. A cap of 5 needs 8,995 and would
leave every failing sector without its second global iteration. The 4-lane build would allow a
first-pass cap of 13 by the same rule, but the register block has one reset value for both
builds.

.. list-table::
   :header-rows: 1

   * - Cap
     - Reset value
     - Second global iteration at reset
   * - ``cap_first``
     - 4
     - Yes in both builds
   * - ``cap_second``
     - 4
     - Ends at 4 iterations at 4 lanes. At 8 lanes the stop at ``S`` ends it after 3.
   * - ``cap_first_ext``
     - 12
     - At 4 lanes only. At 8 lanes a first pass of 12 needs 12,775 clocks, so a sector read in
       ``RETRY_EXTENDED`` gets one long first pass and no replay.
   * - ``cap_second_ext``
     - 8
     - Used at 4 lanes only at the reset values

``rd_replay_8`` and ``rd_replay_4`` read back-to-back sectors at these reset values and require
at least one sector to be decoded in its second global iteration.

Retained sector
---------------

When a sector's final result is uncorrectable and no slot is retained, its sample slot becomes the
retained slot: ``retain.retained`` is 1, ``retain.retained_seq`` is its ``ctx.seq`` and its
descriptor has ``retained = 1``. Its erased-bit count and erasure ranges are kept with the slot.
Otherwise its sample slot is freed and ``retained = 0``. The retained slot is freed by
``retain.release_cmd``, and it stays retained after a re-decode, whatever the result.

Re-decode
---------

A re-decode runs the retained samples through the replay detector with zero a-priori input and
then through the decoder, and sends the result to the read output like a decoded sector. It
takes one detector pass and one decoder pass (``global_iters`` = 1).

``retain.redecode_cmd`` is accepted when all of the following hold in its clock:

* ``cfg.glb.redecode_allowed`` is 1,
* a slot is retained and ``redecode_seq`` equals ``retained_seq``,
* no re-decode has been accepted that has not yet ended.

Otherwise ``retain.refused`` is asserted for one clock, one clock after the command, and nothing
else changes. A refusal sends no status. ``retain.busy`` is high from the clock after an
accepted command until the re-decode ends.

On acceptance the manager builds the context of the re-decode:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``seq``
     - ``retained_seq``
   * - ``zone``
     - ``retain.redecode_zone``, the zone of the bank that the next read gate would take
   * - ``target``, ``sd``, ``dec``
     - ``cfg.bank[retain.redecode_bank]`` in the clock of the command
   * - ``retry``
     - ``retain.redecode_retry`` (``RETRY.MODE`` when the command was written)
   * - Erasure ranges and ``erased_bits``
     - those kept with the retained slot

To decode with another zone's parameters, load that zone with ``NEXT_ZONE`` and wait for
``ZONE_LOADED`` before the command. The cap is ``dec.cap_first_ext`` when ``retry`` is
``RETRY_EXTENDED`` and ``dec.cap_first`` in every other mode.

Once accepted, the re-decode starts in the first clock in which no live sector holds an LLR slot,
the replay detector is idle and ``fmt.alloc_req`` is low. It takes the lowest free LLR slot, and
its replay frame is built like a live sector's replay with every ``apriori`` lane at 0. The erase
pass of the LLR slot follows. Its job is then offered like any other with ``write_ext = 0`` and a
free output slot, as soon as no live job is ready. When it ends, the manager pushes a complete
descriptor into the queue and frees the LLR slot, and ``retain.busy`` falls in that clock. If a
record arrives in the same clock, the record goes first and the re-decode descriptor follows in
the next free clock.

.. list-table::
   :header-rows: 1

   * - Field
     - Re-decode descriptor
   * - ``seq``, ``zone``
     - from the re-decode context
   * - ``has_data``, ``out_slot``
     - 1, the output slot of its job
   * - ``result``, ``syndrome_ok``
     - ``GOOD`` and 1 when the syndrome is zero, otherwise ``UNCORRECTABLE`` and 0
   * - ``global_iters``, ``local_iters``, ``corrected_bits``
     - 1, ``done.iters``, ``done.corrected_bits``
   * - ``erased_bits``, ``retained``
     - the retained sector's count, 1

A re-decode has the lowest priority for every shared resource. Because it starts only when no
live sector holds an LLR slot, it can hold an LLR slot, the replay detector, the decoder and an
output slot only between live sectors. A grant to a live sector (``alloc_ok``) while the re-decode
holds an LLR slot cancels it:

* A replay in progress is cut. The reader stops and marks its current word ``last``, the replay
  LLRs of the re-decode are dropped, and its LLR slot is freed at their ``last``.
* A job that has been offered or is in the decoder gets ``stop_slots`` of its LLR slot. Its
  ``done`` is discarded, and its LLR slot and output slot are freed then.
* A re-decode that is waiting between these steps frees its LLR slot at once.

A cancelled re-decode stays accepted (``busy`` stays high) and starts again from its first step
under the start rule above. Nothing of a cancelled run reaches the read output. Because the grant
took one of two free LLR slots, the re-decode has freed its own slot long before the next grant
can need it (at most ``STOP_MARGIN`` plus the replay drain, against a gate period of at least
4,888 clocks), so no live sector is refused on its account. It holds no a-priori slot. Once
its descriptor is queued, its output slot is returned like any other, after the read output has
read it.

A ``release_cmd`` while ``busy`` is high abandons the re-decode. It is cancelled as above, sends
no status, and the retained slot is freed when its last resource is freed, in the clock in which
``busy`` falls.

Soft reset
----------

While ``cfg.chan_rst`` is high, every slot is freed (the retained slot included), a re-decode
ends without a status, jobs are dropped, ``job.req_valid`` and ``desc.valid`` are low and no request or record is taken. Every
queued entry that has not been accepted on ``desc`` becomes ``ABORTED`` without data, and these
descriptors are sent in order after ``chan_rst`` falls, followed by the records that the format
unit sends for its own aborted gates. A ``desc.free_valid`` for an output slot that is not
allocated is ignored.

Reduced size
------------

The manager can be built smaller for synthesis, gate-level runs and fast unit tests.
``crz_sector_manager`` takes the lifting size of the LDPC code as the parameter ``Z`` (default
``crz_pkg::LDPC_Z``, 256) and the number of LLR slots as ``SLOTS`` (default ``LLR_SLOTS``, 3). A
reduced manager exists only for layout and unit tests. No build of the chip places one, and it
has no sector format of its own.

At a smaller ``Z`` the manager stores the reduced code of :doc:`ldpc_code`. A column still has one
lane per circulant row, so it holds ``Z`` LLRs, and the code keeps its 152 columns. The data field
is the part of that codeword that is recorded, laid out as in the sector format with fewer blocks:

.. list-table::
   :header-rows: 1

   * - Quantity
     - At lifting size ``Z``
     - At 256
     - At 8
   * - Known zeros ``z0``
     - ``floor(222 Z / 256)``
     - 222
     - 6
   * - Data field
     - ``152 Z - z0`` bits
     - 38,690
     - 1,210
   * - Blocks of 302 bits
     - ``Z / 2``
     - 128
     - 4
   * - Modulation code after the last block
     - ``Z - z0`` bits
     - 34
     - 2
   * - First parity codeword bit
     - ``137 Z``
     - 35,072
     - 1,096
   * - Frame
     - ``24 + (152 Z - z0) + 24`` bits
     - 38,738
     - 1,258

The map of Channel LLR buffer holds with these values in place of 222, 35,072 and the block
count, and lane ``i`` of column ``col`` is codeword bit ``Z col + i``. Erasure ranges are clipped
to the reduced data field. The C model follows the same map at the lifting size set by
``crz_model_ldpc_set_z`` (``crz_model_data_bits``, ``crz_model_data_to_codeword``), and its
schedule takes the slot count from ``crz_read_model_set_llr_slots``.

Only the replication shrinks. Every stage keeps its width and pipeline depth, the slot numbers
stay 2 bits wide, the sample buffer keeps the depth of a full frame, and the schedule keeps the
clock counts of the full size (``DEADLINE_CLOCKS``, ``REPLAY_CLOCKS``, ``MIN_DECODE_CLOCKS`` and
152 load clocks). The LLR and a-priori memories stay macros at every ``Z`` (``ALWAYS_MACRO`` of
the RAM wrappers), so the reduced layout keeps the macro paths of the product.

One difference is built only below ``Z = 4 LANES``. There a replay word can use up the whole
column window of the a-priori reader, so the reader holds the next word while it fetches a
column. At 256 the window is never short and the hold is not built. With fewer slots the bits of
``job.stop_slots`` from ``SLOTS`` up are 0.

Structure
---------

``crz_sector_manager`` instantiates the modules below. A sub-module that serves one of the ports
above takes that interface directly. The slot table and the scheduler share one bundle
(``crz_manager_table_if``, modports ``slots`` and ``scheduler``) that carries the sector table
one way and the scheduling decisions the other, and the other sub-modules read it or are connected
by named ports. Each assertion on a handshake or a slot invariant is bound to the module that
holds the logic it checks.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``crz_manager_slots``
     - Sector table of the LLR slots, slot allocation, the clock count, stop times and their
       hold during a stall, pairing of records with grants, and the sample, a-priori and output
       slot pools
   * - ``crz_manager_scheduler``
     - Earliest-deadline choice and the job offer, ``stop_slots``, replay start and drop,
       expiry, the final result of a sector, re-decode start and cancellation, and the erase
       pass queue
   * - ``crz_manager_status``
     - Descriptor contents, the re-decode descriptor push and the descriptor queue
       (``crz_manager_desc``)
   * - ``crz_manager_erase``
     - Erase engine
   * - ``crz_manager_llr_write``
     - Codeword-order writes of the live and the replay LLRs (one instance each)
   * - ``crz_manager_llr_buffer``
     - Channel LLR buffer
   * - ``crz_manager_samples``
     - Sample buffer
   * - ``crz_manager_replay``
     - Replay frame reader and a-priori buffer
   * - ``crz_manager_retain``
     - Retained slot and re-decode commands

To meet 425 MHz, ``crz_manager_slots`` registers three values for the scheduler one clock
ahead, from the next stop times and contexts, so that no decision moves by a clock:

* ``stop_before[i][j]``, set when the stop time of slot ``i`` is earlier than that of slot ``j``
  (16-bit difference read as signed), which the earliest-deadline and replay picks select,
* ``sector_left``, the clocks left before each stop time (``S - now``, 16 bits),
* ``sector_need``, each slot's first-pass need ``152 + REPLAY_CLOCKS + MIN_DECODE_CLOCKS + 540 x
  cap``, with the first-pass cap of its context.

The erase engine likewise registers its buffer strobes and, for each LLR slot, the select of
the info macros and of the parity macros one clock ahead, so that the macro address mux of
``crz_manager_llr_buffer`` is driven from flip-flops. The info run of a range never reaches
column 137 and its parity run never starts below it, so the half is known from the run. The slot
checker and the erase checker assert in every clock that each of these registers equals the value
it stands for.
Every margin compare reads the margin as signed, so an expired sector (margin -1) never queues
or starts a replay.

Tests
-----

The tests drive the manager from behavioural models of the format unit, the soft detectors, the
decoder and the read output. The decoder model reads all 152 columns of every job and compares
them with a position map built by walking the block layout, with the LLRs of the widened erasure
ranges expected at 0. The replay model compares every replayed sample and a-priori LLR with what
was stored and written, with the a-priori LLRs of the erased bits expected at 0. The format model
draws up to 16 sorted erasure ranges per sector, some at the ends of the data field and some
long. Run the tests with ``python3 dv/bin/run_tests.py mgr_``.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
     - Result
   * - ``mgr_basic``
     - Back-to-back sectors that converge, records without data in between, a frame cut by an
       early gate fall followed by a full sector, and a cut frame whose record arrives after its
       slot has filled
     - Passes
   * - ``mgr_deadline``
     - Back-to-back sectors that never converge with a cap of 63, normal and extended retry,
       stop clock checked against ``S``
     - Passes
   * - ``mgr_order``
     - A sector whose LLRs arrive late, so that a younger sector is decoded first
     - Passes
   * - ``mgr_replay``
     - Back-to-back sectors that fail a first pass of 2 iterations, replays with every sample
       and a-priori LLR checked, second passes that converge or are stopped, dropped replays
     - Passes
   * - ``mgr_expire``
     - A first pass with a cap of 9 holds the decoder past the stop time of an older sector that
       waits for its second pass, which is closed with its first-pass result, and the sector
       three behind still gets a slot
     - Passes
   * - ``mgr_edf``
     - The decoder is held until a second pass and a younger first pass are both ready, the
       second pass ready later but with the earlier deadline, and the second pass must be taken
       first
     - Passes
   * - ``mgr_overrun``
     - Read output stalled for nine sector periods. Refusals are checked against the
       testbench's own slot count, stop times against the stall rule, and every captured
       sector must decode after the stall.
     - Passes
   * - ``mgr_status_lost``
     - Read output stalled while 17 records without data fill the output register and the
       queue. The record of the next captured sector must be dropped with exactly one
       ``status_lost`` pulse, with no job and no descriptor for that sector, and three sectors
       after the stall must decode normally.
     - Passes
   * - ``mgr_reset``
     - Soft reset with sectors in flight and a job in the decoder, then new traffic
     - Passes
   * - ``mgr_retain``
     - Uncorrectable sectors and the retained flag. Re-decode commands with a wrong sequence
       number, without ``redecode_allowed`` and while busy are refused. A re-decode in another
       zone with extended caps decodes. A re-decode is cut in its replay by live reads and
       restarts after them, another is stopped in the decoder by a live read and restarts, and
       a release abandons a third without a status.
     - Passes
   * - ``mgr_stopped``
     - The decoder model stalls a first pass that writes its extrinsic until it is stopped at
       its stop time. The sector must be reported uncorrectable with no replay, and a later
       sector must decode in the freed slots.
     - Passes
   * - ``mgr_cap_zero``
     - Two sectors with a first-pass cap of 0 that fail. The first is taken with room for a
       replay and must be sent with its extrinsic and replayed. The decoder is held for the
       second until ``S - now`` lies between the need of no iteration and the need of one, so it
       must be sent without its extrinsic and must not be replayed.
     - Passes

``mgr_erase_time`` drives the erase engine alone with 400 passes per seed (seeds 1 to 3) of up to
16 sorted ranges, some of them up to 6,000 data bits long and some at the ends of the data field.
It maps every data bit of the widened ranges to its codeword bit by the rule above and requires
the columns written, in order, the lanes zeroed in each of them and the length of every pass to
follow from that map. It passes.

``mgr_basic_4``, ``mgr_deadline_4``, ``mgr_replay_4``, ``mgr_edf_4``, ``mgr_stopped_4`` and
``mgr_cap_zero_4`` repeat six of the scenarios in the 4-lane build, and they pass. Each test
runs one seed, except ``mgr_retain``, which runs seeds 1 to 5.

``mgr_basic_z8``, ``mgr_deadline_z8``, ``mgr_replay_z8`` and ``mgr_retain_z8`` repeat four of the
scenarios on the reduced manager with ``Z = 8`` and 2 LLR slots, 8 lanes and seed 1, and they
pass. The testbench builds its position map for the reduced data field, scales the positions and
lengths of its erasure ranges by ``Z / 256`` and keeps the schedule of the full size. A reduced
frame replays in a few hundred clocks, so the re-decode of ``mgr_retain_z8`` is cut by live
reads sent when its replay starts instead of 2,000 clocks after the command. Without the hold of
the a-priori reader, ``mgr_replay_z8`` fails on the a-priori LLRs of its first replay.

The proof in ``dv/formal/mgr_desc_order`` shows, without a depth bound (``abc pdr``) on a queue
of 4 entries, that every descriptor leaves the queue exactly once, in the order it was pushed,
never before it is complete, and with the contents of its fill. Run it with
``sby -f mgr_desc_order.sby prove`` in that directory. The re-decode descriptor uses the same
push port, so the proof covers it unchanged.

Slot-table proof
----------------

The proof in ``dv/formal/mgr_slots`` runs ``crz_manager_slots``, ``crz_manager_scheduler`` and
``crz_manager_retain`` together at their own slot counts (3 LLR slots, 4 sample slots, 2 a-priori
slots and 2 output slots). These counts are already the smallest at which live grants, replays,
re-decodes and output reservations compete for the same slots, so nothing is scaled down. Run it
with ``sby -f mgr_slots.sby bmc cover`` in that directory, or with ``make formal``.

The time registers are abstracted: the clock count, the stop times, the clocks left, the
first-pass needs and the stop-time order take a free value in every clock (Yosys ``abstract
-state``). A stop time can therefore pass in any clock, and every margin decision can go either
way, which covers more schedules than the real counters allow. The other inputs are free within
the rules of the neighbouring units:

* a frame starts only for a granted slot, and its last live LLR follows the frame start,
* a captured record arrives only for an outstanding grant, and only such a record can be
  dropped,
* the replay reader is busy and the replay's last LLR arrives only while a replay runs,
* the decoder takes a job while it holds fewer than two, ends only jobs it holds, and ends a
  stopped job within 3 clocks,
* the erase engine runs one pass at a time, for at most 2 clocks,
* the read output returns only an output slot whose descriptor is final,
* the live pass, the record and any replay of a sector end before its stop time, as in the
  worst-case schedule.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
   * - No slot held by two owners
     - A grant takes a free LLR slot and a free sample slot that is not retained, and a re-decode
       takes a free LLR slot. No two sectors share a sample, a-priori or output slot. Every slot
       a sector holds is marked busy, its sample slot is never the retained one, and its output
       slot is never one that the read output may return. The decoder holds jobs only of busy
       LLR slots, and the erase engine works only on a busy LLR slot.
   * - Every captured sector released exactly once
     - A sector is closed once, by its final result or by a record without data or a dropped
       record, and its LLR slot is freed only after it has been closed. A sector closed by its
       record frees its LLR slot once its last LLR is stored.
   * - Statuses in capture order
     - Records are paired with grants in grant order, and the order numbers of the sectors in
       flight follow grant order. With the descriptor queue proof above, statuses leave in
       capture order.
   * - Status within a bound
     - A captured sector frees its LLR slot within 9 clocks after its stop time has passed
       (the decoder's 3, the erase engine's 2 and 4 clocks of the manager's own).

The proof is bounded. ``abc bmc3`` checks every assertion to a depth of 15 clocks from reset in
about 2 minutes of CPU time, and the ``cover`` task shows that three busy LLR slots refuse a
request, that a grant meets a retained slot, that a replay starts while the decoder holds a job,
that a re-decode job is cancelled by a grant, that a record without data meets its last LLR, and
that an expired sector and a second pass close, all within 16 clocks.
The unbounded engine (``abc pdr``) does not finish within 15 minutes, but it finds the faults
listed under Found in verification in :doc:`../design_review`. The bound of 15 clocks reaches
them. With a fix taken out on a copy of the RTL, the bounded proof fails at step 5 without the
record fix, at step 11 without the erase ownership in the clock a pass starts, and at step 6
without both erase fixes.

Every property is also a concurrent assertion in ``crz_manager_slots_checker`` (the decoder's
jobs in ``crz_manager_scheduler_checker``), where it runs in every simulation with the real
neighbours. There the bound is the deadline itself: a sector must free its LLR slot less than
``STOP_MARGIN`` clocks after its stop time.

Operating limits
----------------

When the read-data port stays low from the middle of a data packet, the read output, the output
register and the 16 queue entries hold the statuses of 18 gates. The status of every later gate
is dropped with its sector and reported by ``IRQ_STATUS.RD_STATUS_LOST``.

A re-decode runs only while no live sector holds an LLR slot. Under back-to-back reads it waits
for a gap in the traffic, and every live grant restarts it.

The allowance for a stopped 4-lane second pass (Worst-case schedule) is set from the detector
latencies measured in the tests (179 clocks live, 257 replay). :doc:`soft_detector` gives these
latencies as measured values and not as bounds, so a read whose replay meets the live frame
differently can run past the allowance.
