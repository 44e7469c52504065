Gain and timing loops
=====================

The gain loop (``crz_gain_loop``) drives the VGA gain code and the timing loop
(``crz_timing_loop``) drives the phase-interpolator code of the AFE. Each sector starts with a
feed-forward acquisition computed by the acquisition estimator (``crz_loop_acq``) from nearly raw
ADC samples. A coarse window on the first preamble clocks gives a zero-phase start, which at 8
lanes begins with a turn read from the ratio of its sums. From then on,
every clock refreshes a least-squares fit of phase and frequency over all accepted clocks of the
preamble and the 2T gap field, and the phase code follows the fit, carried forward to the clock in
which its samples are taken. The gain is read from every early window against the gain code that
was applied to its samples, and one averaged gain load lands inside the preamble. When the fit
ends, its frequency is loaded into the frequency register. A second fit pass over the accepted
clocks and the clean clocks kept since the start then replaces that frequency 12 clocks later,
before any decision-directed update, and both loops close on the FDTS
decisions: a Mueller-Muller phase detector feeds a second-order loop (proportional path plus
frequency register), and a zero-forcing error drives the gain code.

The decision-directed loops cannot acquire on their own, because their round trip (27 clocks at
8 lanes, 33 at 4 lanes) is longer than the preamble allows. The fit reads each clock's samples
one clock before they reach the ``adc`` interface and corrects the code that reaches the
samples 6 clocks after them, 4 of which are the AFE round trip.

In this page a clock is named by the clock in which a value is visible at a register output or
on an input port. A register "loaded in clock c" takes its new value at the end of clock c and
shows it from clock c+1 on. The AFE applies a code that is visible in clock n to the samples on
the ADC pins in clock n+2, and these samples are on the ``adc`` interface in clock n+4 (two
alignment registers in ``crz_core``). The index j of an ``adc`` clock is its distance from the
last start clock s (j = 0 in the start clock), and the preamble is expected on ``adc`` from
j = 0 on.

Notation
--------

All arithmetic is on integers. ``x >>> n`` is an arithmetic shift right, which rounds toward
minus infinity. ``clamp(v, lo, hi)`` limits v to lo..hi. ``wrap20(v)`` is the value in
-2^19..2^19-1 that equals v modulo 2^20. ``round(v)`` rounds half away from zero. LANES is 8 or
4, and the lanes of a clock hold consecutive bits with lane 0 first.

Phase units are used throughout the timing loop. One phase code is 1/128 T, and the phase
accumulator counts 2^13 units per code, so one bit period T is 2^20 units.

.. list-table:: Build constants
   :header-rows: 1

   * - Name
     - Meaning
     - 8 lanes
     - 4 lanes
   * - ``G``
     - groups of 4 samples per clock
     - 2
     - 1
   * - ``C``
     - clocks in a window (8 groups)
     - 4
     - 8
   * - ``J_LAST``
     - last window end for the coarse window
     - 39
     - 87
   * - ``GAIN_SPAN``
     - clocks from the coarse window end to the gain load
     - 8
     - 21
   * - ``GAIN_LEAD``
     - clocks from the end of the last averaged window to the gain load
     - 8
     - 10
   * - ``FIT_SPAN``
     - clocks from the coarse window end to the last fit clock
     - 40
     - 80
   * - ``FIT_LATEST``
     - latest last fit clock, the end of the gap field after a gate that opened 32 bits early
     - 47
     - 95
   * - ``LAMBDA``
     - weight of the frequency prior in the fit
     - 28
     - 225
   * - ``N_MAX``
     - fit clocks covered by the coefficient tables
     - 40
     - 80
   * - ``PHASE_STEP_MAX``
     - largest phase-code change in one clock, 2 x LANES codes
     - 16
     - 8
   * - ``TURN_MAX``
     - largest turn from the coarse sums, in eighths of a bit
     - 4
     - 0
   * - ``STEP``
     - PHASE_STEP_MAX x 2^13, the largest phase change in one clock in units
     - 131,072
     - 65,536
   * - ``FA``
     - largest loaded frequency, 1,536 x LANES (about 1,465 ppm)
     - 12,288
     - 6,144
   * - ``MARK_MERGE``
     - longest clean stretch inside an unclean run of the second pass
     - 0
     - 2
   * - ``MARK_CLEAR``
     - clocks that a second-pass clock keeps clear of the unclean clocks after it
     - 2
     - 4
   * - ``MARK_SPAN``
     - longest unclean run of the second pass that is taken as mark A alone
     - 9
     - 18

The phase-step limit is 2 codes per bit in both builds. The AFE model and the checker take
PHASE_STEP_MAX from this table.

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
     - phase applied, unwrapped over 64 T; only differences of U are used
   * - ``GA``
     - 20, unsigned
     - gain accumulator, 0..2^20-1; ``gain_code`` is GA[19:12]
   * - ``NG``
     - 9, unsigned
     - timing updates left with a raised integral gain (see "Integral gear")

F lies in -2^15..2^15-1 (at most 4 codes per clock, about 3,900 ppm at 8 lanes and 7,800 ppm
at 4 lanes). The port ``freq`` and ``LOOP_FREQ`` show F. One unit of F is 2^-13 code per
clock, so an offset of q ppm is cancelled by F = -q x 1e-6 x LANES x 2^20.

The gain code is dB-linear with a step of 0.1 dB, and the AFE scales the samples by
10^((gain_code - 128) / 200).

Phase advance
-------------

In every clock c the phase accumulator moves by an increment inc(c). In a fit clock (see
"Following the fit"):

.. math::

   \mathrm{inc}(c) = \mathrm{clamp}(\mathrm{wrap20}(U_t(c) - U), -\mathrm{STEP}, \mathrm{STEP})

and R does not change. In a clock with a decision-directed update (see below), whose
proportional term is p:

.. math::

   \mathrm{inc}(c) = \mathrm{clamp}(F + p, -\mathrm{STEP}, \mathrm{STEP})

and R does not change. In every other clock:

.. math::

   \mathrm{inc}(c) = \mathrm{clamp}(F + R, -\mathrm{STEP}, \mathrm{STEP}), \qquad
   R \leftarrow F + R - \mathrm{inc}(c)

except that in the turn clock of a sector (see "Turn from the coarse sums") the turn t1 takes the
place of the visible R in both expressions, unless the clock is a start. In the clock of the
second-pass load (see "Second fit pass") R is loaded with 12 (F2 - F) instead, where F2 is the
frequency loaded.

In all cases

.. math::

   P \leftarrow (P + \mathrm{inc}) \bmod 2^{20}, \qquad U \leftarrow U + \mathrm{inc}

where F, R and U are the values visible in clock c. U is never loaded outside a reset, so the
phase applied to a window taken in the first clocks of a sector, before any code of the new
sector reached the samples, is in the same frame as the phase applied later.

The accumulator holds (P, U and R keep their values, and no load or update of P, U, R or FI
takes place) in every clock c in which ``cfg.glb.timing_freeze`` is high. Outside a freeze the
phase keeps advancing, also during a hold, between sectors and in a frozen-loops retry. A start
is a clock with ``adc.valid`` and ``adc.tag.start`` high, and ``sector_frozen`` is the retry
test of the last start (``adc.tag.retry`` = RETRY_FROZEN), kept until the next one.

Sector start
------------

In a start clock s:

* FI is loaded with clamp(``timing.freq_default``, -2^15, 2^15-1) x 256 from
  ``cfg.bank[adc.tag.bank]``, unless ``timing_freeze`` is high or the start is a frozen-loops
  retry. F0 names that clamped value for the rest of the sector, and in a frozen-loops retry
  the held F.
* R is loaded with 0, unless ``timing_freeze`` is high.
* GA is loaded with the starting code of the sector (see "Starting gain code"). It already holds
  that code unless the bank or the retry mode changed in the last clocks before the gate rose.
* The acquisition of the previous sector is abandoned and a new one starts. Every acquisition
  load of the previous sector that is still due is cancelled, including one due in the start
  clock itself.

P is not loaded.

Frozen-loops retry
------------------

A sector that starts with RETRY_FROZEN is read with the gain code and the frequency left by the
sector before it, and with the phase of its own preamble. It is meant for a sector that a
normal read lost because the decision-directed loops were pulled away in its data field, for
example by a defect, and it is read again on a later revolution. The phase at which the previous
read ended has no relation to the phase of the sector on that revolution, so the phase is never
held. In such a sector:

* GA starts at the held code H (see "Starting gain code"), and the gain load of the
  acquisition, or the load of ``gain_default`` without a coarse window, is dropped.
* FI is not loaded at the start, so F0 is the frequency left by the previous sector, and the
  acquisition takes it in place of ``timing.freq_default``. The frequency load at the end of the
  fit is dropped.
* The acquisition otherwise runs as in a normal sector. The coarse window gives the zero-phase
  start and the timing loop follows the fit targets, so the phase is locked at the end of the
  preamble as in a normal read.
* No decision-directed update is made. After the fit the phase advances by the held F alone.

Because nothing tracks the phase in the data field, the phase drifts by the difference between
the held frequency and that of the track, 0.039 T per ppm at the end of the data field, so the
drift stays below 0.12 T when the held frequency is within 3 ppm of the track. The held
values are those of the last read sector, so you must read a sector of the same track with
normal loops, normally the failing read itself, just before the retry, and load no other zone
between the two. The gain and the frequency can be read back in ``LOOP_CODES`` and
``LOOP_FREQ`` before the retry, and they read the same after it.

Starting gain code
------------------

Every sector starts at the gain code of its zone, so a sector read after one with another gain
error or in another zone starts no further off than its own gain error. The gain loop keeps a
held code H next to GA. In every clock with ``adc.valid`` high, H is loaded with ``gain_code``.
In every clock c in which ``adc.valid`` is low, and in every start clock, GA is loaded with

.. math::

   GA \leftarrow \begin{cases} H \cdot 4096 & r = \mathrm{RETRY\_FROZEN} \\
   \mathrm{cfg.bank}[b]\mathrm{.gain.gain\_default} \cdot 4096 & \text{otherwise}
   \end{cases}

