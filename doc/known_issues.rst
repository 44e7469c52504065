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
     - Missed after three designs. The third places the second and third windows 96 and 192 bits
       after the first at 8 lanes and divides by the window distance through constant products
       (:doc:`units/loops`), and the format unit searches mark A behind a preamble detected late
       (:doc:`units/format`). In the 45-point sweep (``make acq``) 27 points lock and 43 sectors
       decode at 8 lanes, with one slip, and 39 lock and 43 decode at 4 lanes, where only the
       rounding changed (second design: 25 and 38 with one slip, 39 and 43). At 8 lanes no
       frequency estimate reaches the samples before the preamble ends, so 1000 ppm leaves about
       0.13 T at its end and only 5 of the 18 points at +-1000 ppm lock. The slip (-500 ppm,
       -6 dB, initial phase 0) comes from both frequency estimates falling outside the accepted
       range, because the window phases near +-0.5 T are off by about 0.05 T. The corner tests
       (``rd_acq_corners_8``, ``rd_acq_corners_4``) decode all 4 sectors in each build but lock 1
       of 4.
   * - Residual timing jitter under 3 % of T RMS
     - Missed at 8 lanes: 1.08 to 11.81 % (``make acq``). Every figure above 3 % belongs to a
       sector that did not decode, and every decoded sector stays within 2.38 %. Met at 4 lanes
       (0.98 to 2.06 %).
   * - Fixed point within 0.5 dB of the floating-point model at a detector BER of 1e-5
     - Met with the gain and timing loops held: 0.32 dB (floating point 23.11 dB, fixed point
       23.43 dB, ``make accuracy ACCURACY_ARGS=--hold-loops``), under the zone scaling rules of
       :doc:`units/equalizer` (ADC loaded to 28 codes per target unit, noise-predictor weight 64).
       Missed with the loops closed: 1.37 dB (fixed point 24.48 dB, ``make accuracy``), because
       about one sector in 76 slips a cycle at 23.5 and 24 dB and brings some 20,000 errors. With
       the same ADC quantization the fixed chain still has about 1.4 times the floating-point BER
       at 23.0 dB (1.96e-5 against 1.43e-5), and the cause of that residual is not found.
   * - Four second-pass iterations in the 8-lane worst case
     - Missed: with every sector failing its first pass, back to back, the second pass gets 3
       iterations (``rd_deadline_8``, listed). The stop time must leave ``STOP_MARGIN`` = 600
       clocks for the decoder to finish a stopped job, and 4 iterations need at most 325. The
       decoder's own stop-to-done bound is 383 clocks while the other job is being written out,
       so the margin cannot be cut that far. The 4-lane build gives 4 and 14.
   * - Timing closure of the full design at 425 MHz
     - Measured before placement only, unit by unit. The full design does not fit in the
       machine's 24 GB, so each build is synthesized in groups of units with the other units
       stubbed, and each soft-detector engine on its own in a wrapper
       (``make -C syn synth-units``, README). Every unit of both builds passes at the slow corner
       (least slack +78 ps, the sector manager). Paths across a group boundary or between the
       detector and an engine are timed only to or from the stub registers, the runs use the
       flow's area mapping script, and the macro address nets are not buffered. Of the layouts
       only the two modulation blocks have been finished (``make pnr``), and the FDTS layout had
       not finished detailed routing. Some rows predate the last manager changes (README), and
       the decoder's worst path still runs through the unregistered issue decision into the port
       choice of an APP slice.
   * - CI time on a 2-core machine
     - Not measured to the end. The control, reset and write tests now share one testbench per
       build and unit binaries are built at ``-O0``, so a cold ``make test`` compiles 51 binaries,
       7 of them of the whole chip (59 and 15 before). The last cold ``.ci/run`` took 39 minutes
       on the shared 8-core machine and 201 CPU-minutes with coverage on, so on 2 idle cores it
       needs at least 100 minutes, close to the 2-hour limit. A cold ``taskset -c 0,1 make test``
       on the loaded machine was stopped after 49.6 minutes with 17 of 51 builds done.

