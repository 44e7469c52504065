Verification
============

The design is checked against reference models written from this specification. Where a model
and the RTL disagree, the specification decides which one is changed.

Reference models
----------------

.. list-table::
   :header-rows: 1

   * - Model
     - Location
     - Used by
   * - Bit-exact write path: CRC-32, modulation encoder and decoder, LDPC encoder, sector layout,
       precoder and precompensation
     - ``dv/model`` (C, called over DPI)
     - write-path unit and top-level tests
   * - Bit-exact read side: front end, equalizer, FDTS/DF, loops, format unit, NP-SOVA, layered
       min-sum decoder, read output
     - ``dv/model`` (C, over DPI)
     - soft-detector and decoder unit tests, top-level read tests
   * - Head and medium, AFE
     - ``dv/model`` (C, over DPI)
     - channel tests and every top-level read test
   * - Floating-point detection chain
     - ``dv/model`` (C)
     - accuracy reference
   * - Register description
     - ``sw/crz_regs.yaml``
     - register tests, header generation

The head-and-medium model follows *The Role of SP in Data-Storage*, sections "Communication
Channel Model for the Read/Write Process", "Media Noise" and "Nonlinearity": Lorentzian or MR
step response, transition position and width jitter, nonlinear transition shift, partial
erasure, and additive noise scaled by the SNR of equation (33) in "Performance Comparison".
Thermal asperities and media defects can be injected at any bit position. The AFE model applies
gain and phase codes two clocks after they change and quantizes to 6 bits.

Test kinds
----------

Every simulation test is self-checking, runs with assertions on and from random initial state
(``+verilator+rand+reset+2`` with unique X initialization), on fixed seeds listed in its
``seeds`` file. A test passes only if it prints ``TEST PASSED`` and exits cleanly. Each test has a
cycle watchdog, so a hang fails the test.

``dv/bin/run_tests.py`` prints one result line for each test:

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
     - Counted as
   * - ``PASS``
     - every seed passed
     - passed
   * - ``FAIL``
     - the build or a seed failed
     - failed
   * - ``KNOWN-FAIL``
     - the test failed and is listed in ``dv/known_failures.txt``
     - neither
   * - ``PASS (listed)``
     - the test passed although it is listed, and should be taken off the list
     - passed, and named on a summary line
   * - ``TIMEOUT``
     - a seed ran past the wall-clock limit (``--timeout``, 900 s by default) and was killed
     - failed

A time-out is kept apart from a failure because it says something about the machine, not about
the design. It fails ``make test`` all the same, and it never kills a planted fault.

The runner takes the CPU time (user and system) of every build and seed from the rusage that
``wait4`` returns for it, which includes every process that it waited for. Its last ``tests:``
line gives the totals of the builds and of the seeds, each with its top-level share, and the
runner's own time. ``run_mutants.py`` adds up the
same figures over the copies it runs. ``make ci`` times each target with the bash ``time``
keyword and prints three ``cpu:`` lines ahead of its ``N passed, N failed`` line. They give the
time of each target, the total, and the split into test builds, seeds, planted faults and other
targets. A target whose time is missing is named there, and no split is given for that run. A
process that its parent never waits for is not counted.

Tests whose file lists expand to the same sources and options share one Verilator binary, and
they differ only in their ``plusargs``. The whole-chip tests of each build share one binary of the
read testbench ``crz_rd_tb`` (file list ``dv/tb/chip_tb.f``). The control, reset and write tests
(``dv/top/ctl_*``, ``dv/top/wr_*``) are benches in it, and each test names its bench with
``+bench=ctl``, ``rst``, ``wr_back_to_back``, ``wr_errors`` or ``wr_status``. ``ctl_wr_benches``
then runs that bench under its clock limit and prints the result, while the read scenarios wait.
A run without ``+bench`` runs the read scenario of ``+scenario``. A bench that is not named stays
idle, and a run that names an unknown bench fails.

Unit benches that test the same design configuration are built together in the same way. A
wrapper module instantiates the benches of one family, and the ``-G`` parameters of the test's
``files.f`` set the configuration (``LANES``), so tests of different configurations keep their
own binaries. In the equalizer and loop families the first bench runs when no ``+bench`` is
given, and the others run when ``+bench`` names them. Every control test names its bench, and a
control run without a known bench fails:

.. list-table::
   :header-rows: 1

   * - Wrapper
     - File list
     - Benches
     - Tests
   * - ``crz_eq_benches``
     - ``dv/unit/eq_tb/eq_benches.f``
     - ``tb_equalizer``, ``tb_eq_lms`` (``+bench=lms``)
     - ``eq_fir_*``, ``eq_lms_*``
   * - ``crz_loop_benches``
     - ``dv/unit/loop_tb/loop_benches.f``
     - ``tb_loops``, ``tb_loops_acquire`` (``+bench=acquire``)
     - ``loop_random_*``, ``loop_acquire_*``
   * - ``crz_control_benches``
     - ``dv/unit/control_common/control_benches.f``
     - ``crz_control_apb_tb``, ``crz_control_regs_tb``, ``crz_control_stats_tb``,
       ``crz_control_zones_tb`` (``+bench=apb``, ``regs``, ``stats``, ``zones``)
     - ``control_apb``, ``control_regs``, ``control_stats``, ``control_zones``

A bench that is not selected keeps its clock stopped, so its design instance stays idle. Note
that the idle instance still settles its combinational logic once at time zero from random
initial state, and that settling can count toward line coverage. A bench that is built on its
own, without the wrapper, runs alone.

The soft-detector benches keep their own binaries. A shared binary contains a copy of the
design's code for each bench, so a planted fault in the detector recompiles twice as much code.

To add a test to a shared binary, you give it a ``files.f`` with the ``-f`` line of the family
list and the same ``-G`` lines as the tests it joins, and name its bench in ``plusargs``. The
runner names each binary by the expanded file list, so equal lists share one build without
further changes. A whole-chip test has exactly two lines in its ``files.f``, ``-f dv/tb/chip_tb.f``
and ``-GLANES=8`` or ``-GLANES=4``. A new read scenario goes into ``crz_rd_tb`` and a new
control or write bench into ``ctl_wr_benches``. A top-level test that lists the RTL itself costs
a whole-chip build of its own (about 10 CPU-minutes with coverage), and ``run_tests.py`` prints a
line that names it.

.. list-table::
   :header-rows: 1

   * - Prefix
     - Scope
   * - ``dv/unit/control_*``, ``ram_*``
     - register block, zone banks, statistics, RAM wrappers
   * - ``dv/unit/mod_*``, ``write_*``
     - modulation code, CRC, write path
   * - ``dv/unit/fe_*``, ``eq_*``, ``fdts_*``, ``loop_*``
     - live read-path units
   * - ``dv/unit/sd_*``
     - soft detector against the bit-exact model
   * - ``dv/unit/fmt_*``, ``mgr_*``
     - format unit and sector manager
   * - ``dv/unit/ldpc_*``
     - LDPC decoder and its APP memory
   * - ``dv/unit/out_*``, ``gate_*``
     - read output, status merge, gate qualification
   * - ``dv/unit/chan_*``
     - channel model checks (SNR scaling, AFE, floating-point model)
   * - ``dv/unit/acc_*``, ``lms_long_run_*``
     - accuracy checks and long closed-loop runs of the read model (:doc:`accuracy`, Checks)
   * - ``dv/top/wr_*``, ``ctl_*``
     - top-level write path, resets, zones, gates and statistics
   * - ``dv/top/rd_*``, ``e2e_*``
     - top-level read path and end-to-end sectors

Seed length
~~~~~~~~~~~

A whole-chip seed costs about 9 CPU s of reset, zone load and drain, and about 5 CPU s for each
sector at 8 lanes when the design writes the sector before reading it, half of it for the write.

Read tests whose case lies on the read side put their sectors on the track from the write model
instead (``+model_write``). Each sector gets the bits of ``crz_model_write_sector``, which the
write and reset benches compare bit for bit with the design's write port, and the bits go onto the
medium in the same lane-wide order and with the same spacing as the design's back-to-back write
gates. No clock passes for the write, so these seeds run about half the clocks. Such a test can
also write 32-bit code words over the sector with ``+write_over``, a list of ``end:word`` pairs
separated by semicolons, where ``end`` is the sector bit of the last code bit and bit 31 of the
hexadecimal word is the earliest bit, as in a sync mark. The word and the bits that it replaces
must hold an even count of ones, so that the NRZ level after the word stays as written. The design's
own write ahead of a read is still run by ``e2e_back_to_back_8``, ``e2e_back_to_back_4``,
``rd_k_run_8`` and ``rd_k_run_4`` (which checks the runs of the written data field on the write
port), ``rd_deadline_4`` and ``rd_redecode_erased_8``.

A test reads the fewest sectors that show its case. Each of the tests below reads the sectors
given, and each checks every sector against the read model and the loop codes of every clock:

.. list-table::
   :header-rows: 1

   * - Test
     - Sectors
     - Why that many
   * - ``rd_closed_plus1000_8``, ``rd_closed_minus1000_8``, ``rd_closed_plus1000_4``,
       ``rd_closed_minus1000_4``
     - 2
     - The second sector is read back to back after the first, with the loop state carried over
       at the frequency offset
   * - ``e2e_back_to_back_8``, ``e2e_back_to_back_4``
     - 2
     - The same, at 0 ppm and at the 4-lane offsets
   * - ``rd_erasure_burst_8``, ``rd_erasure_burst_4``
     - 2
     - The burst lies in sector 1, and sector 0 gives the clean reference
   * - ``rd_status_lost_8``, ``rd_status_lost_4``
     - 20, 19 of them stalled
     - Under the stall the read output, the output register and the 16 queue entries owe 18
       statuses, so the 19th gate is the first whose status is dropped. The one sector read after
       the release shows that no further status is dropped
   * - ``rd_overrun_8``, ``rd_overrun_4``
     - 6
     - The first five sectors are captured and delivered after the stall, and the sixth finds
       every LLR slot held and reports ``OVERRUN``
   * - ``rd_zone_switch_replay_8``, ``rd_zone_switch_replay_4``
     - 3
     - Sector 0 is replayed, sector 1 takes the other bank so that bank 0 can be reloaded, and
       sector 2 reads the reloaded bank
   * - ``rd_postamble_fall_8``, ``rd_postamble_fall_4``
     - 7
     - Five cut gates are one more than the 4 sample slots, so the fifth needs a slot freed by a
       cut sector, and the two full sectors after them need the slots back

``rd_throughput_8`` gives the back-to-back figure of five sectors, and ``rd_redecode_*`` need
live sectors behind the retained one (the re-decode command is written while the fifth gate is
open at 4 lanes and the sixth at 8 lanes), so these keep their length. ``rd_uncorrectable_pair_*`` waits 20,000 clocks after the
refused re-decode at its end, about a quarter of its seed at 8 lanes. The wait stays, because a
wrongly accepted re-decode must have time to deliver its status. ``wr_errors`` and
``wr_errors_4`` spend their clocks on the error gates and on the full sector written after each
one, which shows that the write path recovers, and the reset benches (``ctl_reset_busy_*``,
``ctl_soft_reset_busy_*``) write and read the sectors whose reset they test, so these keep their
length as well.

``ldpc_decoder`` runs one seed. Its ``+scenario=all`` hands the decoder a
fixed list of jobs, from the noiseless and AWGN decodes through the erased burst, the caps, the
overlapped and back-to-back jobs, the stops and both resets, and compares each job with the C
reference. The seed draws only the noise and the position of the burst, so a second seed shows
no further case. Each seed costs about 100 CPU s at ``-O0``.

Tests by feature
----------------

