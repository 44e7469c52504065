FDTS/DF detector
================

The fast decision detector (``crz_fdts``) turns the equalized samples into NRZ decisions for
the gain and timing loops, the offset loop, the equalizer adaptation and the sync-mark search.
It is a fixed-delay tree search with decision feedback, with tree depth 2 on the 3-tap causal
target G = [g0, g1, g2] of the zone. Every lane decides one bit per clock, and the unit never
stalls.

Signal model
------------

You can read the equalized sample of bit k as

.. math::

   r(k) = 16\,(g_0 a(k) + g_1 a(k-1) + g_2 a(k-2)) + n(k), \qquad a(k) = 2x(k) - 1

where x(k) is the NRZ bit. The root of the tree is bit d, and its three observations are
r(d), r(d+1) and r(d+2). The two older bits a(d-1) and a(d-2) come from the unit's own earlier
decisions (decision feedback). The eight look-ahead paths are the eight values of
(a(d), a(d+1), a(d+2)). With the feedback bits fixed, the noiseless level of a path at time t is
16 s(t), with s(t) = g0 a(t) + g1 a(t-1) + g2 a(t-2), and its metric is

.. math::

   M = -\sum_{t=d}^{d+2} (r(t) - 16\,s(t))^2

Decision rule
-------------

The decision x(d) is 1 when the best path with a(d) = +1 has a larger metric than the best path
with a(d) = -1, and 0 when it has a smaller one. A tie goes to the previous decision x(d-1), so
a negated read, whose feedback is complemented, decides the complement there too. This is the
maximum-metric decision of *The Role of SP in Data-Storage*, section "Fixed-Delay Tree
Search", and the hardware evaluates it in the signal-space form of the section "Signal-Space
Formulation of FDTs".

Each of the 16 pairs (i, j), with path i = (+1, b1, b2) and path j = (-1, c1, c2), gives one
bisecting plane. Dividing the metric difference by 64 gives exact integers:

.. math::

   (M_i - M_j)/64 = F_{ij} - K_{ij}

.. math::

   F_{ij} = A + \delta_1 B + \delta_2 C, \quad
   A = g_0 r(d) + g_1 r(d+1) + g_2 r(d+2), \quad
   B = g_0 r(d+1) + g_1 r(d+2), \quad
   C = g_0 r(d+2)

.. math::

   \delta_1 = (b_1 - c_1)/2, \quad \delta_2 = (b_2 - c_2)/2, \quad
   K_{ij} = 4 \sum_{t=d}^{d+2} (s_i(t)^2 - s_j(t)^2)

F depends only on the samples and the target, so the 16 planes use 9 distinct linear forms.
K depends on the target and on the two feedback bits. The decision is

.. math::

   x(d) = \bigvee_{i} \bigwedge_{j} (F_{ij} \ge K_{ij}) \quad \text{if } x(d-1) = 1, \qquad
   x(d) = \bigvee_{i} \bigwedge_{j} (F_{ij} > K_{ij}) \quad \text{if } x(d-1) = 0

with i over the four paths with a(d) = +1 and j over the four with a(d) = -1. The OR of ANDs
equals the maximum-metric decision with this tie rule for every input and every 4-bit target, so
your model can compute either form. F and K are integers, so the hardware stores K_ij + 1 as the
threshold behind x(d-1) = 0 and uses F >= threshold in every plane test.

Feedback across the lanes
-------------------------

Each lane evaluates the rule for all four values of the feedback pair
h = (x(d-1), x(d-2)). A chain of 4-to-1 multiplexers across the lanes then picks each lane's
result with the decisions of the two bits before it. Lane 0 takes lanes LANES-1 and LANES-2 of
the previous clock, or the track level L of the next section for both in the clock in which the
level is set.

Sector start
------------

Up to the read gate the track holds one NRZ level of unknown sign, and the first two samples of a
sector carry its interference. In the first valid clock of a sector (``eq.valid`` and
``eq.tag.start``) the unit takes x(-1) = x(-2) = L and chooses L from r(0), r(1) and r(2). For
each level it finds the best metric over the eight paths (a(0), a(1), a(2)) with
a(-1) = a(-2) = 2L - 1, as in the decision rule, and L is the level whose best metric is larger.
When the two are equal, L is 1 if the first nonzero sample of r(0) to r(LANES+1) is positive and
0 if it is negative. These are the clock's own samples and the first two of the next clock.

