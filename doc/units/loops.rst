Gain and timing loops
=====================

The gain loop (``crz_gain_loop``) drives the VGA gain code and the timing loop
(``crz_timing_loop``) drives the phase-interpolator code of the AFE. Each sector starts with a
feed-forward acquisition on the preamble, computed by the acquisition estimator
(``crz_loop_acq``) from nearly raw ADC samples. A zero-phase start and a zero-gain start are
applied from a first measurement, and a second measurement later in the preamble loads the
frequency register. A third measurement on the 2T gap field between the sync marks refines the
frequency, because the preamble leaves too short a span for an estimate that the
decision-directed loop can pull in. After that, both loops close on the FDTS decisions: a
Mueller-Muller phase detector feeds a second-order loop (proportional path plus frequency
register), and a zero-forcing error drives the gain code.

The decision-directed loops cannot acquire on their own, because their round trip (27 clocks at
8 lanes, 33 at 4 lanes) is longer than the preamble allows. The estimator therefore taps the
samples before the front end, and its corrections reach the ``adc`` interface 13 or 14 clocks
after the end of the window that it measured.

In this page a clock is named by the clock in which a value is visible at a register output or
on an input port. A register "loaded in clock c" takes its new value at the end of clock c and
shows it from clock c+1 on. The AFE applies a code that is visible in clock n to the samples on
the ADC pins in clock n+2, and these samples are on the ``adc`` interface in clock n+4 (two
alignment registers in ``crz_core``).

Notation
--------

All arithmetic is on integers. ``x >>> n`` is an arithmetic shift right, which rounds toward
minus infinity. ``clamp(v, lo, hi)`` limits v to lo..hi. ``wrap20(v)`` is the value in
-2^19..2^19-1 that equals v modulo 2^20. LANES is 8 or 4, and the lanes of a clock hold
consecutive bits with lane 0 first.

Phase units are used throughout the timing loop. One phase code is 1/128 T, and the phase
accumulator counts 2^13 units per code, so one bit period T is 2^20 units.

.. list-table:: Build constants
   :header-rows: 1

   * - Name
     - Meaning
     - 8 lanes
     - 4 lanes
   * - ``C``
     - clocks in a measurement window (8 groups of 4 samples)
     - 4
     - 8
   * - ``LOOK``
     - clocks of flag look-ahead after a window (8 samples)
     - 1
     - 2
   * - ``J_LAST``
     - last window end index for the first measurement
     - 23
     - 47
   * - ``DM``
     - clocks between the first and the second window ends (96 and 64 bits)
     - 12
     - 16
   * - ``DG``
     - clocks between the first and the third window ends (192 and 256 bits)
     - 24
     - 64
   * - ``E1``
     - twice the phase lead of the first load in clocks, 23 + C
     - 27
     - 31
   * - ``E2``
     - twice the phase lead of the second load in clocks, 25 + C
     - 29
     - 33
   * - ``PHASE_STEP_MAX``
     - largest phase-code change in one clock, 2 x LANES codes
     - 16
     - 8
   * - ``STEP``
     - PHASE_STEP_MAX x 2^13, the largest phase change in one clock in units
     - 131,072
     - 65,536
   * - ``FA``
     - largest accepted frequency estimate, 1,536 x LANES (about 1,465 ppm)
     - 12,288
     - 6,144
   * - ``RM``, ``RG``
     - round(2^15 / DM), round(2^15 / DG)
     - 2,731, 1,365
     - 2,048, 512
   * - ``LM``, ``LG``
     - round(2^15 x E2 / DM), round(2^15 x E2 / DG)
     - 79,189, 39,595
     - 67,584, 16,896

The phase-step limit is 2 codes per bit in both builds. The AFE model and the checker take
PHASE_STEP_MAX from this table. At 8 lanes DM and DG are not powers of two, so the estimator
divides by them through the constant products RM, RG, LM and LG in both builds. The second
window then lies as late as it can while it still ends before the first correction reaches the
samples (a1 + 13), and the third window is the first whole window of the gap field.

