Layout
======

The design is laid out on ASAP7 with the OpenROAD flow scripts, piece by piece, at the full
425 MHz clock. A build holds several million cells, and about 60,000 cells already take 18 GB in
routing, so neither build can be placed and routed whole on the project machine. Every piece is a
block of its own that is taken from the RTL through synthesis, placement, clock tree, routing and
sign-off, from the one config (``syn/config.mk``) and SDC (``syn/constraint.sdc``). A unit of up
to 40,000 cells is laid out whole. A larger unit is laid out at a reduced replication (lanes,
engines, banks, slices, code lifting size) or sub-unit by sub-unit, and the width and pipeline
depth of every stage are kept, so each stage and its worst path are laid out as the product has
them.

Running the flow
----------------

You run every piece of ``PNR_PIECES``, one after the other, with ``make pnr``, and one piece with
``make pnr-<piece>`` (for example ``make pnr-crz_fdts_syn``). Only one layout should run at a time,
because the runs are limited to 20 GB of address space (``PNR_MEMORY_CAP``), and you should give
``NUM_CORES=3`` on the shared machine. The flow folder of a piece is ``build/orfs/<piece>``. The
flow resumes from the last finished step, so you must delete that folder to lay out changed RTL.

``make -C syn synth-<piece>`` synthesizes one piece alone and prints its cell count and area,
then the cells and worst setup slack at WC before placement of each sub-unit in the wrapper. It
leaves the netlist where ``make pnr-<piece>`` and ``make gls-<piece>`` pick it up. Give it
``SYNTH_MEMORY_CAP=9000000`` on the shared machine. A piece in ``SYNTH_PIECES`` has the
``synth-`` and ``gls-`` targets but is not laid out by ``make pnr``.

Each piece has a row of parameters in ``syn/config.mk``: file list, macros, top parameters,
core utilization or die size, placement density, timing repair without the buffer cap
(``_UNCAPPED_REPAIR``), mapping with the area script (``_ABC_AREA``), port budgets
(``_PORT_BUDGETS``), a setup margin in ps that timing repair works to (``_SETUP_MARGIN``) and the
flow's last repair pass after detailed routing (``_LAST_GASP``). Every other piece skips that pass. A piece without a row of its own is laid out at 40 % utilization and a
placement density of 0.60. Units with interface ports are laid out in a wrapper in
``syn/wrappers`` that brings every interface signal out to a port of its own and adds no logic.
A piece that keeps a unit's own logic but not all of its sub-units names the sub-units that other
pieces hold in ``_STUBS``, by instance path below the wrapper (for example ``u_format.u_frame``).
Synthesis replaces each of them by a stub that registers a fold of its inputs into each output
(``syn/unit_stub.tcl``), and the stub cells are left out of the per-unit report.

Constraints
-----------

Every piece is timed with ``syn/constraint.sdc``.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 2,353 ps (425 MHz)
   * - Setup uncertainty
     - 40 ps, the phase-step limit of 16/1024 of a period (36.8 ps) and a frequency offset of
       1000 ppm (2.4 ps), rounded up
   * - Hold uncertainty
     - 10 ps
   * - Input and output delay, maximum
     - 30 % of the period after the far-side clock edge, on every port but the clock
   * - Input and output delay, minimum
     - 5 % of the period after the far-side clock edge (118 ps, the clock-to-output delay of an
       ASAP7 flop with a short wire)
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``, on every input but the clock
   * - Output load
     - 10 fF, 50 um of M4 at 0.19 fF/um to the next unit and its input pin
   * - Corners
     - WC (slow) and BC (fast), setup and hold at both

In the chip every port of a piece is launched or captured by a flop on the same clock tree as the
piece's own flops, so each port budget is taken from the edge at which such a flop sees the clock
(``syn/port_delays.tcl``). Before clock-tree synthesis that is the ideal edge of ``clk``. Right
after clock-tree synthesis, ``syn/port_latency.tcl`` reads the tree at each corner and gives every
port delay one reference pin, the clock pin of the earliest flop at WC. OpenSTA keeps one
reference pin per port and clock edge, so the other flop of each check is reached by a skew added
to the budget:

.. list-table::
   :header-rows: 1

   * - Check
     - Far-side flop
     - Delay from the reference pin
   * - Input setup
     - latest
     - 30 % of the period plus the late skew
   * - Input hold
     - earliest
     - 5 % of the period less the early skew
   * - Output setup
     - earliest
     - 30 % of the period plus the early skew
   * - Output hold
     - latest
     - 5 % of the period less the late skew

The late skew is the largest latency of the tree less the reference pin's, and the early skew the
reference pin's less the smallest, each the largest over both corners. The reference pin itself is
timed through the built tree at each corner, so every check is at least as hard as against its own
flop, and hold repair makes up for the skew within the tree and not for its insertion delay. The
layout log prints both skews and the pins (``port_latency:`` lines).

A piece whose port paths cross a unit boundary combinationally in the chip gets its own budgets
in ``_PORT_BUDGETS``, a list of port pattern, direction (``in`` or ``out``) and the far side's
share of the period. ``syn/config.mk`` gives the reason beside each list. These are the
exceptions to the 30 % budget:

.. list-table::
   :header-rows: 1

   * - Piece
     - Ports
     - Far side's share
     - Reason
   * - ``crz_loop_acq_syn``, ``crz_loop_acq_gain_syn``
     - ``est_gain_value`` (``gain_value`` in the gain piece), out
     - 24 %
     - The estimator's gain value reaches the gain loop's accumulator in the same clock. The
       period is split by the logic on each side in the piece syntheses, 510 ps in the estimator
       against 159 ps in the gain loop, so the estimator takes 76 %.
   * - ``crz_gain_loop_syn``
     - ``est_gain_value``, in
     - 76 %
     - The other side of the same path.
   * - ``crz_loop_acq_reference_syn``, ``crz_loop_acq_fit_syn``, ``crz_loop_acq_refit_syn``
     - every input that a register drives directly in the chip (for example ``next_data``,
       ``first_index``, ``sector_frequency``), in
     - 10 %
     - The far side holds no logic, so the input arrives after the clock-to-output delay with
       room for the wire between pieces.
   * - ``crz_mgr_llr_buffer_syn``
     - ``write_*`` (the columns of both writers), in
     - 10 %
     - As above, because each write port is a flop of ``crz_manager_llr_write`` and the store
       between the writers and the buffer only connects them.

The group synthesis of the loops was not run for the split of ``est_gain_value``.

Before clock-tree synthesis the budgets do not depend on the tree, so the synthesis figures hold
under this rule.

Sign-off check
--------------

After the flow, ``syn/report.tcl`` reports the routing state of the final database and the worst
and total slack at each corner with the extracted parasitics, and ``syn/check_pnr.py`` reads that
report with the flow's metrics. The check fails on any of the following, and on any report or
field that is missing. It also prints the cells, the area, the total negative slack of each
corner, and the wall time and peak memory of the flow steps.

.. list-table::
   :header-rows: 1

   * - Check
     - Source
     - Fails on
   * - Unrouted nets
     - sign-off report, every signal net with two or more pins
     - any net without a wire, or ``design_is_routed`` false
   * - Router DRC
     - ``detailedroute__route__drc_errors`` and ``5_route_drc.rpt``
     - any violation
   * - Setup slack at WC and BC
     - sign-off report
     - a negative worst slack, or no timed path
   * - Hold slack at WC and BC
     - sign-off report
     - a negative worst slack, or no timed path

