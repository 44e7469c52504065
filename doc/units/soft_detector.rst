Soft detector
=============

The soft detector (``crz_soft_detector``) turns a framed sector of equalized samples into
6-bit channel LLRs on the code bits of the data field. It is a 16-state noise-predictive
soft-output Viterbi detector (NP-SOVA). The sector is cut into overlapping windows, six
engines work on different windows at the same time, and a reorder stage puts the LLRs back
into recording order. Every engine performs one radix-4 step (two bits) per clock.

The same module serves the live pass, the replay pass and, in the 4-lane build, both at once.
The parameters ``LIVE`` and ``REPLAY`` select which inputs exist.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Port
     - Direction
     - Use
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset.
   * - ``cfg``
     - in
     - Only ``cfg.chan_rst`` is used. It clears the unit like ``rst_n``. All detector
       parameters come from the frame context.
   * - ``live``
     - in
     - Live framed samples (``crz_frame_if.dst``). ``live.ready`` is 1 on every clock outside
       reset, and the unit never makes the live stream wait. When ``LIVE`` is 0 the port is
       ignored and ``live.ready`` is 0.
   * - ``replay``
     - in
     - Replayed samples with a-priori LLRs. ``replay.ready`` applies backpressure. When
       ``REPLAY`` is 0 the port is ignored and ``replay.ready`` is 0.
   * - ``live_llr``
     - out
     - LLRs of live sectors in bit order. Held at 0 when ``LIVE`` is 0.
   * - ``replay_llr``
     - out
     - LLRs of replayed sectors in bit order. Held at 0 when ``REPLAY`` is 0.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Parameter
     - Meaning
   * - ``LANES``
     - Samples per clock on the inputs and LLRs per clock on the outputs (8 or 4).
   * - ``LIVE``, ``REPLAY``
     - Inputs present. The 8-lane build uses one instance of each kind. The 4-lane build uses
       one instance with both set, and then ``LANES`` must be 4.

Input frame
-----------

A frame is the span of one sector from the last 24 bits of sync mark B through the postamble:
``FRAME_BITS`` = 24 + 38,690 + 24 = 38,738 samples. Frame sample f is lane f mod ``LANES`` of
transfer f div ``LANES``, where the transfer with ``first`` is number 0 and a transfer is a
clock with ``valid`` and ``ready`` both high. ``last`` marks the clock that holds
sample 38,737, and the lanes after it on that clock are ignored. Frame sample 24 is data bit 0,
the first bit after sync mark B. A frame can also end early, which is described under
`Short frames`_.

Each sample carries ``y`` (signed 8-bit), ``erase`` and ``apriori`` (signed 6-bit LLR on the
code bit of the same position, positive for c = 0). ``apriori`` is used only at data
positions and only by the replay source. The live source treats it as 0. The context
``ctx`` and ``llr_slot`` are sampled with ``first`` and hold for the whole sector. The detector
uses ``ctx.target.g`` (g0 is ``g[0]``), ``ctx.sd.np`` and ``ctx.sd.llr_shift``.

Windows
-------

Window w (0 to 302) covers frame samples 128w to 128w + N - 1. Its first 24 samples are the
warm-up, the next P are its payload and the last 24 are the tail.

.. list-table::
   :header-rows: 1

   * - Window
     - Length N
     - Payload P
     - Payload data bits
     - Special bits
   * - 0
     - 176
     - 128
     - 0 to 127
     - warm-up is the known tail of sync mark B
   * - 1 to 301
     - 176
     - 128
     - 128w to 128w + 127
     - none
   * - 302
     - 82
     - 34
     - 38,656 to 38,689
     - tail is the known postamble

Inside a window, t is the local position (0 to N-1), and sample t is frame sample 128w + t.
Every window is decoded on its own, from its own samples only. The payload positions are t =
24 to 24 + P - 1, and only they produce LLRs. Window w and window w+1 share 48 samples.

Trellis
-------

x(t) is the NRZ bit at local position t, a(t) = 2x(t) - 1, and c(t) = x(t) xor x(t-1) is the
code bit. The state after bit t holds the four newest NRZ bits:

.. math::

   S(t) = 8x(t) + 4x(t-1) + 2x(t-2) + x(t-3)

A branch at bit t goes from S(t-1) to S(t) and is fixed by the five bits x(t) to x(t-4). Its
pattern, which selects the noise-predictor entry, is the three newest bits:

.. math::

   p = 4x(t) + 2x(t-1) + x(t-2)

The state before t = 0 is free. It is not set from the known bits, and every state starts
with the same path metric.

Branch metric
-------------

Every quantity below is an exact integer. ``>>>`` is an arithmetic right shift (floor
division by a power of two), and clamp(v, lo, hi) limits v to the range.

.. list-table::
   :header-rows: 1
   :widths: 15 55 30

   * - Quantity
     - Definition
     - Range and width
   * - d(p)
     - 16 (g0 a(t) + g1 a(t-1) + g2 a(t-2)) for the three bits of pattern p
     - -384 to 384, signed 10-bit
   * - e(j)
     - y(j) - d of the bits x(j), x(j-1), x(j-2) on the branch
     - -512 to 511, signed 10-bit
   * - e1, e2
     - e(t-1) and e(t-2), each replaced by 0 when its position is below 0 or its sample is
       erased
     - signed 10-bit
   * - pred
     - (q0 e1 + q1 e2 + 64) >>> 7, where q0 = ``np[p].taps[0]`` and q1 = ``np[p].taps[1]``
       are signed 8-bit with 7 fraction bits
     - -1,024 to 1,024
   * - v
     - clamp(e(t) - pred, -255, 255)
     - signed 9-bit
   * - m
     - min((v² · ``np[p].weight``) >> 10, 1023) + ``np[p].bias``, with weight and bias
       unsigned 8-bit. m is 0 when sample t is erased.
     - 0 to 1,278
   * - bm
     - m + u, where u is the a-priori term below
     - 0 to 5,246, unsigned 13-bit

Zones give the pattern with the smallest residual variance the weight 64, not 255, so the clamp
of m lies at ``|v|`` = 128 (8 target units) and the metrics of competing paths are not clipped.
The rule and its measurement are in :doc:`equalizer`, under Scaling.

All three values e(t), e(t-1) and e(t-2) are taken with the bits of the same five-bit branch,
so one bit position has 32 different branch metrics. Positions below 0 are those before the
window start, even where the frame has samples there.

The a-priori term uses the shift k = min(``llr_shift``, 7) and L = clamp(``apriori(t)``,
-31, 31), with L = 0 outside the data positions and on the live source:

.. math::

   u = \begin{cases} \max(L, 0) \cdot 2^k & c(t) = 1 \\ \max(-L, 0) \cdot 2^k & c(t) = 0 \end{cases}

The metric is a cost, so the smaller path metric wins, and the difference between the c = 1
and c = 0 branches of an otherwise equal pair is exactly L · 2^k.

Known bits
----------

Window 0 starts on the last 24 bits of sync mark B, and window 302 ends on the postamble. Both
fields are known as code bits. Their NRZ values are not known, because they depend on the
polarity of the read signal, so the detector pins code bits only.

For t = 0 to 23 of window 0, the known code bit c(t) is bit 23 - t of ``SYNC_MARK_B``. Bits 23
to 0 of the mark are 0x7B0352, so c(0) = 0, c(1) = 1 and c(23) = 0. At t = 0 the code bit
x(0) xor x(-1) is formed with the x(-1) of the branch, which is a bit of the free state before
t = 0, as at every other position.

For t = 58 to 81 of window 302, the known code bit is c(t) = 0 for even t - 58 and 1 for odd
t - 58.

At a known position, every branch whose code bit x(t) xor x(t-1) differs from the known code
bit gets bm = 4,095 in place of its computed metric, also when the sample is erased. Branches
that agree keep their metric. The true path of either read polarity therefore passes the known
bits without a forced cost, and the samples choose between the two polarities.

Add-compare-select
------------------

Step n of a window handles bits t = 2n and 2n + 1. The step metric of a two-bit path is the sum
of its two branch metrics (at most 10,492). For the new state s, the four candidate
predecessors are