The start stays open in two cases. In the first, the flat path, with a(0) = a(1) = a(2) equal to
the level, has a metric at least as large as every other path behind level 1 and also behind
level 0. On a DC-free target (g0 + g1 + g2 = 0, such as [3, 0, -3]) a flat track reads zero at
both levels, so such a window holds no level. In the second, all of r(0) to r(LANES+1) are 0.

Open start
^^^^^^^^^^

While the start is open, the level is taken from the first transition. After a flat track at
level L, the first sample of a transition on a DC-free target is -32 g a(L), where g is the first
nonzero tap. The unit therefore scans every clock for its first sample whose magnitude reaches
half of that, 16 times the magnitude of g (the scan bound). L is 1 when that sample and g have
opposite signs, and 0 otherwise. A zero target has a scan bound of 1.

An open clock n takes the level from the scan of its own lanes, and failing that from the scan
of clock n+1. If either finds a sample, clock n is decided from x(-1) = x(-2) = L and the start
closes. The bits before the first transition are then decided as a flat track at L, and the
transition itself against the true level. If neither scan finds a sample, clock n is output
as x = 0 in every lane, which gives the code bits 0 of a flat track, and the start stays open. The
scan of clock n+1 is skipped when that clock starts another sector. A clock with ``eq.valid`` low
keeps the start open, and the next valid clock scans its own lanes first, so a gap cannot lose
the first transition.

The hardware uses the signal-space form again. A path i behind level 1 and a path j behind
level 0 give

.. math::

   F_{ij} = Z + \delta_0 A + \delta_1 B + \delta_2 C, \quad
   Z = (g_1 + g_2)\,r(0) + g_2 r(1), \quad
   K_{ij} = 4\,(E_1(i) - E_0(j))

with A, B and C of the decision rule at d = 0, delta_t = (a_i(t) - a_j(t))/2, and E_L(p) the
energy of path p (the sum of s(t) squared over t = 0 to 2) with a(-1) = a(-2) = 2L - 1. Level 1
has the larger best metric when the OR over i of the AND over j of (F_ij >= K_ij) holds, and
level 0 when the OR over j of the AND over i of (F_ij <= K_ij) holds. Both hold only on a tie.
The 27 distinct forms and the 64 thresholds are shared by both tests. The flat test compares the
flat path behind level 1 with each path p that leaves it in the bits delta (delta_t = 1 where
a_p(t) = -1), with the form delta_0 A + delta_1 B + delta_2 C and the threshold
4 (E_1(flat) - E_1(p)). Level 1 is flat when every form is at least its threshold, and level 0
when every form is at most the negated threshold.

Negating the samples negates every path and swaps the two levels. The tie breaks follow the sign
of a sample or the previous decision, and the open cases and the scan bound do not depend on the
sign. A negated read therefore opens and closes its start in the same clocks and outputs x = 0 in
the same open clocks. In every other clock its decisions are the complements of the first read's,
so every code bit x(k) xor x(k-1) is the same.

Restart clock
^^^^^^^^^^^^^

A sector whose start stays open is output with x = 0 in every lane up to the clock in which the
level is chosen. If that clock is not the first clock of the sector, ``dec.restart`` is 1 in it,
and its decisions can jump from 0 to the chosen level at lane 0. You must then read every NRZ bit
before lane 0 of that clock, x(-1), x(-2) and any older one counted from lane 0, as ``dec.x[0]``
of the same clock, in place of the previous clock's decisions. Lanes 0 and 1 are the lanes that
look back across the clock edge, so the code bit of lane 0 is 0 and lane 1 sees a track level of
``dec.x[0]`` two bits back. ``dec.restart`` is 0 in every other clock, including the first clock
of a sector (marked by ``dec.tag.start``) and every clock with ``dec.valid`` low. A sector has at
most one clock with ``dec.restart``.