Pieces
------

The table lists every piece of ``PNR_PIECES`` and ``SYNTH_PIECES`` with its contents, what it
leaves out, its synthesis and its layout. Synthesis cells are the mapped standard cells of
``1_2_yosys.v`` without macros, and the slack is the worst setup slack at WC before placement, both
from ``make -C syn synth-<piece>``. The area in parentheses is the standard-cell area of the same
run, and a commit in parentheses names the synthesized tree. A piece that was laid out again takes
its cells and area from the synthesis step of ``make pnr-<piece>`` (``synth_stat.txt`` in its flow
folder). That step does not time the netlist, so the slack of such a row is from an earlier
``synth-<piece>`` run, marked stale with the commit that changed the RTL since where there is one.
The slack is also the margin to the target of no negative slack. The Layout column gives the result
of ``make pnr-<piece>`` under the present constraints, whose figures are in Layout results. A piece
of ``SYNTH_PIECES`` is not laid out.

.. list-table::
   :header-rows: 1
   :widths: 16 24 20 12 16 12

   * - Piece
     - Contents
     - Left out or reduced
     - Cells after synthesis
     - WC slack before placement
     - Layout
   * - ``crz_mod_encoder``
     - modulation encoder
     - nothing
     - 2,373 (379.4 um2)
     - +1,144.7 ps, from the port ``in_word[2]`` to ``stage_rest[269]`` (912e748)
     - passed (Layout results)
   * - ``crz_mod_decoder``
     - modulation decoder
     - nothing
     - 2,269 (382.1 um2)
     - +1,243.0 ps, from ``stage_state[3]`` to the port ``out_word[10]`` (912e748)
     - passed (Layout results)
   * - ``crz_control_syn``
     - register block with its zone table (four ``fakeram7_256x32``) and statistics
     - nothing, the block has no lane parameter
     - 21,727 (2,981.8 um2, macros 1,404.5 um2)
     - +864.7 ps, from the port ``paddr[2]`` to ``apb.prdata[9]`` (912e748)
     - passed (Layout results)
   * - ``crz_fdts_syn``
     - FDTS/DF detector, ``LANES`` 4
     - 4 of the 8 lanes, which differ only in replication (49,023 cells at 8 lanes, stale)
     - 28,363 (3,674.1 um2, 14e2687, ``make pnr-crz_fdts_syn``)
     - +388.2 ps, from ``eq_tag`` through the bank select to the squared target levels, stale
       (2c5ee0c)
     - passed (Layout results)
   * - ``crz_sd_acs_syn``
     - add-compare-select of one soft-detector engine
     - nothing, every engine holds the same ACS
     - 24,414 (2,928.0 um2)
     - +547.3 ps, from the port ``in_bm[238]`` to ``pm[68]`` (912e748)
     - not finished, stopped in detailed routing at +28.8 ps after global routing (0660193,
       Known issues)
   * - ``crz_sd_bmu_syn``
     - branch metrics of one engine with one pattern slice (``SLICES`` 1)
     - seven of the eight slices
     - 19,259 (2,436.2 um2)
     - +1,087.9 ps, from ``err_masked2[0][73]`` to ``prod_far3[0][70]`` of the slice (912e748)
     - passed (Layout results)
   * - ``crz_sd_sova_syn``
     - SOVA of one engine with four state rows (``ROWS`` 4)
     - 12 of the 16 rows
     - 26,641
     - +213.9 ps
     - passed (Layout results)
   * - ``crz_sd_window_syn``
     - one engine without its BMU, ACS and SOVA: window stores, read-out and LLR halves, ``LANES`` 8
     - nothing
     - 39,760
     - +975.4 ps
     - not run under the present constraints
   * - ``crz_sd_dispatch_syn``
     - replay dispatch with the a-priori values and the hold, ``LANES`` 8
     - the engines
     - 1,955
     - +1,154.8 ps
     - passed (Layout results)
   * - ``crz_sd_reorder_syn``
     - replay reorder, ``LANES`` 8
     - the engines
     - 1,351
     - +1,239.6 ps
     - passed (Layout results)
   * - ``crz_sd_window4_syn``
     - window piece of the shared 4-lane detector, ``LANES`` 4
     - nothing
     - 40,798
     - +1,028.9 ps
     - not laid out (``SYNTH_PIECES``), over 40,000 cells
   * - ``crz_sd_dispatch4_syn``
     - replay dispatch of the shared 4-lane detector
     - the engines
     - 1,853 (253.3 um2)
     - +437.2 ps, from the port ``store_state[2]`` to the port ``conflict`` (912e748)
     - not laid out (``SYNTH_PIECES``)
   * - ``crz_sd_reorder4_syn``
     - replay reorder of the shared 4-lane detector
     - the engines
     - 485 (53.6 um2)
     - +582.5 ps, from the port ``half_last[7]`` to the port ``rd_free`` (912e748)
     - not laid out (``SYNTH_PIECES``)
   * - ``crz_mgr_slots_syn``
     - sector manager slot table, ``LANES`` 8
     - the rest of the manager
     - 17,159 (2,486.5 um2)
     - +906.8 ps, from the port ``retained_sample[1]`` to ``sector_table.stop_before[3]`` (912e748)
     - not run under the present constraints
   * - ``crz_mgr_sched_syn``
     - decoder job scheduler, ``LANES`` 8
     - the rest of the manager
     - 1,382 (142.8 um2)
     - +598.3 ps, from the port ``sector_state[1]`` to ``job.req[6]`` (912e748)
     - passed (Layout results)
   * - ``crz_mgr_erase_syn``
     - erase engine
     - the rest of the manager
     - 18,026 (2,286.7 um2)
     - +1,326.0 ps, from the port ``start`` to ``slot[0]`` (912e748)
     - not run under the present constraints
   * - ``crz_mgr_llr_write_syn``
     - one channel LLR writer, ``LANES`` 8
     - the second writer, the same module
     - 26,568 (4,227.7 um2)
     - +1,034.8 ps, from the port ``llr_first`` to ``a_info[5]`` (912e748)
     - not finished, stopped in detailed routing (9482427, Known issues)
   * - ``crz_mgr_llr_buffer_syn``
     - channel LLR buffer with one slot (55 ``fakeram7_64x28``, 6 ``fakeram7_256x256``)
     - two of the three slots
     - 24,366
     - -389.6 ps, from the port ``rd_col`` to the address of the parity macros
     - not run under the present constraints
   * - ``crz_ldpc_decoder_syn``
     - whole LDPC decoder at ``Z`` 8 with 33 macros (24 ``fakeram7_64x25``, 3 ``fakeregfile_32x46``,
       4 ``fakeregfile_128x64``, 2 ``fakeregfile_64x64``)
     - 31 of every 32 lanes, with the rotator rows and macro columns that go with them
     - 24,851 (3,083 um2, macros 3,786 um2)
     - +627.4 ps
     - not run under the present constraints
   * - ``crz_timing_loop_syn``
     - timing loop, ``LANES`` 8
     - the estimator and the loop error unit
     - 2,879 (337.9 um2, 575c4f3, ``make pnr-crz_timing_loop_syn``)
     - +618.5 ps, from the port ``timing_freeze`` to ``applied[21]`` (912e748), stale (d4a486d)
     - passed (Layout results)
   * - ``crz_gain_loop_syn``
     - gain loop
     - the estimator and the loop error unit
     - 694 (82.9 um2)
     - +311.4 ps, from the port ``est_gain_value[6]``, which arrives at 76 % of the period, to
       ``accumulator[18]`` (912e748)
     - passed (Layout results)
   * - ``crz_loop_acq_syn``
     - whole acquisition estimator, ``LANES`` 8
     - the loop error unit and both loops
     - 106,345
     - -245.8 ps, from ``acq_flag[5]`` to ``u_fit/estimate``, and +523.4 ps to the port
       ``est_gain_value``, stale (9b3bd61, f1d7d42, d4a486d, 7c23245)
     - not laid out (``SYNTH_PIECES``), over 40,000 cells
   * - ``crz_loop_acq_window_syn``
     - estimator window sub-unit, ``LANES`` 8
     - the rest of the estimator
     - 13,943
     - +697.5 ps, from ``next_data[23]`` to ``now_e[7]``
     - passed (Layout results)
   * - ``crz_loop_acq_reference_syn``
     - estimator reference sub-unit, ``LANES`` 8
     - the rest of the estimator
     - 34,523 (3,894.2 um2, 575c4f3, ``make pnr-crz_loop_acq_reference_syn``)
     - +363.8 ps
     - passed (Layout results)
   * - ``crz_loop_acq_fit_syn``
     - estimator fit sub-unit, ``LANES`` 8
     - the rest of the estimator
     - 54,260
     - -35.4 ps, from ``clock_flag`` to ``estimate``
     - not laid out (``SYNTH_PIECES``), over 40,000 cells
   * - ``crz_loop_acq_gain_syn``
     - estimator gain sub-unit, ``LANES`` 8
     - the rest of the estimator
     - 2,117 (241.8 um2, 575c4f3, ``make pnr-crz_loop_acq_gain_syn``)
     - +444.6 ps, from the port ``acq_ripple[2]`` to ``gain_sum[19]``, stale (7c23245)
     - passed (Layout results)
   * - ``crz_loop_acq_refit_syn``
     - estimator refit sub-unit (the second fit pass), ``LANES`` 8
     - the rest of the estimator
     - 21,558 (2,678.9 um2, 7bb1609, ``make pnr-crz_loop_acq_refit_syn``)
     - not timed before placement
     - passed (Layout results)
   * - ``crz_gate_syn``
     - gate qualification
     - nothing
     - 288
     - +748.3 ps
     - passed (Layout results)
   * - ``crz_status_merge_syn``
     - status merge
     - nothing
     - 373
     - +749.6 ps
     - passed (Layout results)
   * - ``crz_loop_error_syn``
     - loop error unit, ``LANES`` 8
     - nothing
     - 12,458 (1,612.6 um2, 158d94b, ``make pnr-crz_loop_error_syn``)
     - +971.2 ps, from the port ``dec_tag[7]`` to ``level[0][4]`` (912e748), stale (ad12426)
     - passed (Layout results)
   * - ``crz_frontend_syn``
     - front end, ``LANES`` 8
     - nothing
     - 20,051 (2,605.9 um2, 54d7440, ``make pnr-crz_frontend_syn``)
     - +661.8 ps, from the port ``dec_tag[7]`` to ``u_offset/sign_r[0]`` (912e748), stale
       (36e7277)
     - passed (Layout results)
   * - ``crz_frontend_syn_4``
     - front end, ``LANES`` 4
     - nothing. Its pipeline is 15 clocks deep against 9, so it differs from the 8-lane piece in
       more than replication
     - 11,738 (1,633.6 um2, 54d7440, ``make pnr-crz_frontend_syn_4``)
     - +572.2 ps, from the port ``dec_tag[7]`` to ``u_offset/sign_r[0]`` (912e748), stale
       (36e7277)
     - passed (Layout results)
   * - ``crz_read_output_syn``
     - read output with its FIFO (2 ``fakeram7_256x256``), status judge, two modulation decoders and
       CRC
     - nothing
     - 19,813
     - +736.8 ps
     - not run under the present constraints
   * - ``crz_write_path_syn``
     - write path, ``LANES`` 8, with 8 ``fakeram7_256x34`` and 6 ``fakeregfile_32x46``
     - nothing
     - 30,541
     - +624.9 ps
     - not run under the present constraints
   * - ``crz_format_syn``
     - format unit, ``LANES`` 8
     - nothing
     - 55,583
     - +624.1 ps, from ``chan_rst`` to ``acq_preamble``
     - not laid out (``SYNTH_PIECES``), over 40,000 cells, laid out in the three pieces below
   * - ``crz_format_top_syn``
     - the format unit's own logic with the preamble detector and the sync correlators,
       ``LANES`` 8
     - the frame delay line and the erasure range builder, which are stubbed
     - 21,708 with the stub cells (2,973.7 um2, 0660193, ``make pnr-crz_format_top_syn``)
     - +551.2 ps, from ``chan_rst`` to ``acq_preamble``, stale (4df7c6a)
     - passed (Layout results)
   * - ``crz_format_frame_syn``
     - frame delay line with its ring of 44 words, ``LANES`` 8
     - the rest of the format unit
     - 23,278 (3,294.7 um2, b425748, ``make pnr-crz_format_frame_syn``)
     - +1,292.6 ps
     - passed (Layout results)
   * - ``crz_format_erase_syn``
     - erasure range builder, ``LANES`` 8
     - the rest of the format unit
     - 10,834
     - +912.6 ps
     - passed (Layout results)
   * - ``crz_format_syn_4``
     - format unit, ``LANES`` 4
     - nothing
     - 45,352
     - +603.4 ps, from ``chan_rst`` to ``acq_preamble``
     - not laid out (``SYNTH_PIECES``), over 40,000 cells, laid out in the three pieces below
   * - ``crz_format_top4_syn``
     - the format unit's own logic with the preamble detector and the sync correlators,
       ``LANES`` 4
     - the frame delay line and the erasure range builder, which are stubbed
     - 17,487 with the stub cells (2,439.0 um2, 0660193, ``make pnr-crz_format_top4_syn``)
     - +530.5 ps, from ``chan_rst`` to ``acq_preamble``, stale (4df7c6a)
     - passed (Layout results)
   * - ``crz_format_frame4_syn``
     - frame delay line with its ring of 80 words, ``LANES`` 4
     - the rest of the format unit
     - 21,249 (3,042.8 um2, b425748, ``make pnr-crz_format_frame4_syn``)
     - +1,250.6 ps
     - passed (Layout results)
   * - ``crz_format_erase4_syn``
     - erasure range builder, ``LANES`` 4
     - the rest of the format unit
     - 6,721
     - +1,024.6 ps
     - passed (Layout results)
   * - ``crz_equalizer_syn``
     - FIR and LMS with its projection, ``LANES`` 5
     - 3 of the 8 lanes
     - 173,234 (106,400 in the LMS)
     - +638.0 ps, stale (c2191ea)
     - not laid out (``SYNTH_PIECES``), over 40,000 cells