Every feature of the release has its source in the folder named below and is covered by the
tests and proofs in the last column. The unit pages describe what each unit test checks, and the
sections of this page describe the top-level tests. A test named for one build stands for its
pair where both exist (``_8`` and ``_4``).

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Feature
     - Source
     - Tests and proofs
   * - Write path: CRC-32, modulation encoder, LDPC encoder, sector buffer with gate and packet
       pairing, serializer, NRZI precoder and precompensation
     - ``rtl/write``, ``rtl/modcode``
     - ``write_crc``, ``mod_exhaustive``, ``write_path``, ``write_path_4``,
       ``write_encode_time``, ``wr_back_to_back_8``, ``wr_errors``, ``wr_errors_4``,
       ``ctl_zone_switch_8`` (precompensation of each zone), proof ``modcode``
   * - Write status dropped at a full queue
     - ``rtl/write``, ``rtl/control``
     - ``write_path``, ``write_path_4``, ``wr_status_lost_8``
   * - Front end: offset loop, asymmetry correction, asperity and dropout detection
     - ``rtl/frontend``
     - ``fe_defect_8``, ``rd_live_8``, ``rd_defect_timing_8``
   * - Acquisition on the preamble: coarse window, zero-phase start, fit and gain load
     - ``rtl/loops`` (``crz_loop_acq``)
     - ``loop_random_8``, ``loop_acquire_8``, ``rd_acq_corners_8``, ``rd_acq_swing_8``,
       ``rd_acq_gain_phase_8``, ``rd_acq_half_bit_8``, ``rd_acq_late_window_8``,
       ``rd_acq_turn_8``, ``rd_acq_corner_points_8``, ``rd_asperity_preamble_8``,
       ``rd_defect_start_8``, ``rd_defect_grid_8``, ``rd_defect_points_8``,
       ``rd_defect_compare_8``, ``rd_defect_mark_8``, ``rd_defect_merge_8``,
       ``rd_preamble_defect_8``
   * - Decision-directed loops: zero-forcing AGC, second-order timing loop with the doubled and
       tripled error and the integral gear, holds on defects, gain code between gates
     - ``rtl/loops`` (``crz_loop_error``, ``crz_gain_loop``, ``crz_timing_loop``)
     - ``loop_random_8``, ``rd_closed_plus1000_8``, ``rd_closed_minus1000_8``, ``rd_k_run_8``,
       ``rd_slips_8``, ``rd_soft_reset_phase_8``, ``rd_defect_timing_8``
   * - Frozen-loops retry
     - ``rtl/loops``, ``rtl/frontend``, ``rtl/equalizer``
     - ``loop_random_8``, ``rd_frozen_retry_8``, ``rd_retry_modes_8``. The design holds the
       phase of the read before (Known issues)
   * - Equalizer: factory load, freeze and projected LMS
     - ``rtl/equalizer``
     - ``eq_fir_8``, ``eq_lms_8``, ``rd_lms_converge_8``, ``rd_lms_freeze_8``,
       ``rd_lms_defect_8``, ``rd_lms_live_8``, ``rd_lms_accuracy_8``
   * - FDTS/DF with tree depth 2 and the track level of a sector start
     - ``rtl/fdts``
     - ``fdts_random_8``, ``fdts_start_8``, ``fdts_planes``, ``rd_forced_level_8``,
       ``rd_early_gate_forced_8``, proof ``fdts``
   * - Soft detector: windowed NP-SOVA engines, live and replay instances, the shared 4-lane
       instance
     - ``rtl/soft``
     - ``sd_live_8``, ``sd_replay_8``, ``sd_replay_zero_8``, ``sd_reset_8``, ``sd_shared_4``,
       ``sd_shared_zero_4``, ``sd_short_8``, proof ``sd_pm``
   * - Format unit: preamble detection, sync search on transition bits, late window, forced
       frames, erasure ranges
     - ``rtl/format``
     - ``fmt_random_8``, ``fmt_gates_8``, ``fmt_missed_8``, ``fmt_mark_b_8``, ``fmt_window_8``,
       ``fmt_events_8``, ``fmt_flagged_8``, ``fmt_erase_8``, ``fmt_polarity_8``,
       ``fmt_restart_8``, ``fmt_reset_8``, ``rd_sync_late_8``, ``rd_sync_late_edge_8``,
       ``rd_asperity_sync_a_8``, ``rd_forced_frame_8``, ``rd_forced_level_8``,
       ``rd_early_gate_forced_8``, ``rd_postamble_fall_8``, ``rd_defect_frame_8``, proof
       ``fmt_mutant_m37``
   * - Sector manager: buffers, earliest-deadline jobs, deadline stop, replay, erasure pointers,
       read-stall rule, retained sector and re-decode
     - ``rtl/manager``
     - ``mgr_basic``, ``mgr_basic_4``, ``mgr_cap_zero``, ``mgr_cap_zero_4``, ``mgr_deadline``,
       ``mgr_deadline_4``, ``mgr_edf``, ``mgr_edf_4``, ``mgr_erase_time``, ``mgr_expire``,
       ``mgr_order``, ``mgr_overrun``, ``mgr_replay``, ``mgr_replay_4``, ``mgr_reset``,
       ``mgr_retain``, ``mgr_stopped``, ``mgr_stopped_4``, ``mgr_basic_z8``,
       ``mgr_deadline_z8``, ``mgr_replay_z8``, ``mgr_retain_z8``, ``rd_replay_8``,
       ``rd_deadline_8``, ``rd_retry_extended_8``, ``rd_redecode_8``, ``rd_redecode_erased_8``,
       ``rd_uncorrectable_8``, ``rd_uncorrectable_pair_8``, ``rd_overrun_8``,
       ``rd_erasure_spread_8``, ``rd_erasure_burst_8``, proofs ``mgr_slots`` and
       ``mgr_desc_order``
   * - Read status dropped at a full descriptor queue
     - ``rtl/manager``
     - ``mgr_status_lost``, ``rd_status_lost_8``
   * - LDPC decoder with two APP buffers and a lifting-size parameter
     - ``rtl/ldpc``
     - ``ldpc_decoder``, ``ldpc_decoder_z8``, ``ldpc_app_mem``
   * - Read output: modulation decoding, CRC check and the good-status rule
     - ``rtl/output``
     - ``out_sector``, ``mod_exhaustive``, ``rd_throughput_8``, ``rd_polarity_8``, proof
       ``status_judge``
   * - Gate qualification and status merge
     - ``rtl/top``
     - ``gate_qual``, ``out_merge``, ``ctl_gates_8``
   * - Control: APB4 registers, zone banks, loop-state and tap readback, statistics, interrupt
     - ``rtl/control``
     - ``control_apb``, ``control_regs``, ``control_stats``, ``control_zones``, ``ctl_stats_8``,
       ``ctl_stats_snapshot_8``, ``ctl_zone_switch_8``, ``rd_zone_switch_8``,
       ``rd_zone_switch_replay_8``, proof ``control_banks``
   * - Hard and soft resets
     - every folder
     - ``ctl_reset_8``, ``ctl_reset_busy_8``, ``ctl_soft_reset_8``, ``ctl_soft_reset_busy_8``,
       ``rd_hard_reset_8``, ``rd_reset_first_gate_8``, ``rd_soft_reset_phase_8``
   * - RAM wrappers and macro tiling
     - ``rtl/ram``
     - ``ram_wrappers``
   * - Both builds end to end
     - ``rtl/top``
     - ``e2e_back_to_back_8``, ``e2e_back_to_back_4``
   * - Channel, write and read models, accuracy set-up
     - ``dv/model``
     - ``chan_snr``, ``chan_float``, ``chan_env_8``, ``chan_wr_model``, ``rd_model_check``,
       ``lms_long_run_8``, ``acc_held``, ``acc_closed``

Read model schedule
-------------------

The read model follows every framed sector through a clock-level schedule of the sector manager,
the replay detector, the decoder and the read output. It uses the constants of the
specification (``DEADLINE_CLOCKS``, ``STOP_MARGIN``, ``REPLAY_CLOCKS``, ``MIN_DECODE_CLOCKS``, the
job-time rule for ``write_ext``), the decoder's job phases (154 load clocks, 442 clocks per
iteration, 41 clocks between overlapped jobs, 201 clocks from the last iteration to
``done_valid``) and the read-data port's ``tready`` of every clock. The grant, LLR-full and
replay-end clocks of the model are estimates from the frame timing, so a decision that falls
within a few tens of clocks of a rule's limit can differ from the design.

Each erase pass takes the exact length given in :doc:`units/sector_manager` (Erasure pointers),
computed from the block columns of each widened range. The model runs it after the live pass, on
the a-priori slot before a replay can start, and after the replay. Passes share the one engine,
each in the first free gap from its request on, but two passes that wait for the engine at once
are not ordered by the engine's priority rule.

The model's read output follows the Latency table of :doc:`units/read_output`. It starts pair
*t* 6 + *t* clocks after it takes the descriptor, while fewer than 24 started pairs have not left
the port, and a word leaves 19 clocks after its pair starts. The slot is returned 3 clocks after
pair 994 starts, and the status leaves the read output 2 clocks after the last word. A final
descriptor is taken 2 clocks after the sector's last ``done_valid``, as
:doc:`units/sector_manager` (Records and descriptors) gives.

The testbench checks two port figures of every decoded sector, whatever the model says. A word must
be taken in every clock with ``tready`` high from the first word of the packet to its last, because
24 pairs in flight cover the 19 clocks from a pair's start to its word. The status must be offered
on the status port exactly 3 clocks after the last word is taken. A sector whose status waits
behind another status in the merge is only reported. The testbench prints the status figure of
every sector. Each of these checks, and the allowance for 4-lane second passes below, fails on a
planted fault in a copy of the tree (the faulted copies are not kept). With one read-port bubble every
64 clocks in the testbench wrapper, ``rd_throughput_8`` reports 1,024 words in 1,040 clocks with
``tready`` high. With one more register in the status path of the wrapper, it reports every status
5 clocks after the last word. With the model's 4-lane replay 257 clocks shorter, ``rd_deadline_4``
finds sectors 1 and 2 below the allowed layer counts.

The model counts the entries of the manager's descriptor queue as the owed statuses, less the
oldest one when it is final (the read output holds it) and the next one when both are final (the
output register holds it). A record that finds 16 entries is dropped and counted. The model's
read output takes a status without data in one clock, where the design takes a few, so a drop
decided while the queue drains can differ from the design.

A stopped job follows the stop rule of :doc:`units/ldpc_decoder` (Jobs and stop). The model takes
the stop line to be seen at clock ``S``, completes the layer whose write-back has begun and drops
the layers only read, and then runs its decoder for the layers completed. It places the first layer
read 157 clocks after the job is taken, which the job time of 355 + 442 n clocks and the 161 clocks
from the last write to ``done_valid`` give. The write-back of a layer begins 4 clocks after its
last edge is read, or when the write-back of the layer before it ends if that is later, so a layer
of 29 circulants after one of 30 begins a clock late. Where the stop lands inside an iteration
depends on the decoder's pipeline and on schedule times that the model only estimates, so the
decoder page lets the model be run for the layers that the decoder completed. For an
``UNCORRECTABLE`` sector whose final pass the model stopped, every status field except
``corrected_bits`` must equal the model's, ``local_iters`` included. The testbench then runs the
model's decoder on the same pass for every layer count up to one iteration past the model's own,
and the design's ``corrected_bits`` and data must equal those of one run with the design's
iteration count. A stopped second pass of the 4-lane build is the exception that
:doc:`units/sector_manager` (Worst-case schedule) allows. Its data must match the model's decoder
at a layer count from the model's own to 7 more. Its ``local_iters`` must still equal the
model's, although the sector manager page allows one iteration more (:doc:`known_issues`). The
testbench prints the matching layer
counts beside the model's, so that you can see how far the design's stop lies from the model's. Set
``CRZ_MODEL_TRACE`` in the environment of a run to print the model's grant, job, stop, replay and
output slot events with their clocks. A stopped sector that the design reports ``GOOD``, or one
that the test allows to be uncorrectable, is checked by ``seq`` and by its result alone. Every
other read status is compared field by field with the model, and its data word by word with the
model and, for a ``GOOD`` sector, with the written data.

