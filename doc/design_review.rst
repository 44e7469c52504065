Design review
=============

Each row below is a concrete case worked through the architecture, or found by reading the
architecture against the requirements. A row gives the failing case, its severity, the fix or the reason for none, and the test or run that
covers it. A test named here is in ``dv/``. Where the covering test does not exist or does not
pass, the row says so, and the gap is also listed in :doc:`known_issues`.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Sector N fills its LLR slot near clock 4,920. A first decode of 9 iterations and a replay
       leave no time before sector N+3 needs the slot, and sending data from the LLR slot drops
       N+3 as an overrun without any controller stall.
     - Critical
     - A two-slot output buffer frees the LLR slot when decoding ends. The decoder takes the ready
       job with the earliest deadline, and a job stops at its cap or at the last stop that meets
       its deadline. The schedule is in :doc:`units/sector_manager`.
     - ``mgr_deadline``, ``mgr_deadline_4``, ``mgr_order``, ``mgr_replay``, ``mgr_replay_4``,
       ``mgr_edf`` (unit level), ``ldpc_decoder`` (overlapped jobs), and at the top level
       ``rd_deadline_8`` and ``rd_deadline_4`` (every sector failing its first pass, back to
       back, no overrun, statuses in order) and ``rd_retry_extended_8``. With the loops closed,
       ``rd_deadline_8`` requires the second pass to get at least the 3 iterations that the
       architecture budgets for this case, and ``rd_deadline_4`` at least 4. The counts are in
       :doc:`results`.
   * - A soft reset with a read packet half sent, the decoder full and a gate high left the
       packet without TLAST, dropped TVALID without a handshake, lost three statuses and let the
       high gate produce nothing.
     - Critical
     - A started read packet is padded to TLAST, every gate owed a status gets ``ABORTED``, write
       data is discarded only if a packet was partly accepted, and a gate high at the end of the
       reset is ignored until it falls.
     - ``out_sector`` (soft reset mid-packet), ``write_path`` (soft reset mid-write and between
       packets), ``mgr_reset``, ``fmt_reset_8`` and ``fmt_reset_4`` (a gate in the first clock
       after each hard and soft reset, and a decision sector whose gate was aborted, which gives
       no record), ``sd_reset_8``, ``gate_qual``
       (masking after either reset), ``ctl_soft_reset_8``, ``ctl_soft_reset_4``, ``ctl_reset_8``,
       ``ctl_reset_4``, and ``ctl_soft_reset_busy_8``, ``ctl_soft_reset_busy_4``,
       ``ctl_reset_busy_8``, ``ctl_reset_busy_4`` (top level, three sectors in flight, a read
       packet stalled half way and a write packet half accepted, the third gate held high across
       the reset, an APB access and a write-data handshake in the first clock after it, then
       three sectors read). No top-level test raises a read gate in the first clock after a soft
       reset, and no test checks that the decoder is full when the reset comes
       (:doc:`known_issues`).
   * - A 128-bit asperity with guard bands covers the only sync mark on every revolution, and a
       preamble phase measured on flagged samples loads a large frequency error.
     - Major
     - A second sync mark follows after a gap longer than the longest erased span. Erased bits
       are left out of the sync distance. Acquisition uses unflagged samples only.
     - ``fmt_missed_8``, ``fmt_missed_4`` (mark A erased, framed by B), ``rd_asperity_sync_a_8``
       and ``rd_asperity_sync_a_4`` (top level, loops closed). The acquisition part is built
       (flagged clocks leave the fit) and tested by ``rd_asperity_preamble_8`` and
       ``rd_asperity_preamble_4``. See also "Defects in the acquisition fields" below.
   * - A zone switch between back-to-back sectors gave sector N the next zone's predictors, and
       N's replay ran with a reloaded shadow bank.
     - Major
     - The bank travels as a tag with the samples through the live units. Each sector's context
       carries the parameters that replay, decoder and output need.
     - ``control_zones``, ``control_banks`` proof, ``ctl_zone_switch_8`` and ``ctl_zone_switch_4``
       (write side, a zone table rewritten under a sector changes only sectors after the next
       load), ``rd_zone_switch_8`` and ``rd_zone_switch_4`` (two back-to-back sectors in zones
       with different targets and predictor tables, both equal to the model).
       ``rd_zone_switch_replay_8`` and ``rd_zone_switch_replay_4`` read three sectors in zones
       0, 1 and 0. The first fails its first pass and is replayed after bank 0 has been reloaded
       with a zone 0 that was rewritten under it (other target and predictors, second-pass cap
       1), and its status, second-pass iterations included, must equal the model's.
   * - Sectors M and M+1 both fail. M's retained samples are replaced by M+1's and then
       overwritten, possibly under a re-decode.
     - Major
     - The retained slot stays until software releases it and is locked during a re-decode. A
       later failure reports that it was not retained. A re-decode names the sequence number and
       is refused on a mismatch.
     - ``mgr_retain`` (two uncorrectable sectors with traffic, a re-decode of the first, a
       wrong sequence number) and ``rd_redecode_8`` (re-decode under back-to-back live reads, a
       wrong sequence number refused, no live sector lost), ``rd_uncorrectable_pair_8`` and
       ``rd_uncorrectable_pair_4`` (two uncorrectable sectors in a row, only the first retained,
       a re-decode of the second refused).
   * - Two block columns sharing one double-width APP word lose an update when layer 3 reads the
       word before layer 2 writes it back.
     - Major
     - The APP memory is banked on block columns, with a bank-aware layer order, a write buffer
       and a pending bit per column. No word holds two columns.
     - ``ldpc_app_mem``, ``ldpc_decoder`` (bit-exact against the model), and the assertion in
       ``crz_ldpc_app_mem_checker`` that no read returns a value older than the last write.
   * - The last window had only a 16-bit postamble after it, and the replay's first window had
       no samples before the first data bit.
     - Minor
     - The postamble is 24 bits. Each sample slot holds samples from the last 24 bits of sync
       mark B through the postamble, and the trellis starts and ends on those known bits.
     - ``sd_live_8`` and ``sd_replay_8`` (both sector edges, erased edges, against the model).
       ``sd_replay_zero_8`` and ``sd_shared_zero_4`` replay sectors with zero a-priori input and
       require every LLR, first and last windows included, to equal the live pass of the same
       frame. ``rd_redecode_8`` and ``rd_uncorrectable_pair_8`` match the model's status and data
       for a re-decode, which runs with zero a-priori input.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Gates and packets are paired by arrival order only. After an underrun, every later gate
       writes the previous sector's data with a good status.
     - Critical
     - Each accepted write gate is paired with exactly one packet. The packet of a gate that
       underruns, is ignored or is cut short is discarded through its TLAST. After a soft reset,
       data is discarded only if a packet was partly accepted.
     - ``write_path``, ``write_path_4`` (underrun before and during a packet, ignored gate, early
       fall, soft resets), ``wr_errors`` (top level).
   * - In extended-cap retry, two younger sectors take both output slots while an older one is in
       replay, so the older one can never be written and reads hang.
     - Critical
     - A job may take an output slot only if its sector is the oldest unfinished one, or the
       oldest already holds a slot, or both slots are free. A replay starts only if it and a final
       decode can meet the deadline, otherwise the sector is reported uncorrectable.
     - ``mgr_replay``, ``mgr_replay_4``, ``mgr_deadline`` (unit level).
   * - A re-decode of the retained sector takes the third LLR slot and the replay detector, so a
       live sector is dropped as an overrun.
     - Major
     - The rule is in :doc:`units/sector_manager`: a re-decode has the lowest priority for every
       shared resource and is cancelled when a live sector needs one.
     - ``mgr_retain`` and ``rd_redecode_8``: the re-decode is cancelled by every live grant
       and no live sector is dropped.
   * - ``clk`` must follow the phase code, so a zero-phase start of 64 codes shortens one clock
       period by 147 ps, which static timing at a constant period never sees.
     - Major
     - The interface states that ``clk`` is the interpolated sampling clock divided by
       ``LANES``. The timing loop limits the phase-code change to 2 x ``LANES`` codes per clock
       (one eighth of T in either build), so the shortest period with a 1000 ppm offset is
       2.314 ns, carried as 40 ps of setup uncertainty in ``syn/constraint.sdc``.
     - The SDC uncertainty is in every layout run. The step limit is asserted in
       ``crz_loops_checker`` in every clock but those of ``rst_n``, soft channel resets included,
       and exercised by a moving code in ``loop_random_8``, ``loop_random_4`` and every
       top-level read test with closed loops. The top-level bench checks it on
       ``afe_phase_code`` in every clock, and ``rd_soft_reset_phase_8`` and ``_4`` issue a soft
       reset with the code between 32 and 96.
   * - The pending zone bank is refilled while the previous sector's tag is still in the live
       units, or a gate takes a half-loaded bank.
     - Major
     - A load into a bank waits until no live sector uses it, counted by gate starts and
       releases. A gate that rises while a requested load is incomplete is ignored with
       ``ZONE_NOT_READY``.
     - ``control_zones``, ``control_banks`` proof, ``gate_qual``, ``ctl_zone_switch_8``,
       ``ctl_zone_switch_4``.

