Known issues
============

This list holds every feature that is not built, every test that fails and every target that has
not been met or measured, each with its reason. A failing test stays in the suite and is named in
``dv/known_failures.txt``, so that it is reported without failing CI.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason and effect
   * - Closed-loop gain control
     - The zero-forcing AGC with acquire and track gains is not built. The gain code takes the
       zone's default at each read sector and holds. ``acq`` events and the ``gain_freeze`` control
       have no effect.
   * - Closed-loop timing recovery
     - The decision-directed phase detector, the second-order loop, the zero-phase and zero-gain
       start and the frequency measurement are not built. The phase code is held, so a frequency
       offset is not tracked. The phase-step limit is asserted but never exercised by a moving
       code.
   * - Equalizer adaptation
     - LMS adaptation is not built. The taps are the zone's factory taps, loaded at each sector
       start, and ``eq_adapt`` has no effect.
   * - Overlap of decoder load and write-out with iterations
     - The decoder takes one job at a time. Loading (154 clocks) and write-out (159 clocks) add
       about 353 clocks per job.

Failing or incomplete checks
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Reason
   * - ``dv/top/rd_erasure_burst_8``
     - Fails (listed). The sector manager now zeroes the channel and a-priori LLRs inside the
       widened erasure ranges, as the sector manager page specifies, but the reference model
       does not yet. The burst sector decodes in both with the same iterations, and its
       ``corrected_bits`` differs (166 in the design, 160 in the model). The model is to follow
       the specification.
   * - Read-data stall at 4 lanes
     - ``dv/top/rd_overrun_8`` passes under the stall rule of the sector manager. No 4-lane
       variant exists yet.
   * - Re-decode and erasure pointers at the top level
     - Both are checked only by the sector manager unit tests. No top-level test re-decodes a
       sector or compares a sector with and without its erasure ranges.
   * - FDTS proof, tasks ``planes0`` to ``planes3`` and ``pipeline``
     - The solvers did not finish in 20 to 30 minutes, so ``make formal`` runs only the
       ``thresholds``, ``vote`` and ``cover`` tasks (``dv/formal/fdts/tasks``). The plane step is
       covered by the ``fdts_planes`` simulation sweep over all 4,096 targets and by the brute-force
       decision assertion in ``crz_fdts_checker`` in every simulation.
   * - Planted fault M20 survives
     - Changing the mark B distance sum from an add to a subtract is not caught by the format
       tests, which never frame a sector on mark B alone at the distance limit. It is listed in
       ``dv/mutants/known_survivors.tsv``. Row M25 is waived as equivalent.
   * - ``wr_errors`` at 4 lanes
     - Only the 8-lane variant exists.
   * - RAM address-range checkers
     - Written but not bound into the wrappers.
   * - Replay at the top level
     - No end-to-end run needed a second detector pass, so the replay path is checked only by the
       unit tests of the sector manager and the soft detector.

Design limits
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Limit
     - Detail
   * - Second pass in the 8-lane worst case
     - With every sector failing its first pass, the 8-lane schedule leaves the second pass about
       2 iterations before the deadline instead of 4, because the replay pass reads samples at
       ``LANES`` per clock. The 4-lane build fits 4 plus 4.
   * - Read statuses owed during a stall
     - The sector manager queues 16 descriptors. A read-data stall during which more than 16
       read gates are owed a status overflows the queue. A checker assertion flags it.
   * - Re-decode under traffic
     - A re-decode runs only while no live sector holds an LLR slot, so under back-to-back
       reads it waits for a gap in the traffic, and every live grant restarts it.
   * - Write status queue
     - The write path holds 4 statuses. If the status port is held off while more than 4 write
       gates finish, a status is lost. A checker assertion flags it, but the design does not
       prevent it.
   * - ``s_axis_wr_tready`` after a soft reset
     - It stays low for up to 19 clocks after the reset ends, while the modulation encoders drain.
   * - ADC-to-decision latency
     - 17 clocks at 8 lanes and 23 at 4 lanes (front end 9 or 15, equalizer 4, FDTS 4), longer than
       the 14-clock round trip that the loop design assumed.

Targets not measured
--------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - Status
   * - Acquisition within the 160-bit preamble at 1000 ppm and 6 dB
     - Not measured, because the closed loops are not built.
   * - Fixed point within 0.5 dB of the floating-point model at a detector BER of 1e-5
     - Not measured. The floating-point model reaches 1e-5 at about 23.3 dB at user density 2.0
       (``dv/unit/chan_float``), but no fixed-point BER sweep has been run.
   * - Timing closure of the full design at 425 MHz
     - ``make synth`` has not been run on the full design. Only ``crz_mod_encoder`` has been laid
       out and checked at both corners. The 8-lane ``crz_fdts`` block reached global routing with
       positive slack, but its detailed routing was stopped twice (once by the system running
       out of memory, once to free memory), so it has no sign-off result.
   * - Line and branch coverage, mutants at 30 rows
     - Coverage is not collected yet. The mutant results are in the README.