.. list-table:: Top-level tests of the detector-decoder iteration
   :header-rows: 1

   * - Test
     - Case
   * - ``rd_replay_8``, ``rd_replay_4``
     - Back-to-back sectors at 21 dB at the reset caps, which the test reads from the design's
       zone bank after reset. At least one sector must be decoded in the second global
       iteration, and the statistics are read back and compared with the statuses
   * - ``rd_retry_extended_8``
     - Three back-to-back sectors in ``RETRY_EXTENDED``, the first in replay while the younger two
       converge
   * - ``rd_retry_modes_8``
     - Extended caps, forced sync on a sector with both marks destroyed, frozen loops
   * - ``rd_redecode_8``
     - An uncorrectable retained sector, a refused command with a wrong sequence number, and a
       re-decode with the extended caps while back-to-back live reads run
   * - ``rd_overrun_8``, ``rd_overrun_4``
     - Read-data port stalled through six gates, sectors captured before the stall delivered
       after it, later ones ``OVERRUN``, none ``UNCORRECTABLE``
   * - ``rd_status_lost_8``, ``rd_status_lost_4``
     - Read-data port stalled through 19 gates, then released. Every status that goes out must
       match the model, whose descriptor queue drops the same records, and every data packet must
       have its status. ``STAT_RD_STATUS_LOST`` must equal the model's drop count, and
       ``IRQ_STATUS.RD_STATUS_LOST`` must be set and clear on a write of 1. One more sector is
       then read without a stall and must be ``GOOD`` with no further drop
   * - ``rd_erasure_spread_8``, ``rd_erasure_spread_4``
     - A 128-bit dropout at 21.5 dB with no guard in the front end, so that its effect reaches
       past the flagged samples. The first-pass iterations with and without the erasure pointers
       are printed, and the status (``corrected_bits`` included) must match the model with them
   * - ``rd_erasure_burst_8``, ``rd_erasure_burst_4``
     - A 128-bit dropout in the data field of the second of two sectors
   * - ``rd_polarity_8``, ``rd_polarity_4``
     - Two noiseless sectors with the loops held at their reset codes and the samples on the bit
       centres, the second read with every ADC sample negated. Both must be ``GOOD`` with
       ``corrected_bits`` 0 and equal to the model
   * - ``rd_throughput_8``, ``rd_throughput_4``
     - Back-to-back sectors at the reference SNR with the read data drained at full rate. Every
       sector must be ``GOOD``, and every packet must take one clock per word
   * - ``rd_deadline_8``, ``rd_deadline_4``
     - Every sector fails its first pass of 4 iterations and never converges, with the read data
       drained at full rate and the loops closed. The second-pass cap is 63, so only the stop
       time ends the second pass. Every sector must get a second pass, and the
       fewest second-pass iterations before the stop time is printed and must be at least 3 at
       8 lanes and 4 at 4 lanes. Each second pass is stopped. At 8 lanes its iteration count
       must equal the model's, and its corrected bits and data must equal a run of the model's
       decoder. At 4 lanes the iteration count must lie in the range that
       :doc:`units/sector_manager` (Worst-case schedule) gives for 0 to 7 layers more than the
       model, and the model's decoder run for one of those layer counts with the design's
       iteration count must give the whole status and the data exactly
   * - ``rd_uncorrectable_8``, ``rd_uncorrectable_4``
     - Three sectors, the middle one read at 20 dB. It must never be reported ``GOOD``, and the
       sector behind it must decode

Sync mark figures
-----------------

The format unit searches the marks on transition bits (:doc:`units/format`, Sync search). The
distances and false-sync bounds stated there are recomputed by ``dv/scripts/sync_distance.py``,
which builds the written sector from the field lengths and the two marks and shares no code with
the format models. ``make test`` runs it among its script checks, and it fails when a figure
differs from the page at the precision the page gives. It checks 20 figures: the two transition
patterns, the distance of each mark to its copies shifted by 1 to 8 bits, to the 2T pattern and
to the nearest other window in its range, each on transition bits and on code bits, the number
of positions in each range, and the false-sync probabilities on random data. The positions come
from its own statement of the window rule, taken for every detection bit from ``T + 1`` to 351
and without a detection. All 20 agree.

It then checks 10 bounds. The distances on transition bits must not fall below 12 (shifted
copies), 17 (2T pattern), 8 (nearest window) and 3 (fewest wrong code bits for a false match),
and the exact false-sync chance, ``1 - (1 - p)^n``, must not exceed 4.8e-3 after a late detection
and 7.1e-3 after any detection at four decimals. All 10 hold, with 1.10e-3 for both.

The script also prints the figures below, of which only the first row on transition bits is
checked, as a bound. A false match needs fewer wrong decisions on transition bits than on code
bits, because one wrong decision moves two transition bits.

.. list-table:: Printed by ``python3 dv/scripts/sync_distance.py`` (run by ``make test``)
   :header-rows: 1

   * - Figure
     - Transition bits
     - Code bits
   * - Fewest wrong code bits for a false match at any other window in the mark's range, data
       bits taken as agreeing
     - 5 (mark A ending at bit 193), 4 (mark B ending at bit 390)
     - 10 (mark A), 8 (mark B)
   * - False sync per sector on the preamble, code bit error rate 1e-2, every searched window
       that ends before the end of mark A
     - 4.3e-12
     - 1.2e-19
   * - The same at an error rate of 1e-1
     - 1.2e-6
     - 2.7e-9

The errors of the preamble rows are taken as independent, which decisions before the timing
correction lands are not, so these rows only compare the two rules.

``fmt_events_8`` and ``fmt_events_4`` put one [3, 0, -3] event of 3, 4 or 5 NRZ bits into a
mark, which inverts 6, 8 or 10 code bits and changes 2 transition bits (1 when the run ends on
the last bit of the mark). The expected framing comes from the testbench's reference of the
transition rule, and each case also checks that a match on code bits would miss the mark, so the
test fails on a unit that matches on code bits. ``rd_model_check`` runs the same events
through the read model's format stage.

The whole-chip tests below read sectors whose marks are hard to find, with the loops closed.
Each compares every status and the loop codes of every clock with the read model, whose format
stage follows the same transition rule.

.. list-table:: Top-level tests of the sync search
   :header-rows: 1

   * - Test
     - Case
   * - ``rd_asperity_sync_a_8``, ``rd_asperity_sync_a_4``
     - Three sectors at -500 ppm and +2 dB. A thermal asperity (amplitude 3, decay of 40 bits)
       starts 16 bits ahead of mark A of the middle sector, and the flagged bits erase mark A,
       so that sector can only be framed on mark B. The test fails when the read model frames
       the middle sector on mark A or finds no mark B
   * - ``rd_asperity_preamble_8``, ``rd_asperity_preamble_4``
     - One sector at -800 ppm, -4 dB and 0.4 T read offset with an asperity (decay of 16 bits)
       from bit 24 of the preamble. The sector must decode without a slip
   * - ``rd_postamble_fall_8``, ``rd_postamble_fall_4``
     - Seven sectors, the first five with gates that fall 6, 14 or 22 bits into the postamble.
       The cut sectors must report ``GATE_ERROR`` and the last two ``GOOD``, which needs every
       sector framed
   * - ``rd_sync_late_8``, ``rd_sync_late_4``
     - Two sectors at 8 lanes and one at 4 lanes with ``sync_early`` and ``sync_late`` at 0, so
       each mark must match at its nominal position
   * - ``rd_sync_late_edge_8``, ``rd_sync_late_edge_4``
     - Two sectors with the default ``sync_late`` of 16, each with the 2T pattern written over
       mark A. The first is read with its preamble 48 gate samples after the gate rises, so that
       mark B ends at bit 431, the last position of window A, and the second with 49, one past it.
       The read model must frame the first on mark B at bit 431 and find no mark in the second.
       The design must report the first ``GOOD`` and the second ``SYNC_MISSED``, and both
       statuses, the data and the loop codes must equal the model's
   * - ``rd_zone_switch_8``, ``rd_zone_switch_4``
     - Two back-to-back sectors, with zone 1 loaded into the other bank during the first. The
       statuses must name zones 0 and 1
   * - ``rd_zone_switch_replay_8``, ``rd_zone_switch_replay_4``
     - Three back-to-back sectors in zones 0, 1 and 0. The first is read at 20 dB, so it fails
       its first pass and must be replayed. While it is read, zone 0 is rewritten in the table
       with the target, predictors and equalizer of zone 1 and a second-pass cap of 1. Once the
       second sector has taken bank 1, bank 0 is reloaded with the new zone 0, which must end
       fewer than ``cap_first`` x 442 clocks after the first gate fell, so before the first
       sector's replay can start. Every status and packet must equal the model, whose first
       sector keeps the zone it was read with, and the third sector must read ``GOOD``
   * - ``rd_forced_frame_8``, ``rd_forced_frame_4``
     - Four sectors in ``RETRY_FORCE_SYNC`` with both loops frozen, each with code bits 8, 16
       and 24 of mark A and 2, 4 and 6 of mark B inverted (distance 6, so neither mark
       matches). The zone has the target [1, 2, 1], a single tap of 128 on t3,
       ``sd.llr_shift`` 0 and the defect and sync fields at their reset values, and the AFE
       gives the exact target response at 4 codes per unit in place of the channel's readback.
       The preamble starts on gate sample 0 and then 1, each read once as written and once with
       every ADC sample negated. Every read must be ``GOOD`` with the written data, which needs
       the forced frame on the first of the last 24 bits of mark B in both polarities
   * - ``rd_forced_level_8``, ``rd_forced_level_4``
     - Eight sectors as in ``rd_forced_frame_8``, each read once with its NRZ as written or
       inverted after a track held at NRZ 0 or NRZ 1 up to the first preamble bit, with the gate on
       that bit and then one bit before it. The AFE takes every track bit ahead of the sector at
       the held level, and the test checks the first four gate samples against the [1, 2, 1]
       response of the preamble NRZ and that level. Every read must be ``GOOD`` with the written
       data and no corrected bit, which needs the forced frame on the first of the last 24 bits of
       mark B. The test prints a row per read with its result, iterations and corrected bits
   * - ``rd_early_gate_forced_8``, ``rd_early_gate_forced_4``
     - The reads of ``rd_forced_level_8`` on the ideal PR4 channel, with the gate 0, 1, 2, 3, 7,
       10, 15, 18, 20, 21, 22, 28 and 32 bits before the first preamble bit (52 sectors). The zone
       has the target [3, 0, -3], a single tap of 256 on t3, ``gain_default`` 128 and the
       ``acq_level`` and ``acq_ripple`` of ``crz_model_design_zone_pr4``, and the AFE gives the
       exact target response at 2 codes per unit. Because the target is DC-free, the held track
       reads zero at either level, and the level shows first in the samples of the first preamble
       transition. The test checks every gate sample up to the fourth preamble bit. Every read
       must be ``GOOD`` with the written data and no corrected bit, and the read model must frame
       it on the first of the last 24 bits of mark B. You can read other leads with
       ``+gate_leads``, separated by semicolons

Resets
------

The design has one clock domain and two resets, ``rst_n`` and the soft channel reset. Each is
tested on its own, with traffic in flight, and with an access in the first clock after it ends.