Acquisition redesign
--------------------

These rows come from the review of the acquisition plan against the latency budget of the
8-lane preamble and the slips of the closed loops.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The first window is on ``adc`` in clocks 5 to 8 and its first moved code is in clock 17,
       so the zero-phase start lands after the 8-lane preamble by construction, and one early
       window at 1000 ppm is already 0.13 T off at the last preamble bit.
     - Critical
     - The coarse window starts with the preamble and is judged on its own raw hits, with no
       look-ahead. Its half-bit correction has its last code step 11 clocks after the window
       end (clock 14 with the preamble on ``adc`` from the start clock). See "Timeline" in
       :doc:`units/loops`.
     - ``loop_acquire_8`` and ``loop_acquire_4`` check the clock of the first moved code and the
       lock of the last preamble clock in every sector (no miss of 320 sectors in seed 1 and one in
       seed 2 at 8 lanes, none at 4 lanes). ``rd_acq_corners_8`` and ``rd_acq_corners_4`` lock the
       phase and the gain at every corner and decode every sector. The 45-point sweep is given
       by ``make acq`` (:doc:`results`).
   * - A frequency from two windows inside the preamble scatters by about 750 ppm and fails one
       sector in eight.
     - Critical
     - Every clock a least-squares fit of phase and frequency over every accepted clock so far,
       with a prior on the frequency, sets the code that reaches the samples 6 clocks after the
       newest clock. It runs on over the gap field and hands its frequency to the loop.
     - ``loop_random_8`` and ``loop_random_4`` compare the codes with a reference written from
       the page in every clock (seeds 1 to 3). ``loop_acquire_8`` and ``loop_acquire_4`` give 54
       to 98 and 45 to 90 ppm RMS of frequency error after the gap field (seeds 1 and 2).
   * - At -6 dB and +1000 ppm, with 45 degrees of phase margin and a 27-clock round trip, each
       100 ppm of frequency left after acquisition costs about 0.6 % T RMS of jitter over the
       data field, and a residual of 1,100 ppm peaks near 0.42 T.
     - Major
     - The fit runs on over the gap field and hands its frequency to the timing loop, which then
       starts with 45 to 98 ppm RMS left in ``loop_acquire``. The round trip stays at 27 and 33 clocks. The integral
       gain is raised for the first 384 updates after the frequency load ("Integral gear" in
       :doc:`units/loops`).
     - ``make acq`` gives the jitter of every point, the -6 dB, +1000 ppm points included, and
       ``make slips`` counts slips over 2,000 cold-started sectors per build and offset
       (:doc:`results`). ``loop_acquire_8`` and ``loop_acquire_4`` hold the frequency error after
       the gap field within 60 ppm mean and 150 ppm RMS per point. ``rd_acq_corners_8`` and
       ``rd_acq_corners_4`` read the -6 dB, +1000 ppm corner against the 3 % T RMS limit. A
       sector whose preamble is lost to a defect acquires on the gap field and the few clean
       preamble clocks, and hands over a larger residual, which the loop does not always pull in
       under 3 % T, so ``rd_preamble_defect_8`` fails (:doc:`known_issues`).
       ``rd_defect_points_8``, ``rd_defect_grid_8`` and ``rd_defect_compare_4`` pass.
   * - A sector at +1000 ppm followed by a read in the same zone on another track at -1000 ppm
       starts 2,000 ppm off when the frequency is carried from one sector to the next.
     - Major
     - Nothing is carried. Every sector start loads the frequency integrator from the zone's
       ``timing.freq_default`` ("Sector start" in :doc:`units/loops`), and the sector acquires
       on its own preamble.
     - ``rd_slips_8`` and ``rd_slips_4`` read a sector at +1000 ppm and then one at -1000 ppm in
       the same zone, and ``rd_acq_corners_8`` and ``rd_acq_corners_4`` read the -1000 ppm
       corners before the +1000 ppm ones. Each gate must lock, stay under 3 % T RMS and not
       slip, and the loop codes must equal the read model in every clock. ``make acq``, ``make
       acq_model`` and ``make slips`` start every point cold.
   * - The zone default loaded in the start clock reaches ``adc`` in clock 5, so a window there
       mixes two gain codes and can be off by several dB.
     - Major
     - The default is not loaded at the start. A window is read against the code applied
       to each of its clocks and is used only when one code was applied to all of them, the
       early windows are averaged, and one gain load lands on the last preamble clock.
     - ``loop_acquire_8`` and ``loop_acquire_4`` read 20 sectors in a row at each gain error,
       12 clocks apart, so every -6 dB sector after the first follows another -6 dB sector. Each
       point must keep its mean gain error at the last preamble clock within 0.5 dB and its RMS
       within 1 dB, and the gain load must move the code a fixed count of clocks after the first
       fit clock. Seeds 1 and 2 give mean errors of -0.17 to +0.17 dB and 0.16 to 0.44 dB RMS.
       ``rd_acq_corners_8`` and ``rd_acq_corners_4`` read -6, +6 and
       -6 dB sectors back to back with no idle gap. ``make acq`` gives the gain error at the lock
       samples at +-6 dB (:doc:`results`).
   * - A +6 dB sector after a -6 dB sector is read 12 dB high at the inherited code, its coarse
       window clips the ADC, and the gain ends the preamble 1.2 to 1.7 dB high.
     - Major
     - The estimator takes each rail sample past the rail before the group sums. With the
       per-sector gain code a preamble is read at most 6 dB high, and a rail sample is taken as
       plus or minus 33 (:doc:`units/loops`, Acquisition tap). A window that stays within the
       rail is unchanged.
     - ``rd_acq_corners_8`` and ``rd_acq_corners_4`` pass. ``loop_random_8`` and
       ``loop_random_4`` overload one sector in four past the rail and compare the codes every
       clock (4 or 5 clipped coarse windows per seed, seeds 1 to 3). A copy of the RTL without the extension
       fails ``loop_random_8``.
   * - At 4 lanes the gain load reached ``adc`` one clock before the last preamble clock, so a
       preamble that starts 1 to 3 samples before a clock boundary had its first lock sample at
       the old code (the model's full sweep missed up to 11 points per seed, all at initial
       phase 0, gain off by 6.5 or 11.4 dB).
     - Major
     - ``GAIN_SPAN`` at 4 lanes is 21, so the 12 windows ending a1 to a1 + 11 are averaged and
       the new code reaches ``adc`` in a1 + 26, 4 clocks before the first lock sample. At 8 lanes
       the coarse window's code is loaded in a1 + 8 from its own register and reaches ``adc`` in
       a1 + 13, 2 clocks before the first lock sample.
     - ``make acq_model`` and the model's gain step sweep (``make acq_steps``), which places the
       preamble at every sample of a clock, lock every 4-lane point, and every gain load of
       ``make acq_gain_phase`` reaches the lock samples in both builds (:doc:`results`).
       ``loop_acquire_8`` and ``loop_acquire_4`` check the clock of the gain load and read
       sectors whose coarse window comes 2 and 4 clocks late.
   * - At 8 lanes a preamble that starts with the second group of a clock left that clock at
       about two thirds of the mean clock energy, the balance test on clocks accepted it, and
       the gain, read from that coarse window alone, landed about 1.2 dB high (``make
       acq_steps``: 107 of 144 points locked).
     - Major
     - The balance is taken on each group of the window's first clock (64 E_g >= 5 SE) besides
       each clock, as at 4 lanes.
     - ``loop_random_8`` starts one preamble in three inside a clock and counts the windows
       that the group test keeps out and the clock test would pass (2 to 6 per seed). A copy of
       the RTL with the clock test alone fails ``loop_random_8``. ``make acq_steps``: see
       :doc:`results`.
   * - With the groups tested in every clock of the window, one group of 4 samples that read
       low in the noise kept clean windows out. A preamble read 12 dB low lost its gain
       (``make acq_model``, 8 lanes, -500 ppm, -6 dB, 11.5 dB low at the lock samples), and
       a sector at the nominal level came within 0.005 T of a slip (``make slips``, 8 lanes,
       +1000 ppm, sector 1662).
     - Major
     - Erased track can only lead a window, so the groups are tested in its first clock alone.
     - ``make acq_model`` and ``make slips``, whose figures are in :doc:`results`.
       ``loop_random_8`` fades one early preamble group in one sector in four
       and takes 4 to 8 coarse windows per seed with a weak group after the first clock. A copy
       of the RTL that tests every group fails ``loop_random_8``.
   * - Windows near +-0.5 T were off by about 0.05 T.
     - Major
     - The model's phase sweep (``make acq_phase``) traced it to the first correction
       landing during the lock samples, not to the estimator. The coarse correction
       completes 5 clocks before the preamble ends. The applied phase is read at the code that
       the AFE applies, and the target is rounded to the nearest code. The folded third harmonic
       (up to 0.015 T on the coarse angle) is not removed and is listed in
       :doc:`known_issues`.
     - ``make acq_phase``, on the model only.
   * - About one sector in 76 slips a cycle at 23.5 to 24 dB with the loops closed. The
       open-loop model of the timing loop with its round trip (27 and 33 clocks) leaves the
       acquire shifts 14 degrees of phase margin at 8 lanes. With track shifts 2, 8, ``make
       slips`` finds one slip from the shifts and one from a coarse window on erased track
       (8 lanes, +1000 ppm), and ``rd_k_run_8`` slips at -1000 ppm.
     - Critical
     - The shifts are 1, 6 to acquire and to track, which keep at least 50 degrees in both
       builds ("Loop gains" in :doc:`units/loops`), and a coarse window needs every clock at
       five eighths of its mean energy. The detector slope was measured on the read model (755
       against 768 per bit period and lane computed).
     - ``make slips`` (2,000 sectors per build and offset on the model) finds no slip
       (:doc:`results`). ``rd_k_run_8`` passes. ``make accuracy`` meets its target with these
       shifts (:doc:`results`).

