Known issues
============

This list holds every feature that is incomplete, every test that fails and every target that has
not been met or measured, each with its reason. A failing test stays in the suite and is named in
``dv/known_failures.txt``, so that it is reported without failing CI.

Targets missed
--------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - Status and reason
   * - Acquisition within the 160-bit preamble at 1000 ppm and 6 dB
     - Missed. The second attempt raises the phase-step limit to 2 x LANES codes per clock,
       drops acquired frequencies beyond FA, and makes the format unit search both marks from
       its detection onward (:doc:`units/format`). In ``rd_acq_corners_8`` (seed 1, the four
       corners at 0.3 T, run before window B of an undetected sector was widened) no corner
       locks, the phase at the end of the preamble is 0.13 to 0.18 T off, and the design
       decodes 1 of 4 sectors, the others reporting ``SYNC_MISSED`` with no detection at all. The first zero-phase load carries no frequency and lands at
       ``adc`` clocks 21 to 23 at 8 lanes, and the second frequency load is off by up to about
       6,700 units (about 800 ppm) because its windows are only 64 bits apart, so the gap-field
       decisions are still wrong at 1000 ppm. The full sweep (``make acq``) and the 4-lane
       build were not run with this design.
   * - Residual timing jitter under 3 % of T RMS
     - Missed at 8 lanes: 1.16 to 4.67 % in ``rd_acq_corners_8``. Sectors that are framed stay
       between 1.1 and 2.0 %, and the sectors above 3 % are those that never reach track mode
       because they have no sync. Not measured at 4 lanes with this design.
   * - Fixed point within 0.5 dB of the floating-point model at a detector BER of 1e-5
     - Missed: 0.58 dB with the target [3, 0, -3] (floating point 23.09 dB, fixed point 23.67 dB)
       and 0.45 dB with [2, 0, -2], both with the gain and timing loops held
       (``make accuracy``). The 8-bit equalizer output saturates 31 LSB above the outer level of
       [3, 0, -3]. With the loops closed the fixed chain does not reach 1e-5 (``acc_closed``).
   * - Four second-pass iterations in the 8-lane worst case
     - Missed: with every sector failing its first pass, back to back, the second pass gets 3
       iterations (``rd_deadline_8``, listed). The stop time must leave ``STOP_MARGIN`` = 600
       clocks for the decoder to finish a stopped job, and 4 iterations need at most 325. The
       decoder's own stop-to-done bound is 383 clocks while the other job is being written out,
       so the margin cannot be cut that far. The 4-lane build gives 4 and 14.
   * - Timing closure of the full design at 425 MHz
     - Not measured. The flattened synthesis of ``crz_rdc8`` ran out of the machine's 24 GB in
       technology mapping, and the hierarchical run that ``make synth`` now makes ran out of
       memory after technology mapping (17.5 GB, with a test run beside it). No per-unit cell
       count or slack exists yet, and no path has been pipelined from a synthesis result. Only
       ``crz_mod_encoder`` has been laid out and checked at both corners.
   * - Line and branch coverage
     - Not collected yet.
   * - CI time on a 2-core machine
     - ``.ci/run`` took 39 minutes on 8 cores and 222 CPU-minutes, so on 2 cores it would come
       close to its 2-hour limit. The test list and the planted-fault runs have to be cut or
       shared further before CI moves to such a machine.