The sector manager is laid out sub-unit by sub-unit at its full size, because its slot count is a
package constant shared with other units. The LLR buffer with both writers synthesized to 107,164
cells and 183 macros, so the buffer is laid out with one slot and one writer stands for both.
Before placement, every path of the LLR buffer to a parity macro address ends in one
``AOI22x1`` cell that drives that address bit of all 55 parity macros without buffers, and that
cell alone takes 1,754.5 ps at WC. The worst slack before placement is set by this net and not by
a port budget. The paths from ``rd_col``, ``rd_en`` and ``rd_slot`` fail by 364.9 to 389.6 ps
there, and the path from ``write_parity_slot`` has +71.3 ps. The net is buffered by the repair of
placement, so only the layout can show whether the piece meets setup.

The LDPC decoder is laid out whole at a lifting size of 8 in place of 256 (parameter ``Z``). It
synthesized to 78,104 cells at ``Z`` 32 and 24,851 at 8. Every stage keeps its width and pipeline
depth, and only the lanes, the rotator rows and the macro columns shrink, so the piece holds the
product's logic on every path. Its memories stay macros as in the product, and the 33 macros take
more area than the cells, so the core is filled to 30 %.

The soft detector is laid out in five kinds of piece. The branch metrics are laid out with one
of the eight pattern slices of ``crz_sd_bmu_slice`` (``SLICES``), because one slice synthesized to
17,432 cells and the rest of the BMU to 2,525. The SOVA is laid out with four of its 16 state rows
of ``crz_sd_sova_row`` (``ROWS``). The window piece is the engine without its BMU, ACS and SOVA,
and ``crz_sd_engine`` itself only connects the four. The dispatch and reorder pieces hold the
replay source (``SOURCE`` 1) without the engines. The BMU, ACS and SOVA have no lane parameter, so
the 4-lane build has window, dispatch and reorder pieces of its own only. The 4-lane window has
40,798 cells and nothing to reduce in replication, so it is synthesized only.

