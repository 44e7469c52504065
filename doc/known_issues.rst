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
     - Not yet measured by the 45-point sweep (``make acq``) on the continuous fit
       (:doc:`units/loops`). The corner tests lock the phase at all 4 points in both builds and
       decode every sector, but miss the gain at the two +6 dB points (1.2 to 1.7 dB, see "Gain
       after a sector 12 dB apart" below; ``rd_acq_corners_8``, ``rd_acq_corners_4``, listed).
       The unit test against a sampled 2T pattern at the reference noise (``loop_acquire_8``,
       ``loop_acquire_4``, 15 points of +-1000 ppm and +-6 dB, 20 sectors each, seeds 1 and 2)
       misses the lock of the last preamble clock in 2 and 1 of 320 sectors at 8 lanes and in
       none at 4 lanes. Earlier design: 27 of 45 points locked at 8 lanes and 39 at 4 lanes.
   * - Residual timing jitter under 3 % of T RMS
     - Not measured by ``make acq`` on the continuous fit. The corner tests give 0.91 to 1.43 %
       T RMS, but the k-run point at -1000 ppm gives 3.70 % (``rd_k_run_8``, which does not check
       jitter). With the earlier design: missed at 8 lanes, 1.08 to 11.81 % (``make acq``). Every figure above 3 % belongs to a
       sector that did not decode, and every decoded sector stays within 2.38 %. Met at 4 lanes
       (0.98 to 2.06 %).
   * - Fixed point within 0.5 dB of the floating-point model at a detector BER of 1e-5
     - Met with the gain and timing loops held: 0.32 dB (floating point 23.11 dB, fixed point
       23.43 dB, ``make accuracy ACCURACY_ARGS=--hold-loops``), under the zone scaling rules of
       :doc:`units/equalizer` (ADC loaded to 28 codes per target unit, noise-predictor weight 64).
       Missed with the loops closed and the earlier shifts (not remeasured with the new
       defaults): 1.37 dB (fixed point 24.48 dB, ``make accuracy``), because
       about one sector in 76 slips a cycle at 23.5 and 24 dB and brings some 20,000 errors. With
       the same ADC quantization the fixed chain still has about 1.4 times the floating-point BER
       at 23.0 dB (1.96e-5 against 1.43e-5), and the cause of that residual is not found.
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
   * - Folded third harmonic of the 2T preamble
     - Not removed. It moves the coarse angle by up to 0.015 T (0.0150 sin(2 pi tau) on the
       reference channel, ``make acq_phase``) and the level by +-0.22 dB. Clocks taken before the
       coarse correction lands carry it and later clocks do not, which tilts the fit. The model
       measured 60 to 115 ppm of bias from it on the earlier three-window design. A table on
       the coarse angle would depend on the density and needs a zone field.
   * - Gain after a sector 12 dB apart
     - The gain code of the previous sector is kept until the gain load, so a sector at +6 dB
       after one at -6 dB reads its coarse window 12 dB high (about 37 LSB against the ADC clip
       at 31). The clipped window reads a low magnitude, and the gain load stays 1.2 to 1.6 dB
       high at the end of the preamble (``rd_acq_corners_4``, 2 of 4 points, sectors good,
       design equal to the model). Loading the zone default at the start after a large jump
       would move the coarse window and the gain load one clock past the preamble when the gate
       opens 4 clocks early. Leaving clipped windows out of the average needs a rule for a
       sector in which every window clips.
   * - Coarse window bias
     - The coarse window holds the first preamble bits, whose waveform lacks the earlier
       transitions, and the model measures a mean error of about 0.008 T besides the fold.
   * - Timing of the fit pipeline
     - Not analysed, and likely over budget. From ``next_data`` to the phase accumulator the fit
       has three clocks, and the estimate stage adds q, multiplies the sums by 28-bit
       coefficients (40 and 48-bit operands) and sums the products in one of them. A form that
       fits would keep q unshifted, fold A(n) + B(n) k into the reference vector and the
       predicted terms one clock ahead, and take the products of the older sums in the clock
       before, so that the last clock only adds. That changes the rounding of the page and needs
       the model to follow. No synthesis was run on this design.
   * - Read tests with closed loops
     - Every read test runs with the gain and timing loops closed except the frozen-loop retry
       tests. ``rd_deadline_8`` now passes on seed 1 with every sector framed on mark A, and the
       fewest second-pass iterations are 3. Its fourth sector stays close to a sync miss, because
       mark A is found at distance 2 while mark B holds an error event of 10 code bits (see "Sync
       marks lost to one error event" below). In that test the design reports 3 second-pass
       iterations in sectors 2 and 3 where the model reports 4, and different corrected-bit
       counts in every sector, which the test does not compare. ``rd_acq_corners_8``,
       ``rd_acq_corners_4``, ``rd_asperity_sync_a_8`` and ``rd_postamble_fall_8`` fail and are
       listed below. In every read test the loop codes equal the model's in every clock.
   * - Unbounded slot-table proof
     - ``dv/formal/mgr_slots`` is bounded at 15 clocks from reset (``abc bmc3``), and deeper
       depths double its time with every clock. ``abc pdr`` ran for 15 minutes without a result
       on the full set of properties and on each group alone, and it found the design faults of
       the proof only at depths of 17 to 22, beyond the bound. The proof also takes time as a
       free value and assumes that the live pass, the record and any replay of a sector end
       before its stop time, which the deadline arithmetic and not the proof ensures.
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
     - No top-level test has passed on a netlist of ``crz_rdc8`` or ``crz_rdc4``, because the
       full design is synthesized only in groups of units with the other units stubbed. One step
       was tried by hand and is not in the flow: the write path netlist of the ``crz_rdc4``
       ``misc`` group was placed under the RTL top of ``dv/top/wr_back_to_back_4`` and built with
       Verilator. It fails that test with a ``wr_enable`` pulse in the first clock, before reset
       takes hold, and every later sector differs from the model. The cause was not found. Note
       that the ASAP7 flop models drive their ``delayed_*`` nets only from ``$setuphold``, which
       Verilator ignores, so those nets must be tied to the pins for a Verilator run.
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
   * - Sync marks lost to one error event
     - The sync marks are not modulation coded, and their long runs admit the error event of the
       target [3, 0, -3] that flips alternate NRZ bits of a run. Its noiseless samples differ from
       the written ones in two places only, as a one-bit error does, but an event of n NRZ bits
       flips 2n code bits of the mark. One such event in each mark exceeds
       ``sync_max_distance`` = 4 and the sector reports ``SYNC_MISSED``. The two misses below occur
       in the design and the model alike. They were traced with a copy of the read model and the
       channel model that prints the decisions at both marks and the timing error and applied
       gain code of every clock (not part of the repository). In both the gain and timing loops
       are locked at the marks, and the misses come from the decisions alone. Over the 15 sectors
       of ``rd_postamble_fall_8``, ``rd_deadline_8`` and ``rd_asperity_sync_a_8`` (seed 1), 11 of
       29 marks not erased hold at least one wrong code bit, and each of the 5 marks beyond the
       limit holds one event of 6 to 10 code bits. Counting the differences over
       ``c(k) xor c(k-1)`` (that is ``x(k) xor x(k-2)``) instead of ``c(k)`` would count each
       such event as 2. The marks keep at least 12 differences from their own copies shifted by
       1 to 8 bits and 16 from the 2T pattern in that domain. This match is not specified or
       built, and the format unit, its model and the read model would have to change with it.
   * - ``rd_postamble_fall_8``
     - Fails (listed). Sector 4 reports ``SYNC_MISSED`` where ``GATE_ERROR`` is expected, and
       sector 1 frames on mark B alone. Over mark A of sector 4 the timing error is -0.008 T on
       average (at most 0.031 T), over mark B +0.004 T (at most 0.008 T), and the gain is 0.3 dB
       low (code 125 against 128). Mark A holds an event of 3 NRZ bits (code bits 6 to 11) and
       mark B one of 4 NRZ bits whose first lies in the gap field (code bits 0 to 6). Sector 1
       holds an event of 4 NRZ bits in mark A (code bits 4 to 11) at 0.008 T at most and +0.1 dB. Each
       gate opens 32 bits ahead of its preamble in the 576 erased bits between two sectors, so
       neither the cut gate of the previous sector nor its postamble reaches the coarse window.
   * - ``rd_asperity_sync_a_8``
     - Fails (listed). With the loops closed at -500 ppm and +2 dB, the sector with the asperity
       across mark A reports ``SYNC_MISSED``, while the 4-lane twin ``rd_asperity_sync_a_4``
       passes, framed on mark B. Every bit of mark A is erased. Mark B holds an event of 5 NRZ
       bits (code bits 13 to 22). At mark B the timing error is +0.043 T (at most 0.047 T) and
       the gain is 0.7 dB low (code 101 against the 108 that cancels the channel error). The gain
       load, taken from the coarse window alone at 8 lanes, landed lower in this sector than in
       sectors 0 and 2 (+0.4 and +0.1 dB), and the fit loses the flagged asperity clocks, so the
       loops are somewhat worse here than in its neighbours, but the miss is the decision event.
   * - ``rd_acq_corners_8``, ``rd_acq_corners_4``
     - Fail (listed). Each misses the gain lock at the two +6 dB corners by 1.2 to 1.7 dB,
       because they follow a -6 dB corner and the coarse window clips (see "Gain after a sector
       12 dB apart" above). The phase locks and every sector decodes, design equal to the model.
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