Defects in the acquisition fields
---------------------------------

These rows cover a thermal asperity in the preamble or across mark A with the loops closed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With the loops closed at -500 ppm and +2 dB, a sector whose mark A is covered by an
       asperity misses both marks. Its flags erase mark A, and mark B is read after the timing
       has slipped or never locked.
     - Major
     - The slip belongs to the window design of the loops. The fit over the preamble and the
       gap field leaves flagged clocks out (:doc:`units/loops`), so the timing holds across the
       asperity. The erased bits leave too few mark A bits for a match, and mark B frames the
       sector in window A. At 8 lanes one error event of the target inside mark B can put
       that mark beyond the limit too, so the marks are matched on transition bits, where such
       an event counts as 2 differences ("Sync search" in :doc:`units/format`).
     - ``rd_asperity_sync_a_8`` and ``rd_asperity_sync_a_4`` pass, the asperity sector framed on
       mark B. ``fmt_window_8`` and ``fmt_window_4`` (mark B moved through the gap field with mark A
       erased) and ``fmt_flagged_8`` and ``fmt_flagged_4`` (an asperity across mark A that starts
       just after the detection) check the framing at unit level.
   * - An asperity over the preamble leaves no clean window for the coarse acquisition, and the
       run that the format unit detects after it says nothing about where the preamble started.
     - Major
     - The loops take the coarse window and the fit on the gap field ("Without a coarse window"
       in :doc:`units/loops`). The format unit flags a detection that follows erased bits. Its
       sector keeps window A, so mark B frames it when mark A is unreadable, and a forced frame
       is placed at bit 360 instead of being placed by the run ("Flagged preamble" in
       :doc:`units/format`).
     - ``fmt_flagged_8`` and ``fmt_flagged_4`` (erased spans over the start, middle and end of
       the preamble, erased gate leads, forced frames). ``rd_asperity_preamble_8`` and
       ``rd_asperity_preamble_4`` pass on the continuous fit, framed on mark B at 8 lanes and on
       mark A at 4 lanes. The fix does not hold at every defect position: the second fit pass
       over the gap field and the clean preamble clocks can hand over a frequency that the loop
       does not pull in under 3 % T, so ``rd_preamble_defect_8`` fails and the defect sweeps
       miss points (:doc:`known_issues`).