The acquisition estimator is split into five sub-units below ``crz_loop_acq``, which keeps the
ports, the clock index, the search state machine and the sector bookkeeping. The window, reference,
gain and refit pieces are in ``PNR_PIECES``. The fit stays in ``SYNTH_PIECES`` until it meets both
the cell cap and setup, and the whole estimator is synthesized to check the paths between the
sub-units. Every estimator piece, the SOVA and the equalizer are mapped with the area script, as in
the unit runs.

The format unit is laid out in three pieces at 8 lanes, because it synthesized to 55,583 cells
whole. Its own logic (13,243 cells), the preamble detector (1,412) and the sync correlators (7,373)
form the top piece, ``crz_format_top_syn``, which is ``crz_format_syn`` with the frame and erase
sub-units stubbed. The sync hits reach the framing decision in the same clock, so the correlators
stay with the search. The frame delay line with its ring (23,029 cells) and the erasure range
builder (10,525) are pieces of their own. Every output of the frame and erase sub-units is a flop,
and every input is a flop of the unit or its ``chan_rst``, so no port path between the pieces is
combinational and every port keeps the 30 % budget. The whole unit stays in ``SYNTH_PIECES`` to
check the paths between the pieces.

The 4-lane unit synthesized to 45,352 cells and is laid out in three pieces of its own, because
its ring is 80 words deep against 44 and it differs from the 8-lane unit in more than replication.
The pieces are split as at 8 lanes and take the same wrappers with ``LANES`` 4
(``crz_format_top4_syn``, ``crz_format_frame4_syn`` and ``crz_format_erase4_syn``). The top piece
holds 11,970 cells of the unit's own logic, 831 of the preamble detector and 4,267 of the sync
correlators, the frame piece 21,810 with its ring, and the erase piece 6,473.

The cores of several pieces are set by their pins or fan-out, and ``syn/config.mk`` gives the
reason in each row. The FDTS and ACS have 25 % utilization and a density of 0.45, the SOVA 30 %,
the window 35 %, the slot table 17 %, and the decoder, read output and write path 30 %. The
scheduler and erase engine are placed on square dies of 52 and 136 um, and the gate and status
merge on dies of 30 um.

Layout results
~~~~~~~~~~~~~~

Cells are the placed instances without filler cells, tap cells included. The pieces below were
laid out under the present constraints (one reference pin with the tree's skews, input drive and
output load) with ``make pnr-<piece>``, on the tree named, with 2 to 4 cores each beside other
work. The target is no negative slack and no DRC violation, so each slack is also the margin. The
least is +11.3 ps, the hold slack of the 8-lane front end at the fast corner.

.. list-table::
   :header-rows: 1

   * - Piece
     - Cells
     - Area (um2)
     - Setup WNS, WC and BC (ps)
     - Hold WNS, WC and BC (ps)
     - DRC, unrouted nets
     - Measured at
   * - ``crz_mod_encoder``
     - 2,624
     - 395.2
     - +1,037.9, +1,334.5
     - +45.8, +22.0
     - 0, 0
     - 880b0af
   * - ``crz_mod_decoder``
     - 2,534
     - 397.7
     - +1,204.4, +1,421.5
     - +54.3, +21.9
     - 0, 0
     - 880b0af
   * - ``crz_gate_syn``
     - 614
     - 59.2
     - +603.3, +767.4
     - +72.1, +30.6
     - 0, 0
     - 880b0af
   * - ``crz_sd_dispatch_syn``
     - 2,255
     - 273.7
     - +295.0, +581.1
     - +85.0, +37.6
     - 0, 0
     - a4bd6d4
   * - ``crz_sd_reorder_syn``
     - 2,053
     - 185.7
     - +539.2, +733.1
     - +119.7, +51.6
     - 0, 0
     - a4bd6d4
   * - ``crz_gain_loop_syn``
     - 773
     - 81.9
     - +364.5, +444.4
     - +100.4, +43.1
     - 0, 0
     - a4bd6d4
   * - ``crz_sd_bmu_syn``
     - 19,829
     - 2,453.6
     - +863.5, +1,379.4
     - +36.8, +11.6
     - 0, 0
     - 39f681e
   * - ``crz_status_merge_syn``
     - 815
     - 74.3
     - +662.3, +792.3
     - +114.0, +49.0
     - 0, 0
     - a4bd6d4
   * - ``crz_control_syn``
     - 23,896 and 4 macros
     - 4,576.1
     - +288.5, +671.7
     - +71.8, +15.7
     - 0, 0
     - a8eb02e
   * - ``crz_fdts_syn``
     - 29,121
     - 3,695.2
     - +347.5, +1,008.5
     - +55.3, +19.8
     - 0, 0
     - 14e2687
   * - ``crz_sd_sova_syn``
     - 29,753
     - 3,125.1
     - +41.9, +866.6
     - +52.7, +20.4
     - 0, 0
     - 70930c0
   * - ``crz_loop_acq_window_syn``
     - 14,781
     - 1,711.9
     - +248.0, +723.6
     - +53.5, +22.0
     - 0, 0
     - 1cda792, again at 5d495af with the same figures
   * - ``crz_loop_acq_gain_syn``
     - 2,399
     - 261.2
     - +381.1, +668.9
     - +55.5, +26.9
     - 0, 0
     - 575c4f3
   * - ``crz_loop_acq_refit_syn``
     - 22,323
     - 2,731.2
     - +333.7, +782.8
     - +49.5, +19.0
     - 0, 0
     - 7bb1609
   * - ``crz_timing_loop_syn``
     - 3,109
     - 349.8
     - +250.5, +985.8
     - +90.8, +40.2
     - 0, 0
     - 575c4f3
   * - ``crz_format_top_syn``
     - 22,605
     - 3,072.6
     - +480.0, +715.0
     - +42.1, +16.3
     - 0, 0
     - 0660193
   * - ``crz_format_frame_syn``
     - 23,157
     - 3,355.9
     - +760.6, +1,183.1
     - +83.2, +32.2
     - 0, 0
     - b425748
   * - ``crz_format_top4_syn``
     - 18,421
     - 2,533.3
     - +519.2, +678.2
     - +46.2, +14.4
     - 0, 0
     - 0660193
   * - ``crz_format_frame4_syn``
     - 21,729
     - 3,134
     - +696.6, +1,164.9
     - +80.7, +30.8
     - 0, 0
     - b425748
   * - ``crz_format_erase_syn``
     - 10,897
     - 1,281.2
     - +713.5, +1,175.9
     - +95.0, +41.4
     - 0, 0
     - 1ed0f64
   * - ``crz_format_erase4_syn``
     - 6,869
     - 840.0
     - +915.4, +1,282.6
     - +92.5, +40.6
     - 0, 0
     - 1ed0f64
   * - ``crz_loop_error_syn``
     - 12,898
     - 1,644.6
     - +646.6, +1,156.2
     - +54.9, +20.7
     - 0, 0
     - 158d94b
   * - ``crz_frontend_syn``
     - 20,824
     - 2,662.4
     - +341.0, +976.8
     - +34.4, +11.3
     - 0, 0
     - 54d7440
   * - ``crz_frontend_syn_4``
     - 12,426
     - 1,686.2
     - +416.5, +1,027.4
     - +45.8, +16.0
     - 0, 0
     - 54d7440
   * - ``crz_mgr_sched_syn``
     - 2,364
     - 196.9
     - +42.6, +499.3
     - +97.0, +42.3
     - 0, 0
     - 70930c0
   * - ``crz_loop_acq_reference_syn``
     - 35,438
     - 3,930.5
     - +96.2, +1,118.7
     - +46.6, +13.7
     - 0, 0
     - 8b2d368

