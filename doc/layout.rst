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
(``_UNCAPPED_REPAIR``), mapping with the area script (``_ABC_AREA``) and port budgets
(``_PORT_BUDGETS``). A piece without a row of its own is laid out at 40 % utilization and a
placement density of 0.60. Units with interface ports are laid out in a wrapper in
``syn/wrappers`` that brings every interface signal out to a port of its own and adds no logic.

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
   * - Port clock ``clk_ports``
     - virtual, same period and uncertainties as ``clk``
   * - Input and output delay, maximum
     - 30 % of the period after the ``clk_ports`` edge, on every port but the clock
   * - Input and output delay, minimum
     - 5 % of the period after the ``clk_ports`` edge (118 ps, the clock-to-output delay of an
       ASAP7 flop with a short wire)
   * - Corners
     - WC (slow) and BC (fast), setup and hold at both

In the chip every port of a piece is launched or captured by a flop on the same clock tree as the
piece's own flops. The ports are therefore timed against the virtual clock ``clk_ports``, which
stands for that tree. Before clock-tree synthesis both clocks are ideal and have no latency.
Right after clock-tree synthesis, ``syn/port_latency.tcl`` reads the clock latency of the
piece's own tree and sets the smallest insertion delay as the early and the largest as the late
source latency of ``clk_ports``. Every later repair and every sign-off check then times a port
as if its far-side flop sat on the same tree, so the 30 % and 5 % budgets are measured from the
edge at which that flop would see the clock. A hold check at an input that feeds a flop directly
sees the far-side edge no earlier than the earliest flop of the tree, so hold repair makes up for
the skew within the tree and not for its whole insertion delay.

A piece whose port paths cross a unit boundary combinationally in the chip gets its own budgets
in ``_PORT_BUDGETS``, a list of port pattern, direction (``in`` or ``out``) and the far side's
share of the period. The share is split by the logic that each side holds in the group synthesis
(:doc:`results`), and ``syn/config.mk`` gives the reason beside each list. No piece has such a
list yet.

No result on this page has been measured under these constraints yet. The layout results below
were measured with the earlier constraints, which timed the ports against the ideal ``clk`` with
the same 30 % and 5 % budgets and no clock-tree latency. Before clock-tree synthesis the two
constraint sets time the ports alike, so the synthesis figures hold under both.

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

The table lists every piece with its contents, what it leaves out, its synthesis and its layout
result. Synthesis cells are the mapped standard cells of ``1_2_yosys.v`` without macros, and the
slack is the worst setup slack at WC before placement (``make -C syn synth-<piece>``). The layout
columns give the result of ``make pnr-<piece>``. Every figure was measured on the commit named,
and the RTL of the piece has not changed since unless the row says so. A row is added for each new
piece.