Loop state
----------

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Contents
   * - ``P``
     - 20, unsigned, wraps
     - phase accumulator; ``phase_code`` is P[19:13]
   * - ``FI``
     - 24, signed
     - frequency integrator, -2^23..2^23-1; the frequency register F is FI >>> 8
   * - ``R``
     - 21, signed
     - phase correction still to be applied, in phase units
   * - ``U``
     - 26, signed, wraps
     - phase applied since the sector start, unwrapped
   * - ``GA``
     - 20, unsigned
     - gain accumulator, 0..2^20-1; ``gain_code`` is GA[19:12]

F lies in -2^15..2^15-1 (at most 4 codes per clock, about 3,900 ppm at 8 lanes and 7,800 ppm
at 4 lanes). The port ``freq`` and ``LOOP_FREQ`` show F. One unit of F is 2^-13 code per
clock, so an offset of q ppm is cancelled by F = -q x 1e-6 x LANES x 2^20.

The gain code is dB-linear with a step of 0.1 dB, and the AFE scales the samples by
10^((gain_code - 128) / 200).

Phase advance
-------------

In every clock c the phase accumulator moves by an increment inc(c). In a clock with a
decision-directed update (see below), whose proportional term is p:

.. math::

   \mathrm{inc}(c) = \mathrm{clamp}(F + p, -\mathrm{STEP}, \mathrm{STEP})

and R does not change. In every other clock:

.. math::

   \mathrm{inc}(c) = \mathrm{clamp}(F + R, -\mathrm{STEP}, \mathrm{STEP}), \qquad
   R \leftarrow F + R - \mathrm{inc}(c)

In both cases

.. math::

   P \leftarrow (P + \mathrm{inc}) \bmod 2^{20}, \qquad U \leftarrow U + \mathrm{inc}

where F and R are the values visible in clock c. The pending correction R is thus applied at
the largest rate that keeps every code step within PHASE_STEP_MAX codes. A load of R in clock c
(see below) replaces the value that the line above gives, and inc(c) still uses the old R. U is
loaded with 0 at a sector start and otherwise follows the line above.

The accumulator holds (P, U and R keep their values, and no load or update of P, U, R or FI
takes place) in every clock c in which the timing loop is frozen:

.. math::

   \mathrm{frozen}(c) = \mathrm{cfg.glb.timing\_freeze} \vee
   \begin{cases} \mathrm{adc.tag.retry} = \mathrm{RETRY\_FROZEN} & \text{start in clock } c \\
   \mathrm{sector\_frozen} & \text{otherwise} \end{cases}

where a start is a clock with ``adc.valid`` and ``adc.tag.start`` high, and ``sector_frozen``
is the retry test of the last start, kept until the next one. Outside a freeze the phase keeps
advancing by F, also during a hold and between sectors.

Sector start
------------

In a start clock s that is not frozen by RETRY_FROZEN, both loops load their zone defaults
from ``cfg.bank[adc.tag.bank]``:

* FI is loaded with clamp(``timing.freq_default``, -2^15, 2^15-1) x 256, unless
  ``timing_freeze`` is high.
* R and U are loaded with 0, unless ``timing_freeze`` is high.
* GA is loaded with ``gain.gain_default`` x 4,096, unless ``cfg.glb.gain_freeze`` is high.
* The acquisition of the previous sector is abandoned and a new one starts.

P is not loaded. A start also cancels every acquisition load of the previous sector that is
still due, including one due in the start clock itself. The new gain code reaches the ADC samples of clock s+5, so the measurement
windows begin at s+5 or later. A sector that starts with RETRY_FROZEN loads nothing, runs no
acquisition and makes no decision-directed update, so it is read with the phase, frequency and
gain left by the previous sector.

Acquisition tap
---------------

The estimator reads the ADC samples w(k) of the ``adc`` interface (taken as 0 when
``adc.valid`` is low). In the RTL the sample differences are formed from the first alignment
register, so that they are registered in the same clock in which the samples are on ``adc``.
The index j of an ``adc`` clock is its distance from the last start clock s (j = 0 in the start
clock).

A sample is flagged when any of these holds: ``adc.valid`` is low, ``adc.erase`` is set, or the
front end's raw hit T(k) or D(k) of the sample is set (the thermal-asperity sum and the dropout
run as defined for the front end, before widening). The front end delivers the flags of the
``adc`` clock a on ``acq_flag`` in clock a+2. The widened erasure flags arrive too late for the
acquisition, so each window instead looks eight samples past its end.