The pieces were run two to four at a time beside test runs. The table gives the flow steps of
each run as ``syn/check_pnr.py`` adds them up, with the cores where they were recorded. The runs
with their cores recorded had ``PNR_MEMORY_CAP`` set to 8 to 12 GB. The small pieces (modulation
encoder and decoder, gate qualification, status merge, replay dispatch and reorder, gain loop and
scheduler) took 5 to 35 minutes and 4.0 GB at most.

.. list-table::
   :header-rows: 1

   * - Piece
     - Flow steps (minutes)
     - Peak memory (GB)
     - Cores
   * - ``crz_sd_sova_syn``
     - 156
     - 8.8
     - not recorded
   * - ``crz_sd_bmu_syn``
     - 118
     - 6.1
     - not recorded
   * - ``crz_control_syn``
     - 83
     - 9.8
     - not recorded
   * - ``crz_loop_error_syn``
     - 16
     - 4.4
     - 3
   * - ``crz_format_erase_syn``
     - 166
     - 4.5
     - not recorded
   * - ``crz_format_erase4_syn``
     - 106
     - 3.9
     - not recorded
   * - ``crz_loop_acq_window_syn``
     - 67
     - 4.8
     - not recorded
   * - ``crz_format_top_syn``
     - 93
     - 7.5
     - 3
   * - ``crz_format_top4_syn``
     - 160
     - 6.2
     - 2
   * - ``crz_format_frame_syn``
     - 50
     - 8.3
     - 3
   * - ``crz_format_frame4_syn``
     - 73
     - 7.0
     - 2
   * - ``crz_frontend_syn``
     - 42
     - 6.3
     - 2
   * - ``crz_frontend_syn_4``
     - 32
     - 4.3
     - 2
   * - ``crz_fdts_syn``
     - 64
     - 11.0
     - 3
   * - ``crz_loop_acq_reference_syn``
     - 43
     - 9.3
     - 3
   * - ``crz_loop_acq_refit_syn``
     - 96
     - 6.4
     - 3
   * - ``crz_timing_loop_syn``
     - 9
     - 3.4
     - 2
   * - ``crz_loop_acq_gain_syn``
     - 4
     - 1.4
     - 2

The 8-lane frame piece was resumed from global routing after its first detailed routing stopped
with the machine short of memory, so its time leaves out that attempt.

Each row holds for the present RTL of its piece. A row measured on an earlier tree differs from
the present one only in units, fields or constants that its piece does not contain or read.

The decoder at ``Z`` 8 needs about 12 GB in detailed routing and the machine to itself, and has
not been run under the present constraints. Every other piece of ``PNR_PIECES`` without a row
above has no result under the present constraints (:doc:`known_issues`, Layout).

The layout netlists of these runs were run at gate level with ``make -C syn gls-<piece>``.

.. list-table::
   :header-rows: 1

   * - Piece
     - Runs on ``6_final.v``
     - Measured at
   * - ``crz_control_syn``
     - Icarus testbench from unknown state, ``control_apb`` seeds 1 to 3, ``control_regs`` 1 and 2,
       ``control_stats`` 1 to 3, passed
     - a8eb02e
   * - ``crz_fdts_syn``
     - Icarus testbench from unknown state, ``fdts_random_4`` and ``fdts_start_4`` seeds 1 to 3,
       passed
     - 14e2687, ``fdts_start_4`` at a415a06
   * - ``crz_loop_acq_reference_syn``
     - reset check, ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3, passed
     - 8b2d368
   * - ``crz_loop_acq_window_syn``
     - reset check, ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3, passed
     - 1cda792, 5d495af
   * - ``crz_loop_acq_gain_syn``
     - reset check, ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3, passed
     - 575c4f3
   * - ``crz_loop_acq_refit_syn``
     - reset check, ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3, passed
     - 7bb1609
   * - ``crz_timing_loop_syn``
     - reset check, Icarus with 0 unknown control clocks and the reset proof (148 flops),
       ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3, passed
     - 575c4f3
   * - ``crz_loop_error_syn``
     - reset check, ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3, passed
     - 158d94b
   * - ``crz_frontend_syn``
     - reset check, ``fe_defect_8`` seeds 1 to 3, passed
     - 54d7440
   * - ``crz_frontend_syn_4``
     - reset check, ``fe_defect_4`` seeds 1 to 3, passed
     - 54d7440
   * - ``crz_format_top_syn``
     - reset check, and the twelve ``fmt_*_8`` tests (15 seeds), passed
     - 0660193
   * - ``crz_format_top4_syn``
     - reset check, and the twelve ``fmt_*_4`` tests (14 seeds), passed
     - 0660193
   * - ``crz_format_frame_syn``, ``crz_format_frame4_syn``
     - reset check, and the eleven ``fmt_*_8`` and ``fmt_*_4`` tests (15 and 14 seeds), passed
     - b425748, tests at 449c28f
   * - ``crz_format_erase_syn``, ``crz_format_erase4_syn``
     - reset check, and the ``fmt_*_8`` and ``fmt_*_4`` tests other than ``fmt_restart_8`` and
       ``fmt_restart_4`` (ten tests each, 14 and 13 seeds), passed
     - 1ed0f64
   * - ``crz_mgr_sched_syn``
     - Icarus testbench from unknown state, and the manager unit tests ``mgr_basic``,
       ``mgr_cap_zero``, ``mgr_deadline``, ``mgr_edf``, ``mgr_expire``, ``mgr_order``,
       ``mgr_overrun``, ``mgr_replay``, ``mgr_reset``, ``mgr_retain`` (seeds 1 to 5),
       ``mgr_status_lost`` and ``mgr_stopped``, passed
     - 70930c0
   * - ``crz_status_merge_syn``
     - reset check, ``out_merge`` seeds 1 to 3, passed
     - a4bd6d4
   * - ``crz_sd_dispatch_syn``
     - reset check, ``sd_replay_8`` seeds 1 and 2, passed
     - a4bd6d4
   * - ``crz_sd_reorder_syn``
     - reset check, ``sd_replay_8`` seeds 1 and 2, passed
     - a4bd6d4
   * - ``crz_gain_loop_syn``
     - reset check, ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3, passed
     - a4bd6d4
   * - ``crz_sd_bmu_syn``, ``crz_sd_sova_syn``
     - not run. The flow flattens the layout netlist, so it holds no module of the slice or row
       that the unit test places in every slice or row of every engine, and ``stitch_units.py``
       stops
     - 39f681e, 70930c0

