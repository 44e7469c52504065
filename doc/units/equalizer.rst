Equalizer
=========

The equalizer (``crz_equalizer``) shapes the front-end samples to the zone's partial-response
target. It runs LANES copies of one 10-tap FIR filter, all with the same tap set, and produces
one equalized sample per lane per clock. The taps are loaded from the zone table at the start
of every sector. While ``cfg.glb.eq_adapt`` is high they then adapt by LMS toward the target
G = [g0, g1, g2], using the FDTS decisions that come back on ``dec``. Otherwise they hold.

Filter
------

The taps t0 to t9 are signed 10-bit numbers with 7 fraction bits (a tap of 128 is a gain of
1). The output for bit m is

.. math::

   y(m) = \mathrm{sat}_{8}\left(\left\lfloor \frac{\sum_{j=0}^{9} t_j \, f(m+3-j) + 64}{128}
   \right\rfloor\right)

where f(k) is the front-end sample of bit k (signed 8 bits with 2 fraction bits, used as an
integer) and sat8 clamps to -128..127. Rounding is therefore half up, and the sum is exact
before it (20 bits signed at most). Tap t0 multiplies the newest sample and t3 the sample of
bit m itself, so a set with t3 = 128 and every other tap 0 passes the samples through (the
reset value of the zone table). The output is on the scale of the detectors, where the
noiseless level of bit m is 16 (g0 a(m) + g1 a(m-1) + g2 a(m-2)).

The samples of a clock with ``fe.valid`` low are taken as 0, so the filter sees zeros before
the first and after the last sample of a sector.

Each sample is multiplied by the taps in force in the clock in which it enters. When the taps
change inside a sector, one output can therefore combine products formed with the taps of up
to four different clocks (the newest sample of its window, and samples of up to two older
clocks in the 4-lane build). Your model must keep the tap set of every clock for this.

Main cursor
~~~~~~~~~~~

The main cursor is the tap of largest magnitude in a factory set, and the zone names it in
``eq.held_tap`` (h below). A 3-tap target centres its response on bit m-1, so a least-squares
design for the 10 taps usually puts its main cursor on t4, the tap under f(m-1), with t3 and t5
as its two neighbours of nearly equal size. The adaptation holds t_h and ties t_(h-1) to
t_(h+1) (see Constraints), so ``eq.held_tap`` must name the main cursor of the zone's factory
taps. Otherwise the LMS adapts the real gain tap. The held tap is h = 1 for a field value of 0,
h = 8 for a value of 9 to 15, and the field value otherwise, so both neighbours always exist.

Scaling
-------

The equalized sample has ``EQ_W`` = 8 bits, and one unit of the target is 16 LSB
(``TARGET_SHIFT`` = 4 in ``crz_pkg``). The FDTS, the soft detector's branch metrics, the loops'
error terms and the sector manager's sample buffer all take y at this width and scale, and
none of them changes with the zone rules below. With [3, 0, -3] the outer level is 96, and the
output saturates 31 LSB above it.

Three zone rules set up the path around the equalizer. They cost no hardware, and the accuracy
target depends on all three.

ADC loading
~~~~~~~~~~~

The readback meets its coarsest quantizer before the equalizer, in the 6-bit ADC. How many of
its 64 codes the signal uses is set by the zone, because the decision-directed gain loop
drives y to 16 LSB per target unit through the factory taps, and the acquisition drives the
preamble to ``gain.acq_level``. Zones must be set up for 28 ADC codes per unit of readback,
which is 1.75 times the nominal gain of the AFE model (``adc_scale`` 16). On the reference
channel (Lorentzian, Du = 2.0, target [3, 0, -3]) this means:

.. list-table::
   :header-rows: 1

   * - Zone value
     - Setting
   * - ``eq.taps``
     - the adapted design for code 177 (4.9 dB above code 128, a gain of 1.758, see Factory
       taps), with the main cursor on t4 (about 265, and -84 on t3 and t5 at 23 dB)
   * - ``gain.gain_default``
     - the zero-forcing level of the taps, 177 (see :doc:`loops` under "Zone gain values")
   * - ``gain.acq_ripple``
     - the level ripple of the preamble against the sampling phase, 2
   * - ``gain.acq_level``
     - the mean preamble level at ``gain_default`` over the sampling phases with the ripple
       taken out, 4213
   * - ``eq.held_tap``
     - 4, the main cursor of ``eq.taps``
   * - ``eq.amp``
     - the amplitude vector of the design (see Constraints), about -3, -13, -28, 16, 64, 15,
       -28, -13, -3, -2 for t0 to t9

Random data at 23 dB then reach about 30 codes at most, inside the ADC range of -32..31. The
front-end amplitude thresholds (``fe.ta_threshold``, ``fe.dropout_threshold``) are in ADC
codes, so you must scale them by the same factor. The reset values of the zone table stay at
code 128 and 3822, the reference channel's preamble at code 128, because the reset taps are not
a design for any channel.

When the gain and timing loops are held for a measurement, the gain code must be held at
``gain_default``. A frozen gain loop does not return to ``gain_default`` between sectors, so
you clear ``CONTROL.GAIN_FREEZE`` over the gap before the first sector, which loads it, and set
it again before the acquisition's gain load (clock 17 after the start at 8 lanes, 21 at 4
lanes).

Branch-metric scale
~~~~~~~~~~~~~~~~~~~

The soft detector's noise-predictive metric min((v² w) >> 10, 1023) + bias (see
:doc:`soft_detector`) saturates at ``|v|`` = 64 LSB when the weight w is 255. At 16 LSB per target
unit that is 4 target units, under 4 noise sigma at the accuracy point, so the metrics of
the competing paths in an error event are clipped. Zones must give the pattern with the
smallest residual variance the weight 64, and every other pattern 64 times the ratio of that
variance to its own (at least 1). The clamp then lies at ``|v|`` = 128 LSB. The bias carries the
log of the variance ratio on the same scale, 64 x (smallest variance) / 1024 per natural unit.
Because the metrics are 4 times smaller than with weight 255, ``sd.llr_shift`` must be 2 lower
(2 for the reference channel in place of 4) to keep the LLR scale of the decoder.

Factory taps
~~~~~~~~~~~~

The adaptation never moves t_h, the difference t_(h+1) - t_(h-1) or the amplitude M (see
Constraints), so the factory taps fix these three quantities for the whole sector, and the LMS
and the gain loop correct only the rest of the pulse. Zones must therefore take an adapted
design: the taps that an LMS on every tap but the main cursor settles on while a zero-forcing AGC
scales its input, with the AGC gain folded into the taps. The floating-point model's adaptive
mode gives such a design, and ``crz_model_design_zone_loaded`` uses it. The zero-forcing level
of these taps is the code they are designed for, 177 on the reference channel at 20, 23 and
60 dB (176 with some design seeds).

A least-squares design must not be used. It shrinks the pulse against the noise, so its
zero-forcing level lies above the design code (187 at 20 dB, 183 at 23 dB). The gain loop then
raises the gain to that level and scales up the residual interference of the design with it,
which the constrained LMS cannot remove. At 20 dB with the loops held at ``gain_default``, a
least-squares fit of y to the written bits (on a copy of the accuracy harness) leaves 0.30,
-0.32 and 0.25 target units on bits m+1, m-3 and m-4 with least-squares taps, and 0.13, -0.15
and 0.06 with adapted ones. Because of that interference the detector reads best well below
``gain_default`` with least-squares taps, where the smaller signal partly offsets it. The
adapted taps leave more noise in y instead, so the output saturates more often, on 3.7 % of the
samples at 23 dB with the loops closed, which costs about 0.1 dB (:doc:`../accuracy`,
Known limits).