Features incomplete
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason and effect
   * - Read tests with closed loops
     - Every 8-lane read test now runs with the gain and timing loops closed except
       ``rd_deadline_8`` and ``rd_redecode_erased_8``, which still hold them with
       ``CONTROL.GAIN_FREEZE`` and ``TIMING_FREEZE`` at 0 ppm (plusarg ``+hold_loops``). Closed,
       ``rd_deadline_8`` also reports a failed first pass that got no second pass, and in
       ``rd_redecode_erased_8`` sector 1, which must be reported ``UNCORRECTABLE`` and retained,
       misses both sync marks. At 4 lanes every read test runs closed, including ``rd_deadline_4``,
       ``rd_erasure_burst_4``, ``rd_hard_reset_4``, ``rd_overrun_4``, ``rd_redecode_4``,
       ``rd_replay_4``, ``rd_retry_extended_4``, ``rd_retry_modes_4``, ``rd_throughput_4`` and
       ``rd_uncorrectable_pair_4``, which held them before. The closed loops also run with
       frequency offsets and gain errors in ``rd_acq_corners_8``, ``rd_acq_corners_4``,
       ``rd_asperity_preamble_8``, ``rd_asperity_preamble_4``, ``rd_asperity_sync_a_8`` and
       ``rd_closed_minus1000_8``, which fail and are listed, and in ``rd_closed_plus1000_8``,
       ``rd_k_run_8``, ``rd_k_run_4``, ``rd_defect_timing_8``, ``rd_defect_timing_4``,
       ``rd_frozen_retry_8``, ``rd_frozen_retry_4``, ``e2e_back_to_back_4``, ``rd_live_8`` and
       ``rd_live_4``, which pass. ``rd_closed_plus1000_8`` and ``rd_closed_minus1000_8`` read 4
       sectors back to back at +1000 and -1000 ppm, and at -1000 ppm the fourth sector misses both
       marks. The results above are those of ``make ci`` on the third loop design with the
       late-detection rule of the format unit.
   * - Third acquisition measurement
     - The frequency register is refined by a third window on the 2T gap between the sync marks,
       because the preamble leaves too short a span between the first two windows (96 bits at 8
       lanes, 64 at 4 lanes) for an estimate that the decision-directed loop can pull in without
       slipping. At -6 dB the phase of one window scatters by about 0.05 T in the read model, so
       the second load alone can be several hundred ppm off until the third one lands.
   * - Equalizer adaptation targets
     - The model's long runs with every loop closed and the main-sample amplitude held
       (``lms_long_run_8``, ``lms_long_run_4``, seed 1, ``make test``) keep the phase within 6
       codes (5.52 and 4.98) and the tap energy within 0.031 dB. The 512-bit average of the gain
       code wanders by 3.00 codes at 8 lanes, which meets the bound of 3 with no margin, and by
       4.00 at 4 lanes, which fails it in one of the 20 sectors. Within a sector the 4-lane gain
       code climbs steadily rather than wandering, which points at the gain loop settling from
       its acquired value toward its zero-forcing level, and not at the LMS.
   * - Timing and area of the LMS projection
     - The projection adds 33 multipliers, about 3,300 flip-flops and four pipeline stages to
       ``crz_eq_lms`` (:doc:`units/equalizer`). Neither ``make synth`` nor ``make pnr`` has been
       run since, so the ``u_equalizer`` cell counts and slacks in the README predate it, and
       the stages that form the dot product S (eleven terms) and the product u S are the ones
       most at risk at 425 MHz.
   * - Second global iteration at 8 lanes with the reset caps
     - With a first-pass cap of 8, a failing 8-lane first pass never leaves time for the replay,
       so no second global iteration runs unless software sets the first-pass cap to 4 or less
       (``rd_replay_8`` sets 4 and 4).
   * - FDTS proof
     - The whole decision (planes, vote and pipeline) is proved against the brute-force
       reference only for 3-bit samples at the targets [3, 0, -3] and [2, 1, -3] with the bank
       held (``dv/formal/fdts``), because runs with free taps did not finish in 20 minutes. The
       simulation sweep ``fdts_planes`` and the bound checker cover the full widths.
   * - Gate-level simulation of ``crz_fdts_syn``
     - No gate-level testbench exists for the FDTS block, so ``make -C syn gls`` fails on it. Only
       ``crz_mod_encoder`` and ``crz_mod_decoder`` are simulated at gate level
       (``make -C syn gls-<block>``, README).
   * - Gate-level simulation of the full builds
     - No top-level test has been run on a netlist of ``crz_rdc8`` or ``crz_rdc4``, because the
       full design is synthesized only in groups of units with the other units stubbed.
   * - Gate-level timing
     - The gate-level runs are at zero delay, because the flow writes no SDF. Timing rests on the
       static analysis of ``make pnr`` alone.
   * - Gate-level simulation of a layout netlist
     - The target takes ``6_final.v`` when a layout exists, but only the synthesis netlists
       (``1_2_yosys.v``) of the two modulation blocks have been simulated, with seeds 1 and 2.