Gate-level runs
---------------

Every piece runs at zero delay, because the flow writes no SDF. ``make gls`` runs every piece,
and ``make gls-<piece>`` one. Each run takes the layout netlist ``6_final.v`` when one exists and
the synthesis netlist ``1_2_yosys.v`` otherwise, and prints which one it took. You can give another
netlist with ``GLS_NETLIST=<file>``, and the run fails if that file does not exist. The cells are
the ASAP7 RVT Verilog models of the flow. A piece runs every check that it has of the three below,
and fails when it has none.

The pieces of the first layouts have an Icarus testbench in ``syn/gls``. It holds reset with every
input but ``rst_n`` unknown and no flop initialized, so only the reset port can clear a flop. From
the end of reset on, it checks at every falling clock edge that every control output is 0 or 1,
and it compares the outputs with expected values written by a vector writer from the C models,
independently of the RTL.

Every later piece gets the reset check from X instead. ``make -C syn gls-xstart-<piece>`` writes
an Icarus testbench for the netlist with ``syn/gls/xstart_tb.py``, holds reset for 4 clocks with
every other input unknown and no flop initialized, and then checks that every output named in
``<piece>_XSTART_OUTPUTS`` (in ``syn/Makefile``) is 0 or 1 on each of the next 64 clocks.
``make -C syn gls-<piece>`` runs it for every piece that has the list. An output is left out of the
list only with a reason beside it:

* the front end's ``acq_flag``, which belongs to the sample two clocks before it and stays unknown
  for one clock when the samples in reset were unknown;
* the read output's ``rd_tlast``, a bit of the FIFO word, which has no reset and counts only with
  ``tvalid``;
* the window tests of the estimator window (``window_like``, ``window_balanced``,
  ``gain_steady``). A sliding sum that takes in an unknown sample never drops it in simulation,
  although the sum is exact a window later in silicon, and the estimator reads these tests only
  under a verdict, which reset clears;
* the top format piece's ``frame_valid``, which the stub of the frame sub-unit drives. The stub
  has no reset, and the output is checked on the frame piece.

Three-valued simulation cannot settle a cone in which a flop's output and its inverse meet in one
cell, and synthesis can map a synchronous clear that way. In the timing loop's synthesis and
layout netlists, reset leaves the flop's output and its inverse as the two inputs of one AND term
at the D pin of ``integrator[1]`` to ``integrator[7]`` and ``phase[16]``. The term is 0 for
either value of the flop, but it stays X in Icarus, and bit 3 of ``phase_code`` stays unknown.
A piece with ``<piece>_XSTART_PROOF`` therefore also runs the reset proof (``make -C syn
gls-proof-<piece>``), which must pass and which settles any output that Icarus leaves unknown.
``syn/gls/reset_proof.py`` gives each cell the function of its liberty view, places two copies
of the flattened netlist that start from any states and see different inputs in reset, and proves
with the Yosys SAT solver that after the 4 reset clocks and one clock of common inputs the copies
agree in every flop and output. From then on they agree on every clock, so no output depends on
the state before reset. Only the timing loop sets the flag. The proof fails when a copy of that
netlist keeps ``integrator[1]`` through reset, and names that flop. It is not a reset check for
every piece, because a data flop without reset, such as a queue word, never agrees between the
copies.

Each piece that fits a unit test also runs that test on its netlist in Verilator, with the
netlist placed behind the unit's own ports by an adapter and the rest of the unit in RTL. Every
flop starts from a random value. The SEQ cells of the PDK are written with UDP tables, which
Verilator does not read, so the flops are modelled at zero delay in
``syn/gls/asap7_dff_verilator.v`` and the flow's ``dff.v``. The adapters of the pieces with
``_STITCH`` are written from the piece wrapper by ``syn/gls/stitch_units.py --piece`` when the
tests are built. The BMU and SOVA pieces hold only some of their slices or rows, so one netlist
copy of the slice or row (``_STITCH_MODULE``) takes the place of every slice or row of every
engine. The loop pieces keep hand-written adapters, because their wrappers gather the zone banks
in generate loops that the script does not follow. A checker that reads signals inside its unit
is left out of a netlist run (the ACS checker, the loop checker, and the format checker in the
runs of the frame piece). The top format piece's netlist takes the RTL frame and erase sub-units
back in place of their stubs (``_RTL_STUBS``), so its unit tests run the unit's own logic, the
preamble detector and the sync correlators from the netlist.

The layout netlist of a top format piece is flattened by OpenROAD, so the stubs have no modules of
their own in it. ``syn/gls/stitch_units.py`` then reads each stub from the synthesis netlist
``1_2_yosys.v`` in the same folder, which must also be there when you give ``GLS_NETLIST``. The
stub cells (``u_format/u_frame/...`` and ``u_format/u_erase/...``) are cut out of the layout
netlist, and the RTL sub-unit is placed on the nets at their boundary. A stub input is taken from
the net at the stub cell pin that reads it, and that net must have the driver that the input has
in the synthesis netlist, followed through buffers and inverters. Synthesis merges the stub flops
that fold the same inputs, so one flop can drive several outputs (the 8-lane erase stub drives its
537 output bits from 34 flops). Each load below such a flop is therefore moved to the output bit
that it reads in the synthesis netlist. The run stops before the build unless every stub input is
found on exactly one net and every load of a stub output in the synthesis netlist is found below
the same output in the layout, with the same polarity. A load that the layout flow has cloned or
renamed on such a net also stops the run.

A piece can also run chip tests on its netlist with the rest of the chip in RTL.
``make -C syn gls-chip-<piece>`` runs the tests of ``<piece>_CHIP_TESTS`` in the chip testbench.
Only the write path has such tests (``wr_back_to_back_8``, ``wr_status_lost_8`` and
``wr_errors``).