All arithmetic is exact, so no rounding or saturation occurs inside the unit. The widths cover
every signed 4-bit target, including targets outside the zone rule that the sum of the tap
magnitudes is at most 7.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Range
     - Width (signed)
   * - r(k)
     - -128 to 127
     - 8
   * - g0, g1, g2 (``cfg.bank[b].target.g[0..2]``)
     - -8 to 7
     - 4
   * - products g r
     - -1,016 to 1,024
     - 12
   * - F
     - -6,144 to 6,144
     - 14
   * - K
     - -6,912 to 6,912
     - 14
   * - F - K
     - -13,056 to 13,056
     - 15
   * - Z, A, B and C of the level test
     - -3,048 to 3,072
     - 14
   * - level forms F
     - -9,216 to 9,216
     - 16
   * - level thresholds K
     - -6,912 to 6,912
     - 14
   * - flat forms
     - -6,096 to 6,144
     - 16
   * - scan bound
     - 1 to 128
     - 8 (unsigned)

Tap g0 is field ``g[0]`` (bits 3..0), g1 is ``g[1]`` and g2 is ``g[2]``.

Sector edges and invalid clocks
-------------------------------

The samples of a clock with ``eq.valid`` low are taken as 0, both as roots and as look-ahead
samples. The last two bits of a sector therefore see zeros after them. The decisions of a clock
with ``eq.valid`` low are output as 0. In the channel ``eq.valid`` follows the read gate and stays
high through a sector, so a clock without samples inside a sector only occurs in unit tests.

The target is taken from the bank named by the tag of the clock in which a sample enters. The
bank does not change inside a sector, and samples outside it are zero, so every decision of a
sector uses that sector's target.

Latency
-------

The decision and the copies of its sample, erasure bit and tag leave the unit exactly 4 clocks
after the sample enters it. A sample on lane i of ``eq`` in clock n gives, in clock n+4:

.. list-table::
   :header-rows: 1

   * - Output
     - Value
   * - ``dec.valid``
     - ``eq.valid`` of clock n
   * - ``dec.x[i]``
     - x of that sample (0 when the clock is not valid)
   * - ``dec.y[i]``
     - r of that sample (0 when the clock is not valid)
   * - ``dec.erase[i]``
     - ``eq.erase[i]`` of clock n, and-ed with ``eq.valid``
   * - ``dec.tag``
     - ``eq.tag`` of clock n
   * - ``dec.restart``
     - 1 when clock n closes an open start and is not the first clock of its sector
       (Restart clock)

The pipeline has four stages. The first forms the products g r of each arriving sample. The
second waits for the next clock's first two samples, because the last two lanes look ahead into
it, and adds the products of samples 0 to 2 into Z, A, B and C of the level test. It also scans
its own clock for the open start and registers the result. The third forms the nine linear forms
and the 64 plane tests and reduces them to four hypothesis bits per lane. Beside them it forms
the 27 level forms and the 7 flat forms, runs the 128 level tests, the 14 flat tests and the tie
break, and combines them with the open flag and the scans of its own clock and of the next one,
which is then in the second stage. It registers L, the choice between L and the previous clock,
the open-clock flag and the restart flag. The fourth runs the multiplexer chain, whose start
multiplexer is selected by a register, so the start logic adds nothing to the chain. The
constants K of every kind are computed from the target in two stages that run beside the first
two, and the scan bound in one.

Reset
-----

``rst_n`` low or ``cfg.chan_rst`` high clears the valid bits of the pipeline, the feedback
decisions and the open flag. ``dec.valid`` is low in the clock after either is seen and stays low until valid
samples have passed through the pipeline again.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``cfg``
     - in
     - ``bank[eq.tag.bank].target``, ``chan_rst``
   * - ``eq``
     - in
     - equalized samples, EQ_W bits, with erasure bits and tag
   * - ``dec``
     - out
     - decisions with their aligned samples, erasure bits, tag and restart flag

Checks
------

