Format unit
===========

The format unit (``crz_format``) watches the FDTS decision stream of a read gate, finds the
preamble and a sync mark, and frames the sector. It then sends the span from the last 24 bits of
sync mark B through the postamble, with the matching equalized samples, to the live soft detector
and the sector manager. It also builds the erasure ranges of the sector, and it gives the sector
manager one record per read gate, in gate order, that carries the gate's outcome.

The unit works on code bits, and the sync search on transition bits formed from them (see
"Sync search"). With the decisions ``x(b)`` of one sector, the code bit is
``c(b) = x(b) xor x(b-1)``. Bit ``b`` counts from 0 at lane 0 of the clock that carries
``dec.tag.start``. The erasure flag of bit ``b`` is ``dec.erase`` of its lane.

The first code bit of a sector, ``c(0)``, would need ``x(-1)``, the NRZ level before the gate,
which the unit cannot know. It is formed with ``x(-1) = 0`` and then left out of the preamble
run and the sync search. Every detection and framing decision therefore uses ``c(1)`` and later
bits only, and you will get the same result from a read of either polarity and whatever level the
track has ahead of the gate.

A clock that carries ``dec.restart`` (:doc:`fdts`, Restart clock) can jump at lane 0 from the
decisions of an open start to the track level. In such a clock the unit takes ``dec.x[0]`` as the
level before lane 0, so the code bit of lane 0 is 0. That is the true code bit, because the FDTS
closes the start in a clock without a transition.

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
     - Zone banks and ``chan_rst``. The unit reads ``cfg.bank[tag.bank].fmt`` and copies
       ``target``, ``sd`` and ``dec`` of that bank into the sector context.
   * - ``gate``
     - in
     - Qualified read gate. Only ``start``, ``ignore``, ``ignore_result``, ``tag`` and ``seq``
       are used.
   * - ``dec``
     - in
     - Decisions ``x``, aligned samples ``y``, ``erase`` and ``tag``. ``valid`` is high while
       the qualified read gate is high.
   * - ``acq``
     - out
     - ``preamble``, ``sync`` and ``sector_end`` pulses to the gain and timing loops
   * - ``frame``
     - out
     - Framed samples to the live soft detector (``ready`` must be 1 whenever ``valid`` is 1)
   * - ``mgr``
     - out/in
     - ``crz_fmt_mgr_if.fmt``: slot requests and sector records
   * - ``release_bank_valid``, ``release_bank``
     - out
     - One pulse per read sector when its zone bank is no longer needed

Preamble detection
------------------

A bit ``b >= 2`` continues the preamble run when ``c(b) != c(b-1)`` and neither bit ``b`` nor
bit ``b-1`` is erased. Bit 1 never continues the run, because it would be compared with
``c(0)``. The run length is ``R(0) = R(1) = 0`` and ``R(b) = R(b-1) + 1`` for a bit that
continues the run, otherwise 0. With ``T = max(fmt.preamble_threshold, 1)``, the preamble is
detected at the first bit ``P`` with ``P < 352`` and ``R(P) >= T``. Only one detection is made
per sector, and no detection is made from bit 352 on. The decisions can be wrong in much of the
preamble until the timing correction lands, so the run can start late in the preamble, and a
sector can also be detected in the 2T gap field before mark B.

The detection is flagged when some bit before ``P`` is erased. A flagged detection is searched
like any other, and only its forced frame is placed differently (see "Flagged preamble").

``acq.preamble`` is asserted for one clock, 3 clocks after the ``dec`` clock that carries bit
``P``.

Sync search
-----------

The marks are searched on transition bits ``s(b) = c(b) xor c(b-1)``, which equal
``x(b) xor x(b-2)``. The error event of the [3, 0, -3] target that flips alternate NRZ bits of a
run inverts a whole run of code bits, and its noiseless samples differ from the written ones in
two places only. Such an event changes exactly two transition bits, at the first flipped code bit
and one past the last, however long the run is. A single wrong decision also changes two. Code
bit 0 and the bit before it are taken as erased, so ``s(0)`` and ``s(1)`` are always erased, and
``s(b)`` is erased when bit ``b`` or bit ``b-1`` is erased.

