Gain and timing loops
=====================

The gain loop (``crz_gain_loop``) drives the VGA gain code and the timing loop
(``crz_timing_loop``) drives the phase-interpolator code of the AFE. Both take the FDTS
decisions with their aligned samples (``dec``) and the acquisition events of the format unit
(``acq``). The AFE applies a new code to the samples that it delivers two clocks later.

In this release both loops run at their boundaries only. The codes come from the stored loop
state, which is loaded with the zone defaults at the start of each sector and then held. The
closed loops (zero-forcing AGC, the Mueller-Muller phase detector, the second-order loop filter
and the feed-forward acquisition on the preamble) are not built, so ``acq``,
``cfg.glb.gain_freeze`` and ``cfg.glb.timing_freeze`` have no effect yet and the codes never
change inside a sector.

Gain loop
---------

The gain code is an 8-bit register. Reset (``rst_n`` low or ``cfg.chan_rst`` high) sets it to
GAIN_CODE_NOMINAL (128). In a clock with ``dec.valid`` and ``dec.tag.start`` high, the register
is loaded with ``cfg.bank[dec.tag.bank].gain.gain_default``, unless ``dec.tag.retry`` is
RETRY_FROZEN, and ``gain_code`` shows the new value from the next clock on. In every other clock
it holds.

Timing loop
-----------

The loop state is the 7-bit phase code and the 20-bit signed frequency register. Reset sets the
phase code to 0 and the frequency register to 0. In a clock with ``dec.valid`` and
``dec.tag.start`` high, the frequency register is loaded with
``cfg.bank[dec.tag.bank].timing.freq_default``, unless ``dec.tag.retry`` is RETRY_FROZEN. The
phase code holds in every clock, so the phase-step limit of PHASE_STEP_MAX codes per clock is
met trivially. ``phase_code`` and ``freq`` show the registers.

Retry mode
----------

With RETRY_FROZEN in the tag, neither register is loaded at the sector start, so the sector is
read with the codes left by the previous sector.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Unit
     - Direction
     - Use
   * - ``cfg``
     - both
     - in
     - ``bank[dec.tag.bank].gain``, ``bank[dec.tag.bank].timing``, ``chan_rst``
   * - ``dec``
     - both
     - in
     - decisions, samples, erasure bits and tag
   * - ``acq``
     - both
     - in
     - preamble and sync events (unused)
   * - ``gain_code``
     - gain
     - out
     - VGA code, 0.1 dB per step, dB-linear
   * - ``phase_code``
     - timing
     - out
     - phase code, 128 steps per bit period, wraps
   * - ``freq``
     - timing
     - out
     - frequency register, for loop-state readback

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``dv/unit/loop_defaults_8``, ``loop_defaults_4``
     - 3,000 clocks per seed of short sectors with random banks, defaults that change between
       sectors, random retry modes (a quarter frozen), random ``acq`` events and channel
       resets. ``gain_code``, ``phase_code`` and ``freq`` are compared with the rules above
       every clock.

The bound checker ``crz_loops_checker`` asserts that the phase code never moves by more than
PHASE_STEP_MAX codes in one clock, with the wrap from 127 to 0 counted as one code.