.. math::

   r_q = 4\,(s \bmod 4) + q, \qquad q = 0 \ldots 3

and candidate q has the metric M_q = PM(r_q) + bm(2n) + bm(2n + 1), taken along the path
r_q, then the state with x(2n), then s. PM is 0 for every state before step 0.

Path metrics are 16-bit unsigned and wrap modulo 2^16. They are never rescaled. A comparison
of a and b means the sign of the 16-bit difference: a is below b when (a - b) mod 2^16 is at
least 2^15. The survivor q* is the candidate below all others, and among equal metrics the
one with the smallest q. The new path metric is PM(s) = M_q*.

Because every state can be reached from every other in two steps and each step metric is at
most 10,492, the largest difference between two path metrics is 20,984, and two candidates
never differ by more than 31,476. Both stay below 2^15, so the wrapped comparison is always
exact. This bound is the invariant that the path-metric proof shows.

Reliability update
------------------

Each state s holds a register of 21 entries after step n. Entry i (0 to 20) is the decided
code bit h(i) and its reliability R(i) (unsigned, 0 to 63) of position 2n - 2 - i on the
survivor path into s. The three newest code bits c(2n + 1), c(2n) and c(2n - 1) follow from
s itself and are not held.

The competitor distances of step n are

.. math::

   \Delta_q = \min\left(\left((M_q - M_{q^*}) \bmod 2^{16}\right) \gg k,\ 63\right)

with k = min(``llr_shift``, 7). Candidate q proposes the entries

* entry 0: c(2n - 2) = (s mod 2) xor (q div 2),
* entry 1: c(2n - 3) = (q div 2) xor (q mod 2),
* entry i for i = 2 to 20: h(i - 2) of state r_q from step n - 1.

The new register of s takes the bits of candidate q*. Its reliabilities are

.. math::

   R_{new}(i) = \min\left(R_{old}(i),\ \min_{q \ne q^*,\ h_q(i) \ne h_{q^*}(i)} \Delta_q \right)

where R_old(i) is 63 for entries 0 and 1 and R(i - 2) of state r_q* otherwise, and the inner
minimum is 63 when no competitor differs. This is the Hagenauer update with the three radix-4
competitors.

The two entries that leave the register at step n are entries 19 and 20 of state r_q* from
step n - 1, before this step's update. They are positions 2n - 23 and 2n - 24. The output of
step n is the pair that leaves the register of the best state, which is the state with the
smallest PM after step n (wrapped comparison, ties to the smallest s). Contents of the
registers before step 0 of a window are arbitrary, and they leave before any payload
position does.

Payload position t therefore leaves at step (t + 24) / 2 for even t, together with t + 1.
The payload of a full window leaves at steps 24 to 87, and that of window 302 at steps 24 to
40.

Output LLRs
-----------

For a payload position with decided bit h and reliability R:

.. math::

   \mathrm{LLR} = \begin{cases} 0 & \text{sample erased} \\
   \mathrm{clamp}((1 - 2h) R - L,\ -31,\ 31) & \text{otherwise} \end{cases}

L is the clamped a-priori LLR of the position (0 on the live source), so the replay pass
sends extrinsic information. A positive LLR means c = 0 is more likely, and -32 is never sent.
A replay frame with all a-priori LLRs at 0 gives the same LLRs as the live pass.

Output stream
-------------

The 38,690 LLRs of a sector leave on ``live_llr`` or ``replay_llr`` in data-bit order, LANES
per clock, lane 0 first. Every window's payload starts a new clock, so window w fills
128 / LANES clocks and window 302 fills 34 / LANES rounded up. The last clock carries 2 LLRs
in lanes 0 and 1 and zeros in the other lanes. ``first`` is set on the clock of data bit 0,
``last`` on the clock of data bit 38,689, and ``llr_slot`` repeats the frame's ``llr_slot`` on
every clock. ``valid`` can drop between clocks of a sector, and the receiver has no ready.
Sectors leave in the order their frames came in.

Short frames
------------

When the read gate falls during a frame, ``last`` comes before sample 38,737. Every lane of the
clock with ``last`` counts as received, so a frame of T transfers holds samples 0 to
``LANES`` T - 1. Every later frame sample is treated as erased, with its a-priori LLR at 0.