Each mark ``M`` is compared with its own transition pattern ``M'``, with
``M'[j] = M[j] xor M[j+1]`` for ``j < 31``. The bit ahead of a mark is the last bit of the
preamble or of the gap field, and it is 1 in both fields, so ``M'[31] = M[31] xor 1``. This
gives:

.. list-table::
   :header-rows: 1

   * - Mark
     - ``M``
     - ``M'``
   * - A
     - ``SYNC_MARK_A`` = 0x31EE6C16
     - ``SYNC_DIFF_A`` = 0xA9195A1D
   * - B
     - ``SYNC_MARK_B`` = 0xC27B0352
     - ``SYNC_DIFF_B`` = 0x234682FB

The distance of a mark at end position ``q`` compares ``s(q-31+i)`` with ``M'[31-i]`` for
``i = 0..31``, so that bit 31 of the mark is the earliest bit. Its first transition bit
``s(q-31)`` thus takes in the bit ahead of the mark, ``c(q-32)``, which lies in the preamble or
the gap field, and it is erased when that bit is erased. Erased transition bits are left out.
``D(q)`` is the number of unerased transition bits that differ and ``N(q)`` is the number of
unerased transition bits. The mark matches at ``q`` when ``D(q) <= fmt.sync_max_distance`` and
``N(q) >= fmt.sync_min_bits``. Mark A and mark B follow the same rule with their own ``M'``. In
each window, the first (smallest) matching position is taken, and a match at the last position of
a window is accepted like any other.

Both registers therefore count transition bits. An error event or a wrong decision inside a mark
adds 2 to ``D(q)``. It adds 1 when its flipped code bits include the bit ahead of the mark or the
last bit of the mark, because its other transition then lies outside the mark. The default limit
of 4 therefore accepts two events of any length. An erased run of ``m`` code bits inside a mark
removes ``m + 1`` transition bits from ``N(q)``, or ``m`` when it ends at the last bit of the
mark.

The correlator keeps the last 32 code bits and their erasure flags, one more than a mark, because
the first transition bit of a mark takes in the bit ahead of it. It forms the transition bits over
that history and the lanes of the current clock ahead of the counters of eight bits, so the
distances take as many clocks as on code bits and the ``acq.sync`` timing below holds.

Each mark is taken only at the end positions where a sector can hold it, from ``early`` bits
before its written end to one mark length and ``late`` bits after it, with
``early = fmt.sync_early`` and ``late = fmt.sync_late``. The written ends are bit 191 for mark A
and bit 383 for mark B. The windows are placed as follows:

.. list-table::
   :header-rows: 1

   * - Window
     - Mark
     - First position
     - Last position
   * - A, preamble detected
     - A
     - ``max(191 - early, 95)``
     - ``223 + late``
   * - A, preamble detected
     - B
     - ``max(383 - early, 95)``
     - ``415 + late``
   * - B, no preamble detected
     - B
     - ``max(383 - early, 360)``
     - ``415 + late``

Window A is searched once the preamble is detected, over the positions of both marks in order.
The first position at which a mark matches inside its own range is taken, and mark A wins when
both match at one position. The run that was detected can start late in the preamble or lie in
the gap field, and decision errors inside it do not matter, because the ranges do not depend on
``P``. A match of mark B that ends in the preamble or in mark A is therefore never taken. A
detected sector has no window B. Without a detection, window B looks for mark B alone from bit
360 at the earliest, which is the first position the unit can still search once detection has
expired at bit 351. A window whose first position lies after its last position contains no
position and ends without a match.

Late detection
~~~~~~~~~~~~~~