.. list-table::
   :header-rows: 1
   :widths: 14 20 16 12 12 16 10

   * - Piece
     - Contents
     - Left out or reduced
     - Cells after synthesis
     - WC slack before placement
     - Layout (earlier constraints)
     - Measured at
   * - ``crz_mod_encoder``
     - modulation encoder
     - nothing
     - 2,373
     - not printed
     - passed (earlier check)
     - dfb558f, 15006c0
   * - ``crz_mod_decoder``
     - modulation decoder
     - nothing
     - 2,269
     - not printed
     - passed (earlier check)
     - ebbe661, 15006c0
   * - ``crz_control_syn``
     - register block with its zone table (four ``fakeram7_256x32``) and statistics
     - nothing, the block has no lane parameter
     - not printed
     - not printed
     - passed
     - 0a39db7
   * - ``crz_fdts_syn``
     - FDTS/DF detector, ``LANES`` 8
     - nothing at 8 lanes
     - not printed
     - not printed
     - passed
     - 2283bd0
   * - ``crz_sd_acs_syn``
     - add-compare-select of one soft-detector engine
     - nothing, every engine holds the same ACS
     - not printed
     - not printed
     - not run
     - 
   * - ``crz_sd_sova_syn`` (``SYNTH_PIECES``)
     - reliability update of one engine
     - nothing, it has no lane parameter and no sub-units
     - 103,566
     - +399.0 ps, from the port ``in_pm``
     - not laid out, over 40,000 cells
     - 1cf3d64
   * - ``crz_mgr_slots_syn``
     - sector manager slot table, ``LANES`` 8
     - the rest of the manager
     - 17,159
     - not printed
     - failed hold repair in clock-tree synthesis
     - 9992659
   * - ``crz_mgr_sched_syn``
     - decoder job scheduler, ``LANES`` 8
     - the rest of the manager
     - 1,398
     - not printed
     - passed
     - 7db0c28
   * - ``crz_mgr_erase_syn``
     - erase engine
     - the rest of the manager
     - 18,026
     - +1,336 ps
     - not run
     - d4b556f
   * - ``crz_mgr_llr_write_syn``
     - one channel LLR writer, ``LANES`` 8
     - the second writer, the same module
     - 26,568
     - +1,065.9 ps, from the port ``llr_first``
     - not run
     - acfff75
   * - ``crz_mgr_llr_buffer_syn``
     - channel LLR buffer with one slot (55 ``fakeram7_64x28``, 6 ``fakeram7_256x256``)
     - two of the three slots
     - 24,427
     - -389.7 ps, from the port ``write_parity_slot``
     - not run
     - 6973aa7
   * - ``crz_dec_issue_syn``
     - LDPC issue logic with one APP slice in every bank of both buffers (64 ``fakeram7_64x28``)
       and one check-state slice (8 ``fakeregfile_32x46``)
     - the other slices, the rotators, the check-node and update lanes, the syndrome, the sign
       RAM, the message buffer, the job pipeline and the output
     - 21,019
     - not printed
     - failed in clock-tree synthesis
     - 13f95c1
   * - ``crz_loop_acq_syn`` (``SYNTH_PIECES``)
     - acquisition estimator, ``LANES`` 8
     - the loop error unit and both loops
     - 117,705
     - -181.1 ps, to the port ``est_gain_value``
     - not laid out, over 40,000 cells
     - 73f4379, stale (822c0b4, 85f11e8, b096767)
   * - ``crz_timing_loop_syn``
     - timing loop, ``LANES`` 8
     - the estimator and the loop error unit
     - 2,383
     - +541.8 ps, from the port ``timing_freeze``
     - not run
     - 1cf3d64
   * - ``crz_gain_loop_syn``
     - gain loop
     - the estimator and the loop error unit
     - 566
     - +1,254.6 ps, from the port ``est_gain_load``
     - not run
     - 1cf3d64

The sector manager is laid out sub-unit by sub-unit at its full size, because its slot count and
the lifting size are package constants shared with other units. The LLR buffer with both writers
synthesized to 107,164 cells and 183 macros, so the buffer is laid out with one slot and one
writer stands for both. The decoder piece is reduced in the number of macro slices only, and every
slice has its own registered controls and port choice, so the decoder's worst path before
placement (issue decision to an APP macro address) is laid out with the product's logic. The SOVA
and the estimator are mapped with the area script, as in the unit runs.

The cores of the FDTS, ACS, slot table, scheduler and erase engine are set by their pins or
fan-out (``syn/config.mk`` gives the reason in each row): the FDTS and ACS at 25 % utilization and a
density of 0.45, the slot table at 17 %, and the scheduler and erase engine on square dies of 52
and 136 um.

Layout results
~~~~~~~~~~~~~~

These results were measured under the earlier constraints and will be replaced by runs under the
present ones. Cells are the placed instances without filler cells, tap cells included.

.. list-table::
   :header-rows: 1

   * - Piece
     - Cells
     - Area (um2)
     - Setup WNS, WC and BC (ps)
     - Hold WNS, WC and BC (ps)
     - DRC, unrouted nets
     - Measured at
   * - ``crz_fdts_syn``
     - 30,023
     - 3,809
     - +489.4, +1,115.3
     - +49.5, +17.2
     - 0, 0
     - 2283bd0
   * - ``crz_control_syn``
     - 24,935 and 4 macros
     - 3,236 and 1,404 of macros
     - +472.1, +698.4
     - +81.1, +6.5
     - 0, 0
     - 0a39db7
   * - ``crz_mgr_sched_syn``
     - 2,339
     - 193
     - +30.6, +496.6
     - +79.0, +41.7
     - 0, 0
     - 7db0c28
   * - ``crz_mod_encoder``
     - 2,652
     - not recorded
     - +1,197, +1,430
     - +14, +22
     - 0, not counted
     - dfb558f
   * - ``crz_mod_decoder``
     - 2,572
     - not recorded
     - +1,110, +1,374
     - +28, +23
     - 0, not counted
     - ebbe661

The total negative slack is 0 at every corner of the FDTS, the register block and the scheduler.
The modulation blocks were checked before the unrouted-net count and the total negative slack were
added to the check, so their rows give the router's DRC count and the worst slack of each corner
only.