The windows that are still open when ``last`` arrives are finished from the samples they hold.
These are the window that holds the last sample and, when that sample lies less than 48 samples
into its window, the window before. Each of them runs its full N/2 steps, and its missing
samples give LLR 0 at their payload positions.

The LLR stream of a short sector ends with the window W that holds the last received sample.

.. math::

   W = \min\left(\left\lfloor \frac{\texttt{LANES}\,T - 1}{128} \right\rfloor,\ 302\right)

The stream carries 128 (W + 1) LLRs for W below 302 and all 38,690 for W = 302. They are
exactly the first LLRs that the model gives for the whole sector with every sample from
``LANES`` T on erased. ``first`` and ``llr_slot`` are as for a full sector, and ``last`` is set
on the clock of the final LLR, which is always a full clock for W below 302. The sector
manager discards these LLRs and frees the slot at ``last``.

Nothing else carries over. The next frame with ``first`` starts at window 0 on the engine
after the last window of the short frame, as for any other sector.

Engines and scheduling
----------------------

Each of the 6 engines has two window stores and two output halves. A window is processed in
N/2 consecutive clocks, and an engine can start its next window one clock after its last
step, so a full window occupies an engine for 89 clocks. Six engines therefore take
6 x 128 / 89 = 8.6 payload bits per clock.

On a single-source instance, window w of the stream goes to engine (w mod 6), counted over
all sectors of that source, and the two stores and output halves of each engine are used in
turn. On the shared 4-lane instance, every engine keeps store 0 for live windows and store 1
for replay windows. Live and replay windows are each dealt round-robin over the engines.
An idle engine takes a full live store first. It takes a full replay store only when its live
store is empty, so a replay window always ends before the live window behind it has to start.

The replay frame is accepted (``replay.ready`` = 1) unless its clock starts a new window whose
store is still in use. The live frame is never held, and the checker flags a live window that
finds its store in use. An engine starts a window only when the output half of that window is
free, so no LLR is overwritten before the reorder stage has sent it.

Latency
-------

The samples of a step are read in one clock, and its output pair is written 13 clocks later.
An output half is sent as soon as it is complete and every earlier window of the same source
has been sent. The latency of a sector is set by window 301, which can start only when the
last sample of its tail has arrived and which then needs 89 clocks in its engine.

The table gives the largest latency that the unit testbench measured, in clocks from the clock
that carries the frame's ``last`` to the clock that carries the LLR stream's ``last``.

.. list-table::
   :header-rows: 1

   * - Instance
     - Source
     - Latency
   * - 8 lanes, live only
     - live
     - 118
   * - 8 lanes, replay only
     - replay
     - 118
   * - 4 lanes, shared
     - live
     - 179
   * - 4 lanes, shared
     - replay
     - 257

On the shared instance the latency depends on how the live and replay windows meet in the
engines, so the figures for that instance are measured values and not bounds. With a replay
frame offered on every clock, the shared instance took both streams at 4 samples per clock
in the testbench.

Structure
---------

Each engine (``crz_sd_engine``) contains four modules in a line, and the step tag travels with
the data through all of them.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``crz_sd_window``
     - Window stores, window start, pair read-out, the delay of the erasures and a-priori values,
       the output LLRs and the two output halves.
   * - ``crz_sd_bmu``
     - Noiseless levels, the errors of the four positions, the a-priori and known-bit costs and
       the sum of the two bits of each radix-4 path. It holds one ``crz_sd_bmu_slice`` per
       predictor pattern, which takes the four branches of that pattern through the taps,
       whitening, square, weight and bias for both bits of the step.
   * - ``crz_sd_acs``
     - Add-compare-select of the 16 states.
   * - ``crz_sd_sova``
     - Best state of the step and the pair that leaves it. It holds one ``crz_sd_sova_row`` per
       state, which keeps the state's competitor distances, its 21-entry register and its
       leaving pair.

``crz_sd_bmu`` has the parameter ``SLICES`` (8) and ``crz_sd_sova`` the parameter ``ROWS`` (16).
A smaller value leaves out the last slices or rows, whose outputs then read as 0. This is used
only to synthesize and lay out a piece of the unit, and the design always uses the full values.
Each slice and row takes its pattern or state only through its ports, so every copy is the same
module.

