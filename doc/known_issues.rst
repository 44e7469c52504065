Known issues
============

Every test that fails, every target that is missed and every feature or check that is not done is
listed here with its reason and the make target or test that shows it. A failing test stays in
the suite and is named in ``dv/known_failures.txt``, so that it is reported without failing CI.
The figures behind each entry are in :doc:`results` and :doc:`layout`.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``rd_frozen_retry_4`` (``make test``)
     - The specification takes a frozen-loops retry's phase from its own preamble, but
       ``crz_loop_acq`` runs no acquisition for ``RETRY_FROZEN``, so the design holds the phase of
       the read before, misses lock by 0.167 T and ends ``UNCORRECTABLE`` with 821 corrected bits
       (seed 1).
   * - ``rd_preamble_defect_8`` (``make test``)
     - A 128-bit dropout or asperity that leaves no clean 32-bit window in the preamble acquires
       on the gap field. The second fit pass adds the few clean preamble clocks on either side of
       the defect, but its frequency still scatters by about 150 ppm RMS over such sectors. On
       seed 1 the dropout from bit 13 with the gate 7 bits early at +1000 ppm slips (drift
       1.05 T, 11.2 % T RMS, not ``GOOD``). Its only clean preamble clocks are the first one
       after the gate and the one just before the first unclean clock of mark A. The second pass
       keeps the latter out, because that clock can hold the first bits of the mark, and the
       former reads 0.156 T below the 1000 ppm line through the coarse window and the fit clocks,
       so the pass loads the FA clamp. With both clocks it loaded about 1,400 ppm and read ``GOOD`` at 3.25 % T RMS, and
       without either it would load about 1,310 ppm. The asperity from bit 5 with the gate 5
       bits early reads 1.18 % T RMS. The read model's misses are under Missed targets.
   * - ``rd_acq_corners_8`` (``make test``)
     - The first sector of the gain-step sequence (+1000 ppm, -6 dB after the previous sector)
       ends its preamble with a gain error of -1.1 dB on seed 1, against the 1 dB lock limit. Its
       phase locks (0.022 T) and the sector reads ``GOOD``. Seeds 2 to 15 pass. At 8 lanes the
       gain load is the value of the coarse window alone, which reads 11 codes below the code
       that cancels the gain error in this sector (load 183, gain_default 134), while the windows
       ending 3 to 12 clocks after it read within 5 codes of it. The sector starts at the phase code
       that the timing loop of the sector before it left, so a change to that loop moves the
       sampling phase of the coarse window and can move the load by a few codes across the
       limit. The scatter of the load reaches 1.1 dB at a few points of the read-model sweeps as
       well (Missed targets). The lockstep model agrees with the design on every clock.

   * - ``rd_acq_corner_points_8`` (``make test``)
     - On seed 6 the sixth of eleven sectors on the narrow Lorentzian at -6 dB (+1000 ppm, first
       sample +0.485 T from its bit centre, gate 13 bits early) ends its preamble 0.136 T from the
       bit centres, gain locked (-0.3 dB) and ``GOOD``. The same point read alone locks at
       0.031 T, so this is the tail of the 8-lane lock phase under Missed targets. The five
       points of the test that a customer measured lock on every seed read (1 to 80, worst
       0.114 T), and the test's eleven sectors read on seeds 1 to 20 at 1cd5397 lock in 219 of 220
       at 8 lanes. The full ``make acq_corner_points`` has not been run.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Reason
   * - Full design placed, routed and timed at 425 MHz (``make pnr``)
     - Laid out piece by piece only, and not every piece passes or has run (Layout below).
   * - CI within half an hour and 100 CPU-minutes (``.ci/run``)
     - 111 CPU-minutes on 7696b57 (test builds 46.5, seeds 31.9, planted faults 17.8, other
       targets 14.9), the last run on a quiet machine. The present tree has more top-level tests
       and has been timed only beside layouts (57.9 minutes and 270 CPU-minutes at 46e4a79, cold,
       beside two to three layouts), so neither of its figures is known on a quiet machine. Most of the time is in the two chip
       builds, where each of the 12 soft-detector engines is compiled on its own.
   * - A 128-bit defect over any part of the preamble decodes (``make acq_defect``,
       ``make acq_defect_model``)
     - Missed at some points, as ``rd_preamble_defect_8`` above. On the read model at 7bb1609,
       every 21st point of the grid (``ACQ_DEFECT_ARGS="--stride 21 --seeds 1 --jobs 2"``) misses
       1 of 1,006 at 8 lanes and 1 of 1,006 at 4 lanes on the reference channel and none on the
       narrow Lorentzian (``--channels narrow``), and no point slips. The 8-lane miss is an
       asperity from bit 106 with the gate 21 bits early at -1000 ppm. It covers mark A, so mark B
       must frame the sector alone, and the decisions over mark B carry three error events with
       the loops locked (1.16 % T RMS), so the sector ends ``SYNC_MISSED``. Mark B alone misses
       in about 1e-4 to 7e-4 of such sectors at 23 dB, going by the distances of the data field,
       and ``make sync_rate`` does not count this case, because there both marks must fail. The
       4-lane miss, a dropout from bit 5 with the gate 3 bits early at -1000 ppm, decodes at
       3.71 % T RMS. The noise of a point depends on the points read before it in the same run,
       so a change to the loops or the sharing of the grid moves the misses between points.

       The customer's points D (asperity from bit 5, gate 5 bits early) and E (dropout from bit
       5, gate 13 bits early) at +1000 ppm on the narrow Lorentzian read ``GOOD`` on the read
       model in all 48 seeds of each build (worst 1.98 % T RMS at 8 lanes). No 4-lane chip test
       of this cause fails on the tree before the mend: 188 chip reads of 4-lane points that miss
       on the read model all read ``GOOD`` with the chip testbench's noise, so
       ``rd_defect_mark_8`` has no 4-lane counterpart. A 4-lane sector at -1000 ppm on the narrow
       Lorentzian (``run_acq.py --model --builds 4 --point dropout,5,21,-1000,0.225,narrow
       --seed 6``) slips and ends ``UNCORRECTABLE`` at 29.6 % T RMS at 7bb1609. The first fit
       hands over the right frequency (4193 against 4194), but the second pass replays the first
       clean clock of the sector, which holds the bit before the preamble and the first preamble
       bits and reads about half a bit off the line, and loads a frequency far off. Outside the
       fixed point, traced on the tree before the mark A rule, the same kind of runaway appears
       at two 8-lane points at -1000 ppm of three seeds of the stride-21 sweep, and 17 of 1,782
       4-lane points with the defect from preamble bits 0 to 8 miss, all at -1000 ppm. Rules that
       drop such clocks from the store (both neighbours clean, or the first clean clock skipped)
       mend the sector but miss more points of the sweep, so none is built. The likely mend is an
       outlier test of each replayed clock against the line, which needs the replay to run after
       the fit ends.

       The first fit takes every clock of mark A that passes its own tests, in every sector.
       Traced sweeps of the read model (about 1,450 8-lane and 540 4-lane defect points) found
       107 and 24 such clocks, +0.134 T and +0.42 T off on average, and leaving them out of the
       second pass would lower its frequency error from 86 to 84 ppm RMS (8 lanes) and from 82
       to 80 ppm RMS (4 lanes). This is not mended.

       On the design at 9d8233d, stale (759bb0c, 7af1743, 7bb1609), every 63rd point
       (``ACQ_DEFECT_ARGS="--stride 63"``) missed 91 of 1,008 at 8 lanes (seeds 1 to 3) and 11 of
       the 328 points read at 4 lanes (seed 1). The design sweep has not been run on the present
       tree, and the full grid has not been run on the design (about 12 hours a build and seed)
       or on the read model (about 3 hours).
   * - Acquisition after a gain step, read model (``make acq_steps``)
     - 143 of 144 points at 8 lanes and 72 of 72 at 4 lanes (575c4f3, seed 1). The 8-lane miss
       (+1000 ppm, -6 dB after +6 dB, initial phase 0.25 T) locks its gain, ends the preamble
       0.128 T from the bit centres and decodes.
   * - Gain swing between +6 and -6 dB, read model (``make acq_swing_model``)
     - 127 of 128 points at 8 lanes and 128 of 128 at 4 lanes (575c4f3, seed 1), every sector
       good. The miss is the -6 dB sector of a pair on the loaded Lorentzian at +1000 ppm, which
       ends the preamble 1.2 dB high with its phase locked.
   * - Phase and gain lock at every sampling phase at the corners, read model (``make
       acq_gain_phase``)
     - 1,021 of 1,024 points at 8 lanes and 512 of 512 at 4 lanes (575c4f3, seed 1). The 8-lane
       misses are 3 phase locks of 0.136 to 0.144 T. With the first sample 0.40 to 0.50 T from the
       bit centres (``ACQ_ARGS="--dense-phases"``), 2,676 of 2,688 points at 8 lanes (12 phase
       misses of 0.128 to 0.173 T) and 1,344 of 1,344 at 4 lanes, all on the reference channel and
       the loaded Lorentzian. Every point locks its gain, no sector slips, and every sector
       decodes. The 8-lane phase on the lock samples comes from the first three or four fit
       clocks and scatters by 0.049 T on the reference channel, and the 8-lane gain load is the
       value of one window. Five 8-lane points end with a gain error of exactly 1.0 dB, on the
       limit. A group of the first full preamble clock that loses the 2T shape still moves the
       coarse window one clock later, because the end clocks of a coarse window keep the full
       shape test.

       Measured on an instrumented copy of the read model: a least-squares line without a prior
       through every preamble clock up to the estimates of a1 + 9 and a1 + 10 still leaves 0.045 T
       RMS on the lock samples, so 0.3 to 0.5 % of 8-lane sectors at the corners miss whatever the
       fit does with those clocks. One clock less of fit latency would remove about 85 % of the
       misses, but the fit piece already misses 425 MHz by 35 ps into its estimate. Adding the
       clocks between the coarse window and a1 + 7 to the fit removes about 30 %. A correction of
       the folded third harmonic in the estimator's angles and a second 8-lane gain load that
       averages two windows were built and measured outside the tree. Together, and the second
       load alone, they moved the sweeps' misses between points without lowering their count
       (``make acq_model`` 44 of 45, ``make acq_gain_phase`` 1,020 of 1,024), so they are not
       taken. Read on 256 paired points with the same noise, the second load lowers the 8-lane
       gain error from 0.353 to 0.326 dB RMS and leaves the lock phase unchanged.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason
   * - Removal of the folded third harmonic of the 2T preamble from the coarse angle
     - Not built. It biases the coarse angle by up to 0.015 T (``make acq_phase``). The window
       level is corrected with the zone's ``acq_ripple``, and the angle would need a term of its
       own in the fit reference.
   * - Correction of the coarse-window bias
     - Not built. The model measures a mean error of about 0.008 T besides the fold.
   * - Frozen-loops retry with the preamble's phase
     - Specified as held gain and frequency with the phase taken from the preamble. Not built
       (``rd_frozen_retry_4`` above).
   * - Gain load on a noisy first clock of the coarse window, 8 lanes
     - A first-clock group that reads low or loses the 2T shape in the noise moves the coarse
       window, the gain load and the fit one clock later. The gain load still reaches the lock
       samples when the window comes up to 2 clocks late. In the dense set of ``make
       acq_gain_phase`` at 479a1af the coarse window came one clock late at about 3 % of the 8-lane
       points, counted with an instrumented copy of the read model outside the repository.

