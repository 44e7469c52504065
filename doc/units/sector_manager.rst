Sector manager
==============

The sector manager (``crz_sector_manager``) owns the sector buffers and decides what the LDPC
decoder works on. A sector framed by the format unit takes a sample slot and a channel LLR slot.
Its samples are stored from the live frame, and its live LLRs are stored in LDPC codeword order.
When the LLR slot is full, the sector becomes a decoding job. The decoder always takes the ready
job with the earliest deadline, and a job that would miss its deadline is stopped and reported
uncorrectable. Descriptors go to the read output strictly in gate order.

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
     - Decoding jobs, stop and done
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
     - Retained-sector commands and state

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
sector as ``OVERRUN`` and nothing of it is stored. A re-decode never causes a refusal: when a
live request finds no free LLR slot and the re-decode holds one, the re-decode is cancelled and
its LLR slot is granted.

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

The slot is full when the clock with ``last`` for that slot has been stored. The LLRs of a
frame that was cut short by a falling gate are discarded, and its slot is freed at that ``last``.
Every soft detector must therefore end the LLR output of every frame, short or not, with
``last``.

Records and descriptors
-----------------------

Every record from the format unit takes an entry in the descriptor queue, in arrival order, which
is gate order. The queue holds 16 entries. The head entry is offered on ``desc`` as soon as it is
complete. A record without ``has_data`` is complete on arrival. A captured sector is complete
when its final decode has finished.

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

A sector's first-pass job is ready when its LLR slot is full and its record has arrived with
``has_data``. The cap is ``ctx.dec.cap_first``, or ``ctx.dec.cap_first_ext`` when
``ctx.retry = RETRY_EXTENDED``. The decoder holds at most one job. When it has none, the manager
chooses among the ready jobs the one with the smallest ``D`` (a re-decode has no deadline and is
chosen only when nothing else is ready), reserves an output slot for it, and offers it on
``job.req`` until ``req_ready``.

A job may take a free output slot only if its sector is the oldest captured sector without a
final result, or that sector already holds an output slot, or both output slots are free. A job
that finds no slot under this rule waits. A sector keeps its output slot until the read output
returns it on ``desc.free_valid``, so a slow controller holds up decoding. When all LLR slots are
held as a result, new sectors report ``OVERRUN``.

``job.stop`` is high from clock ``S`` of the job in the decoder until its ``done_valid``. A job
that ends with ``syndrome_ok = 0`` after a stop is final and reported uncorrectable.

A sector whose LLR slot is full but which is still waiting at clock ``S`` (for its first pass, for
the replay detector or for its second pass) is closed then as uncorrectable, so that it frees its
LLR slot in time. A sector that was decoded once reports the result of its first pass
(``global_iters`` 1). A sector that was never decoded reports ``UNCORRECTABLE`` without data
(``has_data`` 0, ``global_iters`` 0). A waiting sector is never offered to the decoder after its
``S``.

When ``done_valid`` arrives, the sector's decisions are in its output slot. With
``syndrome_ok = 1`` the result is final. With ``syndrome_ok = 0`` after the first pass, a replay
follows if the first-pass job wrote its extrinsic (see below) and
``now + REPLAY_CLOCKS + MIN_DECODE_CLOCKS <= S``. Otherwise the result is final. The LLR slot is
freed with the final ``done_valid``.

Second global iteration
-----------------------

A first-pass job is sent with ``write_ext = 1`` and an a-priori slot when an a-priori slot is free
and ``now + job time + REPLAY_CLOCKS + MIN_DECODE_CLOCKS <= S`` at the start of the job, where the
job time is ``152 + 540 x cap`` clocks. The a-priori slot is freed when that job ends with a zero
syndrome or when no replay follows.

A replay runs on the replay soft detector, which the manager feeds from the sector's sample slot
through the ``replay`` frame: the same clocks, lanes, ``first``, ``last`` and short last clock as
the live frame, ``ctx`` as stored, ``llr_slot`` of the sector, and ``apriori`` lane ``i`` equal to
the extrinsic LLR of codeword bit ``j(d)`` for the data bit ``d`` in that lane (0 for frame bits
0 to 23 and for the postamble). The replay LLRs refill the LLR slot through ``replay_llr``. The
second-pass job is then ready with ``second = 1`` and the cap ``ctx.dec.cap_second``
(``cap_second_ext`` in ``RETRY_EXTENDED``), and it keeps the output slot of the first pass.