The decisions in the preamble are often wrong until the first timing correction lands, so the
run can be detected late, after mark A has passed (``P + 32 > 191 - early``). The unit therefore
counts the mark distances at every position of both ranges, also before the detection, and keeps
the first match. A match ahead of the detection is taken when the detection is made. The ranges
never start before bit 95, because the first frame bit of a mark B match there (bit 72) is the
oldest bit that the frame delay line of either build still holds at the last detection.

When a defect erases the preamble, the loops acquire on the gap field (see "Flagged preamble"),
and the end of the preamble and mark A are read before the first timing correction. Mark A then
usually fails, and these decisions can come within the distance limit of a mark at some position.
Because mark B is taken only in its own range, they can frame the sector only on a false mark A
inside the range of mark A. Otherwise mark B, read after the loops have acquired, frames the
sector at its written place.

With the default register values, each range holds 57 positions (``early + late + 33``), so a
detected sector compares 114 positions and a sector without a detection 57, wherever the run was
detected. A random 32-bit word lies within 4 bit errors of a given mark with probability 9.65e-6.
The transition bits of random code bits are themselves independent and uniform, so this figure is
the same in the transition domain as for a match on code bits. The false-sync probability on
random data is therefore 1.10e-3 for a detected sector and 5.5e-4 without a detection.
``make test`` fails when the exact chance, ``1 - (1 - p)^n``, exceeds 4.8e-3 after a late
detection or 7.1e-3 after any detection.

Note that the bits around the marks are not random data. Their distances in the transition domain
are given below, with the figures of a match on code bits for comparison. A window shifted by 1 to
8 bits in the written sector counts the data bits after mark B as unknown, and so does the
nearest window, which is any other end position in the mark's own range with at least 24 known
bits.

.. list-table::
   :header-rows: 1

   * - Distance
     - Mark A
     - Mark B
     - Code bits (A, B)
   * - Own copy shifted by 1 to 8 bits
     - 13
     - 12
     - 14, 12
   * - 2T pattern (a run of ones in the transition domain)
     - 17
     - 17
     - 16, 16
   * - Nearest other window in the mark's range
     - 13 (end 186)
     - 12 (end 390)
     - 14, 12
   * - Fewest wrong code bits for a match at another window in the mark's range
     - 5 (end 193)
     - 4 (end 390)
     - 10, 8

A false match needs fewer wrong decisions on transition bits than on code bits, because one wrong
decision moves two transition bits. The nearest windows in both ranges are shifted copies of the
mark. The window of mark A at bit 193 is reached only when mark A has failed at bit 191, and the
window of mark B at bit 390 only when mark B has also failed at bit 383.

``make test`` checks every distance and false-sync figure of this section with
``dv/scripts/sync_distance.py``. It recomputes them from the field lengths and the marks alone,
and fails when one differs from this page at the precision given or falls short of the bounds
given here (:doc:`../verification`, Sync mark figures). You can run it on its own with
``python3``.

Framing at the reference SNR
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make sync_rate`` measures how often a sector is lost to framing with the loops closed. It reads
10,000 cold-started sectors per build at 23 dB and at 24 dB through the read model (front end,
equalizer, FDTS, gain and timing loops and the format stage), with random data, a random start
phase, 0 ppm and the gate opened 4 clocks ahead of the preamble. Each sector is framed with the
default sync registers and without a forced frame. A sector is lost when neither mark matches or
when its frame lies away from the written position. The written position is found in the
decisions from the data bits after mark B, because a start phase near half a bit can lock the
timing loop on the neighbouring bit, and the marks then lie one bit off in the decisions as well.
Such a sector is framed on its marks and is not lost. The target is no lost sector at the
reference SNR, because the throughput target allows no dropped sector there.

The counts of the last run are given in :doc:`../results` (Sync rate). A run of 10,000 sectors
without a loss bounds the lost-sector rate of one build at one SNR below 3e-4 (95 % confidence),
and it cannot show a lower rate.