The table gives the detector BER at 20 dB with the loops held and the AFE gain code held at
``gain_default`` + D in every gate, 40 sectors a point (``make accuracy ACCURACY_ARGS="--hold-loops
--gain-offset D --chain fixed --start 20 --points 1 --errors 100000000 --fixed-bits 1546240"``).
The least-squares row comes from the same set-up on a copy of the harness that writes the
least-squares taps.

.. list-table::
   :header-rows: 1

   * - Factory taps
     - D = -8
     - D = -4
     - D = 0
     - D = +2
     - D = +4
   * - Least squares
     - 2.784e-3
     - 3.027e-3
     - 3.606e-3
     - 4.200e-3
     - 4.905e-3
   * - Adapted
     - 3.232e-3
     - 3.068e-3
     - 3.109e-3
     - 3.169e-3
     - 3.316e-3

Measurements
~~~~~~~~~~~~

The rules come from single-point runs of the accuracy harness with the loops held
(``make accuracy`` with ``ACCURACY_ARGS="--hold-loops --target 3 0 -3 --chain fixed --start 23
--points 1"``), each on a copy of the C models with the change in the first column. The
detector BER counts about 100 errors per point (200 or 300 where marked), so differences under
about 30 % are within the spread.

.. list-table::
   :header-rows: 1

   * - Chain and change, at 23.0 dB
     - BER
     - MSE (target units)
   * - Fixed point, 16 codes per unit, weight 255
     - 4.06e-5 (2.93e-5 with seed 5, 300 errors)
     - 1.258 (1.244)
   * - Fixed point, output saturating at ±255 (``EQ_W`` = 9)
     - 3.98e-5
     - 1.273
   * - Fixed point, 8 or 12 LSB per target unit
     - 3.82e-5, 3.59e-5
     - 1.277, 1.276
   * - Fixed point, metric at 4 times the resolution with the same clamp, metric clamp at
       8,191, or path memory of 48 bits
     - 4.06e-5, 3.54e-5, 4.06e-5
     - 1.258
   * - Fixed point, 22, 24, 28 or 32 codes per unit
     - 2.78e-5, 3.49e-5, 2.56e-5, 2.37e-5
     - 1.233, 1.230, 1.222, 1.219
   * - Fixed point, 28 codes per unit (seed 5, 300 errors)
     - 2.47e-5
     - 1.209
   * - Fixed point, 28 codes per unit, weight 64 or 128 (200 errors)
     - 1.96e-5 (the same decisions for both)
     - 1.221
   * - Floating point
     - 1.25e-5
     - 1.531
   * - Floating point, readback quantized as by the ADC at 16 or 28 codes per unit (200 errors)
     - 1.78e-5, 1.43e-5
     - 1.578, 1.542

These runs use least-squares factory taps, so saturation of the equalizer output is not what
costs the accuracy there. Widening the output or lowering the level per target unit moves
the BER by less than the spread. The ADC at 16 codes per unit costs the floating-point chain
alone a factor of 1.4 in BER, and the clipped branch metric costs the fixed chain most of the
rest. The design keeps ``EQ_W`` = 8 and 16 LSB per target unit and sets the first two zone
rules instead. With both rules the fixed chain reaches 8.5e-6 at 23.5 dB (201 errors), so it crosses
1e-5 near 23.41 dB against 23.09 dB for the floating-point chain, a loss of about 0.32 dB from
one seed. The figure of record is the one that ``make accuracy`` reports.

Taps and accumulators
---------------------

Every tap is the top of a 24-bit signed accumulator A_j (EQ_ACC_W) with 14 bits below the tap
LSB (EQ_ACC_SHIFT):

.. math::

   t_j = \left\lfloor A_j / 2^{14} \right\rfloor

so t_j is bits 23..14 of A_j. The taps in force in clock n are those of the accumulators
in clock n, except in a load clock (below).

Factory load
~~~~~~~~~~~~

A clock with ``fe.valid`` and ``fe.tag.start`` high is a load clock, unless ``fe.tag.retry``
is RETRY_FROZEN. In a load clock, every accumulator is set to
A_j = ``cfg.bank[fe.tag.bank].eq.taps[j]`` x 2^14, and the samples of that clock are already
filtered with these taps. The load happens whether adaptation is enabled or not, so with
``cfg.glb.eq_adapt`` low the equalizer behaves exactly like a fixed filter with the zone's
factory taps.

Adapted taps do not carry over to the next sector. Every sector starts from the factory taps
of its bank, even when it is in the same zone as the sector before. A sector then never
depends on the history of the ones before it, and a re-read starts from the same taps as the
first read. If you want a sector to start from adapted taps, read them from the ``EQ_TAP``
registers at the end of a sector and write them into the zone's factory taps, which takes
effect at the next sector of that zone.

Adaptation
----------

The LMS update minimizes the squared error between the equalized sample and the target
response to the FDTS decisions. The gradient of every lane is gathered each clock, so one
update is made per clock from up to LANES error samples.

Alignment
~~~~~~~~~

The ``dec`` clock t carries the decisions of the bits whose front-end samples entered the
equalizer in clock t-8 (4 clocks of equalizer and 4 clocks of FDTS latency). Lane i of ``dec``
in clock t holds bit m, the bit on lane i of ``fe`` in clock t-8. The equalizer keeps its own
copies of the front-end samples and erasure bits for this, and the decision stream must have
exactly this alignment.

For the adaptation, F(k) is the sample of bit k as the filter saw it (0 in a clock with
``fe.valid`` low) and U(k) is its usable bit:

.. math::

   U(k) = \mathrm{fe.valid} \wedge \neg\,\mathrm{fe.erase}[\mathrm{lane}] \wedge
   (c \ge 160 / \mathrm{LANES})

all taken in the ``fe`` clock of bit k, where c is the clock count of the sector. c is 0 in a
clock with ``fe.valid`` and ``fe.tag.start`` high, c + 1 in any other clock with ``fe.valid``
high (saturating at 63), and held when ``fe.valid`` is low. The first 160 bits of a sector
(the preamble, 20 clocks in the 8-lane build and 40 in the 4-lane build) are therefore never
usable. The preamble is a single tone, which tells the taps nothing about the rest of the
band, and the gain and timing loops are still acquiring on it. Reset sets c to 0 and makes the
kept F and U of its own clock and of every clock before it 0.

Error
~~~~~

For lane i of the ``dec`` clock t, with a(k) = 2 x(k) - 1 from ``dec.x``:

.. math::

   e_i = y_i - 16\,(g_0 a(m) + g_1 a(m-1) + g_2 a(m-2))

where y_i is ``dec.y[i]`` and G is ``cfg.bank[dec.tag.bank].target`` in clock t. Lanes 0 and
1 take a(m-1) and a(m-2) from lanes LANES-1 and LANES-2 of the previous clock. Those
decisions are taken as x = 0 (a = -1) when the previous clock had ``dec.valid`` low or reset
applied. In a clock that carries ``dec.restart`` (:doc:`fdts`, Restart clock), both are taken
as ``dec.x[0]`` of the same clock instead, because the decisions can jump there from the
open-start output to the track level. e_i lies in -512..511 (11 bits signed) for every 4-bit
target.

Lane selection
~~~~~~~~~~~~~~

Lane i of clock t takes part (w_i = 1) only when all of the following hold in clock t, and
w_i = 0 otherwise:

- ``dec.valid`` is high
- ``dec.tag.retry`` is not RETRY_FROZEN
- U(k) is 1 for every sample of the lane's window, k = m-6 to m+3

An erased sample, a sample in the guard band of a defect and a sample outside the sector
therefore stop every lane whose window contains it, so the taps do not move through a flagged
span and its filter span on both sides. The window rule also drops the last three bits of a
sector, whose FDTS decisions were made against zeros.

Gradient
~~~~~~~~

The sums over the lanes of clock t are

.. math::

   G_j = \sum_{i=0}^{\mathrm{LANES}-1} w_i\, e_i\, F(m_i + 3 - j), \qquad j = 0 \ldots 9,
   \qquad G_P = G_{h-1} + G_{h+1}

where m_i is the bit on lane i and h is the held tap of ``cfg.bank[dec.tag.bank]`` in clock t.
All sums are exact. ``|G_j|`` is at most 2^19 and ``|G_P|`` at most 2^20, so every gradient fits in 22
bits signed (EQ_GRAD_W).

Step and update
~~~~~~~~~~~~~~~

The step uses three values of ``cfg.bank[dec.tag.bank]`` in clock t: the step size
s = ``eq.lms_shift``, the held tap h, and the amplitude vector u_j = ``eq.amp[j]`` (signed 8
bits). J is the set of the seven free taps, every j other than h-1, h and h+1. With
u_P = u_(h-1) + u_(h+1), the projection terms are

.. math::

   N = 2 \sum_{j \in J} u_j^2 + u_P^2, \qquad
   S = 2 \sum_{j \in J} u_j\, G_j + u_P\, G_P

N is taken as 1 when the sum is 0 (S is then 0 too). q is the smallest integer with 2^q >= N,
so q = 0 for N = 1. The projected gradients are

.. math::

   P_j = N\, G_j - u_j\, S \;(j \in J), \qquad P_P = N\, G_P - u_P\, S

and the steps are

.. math::

   \Delta_j = \left\lfloor P_j / 2^{s+q} \right\rfloor \;(j \in J), \qquad
   \Delta_{h-1} = \Delta_{h+1} = \left\lfloor P_P / 2^{s+q+1} \right\rfloor, \qquad
   \Delta_h = 0

N is below 2^19, S fits in 34 bits signed and P in 42 bits signed, and every product and sum is
exact before the floor. Note the floor. A negative value smaller than 2^(s+q) in magnitude
still gives a step of -1. Each step fits in 22 bits signed. A zone whose ``eq.amp`` is 0 on
every tap other than h has N = 1 and S = 0, so its steps are floor(G_j / 2^s) and
floor(G_P / 2^(s+1)), the rule without the amplitude constraint.

The step of ``dec`` clock t is applied in clock t+8:

.. math::

   A_j \leftarrow \mathrm{sat}_{24}(A_j - \Delta_j)

where sat24 clamps to -2^23..2^23-1 (a tap of -512..511), each accumulator on its own. The new
taps show on ``taps`` from clock t+9 and multiply the samples that enter from clock t+9 on.

The update of clock t+8 is skipped, and all accumulators hold, when any of these holds:

- ``cfg.glb.eq_adapt`` is low in clock t+8
- clock t+8 is a sector start clock (``fe.valid`` and ``fe.tag.start`` high), which loads the
  factory taps instead unless the sector is in RETRY_FROZEN
- a sector start clock or a reset lies in clocks t to t+7, which discards the step

A sector start in clock n thus discards the steps of the ``dec`` clocks n-8 to n, which belong
to the previous sector or to the gap. A clock in which every w_i is 0 gives steps of 0 and
leaves the accumulators unchanged.

Constraints
~~~~~~~~~~~

Three constraints keep the LMS from fighting the gain and timing loops. All of them act around
the held tap h of the zone.

The held tap t_h is never adapted. The AGC owns the signal amplitude, and an adapted main
cursor would be a second integrator on the same quantity.

The taps beside it, t_(h-1) and t_(h+1), always get the same step, so t_(h+1) - t_(h-1) stays
at its factory value through the sector. A small sampling-phase error appears in the equalized
pulse mainly as equal and opposite changes on the two sides of the main cursor. Holding the
difference of the pair fixes the centroid of the taps around t_h and leaves the phase to the
timing loop.

The step leaves the main-sample amplitude

.. math::

   M = \sum_{j=0}^{9} u_j\, t_j

unchanged. The zone sets u so that M measures what the gain loop measures. With L(m) = g0 a(m)
+ g1 a(m-1) + g2 a(m-2), u_j is proportional to the mean of f(m+3-j) L(m) over random data at
the zone's gain and phase, which equals the sum over n of g_n times the sample n+3-j of the
pulse response at the front-end output. M is then proportional to the component of the
equalized pulse along the target, sum g_n c(n), whose mean the gain loop's error e_g drives to
16 sum g_n² (see :doc:`loops`). For a target with one non-zero tap, M is the equalized pulse at
that tap. Scale u so that its largest magnitude lies between 64 and 127, because smaller
vectors round more coarsely. Only u_j for j in J and the sum u_P matter, because t_h never
moves and the pair moves together.

Holding t_h alone is not enough. An LMS trades amplitude against noise and settles on less
amplitude than the zero-forcing gain loop asks for, and the pair and the outer taps (t2 and t6
above all) still carry amplitude, so the LMS would shrink the pulse while the gain loop raises
the gain. With the amplitude held, the LMS adapts only the shape of the pulse and the gain loop
sets its size.

The projected gradient P is the gradient minus its component along u, in the space of the taps
that move, with the pair counted as two taps (which is why its step takes one more bit of
shift). The method was chosen for these reasons:

- It is exact. Before the floor, the sum over j in J of u_j P_j, plus u_P P_P / 2, is 0 for any
  data, with no divide and no reciprocal. A zone-supplied reciprocal of N would leave a
  residual that builds up from step to step, and solving the pair step from the other steps
  (the pair as the compensating tap) is an oblique projection, which does not descend the
  constrained error.
- It costs a fixed 33 multipliers (eleven each of u by G, N by G and u by S), whatever the
  number of lanes, and four pipeline clocks (see Latency and stability).
- The step gain N / 2^q lies between 1/2 and 1, so the projection never makes a step larger
  than the unprojected one, and the stability bound below still holds.

The floors are the only error. Per update, the change of M is

.. math::

   |\Delta M| < \sum_{j \in J} |u_j| + |u_P|

in units of 2^-14 tap LSB (one accumulator LSB) times u, and the change is 0 when the sum is
0. For the reference vector above this
is 121, against M of about 2.3 x 10^8 in the same units, or 5.4 x 10^-7 of the amplitude per
update and 0.023 dB over the 4,900 updates of an 8-lane sector if every floor fell the same way.
The constraint also breaks when an accumulator saturates, and the pair difference can then
change too.

Freeze and retry
~~~~~~~~~~~~~~~~

``cfg.glb.eq_adapt`` low freezes the taps. It acts in the clock in which it is seen, so the
taps of clock n+1 equal those of clock n whenever it is low in clock n and clock n is not a
load clock. A step whose update clock has it low is lost, while a step formed during a freeze
is applied if it is high again in the step's update clock. The factory load still happens at
every sector start.

In RETRY_FROZEN the equalizer holds, like the gain and timing loops. The start clock of such a
sector loads nothing, every lane of the sector has w_i = 0, and the steps in flight from the
sector before are discarded at its start clock. The sector is therefore filtered from start to
end with the taps left in the accumulators when it started.

Latency and stability
~~~~~~~~~~~~~~~~~~~~~

The loop delay, from the taps that formed an error sample to the clock in which its step
changes the taps, is 15 to 18 clocks (the newest and the oldest samples of a window). The LMS
update per clock, in units of tap gain, is

.. math::

   \Delta w = -\mu \sum_i w_i\, e_i\, F, \qquad \mu = 2^{-(21+s)}

For a delayed LMS with a delay of D updates, a mode of eigenvalue lambda is stable when
mu LANES lambda < 2 sin(pi / (2 (2D + 1))). With D = 18 the bound is

.. math::

   2^{-(21+s)} \cdot \mathrm{LANES} \cdot \lambda_{max} < 0.0849

The largest eigenvalue of the sample correlation in the adapted directions is at most 10 P,
with P the mean square of F in integer units (the shared pair direction counts at most 2 P).
The projection removes one direction and scales the step by N / 2^q <= 1, which can only lower
the effective eigenvalues.
At full scale (P up to 2^14) the bound holds for any input with ``lms_shift`` of at least 3 in
the 8-lane build and at least 2 in the 4-lane build. With samples of 32 RMS (P = 1,024),
``lms_shift`` 0 is stable in both builds. The time constant of a mode is about
2^(21+s) / (LANES lambda) clocks, which is the same number of bits in both builds.

Convergence targets
-------------------

The top-level tests measure these figures on the reference test channel at the reference SNR.
One sector is too short for a detector error count to show a detuning against the spread from
sector to sector, so every run of the convergence case replays exactly the same ADC samples.

.. list-table::
   :header-rows: 1

   * - Case
     - Requirement
   * - Convergence
     - The ADC samples of one sector are recorded once with the gain and timing loops held at
       the zone's ``gain_default`` and phase 0. Three runs replay them: the factory taps held,
       the detuned taps held, and the detuned taps adapting with ``lms_shift`` 1. The factory
       taps are the zone design's least-squares taps, with the main cursor on t4. The detuned
       set moves every tap except the held tap by a random amount in -24..24 LSB, the two taps
       beside it by the same amount, and then removes the component of the moves along u
       (below). With the loops held nothing else can restore the amplitude. The set is drawn
       again until, held, it raises the MSE over bits 20,480 to 24,575 by at least 1 dB above
       the factory taps. The adapting run must have an MSE over bits
       20,480 to 24,575 no more than 0.5 dB above the factory taps, and fewer detector errors
       over bits 20,480 to the end of the data field than the detuned taps held.
   * - Long run
     - At zero frequency offset, with ``lms_shift`` 3 and the zone design of the reference
       channel (factory taps with the main cursor on t4, ``eq.held_tap`` 4 and its amplitude
       vector), over every sector of a run of at least 20 sectors, the 512-bit averages of the
       phase code, the gain code and the tap energy (the sum of t_j squared) from bit 8,192 to
       the end of the sector must stay within 6 codes, 3 codes and 0.5 dB of their values at
       bit 8,192.

Bits are counted from the first bit of the sector. The MSE counts only the lanes with w_i = 1,
and a detector error is a code bit of the soft detector's hard decisions that differs from the
written one.

Live tap readback
-----------------

The ``taps`` output shows t0..t9 of the accumulators in every clock (0 after reset). It feeds
the loop-state readback, and the ``EQ_TAP`` registers (offset 0x0040 + 4 n) return t_n,
sign-extended, with the timing described in :doc:`control`. Because the taps change every
clock while adaptation runs, ten separate reads can show the taps of ten different clocks.
Clear ``EQ_ADAPT`` first if you need a consistent set.

Latency
-------

The sample y(m) leaves on the lane of bit m exactly 4 clocks after f(m) enters. The last three
lanes need the first samples of the next clock, and the postcursor taps reach back up to two
clocks in the 4-lane build.

.. list-table::
   :header-rows: 1

   * - Output in clock n+4
     - Value
   * - ``eq.valid``
     - ``fe.valid`` of clock n
   * - ``eq.data[i]``
     - y of the bit on lane i of clock n
   * - ``eq.erase[i]``
     - ``fe.erase[i]`` of clock n, and-ed with ``fe.valid``
   * - ``eq.tag``
     - ``fe.tag`` of clock n

The erasure bit of y(m) is the one of its main-tap sample f(m). The front end's guard bands
cover the filter span on both sides.

The filter pipeline has four stages: the products of each arriving sample with all ten taps, a
wait for the next clock's samples, two partial sums of five products each, and the final sum
with rounding and saturation. The adaptation pipeline has nine: the error and the lane
selection, the products e F (ten per lane), a sum over groups of four lanes, the sum of the
groups with G_P and N, the products u G and N G, the sum S, the products u S, the difference P
with the shift, and the accumulator update.

Reset
-----

``rst_n`` low or ``cfg.chan_rst`` high clears the accumulators (all taps 0), the sector clock
count, the kept samples and usable bits, the kept decisions of lanes LANES-1 and LANES-2, and
the valid bits of both pipelines. Reset takes precedence over a load, and a load over an
update.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``cfg``
     - in
     - ``bank[fe.tag.bank].eq.taps``, ``bank[dec.tag.bank].eq.lms_shift``,
       ``bank[dec.tag.bank].eq.held_tap``, ``bank[dec.tag.bank].eq.amp``,
       ``bank[dec.tag.bank].target``, ``glb.eq_adapt``, ``chan_rst``
   * - ``fe``
     - in
     - front-end samples, FE_W bits
   * - ``dec``
     - in
     - FDTS decisions with their equalized samples, erasure bits and tag
   * - ``eq``
     - out
     - equalized samples, EQ_W bits
   * - ``taps``
     - out
     - current taps t0..t9, for loop-state readback

Checker
-------

The bound checker ``crz_equalizer_checker`` asserts, with reset as the disable condition:

- while ``cfg.glb.eq_adapt`` is low and no load occurs, the accumulators of the next clock
  equal those of this clock
- a ``dec`` clock whose lanes all have w_i = 0 (a flagged span, a frozen retry or the gap)
  leaves the accumulators unchanged in the clock of its update
- a lane with w_i = 0 contributes an error of 0
- in a clock that carries ``dec.restart``, lanes 0 and 1 with w_i = 1 carry the error formed
  with ``dec.x[0]`` as both decisions before lane 0
- in an update clock, the held tap of the step does not change, the difference of its two
  neighbours changes only when one of them saturates, and M changes by less than the bound
  of Constraints unless an accumulator saturates.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``dv/unit/eq_fir_8``, ``eq_fir_4``
     - 40 sectors per seed, each with new factory taps in one of the banks (a quarter of them
       random over the whole tap range with full-scale samples, so the output saturates),
       random erasure bits and a channel reset in mid-sector, with adaptation off. Every output
       sample, the erasure bits, the tags, the latency and the ``taps`` output after the
       sector start are compared with a testbench filter written from this page.
   * - ``dv/unit/eq_lms_8``, ``eq_lms_4``
     - Short sectors with random targets, step sizes, factory taps, held taps (0 to 15),
       amplitude vectors (a third of them 0), erasure bursts, freezes, frozen retries, banks,
       channel resets and gaps, with the true bits fed back as decisions at the stated
       alignment. Every short sector has a restart clock 20 clocks before its end (clock 60 or
       later at 8 lanes and 120 or later at 4 lanes), and at least one of them must select lane
       0 or 1. The change of M at every update is checked against the rounding bound. The ``taps`` output and every output sample are
       compared each clock with a testbench model written from this page. Each seed ends with a
       sector whose gradient has one sign, which drives the adapted taps into saturation at
       different times for t3 and t5, and a convergence sector (below).

The convergence sector of ``eq_lms`` has 24,576 bits. Its front-end samples are
f(k) = 16 (a(k+1) + 2 a(k) + a(k-1)) + v(k) with the target [1, 2, 1] and v(k) a uniform
integer in -5..5 (variance 10), so the ideal taps are t4 = 128 and all others 0, with the main
cursor on t4 and ``eq.held_tap`` 4. The amplitude vector is that of this channel,
u = 16 x (0, 0, 1, 4, 6, 4, 1, 0, 0, 0). The factory taps are the ideal set with every tap
except t4 moved by a random amount in -12..12 LSB (t3 and t5 by the same amount), after which
the component of the moves along u is removed (below), because the unit has no gain loop to
restore the amplitude. ``lms_shift`` is 1.

Both convergence cases remove the component along u from a detuning in the same way. With
d_j the move of a free tap and d_P the move of each tap of the pair, and

.. math::

   k = \frac{\sum_{j \in J} u_j d_j + u_P d_P}{\sum_{j \in J} u_j^2 + u_P^2 / 2}

(k = 0 when the denominator is 0), each d_j becomes the nearest integer to d_j - u_j k and d_P
the nearest integer to d_P - u_P k / 2, halves rounded away from zero. M then stays within
half of the rounding bound of Constraints of its value before the detuning. The test passes when the MSE of e over bits
20,480 to 24,575 is below 12.5 (about 1 dB above the noise) and below the MSE over the same
bits of the testbench filter that keeps the detuned taps.