Two pieces failed, both in clock-tree synthesis. In ``crz_mgr_slots_syn`` about 2,800 input ports
feed flops directly, and hold repair stopped at the buffer cap with a worst hold slack of
-143.3 ps after 3,980 buffers. In ``crz_dec_issue_syn`` the input port ``state_wdata`` feeds the
write data of the check-state macros. Its first run stopped at the buffer cap (-260.2 ps after
4,905 buffers), and its run without the cap closed hold with 15,817 buffers (13.0 % of the cell
area), of which detailed placement could not place 138. Under the earlier constraints the minimum
input delay was taken from an ideal clock, so each such path needed buffers worth the clock-tree
latency at its capture flop. The present constraints time these ports from the edge of the
piece's own tree.

Gate-level runs
---------------

Every piece has a testbench in ``syn/gls`` that Icarus runs at zero delay, because the flow writes
no SDF. ``make gls`` runs every piece, and ``make gls-<piece>`` one. Each run takes the layout
netlist ``6_final.v`` when one exists and the synthesis netlist ``1_2_yosys.v`` otherwise, and
prints which one it took. You can give another netlist with ``GLS_NETLIST=<file>``, and the run
fails if that file does not exist. The cells are the ASAP7 RVT Verilog models of the flow.

The testbench holds reset with every input but ``rst_n`` unknown and no flop initialized, so only
the reset port can clear a flop. From the end of reset on, it checks at every falling clock edge
that every control output is 0 or 1, and it compares the outputs with expected values written by
a vector writer from the C models, independently of the RTL.

Each piece that fits a unit test also runs that test on its netlist in Verilator, with the
netlist placed behind the unit's own ports by an adapter and every flop starting from a random
value. The SEQ cells of the PDK are written with UDP tables, which Verilator does not read, so the
flops are modelled at zero delay in ``syn/gls/asap7_dff_verilator.v`` and the flow's ``dff.v``.
The adapters of the manager, ACS and SOVA pieces are written from the piece wrapper by
``syn/gls/stitch_units.py --piece`` when the tests are built. The loop pieces keep hand-written
adapters, because their wrappers gather the zone banks in generate loops that the script does
not follow. A checker that reads signals inside its unit is left out of a netlist run (the ACS
checker and the loop checker).

.. list-table::
   :header-rows: 1
   :widths: 16 12 28 28 16

   * - Piece
     - Netlist
     - Icarus run from X
     - Unit tests on the netlist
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
     - ``6_final.v``, ``1_2_yosys.v``
     - 4,476 clocks, 3,590 compared, no decision error, passed on both
     - ``fdts_random_8`` seeds 1 to 3 passed on both
     - 2283bd0
   * - ``crz_control_syn``
     - ``6_final.v``
     - 161 clocks, no unknown control clock, passed
     - not run
     - 0a39db7
   * - ``crz_control_syn``
     - ``1_2_yosys.v``
     - 161 clocks, 11 register accesses, passed
     - ``control_apb`` seeds 1 to 3, ``control_regs`` 1 and 2, ``control_stats`` 1 to 3 passed
     - 0a39db7
   * - ``crz_sd_acs_syn``
     - ``1_2_yosys.v``
     - 2,061 clocks, 1,974 compared, passed
     - ``sd_live_8`` seeds 1 and 2 passed
     - 6d5c7fe
   * - ``crz_sd_sova_syn``
     - ``1_2_yosys.v``
     - no Icarus testbench
     - not run, the build of ``sd_live_8`` with six SOVA netlists did not end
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
     - 6973aa7
   * - ``crz_dec_issue_syn``
     - ``1_2_yosys.v``
     - 3,439 clocks, 1,768 edges issued and read back, passed
     - none fits the piece
     - fec257f
   * - ``crz_timing_loop_syn``
     - ``1_2_yosys.v``
     - no Icarus testbench
     - ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3 passed
     - 1cf3d64
   * - ``crz_gain_loop_syn``
     - ``1_2_yosys.v``
     - no Icarus testbench
     - ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3 passed
     - 1cf3d64
   * - ``crz_loop_acq_syn``
     - ``1_2_yosys.v``
     - no Icarus testbench
     - not run
     - 

