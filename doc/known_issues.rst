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
       decoder issue piece (``make pnr-crz_dec_issue_syn``) failed in clock-tree synthesis twice.
       In the first run hold repair stopped at the buffer cap (worst hold slack -260 ps after
       4,905 buffers) on paths from the input port ``state_wdata`` into the check-state macros.
       In the second, without the cap, 15,817 hold buffers (13 % of the cell area) closed hold,
       and detailed placement could not place 138 of them. The erase engine and the ACS have no
       layout result yet. The LLR pieces (one LLR writer, the LLR buffer with one slot) are
       defined but not laid out. The writer and the one-slot buffer have not been synthesized, so
       they are not in ``PNR_PIECES``. The timing and gain loops are pieces that have been synthesized and not
       laid out (+541.8 ps and +1,254.6 ps at WC before placement, ``make -C syn
       synth-crz_timing_loop_syn`` and ``synth-crz_gain_loop_syn``). The SOVA and the acquisition
       estimator are pieces that stay out of ``PNR_PIECES``, because each is larger than 40,000
       cells, cannot be reduced in replication and has no sub-units (:doc:`layout`). The estimator
       piece fails setup before placement by 181.1 ps (``make -C syn synth-crz_loop_acq_syn``) on
       a path from a flop to an output port, which has 70 % of the period after the port budget. The other
       manager sub-units, the decoder's 256-lane datapath, the loop error unit and the remaining
       units have no layout piece. The decoder datapath cannot be reduced, because ``LDPC_Z`` is a
       package constant rather than a parameter.
   * - CI time on a 2-core machine
     - Missed. The last cold ``.ci/run`` (fresh clone, empty ``HOME``, cold ``ccache``, on the
       8-core machine with one synthesis and one layout beside it) used 175 CPU-minutes (9,976 s
       user and 528 s system) in 35.0 minutes and ended with 213 passed and 0 failed, against the
       budget of 100. On 2 cores that is at least 88 minutes of the 2-hour limit. Most of it is
       the test builds (74 CPU-minutes, of which the two whole-chip builds take 40), the seeds
       (58, top level 42), the planted faults (20) and lint, elab, formal and coverage (23)
       (:doc:`results`). No test, proof or planted fault was dropped.
   * - Long-run gain wander under equalizer adaptation
     - The model's long runs with every loop closed and the main-sample amplitude held
       (``lms_long_run_8``, ``lms_long_run_4``, seed 1) keep the phase within 6 codes and the tap
       energy within 0.03 dB, and the 512-bit average of the gain code moves by at most 3.00
       codes in both builds. That is the bound of 3, so both tests pass without margin. The
       movement is the gain loop settling from the acquired code to its zero-forcing level and
       not the LMS (``make gain_settle``, :doc:`results`). Since the coarse gain value is read
       without the first group of the window (:doc:`units/loops`), the acquisition lands 4.1
       codes below that level at 8 lanes (6.5 before) and 3.1 codes below at 4 lanes. In track
       mode the gain loop closes the gap with a time constant of about 18,000 bits, so the test
       sees the part left at bit 8,192. Other draws exceed the bound. ``make gain_settle
       ACQ_ARGS="--seed 2"`` fails all four of its runs, with 3.16 and 4.00 codes at 8 lanes (LMS
       on and off) and 4.00 and 3.44 codes at 4 lanes, 1 or 2 sectors of 20 each. With 60
       sectors ``build/acq_model/read_gain_settle`` moves by 4.00 codes at 4 lanes (3 sectors)
       on seed 1, and by 5.00 codes at 4 lanes (3 sectors) and 3.16 at 8 lanes (1) on seed 2.
       The remaining gap comes from the zone's ``acq_level``. Read on the steady preamble, past
       its first transitions, the acquisition lands 3.1 codes below the zero-forcing level of
       the zone's factory taps in both builds, so ``acq_level`` 4214 is 25 units low for that
       level. The zero-forcing level is 183.3 against the zone's ``gain_default`` of 177, and
       why the taps leave that gap has not been traced. The rail extension plays no part (no
       sample of these windows reaches the rails), and the log tables and the noise move the
       level by less than 0.1 code together. With ``acq_level`` 4239 both builds land within
       1 code of the level on average, and no sector of 60 moves by more than 3.00 codes on
       seeds 1 and 2 with the LMS on or off. The value is a zone field, whose reset value and the model's zone design
       have not been changed.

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
       second-pass iterations are 4, and the test passes (see "Stopped second passes against the
       model" below). On the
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
       the netlist, because it reads signals inside the register block. The timing and gain loop
       synthesis netlists pass ``loop_acquire_8`` and ``loop_random_8`` with the loop checker left
       out. The SOVA synthesis netlist has not been run in ``sd_live_8``, because its build could
       not end in the time available. The estimator synthesis netlist has not been run in the loop
       tests, and the decoder issue piece has no layout netlist.
   * - Gate-level runs of the manager and decoder pieces
     - The manager pieces run the 8-lane manager tests on their netlists, and the 4-lane tests
       cannot run there, because the pieces are synthesized at 8 lanes. The one-slot LLR buffer
       and the decoder piece run no unit test on their netlists, because no unit test has their
       reduced form, so they are checked by their Icarus testbenches alone.
   * - Gate-level simulation of the full builds
     - No top-level test has run on a whole netlist of ``crz_rdc8`` or ``crz_rdc4``, because the
       full design is synthesized only in groups of units with the other units stubbed.
       ``make -C syn gls-top`` places unit netlists of one group under the RTL top of the 4-lane
       chip testbench (:doc:`layout`). With the mapped write path of the ``crz_rdc4`` ``misc``
       group it passes the reset check from unknown state, the back-to-back write bench and one
       sector written and read back, with seed 1 only. The run with all seven units of that group
       that can be taken did not finish its Verilator build in the time available, and no other
       group has been run. The ``live`` group netlist holds stubs for the soft-detector engines,
       so it cannot be run as it is synthesized. Only units with a netlist module of their
       own can be taken, so ``u_gate``, ``u_status_merge`` and ``u_gain_loop`` stay RTL, and
       ``u_control`` stays RTL because the read testbench reads its zone bank by name. The
       reset check covers the write path alone, because Icarus does not read the interface
       ports of the RTL top.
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
   * - Setup slack of the LLR buffer piece before placement
     - ``make -C syn synth-crz_mgr_llr_buffer_syn`` gives -389.7 ps at WC, from the
       ``write_parity_slot`` input port through the slot steering to an address pin of a parity
       macro. The piece is in ``PNR_PIECES`` because it has 24,427 cells, and it has not been
       laid out.
   * - Stopped second passes against the model
     - ``rd_redecode_erased_8`` passes since the model runs the erase pass of the a-priori slot
       before the replay and gives every erase pass the exact length of
       :doc:`units/sector_manager` (Erasure pointers) on one shared engine. The stopped second
       passes of sectors 1 and 2 end after 43 layers (3 iterations) in the model, inside the 31
       to 45 layers that the design's data matches (``make test``, seed 1). Its packets take
       1,427 to 1,528 clocks because the read-data port is stalled at random 30 % of the time,
       and every word goes out in a clock with ``tready`` high.

       ``rd_deadline_4`` fails (listed). :doc:`units/sector_manager` (Worst-case schedule) allows a
       stopped 4-lane second pass 0 to 7 layers more than the model and one iteration more. The
       testbench applies the layer range but keeps the exact check of the iteration count. The
       model times the shared 4-lane soft detector with its largest measured latencies (179
       clocks live, 257 replay), so the design
       starts its second passes up to about 190 clocks sooner. Its stopped second passes of
       sectors 0, 1 and 2 complete 222, 216 and 217 layers where the model completes 217, 214 and
       210 (``make test``, seed 1), so sector 2 uses the whole layer range and reports 15 iterations
       against the model's 14, which fails the test. The allowance holds only while the detector
       latencies stay within the measured range, because :doc:`units/soft_detector` gives them as measured values and
       not as bounds, and a run whose replay meets the live frame differently can exceed it.

       Every packet of ``rd_throughput_8``, ``rd_throughput_4``, ``rd_deadline_8`` and
       ``rd_deadline_4`` takes 1,024 clocks, and every status is offered on the chip's status port
       exactly 3 clocks after the last word (seed 1), as :doc:`units/read_output` (Latency)
       requires. The runs that gave these figures were traced with ``+trace_read``, which makes
       ``crz_rd_trace`` print every grant, job, stop, erase pass, replay and packet with its
       clock, and with ``CRZ_MODEL_TRACE=1``, which does the same for the model.
   * - 8-lane acquisition after a gain step
     - Measured on the read model only (``make acq_steps``, seed 1, :doc:`results`). With the
       preamble placed on every sample of a clock and the sector read after one with another
       gain error, 136 of 144 8-lane points meet every figure, and all 72 4-lane points do. The
       model just before the coarse gain value was read without the first group of the window
       met 141, so that change costs five points at 8 lanes and gains one. Four points end the
       preamble with the phase 0.132 to 0.154 T off, all of them read 9 to 12 dB away from the
       code they inherit. Four land the gain 1.1 to 1.4 dB off after a step of 9 to 12 dB, with
       the 8-lane gain load resting on one window of seven groups. None of these causes has been
       traced further.
   * - Noisy first clock of the coarse window at 8 lanes
     - Each group of the window's first clock must hold 5/8 of the mean group energy, so a
       first-clock group that reads low in the noise moves the coarse window, the gain load and
       the fit one clock later. A preamble read 12 dB low is the most exposed. How often this
       happens has not been counted.
   * - Jitter over the longest k run
     - A data field that repeats the longest zero run of the modulation code (k = 16) holds 0.23
       NRZ transitions per bit against 0.45 for random data, and 34 % of its bits enter the
       timing error with a nonzero level against 79 %, so the detector slope falls from about
       820 to 230 per T and bit. The timing loop then runs at 0.28 of the gain of its design and
       pulls in the frequency that the acquisition fit leaves over most of the sector. The timing
       error is now doubled while fewer than half the lanes of the last 16 ``dec`` clocks carry
       a level (:doc:`units/loops`), which never happens on random data. ``make acq_k_run``
       passes all 7 cases on seeds 1 and 2 (worst sector 2.83 % T RMS), but on seed 3 1 of 20
       4-lane sectors at +1000 ppm reaches 3.09 % against the 3 % target. Before the doubling, 5
       of the 7 cases failed on seed 1 (worst 4.69 %). Tripling the error instead kept every
       k-run sector of seeds 1 to 3 under 2.64 % on a copy of the model, with 0.2 to 0.3 % T RMS
       more over the k-run field at 23 dB, and it was not specified. On the design,
       ``rd_k_run_8`` gives 2.11 and 1.65 % at -1000 and +1000 ppm (3.70 % at -1000 ppm before
       the doubling) and ``rd_k_run_4`` 1.27 and 1.19 %, one sector each, so they sample the
       spread of the model's 20-sector cases only thinly.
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
   * - ``rd_frozen_retry_4`` (listed)
     - With its sector put on the track from the write model, a different noise draw from the
       design's write, the normal read before the retry ends with ``LOOP_FREQ`` at 56 where the
       design's write gave 1, and the frozen-loops read that holds it misses phase lock by 0.175 T
       and fails to decode. The design's loop codes equal the model's on every clock. In the
       frozen read the phase error stays constant (0.00 % T RMS of jitter about a mean of
       17.5 % T, drift 0.000 T, seed 1 in ``make test``), so the held frequency matches the track
       and the miss is the held phase against the timing of the sector on that read. Whether the
       test's expectation of phase lock with frozen loops holds for every placement of the sector
       has not been worked out. ``rd_frozen_retry_8`` passes.
   * - Design write ahead of a read
     - Most whole-chip read tests put their sectors on the track from the write model
       (``+model_write``, :doc:`verification` under "Seed length"), so the design's own write
       path is followed by a read in ``e2e_back_to_back_8``, ``e2e_back_to_back_4``,
       ``rd_k_run_8``, ``rd_k_run_4``, ``rd_deadline_4``, ``rd_redecode_erased_8`` and the reset
       benches only. A write fault that the write benches miss but that a read of many sectors
       would show is therefore less likely to be caught.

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
