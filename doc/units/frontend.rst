Front end
=========

The front end (``crz_frontend``) conditions the ADC samples before the equalizer. It removes the
DC offset and baseline wander with a decision-directed loop, corrects MR asymmetry with a
quadratic term, and marks the samples hit by a thermal asperity or a dropout as erased. The
data path is delayed by the detection latency, so each erasure bit arrives together with its
own sample. The unit handles LANES samples per clock and never stalls.

In this page w(k) is the ADC sample of bit k (signed 6 bits), taken as 0 when its clock has
``adc.valid`` low. Parameters come from ``cfg.bank[b].fe``, where b is the bank in the tag of
the clock in which the sample enters. The bank does not change inside a sector.

Conditioning
------------

Each sample is converted to front-end units, a quarter of an ADC step (FE_FRAC = 2), and the
offset estimate is subtracted:

.. math::

   u(k) = 4\,w(k) - D(n)

where D(n) is the ``dc_offset`` output during the clock n in which w(k) enters. The asymmetry
correction then gives the output sample

.. math::

   q(k) = \mathrm{asym\_coef} \cdot u(k)^2, \qquad
   f(k) = \mathrm{sat}_{8}\left(u(k) - \left\lfloor \frac{q(k) + 8192}{16384} \right\rfloor\right)

with sat8 clamping to -128..127. u is 10 bits signed and q at most 25 bits signed, and nothing
saturates before the final clamp. With ``asym_coef`` = c, a sample at the ADC full scale
(u = 128) is reduced by c/128 of its value, and a negative sample of the same size is made
larger by the same amount. Zero disables the correction.

Thermal asperities
------------------

A thermal asperity shows as a jump of the baseline. The detector sums the last eight samples:

.. math::

   S(k) = \left\lfloor \frac{1}{2} \sum_{j=0}^{7} w(k-j) \right\rfloor, \qquad
   T(k) = \mathrm{valid}(k) \wedge |S(k)| > \mathrm{ta\_threshold}

S lies in -128..124, so a threshold of 128 or more disables the detector.

Dropouts
--------

A dropout shows as a low envelope. A sample is low when it is valid and
``|w(k)|`` < ``dropout_threshold``. The dropout hit D(k) is set when the samples k-L to k are all
low, with L = ``dropout_length``, so a hit needs a run of L+1 low samples. A threshold of 0
disables the detector. Choose L above the longest run without transitions in the written
stream, because such a run also reads back as low samples.

Erasure flags
-------------

Each hit is widened to cover the samples that produced it, plus a guard band of
G = min(``guard_bits``, 16) bits on each side:

.. math::

   E_{ta}(m) = \bigvee_{k=m-G}^{m+7+G} T(k), \qquad
   E_{do}(m) = \bigvee_{k=m-G}^{m+L+G} D(k)

G and L are those of bit m's own clock. The erasure bit of the output sample is

.. math::

   \mathrm{fe.erase}(m) = \mathrm{valid}(m) \wedge
   (\mathrm{adc.erase}(m) \vee E_{ta}(m) \vee E_{do}(m))

The guard band should cover the equalizer span (three precursor and six postcursor taps) and
the two-bit recovery of the FDTS feedback. Because hits are only found on valid samples and the
read gate is low for at least 8 clocks between sectors, a flag never reaches into the previous
sector.

``ta_flag`` is high in every clock in which some lane of ``fe`` carries E_ta. ``events`` pulses
``ta_event`` for one clock when E_ta rises on some lane of ``fe`` (the flag of the previous bit
being 0, lane 0 looking at the last lane of the previous clock), and ``dropout_event`` in the
same way for E_do. The other event bits are 0.

Offset loop
-----------

The offset estimate is driven by the decision-directed error of the ``dec`` stream. For each
lane of a ``dec`` clock t, with a(k) = 2 x(k) - 1 from ``dec.x``:

.. math::

   e_i = y_i - 16\,(g_0 a(k) + g_1 a(k-1) + g_2 a(k-2))