Checks not run or limited
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Reason
   * - Accuracy checks at 20 dB with the loops closed (``acc_closed``)
     - The timing loop can slip a cycle inside a sector at 20 dB, and the harness then counts
       the rest of the track at the written position. ``acc_closed`` runs seed 1, which passes.
       Seed 3 slips and fails (Accuracy measurement, Known limits).
   * - Defect sweep and ``rd_preamble_defect`` (``make acq_defect``, ``make acq_defect_model``)
     - Phase lock at the end of the gap field is not judged on a defect point, and the drift is
       taken from the end of the gap field, so a slip before mark B that the format unit then
       frames on mark B is not counted as a slip. The read model and the testbench draw different
       noise, so a point that the model misses rarely fails on the design.
   * - Acquisition at a fixed sampling phase
     - The random-phase tests (``rd_acq_corners``, ``rd_acq_swing``, ``make acq``) seldom read a
       sector whose first sample lies half a bit from the bit centres, where ``make
       acq_gain_phase`` finds most 8-lane phase-lock misses. Only the model sweep, the three
       points of ``rd_acq_gain_phase_8`` and the one of ``rd_acq_gain_phase_4`` read fixed phases.
   * - Slot-table proof (``dv/formal/mgr_slots``)
     - Bounded at 15 clocks. ``abc pdr`` gave no result in 15 minutes. The proof assumes that the
       passes of a sector end before its stop time, which the deadline arithmetic ensures.
   * - Path-metric proof (``dv/formal/sd_pm``)
     - Run at reduced widths only (6-bit path metrics, step metrics of at most 10), which keep
       the margin below half the modulo range of the full widths. It has not been run at the
       full widths.
   * - FDTS proof (``dv/formal/fdts``)
     - 3-bit samples at the targets [3, 0, -3] and [2, 1, -3] only, because runs with free taps did
       not end in 20 minutes. ``fdts_planes`` and the bound checker cover the full widths.
   * - Read gate in the first clock after a soft reset
     - Tested in ``fmt_reset_*`` only. No top-level test raises a read gate in that clock.
   * - Write gate in the first clock after ``rst_n``
     - No top-level test. ``ctl_reset_*`` holds both gates across the reset instead.
   * - Decoder full at a reset (``ctl_reset_busy_*``, ``ctl_soft_reset_busy_*``)
     - Three sectors are in flight by construction, but no check shows that all three LLR slots
       are held when the reset comes.
   * - Framing after a gate in the first clock after ``rst_n`` (``rd_reset_first_gate_*``)
     - Cannot be reached with a loaded zone. ``rst_n`` returns both banks to their reset values, a
       load needs a ``NEXT_ZONE`` write after the reset, and a gate during the load reports
       ``ZONE_NOT_READY``. The test passes with the reset zone values.
   * - Phase drift within 6 codes over 60 sectors (``lms_long_run_8 +seed=2 +sectors=60``)
     - One sector of the 60 drifts 6.67 codes at 2d879e2, stale (759bb0c), 0.67 code over the
       limit, and the next largest drift is 5.64 codes. With the least-squares factory taps, on a
       copy of the models, the same run gives 6.25 codes (5.92 at 39f681e). With ``+seed=2`` the
       4-lane build gives 4.97 codes, and with ``+seed=3`` the 8-lane build gives 5.48. The CI
       setting (20 sectors, seed 1) gives 4.77 codes at 8 lanes and 4.43 at 4 lanes.
   * - Sparse-data band-edge margins of the timing loop
     - The phase margins at 3/8 and 1/2 of the lanes carrying a level assume random data's slope
       per lane and have not been measured.
   * - LDPC decoder below ``Z`` 256 (``ldpc_decoder_z8``)
     - A job that decodes to another codeword is reported and not counted as an error (seen once
       at ``Z`` 32, 2 bits away). At full size it is still an error.
   * - STAT read right after a snapshot (``ctl_stats_snapshot_*``)
     - Six STAT registers are read in the clock after the ``STATS_CTRL`` access. GOOD,
       UNCORRECTABLE, OVERRUNS, ERASED_BITS, LOCAL_ITERS, SECOND_GLOBAL, CORRECTED_BITS and the
       iteration histogram are not read there with a count other than 0, and STAT_DEFECTS is not
       checked.
   * - Pause of a read packet cut by a soft reset
     - The interface gives up to 3 clocks, the largest pause seen. No test sweeps the reset
       against the drain of the decoders to bound it.
   * - Known bits in stimulus
     - ``syn/gls/acs_vectors.c`` and the ``sd_short`` bench build their input frames from the NRZ
       of the mark B tail in one polarity. Only the inputs use it, so their checks are not wrong,
       but they read the other polarity nowhere.
   * - Decisions at the start of a read sector
     - The FDTS chooses the track level ahead of a sector from samples 0 to 2, or from the first
       transition when its start stays open (:doc:`units/fdts`, Sector start). The level test
       assumes x(-1) = x(-2), so a gate that rises inside the preamble starts from the nearer
       level. This has not been tested. An open start takes its level from the first sample that
       reaches the scan bound, so noise of that size ahead of the first transition (48 on
       [3, 0, -3]) sets a level by chance. The scan reads the level as on a DC-free target. On
       another target the start opens only on a window of zero samples or one that noise makes
       fit both levels, and the first sample at the bound can then belong to the flat track. Its
       sign gives the wrong level when g0 + g1 + g2 has the sign of the first nonzero tap. No test
       reads such a sector after a flat track.
   * - Windows at the edge of a sync mark
     - The sign test rejects a window that holds 16 or more mark bits and the shape test one with 7
       to 12 bits of mark A. A window that ends in up to 6 bits of mark A still passes and reads up
       to about 1 dB low, because those bits form groups of the 2T shape at another phase. This
       was checked outside the repository on an ideal PR4 channel only.
   * - Gate qualification netlist (``gate_qual``)
     - ``overlap_event`` is not checked, so a stuck overlap flop passes.
   * - Detector BER of ``rd_lms_accuracy_8``
     - The test passes, but its detector BER at 23 dB lies above that of the fixed-point chain
       in ``make accuracy`` (Accuracy measurement, Known limits). The gap is not explained beyond
       the few errors counted and the different channel seed.
   * - Design write ahead of a read
     - Most read tests take their track from the write model (:doc:`verification`, Seed length),
       so a write fault that only a read of many sectors would show is less likely to be caught.
   * - Read status drop at the top level
     - Only the drop of ``OVERRUN`` records is reached at the top level. The drop of a captured
       sector is tested in ``mgr_status_lost`` alone.
   * - Gate-level runs of the full builds (``make -C syn gls-top``)
     - 11 mapped units of ``crz_rdc4`` in three runs, seed 1 only, on the RTL of 58c751e. The
       sector manager (280,918 cells) and the decoder (629,942 cells) have not run at the top
       level, and the register block, gate, status merge and gain loop have no module of their
       own in the group netlists.
   * - Front-end reset check at the top level (``make -C syn gls-top``, ``misc`` group)
     - ``acq_flag`` of ``u_frontend`` is unknown for one clock after reset, because it is formed
       from pipeline registers without reset. Its only consumer masks it while the samples are not
       valid, and the front-end piece leaves it out of its own check for that reason.
   * - Gate-level runs of the pieces
     - The 4-lane manager tests and ``control_zones`` cannot run on the netlists, and the one-slot
       LLR buffer runs its Icarus testbench only. The BMU and SOVA runs place only the slice or
       row netlist in ``sd_live_8``, so the rest of those pieces is checked by the reset check
       alone. The 4-lane soft-detector pieces have not run.
   * - Reset check of the timing loop (``make -C syn gls-xstart-crz_timing_loop_syn``)
     - The present layout netlist passes the Icarus run with no unknown control clock, and the
       reset proof passes beside it. Synthesis can clear an integrator or phase flop of this piece
       through a term that ANDs the flop's output with its inverse, which three-valued simulation
       cannot settle (:doc:`layout`, Gate-level runs), so the piece keeps the proof. The top-level reset check of ``make -C syn gls-top`` has no proof beside it and
       has not been run on the present netlist.
   * - Reset check of ``crz_loop_acq_window_syn``
     - Leaves out ``window_like``, ``window_balanced`` and ``gain_steady``, because a sliding sum
       never loses an unknown sample in simulation.
   * - Gate-level timing
     - Every gate-level run is at zero delay, because the flow writes no SDF.