Groups and windows
------------------

Every clock is cut into groups of four lanes (lanes 4g to 4g+3), two per clock at 8 lanes and
one at 4 lanes. Because LANES is a multiple of 4, each group starts at a bit index that is a
multiple of 4 from the start of the read gate. The 2T preamble has a period of 4T, so the four
samples w0..w3 of a group are in quadrature. For each group:

.. math::

   I_g = w_0 - w_2, \quad Q_g = w_3 - w_1, \quad
   E_g = |w_0 - w_2| + |w_1 - w_3|, \quad R_g = |w_0 + w_2| + |w_1 + w_3|

A window is the C clocks a_w-C+1 to a_w, eight groups in both builds. SI, SQ, SE and SR are the
sums of I, Q, E and R over its groups (10, 10, 10 and 11 bits). A window is accepted when all of
these hold:

#. It lies inside one sector after the gain has settled: its first clock has index j >= 5, and
   no start occurs in the clocks after s up to a_w + LOOK.
#. No sample of the clocks a_w-C+1 to a_w+LOOK is flagged.
#. It looks like the preamble: SE >= 3 SR and SE >= 48.

On the 2T pattern E_g is large and R_g is noise only, while DC-erased track, random data and
flagged defects fail the third test.

Phase and amplitude estimate
----------------------------

Every window is sent through an 8-iteration CORDIC in vectoring mode. The angle z is counted in
units of 1/8,192 turn (13 bits, modulo 8,192), and x and y are 16-bit signed.

* Start: if SI >= 0, then x = 8 SI, y = 8 SQ and z = 0. Otherwise x = -8 SI, y = -8 SQ and
  z = 4,096.
* Iteration i = 0 to 7: if y >= 0, then x' = x + (y >>> i), y' = y - (x >>> i) and
  z' = z + ATAN[i]. Otherwise x' = x - (y >>> i), y' = y + (x >>> i) and z' = z - ATAN[i].
  All three use the values before the iteration.

ATAN[i] = round(8192 atan(2^-i) / 2 pi), with halves rounded up:

.. list-table::
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - ATAN[i]
     - 1024
     - 605
     - 319
     - 162
     - 81
     - 41
     - 20
     - 10

After the last iteration, z is the angle of (SI, SQ) and M = x >>> 3 is the magnitude times
the CORDIC gain (about 1.647). The samples of a group are
w_n = A cos(n pi/2 + phi) + noise with phi = (pi/2)(0.5 + tau - t0), where tau is the timing
offset in T and t0 the integer position of a transition. The timing offset of the window is
therefore

.. math::

   \tau_w = ((z \bmod 2048) \cdot 512) - 2^{19}