unless ``gain_freeze`` is high. In a start clock, b and r are ``adc.tag.bank`` and
``adc.tag.retry``. In every other clock they are ``next_bank`` and ``next_retry``, the bank and
the retry mode that a read gate would take (the pending bank if one is loaded, otherwise the
active bank, and ``RETRY.MODE``), as they were two clocks earlier. This load takes the place of
any gain load or decision-directed update of the clock, so the updates of the previous sector
that arrive after its gate has fallen are dropped. A frozen-loops retry therefore starts with
the code of the last gate clock of the sector before it, and a gain frozen by software keeps its
code through the gap and the start.

The timeline below counts clocks from g, the first clock in which the ``rd_gate`` pin is high,
with s = g + 2 the start clock on ``adc``. The previous gate was last high in clock f - 1, and
the gap of at least 8 clocks gives f <= g - 8.

.. list-table::
   :header-rows: 1

   * - Event
     - Clock
   * - Last sample of the previous sector on the ADC pins, its code visible
     - f - 1, f - 3
   * - First clock with ``adc.valid`` low, first starting-code load
     - f + 2
   * - Starting code visible, on the ADC pins
     - f + 3, f + 5
   * - Bank and retry mode that decide the first sample's code
     - g - 5
   * - Last load that reaches the first sample, the code visible
     - g - 3, g - 2
   * - First sample of the sector on the ADC pins, on ``adc``
     - g, s
   * - Bank and retry mode taken by the gate
     - g + 1

The return never reaches a sample of the previous sector, and it lands at least 3 clocks before
the first sample of the next one, so the minimum gap of 8 clocks is enough. A zone switch
between back-to-back sectors needs no change to the bank hand-over. The pending bank becomes
visible to the gain loop as soon as its load is complete, which is normally during the previous
sector, and the starting code of the new zone is on the pins from f + 5. To have the first
sample read at the new zone's code, the zone load must be complete (``ZONE_STATUS.LOADING``
low) and ``RETRY`` must hold the new mode by clock g - 5, so the ``RETRY`` write must end at least
6 clocks before the clock in which ``rd_gate`` rises. A later change still reaches GA. A change in clocks g - 4 to g - 1 reaches the samples of ``adc``
clocks s + 1 to s + 4, and the load of the start clock reaches them from s + 5. The acquisition
then reads its windows against the codes that were applied to them, as after a gain load, and
the coarse window comes after the change.

Acquisition tap
---------------

The estimator reads the ADC samples w(k) of the ``adc`` interface (taken as 0 when
``adc.valid`` is low). A sample on a rail is taken as 33 (code 31) or -33 (code -32) before any
other use, and all other samples are taken as they are. The RTL forms the sums of a clock from
the first alignment register (``next_data``), one clock before the samples are on ``adc``. The
applied codes of ``adc`` clock a are Ua(a-4) and G(a), where Ua(c) is the value of U visible in
clock c with its 13 low bits cleared (the phase of the code that the AFE applies) and G(a) is the
``gain_code`` visible in clock a-4.

Clock a is flagged when any of these holds: ``adc.valid`` is low in clock a, a bit of
``adc.erase`` is set in clock a, or a bit of ``acq_flag`` is set in clock a+2. ``acq_flag``
carries the front end's raw hits T(k) or D(k) (the thermal-asperity sum and the dropout run as
defined for the front end, before widening) of the ``adc`` clock two clocks earlier. Every use
of a flag in this page is a clock's own flag. No acquisition step waits for a look-ahead.

The rail values keep a preamble that clips from moving the gain load. Every sector starts at
its zone's gain code, so a preamble is read at most 6 dB above the level that ``acq_level``
expects. For a zone whose preamble has a fundamental amplitude of about 17 steps at
``gain_default`` (``acq_level`` near 4240), the amplitude at +6 dB is about 34 steps. The samples
that the ADC then gives as 31 lie between 30.5 and 34, and those it gives as -32 between -31.5
and -34, and both have a mean magnitude close to 33 over the sampling phases. Taking each rail
sample as plus or minus 33 therefore leaves a clipped window close to its true level at the +6
dB corner, where a fixed step past each rail would read high and load a low code. A preamble
read further above its level reads low, and one that stays within the rails is not changed.

Every clock is cut into groups of four lanes (lanes 4g to 4g+3). Because LANES is a multiple of
4, each group starts at a bit index that is a multiple of 4 from the start of the read gate. The
2T preamble has a period of 4T, so the four samples w0..w3 of a group are in quadrature. For
each group:

.. math::

   I_g = w_0 - w_2, \quad Q_g = w_3 - w_1, \quad
   E_g = |w_0 - w_2| + |w_1 - w_3|, \quad R_g = |w_0 + w_2| + |w_1 + w_3|

A group keeps the 2T shape when E_g >= 2 R_g. XI(a), XQ(a), XE(a) and XR(a) are the sums of
I, Q, E and R over the G groups of clock a. Clock a looks like the preamble when XE(a) >= 3 XR(a),
XE(a) >= 3 G and every one of its groups keeps the 2T shape.

Windows
-------

The window that ends in clock a covers the C clocks a-C+1 to a (eight groups in both builds). SI,
SQ, SE and SR are the sums of XI, XQ, XE and XR over its clocks. The window is accepted when all
of these hold:

#. Its first clock has index j >= 0, and no start occurs in its clocks after s.
#. None of its clocks is flagged. The last flag is known in clock a+2, so acceptance adds no
   clock to the path.
#. It looks like the preamble: SE >= 3 SR and SE >= 24.
#. Its groups agree in sign: 8 (``|SI|`` + ``|SQ|``) >= 7 SE.
#. Every group of its clocks keeps the 2T shape (see "Acquisition tap"). The coarse window
   alone may hold one group between its end clocks that does not (see "Coarse window").

Because E_g = ``|I_g|`` + ``|Q_g|``, the sum ``|SI|`` + ``|SQ|`` never exceeds SE, and it equals SE when the I
of every group has one sign and the Q of every group has one sign. The groups of a 2T field are
copies of each other at any sampling phase, so only noise takes a 2T window below the limit. A
sync mark has no period of 4T, and its groups point in different directions, so a window over a
mark can pass the pattern test and the balance test with a short sum vector. Such a window would
set the zero-phase start from the mark, load the gain several dB high and scale every fit
observation up by the same ratio. On an ideal PR4 channel ([3, 0, -3] at 2 ADC codes per unit,
noise 0.5 codes, computed outside the repository), every window that holds 16 or more bits of
mark A or mark B fails the sign test at every sampling phase and gate offset, and no window of a
2T field fails it. A window with at most 12 mark bits at one of its ends can pass the sign test
(see the shape test below). At the reference SNR and 6 dB low, about 2 % of the 2T windows fail
the sign test, against 8 to 20 % for the balance test.

The shape test keeps out the first samples of a defect, which carry no flag, and the erased
track before the preamble. The dropout hit
rises only at the ``dropout_length`` + 1-th low sample and the asperity hit only once the
half-sum of eight samples passes ``ta_threshold``, so a window that ends in the first samples of
a defect would otherwise be accepted with its level and angle taken partly from the defect. In a
2T field w(k) + w(k-2) is noise, so R_g stays small against E_g. Two or more samples of a group
read as zero give R_g = E_g, and a step of an asperity lifts R_g by the step for every sample
that it covers. A single sample at the edge of a group can pass when it is small, and then it
moves the window little. The test is taken on each group as its clock enters, so it adds no
clock to the path. For a sinusoidal 2T field with 1.2 codes of noise per sample read 6 dB low
(E_g of about 17 to 25), a group fails it with a probability of about 2e-4, which is about 0.15 %
of the windows, and at 0 dB no group in 400,000 fails it (computed outside the repository).

The shape test does not see a change of phase between groups. On the ideal PR4 channel, the
first mark A bits after the preamble continue it for a bit and then form groups of the 2T shape
at another phase, so a window that ends in up to 6 bits of mark A passes both tests and reads up
to about 1 dB low. A window with 7 to 12 mark bits fails the shape test (computed outside the
repository, noise 0.5 codes, 0 and -6 dB).

Every window is sent through an 8-iteration CORDIC in vectoring mode. The angle z is counted in
units of 1/8,192 turn (13 bits, modulo 8,192), and x and y are 16-bit signed.

* Start: if SI >= 0, then x = 8 SI, y = 8 SQ and z = 0. Otherwise x = -8 SI, y = -8 SQ and
  z = 4,096.
* Iteration i = 0 to 7: if y >= 0, then x' = x + (y >>> i), y' = y - (x >>> i) and
  z' = z + ATAN[i]. Otherwise x' = x - (y >>> i), y' = y + (x >>> i) and z' = z - ATAN[i].
  All three use the values before the iteration.

ATAN[i] = round(8192 atan(2^-i) / 2 pi): 1024, 605, 319, 162, 81, 41, 20, 10.

After the last iteration, z is the angle of (SI, SQ) and M = x >>> 3 is the magnitude times
the CORDIC gain (about 1.647). The timing offset of the window in phase units is

.. math::

   \tau_w = ((z \bmod 2048) \cdot 512) - 2^{19}

