Equalizer
=========

The equalizer (``crz_equalizer``) shapes the front-end samples to the zone's partial-response
target. It runs LANES copies of one 10-tap FIR filter, all with the same tap set, and produces
one equalized sample per lane per clock. The taps are loaded from the zone table at the start
of every sector and are then frozen for the rest of the sector.

Filter
------

The taps t0 to t9 are signed 10-bit numbers with 7 fraction bits (a tap of 128 is a gain of
1). The main tap is t3. The output for bit m is

.. math::

   y(m) = \mathrm{sat}_{8}\left(\left\lfloor \frac{\sum_{j=0}^{9} t_j \, f(m+3-j) + 64}{128}
   \right\rfloor\right)

where f(k) is the front-end sample of bit k (signed 8 bits with 2 fraction bits, used as an
integer) and sat8 clamps to -128..127. Rounding is therefore half up, and the sum is exact
before it (20 bits signed at most). Tap t0 multiplies the newest sample, so t0..t2 are the
precursor taps and t4..t9 the postcursor taps. The output is on the scale of the detectors,
where the noiseless level of bit m is 16 (g0 a(m) + g1 a(m-1) + g2 a(m-2)).

The samples of a clock with ``fe.valid`` low are taken as 0, so the filter sees zeros before
the first and after the last sample of a sector.

Taps
----

The tap register holds t0..t9 in the layout of ``crz_eq_param_t.taps`` (tj is bits
10j+9..10j). It is cleared by reset. In every clock with ``fe.valid`` and ``fe.tag.start``
high, it is loaded with ``cfg.bank[fe.tag.bank].eq.taps``, and the samples of that clock are
already filtered with the new taps. Each sample is multiplied by the taps in force in the clock
in which it enters.

The ``taps`` output shows the tap register. LMS adaptation is not built, so the taps stay at
the factory values for the whole sector and ``cfg.glb.eq_adapt`` has no effect. The ``dec``
port is connected but unused.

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

The pipeline has four stages: the products of each arriving sample with all ten taps, a wait
for the next clock's samples, two partial sums of five products each, and the final sum with
rounding and saturation.

Reset
-----

``rst_n`` low or ``cfg.chan_rst`` high clears the tap register and the valid bits of the
pipeline.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``cfg``
     - in
     - ``bank[fe.tag.bank].eq.taps``, ``chan_rst``
   * - ``fe``
     - in
     - front-end samples, FE_W bits
   * - ``dec``
     - in
     - decisions (reserved for LMS adaptation)
   * - ``eq``
     - out
     - equalized samples, EQ_W bits
   * - ``taps``
     - out
     - current tap register, for loop-state readback

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``dv/unit/eq_fir_8``, ``eq_fir_4``
     - 40 sectors per seed, each with new factory taps in one of the banks (a quarter of them
       random over the whole tap range with full-scale samples, so the output saturates),
       random erasure bits and a channel reset in mid-sector. Every output sample, the erasure
       bits, the tags, the latency and the ``taps`` output after the sector start are compared
       with a testbench filter written from this page.