The table below gives the chance of a false match at each offset from a written mark, over the
early and late margins of the default registers (-8 to +16 bits). For each end position, each of
the 33 code bits that the window takes in is taken as wrong on its own, at the rate that
``make sync_rate`` measured on that sector bit over all its sectors at 23 dB, and the data bits
after mark B are taken as random. The figure is the chance that ``D(q) <= 4`` with the mark's
transition pattern. The distance column gives ``D(q)`` of the written sector and the number of
known transition bits, which falls below 32 where the window reaches into the data field. A
window at a negative offset from mark A is searched before mark A, and a window at a positive
offset only after mark A has failed at its own position. Every position in the mark B columns
lies after the written mark A, so it is reached only when mark A has failed.

.. list-table::
   :header-rows: 1

   * - Offset
     - Mark A distance
     - Mark A, 8 lanes
     - Mark A, 4 lanes
     - Mark B distance
     - Mark B, 8 lanes
     - Mark B, 4 lanes
   * - -8
     - 14 of 32
     - 4.6e-14
     - 5.9e-15
     - 17 of 32
     - 1.3e-16
     - 1.5e-15
   * - -7
     - 15 of 32
     - 4.0e-15
     - 6.1e-16
     - 17 of 32
     - 9.6e-14
     - 2.7e-13
   * - -6
     - 22 of 32
     - 6.1e-15
     - 1.4e-15
     - 19 of 32
     - 8.1e-16
     - 9.0e-16
   * - -5
     - 13 of 32
     - 2.2e-10
     - 1.1e-10
     - 19 of 32
     - 7.9e-19
     - 1.6e-18
   * - -4
     - 17 of 32
     - 5.0e-14
     - 9.7e-15
     - 17 of 32
     - 3.6e-19
     - 3.7e-18
   * - -3
     - 17 of 32
     - 1.2e-13
     - 3.2e-14
     - 15 of 32
     - 8.0e-18
     - 4.5e-17
   * - -2
     - 15 of 32
     - 1.3e-10
     - 7.7e-11
     - 16 of 32
     - 9.8e-18
     - 1.1e-17
   * - -1
     - 20 of 32
     - 3.8e-13
     - 2.1e-13
     - 16 of 32
     - 3.7e-13
     - 4.7e-13
   * - +1
     - 21 of 32
     - 3.1e-14
     - 1.2e-14
     - 15 of 31
     - 6.5e-13
     - 1.0e-12
   * - +2
     - 14 of 32
     - 4.2e-08
     - 3.9e-08
     - 14 of 30
     - 1.3e-16
     - 1.3e-16
   * - +3
     - 18 of 32
     - 2.1e-13
     - 2.4e-13
     - 13 of 29
     - 1.1e-13
     - 1.2e-13
   * - +4
     - 17 of 32
     - 6.7e-14
     - 6.7e-14
     - 14 of 28
     - 3.2e-12
     - 3.7e-12
   * - +5
     - 13 of 32
     - 9.2e-09
     - 9.6e-09
     - 15 of 27
     - 5.2e-14
     - 8.2e-14
   * - +6
     - 20 of 32
     - 4.7e-14
     - 2.2e-14
     - 14 of 26
     - 1.1e-10
     - 1.1e-10
   * - +7
     - 13 of 32
     - 1.5e-13
     - 1.0e-13
     - 12 of 25
     - 9.3e-10
     - 1.7e-09
   * - +8
     - 13 of 32
     - 1.3e-08
     - 1.2e-08
     - 12 of 24
     - 9.8e-12
     - 1.2e-11
   * - +9
     - 16 of 32
     - 7.1e-12
     - 3.9e-12
     - 12 of 23
     - 2.0e-12
     - 3.1e-12
   * - +10
     - 17 of 32
     - 4.4e-15
     - 9.4e-15
     - 12 of 22
     - 1.6e-11
     - 2.6e-11
   * - +11
     - 16 of 32
     - 2.1e-11
     - 2.1e-11
     - 10 of 21
     - 2.8e-10
     - 4.2e-10
   * - +12
     - 16 of 32
     - 1.7e-12
     - 7.2e-13
     - 10 of 20
     - 1.0e-09
     - 1.5e-09
   * - +13
     - 16 of 32
     - 1.4e-16
     - 4.9e-17
     - 12 of 19
     - 2.7e-10
     - 3.6e-10
   * - +14
     - 19 of 32
     - 2.2e-14
     - 9.8e-15
     - 9 of 18
     - 4.6e-08
     - 5.0e-08
   * - +15
     - 14 of 32
     - 1.0e-12
     - 8.7e-13
     - 8 of 17
     - 1.8e-09
     - 2.6e-09
   * - +16
     - 14 of 32
     - 1.2e-11
     - 7.6e-12
     - 9 of 16
     - 6.1e-11
     - 1.0e-10