.. list-table:: Top-level tests of the resets
   :header-rows: 1

   * - Test
     - Case
   * - ``ctl_reset_8``, ``ctl_reset_4``
     - ``rst_n`` during a write with a read gate overlapping it. An APB read in the first clock
       after the reset, and both gates held high across it, which must give no status
   * - ``ctl_reset_busy_8``, ``ctl_reset_busy_4``
     - ``rst_n`` 700 clocks into the third of three read gates, with the packet of sector 0
       stalled at half, sector 1 in the decoder and a write packet half accepted. An APB read and
       a write-data handshake in the first clock after the reset
   * - ``rd_hard_reset_8``, ``rd_hard_reset_4``
     - ``rst_n`` in the middle of the fourth of four sectors while a read packet is half sent.
       An APB read in the first clock after the reset, then a sector read with a new zone load
   * - ``rd_reset_first_gate_8``, ``rd_reset_first_gate_4``
     - A read gate that rises in the first clock after ``rst_n`` is released, on the reset
       values of the zone banks. Its status must carry ``seq`` 0 and equal the model's, whose
       banks hold the reset values
   * - ``ctl_soft_reset_8``, ``ctl_soft_reset_4``
     - Soft reset during a write and during a read. A write gate and an APB read in the first
       clock after it
   * - ``ctl_soft_reset_busy_8``, ``ctl_soft_reset_busy_4``
     - The soft reset in place of ``rst_n`` in the case of ``ctl_reset_busy``. The owed gates
       must be reported ``ABORTED`` in gate order
   * - ``rd_soft_reset_phase_8``, ``rd_soft_reset_phase_4``
     - Soft reset with the loops closed, written once a sector has left the phase code between
       32 and 96. The code must be 0 from reset clock 5 (8 lanes) or 9 (4 lanes) to the end of
       the reset, the gain code 128 from reset clock 2, and the next sector must read ``GOOD``.
       The read model takes the soft reset too, so the codes are compared with it in every clock
   * - ``ctl_stats_snapshot_8``, ``ctl_stats_snapshot_4``
     - Three periods of one blank read, 24 short reads and 8 write gates without data under a
       stalled status port, so that both status queues drop. After each period a ``STAT`` read
       is set up in the clock after the ``STATS_CTRL`` access clock and must give the count of the
       statuses seen on the port, or the count of drops, and a second snapshot right after it must
       read 0 in the same way. ``STAT_READ_SECTORS``, ``STAT_SYNC_MISSES``,
       ``STAT_RD_STATUS_LOST``, ``STAT_WRITE_SECTORS``, ``STAT_WR_STATUS_LOST`` and
       ``STAT_UNDERRUNS`` are read this way, and every other ``STAT`` register but
       ``STAT_DEFECTS`` is read later and compared

The whole-chip testbench also checks in every clock of every test that ``afe_phase_code`` moves
by at most PHASE_STEP_MAX codes, the wrap counted as one code. Only ``rst_n`` low excuses a step,
in its clocks and the clock after them.

Loop sweeps and slip count
--------------------------

The gain and timing loops are measured outside CI by ten make targets on the C models, and
``make acq``, ``make acq_swing`` and ``make acq_defect`` run the same acquisition sweeps on the
design. ``make acq_corner_points`` reads fixed points on the design alone. Every target prints
a table and ends with a pass and fail count.

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
     - Passes when
   * - ``make acq``
     - ``rd_acq_corners_8`` and ``_4`` binaries, 45 points per build (-1000 to +1000 ppm, -6 to
       +6 dB, three start phases), one sector each
     - every point locks, decodes and stays under 3 % T RMS of jitter without a slip
   * - ``make acq_model``
     - the same sweep on the read model alone (``ACQ_ARGS="--sweep corners"`` runs the four
       corners with the preamble starts of ``rd_acq_corners``)
     - as ``make acq``
   * - ``make acq_steps``
     - the read model alone, a sector read after one with another gain error (-6 dB followed
       by +6, +3 and 0 dB, and +6 dB followed by -6, -3 and 0 dB) at -1000, 0 and +1000 ppm,
       with the preamble starting on every sample of a clock, 144 points at 8 lanes and 72 at
       4 lanes
     - as ``make acq``
   * - ``make acq_swing``
     - ``rd_acq_corners_8`` and ``_4`` binaries, 128 sectors per build in pairs of a +6 dB sector
       and a -6 dB sector whose gate rises 400 clocks after the first one falls, 32 pairs on each
       channel below at -1000 and +1000 ppm, each sector at a random sampling phase with the
       gate 0 to 32 bits before the preamble
     - as ``make acq``
   * - ``make acq_swing_model``
     - the same pairs on the read model alone
     - as ``make acq``
   * - ``make acq_gain_phase``
     - the read model alone, one sector at +6 dB and one at -6 dB for each of -1000 and
       +1000 ppm, first gate sample at k/8 T from its bit centre (k = -3 to 4, so 0 and 0.5 T
       are among them) and preamble start on every sample of a clock (28 to 35 at 8 lanes, 14
       to 17 at 4 lanes), on the reference channel, both swing channels and the narrow
       Lorentzian below, 1,024 points at 8 lanes and 512 at 4 lanes. The table gives the gain
       error at the lock samples per channel, build, gain error and phase. With
       ``ACQ_ARGS="--dense-phases"`` the first gate sample lies 0.40 to 0.50 T and -0.40 to
       -0.49 T from its bit centre in steps of 0.01 T in place of the eighths (2,688 points at
       8 lanes and 1,344 at 4 lanes), and a second table gives the worst lock-sample phase per
       channel, build and corner
     - as ``make acq``
   * - ``make acq_corner_points``
     - ``rd_acq_corners_8`` and ``_4`` binaries, the sectors of ``rd_acq_corner_points`` in the
       same order, one run per seed on seeds 1 to 20 (``CORNER_SEEDS`` takes other seeds and
       ranges, such as ``1-40``). The table gives each sector with its seed
     - every sector meets the lock criterion, decodes and stays under 3 % T RMS of jitter
       without a slip
   * - ``make acq_defect``
     - ``rd_preamble_defect_8`` and ``_4`` binaries, a 128-bit dropout or an asperity of 30 codes
       starting on every preamble bit (0 to 159, so the last ones end in mark A or the gap
       field), the gate 0 to 32 bits before the preamble, -1000 and +1000 ppm, 0 dB, each at a
       random sampling phase, 21,120 points per build and seed (``--stride`` and ``--jobs``
       below). Lock and drift are taken at the end of the gap field. The tables give the points
       per offset and per band of start bits, per channel when ``ACQ_DEFECT_ARGS`` names more
       than the reference in ``--channels`` (pr4, lorentzian and narrow for the channels below,
       or all)
     - every point decodes ``GOOD`` without a slip and under 3 % T RMS of jitter
   * - ``make acq_defect_model``
     - the same grid on the read model alone. The zones of the channels below take the
       defect detection of the reference zone in both sweeps (``ta_threshold`` 40,
       ``dropout_threshold`` 3, ``dropout_length`` 24, ``guard_bits`` 8). The loaded zone of
       the Lorentzian channel has its amplitude thresholds scaled by 1.75 as its design scales
       them (``ta_threshold`` 70, ``dropout_threshold`` 5), because at 40 the asperity detector
       trips in its data field
     - as ``make acq_defect``
   * - ``make acq_defect_compare``
     - the figures that the last ``make acq_defect`` and ``make acq_defect_model`` left, read with
       the same ``ACQ_DEFECT_ARGS``
     - every design point agrees with the lockstep model of its testbench, and both sweeps read
       the same grid points
   * - ``make acq_phase``
     - the estimator against the sampling phase: steady windows without noise (float and
       bit-exact), windows that drift or straddle a phase ramp, and the loop model closed on the
       channel without noise (64 start phases per T) and at 23 dB (300 sectors per phase bucket)
     - the float windows show the fold predicted from the measured harmonics, every sector has
       a coarse window, and every window average of the applied phase lies within one code
   * - ``make acq_k_run``
     - the live read model closed on the channel, 20 cold-started sectors per case whose data
       field repeats the longest k run, at -1000 and +1000 ppm in both builds and noise-free at
       8 lanes, and random data at -1000 ppm for comparison
     - every sector stays under 3 % T RMS of jitter
   * - ``make gain_settle``
     - the live read model closed on the channel, 20 back-to-back sectors per build with the zone
       and LMS of ``lms_long_run``, with the LMS on and off
     - every sector keeps the 512-bit average of the gain code within 3 codes of its value at
       bit 8,192
   * - ``make slips``
     - the live read model (front end, equalizer, FDTS and loops) closed on the channel at 23 dB,
       2,000 cold-started sectors per build at 0, +1000 and -1000 ppm, random data and start phase
     - no sector slips
   * - ``make sync_rate``
     - the same closed read model through the format stage, 10,000 cold-started sectors per
       build at 23 and 24 dB, 0 ppm, random data and start phase, read up to bit 512 of the
       sector (:doc:`units/format`, Framing at the reference SNR)
     - no sector is lost to framing (both marks missed, or framed away from the written
       position)

The acquisition sweeps of the read model (``make acq_model``, ``acq_steps``,
``acq_swing_model`` and ``acq_defect_model``) align the channel again before every gate. A sweep
fails when a gate would rise before the codes driven after the alignment reach the AFE, because
its first clocks would then be sampled at a phase code that the loops never drove. The corner,
step, swing and defect sweeps slide the track by whole bits to place the preamble, so each of
their reads first drops the whole bits of earlier slides.

The defect grid is long, about 12 hours a build and seed on the design and 3 hours on the read
model. ``ACQ_DEFECT_ARGS="--stride 5"`` reads every fifth point, and the stride must be odd, so
that both offsets are read. ``--jobs 2`` shares the points of each seed out over two runs side by
side. The sampling phase of a point depends on its place in the grid alone, but its noise
depends on the points read before it in the same run.

``make acq_defect_compare`` checks the design sweep against the read model and fails on any
difference. Every design point is compared with the lockstep model that its
testbench feeds with the same ADC samples. The status of the sector (sequence, result, iterations,
corrected and erased bits) must match. A pass cut at its stop time is matched by the bench over
layer counts instead. No bench line may report a loop code, register or status that differs from
the model, and the run totals of differing loop-code clocks must be zero. The bench prints only the first ten differing clocks of a run, so a later one shows in the run total
alone. Both sweeps must also hold the same grid points. The points that both sweeps read are
then set side by side in the order of the defect row (initial phase, gain lock, phase lock,
jitter, drift, result, ``LOOP_FREQ``, verdict), with the first figure that differs. These lines
never fail the check, because the two sweeps draw the initial phase with different generators and
the noise of a point depends on the points read before it, so the two sides read other samples.
Last, the misses of each side are listed by cause. The design's coarse window is
placed from its gain step (clock a1 + 13 at 8 lanes and a1 + 26 at 4 lanes) and counts as a
window on the gap field when it starts after the preamble and ends at sector bit 192 or later. A
step placed past the gap field is a tracking step after a gain load equal to the starting code,
and such a point is listed without a window. Otherwise a point that misses with ``gain lock`` at
no is put down to the gain load, one with ``phase lock`` at no to the lock, and the rest to the
data field.

To reproduce one case, you can read a single point on the read model in each build, for example
with ``make acq_model ACQ_ARGS="--point asperity,30,31,1000,0.1,pr4 --builds 8"``. The fields
are the kind (``dropout``, ``asperity`` or ``none``), the sector bit on which the defect starts,
the gate lead in bits, the offset in ppm, the distance of the first gate sample from its bit
centre in T, the channel (``reference``, ``pr4``, ``lorentzian`` or ``narrow``) and an optional
gain error in dB. A point with a defect is read with the zone and the pass rule of ``make
acq_defect_model``, and a point without one with those of ``make acq_gain_phase``. The output
gives the coarse window as the ports show it, the gain loaded, the frequency handed over against
that of the track and that of the gate end, the sampling phase of the lock samples and over both
marks, the jitter and the result. The window end a1 is found from the gain step on the samples,
in clock a1 + 13 at 8 lanes and a1 + 26 at 4 lanes, and from the first code step of the
zero-phase start, on the samples from clock a1 + 8 at 8 lanes (the turn from the coarse sums, or
a1 + 12 when the turn is 0) and a1 + 12 at 4 lanes. A gain load equal to the starting code
leaves no gain step, so the phase step is then taken. The codes of every gate clock are written
to ``build/acq_point.log``. Note that a point read alone has other noise than the same point
inside a sweep.

