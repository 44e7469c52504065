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
     - Missed by one point at 8 lanes. In the 45-point sweep (``make acq``) 44 points lock at 8
       lanes and 45 at 4 lanes, every sector of both builds decodes and none slips. The miss
       (+500 ppm, -6 dB, initial phase 0) locks its phase but ends the preamble with the gain
       1.1 dB off, against the 1 dB criterion. It is read 12 dB low at the code it inherits, and
       at 8 lanes the gain comes from the coarse window alone, whose error spreads from -0.6 to
       +1.1 dB over the four such sectors of the sweep (:doc:`results`). The corner tests (``rd_acq_corners_8``,
       ``rd_acq_corners_4``) lock the phase and the gain at all 4 points and decode every sector,
       including the two +6 dB points that follow a -6 dB point, and the model sweep
       (``make acq_model``) misses one other 8-lane point (:doc:`results`).
   * - Timing closure of the full design at 425 MHz
     - Measured before placement only, unit by unit, and laid out for three blocks. The full design
       does not fit in the machine's 24 GB, so each build is synthesized in groups of units with
       the other units stubbed (``make -C syn synth-units``, :doc:`results`). Paths across a
       group boundary are timed only to or from the stub registers, the runs use the flow's area
       mapping script, and the macro address nets are not buffered. The present loops pass
       (``GROUPS=loops``, ``u_loop_acq`` +417 ps at 8 lanes, +362 ps at 4 lanes).
       The 8-lane equalizer with the LMS projection passes (+710 ps, ``GROUPS=datapath``), and its
       4-lane form was not run again. The ``decoder`` group passes in both builds (+1,016 ps at 8
       lanes, +964 ps at 4 lanes). Of the layout pieces of :doc:`layout`, the 8-lane FDTS and the
       register block pass sign-off (``make pnr-crz_fdts_syn``, ``make pnr-crz_control_syn``) and
       the modulation blocks passed with the earlier flow. The slot table piece
       (``crz_mgr_slots_syn``) failed, because its 4,763 pins did not fit around the die at 40 %
       and 20 % utilization and, at 17 %, hold repair at its input ports ran out of buffers in
       clock-tree synthesis (worst hold slack -143 ps after 3,980 buffers). The minimum input delay
       of the constraints (5 % of the period) does not include the clock-tree latency at the
       capture flops. The scheduler piece passes (``make pnr-crz_mgr_sched_syn``, +30.6 ps). The
       ACS and the other manager and decoder pieces (erase engine,
       one LLR writer, the LLR buffer with one slot, decoder issue logic with one APP and one
       check-state slice) are defined but not laid out. The writer and the one-slot buffer have not
       been synthesized, so they are not in ``PNR_PIECES``. The other manager sub-units, the decoder's 256-lane datapath, the SOVA, the loops and
       the remaining units have no layout piece. The decoder datapath cannot be reduced, because
       ``LDPC_Z`` is a package constant rather than a parameter.
   * - CI time on a 2-core machine
     - Missed. The last cold ``.ci/run`` (fresh clone, empty ``HOME``, cold ``ccache``, on the
       8-core machine with nothing else running) used 183 CPU-minutes (10,535 s user and 442 s
       system) in 30.5 minutes and ended with 211 passed and 0 failed, against the budget of 100.
       On 2 cores that is at least 92 minutes of the 2-hour limit. An earlier measurement of the
       targets one after the other with ``JOBS=2`` on the loaded machine gave 177. Most of it is
       top-level seeds (53 CPU-minutes), unit builds (29), the two whole-chip builds (30), the
       planted faults (22) and the proofs (13). No test, proof or planted fault was dropped.
   * - Long-run gain wander under equalizer adaptation
     - The model's long runs with every loop closed and the main-sample amplitude held
       (``lms_long_run_8``, ``lms_long_run_4``, seed 1) keep the phase within 6 codes and the tap
       energy within 0.03 dB. At 8 lanes (listed) the 512-bit average of the gain code moves by
       4.00 codes in one of the 20 sectors, against the bound of 3. At 4 lanes the test now
       passes at 3.00 codes, but ``make gain_settle ACQ_ARGS="--seed 2"`` reaches 4.00 there.
       The movement is the gain loop settling from the acquired code to its
       zero-forcing level and not the LMS (``make gain_settle``, :doc:`results`). Every sector
       inherits about 183 from the sector before, which is the zero-forcing level (182.7 to
       184.3 from the zero crossing of the gain error term). The acquisition loads 172 to 182 at
       8 lanes, 6.5 codes below that level on average, and 178 to 183 at 4 lanes, 3.2 codes
       below. In track mode the gain error term changes by 28.6 per code and clock at 8 lanes,
       so with ``gain.trk_shift`` = 8 the loop closes the gap with a time constant of about
       2,300 clocks (18,000 bits). At bit 8,192, where the test takes its reference, 2.6 codes
       of the gap are left on average (1.7 at 4 lanes), and they are gone by the end of the
       sector. The sector that fails acquired 172, read 179 at bit 8,192 and 183 at the end.
       With the LMS off the figures are the same within 0.3 codes. An ``acq_level`` 52 units
       higher at 8 lanes (4266) and 26 higher at 4 lanes (4240) puts the acquired code within
       0.9 codes of the zero-forcing level on average and keeps every sector within the bound on
       seeds 1 and 2 (at most 2 codes at 8 lanes and 3 at 4 lanes). The zone design of the
       model uses 4214 for both builds, so the value would have to depend on the lane count.
       The loops are left as they are for this, because the gap comes from the zone's
       ``acq_level``. With the groups of the coarse window tested in its first clock alone the
       8-lane test still moves by 4.00 codes, and the 4-lane test passes at 3.00.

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
       after one at -6 dB reads its coarse window 12 dB high, with samples up to 19 steps past
       the ADC rail. The estimator now moves each rail sample 6 steps past the rail, the mean
       overshoot at the loading of the sweep zone (:doc:`units/loops`), and the corner tests
       pass. The extension is a fixed number. In ``make acq_steps`` (seed 1) the 8-lane points
       of +3 dB after -6 dB, with up to 8 of 32 samples on the rails, end the preamble within
       0.6 dB, but a zone that loads the ADC harder than the sweep zone clips further and reads
       low again. The rule does nothing for a sector read 12 dB low, whose 8-lane gain rests on
       the coarse window alone.
       Loading the zone default at the start would move the coarse window and the gain load past
       the preamble when the gate opens on time.
   * - Coarse window bias
     - The coarse window holds the first preamble bits, whose waveform lacks the earlier
       transitions, and the model measures a mean error of about 0.008 T besides the fold.
   * - Area of the acquisition estimator
     - After the retiming that closed 425 MHz, ``crz_loop_acq`` holds 120,057 cells at 8 lanes
       (117,671 before the rail extension and the coarse-window balance on groups, 75,982 before the retiming and 6,087 with the earlier window design), because each fit
       output takes three wide products of look-ahead coefficients and the weight multipliers
       besides. The observation path could be made narrower, which has not been tried.
   * - Read tests with closed loops
     - Every read test runs with the gain and timing loops closed except the frozen-loop retry
       tests. In ``rd_deadline_8`` (seed 1) every sector frames on mark A, and the fewest
       second-pass iterations are 4, and the test passes (see "Second-pass iterations after the
       read-output fix" below). ``rd_deadline_4`` and ``rd_redecode_erased_8`` fail and are listed
       below. On the
       loops of this tree the 44 tests of the read testbench (the read tests of ``make test``, seed
       1) compare 3,073,515 clocks of loop codes with the model, and none differs. After the groups
       of the coarse window were tested in its first clock alone, the 26 tests of the 8-lane build
       were run again (1,365,031 clocks, none differs), with the same results.
   * - Unbounded slot-table proof
     - ``dv/formal/mgr_slots`` is bounded at 15 clocks from reset (``abc bmc3``), and deeper
       depths double its time with every clock. ``abc pdr`` ran for 15 minutes without a result
       on the full set of properties and on each group alone, and it found the design faults of
       the proof only at depths of 17 to 22, beyond the bound. The proof also takes time as a
       free value and assumes that the live pass, the record and any replay of a sector end
       before its stop time, which the deadline arithmetic and not the proof ensures.
   * - Area of the LMS projection
     - The projection adds 33 multipliers, about 3,300 flip-flops and four pipeline stages to
       ``crz_eq_lms`` (:doc:`units/equalizer`). The 8-lane equalizer grew from 191,165 to
       229,123 cells and meets 425 MHz with +710 ps before placement
       (``make -C syn synth-units BLOCK=crz_rdc8 GROUPS=datapath``). The 4-lane equalizer was
       not synthesized again.
   * - Reset iteration caps shared by both builds
     - The register block has one reset value for both builds, so the first-pass cap resets to 4
       in both (:doc:`units/sector_manager`), although the 4-lane budget would allow 13. At 8
       lanes the extended first-pass cap of 12 leaves no time for a replay, so an extended retry
       gets one global iteration.
   * - FDTS proof
     - The whole decision (planes, vote and pipeline) is proved against the brute-force
       reference only for 3-bit samples at the targets [3, 0, -3] and [2, 1, -3] with the bank
       held (``dv/formal/fdts``), because runs with free taps did not finish in 20 minutes. The
       simulation sweep ``fdts_planes`` and the bound checker cover the full widths.
   * - Gate-level simulation of the layout pieces
     - Every piece that has a netlist has a gate-level testbench (``make gls``, :doc:`layout`).
       The FDTS layout and synthesis netlists, the register block and modulation synthesis
       netlists pass from X in Icarus, and ``fdts_random_8``, ``control_apb``, ``control_regs``
       and ``control_stats`` pass on their netlists in Verilator. ``control_zones`` cannot run on
       the netlist, because it reads signals inside the register block.
   * - Gate-level runs of the manager and decoder pieces
     - The manager pieces run the 8-lane manager tests on their netlists, and the 4-lane tests
       cannot run there, because the pieces are synthesized at 8 lanes. The one-slot LLR buffer
       and the decoder piece run no unit test on their netlists, because no unit test has their
       reduced form, so they are checked by their Icarus testbenches alone.
   * - Gate-level simulation of the full builds
     - No top-level test has passed on a netlist of ``crz_rdc8`` or ``crz_rdc4``, because the
       full design is synthesized only in groups of units with the other units stubbed.
       ``make -C syn gls-top`` places unit netlists of one group under the RTL top of the 4-lane
       chip testbench, runs the back-to-back write bench and one sector written and read back,
       and checks the write path netlist from unknown state in Icarus (:doc:`layout`). It has
       not been run on a synthesis netlist, because the ``misc`` group of ``crz_rdc4`` could not
       be synthesized again in the time available. It has been run only on an elaborated write
       path without mapped cells (``make -C syn gls-top-elab``). The earlier failure of the write path netlist in ``wr_back_to_back``
       came from the write monitor, which read ``wr_enable`` at the first clock edge, before the
       synchronous reset had taken hold. The monitor now waits for that edge. Only units with a
       netlist module of their own can be taken, so ``u_gate`` and ``u_status_merge`` stay RTL,
       and ``u_control`` stays RTL because the read testbench reads its zone bank by name. No
       other group has been stitched, and the top-level reset check in Icarus cannot run on the
       RTL top, because Icarus does not read its interface ports.
   * - Gate-level timing
     - The gate-level runs are at zero delay, because the flow writes no SDF. Timing rests on the
       static analysis of ``make pnr`` alone.

Failing or unexplained checks
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Reason
   * - Stopped second passes against the model
     - ``rd_redecode_erased_8`` and ``rd_deadline_4`` failed because the model started the
       second passes at other times than the design. The design follows
       :doc:`units/sector_manager` in both. The model now follows the read output's Latency
       table and the exact erase pass length, and with it ``rd_deadline_4`` still fails in the
       same way (seed 1), while ``rd_redecode_erased_8`` passes and is off the list. The rest of
       this row gives the causes as found before the model change.
       Every packet of
       ``rd_throughput_8``, ``rd_throughput_4``, ``rd_deadline_8`` and ``rd_deadline_4`` takes
       1,024 clocks, and every status reaches the chip's status port 3 clocks after the last word
       (seed 1), as :doc:`units/read_output` (Latency) requires.

       In ``rd_redecode_erased_8`` the second passes of sectors 1 and 2 stop after 3 iterations
       where the model reports 4. Their data equals the model's decoder after 31 to 45 layers,
       against the model's 52 and 51. The model leaves out the erase pass of the a-priori slot
       before the replay and gives every range 20 clocks, while the design's passes over the
       5 ranges of these sectors take 149 clocks each. The model's second passes therefore start
       about 256 clocks (9 layers) before the design's. The packets of this test take 1,427 to 1,527
       clocks because the read-data port is stalled at random 30 % of the time, and the model
       follows the same stalls.

       In ``rd_deadline_4`` sector 2 reports 15 iterations where the model reports 14, after
       217 layers against the model's 210. The model times the live pass and the replay with the
       largest latencies measured on the shared 4-lane soft detector (179 and 257 clocks), which
       :doc:`units/soft_detector` gives as measured values and not as bounds. In this test the
       design's first passes start 40 clocks and its second passes about 190 clocks before the
       model's. The read output is not the cause, because the design returns the output slot
       within 2 clocks of the model. These times were read from runs of both tests (seed 1) with
       ``+trace_read``, which makes ``crz_rd_trace`` print every grant, job, stop, erase pass,
       replay and packet with its clock, and with ``CRZ_MODEL_TRACE=1``, which does the same for
       the model.
   * - 8-lane acquisition after a gain step
     - Measured on the read model only (``make acq_steps``, seed 1, :doc:`results`). With the
       preamble placed on every sample of a clock and the sector read after one with another
       gain error, 137 of 144 8-lane points meet every figure, and all 72 4-lane points do.
       Three 8-lane points end the preamble with the phase 0.136 to 0.148 T off, all of them
       read 9 to 12 dB away from the code they inherit. Three land the gain 1.1 to 1.5 dB high
       with the preamble 1 or 3 samples after the clock edge, and three settling reads at an
       unchanged gain with the preamble 3 samples after the edge miss by +1.1 to +1.4 dB. One
       point locks but gives 3.27 % T RMS of jitter (-3 dB after +6 dB, +1000 ppm). None of
       these causes has been traced.
   * - Noisy first clock of the coarse window at 8 lanes
     - Each group of the window's first clock must hold 5/8 of the mean group energy, so a
       first-clock group that reads low in the noise moves the coarse window, the gain load and
       the fit one clock later. A preamble read 12 dB low is the most exposed. How often this
       happens has not been counted.
   * - Jitter over the longest k run at 8 lanes
     - ``rd_k_run_8`` checks the lock at the end of the preamble and the jitter over the data
       field of each sector. Its sector at -1000 ppm, whose data field repeats the longest zero
       run of the modulation code (k = 16), gave 3.70 % T RMS of jitter against the 3 % target,
       with a mean offset of -1.28 % T, the phase and gain locked and the sector good, and the
       test was listed. With the deeper read-output FIFO the same sector gives 2.85 % (mean
       -1.13 %) on seed 1 in ``make test``, and the test passes and is no longer listed. The
       loops did not change between the two runs, and why the sector reads differently has not
       been traced. The margin is small, and ``make acq_k_run`` on the read model still fails in 5
       of its 7 cases. The sector at +1000 ppm gives 1.67 %, and ``rd_k_run_4`` passes (1.01 and 1.10 %).
       The cause was traced on the read model (``make acq_k_run``, :doc:`results`). The repeated
       data field holds 0.23 NRZ transitions per bit against 0.45 for random data, and 34 % of
       its bits enter the timing error with a nonzero level against 79 %, so the detector slope
       falls from about 820 to 230 per T and bit. The timing loop then runs at 0.28 of the gain
       of its design, and it pulls in the frequency that the acquisition fit leaves over most of
       the sector instead of a few hundred clocks. Neither the noise nor the repeated pattern is
       the cause: noise-free reads spread as widely, the part of the jitter that repeats with the
       302-bit block is 0.06 % T RMS and the part within a block 0.3 to 0.4 %. Sectors that
       reach the data field with less than 50 ppm left give 0.7 to 1.6 % T RMS, and sectors with
       75 ppm or more give 1.8 to 4.7 %, with 3.1 to 8.4 % over the first quarter of the data
       field and 0.7 to 2.2 % over the last. The linear loop model with the measured slope gives
       2.4 % T RMS over the data field for 100 ppm at 8 lanes, against 0.7 % at the design
       slope. The sign of the offset plays no part, and at 4 lanes 1 sector in 20 also reaches
       3 %, so ``rd_k_run_4`` passes on its draw of the residual. Faster shifts (kp 0, ki 4)
       keep every k-run sector under 1.9 % but give random data 3.65 % T RMS at 8 lanes.
       Doubling the timing error while fewer than half the lanes of the last 16 clocks carry a
       level was tried on a copy of the loop model (not part of the repository). It keeps every
       k-run sector under 2.6 % T RMS in both builds, noise-free reads included, and leaves the
       random-data figures unchanged. On the same copy every point of the model acquisition
       sweep and of the gain step sweep (both builds) and every 8-lane sector of the slip count
       at -1000 and +1000 ppm give the same figures as the unchanged model (seed 1), and the
       4-lane slip count at +1000 ppm gives those of :doc:`results`. It is not specified or
       built, because the rest of the 4-lane slip count, ``make acq`` on the design and the unit
       tests have not been run with it.
   * - ``rd_lms_accuracy_8``
     - Passes (the design matches the model over 40 sectors), but its detector BER at 23 dB is
       2.72e-5 against 1.65e-5 in the accuracy sweep. The gap is not explained beyond the small
       error count (40 errors) and the different channel seed.
   * - Sync misses at 23 and 24 dB
     - With the earlier window rule the format model framed about one sector in 100 to 400 away
       from its written position. About half came from window A being placed from a preamble run
       restarted by one decision error, which the present rule (search from the detection to
       mark B) removes, and half from decision error bursts in both marks beyond
       ``sync_max_distance`` = 4 on code bits. The marks are now matched on transition bits, where
       one error event counts as 2 differences. The rate has not been measured again with either
       change.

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
   * - Reset values of a zone
     - The reset zone values (gain code 128, ``acq_level`` 3822) do not load the ADC to the 28
       codes per target unit that the accuracy needs, so software must program every zone.
   * - Decision loop round trip
     - 27 clocks at 8 lanes and 33 at 4 lanes, so acquisition is feed-forward from samples taken
       ahead of the front end (:doc:`units/loops`).
   * - False sync near the marks on transition bits
     - On transition bits each wrong decision moves two compared bits, so the windows next to
       the marks lie fewer wrong decisions from a false match than on code bits. Mark B ending
       at bit 204 (over the end of mark A and the start of the gap field) and mark A ending at
       bit 390 (over mark B and the first data bits) each need 3 wrong code bits, against 7 and 8
       on code bits (``python3 dv/scripts/sync_distance.py``). Mark B at bit 204 is searched
       only after mark A has failed at bit 191, and mark A at bit 390 only after both marks have
       failed.
   * - Read output column queue
     - Column reads stop once the queue and the read in flight reach 2, so the third entry of the
       column queue is never written (``a_column_queue_never_full`` in the cover module asserts
       it). The storage could be removed.