A bit on which the run saw no error counts as error-free, so the smallest figures are limited by
the size of the run. The decision errors of the [3, 0, -3] target come in events that change two
transition bits together, and the errors in the preamble before the timing correction lands are
correlated, so these figures rank the positions and do not give a rate of lost sectors. At 24 dB
the figure of every offset is at most a fifth of its figure at 23 dB. ``make sync_rate`` prints
both, and ``python3 dv/bin/run_sync_rate.py --from-log`` prints the tables again from the log of
the last run. Summed over the searched end positions past the offsets of the table, and over
every searched end position, the chances are as follows.

.. list-table::
   :header-rows: 1

   * - Positions
     - 8 lanes, 23 dB
     - 8 lanes, 24 dB
     - 4 lanes, 23 dB
     - 4 lanes, 24 dB
   * - Mark A, gap field, end 208 to 239
     - 7.3e-17
     - 5.0e-20
     - 9.2e-17
     - 1.5e-18
   * - Mark B, data, end 400 to 431
     - 1.8e-04
     - 1.8e-04
     - 1.8e-04
     - 1.8e-04
   * - Every searched end but the written marks
     - 1.8e-04
     - 1.8e-04
     - 1.8e-04
     - 1.8e-04

The windows of mark A past offset +16 lie mostly on the 2T pattern of the gap field, so a false
match there needs many wrong decisions. The data row is reached only when both marks have failed, and it gives nearly
all of the sum.

Flagged preamble
~~~~~~~~~~~~~~~~

An asperity or a dropout that covers the preamble erases its bits, so the run can only start after
them. When no clean preamble window is left, the loops take their acquisition on the gap field
(see :doc:`loops`, "Without a coarse window"), and mark A is read before that acquisition has
landed. Its decisions are then mostly wrong, so mark A does not match and mark B frames the
sector in window A. If no run is found before bit 352, window B frames the sector on mark B.
Window A is kept for a flagged detection, because a sector whose mark B is lost can
still be framed on a mark A that was read correctly.

A forced frame of a flagged detection is placed at bit 360, as without a detection, because the
start of a run that follows erased bits tells nothing about the start of the preamble.

An asperity across mark A usually starts after ``P``, and the detection is then not flagged. In
either case the erased mark A bits are left out of its distance, too few remain for a match, and
mark B frames the sector in window A. Note that the erased track ahead of a gate that opened early is flagged when the zone
enables the dropout detector, and then every forced frame of that zone is placed at bit 360.

Framing
-------

The framing position ``F`` is the sector bit that becomes frame bit 0. It is the first of the
last 24 bits of mark B.

.. list-table::
   :header-rows: 1

   * - Outcome
     - ``F``
   * - Mark A matched at ``qA``
     - ``qA + 169``
   * - Mark B matched at ``qB`` (window A or B)
     - ``qB - 23``
   * - No match, ``tag.retry = RETRY_FORCE_SYNC``, preamble detected at ``P`` and not flagged
     - ``P - T - c(P - T) + 360``
   * - No match, ``tag.retry = RETRY_FORCE_SYNC``, no preamble detected or the detection flagged
     - ``360`` (the nominal first bit of the last 24 bits of mark B)
   * - No match, any other retry mode
     - none: the sector reports ``SYNC_MISSED``