A sector slips when the true sampling instant of any later sample, unwrapped and taken relative
to the bit clock, lies more than 0.5 T away from where the last preamble sample sat. The sample
has then moved into a neighbouring bit. The count runs from the last preamble sample to the end of
the gate. A correction that lands after that sample moves the instant as well and counts toward
the 0.5 T. ``make acq``, ``make acq_model``, ``make slips`` and the top-level read tests all count a
slip this way. ``make slips`` and ``make acq_phase`` open each gate 4 clocks ahead of the preamble, as the
top-level testbenches do (``SLIPS_ARGS=--lead 0`` or ``ACQ_PHASE_ARGS=--lead 0`` opens it on the
preamble). ``make slips`` takes about 11 CPU minutes, or about 6 minutes with its two jobs.

The sweeps are checked against loop faults planted in a copy of the read model, one at a time
(the copies are not part of the repository). A fault is caught when the target ends with a failed
count. Note that the outcomes in the table were measured on a read model with another coarse gain
value, not on the model of this tree.

.. list-table::
   :header-rows: 1

   * - Fault in the loop model
     - ``make acq_model``
     - ``make acq_k_run``
   * - Timing error never doubled
     - passes
     - caught (5 of 7 cases fail)
   * - Timing error doubled while most lanes carry a level, and not otherwise
     - caught (8 lanes)
     - caught (6 of 7)
   * - Sign of the proportional term
     - caught (both builds)
     - caught (7 of 7)
   * - Sign of the fit frequency at the frequency load
     - caught (both builds)
     - caught (7 of 7)
   * - Gain value of every window 240 units (3 dB) high
     - caught (both builds)
     - passes
   * - Gain error term halved
     - caught (8 lanes)
     - passes
   * - Frequency integrator one shift slower (ki + 1)
     - passes
     - passes
   * - Lane counts of the doubling kept across a sector start
     - passes
     - passes
   * - One sampling instant of the sweep set to NaN
     - caught
     - not applicable

``make acq_k_run`` holds no gain check, so the two gain faults pass it, and ``make acq_model``
reads random data, on which the doubling never acts. A slower frequency integrator still meets
every target of both sweeps, because the loop keeps its margin with kp 1 and ki 7. The clearing
of the lane counts at a sector start cannot show in either sweep, because the 2T preamble fills
all 16 clocks with lanes that carry a level long before the first update. Such faults are caught
only where the design is compared bit for bit with the model. The
sweep counts a sample without a finite instant as a miss, so the NaN instant is caught.

``make test`` holds a short run of the same check on the design, ``rd_slips_8`` and
``rd_slips_4``. Each writes two sectors and reads one at +1000 ppm and one at -1000 ppm from a
cold start. The test fails on a slip, on a sector that is not ``GOOD`` and, as every read test
does, on any clock in which the gain or phase code differs from the read model. The two tests
reuse the binaries of ``rd_closed_plus1000_8`` and ``rd_acq_corners_4``.

Timing checks of the read tests
-------------------------------

The read testbench measures the timing of a gate on its own, from the sampling instants of the
channel model and the gain code that the AFE applied to each sample, so the design's loop
registers do not enter the measurement. The acquisition requirement is checked with these
figures:

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured as
     - Limit
   * - Phase lock
     - offset of each of the last 8 preamble samples from its nearest bit centre
     - within 0.125 T
   * - Gain lock
     - 0.1 (applied gain code - ``gain_default``) + channel gain error, at the same samples
     - within 1 dB
   * - Jitter
     - RMS offset from the bit centre over the data field, mean removed
     - under 3 % T
   * - Slip
     - drift of any later sample from the last preamble sample
     - at most 0.5 T

The tests below fail on any of these. A gate also fails when it holds no lock sample or fewer
than half the data field. Each measured gate prints its figures, so you can read them from the
test log even when the test passes.

.. list-table::
   :header-rows: 1

   * - Test
     - Gates checked
   * - ``rd_acq_corners_8``, ``rd_acq_corners_4``
     - one sector at each corner of +-1000 ppm and +-6 dB, initial phase 0.3 T, each read
       after the one before, so every corner after the first follows a 12 dB step. The
       preamble starts half a clock
       before and after the clock edge in turn (gate samples 28 and 35 at 8 lanes, 14 and 17
       at 4 lanes), where the gain load has the least room. Then three more sectors at
       +1000 ppm are read back to back at -6, +6 and -6 dB. The first follows the +6 dB corner
       after an idle gap, and the second and third acquire after a 12 dB step up and a 12 dB
       step down with no idle gap between the gates
   * - ``rd_acq_swing_8``, ``rd_acq_swing_4``
     - three pairs of a +6 dB sector and a -6 dB sector read 400 clocks after it, two pairs on
       the ideal PR4 channel and one on the Lorentzian channel with the loaded reference zone.
       The +6 dB sectors are read at 0.27 to 0.32 T from the bit centres, where a clipped coarse
       window reads furthest from its level (table below)
   * - ``rd_acq_gain_phase_8``, ``rd_acq_gain_phase_4``
     - sectors at a gain corner, each read with the first gate sample at a fixed sampling phase
       and the preamble start that ``+gain_point`` in its ``plusargs`` gives, on the reference
       channel or either swing channel below. The 8-lane points are read half a bit from the bit
       centres at +6 dB and on the bit centres at -6 dB, phases that the swing and corner tests
       (0.1 to 0.32 T) do not read. The 4-lane point is a -6 dB sector at -0.25 T whose
       preamble starts on the last sample of a clock (gate sample 17), where ``make
       acq_gain_phase`` found the gain load landing after the first lock samples
   * - ``rd_preamble_defect_8``, ``rd_preamble_defect_4``
     - the points of the ``make acq_defect`` grid that its ``plusargs`` name in
       ``+defect_point``, each a sector with a 128-bit dropout or asperity in its preamble, or
       without a defect for a point of kind 2. These gates are judged on decode, frame, slip and jitter, with lock and drift taken at the end
       of the gap field. The lockstep model, whose status and data the sector has matched, must
       frame it on the gate sample that took the first of the last 24 bits of mark B as written,
       and a ``GOOD`` sector must carry the written data
   * - ``rd_defect_compare_8``, ``rd_defect_compare_4``
     - three points of the ``make acq_defect`` grid judged as ``rd_preamble_defect``, a dropout
       from sector bit 21 with the gate 31 bits early at +1000 ppm, an asperity from bit 140 with
       the gate 12 bits early at -1000 ppm and a dropout from bit 60 with the gate 5 bits early at
       +1000 ppm. In both builds the coarse window of the first lies on the gap field. Every clock of
       loop codes and the status and data of every sector must match the lockstep model, which is
       the reduced form of ``make acq_defect_compare``
   * - ``rd_defect_start_8``, ``rd_defect_start_4``
     - eight sectors judged as ``rd_preamble_defect`` with the defect zone of that test, in the
       same points in both builds (table below)
   * - ``rd_acq_half_bit_8``, ``rd_acq_half_bit_4``
     - ten ``+gain_point`` sectors whose first gate sample lies almost half a bit from its bit
       centre, on the channels below. The narrow Lorentzian is read at -1000 ppm at -6 dB with
       0.49 T and the gate 15 bits before the preamble, at +6 dB with 0.48 T and 27 bits, and at
       -6 dB with -0.49 T and 27 bits. The loaded Lorentzian is read at -1000 ppm and +6 dB with
       0.50 T and 15 bits. The ideal PR4 is read at -6 dB with 0.49 T and 15 bits and at +6 dB
       with 0.48 T and 27 bits, each at -1000 and +1000 ppm, and at -1000 ppm at -6 dB with
       -0.49 T and at +6 dB with 0.50 T, both with 27 bits. Every gate must meet the lock
       criterion
   * - ``rd_acq_late_window_8``, ``rd_acq_late_window_4``
     - four ``+gain_point`` sectors whose coarse window can come late or whose zero-phase start
       begins about half a bit out. The narrow Lorentzian is read at -6 dB, at -1000 ppm with
       0.49 T and the gate 15 bits before the preamble, at +1000 ppm with 0.50 T and 23 bits,
       and at -1000 ppm with 0.50 T and 27 bits. The ideal PR4 is read at +1.96 dB and
       -1000 ppm with 0.39 T and 44 bits. Every gate must meet the lock criterion. A gate whose
       preamble starts further in than the default hold allows is held until the postamble
       has been read
   * - ``rd_defect_grid_8``, ``rd_defect_grid_4``
     - ten sectors judged as ``rd_preamble_defect``, with defects that start on preamble bits
       13 to 40 on the ideal PR4 and the narrow Lorentzian, in the same points in both builds
       (table below), on seeds 1 and 5. They are a reduced form of ``make acq_defect`` on those
       channels
   * - ``rd_defect_points_8``, ``rd_defect_points_4``
     - two sectors judged as ``rd_preamble_defect`` on the narrow Lorentzian, with the zone of
       ``rd_defect_start`` and a 128-bit dropout over sector bits 21 to 148, which leaves no clean
       32-bit window in the preamble. The first is read with the gate 15 bits early at -1000 ppm
       and the first sample on its bit centre, the second with the gate 31 bits early at
       +1000 ppm and the first sample +0.334 T from its bit centre. Each of seeds 1 to 3 draws its
       own data and noise
   * - ``rd_defect_mark_8``
     - six sectors judged as ``rd_preamble_defect`` on the narrow Lorentzian at +1000 ppm, with
       the zone of ``rd_defect_start``. The first three carry an asperity over sector bits 5 to
       132 with the gate 5 bits early, read with the first sample -0.33, -0.38 and -0.44 T from
       its bit centre. The last three carry a dropout over the same bits with the gate 13 bits
       early, read at +0.27, -0.37 and -0.25 T. Either defect leaves 27 clean preamble bits after
       it, and at either lead the last preamble clock also holds the first 3 bits of mark A.
       Seed 18
   * - ``rd_defect_merge_8``, ``rd_defect_merge_4``
     - eleven sectors judged as ``rd_preamble_defect`` on the narrow Lorentzian at +1000 ppm, with
       the zone of ``rd_defect_start``, each with an asperity over sector bits 15 to 142 and the
       gate 31 bits early, read with the first sample -0.45, -0.38, -0.30, -0.20, -0.10, 0, 0.10,
       0.20, 0.30, 0.40 and 0.48 T from its bit centre. A single clean preamble clock is left before
       the asperity, and in most of these sectors the unclean clocks of the asperity run on into
       those of mark A. Seed 8
   * - ``rd_defect_frame_8``, ``rd_defect_frame_4``
     - three sectors judged as ``rd_preamble_defect`` on the ideal PR4 at +1000 ppm with the gate
       2 bits early and the first sample on its bit centre. The sector is written with a copy of
       mark B in place of mark A and a second copy ending on gap-field bit 343 (``+write_over``),
       so that mark B matches twice outside its own range whatever the noise. The first sector has
       a dropout over sector bits 21 to 148, so its preamble run is detected on the gap field
       after the copy over mark A has been read. The second has a dropout over bits 100 to 227,
       which erases the first copy after the loops have acquired on the preamble, and the third
       has no defect. Each must be framed on mark B as written. Seed 1
   * - ``rd_acq_turn_8``, ``rd_acq_turn_4``
     - ten ``+gain_point`` sectors on the narrow Lorentzian with the gate 5 bits before the
       preamble. Seven are read at -6 dB and +1000 ppm with the first sample +0.45, +0.47,
       +0.494, +0.50, -0.45, -0.47 and -0.494 T from its bit centre. Three are read at
       +0.494 T, at -6 dB and -1000 ppm, at +6 dB and +1000 ppm, and at +6 dB and -1000 ppm.
       Every gate must meet the lock criterion
   * - ``rd_acq_corner_points_8``, ``rd_acq_corner_points_4``
     - eleven ``+gain_point`` sectors on the narrow Lorentzian at -6 dB whose first gate sample
       lies almost half a bit from its bit centre, on seed 6. Six are read at +1000 ppm, with
       +0.474, +0.484, +0.489 and +0.499 T and the gate 5 bits before the preamble, then +0.475
       and +0.485 T with 13 bits. Then come +0.494 T with 5 bits, +0.495 T with 13 bits, +0.48 T
       with 7 bits and -0.481 T with 20 bits, all at +1000 ppm, and -0.495 T with 21 bits at
       -1000 ppm. Every gate must meet the lock criterion. The noise of a sector depends on the
       sectors read before it, so the order of the list is kept as it is
   * - ``rd_k_run_8``, ``rd_k_run_4``
     - a sector whose data field repeats the longest zero run of the modulation code, read at
       +1000 and -1000 ppm with a gain error of -3 dB (8 lanes) or +3 dB (4 lanes)
   * - ``rd_slips_8``, ``rd_slips_4``
     - one cold-started sector at +1000 ppm and one at -1000 ppm
   * - ``rd_closed_plus1000_8``, ``rd_closed_minus1000_8``, ``rd_closed_plus1000_4``,
       ``rd_closed_minus1000_4``
     - each of 2 back-to-back sectors at +1000 or -1000 ppm (``+check_timing``)