that is, the bit {~z[10], z[9:0], 9'b0} as a signed number.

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

The window average of the applied phase is

.. math::

   \bar U_w = \left(\sum_{c = a - C + 1}^{a} U_a(c - 4)\right) \ggg \log_2 C

with the values taken as signed 26-bit numbers.

Coarse window
-------------

The coarse window is the first window up to J_LAST (end a1 with index j <= J_LAST) that meets
the tests of "Windows", with the shape test eased as below, whose energy is balanced, and to all
of whose clocks one gain code was applied (G(c) equal for its C clocks). The energy is balanced
when every clock c of the window has 8 C XE(c) >= 5 SE and every group of its first clock has
64 E_g >= 5 SE. For the coarse window, at most one group of the clocks between the first and the
last may fail the shape test. A window that ends after index FIT_LATEST - FIT_SPAN (7 at 8
lanes, 15 at 4 lanes) must also be clean, that is, its first and its last clock must each look
like the preamble on its own, and so must the clock just before it when that clock also lies
after index FIT_LATEST - FIT_SPAN. The coarse window is normally the window of the first C
preamble clocks.
If none is accepted, the sector has no acquisition (see "Without a coarse window"). The sums
(SI1, SQ1), angle τ1, magnitude M1 and average Ū1 of the coarse window are kept for the sector,
together with

.. math::

   \theta_1 = \mathrm{wrap20}(\tau_1 - \bar U_1), \qquad G_1 = G(a_1)

θ1 is the phase of the channel at the window centre, free of the phase that was applied.

The balance keeps out a window that still holds erased track from a gate that opened early,
whose short sum vector would scale the fit wrongly and whose level would set the gain high.
Erased track from the gate leads the preamble, so the groups are tested in the first clock
alone. A defect that starts inside the window is kept out by the shape test instead. At 8
lanes a first clock whose second group alone holds preamble carries about two thirds of the mean
clock energy and passes the test on clocks, and the gain of that window, with 7 groups of
preamble in 8, would land about 1.2 dB high. A test on every group of the window would instead
reject clean windows in which one group of four samples reads low in the noise, as it can in a
preamble read 12 dB low, and the coarse window would come up to 4 clocks late. At 4 lanes
a group is a clock, so both tests are the test on each clock.

The shape test is eased between the end clocks for the same reason. A group that fails it in
the noise would otherwise keep out every window that holds it, which is C clocks of candidates,
and at 8 lanes near half a bit from the bit centres the coarse window then comes too late for
the gain load to reach the lock samples. Erased track, the first samples of a defect and the
first bits of a sync mark all show in an end clock, so the end clocks keep the full test. A group
of erased track in the first clock is not eased, because one erased sample in a group turns the
coarse angle by a few hundredths of a bit (0.03 T in a traced sector of ``make
acq_gain_phase``).

A later window is one whose fit is cut short by FIT_LATEST, which happens when a defect covers
the preamble. The clean test keeps out a window that holds a few bits of a sync mark or the
edge of the defect at one end. Such a window can pass the sign test with an angle that is off by
up to about 0.15 T, and a fit of a few clocks that is anchored at that angle would hand over a
frequency several hundred ppm away. The test of the clock before the window moves a coarse window
on the gap field one clock away from the tail of mark A, which otherwise left the handed-over
frequency about 100 ppm off in one direction in both builds. An earlier window is not given
the clock test, because the first clock of a preamble that follows erased track often fails it,
and the fit over the whole preamble averages out the small error that this clock leaves. A sync
mark and a defect are each at least as long as a window, so one that reaches a clock between the
end clocks also covers an end clock, and the clean test takes the end clocks alone. The clocks
between them are not tested on their own, because a single clock that reads weak in the noise
would otherwise move the coarse window by a window length. In a traced sector of ``make
acq_gain_phase`` (6 dB low, half a bit, the gate 34 bits early) one clock with XE below 3 XR moved
it past the last clock whose gain load reaches the lock samples.

Turn from the coarse sums
~~~~~~~~~~~~~~~~~~~~~~~~~

The CORDIC result of the coarse window is ready only in clock a1 + 6, and a half-bit correction
then takes 4 clocks at PHASE_STEP_MAX at 8 lanes and 8 clocks at 4 lanes. At 8 lanes the sums of
the coarse window, which are registered in clock a1 + 2, give a first turn that the timing loop
applies before the fit. With a = ``|SI1|``, b = ``|SQ1|`` and the bounds 105, 68, 39 and 13
(128 tan(45° - 11.25° (n - 0.5)) for n = 1 to 4, rounded), n1 is the number of the first
TURN_MAX bounds B for which

.. math::

   128 \, a \le B \, b \quad \text{or} \quad 128 \, b \le B \, a

so n1 is the number of eighths of a bit, rounded, by which τ1 lies from the nearer bit centre.
The sign follows τ1. The window is past the centre when b > a with SQ1 of the sign of SI1
(SQ1 >= 0 for SI1 >= 0, SQ1 <= 0 for SI1 < 0), or when b < a otherwise. The turn is

.. math::

   t_1 = \mp n_1 \cdot 2^{17}

negative when the window is past the centre. It is taken in clock a1 + 3 in place of R (see
"Phase advance"), so the phase advance moves it at up to STEP per clock, which at 8 lanes is one
eighth of a bit, in clocks a1 + 3 to a1 + 6. Whatever R still holds in the fit clocks is not
applied, and the frequency load clears it. The turn is not taken in a start clock or in a clock
in which the timing loop is frozen. At 4 lanes TURN_MAX is 0, so t1 = 0, which equals R in that
clock.

The first target of the fit, in clock a1 + 7, is absolute, so it takes the rest of the correction
whatever the turn did, at most one step for the rounding of n1. Near half a bit the direction of
the turn does not matter, because a turn of half a bit either way lands on a bit centre.

Because the window is judged on its own flags, an asperity that starts just after it does not
stop the acquisition. Its clocks are flagged and leave the fit (see "Fit observations").

Fit reference
-------------

The fit measures each clock against a reference vector, the coarse window's sum vector scaled
to phase units and turned to the angle at which the clock's samples are expected. The scale
comes from NS = SI1^2 + SQ1^2. For NS = 0, e = 0 and m = 0. Otherwise e = floor(log2 NS) and
m = floor(NS x 64 / 2^e) - 64. With

.. math::

   \mathrm{KTAB}[m] = \mathrm{round}\left(\frac{2^{22}}{\pi (1 + m/64)}\right), \quad
   m = 0..63

the scaled coarse vector is

.. math::

   SK_I = (SI_1 \cdot \mathrm{KTAB}[m]) \ggg (e + \log_2 G - 2), \qquad
   SK_Q = (SQ_1 \cdot \mathrm{KTAB}[m]) \ggg (e + \log_2 G - 2)

A shift by a negative count is a shift left. SK has the length 2^24 / (π G ``|S1|``), so that the
cross product of a clock sum with it comes out in phase units.

For each ``adc`` clock a of the fit (a >= a_f = a1 + 7), the expected offset from the coarse
window is

.. math::

   \rho(a) = U_a(a-4) - \bar U_1 + o_p(a), \qquad \psi(a) = (\rho(a) \ggg 12) \bmod 1024

where o_p(a) is the fit's prediction for clock a (see "Fit output"). ψ counts 1/1,024 turn, and
256 steps of ψ are one bit period. With the tables

.. math::

   \mathrm{COS}[\psi] = \mathrm{round}(2^{14} \cos(2 \pi \psi / 1024)), \quad
   \mathrm{SIN}[\psi] = \mathrm{round}(2^{14} \sin(2 \pi \psi / 1024)), \quad
   \mathrm{R10}[d] = \mathrm{round}(2^{14} \cdot 10^{-d/200})

for ψ = 0..1023 and d = -128..127, and d(a) = clamp(G(a) - G1, -128, 127), the reference vector of
clock a is

.. math::

   C_r = (\mathrm{COS}[\psi] \cdot \mathrm{R10}[d]) \ggg 14, \qquad
   S_r = (\mathrm{SIN}[\psi] \cdot \mathrm{R10}[d]) \ggg 14

.. math::

   c(a) = (SK_I \cdot C_r - SK_Q \cdot S_r) \ggg 14, \qquad
   s(a) = (SK_I \cdot S_r + SK_Q \cdot C_r) \ggg 14

R10 scales the reference by the gain change since the coarse window, so a gain load does not
change the scale of the measurement. The energy limits of the window and the clock tests accept
a preamble read 12 dB below its level, twice the largest gain error from the starting code.

Fit observations
----------------

The clock's offset from the reference and the observation of clock a are

.. math::

   \nu(a) = XQ(a) \cdot c(a) - XI(a) \cdot s(a)

.. math::

   o(a) = \nu(a) + ((\rho(a) \ggg 12) \ll 12) - (U_a(a-4) - \bar U_1)

o(a) is the phase of the channel in clock a less θ1, in phase units. ν is the small-angle form
of the clock's angle against the reference, which is close because the reference already
contains the fit's prediction. The fit takes out the frequency that the zone expects first:

.. math::

   \pi_0(a) = (F_0 \cdot (2 (a - a_1) + C - 1)) \ggg 1, \qquad
   q(a) = (o(a) + \pi_0(a)) \ggg 6

A clock is rejected when any of these holds:

* It is flagged.
* It does not look like the preamble (including the shape test of each group).
* It points away from its reference: σ(c(a)) XI(a) + σ(s(a)) XQ(a) <= 0, where σ(v) is 1 for
  v >= 0 and -1 for v < 0.
* ``|ν(a)|`` >= 3 x 2^17 (3/8 bit).

The small-angle form reads a clock turned by half a turn from its reference as a small offset
of the opposite sign, so a clock of a sync mark that happens to be inverted would pass the test
of ``|ν|`` with a mirrored offset. A clock within 45 degrees of its reference always passes the
direction test, and a clean clock at full level that passes the test of ``|ν|`` lies within about
36 degrees of its reference.

The limit is set for a defect over the preamble. The fit crosses the defect's rejected clocks
on its early line, which carries little more than the zone frequency, so at 1000 ppm the first
clocks after the defect can lie 0.2 to 0.3 T from their reference. Under a quarter-bit limit most
of them would be rejected, the fit would keep the early line through the gap field, and mark B
would be read off its phase. No clean clock reaches 3/8 bit once the reference follows the fit.
A rejected clock takes the predicted value in place of its own:

.. math::

   q(a) = (o_p(a) + \pi_0(a)) \ggg 6

so the fit treats it as lying on its own line. The shape test rejects the clock in which a
defect starts, whose samples carry no flag yet. The flags of clock a arrive in clock a+2, so the
estimate of clock a and of clock a+1 use the observation of a flagged clock, and from the
estimate of clock a+2 on the clock counts as rejected. This cancelled load lands on two clocks of
samples and is replaced by the next estimate. The pattern test, the direction test and the test
of ``|ν|`` are known in time and never reach the estimates.

Fit output
----------

The n-th fit clock is a = a_f + n - 1, with time k = a - a1 = n + 6. The running sums over
the fit clocks up to a are

.. math::

   S_y(a) = \sum q, \qquad S_k(a) = \sum k \, q

The fit is least squares with a prior on the frequency, over the coarse window (C clocks at
k = -C+1 to 0, each with q = 0) and the fit clocks. Its tables, for n = 1..N_MAX, come from the
time set K(n) = {-C+1, ..., 0} ∪ {7, ..., n+6}, with N = C + n, Σk and Σk² over K(n),
D = N (Σk² + LAMBDA) - (Σk)² and the landing time k* = n + 12:

.. math::

   A(n) = \mathrm{round}\left(2^{24} \frac{\Sigma k^2 + \mathrm{LAMBDA} - k^* \Sigma k}{D}\right),
   \quad B(n) = \mathrm{round}\left(2^{24} \frac{N k^* - \Sigma k}{D}\right)

.. math::

   C_f(n) = \mathrm{round}\left(2^{24} \frac{-\Sigma k}{D}\right), \quad
   D_f(n) = \mathrm{round}\left(2^{24} \frac{N}{D}\right)

The estimate of clock a predicts the offset of clock a+6, the first ``adc`` clock whose code it
sets:

.. math::

   y(a) = (A(n) \cdot S_y(a) + B(n) \cdot S_k(a)) \ggg 18, \qquad
   o_p(a + 6) = y(a) - \pi_0(a + 6)

o_p(c) = -π0(c) for c < a_f + 6, which is the coarse start with the zone frequency. The
frequency estimate, in phase units per clock, is

.. math::

   f(a) = (C_f(n) \cdot S_y(a) + D_f(n) \cdot S_k(a)) \ggg 18

and the channel drifts by f(a) - F0 per clock. LAMBDA is the ratio of the noise of one clock
observation to the variance of a frequency offset of 1000 ppm, so an estimate from few clocks,
whose scatter is larger than the offset that it corrects, is weighted toward F0 by its variance.

Fit arithmetic
--------------

The fit keeps each value in the fewest bits that hold every value it can reach. Every
observation has the form q = (y + e) >>> 6, where y is the estimate that predicted its clock (0
until the first prediction lands) and e = ν - (ρ mod 4096) for an accepted clock or 0 for a
rejected one. An accepted clock has ``|ν|`` < 3 x 2^17, so e lies in -3 x 2^17 - 4094 to
3 x 2^17 - 1. An estimate is y = (Σ w_i q_i) >>> 18 with the weights w_i = A(n) + B(n) k_i, so a bound on ``|q|``
gives a bound on ``|y|`` and, six clocks later, on the next observations. The table generator
(``dv/scripts/loop_fit_table.py``) carries these bounds through the fit clocks of each build (34
at 8 lanes, 74 at 4 lanes) with the triangle inequality, adds one unit for every shift that
rounds down, and writes the widths into ``crz_loop_fit_pkg``. A cancelled clock changes the
sums by the difference of two such observations, which the outlier limit keeps within 6,208.

.. list-table:: Fit values, bounds and widths (bits, two's complement)
   :header-rows: 1

   * - Value
     - Bound, 8 lanes
     - Bits
     - Bound, 4 lanes
     - Bits
     - Bits before
   * - Observation q
     - 54,427
     - 17
     - 97,746
     - 18
     - 32
   * - Running sum S_y
     - 920,688
     - 21
     - 3,435,877
     - 23
     - 40
   * - Running sum S_k
     - 26,622,159
     - 26
     - 193,050,849
     - 29
     - 48
   * - Cancelled change of S_y
     - 6,208
     - 14
     - 6,208
     - 14
     - 32
   * - Cancelled change of S_k
     - 248,320
     - 19
     - 496,640
     - 20
     - 48
   * - Table coefficients A, B, C_f, D_f
     - 2,882,429
     - 23
     - 3,508,660
     - 23
     - 28
   * - Observation weights A + B k, C_f + D_f k
     - 19,437,919
     - 26
     - 8,442,232
     - 25
     - 64
   * - Phase sum A S_y + B S_k
     - 1.01e12
     - 41
     - 1.70e12
     - 42
     - 64
   * - Frequency sum C_f S_y + D_f S_k
     - 2.82e10
     - 36
     - 2.50e10
     - 36
     - 64

Each product and sum is formed modulo 2^W, where W is the width of the result that it feeds,
because the low W bits of a result depend only on the low W bits of its operands. The same
rule sizes the reference: the scaled coarse vector takes a 35-bit product (12-bit sums times the
23-bit scale) and the turned reference 42-bit products, the 28 bits that it keeps and the 14 bits
below them. These two widths hold every result that the 64-bit forms gave, so they need no
bound. The bound checker asserts, in every fit clock, that each cut value fits its width when it
is formed at 64 bits, and that every look-ahead register (the table coefficients, the weights and
the landing priors) equals the value that it stands for.

Following the fit
-----------------

The fit runs on the ``adc`` clocks a_f to e_f = min(a1 + FIT_SPAN, FIT_LATEST). The fit clocks
of the timing loop are the clocks c = a_f to e_f + 1. In fit clock c the target is

.. math::

   U_t(c) = 4096 - \left(\theta_1 + o_p(c + 5)\right)

and the phase advance follows it at up to STEP per clock. A target reached in clock c is on the
code in clock c+1 and on ``adc`` in clock c+5, so each estimate replaces the correction still in
flight by the fit carried forward to the clock in which it lands. The term 4096 is half a code,
so that the code, which drops the 13 low bits of P, is the one nearest the target. The first
target completes the zero-phase start from the coarse window. At 8 lanes the turn has moved the
code in clocks a1 + 4 to a1 + 7, and the rest, at most one step, is on the code in clock a1 + 8.
At 4 lanes a correction of half a bit has its last code step in clock a1 + 15.

In clock e_f + 1 (the frequency load), FI is loaded with clamp(F0 - f(e_f), -FA, FA) x 256 and
R with 0, after which the phase advances by F. The fit loads are dropped in a clock
in which the timing loop is frozen.

Second fit pass
---------------

The fit above treats a rejected clock as lying on its predicted line, and its tables assume an
unbroken run of fit clocks from a1 + 7. When a defect covers the preamble, the coarse window falls
on the gap field and the fit is cut at FIT_LATEST after a few gap-field clocks, or the fit crosses
the defect on an early line that is mostly the zone frequency. Either way the frequency of the fit
can be several hundred ppm off. The second pass fits a line, with the same prior, to the clocks
that were actually measured, and the clean preamble clocks on either side of a defect give it the
long span that the gap field alone lacks.

Each point of the second pass is a time k (clocks from a1) and an observation q in the units of
the fit. The points are:

* the coarse window, as C clocks at k = -C+1 to 0 with q = 0, as in the fit;
* each clean clock c between the coarse window and the first fit clock (k = 1 to 6) whose energy
  passes the test below, when every clock from a1 + 1 to c + MARK_CLEAR - 1 is clean, with q
  from its own angle;
* each accepted fit clock (k = 7 to e_f - a1) that is not flagged, with the observation q of "Fit
  observations";
* each stored clock j that lies at least 2C + 1 clocks before a1 and at least MARK_CLEAR clocks
  before the last unclean run (j + MARK_CLEAR <= jM, see below), or anywhere before that run
  (j < jM) when the run holds more than MARK_SPAN clocks, and whose energy passes the test below,
  with q from its own angle.

A clock is clean when it is not flagged, looks like the preamble on its own (see "Acquisition
tap"), and its groups agree in sign, 8 (``|XI|`` + ``|XQ|``) >= 7 XE. Its phase is taken from the
angle τ of its own sums (the CORDIC of "Windows" applied to XI and XQ) less the applied phase,

.. math::

   \phi(c) = \mathrm{wrap20}(\tau(c) - U_a(c - 4)), \qquad
   q = \mathrm{wrap20}(\phi(c) - \theta_1 + \pi_0(c)) \ggg 6

so the offset from the coarse window is read within half a bit of the zone line. The energy test
asks for 8 C XE(c) >= 5 SE1, five eighths of the mean clock energy of the coarse window, which
keeps out erased track and clocks that the edge of a defect covers in part.

The unclean runs are found on the clocks with index 0 to a1 - C, the clocks ahead of the coarse
window. A run starts at an unclean clock that follows more than MARK_MERGE clean clocks (or the
start), and it takes in every later unclean clock that follows at most MARK_MERGE clean clocks.
It counts once it holds two unclean clocks. jM is the first index of the last run that counts
and jE the index of its last unclean clock, and when no run counts, the stored clocks are bounded
by a1 alone.

When the coarse window lies on the gap field, the last run that counts is mark A, or a defect
that covers mark A. The first six bits of mark A continue the 2T pattern, so the clock that holds
the last preamble bits and the first bits of the mark passes the clean test. The longer runs of
the mark reach it through the pulse tails, and its angle is read far off the line. At 4 lanes a
single group of the mark can also keep the 2T shape at another phase, so clean clocks appear
inside the mark and in its last bits, and the merge keeps them inside the run. MARK_CLEAR then
keeps the clocks that hold bits of the mark out of the line, wherever the coarse window lies and
in whatever lane the preamble ends. A single unclean clock, as the noise gives, starts no run,
so a gap-field clock rejected in the noise does not move jM past the mark. The clocks after the
coarse window are checked from the other side. When the window ends just before mark A, the last
preamble clock fails the check of the clocks after it, and the clean clocks of the mark and of
its tail come after an unclean clock.

Mark A touches at most 5 clocks at 8 lanes and 9 at 4 lanes. A run with jE - jM >= MARK_SPAN spans
at least twice as many clocks, so it holds a defect that runs into the mark, and jM is the first
clock of the defect, not of the mark. The clean clock before such a run holds preamble bits, or the
first bits of the defect as before any other defect, so it is replayed, and only the clocks of the
run stay out. This clock is often the only clean preamble clock on its side of the defect.

The store holds the first clean clocks of the sector with index j <= J_LAST - 2C - 1 (30 at 8
lanes, 70 at 4 lanes), up to 8 at 8 lanes and 16 at 4 lanes, each with its phase φ, its energy XE
and its index. A start empties it, and a frozen-loops retry stores nothing. Entry i is replayed in
clock a1 + 7 + i, and an entry that this clock would place after e_f is left out.

With n points and the sums Σk, Σk², Σq and Σkq over them, the slope is

.. math::

   D = n (\Sigma k^2 + \mathrm{LAMBDA}) - (\Sigma k)^2, \qquad
   N = n \Sigma kq - \Sigma k \Sigma q

.. math::

   f_2 = (N \cdot \mathrm{INV}[m]) \ggg (e + 2), \qquad
   \mathrm{INV}[m] = \mathrm{round}(2^{16} / (256 + m))

where e = floor(log2 D) and m = floor(D x 256 / 2^e) - 256, the eight bits below the leading one.
D is at least n LAMBDA, so it is never 0. In clock e_f + 13, FI is loaded with
F2 = clamp(F0 - f2, -FA, FA) x 256 and R with 12 (F2 - F), the phase that the first frequency F
left in the 12 clocks since its load, and NG is set to 384 again. A start before that clock
cancels the load, and it is dropped in a clock in which the timing loop is frozen. The first
decision-directed
update lands no earlier than clock cF + 34 at 8 lanes and cF + 40 at 4 lanes, so the second pass
never overwrites an update.

Gain start
----------

Each accepted window whose end lies from a1 to a_g - GAIN_LEAD and to which one gain code was
applied gives a gain value in units of 1/8 code:

.. math::

   T_w = 8 \, G(a_w) + \mathrm{gain.acq\_level} - L_w - \Delta(\tau_w)

L_w = L(M_w) for every window except the coarse window, whose level is read without its first
group (lanes 0 to 3 of its first clock). SI1' and SQ1' are SI1 and SQ1 less the I and Q of that
group, M1' is the magnitude that the CORDIC of "Windows" gives for (SI1', SQ1'), and

.. math::

   L_1 = L(M_1') + 93

where 93 = round(1600 log10(8/7)) restores the scale of eight groups. The first transitions of
the preamble follow erased track and have no neighbour of the opposite sign before them, so the
first preamble clock reads about 1 dB above the rest of the preamble, and a coarse window that
contains it reads about 24 units (3 codes) above the later windows in both builds. At 8 lanes the
coarse window is the only window averaged, so the whole excess went into the gain load. The
first group carries most of it. Leaving out one group rather than the whole first clock keeps the
scatter of the 8-lane load at that of a full window.

Δ(τ_w) takes out the ripple of the level against the sampling phase (see "Zone gain values").
It is read from the angle τ_w of the full window, also for the coarse window. With
k = (τ_w mod 2^20) >> 14 (bits 19:14 of τ_w, 64 steps per bit period) and
ρ = ``gain.acq_ripple``:

.. math::

   \Delta(\tau_w) = (\rho \cdot \mathrm{CR}[k] + 4) \ggg 3, \qquad
   \mathrm{CR}[k] = \mathrm{round}(64 \cos(2 \pi k / 64)), \quad k = 0..63

so Δ is close to 8 ρ cos(2π τ_w / T), which is +8 ρ at the bit centres and -8 ρ half a bit away.
Δ is 0 for a window that holds a sample on a rail (code 31 or -32 in any lane of its clocks).
The rail samples of a preamble read high fall mostly near half a bit from the bit centres, where
they cut the peaks and the window already reads low, so the term would move the load further
from the true level.

The gain load is in clock a_g = a1 + GAIN_SPAN. It loads the average of the n_g values (up to
32, the first 32 kept), which at 8 lanes is the value of the coarse window alone:

.. math::

   GA \leftarrow \mathrm{clamp}\left(\left(\left(\left(\textstyle\sum T_w \cdot
   \mathrm{RG}[n_g]\right) \ggg 15\right) + 4\right) \ggg 3, 0, 255\right) \cdot 4096, \qquad
   \mathrm{RG}[n] = \mathrm{round}(2^{15} / n)

Every averaged window after the coarse window has passed the full shape test (see "Windows"), so
at 4 lanes a window that ends in the unflagged first samples of a dropout does not pull the
average up. The coarse window may hold one group that fails the test between its end clocks,
which moves its level by at most one group in eight. The coarse window
always qualifies, so the load always takes place. (A window that qualifies
later, up to an end of e_f, would be loaded alone in clock a_w + 10 if none had been averaged.) ``gain.acq_level`` comes from the bank in the tag
of the sector start. It is the preamble magnitude that the zone expects at ``gain_default``, in
the units of L: 1600 log10(M_ref). For a preamble of fundamental amplitude A ADC steps, M_ref is
close to 16 x 1.647 x A. The reference channel (Lorentzian, Du = 2.0, ``adc_scale`` 16) has
A = 9.29 at code 128, which gives the reset value 3822.

The starting code is in place before the first sample, so every window reads its samples
against the code that was applied to them. The coarse window alone (8 lanes) and the windows
ending in clocks a1 to a1 + 11 (4 lanes) are averaged, and the new code reaches ``adc`` in clock
a1 + 13 and a1 + 26. When the coarse window is the first full preamble window, the first lock
sample lies in clock a1 + 15 or later at 8 lanes and a1 + 30 or later at 4 lanes, also when the
preamble starts up to LANES - 1 bits before a clock boundary. A coarse window that comes up to 2
clocks late at 8 lanes, or 4 clocks late at 4 lanes, therefore still loads the gain of every
lock sample. The gain load is dropped in a clock with ``gain_freeze`` high.

Zone gain values
~~~~~~~~~~~~~~~~

The starting code, the acquisition and the decision-directed loop agree only when
``gain_default``, ``acq_ripple`` and ``acq_level`` follow from the zone's channel, taps and
target:

* ``gain_default`` is the zero-forcing level of the taps, the code at which e_g of random data
  averages zero. e_g is linear in the gain, so the level is
  128 + 200 log10(16 ΣL² / Σ y L), where y is the equalizer output at code 128 on the
  noise-free channel, without rounding, and the sums run over the data field at the bit delay
  that gives the largest Σ y L.
* ``acq_ripple`` is the size of the level ripple against the sampling phase, in gain codes.
  On the noise-free channel without ADC quantization, the windows below have the level
  1600 log10(M) and the angle τ of their exact sums. c is the cosine term of the level against
  τ, twice the mean of (1600 log10(M) - mean) cos(2π τ / T) over the 225 windows, and
  ``acq_ripple`` is clamp(round(-c / 8), 0, 7).
* ``acq_level`` is the mean level of a full preamble window read at ``gain_default`` over all
  sampling phases, with the ripple taken out. It is computed on the noise-free channel, with the
  samples quantized by the ADC and taken through the acquisition tap. The windows hold eight
  groups of four samples and start at preamble bits 32, 36, ..., 128 (25 windows). Each is read at
  the nine sampling offsets k/9 T from the bit centres (k = -4 to 4), and ``acq_level`` is the
  mean of the 225 values of L(M) + Δ(τ), rounded to the nearest integer.

The level of a window depends on its sampling phase, because the third harmonic of the 2T
preamble folds onto the fundamental when it is sampled four times per period. The sum vector
then reads A1 e^{jα} + A3 e^{-j3α}, where α is the phase of the fundamental, and its magnitude
follows 1 - (A3/A1) cos(4α) to first order. Four times the angle of the sum vector is the
window's timing offset, so the level is low by about 695 A3/A1 units at τ = 0 (the bit centres)
and high by as much half a bit away. The fifth harmonic folds the same way and is far smaller.
A symmetric pulse gives no sine term.

.. list-table:: Level ripple of a window against its angle (noise-free, no ADC quantization)
   :header-rows: 1

   * - Channel
     - A3/A1
     - Cosine term c
     - ``acq_ripple``
   * - Lorentzian, Du 1.5
     - 0.062
     - -45.3
     - 6
   * - Lorentzian, Du 2.0 (reference)
     - 0.024
     - -17.3
     - 2
   * - Lorentzian, Du 2.5
     - 0.010
     - -6.7
     - 1
   * - Lorentzian, Du 3.0
     - 0.004
     - -2.5
     - 0
   * - Ideal PR4
     - 0
     - 0.0
     - 0

The ripple is a property of the pulse shape, so the loaded and the unloaded zones of one density
have the same term. The ADC quantization of a noise-free preamble adds a step pattern of up to 35
units at a few phases, which the noise of a real read smooths out, so the term is taken without
it. At the reference SNR the quantized windows give the same cosine term within 1.5 units. A
term of the second harmonic of τ remains, 1.4 units on the reference channel and 9 at Du 1.5, and
rounding ``acq_ripple`` to whole codes leaves at most 4 units (0.05 dB) of the first.

The factory taps of a loaded zone are the adapted design of the equalizer (see :doc:`equalizer`
under "Factory taps"), whose equalized response meets the target at the code it is designed for.
The loaded reference zone is designed for code 177 (28 codes per unit of readback), so its
zero-forcing level is 177 (177.9 measured by ``make gain_settle``) and its acquisition level
4213. Least-squares taps fall short of the target, because that design trades residual
intersymbol interference against noise. The unloaded reference zone keeps them, and its level is
134 in place of 128. A zone whose ``gain_default`` is the code of its design rather than the
zero-forcing level of its taps would have every sector loaded below the level at which the
decision-directed loop settles, and the loop would take most of the sector to close the gap. The
C model's zone design computes both values for every designed zone.

Without a coarse window
-----------------------

When no window is accepted by J_LAST, the sector has no acquisition. In clock J_LAST + 3 GA is
loaded with ``gain.gain_default`` x 4096 (unless ``gain_freeze`` is high), and F keeps F0. J_LAST
lies in the gap field, so a sector whose preamble is covered by an asperity acquires on the gap
field: the coarse window is the first clean window there, the fit runs on the rest of the gap
field, and the format unit frames the sector on mark B.

Acquisition end
---------------

The acquisition ends in clock cF, which is e_f + 1 when a coarse window was accepted and
J_LAST + 3 otherwise. Decision-directed updates use only the ``dec`` clocks whose index j
(counted from 0 at the ``dec`` clock with ``dec.tag.start``) is at least jD = (cF - s) + 12, so
the loops never see samples taken before the last acquisition load landed. A sample keeps its
index from ``adc`` to ``dec``. A clock with ``dec.restart`` does not reset the index, because it
continues its sector.

Estimator sub-units
-------------------

The estimator (``crz_loop_acq``) holds the clock index, the coarse-window search and the sector
bookkeeping, and places five sub-units, which it connects by plain ports. Every sub-unit is
also synthesized alone as a layout piece (``crz_loop_acq_<sub-unit>_syn``).

.. list-table::
   :header-rows: 1

   * - Sub-unit
     - Module
     - Contents
   * - window
     - ``crz_loop_acq_window``
     - group and clock sums, window sums with and without the first group, both CORDICs, clock
       flags, the window tests, the turn from the window sums and the applied phase and gain
       codes of each window
   * - reference
     - ``crz_loop_acq_reference``
     - the coarse window's sums, θ1 and scaled vector SK, and the reference stages from ρ(a) to
       ν(a)
   * - fit
     - ``crz_loop_acq_fit``
     - observations, cancellation, running sums, estimates, landing priors, the target and the
       frequency handed over
   * - gain
     - ``crz_loop_acq_gain``
     - window levels, the gain values and their average, and the gain loads
   * - refit
     - ``crz_loop_acq_refit``
     - the clock sums and CORDIC of each clock, the store of clean clocks, the replay, the sums
       of the second pass and its slope

At 4 lanes the average of the gain values is registered in the clock before the gain load, so
the load takes it from a register. The last window that is averaged reaches the sum at least one
clock before the load clock, so the registered average is the one that the load needs. At 8 lanes
the gain code of the coarse window is registered in the clock in which its value is formed, one
clock before the load, and the load takes that register without the sum and the average. The
window level and the ripple term are registered in clock a_w + 6 and the value in clock a_w + 7.
The landing
prior of the next clock is formed for a start (one product for each bank), a coarse find and
neither, and the start, the bank and the coarse find only choose among these products.

The store of the second pass is a register store of 8 or 16 entries of 38 bits, read by the
replay count, so it needs no RAM. Its CORDIC runs four stages behind ``next_data``, and a clean
clock enters the store in clock c + 4, once its flag is known. The search for the last unclean
run takes the clean test of each clock C - 2 clocks later still, so that it reaches clock a1 - C
in the clock of the coarse find and stops there. The bound that MARK_CLEAR and MARK_SPAN give is
registered one clock later, well before the first replayed entry. A bridge clock is taken in clock c + 8, when the
clean tests of clocks c + 1 to c + 3 are known. The slope takes six registered
stages after the sums are complete: the products of the normal equations, N and D, the leading
bit of D, the table look-up, the product with N, and the shift and clamp.

Timeline
--------

The table gives the acquisition with the preamble on ``adc`` from clock s, so a1 = C-1. The
second pass adds each point a few clocks after its samples: a replayed entry in a1 + 10 + i, a
clock c after the coarse window in c + 8 and a fit clock in a + 2, when its flag is known. The
last of them is in the sums by clock e_f + 7, when the slope starts, because a1 <= e_f - 8 in
every sector. The
preamble occupies ``adc`` clocks 0 to 19 at 8 lanes and 0 to 39 at 4 lanes, mark A the next 4 or
8 clocks, the gap field clocks 24 to 43 or 48 to 87 and mark B clocks 44 to 47 or 88 to 95. When
the gate opens 4 clocks early, as in the testbenches, every entry after the start moves 4 clocks
later.

.. list-table::
   :header-rows: 1

   * - Event
     - 8 lanes
     - 4 lanes
   * - Coarse window on ``adc``
     - 0 to 3
     - 0 to 7
   * - Coarse window accepted, its sums registered
     - 5
     - 9
   * - Turn from the coarse sums taken, its codes visible
     - 6, 7 to 10
     - none
   * - Scaled coarse vector SK
     - 8
     - 12
   * - CORDIC result, θ1
     - 9
     - 13
   * - First fit clock a_f, first target
     - 10
     - 14
   * - First moved phase code, last step of half a bit
     - 7, 10 (11 for the rest of a rounded turn)
     - 15, 22
   * - Last clock whose estimate lands in the preamble (a + 6 = end)
     - 13
     - 33
   * - Gain load, new code, its samples on ``adc``
     - 11, 12, 16
     - 28, 29, 33
   * - Last fit clock e_f, frequency load
     - 43, 44
     - 87, 88
   * - Clean clock c in the store, replay of entry i
     - c + 4, 10 + i
     - c + 4, 14 + i
   * - Clocks between the coarse window and the first fit clock taken
     - 10 to 15
     - 14 to 19
   * - Sums of the second pass complete, slope started
     - 50
     - 94
   * - Second-pass frequency load
     - 56
     - 100
   * - First ``dec`` index with decision-directed updates (jD)
     - 56
     - 100

Expected accuracy
-----------------

The figures below are computed for a clock observation whose noise is that of the reference
channel (2T amplitude to noise about 7.5, 0.06 T RMS per group), with every clock accepted and
the small-angle form taken as exact. They were computed with a short script outside the
repository and are not measurements. The lock failure is the probability that the fit misses
the phase of the last preamble clock by more than 0.125 T.

.. list-table::
   :header-rows: 1

   * - Figure
     - 8 lanes
     - 4 lanes
   * - Lock failure, 0 ppm, reference SNR and gain error -6 dB
     - 3.5e-4, 7.5e-4
     - below 5e-5, below 5e-5
   * - Lock failure, 1000 ppm, reference SNR and gain error -6 dB
     - 7.5e-4, 1.8e-3
     - below 5e-5, below 5e-5
   * - Frequency scatter at the end of the preamble (RMS)
     - 320 ppm
     - 250 ppm
   * - Frequency pulled toward F0 at 1000 ppm, end of the preamble
     - 140 ppm
     - 85 ppm
   * - Frequency scatter at the end of the gap field (RMS)
     - 57 ppm
     - 56 ppm

The -6 dB gain error costs 8 % of the noise ratio through the ADC quantization. In
``loop_acquire`` the phase error at the last preamble clock is 0.028 to 0.055 T RMS per point
at 8 lanes and 0.015 to 0.036 T at 4 lanes. At 8 lanes seed 1 misses no lock in 320 sectors
and seed 2 one (-500 ppm, +6 dB, gain 1.2 dB high), and none is missed at 4 lanes. The frequency
error after the gap field is 54 to 98 ppm RMS at 8 lanes and 45 to 90 ppm at 4 lanes, above the
57 ppm computed. The model's
phase sweep (``make acq_phase``) gives 66 to 104 ppm at 8 lanes and 62 to 80 ppm at 4 lanes,
with a mean that follows the folded third harmonic of the coarse window. The sweep over the full
channel is given by ``make acq`` and the slip count by ``make slips``.

Decision-directed loops
-----------------------

Both loops take the ``dec`` stream. For the bit k on lane i of a ``dec`` clock t, with
a(k) = 2 x(k) - 1 and the target G = [g0, g1, g2] of ``cfg.bank[dec.tag.bank].target``:

.. math::

   L(k) = g_0 a(k) + g_1 a(k-1) + g_2 a(k-2)

The decisions x(k-1) to x(k-3) and the sample y(k-1) of lanes before lane 0 come from the last
lanes of the previous ``dec`` clock. The decisions are taken as 0 when that clock was not valid
or clock t carries ``dec.tag.start``, and lane 0 then has no previous sample. In a clock that
carries ``dec.restart`` (:doc:`fdts`, Restart clock), every decision before lane 0 (x(-1) to
x(-3), counted from lane 0) is taken as ``dec.x[0]`` of the same clock, because the decisions
can jump there from the open-start output to the track level. y(k-1) of lane 0 still comes from the previous
clock. ``crz_loop_error_checker`` asserts the rule on the levels of lanes 0 and 1 in every
simulation. The errors are

.. math::

   e_t = \sum_i \left(y(k-1) L(k) - y(k) L(k-1)\right), \qquad
   e_g = \sum_i \left(y(k) L(k) - 16 L(k)^2\right)

where y is ``dec.y``. Lane 0 is left out of e_t when it has no previous sample or that sample
is erased. e_t is positive when the sampling is late, and e_g is positive when the gain is too
high. e_g is 18 bits signed.

The timing error that reaches the loop is e_t, 2 e_t or 3 e_t, chosen by the share of lanes
that carry a level. A lane of clock t is counted when it enters e_t and L(k) or L(k-1) is not 0, and n(t) is
the number of counted lanes. W(t) is the sum of n over the last 16 valid ``dec`` clocks up to and
including t, in which a valid clock before the last ``dec.tag.start`` (counted from t, the start
clock itself included) or before a reset counts as 0. A clock with an erased lane counts like any
other. The loop takes

.. math::

   \begin{cases} \mathrm{clamp}(3 e_t, -2^{17}, 2^{17} - 1) & W(t) < 6 \, \mathrm{LANES} \\
   2 e_t & 6 \, \mathrm{LANES} \le W(t) < 8 \, \mathrm{LANES} \\
   e_t & \text{otherwise} \end{cases}

The result is 18 bits signed, and it is named e_t in the rest of this page.

The raise is needed because the slope of e_t depends on the data. For random data 79 % of the
lanes carry a level, and over a data field that repeats the longest zero run of the modulation
code (k = 16) only 34 %, so the slope falls to about 0.28 of the design value (240 against 850
per T and bit in ``make acq_k_run``). Such a field is tripled, which brings its slope to 0.84 of
the design value. Over random data W stays far above both thresholds, so the loop gain of random
data is unchanged.

The table gives the phase margin and the crossover of the default shifts (kp 1, ki 6) from the
loop gain of "Loop gains" with K_d scaled by the slope factor. A band edge is taken at the slope
per counted lane of random data (1.27 times the design slope per unit of share), which is the
largest seen.

.. list-table::
   :header-rows: 1

   * - Data field
     - Slope factor
     - 8 lanes: margin, crossover
     - 4 lanes: margin, crossover
   * - Random data
     - 1.0
     - 50 degrees, 0.0037 per clock
     - 59 degrees, 0.0019 per clock
   * - Longest k run, tripled
     - 3 x 0.28 = 0.84
     - 54 degrees, 0.0032 per clock
     - 60 degrees, 0.0016 per clock
   * - Just below 3/8 of the lanes, tripled
     - 3 x 0.375 x 1.27 = 1.43
     - 36 degrees, 0.0053 per clock
     - 52 degrees, 0.0027 per clock
   * - Just below 1/2 of the lanes, doubled
     - 2 x 0.5 x 1.27 = 1.27
     - 41 degrees, 0.0048 per clock
     - 55 degrees, 0.0024 per clock

Tripling up to half of the lanes would give a slope factor of 1.9 at the upper band edge and a
margin of 20 degrees at 8 lanes, so the tripling stops at 3/8. With the doubling alone the loop
took most of a sector to pull in the frequency that the fit leaves over a k-run field, and one
4-lane sector in 20 at +1000 ppm reached 3.09 % T RMS (seed 3). With the tripling the worst
sector of ``make acq_k_run`` over seeds 1 to 5 is 2.72 % T RMS (8 lanes, +1000 ppm, seed 4).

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
   FI \leftarrow \mathrm{clamp}(FI - ((e_t \cdot 128) \ggg \max(ki - g, 0)), -2^{23}, 2^{23} - 1)

with kp = ``timing.kp_acq_shift`` or ``kp_trk_shift`` and ki = ``timing.ki_acq_shift`` or
``ki_trk_shift``. The same clock's inc uses the old F. The gear g raises the integral gain at
the start of the data field (see "Integral gear"). The gain loop (unless
``cfg.glb.gain_freeze`` is high in clock u) applies

.. math::

   GA \leftarrow \mathrm{clamp}(GA - ((e_g \cdot 16) \ggg sh), 0, 2^{20} - 1)

with sh = ``gain.acq_shift`` or ``gain.trk_shift``. During a hold the integrators do not
change and the phase keeps advancing by F, so an asperity or a dropout that is flagged never
slips a cycle.

Integral gear
~~~~~~~~~~~~~

Every sector whose fit ends in a frequency load starts its data field with a raised integral
gain, so that the frequency that the fit leaves is pulled in before the phase error leaves the
linear range of the detector. The timing loop keeps a count NG of updates. NG is set to 384 in
the clock of each frequency load (unless the loop is frozen in that clock), drops by 1 in every
clock in which FI takes a decision-directed update, and is set to 0 by a start clock, ``rst_n``
and ``cfg.chan_rst``. The shift of an update applied in clock u is taken from NG as visible in
clock u-1, the clock in which the scaled term is registered:

.. list-table::
   :header-rows: 1

   * - NG in clock u-1
     - g
     - Integral gain
   * - 193 to 384
     - 2
     - 4 times the zone's
   * - 1 to 192
     - 1
     - 2 times the zone's
   * - 0
     - 0
     - the zone's

The proportional term keeps its shift, because a larger K_p leaves no margin within the 27-clock
round trip at 8 lanes (16 degrees with kp 0). The gear applies to the acquire and track shifts
alike. A sector without a coarse window and a frozen-loops retry have no frequency load, so they
keep the zone's shifts. With the defaults the 384 geared updates span about 3,070 bits at 8
lanes and 1,540 at 4 lanes of random data.

Loop gains
~~~~~~~~~~

The timing loop is analysed per clock as a type-2 loop with the decision-directed round trip D
(27 clocks at 8 lanes, 33 at 4 lanes) as a pure delay:

.. math::

   L(z) = z^{-D} \, \frac{K_p + K_i / (1 - z^{-1})}{1 - z^{-1}}, \qquad
   K_p = \frac{8 \, K_d}{2^{kp}}, \quad K_i = \frac{K_d}{2 \cdot 2^{ki}}

K_d is the slope of e_t per phase unit. For a channel equalized to the target [3, 0, -3] with
the gain settled (y close to 16 L) and a band-limited pulse between the samples, each lane
contributes 768 per bit period, so K_d = 768 LANES / 2^20. The read model with the timing held
at fixed offsets gives 755 per bit period and lane in both builds.

.. list-table::
   :header-rows: 1

   * - Shifts (kp, ki)
     - 8 lanes: margin, crossover
     - 4 lanes: margin, crossover
   * - 0, 4
     - 14 degrees, 0.0075 per clock
     - 36 degrees, 0.0038 per clock
   * - 1, 4 (first 192 updates of the integral gear)
     - 35 degrees, 0.0039 per clock
     - 35 degrees, 0.0022 per clock
   * - 1, 5 (next 192 updates of the integral gear)
     - 45 degrees, 0.0038 per clock
     - 50 degrees, 0.0020 per clock
   * - 1, 6 (acquire and track default)
     - 50 degrees, 0.0037 per clock
     - 59 degrees, 0.0019 per clock
   * - 2, 8
     - 67 degrees, 0.0019 per clock
     - 70 degrees, 0.0009 per clock

The crossover is given in cycles per clock. The defaults keep a margin of at least 45 degrees in
both builds, and 35 degrees in the first 192 updates of the integral gear. The closed-loop bandwidth (-3 dB) is 0.0090 per clock at 8 lanes (about 3.8 MHz at
425 MHz) and 0.0037 at 4 lanes. The track shifts equal the acquire shifts, because the slower
pair 2, 8 lets a residual of 294 ppm that the fit leaves in about one sector in 2,000 run to
half a bit once the 100 acquire clocks are over (``make slips``, 8 lanes, +1000 ppm). In the linear model each 100 ppm of frequency left after the fit peaks at 0.039 T of
phase error at 8 lanes and 0.031 T at 4 lanes with the acquire shifts. Taking a quarter bit as
the edge of the detector's linear range, the linear model pulls in about 600 ppm at 8 lanes and
800 ppm at 4 lanes, against the 60 to 90 ppm RMS that the fit leaves.

The read model pulls in less, because its detector is not linear up to a quarter bit. Its slope
falls as the phase error grows, and the decision errors of the reference SNR cut it further, so a
sector slips once the linear-model peak passes about 0.17 T (about 450 ppm at 8 lanes and 550 ppm
at 4 lanes). This was traced on clean sectors of the read model at 0 ppm with an offset
added to the frequency handed over, 8 sectors per offset. The peak follows the linear model up to
400 ppm, and at 500 ppm 7 of 8 sectors at 8 lanes and 1 of 8 at 4 lanes are lost. At 40 dB SNR
the 8-lane edge moves to about 550 ppm, and starting the decision-directed updates at the
frequency load does not move it. A sector handed over 400 ppm off also ends near 3 % T RMS over
the data field (2.4 % mean, 3.0 % worst at 8 lanes), so the jitter target is reached before the
slip. The noise jitter is not computed
here, because the detector noise depends on the equalized noise. It is measured over the data
field by ``make acq``, and cycle slips are counted by ``make slips``.

Latency
-------

.. list-table::
   :header-rows: 1

   * - Path
     - Clocks
   * - ``adc`` clock a to the first sample whose code uses its fit observation
     - 6
   * - ``adc`` samples of window end a_w to CORDIC result
     - 6
   * - Code visible to its samples on ``adc``
     - 4
   * - ``adc`` to ``dec`` (front end, equalizer, FDTS)
     - 17 at 8 lanes, 23 at 4 lanes
   * - ``dec`` clock t to the update (registers change at the end of t+5)
     - 5
   * - Decision-directed round trip, code to code
     - 27 at 8 lanes, 33 at 4 lanes

The fit pipeline of ``adc`` clock a has these stages: the expected offset ρ(a) and the gain
difference d(a) (clock a-4), the table look-ups and C_r, S_r (a-3), the reference vector (a-2),
the clock sums, ν(a) and every rejection test of the clock from ``next_data`` (a-1), the sums and the estimate (a), and the phase
advance (a+1). The window pipeline has these stages after the group registers of clock a: clock
sums (a+1), window sums and their negations (a+2), four CORDIC stages of two iterations each (a+3
to a+6). The sums without the first group are registered with the window sums and pass a
second CORDIC that keeps x and y alone, so L_1 is ready in the same clock as L(M1). The
decision-directed pipeline has the levels L (t+1), the products (t+2), the lane differences and
pair sums (t+3), the lane sums (t+4) and the shifted terms (t+5). The lane count n(t) is
registered in t+2 and the tests of W(t) in t+3, so the factor is applied with the lane sums.

Reset
-----

``rst_n`` low or ``cfg.chan_rst`` high sets FI, R, U and NG to 0, GA to 128 x 4,096, H to 128,
the mode to acquire, ``sector_frozen`` to 0 and the start counts to 0, and abandons any acquisition. The
history of the previous ``dec`` clock, the lane counts of W and every pipeline valid bit are
cleared. The two registers that delay ``next_bank`` and ``next_retry`` in ``crz_core`` are
set to bank 0 and RETRY_NORMAL by ``rst_n`` alone, which is what the zone state holds after a
reset, because a channel reset does not change the zone state.

``rst_n`` low sets P to 0. In a clock in which ``cfg.chan_rst`` is high and ``rst_n`` is high, P
instead moves toward 0 by the shorter way, whatever the freezes:

.. math::

   P \leftarrow (P - \mathrm{clamp}(\mathrm{wrap20}(P), -\mathrm{STEP}, \mathrm{STEP})) \bmod 2^{20}

P = 2^19 (half a bit period) therefore moves up. A phase code of 1 to 63 steps down and one of 64
to 127 steps up by PHASE_STEP_MAX codes per clock, and a code within PHASE_STEP_MAX codes of 0
goes to 0. P is 0 after at most 4 such clocks at 8 lanes and 8 at 4 lanes, well inside the 16
clocks of a soft reset, and it stays 0 to the end of the reset.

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
   * - ``sample_valid``
     - gain
     - in
     - ``adc.valid``
   * - ``next_bank``, ``next_retry``
     - gain
     - in
     - bank and retry mode that a read gate would take, two clocks late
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
     - starting gain code of a sector, also loaded when a sector has no coarse window
   * - ``gain.acq_shift``, ``gain.trk_shift``
     - 4
     - 4, 8
     - gain update shifts
   * - ``gain.acq_level``
     - 13
     - 3822
     - expected preamble level for the zero-gain start
   * - ``gain.acq_ripple``
     - 3
     - 2
     - level ripple against the sampling phase, in gain codes
   * - ``timing.freq_default``
     - 20, signed
     - 0
     - frequency loaded at the sector start
   * - ``timing.kp_acq_shift``, ``ki_acq_shift``
     - 4
     - 1, 6
     - acquire shifts
   * - ``timing.kp_trk_shift``, ``ki_trk_shift``
     - 4
     - 1, 6
     - track shifts

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
     - Result
   * - ``dv/unit/loop_random_8``, ``loop_random_4``
     - About 45 sectors per seed with random zones, 2T preambles of random amplitude (one
       sector in four past the ADC rail), phase and drift or none at all, starting inside a
       clock in one sector in three, one early preamble group faded to 0.4 in one 8-lane sector
       in four, one group of the second clock of the first acceptable window lifted by the
       preamble amplitude in one preamble in four, 48 bits of one preamble in four dropped to
       zero from one of the last 3 bits of its first acceptable window with the flags raised from the 25th low sample, gap fields in
       half of them (the gap field of one 8-lane sector in four turned by half a period), random data, or in one sector in three long runs
       read through a target of the form [g, 0, -g] so that the timing error is doubled or
       tripled in part of the sector, next-gate banks and retry modes announced 0 to 10 clocks
       before the start, flag bursts, a decision stream that overlaps the next sector's start,
       a restart clock in every sector (``dec`` clock 48 to 123 at 8 lanes and 92 to 167 at 4
       lanes), erasure bursts, sync pulses, timing and gain freezes, RETRY_FROZEN sectors and
       channel resets with the phase walked home (at least one full step per seed). ``gain_code``, ``phase_code`` and ``freq`` are
       compared every clock with a testbench reference.
     - passed, seeds 1 to 3 in both builds (every coarse window, fit clock, rejection,
       cancelled flag, gain load and frequency load of the page is reached, and each seed has
       clipped coarse windows). Each 8-lane seed keeps out windows by a weak group of the first
       clock alone (1 to 8 per seed) and takes coarse windows with a weak group in a later
       clock (1 to 6). Every seed has 117 to 343 doubled and 37 to 157 tripled timing updates
       (at least 20 of each are required), 68 to 82 returns of the gain code to a zone default
       and 2 to 6 to the held code (at least 5 and 1), and 30 to 36 coarse gain values read
       without the first group (at least 5). The sign test keeps out 47 to 107 windows and the
       direction test 42 to 191 fit clocks per seed (at least 10 of each), and every 4-lane seed
       keeps 1 to 5 windows out of the coarse search by the sign test alone (at least 1). The
       shape test alone keeps out 80 to 198 windows per seed (at least 10), 1 to 19 of them
       coarse candidates or gain windows (at least 1), and every seed takes 1 to 7 coarse
       windows with one group out of shape between the end clocks (at least 1). The clean test
       of a late coarse window keeps out 2 to 8 candidates per seed, with no minimum required,
       and each 8-lane seed takes 1 to 3 late coarse windows with an inner clock that fails the
       clock test (at least 1). Each 8-lane seed turns the phase from the coarse sums in 24 to
       27 sectors (at least 10). Each seed has 1,072 to 2,134 timing updates with a raised
       integral gain (at least 200). For the second pass each seed stores 247 to 677 clean
       clocks, replays 10 to 31 of them, takes 128 to 182 clocks after the coarse window and
       makes 27 to 34 second-pass loads (at least 1, 10 and 3 are required). Near an unclean run
       each seed keeps 5 to 19 stored clocks and 14 to 41 clocks after the coarse window out of
       the second pass (at least 1 of each). In every seed 27 to
       32 of the 42 to 49 restart clocks are taken into an update (at least 1).
   * - ``dv/unit/loop_acquire_8``, ``loop_acquire_4``
     - The estimator and both loops against a sampled 2T pattern whose sampling instant and
       gain follow the codes with the AFE latency, with 1.23 LSB of noise (the reference SNR).
       Offsets of -1000 to +1000 ppm and gain errors of -6, 0 and +6 dB, 20 sectors per point
       with random initial phase, the preamble from the start clock and the pattern also in the
       gap field, and the gate opening 4 clocks before the preamble. Every sector is judged by
       the lock criterion at the last preamble clock (at most 2 misses in 320 sectors), the
       points by the RMS phase error there (0.06 T), the gain error (0.5 dB mean, 1 dB RMS) and
       the frequency error after the frequency load (60 ppm mean, 150 ppm RMS), and the codes
       must move at the clocks of the timeline. Four sectors each at 0 ppm and 0 dB have the
       preamble dropped to zero for 128 bits from bit 29, 30, 40 or 48, with the flags raised
       from the 25th low sample. Their coarse window, found from the first fit clock (a1 + 7),
       must hold no dropout sample, and after an onset past the first window the gain must end
       the preamble within 1 dB. Eight sectors at 0 ppm, four at +6 dB and four at -6 dB, have
       the first group of each of their first 2 preamble clocks (8 lanes) or first 4 clocks (4
       lanes) lifted by the preamble amplitude, so that the coarse window comes that many clocks
       late. The window must end where the lifted groups put it, and the gain must end the
       preamble within 1 dB.
     - passed, seeds 1 and 2 at 4 lanes and seed 2 at 8 lanes. Seed 1 at 8 lanes fails the
       dropout check: one sector with the dropout from preamble bit 30 takes its coarse window
       on bits 0 to 31, whose last group holds two dropout samples and still keeps the 2T shape
       in the noise (about one such group in 70 passes the shape test, computed outside the
       repository for the bench's amplitude and noise)

Checks
------

The bound checker ``crz_loops_checker`` asserts that the phase code never moves by more than
PHASE_STEP_MAX codes in one clock (the wrap from 127 to 0 counts as one code), in a soft reset
as in any other clock. Only ``rst_n`` low excuses a step, in its clocks and the clock after them.
It also asserts that F stays in
-2^15..2^15-1, and that FI and GA keep their values through the update clock of a hold or an
invalid ``dec`` clock, unless a start or an acquisition load falls in that clock. Bound to the
second pass, it asserts that the value and moment sums, the product of the determinant and the
slope product fit their widths when they are formed at 64 bits, and that the registered
determinant and numerator equal their 64-bit values.

Known limits
------------

The folded third harmonic of the 2T preamble is taken out of the window level only (see "Zone
gain values"). It still moves the coarse angle by up to 0.015 T (0.0150 sin(2 pi tau) on the
reference channel, ``make acq_phase``). Clocks taken before the coarse correction lands carry it
and later clocks do not, so the fit is tilted. The coarse window also holds the first preamble bits, whose waveform lacks
the transitions before them, and the model measures a mean phase error of about 0.008 T from
that besides the fold.

A preamble read more than about 6 dB above its level clips further than the rail values
assume, so its coarse window reads low and the gain load lands high. Every sector starts at its
zone's gain code, so this takes a gain error beyond the required range or a zone whose
``acq_level`` puts the preamble well above 17 steps.

A window with a rail sample is read without the ripple term, so it keeps the low reading of its
clipped peaks. At +6 dB the samples reach the rails mostly when the sampling lies near half a
bit from the bit centres, and there the gain load lands high by what the rail values leave of
the clipping. The gain errors of the model's gain swing sweep (``make acq_swing_model``) are
given in :doc:`../results` (Gain swing between sectors).

At 8 lanes the gain load is the value of the coarse window alone, so the gain error at the end of
the preamble spreads wider than at 4 lanes. The model's gain step sweep (``make acq_steps``)
gives it in :doc:`../results` (Gain steps between sectors).

At 8 lanes the turn from the coarse sums and the first fit target complete a half-bit start by
clock a1 + 8, and the drift since the window centre is corrected by the fit alone. The lock
samples of a preamble whose coarse window is its first full window lie in clocks a1 + 15 and
a1 + 16, so their phase comes from the estimates of clocks a1 + 9 and a1 + 10, after three or
four fit clocks. Such a short fit, carried forward by six clocks, leaves the noise of a few clock
observations on the lock samples and pulls the drift toward F0. Some sectors on the reference
channel and the loaded Lorentzian therefore miss phase lock at the +-1000 ppm corners, most of
them near half a bit, and they are counted in :doc:`../results` (Gain corners at fixed sampling
phases). A coarse window that comes late leaves fewer fit clocks before the lock samples.

A coarse window that comes more than 2 clocks late at 8 lanes, or more than 4 clocks late at 4
lanes, still loads its gain after the first lock samples. At 8 lanes each group of the first
clock of the coarse window must hold 5/8 of the mean group energy, and every group of both end
clocks must keep the 2T shape. A first-clock group that reads low or loses the shape in the
noise moves the coarse window, the gain load and the fit one clock later. A preamble read 12 dB
low is the most exposed. At 4 lanes a preamble read 6 dB high can clip its first full group after
the gate out of the 2T shape, which also moves the coarse window one clock later.

When a defect leaves no clean window in the preamble, the second pass has only the few clean
preamble clocks on either side of the defect (32 bits in all, less the erased track and the edges)
for the span of its line. Each clock's angle scatters by about 0.05 T at the reference SNR, so the
frequency handed over still scatters by about 150 ppm RMS at 8 lanes over such sectors (60
sectors of the read model with a dropout from preamble bits 0 to 31, 367 ppm at worst), and a
sector that is handed over more than about 350 ppm off can end over 3 % T RMS. The points that
``make acq_defect_model`` misses are given in :doc:`../results`.

The second pass keeps a clean clock that holds the last samples of a defect or of the erased
track before the preamble, and the clean clock just before a defect. Such a clock reads slightly
off, but it is often the only clean clock on its side of the defect, and the span that the line
would lose without it costs more than its error. The first fit takes every clock of mark A and
of its tail that passes its own tests, in every sector, and these clocks reach the second pass as
fit clocks.

A defect that starts inside the first six bits of mark A and runs on into the gap field gives an
unclean run longer than MARK_SPAN that starts inside the mark, so the clean clock before it, which
holds the first bits of the mark, is replayed. The preamble defects that the sweeps read start on
preamble bits 0 to 159 and never give such a run.

The fit cannot pull back a coarse angle that is wrong by more than about 3/8 bit. Every
later clock then fails the test of ``|ν|`` or the direction test and takes its predicted value, so
the fit keeps the phase of the coarse window and the sector is lost. A clean coarse window at
the reference SNR stays inside this limit. A step of nearly half a bit in the sampling phase
within the coarse window can exceed it. The loops never drive such a step, because the phase
advances by F alone from the start clock to the first fit target.