in phase units (-2^19..2^19-1), that is, the bit {~z[10], z[9:0], 9'b0} as a signed number.

The amplitude is taken to the log domain from two tables. For M = 0, L(M) = 0. Otherwise
e = floor(log2 M) (0 to 10), m = floor(M x 64 / 2^e) - 64 (the six bits after the leading
one) and L(M) = EXP[e] + MANT[m], in units of 1/8 gain code:

* EXP[e] = round(1600 log10(2) e) for e = 0 to 11:
  0, 482, 963, 1445, 1927, 2408, 2890, 3372, 3853, 4335, 4816, 5298.
* MANT[m] = round(1600 log10(1 + m/64)) for m = 0 to 63:
  0, 11, 21, 32, 42, 52, 62, 72, 82, 91, 101, 110, 119, 128, 137, 146,
  155, 164, 172, 181, 189, 197, 205, 213, 221, 229, 237, 245, 252, 260, 267, 274,
  282, 289, 296, 303, 310, 317, 324, 331, 337, 344, 351, 357, 364, 370, 376, 383,
  389, 395, 401, 407, 413, 419, 425, 431, 437, 443, 448, 454, 460, 465, 471, 476.

Rounding is half up in both tables.

The window average of the applied phase is

.. math::

   \bar U_w = \left(\sum_{c = a_w - C + 1}^{a_w} U(c - 4)\right) \ggg \log_2 C

where U(c-4) is the value of U visible in clock c-4, the one that was applied to the samples of
clock c. The values enter the sum as signed 26-bit numbers.

First measurement: zero-phase and zero-gain start
--------------------------------------------------

The first measurement is the first accepted window whose end a1 has index j <= J_LAST. If none
is accepted, the sector has no acquisition and the frequency register keeps the zone value.

In clock a1+7 (the phase load) the timing loop loads

.. math::

   R \leftarrow -\mathrm{wrap20}\left(\tau_1 - \bar U_1 + F - ((F \cdot E_1) \ggg 1)
   + U\right)

where U and F are the values visible in clock a1+7. The term F E1 / 2 is the phase that F
adds between the centre of the window and the clock in which the corrected code reaches the
samples, so the correction already lines up the samples that follow it.

In clock a1+9 (the gain load) the gain loop loads

.. math::

   \Delta G = (\mathrm{gain.acq\_level} - L(M_1) + 4) \ggg 3, \qquad
   GA \leftarrow \mathrm{clamp}(G + \Delta G, 0, 255) \cdot 4096

where G is ``gain_code`` in that clock. ``gain.acq_level`` comes from the bank in the tag of
the sector start. It is the preamble magnitude that the zone expects at its nominal gain, in the units of L: 1600 log10(M_ref). For a preamble of
fundamental amplitude A ADC steps, M_ref is close to 16 x 1.647 x A. The reference channel
(Lorentzian, Du = 2.0, ``adc_scale`` 16) has A = 9.29 and acq_level = 3822 at code 128, which is
also the reset value. Zones load the ADC to 28 codes per unit of readback (see :doc:`equalizer`),
so the reference zone has ``gain_default`` 177, A = 16.3 and acq_level = 4214.

Second measurement: frequency load
-----------------------------------

The second measurement is the window that ends exactly in clock a2 = a1 + DM. If it is not
accepted (rules 1 to 3, without the J_LAST limit), nothing more is loaded. Otherwise, in clock
a2+8 (the frequency load):

.. math::

   D = \mathrm{wrap20}(\tau_2 - \tau_1 - (\bar U_2 - \bar U_1)), \qquad
   F_n = (-D \cdot RM) \ggg 15, \qquad
   V = (D \cdot LM) \ggg 16

.. math::

   FI \leftarrow F_n \cdot 256, \qquad
   R \leftarrow -\mathrm{wrap20}\left(\tau_2 - \bar U_2 + F + V + U\right)

with F and U visible in clock a2+8 (F is the old value). D is the drift of the channel over DM
clocks, F_n the new frequency and V the phase that the new frequency adds between the centre of
the window and the clock in which the corrected code reaches the samples. The two products are
formed side by side from the registered D, one clock before the load. The phase applied between
the two windows, including the part of the first correction that had already landed, is taken
out through the two window averages, so the second measurement never waits for the first
correction. The new R re-zeroes the phase for the new frequency.

An estimate outside the frequency range of the build is rejected. When |F_n| > FA, the frequency
load is dropped, so FI and R keep their values and the pending correction goes on landing.
Because FA is below 2^15, an accepted F_n never needs a clamp. A drift that large comes from a
window disturbed by a defect or by the first correction, never from an offset of 1000 ppm, which
gives |F_n| of about 8,400 at 8 lanes and 4,200 at 4 lanes. The phase and frequency loads are
dropped in a clock in which the timing loop is frozen, and the gain load is dropped in a clock
with ``gain_freeze`` high.

Third measurement: gap field
----------------------------

The third measurement is the window that ends exactly in clock a3 = a1 + DG. With the nominal
format it lies in the 2T gap field after sync mark A. If it is accepted (rules 1 to 3, without
the J_LAST limit), clock a3+8 loads FI and R by the rules of the second measurement, with window
3 in place of window 2 and RG and LG in place of RM and LM, including the range test against FA.
D is still taken against window 1, so the frequency comes from windows 192 bits apart at 8 lanes
and 256 bits apart at 4 lanes. LG is built with E2, because the load again comes 8 clocks after
the window end. If the window is not accepted or its estimate is rejected, the values left by
the second measurement are kept.

Acquisition end
---------------

The acquisition ends in clock cF, which is a3+8 when the first measurement was accepted (even
if the later ones were not) and s + J_LAST + 7 otherwise. Decision-directed updates use only the
``dec`` clocks whose index j (counted from 0 at the ``dec`` clock with ``dec.tag.start``) is at
least jD = (cF - s) + 12, so the loops never see samples taken before the last correction
landed. A sample keeps its index from ``adc`` to ``dec``.

Timeline
--------

The table gives the earliest acquisition, with the sector's preamble starting at lane 0 of
``adc`` clock s+4 (the testbench opens the gate 4 clocks early). The preamble then occupies
``adc`` clocks s+4 to s+23 at 8 lanes and s+4 to s+43 at 4 lanes. Clocks are counted from s.

.. list-table::
   :header-rows: 1

   * - Event
     - 8 lanes
     - 4 lanes
   * - Default gain and frequency loaded
     - 0
     - 0
   * - First window on ``adc``
     - 5 to 8
     - 5 to 12
   * - Flags of the look-ahead known
     - 11
     - 16
   * - Window sums registered
     - 10
     - 14
   * - CORDIC result
     - 14
     - 18
   * - Phase load (R)
     - 15
     - 19
   * - First moved phase code, and its samples on ``adc``
     - 17, 21
     - 21, 25
   * - Last step of a 64-code correction on ``adc``
     - 24
     - 32
   * - Gain load, new code, its samples on ``adc``
     - 17, 18, 22
     - 21, 22, 26
   * - Second window on ``adc``
     - 17 to 20
     - 21 to 28
   * - Frequency load
     - 28
     - 36
   * - New frequency and phase on ``adc``
     - 34
     - 42
   * - Third window on ``adc`` (gap field at 28 to 47 and 52 to 91)
     - 29 to 32
     - 69 to 76
   * - Third frequency load, its samples on ``adc``
     - 40, 46
     - 84, 90
   * - Sync mark B on ``adc``
     - 48 to 51
     - 92 to 99
   * - First ``dec`` index with decision-directed updates (jD)
     - 52
     - 96

In the 4-lane build both corrections land inside the preamble. In the 8-lane build the gain
lands inside it and a zero-phase correction of up to 48 codes lands by its last clock (3 steps
of 16 codes), the rest one clock later. The frequency load lands 11 clocks after the preamble, so
the decisions can be wrong in most of an 8-lane preamble and in sync mark A. The format unit
therefore searches both marks from its detection onward, which may come from the gap field (see
:doc:`format`). The third load lands in the gap field in both builds, before sync mark B.

At 8 lanes the last preamble samples are taken 132 bits after the centre of the earliest first
window, and no frequency estimate can reach the samples before the preamble ends. A frequency
offset of 1000 ppm therefore leaves about 0.13 T of phase error at the end of the preamble, more
than the 0.125 T of the lock criterion, whatever the phase estimate. Only a shorter path from
the window to the samples or a longer preamble can change this.

Decision-directed loops
-----------------------

Both loops take the ``dec`` stream. For the bit k on lane i of a ``dec`` clock t, with
a(k) = 2 x(k) - 1 and the target G = [g0, g1, g2] of ``cfg.bank[dec.tag.bank].target``:

.. math::

   L(k) = g_0 a(k) + g_1 a(k-1) + g_2 a(k-2)

The decisions x(k-1) to x(k-3) and the sample y(k-1) of lanes before lane 0 come from the last
lanes of the previous ``dec`` clock. The decisions are taken as 0 when that clock was not valid
or clock t carries ``dec.tag.start``, and lane 0 then has no previous sample. The errors are

.. math::

   e_t = \sum_i \left(y(k-1) L(k) - y(k) L(k-1)\right), \qquad
   e_g = \sum_i \left(y(k) L(k) - 16 L(k)^2\right)

where y is ``dec.y``. Lane 0 is left out of e_t when it has no previous sample or that sample
is erased. e_t is positive when the sampling is late, and e_g is positive when the gain is too
high. Their widths are 17 and 18 bits signed.

A ``dec`` clock t gives an update, applied in clock u = t+5, when all of these hold:

* ``dec.valid`` is high and no lane of ``dec.erase`` is set (a clock with an erased lane is a
  hold and updates nothing).
* ``dec.tag.retry`` is not RETRY_FROZEN.
* The acquisition of the sector that last started on ``adc`` before clock t has ended
  (cF < t), and j >= jD for that sector.
* In clock u, no start occurs and the ``adc`` side has not started a later sector (the number
  of ``adc`` starts seen before clock u equals the number of ``dec`` starts seen before clock
  u).

The shifts are taken from ``cfg.bank[dec.tag.bank]`` in clock t. The track shifts are used when
the sync flag is set and j >= jD + 100, and the acquire shifts otherwise, so the loop always
starts with 100 clocks of acquire shifts. The sync flag is cleared by reset, channel reset and a
``dec`` clock with ``dec.tag.start``, and it is set in the clock after ``acq.sync``. A start
wins when both come in one clock. The flag of clock t decides.

In clock u the timing loop (unless it is frozen in clock u) applies

.. math::

   p(u) = -((e_t \cdot 8) \ggg kp), \qquad
   FI \leftarrow \mathrm{clamp}(FI - ((e_t \cdot 128) \ggg ki), -2^{23}, 2^{23} - 1)

with kp = ``timing.kp_acq_shift`` or ``kp_trk_shift`` and ki = ``timing.ki_acq_shift`` or
``ki_trk_shift``. The same clock's inc uses the old F. The gain loop (unless
``cfg.glb.gain_freeze`` is high in clock u) applies