The points of ``rd_defect_start`` are the following. The dropout keeps only the noise, and the
asperity adds 30 ADC codes at ``gain_default`` to every sample it covers. The zone takes
``ta_threshold`` 40, ``dropout_threshold`` 3, ``dropout_length`` 24 and ``guard_bits`` 8. On the
loaded Lorentzian both thresholds are scaled by 1.75 (to 70 and 5), as the design of its loaded
zone scales them, because that channel puts 28 codes on a unit of readback against 16.

.. list-table::
   :header-rows: 1

   * - Channel
     - Defect
     - Sector bits
     - Gate lead (bits)
     - Offset (ppm)
     - Initial phase (T)
   * - Narrow Lorentzian
     - dropout
     - 29 to 156
     - 8
     - -1000
     - 0
   * - Narrow Lorentzian
     - dropout
     - 29 to 156
     - 10
     - +1000
     - -0.10
   * - Narrow Lorentzian
     - dropout
     - 8 to 135
     - 31
     - +1000
     - 0
   * - Narrow Lorentzian
     - dropout
     - 12 to 139
     - 32
     - -1000
     - 0
   * - Ideal PR4
     - asperity
     - 30 to 157
     - 31
     - +1000
     - 0
   * - Lorentzian
     - dropout
     - 29 to 156
     - 8
     - -1000
     - 0
   * - Lorentzian
     - dropout
     - 8 to 135
     - 31
     - +1000
     - 0
   * - Lorentzian
     - dropout
     - 12 to 139
     - 32
     - -1000
     - 0

The points of ``rd_defect_grid`` take the same defects and zone. At 8 lanes the read model
loses the first, second and sixth when each is read alone (``make acq_model`` with
``ACQ_ARGS="--point ..."``, seed 1, 1ed0f64).

.. list-table::
   :header-rows: 1

   * - Channel
     - Defect
     - Sector bits
     - Gate lead (bits)
     - Offset (ppm)
     - Initial phase (T)
   * - Narrow Lorentzian
     - dropout
     - 13 to 140
     - 7
     - +1000
     - 0.30
   * - Narrow Lorentzian
     - asperity
     - 21 to 148
     - 15
     - +1000
     - 0.30
   * - Narrow Lorentzian
     - dropout
     - 29 to 156
     - 23
     - +1000
     - 0.30
   * - Narrow Lorentzian
     - asperity
     - 30 to 157
     - 7
     - -1000
     - 0.30
   * - Narrow Lorentzian
     - dropout
     - 21 to 148
     - 15
     - -1000
     - 0
   * - Narrow Lorentzian
     - asperity
     - 40 to 167
     - 15
     - +1000
     - -0.45
   * - Ideal PR4
     - dropout
     - 13 to 140
     - 7
     - +1000
     - 0
   * - Ideal PR4
     - dropout
     - 21 to 148
     - 31
     - +1000
     - 0
   * - Ideal PR4
     - asperity
     - 29 to 156
     - 15
     - -1000
     - 0
   * - Ideal PR4
     - dropout
     - 40 to 167
     - 31
     - +1000
     - 0.30

The swing tests and sweeps read the ideal PR4 and the loaded Lorentzian. Both use the target
[3, 0, -3] and put the preamble peak near 34 steps at +6 dB, so that a +6 dB coarse window holds
samples on the rails. The gain-phase and defect tests and sweeps can also read the narrow
Lorentzian, whose zone is built from fixed least-squares taps rather than designed.

.. list-table::
   :header-rows: 1

   * - Channel
     - Readback and noise
     - Zone
   * - Ideal PR4
     - band-limited PR4, where each transition reads 1 at the two bit centres after it, at 12 ADC
       steps per unit at code 128 (2 steps per target unit), with 0.5 steps RMS of noise
     - the designed reference zone with one tap of 256 on t3 (held), ``gain_default`` 128 and
       the ``acq_ripple`` (0) and ``acq_level`` of this readback (``crz_model_design_zone_pr4``)
   * - Lorentzian
     - the reference channel (Du = 2.0) at 23 dB, 1.23 steps RMS of noise at code 128
     - the loaded reference zone (``gain_default`` 177)
   * - Narrow Lorentzian
     - Lorentzian with PW50 of 2.0 channel bits (Du = 1.694), 27.1 ADC steps per unit of
       readback at code 128, with 1.2 steps RMS of noise
     - the reset values with the taps -2, -1, -3, -79, 255, -79, -3, -1, -2, 0 (t4 held) and the
       target [3, 0, -3]. ``gain_default`` (128), ``acq_ripple`` (4) and ``acq_level`` (4260)
       follow from :doc:`units/loops` (Zone gain values) on this channel
       (``crz_model_narrow_channel``)

Cover points
------------

Every unit in the table has its own cover module in ``dv/coverage``
(``crz_<unit>_cover.sv``), bound to the unit with ``bind`` and compiled only into coverage builds
through ``dv/coverage/covers.f``. A cover point is an SVA ``cover property`` on the unit's own
ports and internal signals, so the RTL and its checkers stay unchanged. ``make coverage`` counts
each point over the merged data of every covered seed and fails if one is missed. The last
column names up to three tests that reached the point in the runs described after the table.

``make test`` builds every unit and top-level test with coverage. The top-level tests of a lane
count share one binary, so the 4-lane tests also count the logic that only the 4-lane build has,
such as the shared soft-detector instance and its dispatch between live and replay windows.