A forced frame of a detection that is not flagged is placed as if the preamble had started at
the first bit of the detected run, ``P - T``, or one bit before it (``T`` as in the preamble
detection), so it follows a sector whose gate opened early by the same number of bits. The
preamble starts on a code bit of 0, so the start is taken as ``P - T`` when ``c(P - T) = 0`` and
as ``P - T - 1`` otherwise. This phase of the alternation tells a preamble at bit 0, whose run
can start at bit 1 at the earliest, from a preamble at bit 1. It also gives the same frame for
either NRZ level of the track ahead of an early gate, although that level changes the first
preamble code bit as read and can move ``P`` by one bit.

``acq.sync`` is asserted for one clock, 5 clocks after the ``dec`` clock that carries the matched
end position, or, for a forced frame, the last position of the window that was searched. For a
match behind a late detection (through the ``dec`` clock that carries bit ``P``), it is asserted
5 clocks after the next ``dec`` clock, which is one clock later than for a match in that clock.
If the gate falls right after the clock that carries ``P``, there is no next clock, and the sector
reports ``GATE_ERROR`` without ``acq.sync``. A sector with no match and
no forced frame has no ``acq.sync``.

When the framing is decided and bit ``F`` has arrived, the unit requests a sample slot and an LLR
slot from the sector manager (``mgr.alloc_req``). If the manager refuses, no frame is sent and the
sector reports ``OVERRUN``. Otherwise frame bit ``f`` (``0 <= f < FRAME_BITS``) is sector bit
``F + f``, and frame clock ``k`` carries frame bits ``k*LANES`` to ``k*LANES + LANES - 1`` in
lanes 0 to ``LANES - 1``. The frame clock ``k`` appears exactly ``FRAME_DELAY`` clocks after the
``dec`` clock that carries sector bit ``F + k*LANES``.

.. list-table::
   :header-rows: 1

   * - Build
     - ``FRAME_DELAY``
     - Frame clocks
     - Valid lanes in the last clock
   * - 8 lanes
     - 48
     - 4,843
     - 2
   * - 4 lanes
     - 84
     - 9,685
     - 2

``frame.first`` is high on the first frame clock and ``frame.last`` on the clock that holds the
last sample. Lanes past the last sample carry ``y = 0`` and ``erase = 0``. ``frame.apriori`` is
always 0. ``frame.llr_slot`` is the LLR slot granted by the manager, and ``frame.ctx`` holds the
gate's ``seq``, the tag's ``zone`` and ``retry``, and ``target``, ``sd`` and ``dec`` of
``cfg.bank[tag.bank]`` as they were in the clock of the slot request. ``llr_slot`` and ``ctx``
are constant for the whole frame, and ``valid`` is high on every clock from ``first`` to
``last``.

Erasure ranges
--------------

The erasure ranges cover data bits only. Data bit ``d`` (0 to 38,689) is frame bit ``d + 24``. A
run is a maximal group of consecutive erased data bits. The first 15 runs each get a range
(``first`` and ``last`` data bit, both inclusive). Range 16 starts at the first bit of run 16 and
ends at the last erased data bit of the sector, so it covers every later run and the unerased bits
between them. The range count is 0 to 16. ``erased_bits`` is the number of erased data bits,
saturated at 16,383. Ranges and the count are reported for a completed frame only.

The ranges travel to the sector manager in the record. It zeroes the channel and a-priori LLRs
inside each range, widened by a guard, before the decoder or the replay pass reads them (see
:doc:`sector_manager`, Erasure pointers).

Records
-------

The unit sends one record per read gate to the manager, in the order of ``gate.start``. A gate
with ``gate.ignore`` set gives a record at once (after the records of earlier gates), with the
result ``gate.ignore_result``. Every other gate is paired with the next sector on ``dec``, and its
record is sent when the sector is closed.