.. math::

   GA \leftarrow \mathrm{clamp}(GA - ((e_g \cdot 16) \ggg sh), 0, 2^{20} - 1)

with sh = ``gain.acq_shift`` or ``gain.trk_shift``. During a hold the integrators do not
change and the phase keeps advancing by F, so an asperity or a dropout that is flagged never
slips a cycle.

The reset values of the timing shifts (0 and 4 to acquire, 1 and 5 to track) suit the reference
channel in both builds. Much smaller gains cannot pull in the frequency error that the
acquisition leaves within the 100 acquire clocks.

Latency
-------

.. list-table::
   :header-rows: 1

   * - Path
     - Clocks
   * - ``adc`` samples of window end a_w to CORDIC result
     - 6
   * - a_w to phase load, gain load, frequency load
     - 7, 9, 8
   * - Code visible to its samples on ``adc``
     - 4
   * - ``adc`` to ``dec`` (front end, equalizer, FDTS)
     - 17 at 8 lanes, 23 at 4 lanes
   * - ``dec`` clock t to the update (registers change at the end of t+5)
     - 5
   * - Decision-directed round trip, code to code
     - 27 at 8 lanes, 33 at 4 lanes

The estimator pipeline has these stages after the group registers of clock a: clock sums (a+1),
window sums and their negations (a+2), four CORDIC stages of two iterations each (a+3 to a+6),
then the loads. The decision-directed pipeline has the levels L (t+1), the products (t+2), the
lane differences and pair sums (t+3), the lane sums (t+4) and the shifted terms (t+5).