.. list-table::
   :header-rows: 1
   :widths: 27 14 37 22

   * - Cover point
     - Unit
     - What it shows
     - Tests that reach it
   * - ``crz_control_cover.c_apb_write_error``
     - Register block
     - A write is refused with ``pslverr``
     - ``control_apb`` and ``control_regs``
   * - ``crz_control_cover.c_apb_read_error``
     - Register block
     - A read is refused with ``pslverr``
     - ``control_apb`` and ``control_regs``
   * - ``crz_control_cover.c_apb_wait_state``
     - Register block
     - A transfer waits with ``pready`` low (zone table access)
     - ``control_apb``, ``control_regs``, ``control_zones`` and ``ctl_soft_reset_8``
   * - ``crz_control_cover.c_soft_reset``
     - Register block
     - Software starts a soft channel reset
     - ``control_apb``, ``control_zones``, ``ctl_soft_reset_8`` and 3 more
   * - ``crz_control_cover.c_irq``
     - Register block
     - The interrupt line rises
     - ``control_apb``, ``control_stats``, ``ctl_gates_8`` and 3 more
   * - ``crz_control_cover.c_wr_status_lost``
     - Register block
     - The write path reports a dropped write status
     - ``control_stats`` and ``wr_status_lost_8``
   * - ``crz_control_cover.c_redecode_command``
     - Register block
     - Software issues a re-decode command
     - ``control_apb``, ``rd_redecode_8``, ``rd_redecode_erased_8`` and ``rd_uncorrectable_pair_8``
   * - ``crz_control_cover.c_redecode_refused``
     - Register block
     - A re-decode command is refused
     - ``control_stats``, ``rd_redecode_8``, ``rd_redecode_erased_8`` and ``rd_uncorrectable_pair_8``
   * - ``crz_control_cover.c_stats_snapshot``
     - Register block
     - The statistics are frozen into a snapshot
     - ``control_apb``, ``control_stats``, ``ctl_stats_8`` and 3 more
   * - ``crz_control_zones_cover.c_bank_switch``
     - Zone banks
     - A starting sector takes the pending bank
     - ``control_zones``, ``ctl_reset_8``, ``ctl_reset_busy_8`` and 28 more
   * - ``crz_control_zones_cover.c_bank_switch_mid_traffic``
     - Zone banks
     - The bank switches while live sectors still use the old bank
     - ``control_zones``
   * - ``crz_control_zones_cover.c_zone_loaded``
     - Zone banks
     - A zone finishes loading into the idle bank
     - ``control_apb``, ``control_zones``, ``ctl_reset_8`` and 29 more
   * - ``crz_control_zones_cover.c_next_zone_while_loading``
     - Zone banks
     - Software names a new zone while a load runs
     - ``control_apb`` and ``control_zones``
   * - ``crz_gate_cover.c_retry_normal``
     - Gate qualification
     - A sector starts in ``RETRY_NORMAL``
     - ``ctl_gates_8``, ``ctl_reset_8``, ``ctl_reset_busy_8`` and 28 more
   * - ``crz_gate_cover.c_retry_extended``
     - Gate qualification
     - A sector starts in ``RETRY_EXTENDED``
     - ``gate_qual``, ``rd_redecode_8``, ``rd_retry_extended_8`` and ``rd_retry_modes_8``
   * - ``crz_gate_cover.c_retry_force_sync``
     - Gate qualification
     - A sector starts in ``RETRY_FORCE_SYNC``
     - ``gate_qual`` and ``rd_retry_modes_8``
   * - ``crz_gate_cover.c_retry_frozen``
     - Gate qualification
     - A sector starts in ``RETRY_FROZEN``
     - ``gate_qual``, ``rd_frozen_retry_8`` and ``rd_retry_modes_8``
   * - ``crz_gate_cover.c_retry_redecode``
     - Gate qualification
     - A sector starts in ``RETRY_REDECODE``
     - ``gate_qual``
   * - ``crz_gate_cover.c_rd_gate_in_write``
     - Gate qualification
     - A read gate rises during a write and is ignored
     - ``ctl_gates_8``, ``ctl_reset_8`` and ``gate_qual``
   * - ``crz_gate_cover.c_wr_gate_in_read``
     - Gate qualification
     - A write gate rises during a read and is ignored
     - ``ctl_gates_8``, ``ctl_stats_8``, ``gate_qual`` and ``wr_errors``
   * - ``crz_gate_cover.c_gate_zone_not_ready``
     - Gate qualification
     - A gate rises while a zone loads and is refused
     - ``ctl_zone_switch_8`` and ``gate_qual``
   * - ``crz_gate_cover.c_gate_overlap``
     - Gate qualification
     - The gate-overlap event is raised
     - ``ctl_gates_8``, ``ctl_reset_8``, ``ctl_stats_8`` and 2 more
   * - ``crz_write_path_cover.c_wr_backpressure``
     - Write path
     - The write-data port holds ``tready`` low against valid data
     - ``ctl_reset_busy_8``, ``ctl_soft_reset_8``, ``ctl_soft_reset_busy_8`` and 24 more
   * - ``crz_write_path_cover.c_wr_host_gap``
     - Write path
     - The host pauses inside a sector
     - ``ctl_gates_8``, ``ctl_reset_8``, ``ctl_reset_busy_8`` and 30 more
   * - ``crz_write_path_cover.c_status_backpressure``
     - Write path
     - A write status waits for the status merge
     - ``wr_status_lost_8``, ``write_path`` and ``write_path_4``
   * - ``crz_write_path_cover.c_status_queue_full``
     - Write path
     - The 4-entry write status queue is full
     - ``wr_status_lost_8``, ``write_path`` and ``write_path_4``
   * - ``crz_write_path_cover.c_status_queue_drained``
     - Write path
     - The status queue empties after holding a status
     - ``ctl_gates_8``, ``ctl_reset_8``, ``ctl_reset_busy_8`` and 30 more
   * - ``crz_write_path_cover.c_status_dropped``
     - Write path
     - A status finds the queue full and is dropped
     - ``wr_status_lost_8``, ``write_path`` and ``write_path_4``
   * - ``crz_write_path_cover.c_soft_reset_mid_sector``
     - Write path
     - A soft reset arrives while a sector is serialized
     - ``ctl_soft_reset_8``, ``wr_errors``, ``wr_status_lost_8`` and 2 more
   * - ``crz_write_path_cover.c_soft_reset_status_queued``
     - Write path
     - A soft reset arrives with statuses queued
     - ``ctl_soft_reset_8``, ``wr_errors``, ``wr_status_lost_8`` and 2 more
   * - ``crz_write_path_cover.c_encoder_abort``
     - Write path
     - The encoder abandons a sector
     - ``ctl_soft_reset_8``, ``ctl_soft_reset_busy_8``, ``wr_errors`` and 3 more
   * - ``crz_frontend_cover.c_asperity``
     - Front end
     - An asperity onset is flagged
     - ``fe_defect_4``, ``fe_defect_8``, ``rd_defect_timing_8`` and 2 more
   * - ``crz_frontend_cover.c_dropout``
     - Front end
     - A dropout onset is flagged
     - ``fe_defect_4``, ``fe_defect_8``, ``rd_defect_timing_8`` and 7 more
   * - ``crz_frontend_cover.c_erased_samples``
     - Front end
     - Samples leave the front end with erasure flags
     - ``fe_defect_4``, ``fe_defect_8``, ``rd_defect_timing_8`` and 7 more
   * - ``crz_frontend_cover.c_dc_frozen``
     - Front end
     - The offset loop holds on a frozen decision
     - ``fe_defect_4``, ``fe_defect_8``, ``rd_frozen_retry_8`` and 2 more
   * - ``crz_frontend_cover.c_offset_restart``
     - Front end
     - The offset loop takes a restart clock
     - ``fe_defect_4`` and ``fe_defect_8``
   * - ``crz_eq_lms_cover.c_lms_adapt``
     - Equalizer LMS
     - An LMS step updates the taps
     - ``eq_lms_4``, ``eq_lms_8``, ``rd_lms_accuracy_8`` and 4 more
   * - ``crz_eq_lms_cover.c_lms_frozen``
     - Equalizer LMS
     - An LMS step is computed but adaptation is off (freeze)
     - ``ctl_gates_8``, ``ctl_reset_8``, ``ctl_reset_busy_8`` and 35 more
   * - ``crz_eq_lms_cover.c_lms_factory_load``
     - Equalizer LMS
     - The factory taps are loaded
     - ``ctl_gates_8``, ``ctl_reset_busy_8``, ``ctl_soft_reset_busy_8`` and 33 more
   * - ``crz_eq_lms_cover.c_lms_sector_start``
     - Equalizer LMS
     - A sector start restarts the adaptation
     - ``ctl_gates_8``, ``ctl_reset_busy_8``, ``ctl_soft_reset_busy_8`` and 33 more
   * - ``crz_gain_loop_cover.c_gain_update``
     - Gain loop
     - A gain error is applied
     - ``ctl_gates_8``, ``ctl_reset_busy_8``, ``ctl_soft_reset_busy_8`` and 23 more
   * - ``crz_gain_loop_cover.c_gain_frozen``
     - Gain loop
     - A gain error arrives while the loop is frozen
     - ``loop_random_4``, ``loop_random_8``, ``rd_redecode_erased_8`` and ``rd_status_lost_8``
   * - ``crz_gain_loop_cover.c_gain_hold_on_defect``
     - Gain loop
     - The loop holds on flagged samples
     - ``loop_random_4``, ``loop_random_8``, ``rd_defect_timing_8`` and 3 more
   * - ``crz_timing_loop_cover.c_timing_update``
     - Timing loop
     - A timing error is applied
     - ``ctl_gates_8``, ``ctl_reset_busy_8``, ``ctl_soft_reset_busy_8`` and 23 more
   * - ``crz_timing_loop_cover.c_timing_frozen``
     - Timing loop
     - A timing error arrives while the register freeze is set
     - ``loop_random_8``, ``rd_redecode_erased_8`` and ``rd_status_lost_8``
   * - ``crz_timing_loop_cover.c_timing_retry_frozen``
     - Timing loop
     - A timing error arrives in a sector read in ``RETRY_FROZEN``
     - ``loop_random_4`` and ``loop_random_8``
   * - ``crz_timing_loop_cover.c_timing_hold_on_defect``
     - Timing loop
     - The loop holds on flagged samples
     - ``loop_random_4``, ``loop_random_8``, ``rd_defect_timing_8`` and 3 more
   * - ``crz_format_cover.c_frame_mark_a``
     - Format unit
     - A sector is framed on mark A
     - ``ctl_reset_busy_8``, ``ctl_soft_reset_busy_8``, ``e2e_back_to_back_8`` and 28 more
   * - ``crz_format_cover.c_frame_mark_b``
     - Format unit
     - A sector is framed on mark B in window A
     - ``ctl_reset_busy_8``, ``ctl_soft_reset_busy_8``, ``e2e_back_to_back_8`` and 14 more
   * - ``crz_format_cover.c_frame_window_b``
     - Format unit
     - A sector without a preamble detection is framed in window B
     - ``fmt_missed_4``, ``fmt_missed_8`` and ``rd_defect_timing_8``
   * - ``crz_format_cover.c_frame_forced``
     - Format unit
     - A sector is framed by force after both marks are missed
     - ``fmt_missed_4``, ``fmt_missed_8``, ``fmt_window_4`` and 2 more
   * - ``crz_format_cover.c_sync_missed``
     - Format unit
     - A sector closes as ``SYNC_MISSED``
     - ``ctl_gates_8``, ``ctl_stats_8``, ``fmt_mark_b_4`` and 6 more
   * - ``crz_format_cover.c_preamble_expired``
     - Format unit
     - The preamble search expires without a detection
     - ``ctl_gates_8``, ``ctl_stats_8``, ``fmt_missed_4`` and 3 more
   * - ``crz_format_cover.c_gate_fell``
     - Format unit
     - The read gate falls before the sector is complete
     - ``ctl_stats_8``, ``fmt_gates_4``, ``fmt_gates_8`` and 5 more
   * - ``crz_format_cover.c_orphan_start``
     - Format unit
     - A sector starts that has no entry (orphan)
     - ``fmt_reset_4`` and ``fmt_reset_8``
   * - ``crz_format_cover.c_soft_reset_mid_sector``
     - Format unit
     - A soft reset arrives while a sector is captured
     - ``ctl_soft_reset_busy_8``, ``fmt_reset_4`` and ``fmt_reset_8``
   * - ``crz_format_cover.c_restart``
     - Format unit
     - A decision clock carries ``dec.restart``
     - ``fmt_restart_4`` and ``fmt_restart_8``
   * - ``crz_sector_manager_cover.c_alloc_granted``
     - Sector manager
     - The format unit is granted slots
     - ``ctl_reset_busy_8``, ``ctl_soft_reset_busy_8``, ``e2e_back_to_back_8`` and 36 more
   * - ``crz_sector_manager_cover.c_alloc_refused``
     - Sector manager
     - A slot request is refused
     - ``mgr_overrun``, ``rd_overrun_8`` and ``rd_status_lost_8``
   * - ``crz_sector_manager_cover.c_llr_slots_all_busy``
     - Sector manager
     - Every LLR slot is busy
     - ``mgr_basic``, ``mgr_basic_4``, ``mgr_deadline`` and 11 more
   * - ``crz_sector_manager_cover.c_job_first_pass``
     - Sector manager
     - A first-pass decoding job is accepted
     - ``ctl_reset_busy_8``, ``ctl_soft_reset_busy_8``, ``e2e_back_to_back_8`` and 36 more
   * - ``crz_sector_manager_cover.c_job_second_global_iteration``
     - Sector manager
     - A second-pass job is accepted (second global iteration)
     - ``mgr_edf``, ``mgr_edf_4``, ``mgr_replay`` and 4 more
   * - ``crz_sector_manager_cover.c_job_write_ext``
     - Sector manager
     - A job that writes extrinsic values back is accepted
     - ``mgr_basic_4``, ``mgr_edf``, ``mgr_edf_4`` and 10 more
   * - ``crz_sector_manager_cover.c_deadline_stop``
     - Sector manager
     - A job is stopped at its deadline
     - ``mgr_deadline``, ``mgr_deadline_4``, ``mgr_replay`` and 4 more
   * - ``crz_sector_manager_cover.c_replay``
     - Sector manager
     - A replay through the soft detector starts
     - ``mgr_edf``, ``mgr_edf_4``, ``mgr_expire`` and 5 more
   * - ``crz_sector_manager_cover.c_replay_cut``
     - Sector manager
     - A replay is cut short
     - ``mgr_retain``
   * - ``crz_sector_manager_cover.c_erasure_pointers``
     - Sector manager
     - Erasure pointers are applied to a slot
     - ``mgr_basic``, ``mgr_basic_4``, ``mgr_deadline`` and 15 more
   * - ``crz_sector_manager_cover.c_redecode``
     - Sector manager
     - A re-decode of the retained sector starts
     - ``mgr_retain``, ``rd_redecode_8``, ``rd_redecode_erased_8`` and ``rd_uncorrectable_pair_8``
   * - ``crz_sector_manager_cover.c_redecode_with_erasure``
     - Sector manager
     - A re-decode starts for a sector with erasure ranges
     - ``mgr_retain`` and ``rd_redecode_erased_8``
   * - ``crz_sector_manager_cover.c_redecode_cancel``
     - Sector manager
     - A re-decode is cancelled
     - ``mgr_retain``
   * - ``crz_sector_manager_cover.c_desc_backpressure``
     - Sector manager
     - A descriptor waits for the read output
     - ``ctl_soft_reset_busy_8``, ``mgr_basic``, ``mgr_basic_4`` and 14 more
   * - ``crz_sector_manager_cover.c_soft_reset_mid_sector``
     - Sector manager
     - A soft reset arrives with busy slots
     - ``ctl_soft_reset_busy_8``
   * - ``crz_manager_slots_cover.c_no_data_record_slot_filling``
     - Slot table
     - A captured sector's no-data record arrives before its slot fills
     - ``mgr_basic``, ``mgr_basic_4`` and ``rd_postamble_fall_8``
   * - ``crz_manager_slots_cover.c_no_data_record_slot_full``
     - Slot table
     - A captured sector's no-data record arrives after its slot has filled
     - ``mgr_basic`` and ``mgr_basic_4``
   * - ``crz_ldpc_decoder_cover.c_early_stop``
     - LDPC decoder
     - A job ends early on a zero syndrome
     - ``ctl_reset_busy_8``, ``ctl_soft_reset_busy_8``, ``e2e_back_to_back_8`` and 21 more
   * - ``crz_ldpc_decoder_cover.c_early_stop_first_iteration``
     - LDPC decoder
     - A job converges in its first iteration
     - ``ctl_reset_busy_8``, ``ctl_soft_reset_busy_8``, ``e2e_back_to_back_8`` and 18 more
   * - ``crz_ldpc_decoder_cover.c_iteration_cap``
     - LDPC decoder
     - A job ends without converging, at its cap or stopped
     - ``ldpc_decoder``, ``rd_redecode_8``, ``rd_redecode_erased_8`` and 4 more
   * - ``crz_ldpc_decoder_cover.c_deadline_stop``
     - LDPC decoder
     - The stop line is raised for the job in the engine
     - ``ldpc_decoder``
   * - ``crz_ldpc_decoder_cover.c_load_during_iterations``
     - LDPC decoder
     - A job loads while another iterates
     - ``ldpc_decoder``
   * - ``crz_ldpc_decoder_cover.c_writeout_during_iterations``
     - LDPC decoder
     - A job is written out while another iterates
     - ``ldpc_decoder``
   * - ``crz_read_output_cover.c_rd_backpressure``
     - Read output
     - The read-data port holds ``tready`` low against valid data
     - ``ctl_reset_busy_8``, ``ctl_soft_reset_busy_8``, ``e2e_back_to_back_8`` and 20 more
   * - ``crz_read_output_cover.c_status_backpressure``
     - Read output
     - A read status waits for the status merge
     - ``out_sector``
   * - ``crz_read_output_cover.c_fifo_full``
     - Read output
     - The word FIFO is full
     - ``ctl_reset_busy_8``, ``ctl_soft_reset_busy_8``, ``out_sector`` and 2 more
   * - ``crz_read_output_cover.c_fifo_drained``
     - Read output
     - The word FIFO empties after holding words
     - ``ctl_reset_busy_8``, ``ctl_soft_reset_busy_8``, ``e2e_back_to_back_8`` and 21 more
   * - ``crz_read_output_cover.c_status_only_sector``
     - Read output
     - A sector without data is reported by status only
     - ``ctl_gates_8``, ``ctl_reset_8``, ``ctl_soft_reset_8`` and 7 more
   * - ``crz_read_output_cover.c_soft_reset_mid_sector``
     - Read output
     - A soft reset arrives while a sector is sent
     - ``ctl_soft_reset_busy_8`` and ``out_sector``
   * - ``crz_status_merge_cover.c_both_directions``
     - Status merge
     - Read and write statuses wait at once
     - ``out_merge``
   * - ``crz_status_merge_cover.c_status_backpressure``
     - Status merge
     - The status port holds ``tready`` low against a valid status
     - ``ctl_gates_8``, ``ctl_reset_busy_8``, ``ctl_soft_reset_8`` and 23 more

