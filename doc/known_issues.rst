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
       1.1 dB off, against the 1 dB criterion. The corner tests (``rd_acq_corners_8``,
       ``rd_acq_corners_4``, listed) lock the phase at all 4 points and decode every sector, but
       miss the gain at the two +6 dB points, which follow a -6 dB point (see "Gain after a
       sector 12 dB apart" below).
   * - Timing closure of the full design at 425 MHz
     - Measured before placement only, unit by unit, and laid out for three blocks. The full design
       does not fit in the machine's 24 GB, so each build is synthesized in groups of units with
       the other units stubbed (``make -C syn synth-units``, :doc:`results`). Paths across a
       group boundary are timed only to or from the stub registers, the runs use the flow's area
       mapping script, and the macro address nets are not buffered. The loops pass after the
       retiming of the fit (``GROUPS=loops``, ``u_loop_acq`` +358 ps at 8 lanes, +401 ps at 4 lanes).
       The 8-lane equalizer with the LMS projection passes (+710 ps, ``GROUPS=datapath``), and its 4-lane form was not run again. The ``decoder`` group was not run again for the area account. Of the layout
       pieces of :doc:`layout`, the 8-lane FDTS passes sign-off (``make pnr-crz_fdts_syn``) and
       the modulation blocks passed with the earlier flow. The register block layout
       (``crz_control_syn``) was stopped in detailed routing, with +461 ps of setup slack and no
       negative slack after clock-tree synthesis. The sector manager, the decoder slices, the ACS
       and SOVA, the loops and the remaining units have not been laid out, and the manager
       pieces cannot be reduced in their lifting size, because ``LDPC_Z`` and ``LLR_SLOTS`` are
       package constants rather than parameters.
   * - CI time on a 2-core machine
     - Missed. The last cold ``.ci/run`` (fresh clone, empty ``HOME``, cold ``ccache``, on the
       8-core machine with two synthesis runs beside it) used 140 CPU-minutes (7,923 s user and
       483 s system) in 23 minutes, against the budget of 100 and the 201 of the run before. On 2
       idle cores that is at least 70 minutes of the 2-hour limit. The whole-chip tests share one
       binary per lane count, planted-fault copies reuse the test build through ``ccache``, and
       the equalizer and loop unit tests share binaries (:doc:`results`). The rest is mostly
       whole-chip seeds (about 30 CPU-minutes), unit builds (about 25), the two whole-chip
       builds and the planted faults, and no test, proof or planted fault was dropped.
   * - Long-run gain wander under equalizer adaptation
     - The model's long runs with every loop closed and the main-sample amplitude held
       (``lms_long_run_8``, ``lms_long_run_4``, seed 1, listed) keep the phase within 6 codes and
       the tap energy within 0.03 dB, but the 512-bit average of the gain code wanders by 4.00
       codes in one of the 20 sectors at either lane count, against the bound of 3. With the
       earlier loop design the 8-lane run met the bound at 3.00. Within a sector the gain code
       climbs steadily rather than wandering, and it climbs by as much with the LMS switched off,
       which points at the gain loop settling from its acquired value toward its zero-forcing
       level and not at the LMS.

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
   * - Area of the acquisition estimator
     - After the retiming that closed 425 MHz, ``crz_loop_acq`` holds 117,671 cells at 8 lanes
       (75,982 before the retiming and 6,087 with the earlier window design), because each fit
       output takes three wide products of look-ahead coefficients and the weight multipliers
       besides. The observation path could be made narrower, which has not been tried.
   * - Read tests with closed loops
     - Every read test runs with the gain and timing loops closed except the frozen-loop retry
       tests. In ``rd_deadline_8`` (seed 1) every sector frames on mark A, and the fewest
       second-pass iterations are 4. Its fourth sector stays close to a sync miss, because mark A
       is found at distance 2 while mark B holds an error event of 10 code bits (see "Sync marks
       lost to one error event" below). ``rd_acq_corners_8``, ``rd_acq_corners_4``,
       ``rd_asperity_sync_a_8`` and ``rd_postamble_fall_8`` fail and are listed below. In every read test the loop codes equal the model's in every clock.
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

Failing or unexplained checks
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Reason
   * - Second-pass iterations after the read-output fix
     - The read output used to take 1,276 clocks for the 1,024 words of a packet with the
       read-data port never stalled, because its 16-word FIFO was shorter than the 20-clock credit
       round trip. The FIFO now holds 24 words, and every packet of ``rd_throughput_8``,
       ``rd_throughput_4``, ``rd_deadline_8`` and ``rd_deadline_4`` takes 1,024 clocks (seed 1).
       The status reaches the chip's status port 4 clocks after the last word in these tests,
       against 2 to 3 in :doc:`units/read_output` (Latency). ``rd_deadline_8`` now passes, with the
       design's stopped second passes within one layer of the model's.
       ``rd_redecode_erased_8`` still fails (listed). Its second passes of sectors 1 and 2 stop
       after 3 iterations where the model reports 4, the design's data equals the model's decoder
       after 31 to 45 layers against the model's 52 and 51, and its packets take 1,427 to 1,527
       clocks. ``rd_deadline_4`` now fails (listed). The design's stopped second passes run 2 to
       7 layers beyond the model's, and sector 2 reports 15 iterations where the model reports 14.
       The model starts each packet 8 clocks after the read output takes the sector, while the
       design's pipeline (two column reads, the extraction stage and 17 decoder stages) puts its
       first word about 24 clocks after. This has not been ruled out as the cause. The cases are listed with their clocks in "Read-chain cases against the
       specification" at the top of the tree.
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
   * - Jitter over the longest k run at -1000 ppm
     - ``rd_k_run_8`` passes, but its sector at -1000 ppm gives 3.70 % T RMS of jitter, over the
       3 % target. The test does not check jitter, and no sweep point of ``make acq`` (at most
       2.31 %) covers the longest k run.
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