.. list-table::
   :header-rows: 1
   :widths: 16 12 24 32 16

   * - Piece
     - Netlist
     - Icarus run from X
     - Unit or chip tests on the netlist
     - Measured at
   * - ``crz_mod_encoder``
     - ``1_2_yosys.v``
     - every 16-bit word (65,536), 81,718 clocks, passed
     - none
     - 15006c0
   * - ``crz_mod_decoder``
     - ``1_2_yosys.v``
     - every 17-bit word (131,072), 163,854 clocks, passed
     - none
     - 15006c0
   * - ``crz_fdts_syn``
     - ``1_2_yosys.v``
     - 4,476 clocks, 3,590 compared, no decision error, passed
     - ``fdts_random_8`` seeds 1 to 3 passed
     - 2283bd0, stale (a9e9c7c)
   * - ``crz_fdts_syn``
     - ``6_final.v``
     - 4,500 clocks, 3,579 compared, no unknown control and no decision error, passed
     - ``fdts_random_4`` and ``fdts_start_4`` seeds 1 to 3 passed
     - 14e2687, ``fdts_start_4`` at a415a06
   * - ``crz_control_syn``
     - ``6_final.v``
     - 161 clocks, no unknown control clock, passed
     - not run
     - 0a39db7, stale (2b97093)
   * - ``crz_control_syn``
     - ``1_2_yosys.v``
     - 161 clocks, 11 register accesses, passed
     - ``control_apb`` seeds 1 to 3, ``control_regs`` 1 and 2, ``control_stats`` 1 to 3 passed
     - 0a39db7, stale (2b97093)
   * - ``crz_sd_acs_syn``
     - ``1_2_yosys.v``
     - 2,061 clocks, 1,974 compared, passed
     - ``sd_live_8`` seeds 1 and 2 passed
     - 6d5c7fe
   * - ``crz_sd_bmu_syn``
     - ``1_2_yosys.v``
     - reset check passed
     - ``sd_live_8`` seeds 1 and 2 with the slice netlist in all 48 slices, passed
     - not recorded
   * - ``crz_sd_sova_syn``
     - ``1_2_yosys.v``
     - reset check passed
     - ``sd_live_8`` seeds 1 and 2 with the row netlist in all 96 rows, passed
     - not recorded
   * - ``crz_sd_window_syn``
     - ``1_2_yosys.v``
     - reset check passed
     - ``sd_live_8`` seeds 1 and 2 with the netlist in all six engines, passed
     - not recorded
   * - ``crz_sd_dispatch_syn``
     - ``1_2_yosys.v``
     - reset check passed
     - ``sd_replay_8`` seeds 1 and 2 passed
     - not recorded
   * - ``crz_sd_reorder_syn``
     - ``1_2_yosys.v``
     - reset check passed
     - ``sd_replay_8`` seeds 1 and 2 passed
     - not recorded
   * - ``crz_sd_window4_syn``, ``crz_sd_dispatch4_syn``, ``crz_sd_reorder4_syn``
     - none
     - not run
     - not run
     -
   * - ``crz_mgr_slots_syn``
     - ``1_2_yosys.v``
     - 201 clocks, three grants and one refusal, passed
     - the twelve 8-lane manager tests passed
     - 7e32a4c
   * - ``crz_mgr_sched_syn``
     - ``6_final.v``, ``1_2_yosys.v``
     - 130 clocks, one job offered, passed on both
     - the twelve 8-lane manager tests passed on both
     - 7e32a4c
   * - ``crz_mgr_erase_syn``
     - ``1_2_yosys.v``
     - 7,595 clocks, 40 passes with 264 ranges, passed
     - the twelve 8-lane manager tests passed
     - 7e32a4c
   * - ``crz_mgr_llr_write_syn``
     - ``1_2_yosys.v``
     - 14,548 clocks, three frames written and compared, passed
     - the twelve 8-lane manager tests passed
     - c31bdf2
   * - ``crz_mgr_llr_buffer_syn``
     - ``1_2_yosys.v``
     - 604 clocks, 304 columns read back, no collision, passed
     - none fits the one-slot form
     - dc62583
   * - ``crz_ldpc_decoder_syn``
     - ``1_2_yosys.v``
     - reset check passed
     - ``ldpc_decoder_z8`` seed 1 passed, with the testbench's probes of internal signals turned off
     - not recorded
   * - ``crz_timing_loop_syn``
     - ``1_2_yosys.v``
     - reset check by the reset proof passed, Icarus run with bit 3 of ``phase_code`` unknown
     - ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3 passed
     - 86ca27b
   * - ``crz_gain_loop_syn``
     - ``1_2_yosys.v``
     - no reset check
     - ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3 passed
     - 1cf3d64, stale (930f262)
   * - ``crz_loop_acq_syn``
     - ``1_2_yosys.v``
     - reset check passed
     - ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3 passed
     - not recorded
   * - ``crz_loop_acq_window_syn``
     - ``1_2_yosys.v``
     - reset check passed, without the window tests
     - ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3 passed
     - not recorded
   * - ``crz_loop_acq_reference_syn``
     - ``1_2_yosys.v``
     - reset check passed
     - ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3 passed
     - not recorded
   * - ``crz_loop_acq_fit_syn``
     - ``1_2_yosys.v``
     - reset check passed
     - ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3 passed
     - not recorded
   * - ``crz_loop_acq_gain_syn``
     - ``1_2_yosys.v``
     - reset check passed
     - ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3 passed
     - not recorded
   * - ``crz_loop_acq_refit_syn``
     - ``6_final.v``
     - reset check passed (64 clocks, no unknown control clock)
     - ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3 passed
     - 7bb1609
   * - ``crz_gate_syn``
     - ``1_2_yosys.v``
     - reset check passed
     - ``gate_qual`` seeds 1 to 3 passed
     - not recorded
   * - ``crz_status_merge_syn``
     - ``1_2_yosys.v``
     - reset check passed
     - ``out_merge`` seeds 1 to 3 passed
     - not recorded
   * - ``crz_loop_error_syn``
     - ``1_2_yosys.v``
     - reset check passed
     - ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3 passed
     - not recorded, stale (a0eb295, f057bab)
   * - ``crz_frontend_syn``
     - ``1_2_yosys.v``
     - reset check passed, without ``acq_flag``
     - ``fe_defect_8`` seeds 1 to 3 passed
     - not recorded
   * - ``crz_frontend_syn``
     - ``6_final.v``
     - reset check passed (64 clocks), without ``acq_flag``
     - ``fe_defect_8`` seeds 1 to 3 passed
     - 54d7440
   * - ``crz_frontend_syn_4``
     - ``1_2_yosys.v``
     - reset check passed, without ``acq_flag``
     - ``fe_defect_4`` seeds 1 to 3 passed
     - not recorded
   * - ``crz_frontend_syn_4``
     - ``6_final.v``
     - reset check passed (64 clocks), without ``acq_flag``
     - ``fe_defect_4`` seeds 1 to 3 passed
     - 54d7440
   * - ``crz_read_output_syn``
     - ``1_2_yosys.v``
     - reset check passed, without ``rd_tlast``
     - ``out_sector`` seeds 1 and 2 passed
     - not recorded
   * - ``crz_write_path_syn``
     - ``1_2_yosys.v``
     - reset check passed
     - ``write_path`` seeds 1 to 3 passed. Chip tests ``wr_back_to_back_8`` seeds 1 and 2,
       ``wr_status_lost_8`` and ``wr_errors`` seed 1 passed
     - not recorded
   * - ``crz_format_syn``
     - ``1_2_yosys.v``
     - reset check passed
     - the nine ``fmt_*_8`` tests other than ``fmt_polarity_8`` passed, ``fmt_polarity_8``
       not run
     - not recorded
   * - ``crz_format_syn_4``
     - ``1_2_yosys.v``
     - reset check passed
     - the nine ``fmt_*_4`` tests other than ``fmt_polarity_4`` passed, ``fmt_polarity_4``
       not run
     - not recorded
   * - ``crz_format_top_syn``
     - ``1_2_yosys.v``
     - reset check passed, without ``frame_valid``
     - the ten ``fmt_*_8`` tests passed (14 seeds), with the RTL frame and erase sub-units in
       place of the stubs
     - a4d8c65
   * - ``crz_format_top_syn``
     - ``6_final.v``
     - reset check passed (64 clocks), without ``frame_valid``
     - the twelve ``fmt_*_8`` tests passed (15 seeds), with the RTL frame and erase sub-units
       placed on the boundary nets of the stub flops
     - 0660193
   * - ``crz_format_top4_syn``
     - ``1_2_yosys.v``
     - reset check passed, without ``frame_valid``
     - the ten ``fmt_*_4`` tests passed (13 seeds), with the RTL frame and erase sub-units in
       place of the stubs
     - 6015c6a
   * - ``crz_format_top4_syn``
     - ``6_final.v``
     - reset check passed (64 clocks), without ``frame_valid``
     - the twelve ``fmt_*_4`` tests passed (14 seeds), with the RTL frame and erase sub-units
       placed on the boundary nets of the stub cells
     - 0660193
   * - ``crz_format_frame_syn``
     - ``1_2_yosys.v``
     - reset check passed
     - the ten ``fmt_*_8`` tests passed (14 seeds), without the format checker
     - a4d8c65
   * - ``crz_format_frame_syn``
     - ``6_final.v``
     - reset check of ``frame_valid`` passed (64 clocks)
     - the eleven ``fmt_*_8`` tests passed (15 seeds), without the format checker
     - b425748, tests at 449c28f
   * - ``crz_format_frame4_syn``
     - ``6_final.v``
     - reset check of ``frame_valid`` passed (64 clocks)
     - the eleven ``fmt_*_4`` tests passed (14 seeds), without the format checker
     - b425748, tests at 449c28f
   * - ``crz_format_erase_syn``
     - ``1_2_yosys.v``
     - reset check passed
     - the ten ``fmt_*_8`` tests passed (14 seeds)
     - a4d8c65
   * - ``crz_format_erase_syn``
     - ``6_final.v``
     - reset check passed
     - the ten ``fmt_*_8`` tests passed (14 seeds)
     - 1ed0f64
   * - ``crz_format_erase4_syn``
     - ``6_final.v``
     - reset check passed
     - the ten ``fmt_*_4`` tests passed (13 seeds)
     - 1ed0f64
   * - ``crz_equalizer_syn``
     - ``1_2_yosys.v``
     - reset check passed
     - ``eq_fir_5`` and ``eq_lms_5`` seeds 1 to 3 passed
     - not recorded