The twelve 8-lane manager tests are ``mgr_basic``, ``mgr_cap_zero``, ``mgr_deadline``,
``mgr_edf``, ``mgr_expire``, ``mgr_order``, ``mgr_overrun``, ``mgr_replay``, ``mgr_reset``,
``mgr_retain`` (seeds 1 to 5), ``mgr_status_lost`` and ``mgr_stopped``, with the rest of the
manager in RTL. The 4-lane manager tests cannot run on these netlists, which are synthesized at 8
lanes, and ``control_zones`` cannot run on the register block netlist, because it reads signals
inside the block.

Each check was shown to fail on an edited copy of a netlist or its vectors, which is not kept:
an XOR cell changed to XNOR in the modulation decoder, the modulation encoder and the FDTS, an
``out_valid`` or ``pready`` flop that no reset reaches, inverted expected decisions, a stop-time
order bit of the slot table or a pending flop of the decoder piece tied to 0, and an accumulator
bit of the gain loop tied to 0.

Top-level run on unit netlists
------------------------------

No top-level test can run on a netlist of a whole build, because the full builds are synthesized
only group by group (:doc:`results`). ``make -C syn gls-top`` therefore runs the 4-lane chip
testbench (``crz_rd_tb``) with the units named in ``GLS_TOP_UNITS`` taken from the netlist of one
group and every other unit in RTL. The group must be synthesized first, for example with
``make -C syn synth-units BLOCK=crz_rdc4 GROUPS=misc``.

``syn/gls/stitch_units.py`` finds the netlist module of each unit, which the slang front end names
after the instance path and whose interface ports it flattens into plain ports, and wraps it in a
module with the unit's RTL name and ports. Before the chip runs, the netlist of
``GLS_TOP_XSTART_UNIT`` (by default the write path) is checked alone in Icarus: reset is held for
four clocks with every other input unknown, then every input is set to 0, and the outputs in
``GLS_TOP_XSTART_OUTPUTS`` must be 0 or 1 at each of the next 64 falling clock edges. The chip
binary then makes a write run (``+bench=wr_back_to_back``, four sectors compared with the write
model) and a read run (``+scenario=back_to_back +sectors=1``, one sector written through the chip
and read back) with seed ``GLS_TOP_SEED``. The write monitor reads ``wr_enable`` as low until a
clock edge has sampled ``rst_n`` low, because a netlist port shows the power-up state of its
driving cell before that edge.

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
   * - write path of the ASAP7 synthesis netlist of the ``crz_rdc4`` ``misc`` group (34,493
       cells)
     - 64 clocks, passed
     - four sectors, passed
     - one sector, 117 bits corrected as in the model, loop codes equal to the model on 25,614
       clocks, passed
     - ``make -C syn gls-top``
     - 114a02b
   * - write path of ``crz_rdc4``, elaborated only
     - 64 clocks, passed
     - four sectors, passed
     - one sector, 123 bits corrected as in the model, passed
     - ``make -C syn gls-top-elab``
     - 114a02b

The run with all seven units of the ``misc`` group that have a netlist module of their own
(249,994 cells) passed the reset check, but its Verilator build had not ended after 31 minutes
and was stopped. No other group has been run. The ``live`` group netlist holds the stubs of the
soft-detector engines, so it cannot be run as it is synthesized.

Pieces still to be laid out
---------------------------

These units have been synthesized only in the unit runs of :doc:`results`, and have no piece
yet. Their cells are those of the 8-lane build.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells before placement (unit run)
     - Planned form
   * - sector manager: sample buffer, replay reader with the a-priori buffer, status and
       descriptor queue, retained slot
     - part of 321,908 (whole unit)
     - sub-unit by sub-unit, or the whole manager at a reduced lifting size
   * - decoder layer datapath: rotators, check-node and update lanes, syndrome, sign RAM,
       message buffer, job pipeline and output
     - part of 625,876 (whole unit)
     - the whole decoder at a reduced lifting size
   * - acquisition estimator
     - 122,447
     - sub-unit by sub-unit once its RTL is split
   * - SOVA
     - 103,044 (one engine)
     - sub-unit by sub-unit once its RTL is split
   * - soft-detector BMU, dispatch and reorder
     - 174,637 (one engine) and 3,481
     - reduced or sub-unit by sub-unit, and whole
   * - front end, loop error, read output
     - 29,000, 18,873 and 26,432
     - whole
   * - equalizer with the LMS, format unit, write path
     - 229,123, 56,032 and 34,542
     - reduced in replication or sub-unit by sub-unit
   * - gate qualification and status merge
     - 64 and 66
     - whole