Reset
-----

``rst_n`` low or ``cfg.chan_rst`` high sets P, FI, R and U to 0, GA to 128 x 4,096, the mode to
acquire, ``sector_frozen`` to 0 and the start counts to 0, and abandons any acquisition. The
history of the previous ``dec`` clock and every pipeline valid bit are cleared.

Lock criterion
--------------

The acquisition target counts a sector as locked when, for each of the last 8 preamble samples,
the true sampling instant lies within 0.125 T of the nearest bit centre and the applied gain
error, 0.1 (gain code - ``gain_default``) + ``gain_error_db``, lies within 1 dB. The residual
jitter is the RMS, over the data field, of the true sampling offset from the nearest bit centre
after its mean is removed, in percent of T.

Readback
--------

``LOOP_CODES`` shows ``gain_code`` and ``phase_code`` and ``LOOP_FREQ`` shows F sign-extended,
all live. A read returns the values of the clock before the setup clock.

Ports
-----

The decision-directed errors of both loops are formed once, by the error unit
(``crz_loop_error``) in ``crz_core``, and reach the loops on ``err``
(``crz_loop_err_if``). The error unit also holds the track-mode flag.

.. list-table::
   :header-rows: 1

   * - Port
     - Unit
     - Direction
     - Use
   * - ``cfg``
     - all
     - in
     - ``bank[b].gain``, ``bank[b].timing``, ``bank[b].target``, ``glb``, ``chan_rst``
   * - ``adc``
     - estimator
     - in
     - ADC samples with valid, tag and erasure bits
   * - ``next_data``
     - estimator
     - in
     - the samples of the next ``adc`` clock, from the first alignment register
   * - ``acq_flag``
     - estimator
     - in
     - raw defect hits of the ``adc`` clock two clocks earlier, from the front end
   * - ``dec``
     - estimator, error unit
     - in
     - decisions, samples, erasure bits and tag
   * - ``est``
     - all
     - estimator out, others in
     - measurement results, start and acquisition state
   * - ``acq``
     - error unit
     - in
     - ``sync`` sets track mode
   * - ``err``
     - error unit, both loops
     - error unit out, loops in
     - update and hold qualifiers, e_t with kp and ki, e_g with sh
   * - ``gain_code``
     - gain
     - out
     - VGA gain code
   * - ``phase_code``
     - timing
     - out
     - phase code, 128 steps per bit period, wraps
   * - ``freq``
     - timing
     - out
     - frequency register F, for readback