Layout
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Full-size synthesis (``make synth``)
     - Does not fit in 24 GB. Each build is synthesized in groups of units with the rest stubbed
       (``make -C syn synth-units``), so paths across a group boundary are timed only to or from
       a stub register.
   * - 4-lane equalizer with the LMS projection
     - Not synthesized with the projection, so its ``crz_rdc4`` unit row is stale.
   * - Layout results under the present constraints (``make pnr-<piece>``)
     - 26 of the 35 pieces pass layout and sign-off with their present RTL (:doc:`layout`, Layout
       results), and the gate-level table there gives the runs of their layout netlists. The BMU
       and SOVA layout netlists run the reset check only, because the flow flattens the slice or
       row module that their unit test places in every engine. The layout netlists of the format
       erase pieces have not run ``fmt_restart_8`` and ``fmt_restart_4``.

       The write path has no layout result (``make pnr-crz_write_path_syn``). Its runs stopped in
       detailed routing, once on memory at 10.2 GB beside other runs, once with 5,059 violations
       at 80 % of the first pass, and once at 10 % of the first pass after two hours beside other
       runs. The read output (``make pnr-crz_read_output_syn``) stopped at the 9 GB address-space
       cap of its run in detailed routing with 2,975 violations, and its next run was stopped in
       global routing. The erase engine (``make pnr-crz_mgr_erase_syn``) stopped unfinished in
       detailed routing with 4,376 violations in the first optimization pass. The decoder at
       ``Z`` 8 needs the machine to itself (about 12 GB) and has not run. The ACS
       (``make pnr-crz_sd_acs_syn``) came out of global routing at -11.4 ps of setup slack at the
       slow corner without a repair margin, and at +28.8 ps with the 30 ps margin and the last
       repair pass that ``syn/config.mk`` now gives it (0660193). Both runs were stopped in the
       first optimization pass of detailed routing, with 6,666 and 6,769 violations left after the
       first pass, the second once by the out-of-memory killer beside other runs. The LLR writer
       (``make pnr-crz_mgr_llr_write_syn``) was stopped in detailed routing with 7,617 violations
       after the first pass. The soft detector's window piece and the slot table and LLR buffer
       pieces of the manager have not run under these constraints. None of these pieces has a
       finished layout under the present constraints.
   * - ``crz_sector_manager_syn`` (``make -C syn synth-crz_sector_manager_syn``)
     - The whole manager at ``Z`` 8 and 2 LLR slots is 61,682 cells, above the cap, so the manager
       is laid out sub-unit by sub-unit. The 16-entry descriptor queue (9,741 cells) and the
       16 erasure ranges kept per slot are not reduced by ``Z`` or the slot count.
   * - ``crz_mgr_slots_syn`` (``make pnr-crz_mgr_slots_syn``)
     - Failed hold repair in clock-tree synthesis at the buffer cap (-143 ps) with port delays
       from the ideal clock edge under the former port constraints,
       with about 2,800 input ports feeding flops directly. It has not run under the present
       constraints.
   * - ``crz_mgr_llr_buffer_syn`` (``make -C syn synth-crz_mgr_llr_buffer_syn``)
     - -389.6 ps before placement, from the ``rd_col`` port through one unbuffered cell that
       drives an address bit of all 55 parity macros (1,754.5 ps at WC), with ``rd_en`` and
       ``rd_slot`` close behind. The write ports take the 10 % budget, because a writer's flop
       drives them directly. Placement repair should buffer that net, but the piece has not been
       laid out to show it.
   * - ``crz_loop_acq_syn`` (``make -C syn synth-crz_loop_acq_syn``)
     - -245.8 ps before placement, from ``acq_flag[5]`` to ``u_fit/estimate``. At 106,345 cells
       the whole estimator is synthesized only, and its sub-units are the pieces. Both figures are of
       the tree before the second fit pass and the earlier gain load, and were not measured again.
   * - ``crz_loop_acq_fit_syn`` (``make -C syn synth-crz_loop_acq_fit_syn``)
     - 54,260 cells, above the 40,000-cell cap, and -35.4 ps before placement, from
       ``clock_flag`` through the ``estimate`` adder to ``estimate[21]`` (95151b2). The tree
       before the 3/8-bit fit limit gives 53,854 cells and -26.8 ps on the same path, whose logic
       the limit does not change, so the 8.6 ps is taken to come from the mapping and has not
       been traced. ``clock_flag`` is an OR of the front end's ``acq_flag`` formed in the window
       sub-unit, so the path crosses sub-units without a register and needs one or a split
       budget. The fit is one module with no replication to reduce. Synthesized only.
   * - ``crz_sd_window4_syn`` (``make -C syn synth-crz_sd_window4_syn``)
     - 40,798 cells, above the cap, with nothing to reduce in replication. Synthesized only.
   * - ``crz_equalizer_syn`` (``make -C syn synth-crz_equalizer_syn``)
     - 173,234 cells at 5 lanes, about 106,000 of them in the LMS, whose projection does not
       shrink with the lanes. Not laid out until the LMS is split.
   * - ``crz_format_syn``, ``crz_format_syn_4``
     - 55,583 and 45,352 cells whole, so each build is laid out in three pieces (the unit's own
       logic with preamble and sync, the frame delay line, the erasure range builder). The frame
       ring is below the 4,096-bit macro threshold and maps to flops (17,530 cells at 8 lanes).
   * - Units without a laid-out piece
     - The sample buffer, replay reader, status and descriptor queue and retained slot of the
       sector manager are only in the whole-manager piece, which is above the cap. The live
       dispatch and reorder of the soft detector (``SOURCE`` 0) have no piece
       (:doc:`layout`, Units without a piece).