The test column was recorded at 5d9b0e4. It comes from the coverage data of a ``make ci`` run in
which only the unit tests, the 8-lane top-level tests and ``wr_errors`` were built with coverage,
so it names no 4-lane top-level test. The rows of ``c_orphan_start``,
``c_no_data_record_slot_full`` and ``c_both_directions`` come from runs of ``python3
dv/bin/run_tests.py --coverage`` that included every unit test. Failing seeds keep no data, so a
point that only a listed failing test reaches shows no test. Two points that cannot occur are
checked as the assertions below instead of being covered. The figures of the last ``make
coverage`` run are in :doc:`results` (Coverage and planted faults).

Cases that cannot occur
~~~~~~~~~~~~~~~~~~~~~~~

A case that the design rules out cannot be a cover point, because no test can reach it. Its
cover module asserts instead that the case never happens, and the assertion runs in every
coverage build that contains the unit, the unit tests and the top-level tests alike.
``make coverage`` fails on an assertion of a cover module that this table does not name.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Assertion
     - Unit
     - Why the case cannot occur
   * - ``crz_read_output_cover.a_column_queue_never_full``
     - Read output
     - The column queue has 3 entries, but a column read is issued only while the entries, plus
       the read in flight, less a pop in the same clock, number fewer than 2. Entries and read in
       flight together therefore never exceed 2, and the third entry is never written.
   * - ``crz_sector_manager_cover.a_job_never_waits``
     - Sector manager
     - The scheduler offers a job only in the clock after it saw ``req_ready`` high without a
       take. The decoder holds ``req_ready`` high while it holds fewer than 2 jobs (asserted in
       ``crz_ldpc_decoder_checker``), so ``req_ready`` falls only when it takes a job, and an
       offered job is taken in its first clock.

Proofs
------

SymbiYosys proofs are in ``dv/formal``. Each property is also written as a concurrent assertion in
the unit's bound checker, so it runs in every simulation.

The engines call ``yosys-abc``, ``yices-smt2`` and ``bitwuzla``. ``dv/formal/solvers.sh`` lists the
programs that the engine lines of a setup name, ``.ci/run`` prints a line for each one that is not
installed, and ``make formal`` fails a proof whose programs are missing without starting it, even
when the proof is listed in ``dv/known_failures.txt``.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
   * - ``modcode``
     - The modulation encoder's output stream never violates its k, I and MTR limits
   * - ``fdts``
     - The FDTS/DF decision equals the maximum-metric path decision, and the track level of a
       sector start is the level of the maximum-metric path over its first three samples or, when
       the start stays open, the level told by its first transition
   * - ``sd_pm``
     - Normalized path metrics never overflow
   * - ``status_judge``
     - A sector is reported good only with a zero syndrome and a matching CRC
   * - ``control_banks``
     - Zone bank hand-over rules
   * - ``mgr_desc_order``
     - Sector descriptors leave the sector manager in sector order
   * - ``mgr_slots``
     - No LLR, sample, a-priori or output slot is held by two owners, every captured sector is
       closed once and only then frees its LLR slot, records pair with grants in capture order,
       and a sector frees its LLR slot within 9 clocks of its stop time. Bounded at 15 clocks
       (``abc bmc3``), with time abstracted (:doc:`units/sector_manager`)
   * - ``fmt_mutant_m37``
     - The format unit with planted fault M37 drives the same outputs as the original in every
       clock, from any state the two copies share and with hard and soft resets in any clock
       (unbounded, ``prove8`` and ``prove4``)

The ``fmt_mutant_m37`` check has no checker counterpart, because it compares two copies of the
format unit. ``dv/mutants/plant.py`` writes the planted copy at run time from the row of the
fault table. Both copies get the same inputs and start from one arbitrary state, because every
register and every word of the frame ring is assumed equal in the first clock only. Hard and soft
resets may come in any clock. Every output port is compared in every clock, and the proof is a
1-induction (``smtbmc`` with bitwuzla) over a relation between the two copies. The relation holds
every register of the two copies equal except those that the extra word reaches, which may
differ only under the conditions below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Registers
     - May differ only while
   * - ``s1_valid`` to ``s5_valid``
     - The mutant holds the extra word in that stage with start and base zero, no sector start is
       in a later stage, and the sector state is idle. In stage 1 the preamble detector is also
       disarmed, and its stage registers and the sync code history are zero.
   * - ``u_preamble.stage_valid``
     - The extra word is in the detector's stage with no start and no erased bit, and the detector
       is disarmed.
   * - ``u_preamble.prev_erase``, ``stage_trail``, ``stage_all``
     - No start is in the detector's stage, and the detector is disarmed.
   * - ``u_preamble.run``
     - The detector is disarmed, so the next sector start clears the run before it is used.
   * - ``u_sync.hist_erase``
     - No sector start is in stages 2 to 4, a start in stage 1 is valid, and the sector state is
       idle.
   * - ``u_sync`` partial sums, distances and hits
     - No sector start is in the stage the value belongs to or a later one, and the sector state
       is idle.

The two tasks together took 1.4 and 2.3 minutes of wall-clock time (77 and 100 CPU s) in two runs
of this proof's line of ``make formal`` under ``/usr/bin/time``, on a machine with a load average
of 15. Each task stops as failed after 420 s. The tasks ``cover8`` and ``cover4`` are run by hand.
They reach a difference in ``s5_valid``, in the preamble run and in both sync hits, so the
relation's conditions are not empty. As a check of the comparison itself, the same miter with
``acq.sync`` set during reset instead of ``s1_valid`` fails in the first clock after the reset.
That run is not kept.

Gate-level runs
---------------

Every layout piece of :doc:`layout` has a testbench in ``syn/gls`` that runs on the piece's
netlist in Icarus at zero delay. You run all of them with ``make -C syn gls`` and one with
``make -C syn gls-<piece>``. A run passes only if it prints ``GLS PASSED``. Each testbench holds
reset with every other input unknown, so a flop that the reset port does not clear shows up as an
unknown control output, and every control output is checked for 0 or 1 at each falling clock
edge after reset. The expected values come from the C models or from the tables of the code
header, never from the RTL. Pieces that fit a unit test also run it in Verilator with the rest
of their unit in RTL. ``make -C syn gls-top`` places unit netlists under the RTL top of the chip
testbench and runs a write and a read scenario on them.

The decoder piece (``crz_ldpc_decoder_syn``) is the whole decoder at a lifting size of 8. Its
netlist runs the reduced decoder test ``ldpc_decoder_z8`` in Verilator behind the decoder's own
ports, against the reference decoder and the C model on the reduced code, with the testbench's
probes of internal signals left out (``+define+CRZ_GLS_NETLIST``). Its reset check
(``syn/gls/xstart_tb.py``) starts every flop and macro from X in Icarus, holds reset with every
other input unknown and then checks ``job_req_ready``, ``job_done_valid``, ``llr_rd_en``,
``hd_valid`` and ``ext_valid`` for 64 clocks.

The manager piece (``crz_sector_manager_syn``) is the whole sector manager at a lifting size of 8
with 2 LLR slots. It is synthesized and checked at gate level but not laid out (see
:doc:`units/sector_manager`, Reduced size). Its synthesis netlist runs ``mgr_basic_z8``,
``mgr_deadline_z8``, ``mgr_replay_z8`` and ``mgr_retain_z8`` in Verilator behind the manager's own
ports, and its reset check holds reset from X and then checks the allocation answer, the replay
and job handshakes, ``job_stop``, ``job_stop_slots``, ``desc_valid``, the retain outputs and
``status_lost`` for 64 clocks. All four tests and the reset check passed on the one synthesis
netlist of the piece that has been checked.

Planted faults
--------------

``dv/mutants/mutants.tsv`` lists one-line RTL faults. Every row is a deliberate test bug, applied
only to a copy of the tree. ``make mutants`` runs the rows of the units whose own tests pass
against each row's test. A row is killed when its test fails on the mutant. You can run one row with
``python3 dv/mutants/run_mutants.py M37``.

``dv/mutants/draw.py`` draws the lines with ``shuf`` from the RTL of the units, half from control
logic and half from datapath logic, and gives each line the first operator of a fixed list that
applies to it. The table was committed before any run, and a later draw only adds rows. A row
leaves the table only when it does not build or its line is gone. A build error never kills a
row, but the cycle watchdog of its testbench does. At most two surviving
rows may be waived, each with its reason in ``dv/mutants/waivers.tsv``.

A row whose pattern names several tests stops at the first failure. The runner then starts with
the test that killed the row when ``dv/bin/costs.tsv`` was last recorded (``--record-costs``), and
after it builds the cheapest of the other tests first, by the figures in the same file, and runs
its seeds, also cheapest first, before it starts the next build. A test that times out does not
stop the row, and the row counts as killed only when a test fails. A row that the first test kills therefore
builds only one binary. A build that fails stops the row as well. A build or seed that cannot
be started (a missing tool, for example) counts as failed and releases its place, so the other
jobs of the run still finish.

``make test`` checks this behaviour first with ``dv/bin/check_runner.py``, which runs the runner
on a few stand-in tests with a stand-in Verilator and takes a few seconds. It fails if a failing
seed or build does not stop the run, if a listed failure does, if a listed test that passes or
a time-out is not reported as such, if ``--first`` does not run its test first, if the
``tests:`` line of CPU time is missing, or if the runner does not return within 60 s.

The table holds 31 rows, and none is waived or listed as a survivor. A number missing from the
sequence belongs to a row that left the table because its line is gone. M41, in the sync correlator, turns the erasure of a transition bit from either of its code bits into both, so an erased run of
``m`` bits inside a mark removes ``m - 1`` transition bits instead of ``m + 1``, and
``fmt_mark_b_8`` fails on it at the erasure limit. M37 survives its tests and is proved
equivalent to the design:

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Row
     - Test
     - Status
   * - M37 (format unit, ``s1_valid`` held high during reset)
     - ``fmt_random_8``, ``fmt_gates_8``, ``fmt_missed_8``, ``fmt_reset_8``
     - Proved equivalent by ``fmt_mutant_m37`` in ``make formal`` and listed in
       ``dv/mutants/equivalent.tsv``. For such a row ``run_mutants.py`` runs no test. It checks
       that the proof plants the row, that every task that ``make formal`` runs from it is
       unbounded, and that the proof is not listed in ``dv/known_failures.txt``.