Reset
-----

``rst_n`` low or ``cfg.chan_rst`` high clears the window stores, the engines, the output
halves and the reorder pointers at the next clock edge. The outputs are not valid while
either is active, and both ``ready`` signals are 0. A frame that is partly received when the reset
ends is dropped up to its ``last``. The next frame with ``first`` starts at window 0 on
engine 0.

Checks
------

The bound checkers assert the following properties in simulation:

* the spread of the path metrics of every engine is at most 20,984 (``crz_sd_acs_checker``),
* a store is allocated only when empty, written only while filling, and an output half is
  freed only after it is complete (``crz_sd_engine_checker``, bound to ``crz_sd_window``),
* ``live.ready`` is 1 whenever ``live.valid`` is 1 outside reset,
* no live window finds its store in use,
* no frame runs past sample 38,737 without ``last``,
* on each output, ``first`` and ``last`` frame either 38,690 LLRs or a whole number of windows
  below that, and no LLR is sent outside a sector (``crz_soft_detector_checker``).

The SymbiYosys proof ``sd_pm`` proves the spread property on ``crz_sd_acs`` by induction at
reduced widths: 6-bit path metrics and step metrics of at most 10, so a spread of at most 20,
which keeps the same margin below half the modulo range as the full widths. ``in_valid``,
``in_start`` and ``rst_n`` are free after the first clock. It uses two more invariants, which it
also proves. Every metric lies within 20 above the best metric of the step before. In every group
of states 4g to 4g + 3, the state whose low two bits equal the group number of that best state
lies within 10 above it. Note that the proof has not been run at the full widths.

Verification
------------

The unit testbench drives whole frames into the detector, compares every LLR with the
project's bit-exact model, and checks ``first``, ``last``, ``llr_slot`` and the zero lanes of the
last clock. The live runs start with an ideal noiseless sector. Except in the reset test, they
end with a second one that is read with the other polarity (every NRZ bit inverted, so every
sample is negated). The LLR signs of the noiseless sectors must also match the written code
bits. The other sectors are noisy, with random targets and predictor tables, and one sector of
each source has erased spans at both frame edges and a 160-bit burst. Replay sectors carry
random a-priori LLRs, including -32. Every test below passed on the seeds listed.

.. list-table::
   :header-rows: 1

   * - Test
     - Instance
     - Contents
     - Seeds
   * - ``sd_live_8``
     - 8 lanes, live
     - four sectors back to back with gaps of 8 to 30 clocks
     - 1, 2
   * - ``sd_replay_8``
     - 8 lanes, replay
     - three sectors with random valid gaps and backpressure
     - 1, 2
   * - ``sd_replay_zero_8``
     - 8 lanes, replay
     - four sectors with zero a-priori input (ideal, noisy, erased and read with the other
       polarity), each checked against the model's live pass of the same frame
     - 1, 2
   * - ``sd_shared_4``
     - 4 lanes, shared
     - four live and three replay sectors at the same time
     - 1
   * - ``sd_shared_zero_4``
     - 4 lanes, shared
     - the four live sectors sent again on the replay source with zero a-priori input, whose
       LLRs must equal those of the live pass
     - 1
   * - ``sd_reset_8``
     - 8 lanes, live
     - a channel reset in the middle of a sector, then a full sector
     - 3
   * - ``sd_short_8``
     - 8 lanes, live
     - five short frames (ending in window 0, on the first clock of window 10, 24 samples into
       window 20, in window 151 and in window 302), then a full sector
     - 1
   * - ``sd_short_4``
     - 4 lanes, shared
     - the same frames on the live source, and in reverse order on the replay source
     - 1

The short frame tests also check that each short sector ends with exactly one ``last`` after
the number of LLRs given under `Short frames`_, and they stop with a failure when the run does
not end within 60,000 clocks. The latency of a short sector is not covered by the latency
table. The largest measured values are 139 clocks on the 8-lane live instance, and 215 (live)
and 250 (replay) clocks on the shared instance.