Features incomplete
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason and effect
   * - Read tests with closed loops
     - The read and end-to-end tests that check the decoding path hold the gain and timing loops
       with ``CONTROL.GAIN_FREEZE`` and ``TIMING_FREEZE`` at 0 ppm (plusarg ``+hold_loops``), as
       they read before the loops were closed. The closed loops are run, with nonzero frequency
       offsets and gain errors, by ``rd_acq_corners_8``,
       ``rd_acq_corners_4``, ``rd_k_run_8``, ``rd_k_run_4``, ``rd_defect_timing_8``,
       ``rd_asperity_preamble_8`` and ``rd_frozen_retry_8``, which all fail for the reasons above
       and are listed. ``e2e_back_to_back_4``, ``rd_live_8`` and ``rd_live_4`` run closed loops
       and pass.
   * - Third acquisition measurement
     - The frequency register is refined by a third window on the 2T gap between the sync marks,
       because two windows 64 bits apart left about 500 ppm of error, which the decision-directed
       loop could not pull in without slipping.
   * - Equalizer adaptation targets
     - LMS adaptation is built and matches the model every clock. In ``rd_lms_converge_8`` and
       ``rd_lms_converge_4`` the mean squared error converges, but the detector errors of the one
       adapted sector exceed those of the detuned taps (150 against 134, and 146 against 88), so
       both fail. The long runs with every loop closed (``lms_long_run_8``, ``lms_long_run_4``)
       drift in phase and gain because of the acquisition misses above.
   * - LMS constraint and the factory taps
     - The adaptation holds tap 3 and ties taps 2 and 4, but the testbench's factory design puts
       the main cursor of [3, 0, -3] on tap 4, so tap 4 adapts and gain is not held against the
       AGC in that zone set-up.
   * - Re-decode and retry tests at 4 lanes
     - ``rd_redecode_8``, ``rd_retry_modes_8`` and ``rd_retry_extended_8`` exist at 8 lanes
       only. No top-level test has two consecutive uncorrectable sectors.
   * - Second global iteration at 8 lanes with the reset caps
     - With a first-pass cap of 8, a failing 8-lane first pass never leaves time for the replay,
       so no second global iteration runs unless software sets the first-pass cap to 4 or less
       (``rd_replay_8`` sets 4 and 4).
   * - FDTS proof
     - The whole decision (planes, vote and pipeline) is proved against the brute-force
       reference only for 3-bit samples at the targets [3, 0, -3] and [2, 1, -3] with the bank
       held (``dv/formal/fdts``), because runs with free taps did not finish in 20 minutes. The
       simulation sweep ``fdts_planes`` and the bound checker cover the full widths.

Failing or unexplained checks
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Reason
   * - ``ctl_soft_reset_busy_8``, seed 1
     - The second track sector read after the soft reset reports ``SYNC_MISSED`` in the design
       and in the read model alike, from the same samples. The sector was written before the
       reset. The test compares each sector with the model, and the cause is not found.
   * - ``rd_erasure_burst_4``
     - Fails (listed). The sector with the 128-bit burst reports ``SYNC_MISSED`` in the design and
       the read model alike, although the burst lies 5,000 bits into its data field. The cause
       is not found. The 8-lane test decodes the burst sector.
   * - ``rd_hard_reset_8``
     - Fails (listed). With the gate timing that follows the sampling instants, the reset lands
       while the third sector's read packet is being sent, and the test counts the partial
       packet as a third packet where it expects two. Statuses and data match the model.
   * - Planted faults M07 and M31 survive
     - M07 keeps an LLR slot busy when a captured sector's record carries no data after its
       slot has filled, and M31 widens the re-decode cancel condition in the erase pass. No test
       reaches either case yet. Both are listed in ``dv/mutants/known_survivors.tsv`` with the
       test they need. Row M25 is waived as equivalent.
   * - ``fmt_mark_b_8``, ``fmt_mark_b_4``, seed 1
     - Fail (listed). With 6 differences allowed and 24 bits needed, a sector with mark A
       spoiled by 7 flips is framed at 381 instead of mark B at 383, because window A now
       searches both marks from the detection to bit 415 + late. The design and the testbench
       reference agree. The default limit of 4 differences is not affected in these tests.
   * - ``rd_asperity_preamble_8``
     - Fails (listed). The gain code is left 4.0 dB low, so no zero-gain load took place, and
       the sector reports ``SYNC_MISSED``. Whether the flags covered every window up to J_LAST
       or the windows failed the preamble test was not probed. A first measurement taken in the
       gap field when the preamble is flagged is not specified yet.
   * - Sync misses at 23 and 24 dB
     - The format model frames about one sector in 100 to 400 away from its written position at
       the default zone sync parameters, mostly with both marks missed (seen in the accuracy
       harness).

Design limits
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Limit
     - Detail
   * - Read statuses owed during a stall
     - The sector manager queues 16 descriptors. A read-data stall during which more than 16
       read gates are owed a status overflows the queue. A checker assertion flags it.
   * - Re-decode under traffic
     - A re-decode runs only while no live sector holds an LLR slot, so under back-to-back
       reads it waits for a gap in the traffic, and every live grant restarts it.
   * - Write status queue
     - The write path holds 4 statuses. A status that finds the queue full is dropped, and the
       drop is reported by ``IRQ_STATUS.WR_STATUS_LOST`` and counted in
       ``STAT_WR_STATUS_LOST`` (:doc:`units/write_path`).
   * - ``s_axis_wr_tready`` after a soft reset
     - It stays low for up to 19 clocks after the reset ends, while the modulation encoders drain.
   * - Decision loop round trip
     - 27 clocks at 8 lanes and 33 at 4 lanes, so acquisition is feed-forward from samples taken
       ahead of the front end (:doc:`units/loops`).