The bound checker ``crz_fdts_checker`` recomputes every decision by brute force over the eight
path metrics, using the samples that entered 4 clocks earlier, the next clock's samples and the
decisions that the unit actually gave for the two bits before. In the first clock of a sector it
takes the level from a brute-force search over the sixteen paths (L, a(0), a(1), a(2)) with the
open cases and the tie break above, and it scans the clock and the next one with its own scan
bound. It reads the unit's open flag before each clock, as it reads the unit's decisions, and
checks the flag after the clock, so every change of the flag is checked. It compares its
decisions with ``dec.x`` and its restart flag with ``dec.restart`` on every valid clock. It also
checks that both are 0 between sectors, that a reset clears the open flag and that a clock
without samples keeps it. The assertions are clocked single expressions, so the same checker
runs in Verilator and in SymbiYosys.

Whole-decision proof
^^^^^^^^^^^^^^^^^^^^

The ``decision`` tasks of ``dv/formal/fdts`` prove the whole 4-lane unit (products, thresholds,
plane tests, vote, feedback multiplexers and pipeline) against ``crz_fdts_checker``. The harness
``crz_fdts_decision_formal`` draws each sample from ``SAMPLE_W`` bits, sign-extends it to EQ_W,
shifts it left by ``SAMPLE_SHIFT`` bits, and holds the bank select and both targets for the whole
trace.

A decision depends only on the samples of the clock it leaves 4 clocks later, the samples of the
next clock, the target, the open flag and the two decisions before it. The proof therefore has
two parts. ``decision_reset`` starts in reset and checks the first 5 clocks, in which no decision
is valid, ``dec.x`` must be 0 and the open flag must clear. The other decision tasks start from
any state and check only the clock 4 clocks later (``skip 5``). A clock of a trace from reset at 4
clocks or later is reached in exactly 4 clocks from some state, and the two feedback decisions and
the open flag are then unconstrained, so this one check covers every later clock. ``start`` is
free in every clock, so the check covers the level test and the open start. The samples of
``decision_a`` and ``decision_b`` never reach the scan bound of their targets (48 and 32), and
those of ``decision_c`` and ``decision_d``, multiples of 16, reach it and also meet decision ties.
Every task runs in ``make formal``. On a loaded machine the eight tasks of
``dv/formal/fdts/tasks`` take 36 seconds with two solvers at a time (``sby -j 2``).

.. list-table::
   :header-rows: 1

   * - Task
     - Samples
     - Target
     - Depth
     - Result
   * - ``decision_reset``
     - 8 bits, -128 to 127
     - any signed 4-bit taps
     - 6
     - passed
   * - ``decision_a``
     - 3 bits, -4 to 3
     - [3, 0, -3]
     - 6, first 5 steps skipped
     - passed
   * - ``decision_b``
     - 3 bits, -4 to 3
     - [2, 1, -3]
     - 6, first 5 steps skipped
     - passed
   * - ``decision_c``
     - 3 bits times 16, -64 to 48
     - [3, 0, -3]
     - 6, first 5 steps skipped
     - passed
   * - ``decision_d``
     - 3 bits times 16, -64 to 48
     - [2, 1, -3]
     - 6, first 5 steps skipped
     - passed

The two targets are those of the read tests' zones. The following checks give no result before
they are stopped:

.. list-table::
   :header-rows: 1

   * - Samples
     - Target
     - Check
     - Stopped after
   * - 2 bits, -2 to 1
     - any taps from -2 to 1
     - from any state, as above
     - 20 minutes
   * - 3 bits, -4 to 3
     - any taps from -2 to 1
     - from reset, depth 8
     - 20 minutes

Copies of the unit with one fault each were run on the decision tasks:

.. list-table::
   :header-rows: 1

   * - Fault
     - Fails
     - Passes
   * - A window that fits a flat track at both levels starts from level 0
     - ``decision_a`` to ``decision_d``
     - ``decision_reset``
   * - A decision tie goes to x = 1
     - ``decision_c``, ``decision_d``
     - ``decision_reset``, ``decision_a``, ``decision_b``
   * - An open clock takes the level from its own scan only
     - ``decision_c``, ``decision_d``
     - ``decision_reset``, ``decision_a``, ``decision_b``
   * - ``dec.restart`` held at 0
     - ``decision_c``, ``decision_d``
     - ``decision_reset``, ``decision_a``, ``decision_b``