where y_i is ``dec.y[i]``, G = [g0, g1, g2] is the target of the bank in ``dec.tag``, and lane
0 takes a(k-1) and a(k-2) from lanes LANES-1 and LANES-2 of the previous ``dec`` clock (0 when
that clock was not valid or reset was applied in it). A lane contributes e_i when ``dec.valid``
is high and ``dec.erase[i]`` is low, and 0 otherwise. Lanes 0 and 1 of the clock that carries
``dec.tag.start`` also contribute 0, because their levels would take in NRZ bits from before the
gate, whose values depend on the read polarity and the track ahead. In a clock that carries
``dec.restart`` (:doc:`fdts`, Restart clock), lanes 0 and 1 take a(k-1) and a(k-2) from
``dec.x[0]`` of the same clock instead of the previous clock, because the decisions can jump
there from the open-start output to the track level. Let E
be the sum over the lanes and sigma the sign (-1, 0 or +1) of the sum of the ten factory taps
``cfg.bank[b].eq.taps``, which gives the direction in which an offset appears at the equalizer
output. The loop integrates in a 28-bit signed accumulator A with 20 fraction bits:

.. math::

   A \leftarrow \mathrm{sat}_{28}\left(A + \sigma E \cdot 2^{17 - \mathrm{dc\_shift}}\right)

where sat28 clamps to -2^27..2^27-1. The update of clock t is skipped (A holds) when
``dec.valid`` is low, when ``cfg.glb.dc_freeze`` is high or when ``dec.tag.retry`` is
RETRY_FROZEN. Erased lanes add nothing, so the loop holds through a flagged defect.
``dc_offset`` is D = floor(A / 2^20), a signed 8-bit value in front-end units.

The ``dec`` clock t changes ``dc_offset`` from clock t+3 on. The control inputs (dc_freeze and
the bank fields) are taken in clock t. Reset (``rst_n`` low or ``cfg.chan_rst`` high) clears A.

Latency
-------

A sample leaves the unit exactly FE_LAT clocks after it enters, with

.. math::

   \mathrm{FE\_LAT} = 3 + \left\lfloor \frac{\mathrm{LANES} + 46}{\mathrm{LANES}} \right\rfloor

which is 9 clocks in the 8-lane build and 15 clocks in the 4-lane build. The delay lets the
widened flags look 47 bits ahead (L = 31 and G = 16). ``fe.valid``, ``fe.tag`` and
``fe.erase`` travel with their samples, and ``ta_flag`` and ``events`` belong to the clock on
``fe``. ``fe.data`` is only defined when ``fe.valid`` is high.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``cfg``
     - in
     - ``bank[b].fe``, ``bank[b].target``, ``bank[b].eq.taps``, ``glb.dc_freeze``,
       ``chan_rst``
   * - ``adc``
     - in
     - ADC samples, ADC_W bits, qualified by the read gate
   * - ``dec``
     - in
     - decisions and samples for the offset loop
   * - ``fe``
     - out
     - conditioned samples, FE_W bits, with erasure bits and tag
   * - ``ta_flag``
     - out
     - thermal-asperity flag to the AFE
   * - ``events``
     - out
     - ``ta_event`` and ``dropout_event`` pulses
   * - ``dc_offset``
     - out
     - offset estimate D, for loop-state readback
   * - ``acq_flag``
     - out
     - per-lane flag for the acquisition estimator: the raw asperity or dropout hit of a sample
       or its input erasure bit, before widening, two clocks after the sample is on ``adc``
       (see :doc:`loops`)

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``dv/unit/fe_defect_8``, ``fe_defect_4``
     - 30 sectors per seed with random zone parameters (guard bands above 16 included),
       injected asperities (a baseline jump of 20 to 32 steps with a stepwise decay) and
       dropouts (20 to 148 bits at one eighth of the amplitude), full-scale sectors, ADC
       erasure bits, a random decision stream with freezes, frozen retries and a restart clock
       in every 16 clocks, and a channel reset in mid-sector. ``fe.data``, ``fe.erase``,
       ``fe.valid``, ``fe.tag``, ``ta_flag``, ``events`` and ``dc_offset`` are compared every
       clock with a testbench reference
       written from this page, and the first sample of every injected asperity must be
       flagged.