Failing or unexplained checks
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Reason
   * - Planted fault M37 survives
     - M37 holds the format unit's first pipeline valid high during reset, so one extra word of
       zeros reaches the preamble, sync and frame delay stages in the first clock after a reset.
       ``fmt_reset_8`` and ``fmt_reset_4`` open a gate in the first clock after each hard and soft
       reset and drive a decision sector with no gate right after a soft reset, with the frame
       position, the frame contents and the records checked against the testbench model. M37
       survives ``fmt_reset_8`` as well. Every stage ignores the extra word, because the preamble
       detector is armed and the sync history is cleared only by a sector start, the frame delay
       line is written on every clock anyway, and the search and framing logic acts only outside
       the idle state, which a sector start can leave only after the extra word has passed. The
       formal comparison of the two copies (``dv/formal/fmt_mutant_m37``, ``make formal``) finds
       no output difference up to the sixth clock after a hard reset at 8 lanes and the seventh
       at 4 lanes. That bound ends before a sector can be searched, and the unbounded tasks
       (abc pdr) gave no result, so the fault is not proved equivalent and stays in
       ``dv/mutants/known_survivors.tsv``.
   * - ``rd_asperity_preamble_8``, ``rd_asperity_preamble_4``
     - Fail (listed). At 8 lanes no acquisition window is free of the asperity before J_LAST, so
       the gain code stays 4.0 dB low and the sector misses both marks, also with the third
       design. At 4 lanes the loops lock, but the sector still misses both marks. A first measurement taken in the gap field when the preamble is flagged
       is not specified.
   * - ``rd_asperity_sync_a_8``
     - Fails (listed). With the loops closed at -500 ppm and +2 dB, the sector with the asperity
       across mark A misses both marks, with the second and the third design. Design and model
       agree.
   * - Stimulus strength in ``fe_defect_4`` and ``fe_defect_8``
     - The check that every asperity onset is flagged depends on the drawn asperities being
       strong enough for the drawn threshold. A coverage build once drew other values (a random
       draw inside a conditional expression, now drawn every clock), and the reference itself
       then missed an onset (seed 2, clock 1252, lane 2, threshold 67), with design and reference
       in agreement. The testbenches now draw their random values on every clock. In the control
       statistics testbench that was not enough, because its stimulus process and its bus process
       both draw, and the simulator's ``$urandom`` is one stream for all processes. Each process
       there now draws from a stream of its own (``crz_tb_stream`` in ``dv/unit/control_common``),
       and both builds print the same counts and final stream states on seeds 1 to 3.
       ``fe_defect_8`` gives the same output in both builds on its three seeds.
   * - ``rd_lms_accuracy_8``
     - Passes (the design matches the model over 40 sectors), but its detector BER at 23 dB is
       2.72e-5 against 1.65e-5 in the accuracy sweep. The gap is not explained beyond the small
       error count (40 errors) and the different channel seed.
   * - Sync misses at 23 and 24 dB
     - With the earlier window rule the format model framed about one sector in 100 to 400 away
       from its written position. About half came from window A being placed from a preamble run
       restarted by one decision error, which the present rule (search from the detection to
       mark B) removes, and half from decision error bursts in both marks beyond
       ``sync_max_distance`` = 4. The rate has not been measured again with the present rule.

Design limits
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Limit
     - Detail
   * - Read status queue
     - The sector manager queues 16 read descriptors besides the ones at the read output. A
       record that finds the queue full is dropped with its sector, and the drop is reported by
       ``IRQ_STATUS.RD_STATUS_LOST`` and counted in ``STAT_RD_STATUS_LOST``
       (:doc:`units/sector_manager`). When the read-data port stays low from the middle of a
       data packet, the statuses of every gate after the first 18 from that packet on are
       lost. A top-level test reaches only the drop of ``OVERRUN``
       records. The drop of a captured sector is tested in the sector manager alone
       (``mgr_status_lost``).
   * - Re-decode under traffic
     - A re-decode runs only while no live sector holds an LLR slot, so under back-to-back
       reads it waits for a gap in the traffic, and every live grant restarts it.
   * - Write status queue
     - The write path holds 4 statuses. A status that finds the queue full is dropped, and the
       drop is reported by ``IRQ_STATUS.WR_STATUS_LOST`` and counted in
       ``STAT_WR_STATUS_LOST`` (:doc:`units/write_path`).
   * - ``s_axis_wr_tready`` after a soft reset
     - It stays low for up to 19 clocks after the reset ends, while the modulation encoders drain.
   * - First-pass job time with a cap of 0
     - The sector manager times a first-pass job as ``152 + 540 x cap`` clocks
       (:doc:`units/sector_manager`), while the decoder runs a cap of 0 as 1
       (:doc:`units/ldpc_decoder`), and the read model times it as a cap of 1. With a first-pass
       cap of 0 the manager can therefore grant an a-priori slot for a second global iteration
       that the model refuses. No test sets a cap of 0.
   * - Reset values of a zone
     - The reset zone values (gain code 128, ``acq_level`` 3822) do not load the ADC to the 28
       codes per target unit that the accuracy needs, so software must program every zone.
   * - Decision loop round trip
     - 27 clocks at 8 lanes and 33 at 4 lanes, so acquisition is feed-forward from samples taken
       ahead of the front end (:doc:`units/loops`).