A bank change between sectors and the full sample and tap ranges are covered by the simulation
tests and the SVA below only.

The tasks ``thresholds``, ``planes0`` to ``planes3`` and ``vote`` split the property into three
steps: the unit's thresholds are the reference thresholds, the plane tests on them are the pairwise
metric comparisons, and the vote over the comparisons is the maximum-metric decision. The plane
step has not completed in the solver, so that chain is closed in simulation by ``fdts_planes``
only.

.. list-table::
   :header-rows: 1

   * - Test or proof
     - What it covers
     - Result
   * - ``dv/unit/fdts_random_8``, ``fdts_random_4``
     - 60 sectors per seed with random, noiseless and noisy samples, each after a random track
       level, half of them with that level held for up to three clocks after the gate, random legal,
       DC-free and out-of-range targets, random erasure bits, a clock without samples near the
       start of a quarter of the sectors, a channel reset in mid-sector, and both banks.
       Decisions, restart flags, samples, erasure bits, tags and the latency are compared with a
       testbench reference. Noiseless sectors without a reset or a clock without samples must
       return the written bits in every clock that is not open, unless their first window ties
       the level test.
     - passed, seeds 1 to 3
   * - ``dv/unit/fdts_start_8``, ``fdts_start_4``
     - 594 sectors per seed: six targets ([1, 2, 1], [3, 0, -3], [2, 1, -3], [1, 0, -1],
       [2, 3, 1], [3, 2, -2]), each with the gate 0 to 32 bits before the first written bit, and
       each noiseless, with noise of up to 15 and as small random samples. Each sector is read as
       written and inverted, each after a track at NRZ 0 and at NRZ 1. Noiseless reads must
       return 0 in open clocks, which must hold no transition, and the written NRZ in every other
       clock. Every read and its negation must give the same open and restart clocks, complements
       in every other clock and the same code bits. The run fails if no restart, decision tie,
       all-zero first window or flat first window occurs.
     - passed, seeds 1 to 3
   * - ``dv/unit/fdts_planes``
     - The plane logic and the thresholds for all 4,096 signed 4-bit targets, 48 sample triples
       each (including full-scale and noiseless levels and one of zeros), and all four feedback
       pairs, against the brute-force decision. The level test, with its open cases and tie
       break, on the same triples with a random window, and the scan bound and sign of every
       target.
     - passed, seeds 1 and 2
   * - ``dv/formal/fdts`` task ``thresholds``
     - The 64 thresholds of the decision rule (plus 1 behind x(d-1) = 0) and the 71 of the level
       test equal four times the energy difference of their two paths, computed from the path
       levels, and the scan bound and sign follow the first nonzero tap, for every target.
     - passed
   * - ``dv/formal/fdts`` tasks ``planes0`` to ``planes3``
     - Fed with thresholds of four times the energy difference (plus 1 behind x(d-1) = 0), each
       plane test of one feedback pair equals the comparison of the two path metrics, for any value of the nine
       tap products and any path energies. The metric leaves out the square of the samples,
       which every path shares.
     - not finished, stopped after 20 minutes each
   * - ``dv/formal/fdts`` task ``vote``
     - The OR of ANDs equals the maximum-metric decision with ties to the previous bit, for any
       eight metrics.
     - passed
   * - ``dv/formal/fdts`` task ``pipeline``
     - The whole unit with 4 lanes and full widths, random reset, valid and start inputs,
       against the checker, as a bounded check of 12 clocks. The ``decision`` tasks
       take its place, so it is not run in ``make formal``.
     - not finished, stopped after 30 minutes
   * - ``dv/formal/fdts`` tasks ``decision_reset`` and ``decision_a`` to ``decision_d``
     - The whole decision, as described above.
     - passed
   * - ``dv/formal/fdts`` task ``cover``
     - A valid clock with decisions of both values is reachable, and so is a restart.
     - passed