The replay detector takes one sector at a time. It is held from the start of a replay until the
last replay LLR of that sector is stored, and the a-priori slot is freed at the same time. When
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
1,352 clocks before ``S`` and about 2 iterations. When the first pass of a later sector holds
the decoder, a second pass starts later and the stop at ``S`` shortens it further.

Retained sector
---------------

When a sector's final result is uncorrectable and no slot is retained, its sample slot becomes the
retained slot: ``retain.retained`` is 1, ``retain.retained_seq`` is its ``ctx.seq`` and its
descriptor has ``retained = 1``. Otherwise its sample slot is freed and ``retained = 0``. The
retained slot is freed by ``retain.release_cmd``. A release during a re-decode takes effect when
the re-decode ends.

``retain.redecode_cmd`` starts a re-decode when a slot is retained, ``redecode_seq`` equals
``retained_seq`` and no re-decode is running. Otherwise ``retain.refused`` is asserted for one
clock. ``retain.busy`` is high while the re-decode runs. It replays the retained samples with
zero a-priori input into a free LLR slot, decodes with the first-pass cap, and may take a second
global iteration under the rules above (without a deadline). A re-decode has the lowest priority
for the LLR slots, the a-priori slots, the replay detector and the decoder. When a live sector
needs one of them, the re-decode is cancelled, every resource it holds is freed, and it restarts
from the beginning when all are free again. Its descriptor joins the queue when it finishes, with
``seq`` and ``zone`` of the retained sector, ``has_data = 1`` and ``retained = 1``.

Soft reset
----------

While ``cfg.chan_rst`` is high, every slot is freed (the retained slot included), jobs are
dropped, ``job.req_valid`` and ``desc.valid`` are low and no request or record is taken. Every
queued entry that has not been accepted on ``desc`` becomes ``ABORTED`` without data, and these
descriptors are sent in order after ``chan_rst`` falls, followed by the records that the format
unit sends for its own aborted gates. A ``desc.free_valid`` for an output slot that is not
allocated is ignored.

Implementation status and tests
-------------------------------

Everything on this page is built except the re-decode. In this state every
``retain.redecode_cmd`` is refused and ``retain.busy`` stays low.

The tests drive the manager from behavioural models of the format unit, the soft detectors, the
decoder and the read output. The decoder model reads all 152 columns of every job and compares
them with a position map built by walking the block layout, and the replay model compares every
replayed sample and a-priori LLR with what was stored and written. Run them with
``python3 dv/bin/run_tests.py mgr_``.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
     - Result
   * - ``mgr_basic``
     - Back-to-back sectors that converge, records without data in between, a frame cut by an
       early gate fall followed by a full sector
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
   * - ``mgr_overrun``
     - Read output stalled for nine sector periods, refusals checked against the testbench's
       own slot count
     - Passes
   * - ``mgr_reset``
     - Soft reset with sectors in flight and a job in the decoder, then new traffic
     - Passes
   * - ``mgr_retain``
     - Uncorrectable sectors, the retained flag, a re-decode with a wrong and with the right
       sequence number, release
     - Fails: the re-decode is refused because it is not built

``mgr_basic_4``, ``mgr_deadline_4`` and ``mgr_replay_4`` repeat three of the scenarios in the
4-lane build, and they pass.

The proof in ``dv/formal/mgr_desc_order`` shows, without a depth bound (``abc pdr``) on a queue
of 4 entries, that every descriptor leaves the queue exactly once, in the order it was pushed,
never before it is complete, and with the contents of its fill. Run it with
``sby -f mgr_desc_order.sby prove`` in that directory.

Two jobs are never ready together in these tests before the older one's stop time, because each
sector becomes ready one sector period after the one before and a second pass is ready less than
one period before its stop time. A test that makes the earliest-deadline choice decide between two
ready jobs is still missing.
