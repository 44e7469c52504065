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
     - With its sector written by the write model, the normal read ends with ``LOOP_FREQ`` at 56,
       and the frozen-loops retry that holds it misses phase lock by 0.175 T and does not decode.
       The loop codes equal the model's on every clock. Whether phase lock with frozen loops can
       be expected for every placement of the sector has not been worked out.
   * - ``rd_acq_corners_8`` (``make test``)
     - The -6 dB sector read after the +6 dB corner at +1000 ppm, after an idle gap, locks its gain
       1.2 dB off against 1.0 dB (seed 1). The read model gives the same figure.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Reason
   * - Acquisition after a gain step, 8 lanes (``make acq_steps``)
     - 136 of 144 points meet every figure (all 72 at 4 lanes). Four end the preamble 0.132 to
       0.154 T off and four land the gain 1.1 to 1.4 dB off, all after a step of 9 to 12 dB. The
       causes have not been traced (:doc:`units/loops`, Known limits).
   * - Jitter over the longest k run (``make acq_k_run ACQ_ARGS="--seed 3"``)
     - One 4-lane sector of 20 at +1000 ppm reaches 3.09 % T RMS against 3 %. Seeds 1 and 2 pass.
       The slope of the timing error falls to about 0.28 of its design value over such a field
       (:doc:`units/loops`, Decision-directed loops).
   * - Gain drift within 3 codes (``make gain_settle ACQ_ARGS="--seed 2"``)
     - All four runs fail (3.16 to 4.00 codes). Seed 1 passes at exactly 3.00 codes. The
       acquisition lands below the zero-forcing level because the reference zone's
       ``acq_level`` is low for its taps (:doc:`units/loops`, Known limits).
   * - Full design placed, routed and timed at 425 MHz (``make pnr``)
     - Laid out piece by piece only, and not every piece passes or has run (Layout below).

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason
   * - Removal of the folded third harmonic of the 2T preamble
     - Not built. It biases the coarse angle by up to 0.015 T (``make acq_phase``). A correction
       table would depend on the density and need a zone field.
   * - Correction of the coarse-window bias
     - Not built. The model measures a mean error of about 0.008 T besides the fold.
   * - Gain load for a sector 12 dB away from the one before
     - Only a fixed rail extension of 6 steps. A zone that loads the ADC harder than the sweep
       zone clips further and reads low, and a sector read 12 dB low at 8 lanes rests on the
       coarse window alone.
   * - Gain load on a noisy first clock of the coarse window, 8 lanes
     - A first-clock group that reads low in the noise moves the coarse window, the gain load and
       the fit one clock later. How often this happens has not been counted.

Checks not run or limited
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Reason
   * - Slot-table proof (``dv/formal/mgr_slots``)
     - Bounded at 15 clocks. ``abc pdr`` gave no result in 15 minutes. The proof assumes that the
       passes of a sector end before its stop time, which the deadline arithmetic ensures.
   * - FDTS proof (``dv/formal/fdts``)
     - 3-bit samples at the targets [3, 0, -3] and [2, 1, -3] only, because runs with free taps did
       not end in 20 minutes. ``fdts_planes`` and the bound checker cover the full widths.
   * - Read gate in the first clock after a soft reset
     - Tested in ``fmt_reset`` only. No top-level test raises a read gate in that clock.
   * - Write gate in the first clock after ``rst_n``
     - No top-level test. ``ctl_reset`` holds both gates across the reset instead.
   * - Decoder full at a reset (``ctl_reset_busy_*``, ``ctl_soft_reset_busy_*``)
     - Three sectors are in flight by construction, but no check shows that all three LLR slots
       are held when the reset comes.
   * - Framing after a gate in the first clock after ``rst_n`` (``rd_reset_first_gate_*``)
     - The reset zone values give ``SYNC_MISSED`` in the design and the model, so framing and data
       are not compared.
   * - Detector BER of ``rd_lms_accuracy_8``
     - The test passes, but its BER at 23 dB is 2.72e-5 against 1.65e-5 in ``make accuracy``. The
       gap is not explained beyond the 40 errors counted and the different channel seed.
   * - Design write ahead of a read
     - Most read tests take their track from the write model (:doc:`verification`, Seed length),
       so a write fault that only a read of many sectors would show is less likely to be caught.
   * - Read status drop at the top level
     - Only the drop of ``OVERRUN`` records is reached at the top level. The drop of a captured
       sector is tested in ``mgr_status_lost`` alone.
   * - Gate-level runs of the full builds
     - None. ``make -C syn gls-top`` has run with the mapped write path of the ``crz_rdc4``
       ``misc`` group alone, on seed 1. The run with all seven units of that group did not finish
       its Verilator build, and no other group has been run.
   * - Gate-level runs of the pieces
     - The SOVA netlist has not run in ``sd_live_8`` (the build did not end), and the estimator
       netlist not in the loop tests. The 4-lane manager tests and ``control_zones`` cannot run
       on the netlists, and the one-slot LLR buffer and the decoder issue piece run their Icarus
       testbenches only.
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
     - Not synthesized since the projection was added.
   * - Layout results under the present constraints
     - None yet. Every layout result was measured with the earlier port constraints
       (:doc:`layout`, Constraints).
   * - ``crz_mgr_slots_syn`` (``make pnr-crz_mgr_slots_syn``)
     - Failed hold repair in clock-tree synthesis at the buffer cap (-143 ps) under the earlier
       constraints, with about 2,800 input ports feeding flops directly.
   * - ``crz_dec_issue_syn`` (``make pnr-crz_dec_issue_syn``)
     - Failed in clock-tree synthesis under the earlier constraints. Hold repair needed 15,817
       buffers, and 138 of them could not be placed.
   * - ``crz_mgr_llr_buffer_syn`` (``make -C syn synth-crz_mgr_llr_buffer_syn``)
     - -389.7 ps before placement, from the ``write_parity_slot`` port through the slot steering
       to a parity macro address. Not laid out.
   * - ``crz_loop_acq_syn`` (``make -C syn synth-crz_loop_acq_syn``)
     - -181.1 ps before placement, from a flop to the port ``est_gain_value`` (measured at commit
       73f4379, before the later estimator changes). At 117,705 cells it is too large for a piece
       and has no sub-units, so it is not laid out.
   * - ``crz_sd_sova_syn``
     - 103,566 cells, no lane parameter and no sub-units, so it is synthesized only.
   * - Pieces not yet laid out
     - ``crz_sd_acs_syn``, ``crz_mgr_erase_syn``, ``crz_mgr_llr_write_syn``,
       ``crz_timing_loop_syn`` and ``crz_gain_loop_syn`` are in ``PNR_PIECES`` and have no
       layout result.
   * - Units without a piece
     - The rest of the sector manager, the decoder datapath (``LDPC_Z`` is a package constant),
       the loop error unit and every other unit listed in :doc:`layout` (Pieces still to be laid
       out).
   * - Area of the acquisition estimator
     - 122,447 cells at 8 lanes in the last ``misc`` group run, because each fit output takes three
       wide look-ahead products. A narrower observation path has not been tried.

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
   * - Fewer wrong decisions to a false sync next to the marks on transition bits
     - :doc:`units/format` (Late detection)
   * - Third entry of the read output column queue is never written
     - :doc:`units/read_output` (Operating limits)