Found in verification
---------------------

These cases come from the slot-table proof, the planted faults, the comparison of the manager,
the decoder and the model against the specification, and the closed-loop read tests.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A record without data, or a dropped record, that arrives in the clock in which the last
       LLR of its sector is stored leaves the LLR slot held for ever, so the manager works with
       one slot less until a soft reset.
     - Major
     - The record frees the slot also when the last LLR is stored in the same clock.
     - ``mgr_slots`` proof, ``a_free_by_deadline`` in ``crz_manager_slots_checker``
   * - An erase pass can start in the clock in which its LLR slot is released, when a waiting
       sector expires or when a grant cancels a re-decode that waits for its pass. The engine
       then zeroes LLRs of a freed slot, possibly of the next sector, and when a pass on a
       cancelled re-decode ends, it frees the slot of the live sector granted there in the
       meantime, so that sector is lost.
     - Major
     - A pass that starts in a clock owns its slot in that clock, so no release frees it, and
       no pass starts for an expired sector.
     - ``mgr_slots`` proof, ``a_erase_slot_owned`` in ``crz_manager_scheduler_checker``
   * - With the reset caps of 8 and 4, a failing 8-lane first pass never leaves time for the
       replay, so no sector gets a second global iteration unless software lowers the
       first-pass cap.
     - Major
     - The first-pass cap resets to 4 in both builds (:doc:`units/sector_manager`, Reset caps).
     - ``rd_replay_8``, ``rd_replay_4`` at the reset caps
   * - A first-pass cap of 0 is timed as 152 clocks by the manager and run as a cap of 1 by the
       decoder and the model, so the manager can ask for an extrinsic that leaves no room for
       the replay.
     - Minor
     - The manager times a cap of 0 as a cap of 1, as the specification states.
     - ``mgr_cap_zero``, ``mgr_cap_zero_4``
   * - Planted fault M37, which holds the format unit's ``s1_valid`` high during reset, survived
       every format test. The extra word of zeros that it passes on after each reset could have
       armed the preamble detector, filled the sync history or started a frame search.
     - Minor
     - None needed. The extra word carries no sector start, so the detector stays disarmed, the
       next sector start erases the sync history, the delay line is written with the same zeros,
       and the sector state stays idle until the word has left the pipeline.
     - ``fmt_mutant_m37`` proof (unbounded, 8 and 4 lanes)
   * - One error event of the [3, 0, -3] target in each sync mark, which inverts a run of 6 to 10
       code bits, put the mark beyond ``sync_max_distance`` = 4, and the sector reported
       ``SYNC_MISSED`` with the loops locked (``rd_postamble_fall_8``, ``rd_asperity_sync_a_8``).
     - Major
     - The marks are matched on transition bits ``c(b) xor c(b-1)``, where one event changes 2
       bits whatever its length (:doc:`units/format`, Sync search). The false-sync bound on
       random data stays at 7.1e-3 per detected sector.
     - ``fmt_events_8``, ``fmt_events_4`` (events stepped through either mark), ``fmt_mark_b_8``,
       ``fmt_mark_b_4`` (limits counted in transition bits), ``rd_postamble_fall_8`` and
       ``rd_asperity_sync_a_8`` (every sector framed, design equal to the model)