Design limits
-------------

These are properties of the design, described on the unit pages.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Limit
     - Where it is described
   * - Read status queue of 16 descriptors, statuses lost under a long read-data stall
     - :doc:`units/sector_manager` (Records and descriptors, Operating limits)
   * - Re-decode waits for a gap in the live traffic
     - :doc:`units/sector_manager` (Operating limits)
   * - Reset iteration caps shared by both builds
     - :doc:`units/sector_manager` (Reset caps)
   * - 4-lane second-pass allowance rests on measured detector latencies
     - :doc:`units/sector_manager` (Operating limits)
   * - Write status queue of 4
     - :doc:`units/write_path` (Status queue)
   * - ``s_axis_wr_tready`` low for up to 19 clocks after a soft reset
     - :doc:`units/write_path` (Data input and buffer)
   * - Reset zone values do not load the ADC for the accuracy, so software must program every
       zone
     - :doc:`units/equalizer` (ADC loading)
   * - Decision loop round trip of 27 clocks (8 lanes) and 33 (4 lanes)
     - :doc:`units/loops`
   * - A frozen-loops retry reads good only while the held frequency is within 3 ppm of the track
     - :doc:`units/loops` (Frozen-loops retry)
   * - Fewer wrong decisions to a false sync next to the marks on transition bits
     - :doc:`units/format` (Late detection)
   * - Third entry of the read output column queue is never written
     - :doc:`units/read_output` (Operating limits)