Zone fields
-----------

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Reset
     - Use
   * - ``gain.gain_default``
     - 8
     - 128
     - gain code loaded at the sector start
   * - ``gain.acq_shift``, ``gain.trk_shift``
     - 4
     - 4, 8
     - gain update shifts
   * - ``gain.acq_level``
     - 13
     - 3822
     - expected preamble level for the zero-gain start
   * - ``timing.freq_default``
     - 20, signed
     - 0
     - frequency loaded at the sector start
   * - ``timing.kp_acq_shift``, ``ki_acq_shift``
     - 4
     - 0, 4
     - acquire shifts
   * - ``timing.kp_trk_shift``, ``ki_trk_shift``
     - 4
     - 1, 5
     - track shifts

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
     - Result
   * - ``dv/unit/loop_random_8``, ``loop_random_4``
     - About 45 sectors per seed (7,000 and 9,000 clocks) with random zones, 2T preambles of
       random amplitude, phase and drift or none at all, gap fields in half of them, random
       data, flag bursts, a decision
       stream that overlaps the next sector's start, erasure bursts, sync pulses, timing and gain
       freezes, RETRY_FROZEN sectors and channel resets. The drift reaches about 2,500 ppm, so
       some frequency estimates fall outside FA and must be rejected. ``gain_code``, ``phase_code`` and
       ``freq`` are compared every clock with a testbench reference written from this page.
     - passed, seeds 1 to 3
   * - ``dv/unit/loop_acquire_8``, ``loop_acquire_4``
     - The estimator and both loops against a sampled 2T pattern whose sampling instant and
       gain follow the codes with the AFE latency, with 1.23 LSB of noise (the reference SNR).
       Offsets of -1000 to +1000 ppm and gain errors of -6, 0 and +6 dB, 20 sectors per point
       with random initial phase and the pattern also in the gap field. The mean and RMS
       residuals must stay within 4 and 6 codes of phase (after the part that the frequency
       error adds since the third window), 0.5 and 1 dB of gain and 150 and 300 ppm of
       frequency, and the codes must move at the clocks of the timeline.
     - passed, seeds 1 and 2

In ``loop_acquire`` the frequency error after the third load is 110 to 240 ppm RMS at 8
lanes (windows 192 bits apart) and 100 to 180 ppm RMS at 4 lanes, the gain error about 0.3 dB
RMS and the phase error 2 to 4 codes RMS. With the window noise of about 2.8 codes, a second
window 64 bits after the first would leave 400 to 600 ppm RMS, which the decision-directed loop
cannot pull in without slipping at 8 lanes. The 96 bits of the 8-lane build bring this down to
about 300 ppm. In the 4-lane build the second window overlaps the landing
of the first phase and gain corrections, which adds spread at a gain error of 6 dB.

Checks
------

The bound checker ``crz_loops_checker`` asserts that the phase code never moves by more than
PHASE_STEP_MAX codes in one clock (the wrap from 127 to 0 counts as one code), that F stays in
-2^15..2^15-1, and that FI and GA keep their values through the update clock of a hold or an
invalid ``dec`` clock, unless a start or an acquisition load falls in that clock.