.. list-table::
   :header-rows: 1

   * - Case
     - ``result``
     - ``captured``
     - ``has_data``
   * - Frame completed
     - ``GOOD`` (the decoder decides)
     - 1
     - 1
   * - Framed, manager refused the slots
     - ``OVERRUN``
     - 0
     - 0
   * - No match and no forced frame
     - ``SYNC_MISSED``
     - 0
     - 0
   * - Gate fell before the sector closed, no slots held
     - ``GATE_ERROR``
     - 0
     - 0
   * - Gate fell during the frame
     - ``GATE_ERROR``
     - 1
     - 0
   * - Ignored gate
     - ``gate.ignore_result``
     - 0
     - 0

Every record carries ``seq`` (``gate.seq`` at the gate's start) and ``zone`` (``gate.tag.zone``).
The unit holds up to 16 gates that are owed a record. A decision sector that starts when no gate
is waiting for it (after a soft reset) is not searched and gives no record.
A record with ``has_data`` also carries ``erased_bits``, the range count and the ranges. The
record of a completed frame is sent after ``frame.last``.

Sector end and early gate fall
------------------------------

A framed sector closes when sector bit ``F + FRAME_BITS - 1`` arrives, and a sector without a
match closes when the last position of the window that was searched arrives. If ``dec.valid`` falls before that, the
sector reports ``GATE_ERROR``. When this happens during the frame, the frame is cut short:
``frame.last`` comes on the clock that holds the last received sample, and later lanes are zero.
You must therefore expect a frame shorter than ``FRAME_BITS`` in a soft detector, and only for a
sector whose record has ``captured = 1`` and ``has_data = 0``. Bits that arrive after a sector
has closed are not used.

``acq.sector_end`` is asserted for one clock per non-ignored gate, 5 clocks after the ``dec``
clock that carries the closing bit, or 5 clocks after the first clock in which ``dec.valid`` is
low for a gate that fell early.

A sector whose slot request was refused keeps the result ``OVERRUN`` even when its gate falls
early.

``release_bank_valid`` is asserted for one clock per non-ignored gate, in the clock after the
first clock in which ``dec.valid`` is low, with ``release_bank`` equal to the ``tag.bank`` of
that sector. Ignored gates take no bank and release none.

Retry modes
-----------

The retry mode comes from ``tag.retry`` and travels in ``frame.ctx.retry``. Only
``RETRY_FORCE_SYNC`` changes the behaviour of this unit. The unit asserts the ``acq`` pulses in
every mode, and the loops decide what to do with them in ``RETRY_FROZEN``.

Soft reset
----------

While ``cfg.chan_rst`` is high, the search and frame state is cleared, ``frame.valid`` and the
``acq`` outputs are low, and no record or slot request is sent. A frame in progress stops without
``frame.last``, because every receiver of the frame is in reset too. Every gate that has started
and not yet been recorded is given the result ``ABORTED``, and these records are sent in gate
order after ``chan_rst`` falls. No ``release_bank_valid`` pulse is given for a sector cut by the
soft reset, so the control block must clear its bank use counts with the soft reset.

Format-to-manager interface
---------------------------

``crz_fmt_mgr_if`` carries the slot requests and the records. Neither direction has
backpressure: the manager must take every request and record in the clock it is offered.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Description
   * - ``alloc_req``
     - fmt to mgr
     - One-clock request for a sample slot and an LLR slot
   * - ``alloc_ack``
     - mgr to fmt
     - High exactly one clock after ``alloc_req``
   * - ``alloc_ok``
     - mgr to fmt
     - With ``alloc_ack``: 1 when both slots are granted
   * - ``alloc_llr_slot``
     - mgr to fmt
     - With ``alloc_ack``: the granted LLR slot
   * - ``rec_valid``
     - fmt to mgr
     - One record in this clock
   * - ``rec_seq``, ``rec_zone``
     - fmt to mgr
     - Sequence number and zone of the gate
   * - ``rec_result``
     - fmt to mgr
     - ``crz_result_e`` as in the record table
   * - ``rec_captured``
     - fmt to mgr
     - The record belongs to the oldest granted request that has no record yet
   * - ``rec_has_data``
     - fmt to mgr
     - The frame completed and the sector is to be decoded
   * - ``rec_erased_bits``
     - fmt to mgr
     - Erased data bits, saturated at 16,383
   * - ``rec_range_count``
     - fmt to mgr
     - Number of valid erasure ranges, 0 to 16
   * - ``rec_ranges``
     - fmt to mgr
     - ``ERASE_RANGES`` entries of ``crz_erase_range_t`` (entry 0 first)

Frames are sent in the order of the granted requests, so the manager pairs each frame and each
captured record with its grant by order alone.

Tests
-----

Each test drives the decision stream from sectors built in the code domain, and a testbench
model written from this page predicts the framing, the frame contents and timing, the records and
the ``acq`` pulses. Every test runs in both builds (``fmt_<name>_8`` and ``fmt_<name>_4``) with
``python3 dv/bin/run_tests.py fmt_``.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``fmt_window``
     - The whole sector at the early margin and one and two bits past it, mark B at the last
       position of window A and one past it, runs that start late in the preamble, decision
       errors and one-bit slips inside the run, runs detected in the gap field with mark A behind
       the detection, at both ends of its early margin and corrupted, a copy of mark B in the gap
       field and one over the end of the preamble and mark A behind such a detection, mark B
       moved through the gap field with mark A erased, and a copy of mark A at the late end of
       its range and one bit past it. The testbench checks the expected frame of the copies and
       of the early margin on its own, besides comparing the unit with its model.
   * - ``fmt_missed``
     - Both marks corrupted, in normal and forced-sync mode, and a sector with no preamble
       detection framed by mark B from the gate
   * - ``fmt_mark_b``
     - Mark B alone at the distance and erasure limits and one step past each, counted in
       transition bits, with mark A erased or corrupted
   * - ``fmt_flagged``
     - Erased bits before the detection (over the start, middle and end of the preamble, a single
       bit next to the run, a gate lead), with mark A read, corrupted and erased, mark B at both
       ends of its window and corrupted, in normal and forced-sync mode, and an asperity across
       mark A that starts just after the detection
   * - ``fmt_erase``
     - 3, 16, 17 and 40 erasure runs, single-bit runs, runs at both ends of the data field and
       a fully erased data field
   * - ``fmt_gates``
     - Gates that fall before the preamble, in the search, between framing and ``F``, in the
       frame and near its end, ignored gates in between and during a sector, and refused slots
   * - ``fmt_reset``
     - A gate in the first clock after each hard and soft reset, with the decisions one clock
       after the gate or at the usual distance, a soft reset in the middle of a sector with an
       ignored gate owed a record, a decision sector that starts in the first clock after a soft
       reset that aborted its gate, then a normal sector
   * - ``fmt_polarity``
     - The preamble at bit 0, at bit 1 and at bit 6, with the track ahead at either NRZ level,
       each read as written and negated, both marks 6 transition bits from a match and a forced
       frame. The frame is expected at the written position (bit 360 plus the lead).
   * - ``fmt_restart``
     - Leads of 0 to 32 bits over a track at either NRZ level, read as written and negated, with
       the decisions held at 0 up to a clock that carries ``dec.restart`` and jumps to the track
       level, as from an FDTS whose start stays open. Both marks are 6 transition bits from a
       match, the frame is forced, and the preamble threshold is 2, 1 and 32. At a threshold of
       2 or 1 a code bit of 1 at the jump would start a detection there.
   * - ``fmt_random``
     - Random lead-in, preamble length, bit errors, 160-bit erasures, gate lengths, retry mode,
       read polarity, ignored gates and refusals, on several seeds
   * - ``fmt_events``
     - One inverted run of 6, 8 or 10 code bits, as a [3, 0, -3] event of 3, 4 or 5 NRZ bits
       gives, at every third start position in each mark and at the last one, with the other mark
       erased, then one event in each mark, and two and three events of 3 NRZ bits in mark B. The
       testbench also checks that a match on code bits would miss every one of these marks