The twelve 8-lane manager tests are ``mgr_basic``, ``mgr_cap_zero``, ``mgr_deadline``,
``mgr_edf``, ``mgr_expire``, ``mgr_order``, ``mgr_overrun``, ``mgr_replay``, ``mgr_reset``,
``mgr_retain`` (seeds 1 to 5), ``mgr_status_lost`` and ``mgr_stopped``. The 4-lane manager tests
cannot run on these netlists, which are synthesized at 8 lanes, and ``control_zones`` cannot run
on the register block netlist, because it reads signals inside the block. The shared 4-lane
detector has two dispatch and two reorder instances with different parameters, so its dispatch
and reorder pieces have the reset check only.

The first checks were shown to fail on an edited copy of a netlist or its vectors, which is not
kept: an XOR cell changed to XNOR in the modulation decoder, the modulation encoder and the FDTS,
an ``out_valid`` or ``pready`` flop that no reset reaches, inverted expected decisions, a
stop-time order bit of the slot table or a pending flop of the earlier decoder piece tied to 0,
and an accumulator bit of the gain loop tied to 0. The stitch of the top format piece stops on a
copy of the 8-lane layout netlist in which the D nets of the frame stub flops of ``in_y[0]`` and
``in_y[1]`` are swapped, and on one in which the Q nets of the erase stub flops of
``erased_bits[2]`` and ``erased_bits[3]`` are swapped. With those two erase outputs swapped in the
stitched netlist instead, ``fmt_erase_8`` seed 1 fails with two record errors.

Top-level run on unit netlists
------------------------------

No top-level test can run on a netlist of a whole build, because the full builds are synthesized
only group by group (:doc:`results`). ``make -C syn gls-top`` therefore runs the 4-lane chip
testbench (``crz_rd_tb``) with the units named in ``GLS_TOP_UNITS`` taken from synthesis netlists
and every other unit in RTL. Each unit is taken from the first group of ``GLS_TOP_GROUP`` that
synthesizes it, so one run can hold units of several groups, and each of those groups must be
synthesized first, for example with ``make -C syn synth-units BLOCK=crz_rdc4 GROUPS=misc``. A part
that a group stubs (the soft-detector engines of the ``live`` group) is put back as its RTL module
with the parameters of the build.

``syn/gls/stitch_units.py`` finds the netlist module of each unit, which the slang front end names
after the instance path and whose interface ports it flattens into plain ports, and wraps it in a
module with the unit's RTL name and ports. Before the chip runs, the netlists of
``GLS_TOP_XSTART_UNITS`` (by default every unit of the run) are checked in Icarus: reset is held
for four clocks with every other input unknown, then every input is set to 0, and the outputs
listed for each unit in ``syn/Makefile`` must be 0 or 1 at each of the next 64 falling clock
edges. The chip binary then makes a write run (``+bench=wr_back_to_back``, four sectors compared
with the write model) and a read run (``+scenario=back_to_back +sectors=1``, one sector written
through the chip and read back) with seed ``GLS_TOP_SEED``. The write monitor reads ``wr_enable``
as low until a clock edge has sampled ``rst_n`` low, because a netlist port shows the power-up
state of its driving cell before that edge.

Only a unit with a module of its own in the netlist can be taken. ``u_gate``, ``u_status_merge``
and ``u_gain_loop`` are below the keep size of 2,000 cells and are merged into ``crz_core``, and
``u_control`` stays RTL because the read testbench reads its zone bank by name.
``make -C syn gls-top-elab`` runs the same on a write path that is only elaborated, which checks
the stitching and the testbench without a synthesis run.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Reset check in Icarus
     - Write run
     - Read run
     - Measured by
     - Measured at
   * - 11 units of the ASAP7 synthesis netlists of ``crz_rdc4`` in three runs: the loops, the
       equalizer and FDTS, the front end, format, read output, write path and soft detector
     - fails on the front end's ``acq_flag``, unknown for one clock (:doc:`known_issues`)
     - four sectors, passed in each run
     - one sector, passed in each run
     - ``make -C syn gls-top``
     - 58c751e
   * - write path of ``crz_rdc4``, elaborated only
     - 64 clocks, passed
     - four sectors, passed
     - one sector, 123 bits corrected as in the model, passed
     - ``make -C syn gls-top-elab``
     - 114a02b

The sector manager and the decoder have not run at the top level.

Units without a piece
---------------------

These parts of the chip have no piece of their own. They have been synthesized only within their
unit in the unit runs of :doc:`results`.

.. list-table::
   :header-rows: 1

   * - Part
     - Reason
   * - sector manager: sample buffer, replay reader with the a-priori buffer, status and
       descriptor queue, retained slot
     - not split off. The manager's other sub-units have pieces.
   * - live dispatch and reorder of the soft detector (``SOURCE`` 0)
     - only the replay variants have pieces
   * - 8-lane FDTS
     - differs from the 4-lane piece only in replication
