Layout
======

The design is laid out on ASAP7 with the OpenROAD flow scripts, piece by piece, at the full
425 MHz clock. A build holds several million cells, and about 60,000 cells already take 18 GB in
routing, so neither build can be placed and routed whole on the project machine. Every piece
is therefore a block of its own that is taken from the RTL through synthesis, placement, clock
tree, routing and sign-off. A unit of up to 40,000 cells is laid out whole. A larger unit is
laid out at a reduced replication (lanes, engines, banks, slices, patterns, code lifting size)
or sub-unit by sub-unit, and the width and pipeline depth of every stage are kept, so each
stage and its worst path are laid out as the product has them.

Running the flow
----------------

You run every piece of the list, one after the other, with ``make pnr``, and one piece with
``make pnr-<piece>`` (for example ``make pnr-crz_fdts_syn``). Only one layout should run at a
time, because the runs are limited to 20 GB of address space (``PNR_MEMORY_CAP``), and you
should give ``NUM_CORES=3`` on the shared machine. The flow folder of a piece is
``build/orfs/<piece>``. The flow resumes from the last finished step, so you must delete that
folder to lay out changed RTL.

You can synthesize one piece alone with ``make -C syn synth-<piece>``, which prints its cell
count and area and leaves the netlist where ``make pnr-<piece>`` and ``make gls-<piece>`` pick it
up. Give it ``SYNTH_MEMORY_CAP=9000000`` on the shared machine.

``make gls`` runs the gate-level checks of every piece, and ``make gls-<piece>`` those of one
piece. Each run takes the layout netlist ``6_final.v`` when one exists and the synthesis
netlist ``1_2_yosys.v`` otherwise, and it prints which one it took. You can give it another
netlist with ``GLS_NETLIST=<file>``, for example the ``6_final.v`` of a layout run in another
tree, and the run fails if that file does not exist.

Pieces
------

Every piece is listed in ``PNR_PIECES`` in ``syn/config.mk``, and its row of the parameter table
beside it gives its file list, macros, top parameters, core utilization or die size, placement
density and whether its timing repair runs without the buffer cap.
A piece listed in ``SYNTH_PIECES`` instead has the ``synth-`` and ``gls-`` targets of a
piece but is not laid out by ``make pnr``.
A piece without a row of its own is laid out at 40 % utilization and a placement density of
0.60. Units with interface ports are laid out in a wrapper in ``syn/wrappers`` that brings
every interface signal out to a port of its own and adds no logic.

.. list-table::
   :header-rows: 1

   * - Piece
     - Contents
     - Parameters
     - Left out
   * - ``crz_mod_encoder``
     - modulation encoder
     - none
     - nothing
   * - ``crz_mod_decoder``
     - modulation decoder
     - none
     - nothing
   * - ``crz_control_syn``
     - register block with its zone table (four ``fakeram7_256x32`` macros) and statistics
     - utilization 30 %, density 0.50
     - nothing, because the block has no lane parameter
   * - ``crz_sd_acs_syn``
     - add-compare-select of one soft-detector engine (``u_acs``)
     - utilization 25 %, density 0.45
     - nothing, because the ACS has no lane parameter and every engine of both builds holds the
       same one
   * - ``crz_fdts_syn``
     - FDTS/DF detector
     - ``LANES`` 8, utilization 25 %, density 0.45
     - nothing at 8 lanes, and the 4-lane form differs only in its lane count
   * - ``crz_mgr_slots_syn``
     - sector manager slot table (``crz_manager_slots``)
     - ``LANES`` 8, utilization 17 %
     - the rest of the manager, which is laid out in the pieces below or not yet
   * - ``crz_mgr_sched_syn``
     - sector manager decoder job scheduler (``crz_manager_scheduler``)
     - ``LANES`` 8, die 52 um square, density 0.40
     - the rest of the manager
   * - ``crz_mgr_erase_syn``
     - sector manager erase engine (``crz_manager_erase``)
     - die 136 um square, density 0.45, repair without buffer cap
     - the rest of the manager
   * - ``crz_mgr_llr_write_syn``
     - one channel LLR writer (``crz_manager_llr_write``)
     - ``LANES`` 8
     - the second writer, which is the same module with the same parameters
   * - ``crz_mgr_llr_buffer_syn``
     - channel LLR buffer (``crz_manager_llr_buffer``) with one slot in 55 ``fakeram7_64x28``
       and 6 ``fakeram7_256x256`` macros
     - ``SLOTS`` 1
     - two of the three slots, each with its own steering logic and macros
   * - ``crz_dec_issue_syn``
     - LDPC issue logic (``crz_ldpc_issue``), the APP memory with one of its nine slices in every
       bank of both buffers (64 ``fakeram7_64x28``) and the check-state memory with one of its
       eleven slices (8 ``fakeregfile_32x46``)
     - ``APP_WIDTH`` 224 and ``STATE_WIDTH`` 368 (the wrapper's defaults), repair without buffer
       cap
     - the other APP and check-state slices (among them the wider last slice of each), the
       rotators, the check-node and update lanes, the syndrome, the sign RAM, the message buffer,
       the job pipeline and the output
   * - ``crz_sd_sova_syn``
     - reliability update of one soft-detector engine (``crz_sd_sova``)
     - none
     - nothing, because the SOVA has no lane parameter and every engine of both builds holds the
       same one
   * - ``crz_loop_acq_syn``
     - preamble acquisition estimator (``crz_loop_acq``)
     - ``LANES`` 8
     - the loop error unit (``crz_loop_error``) and both loops, which are pieces of their own or
       in no piece
   * - ``crz_timing_loop_syn``
     - timing loop (``crz_timing_loop``)
     - ``LANES`` 8
     - the estimator and the loop error unit
   * - ``crz_gain_loop_syn``
     - gain loop (``crz_gain_loop``)
     - none
     - the estimator and the loop error unit

The sector manager holds 321,908 cells and 219 macros at 8 lanes before placement. Its slot count
and the lifting size are package constants shared with other units, so it is laid out sub-unit by
sub-unit at its full size. The LLR buffer with both writers (``crz_manager_llr_store``)
synthesized to 107,164 cells and 183 macros, so the buffer is laid out with one slot and one
writer stands for both. The least-slack path of the manager before placement (+78 ps) runs from a
writer's output register through the slot steering into a parity macro. In the buffer piece it
starts at an input port, whose delay of 30 % of the period is longer than the clock-to-output delay
and wire that it stands for. The sample buffer, the replay reader with the a-priori buffer, the
status and descriptor queue and the retained slot are in no piece yet.

The decoder holds 625,876 cells, most of them in its 256 lanes. Its piece is reduced in the
number of macro slices only. Every slice has its own registered controls and its own port choice,
so the worst path of the decoder before placement, from the issue decision through the port choice
of one APP slice to a macro address pin, is laid out with the product's logic. The 256-lane
datapath cannot be reduced without a lifting-size parameter and is in no piece.

The SOVA (``crz_sd_sova_syn``) synthesized alone to 103,566 cells. It has no lane parameter, and
its 16 states are the trellis of the detector rather than a replication, so it cannot be reduced.
It is one module without sub-units, so it cannot be laid out sub-unit by sub-unit either without a
split of its RTL. The acquisition estimator (``crz_loop_acq_syn``) holds 120,057 cells at 8 lanes
and 115,345 at 4 lanes in the unit runs, so a reduction in lanes leaves it far above 40,000 cells,
and it too is one module without sub-units. Both pieces are therefore listed in ``SYNTH_PIECES``
rather than ``PNR_PIECES``, so ``make -C syn synth-<piece>`` and ``make gls`` take them and
``make pnr`` does not. The timing and gain loops are small enough to be laid out whole, each as a
piece of its own, and neither has been laid out yet. The loop error unit (``crz_loop_error``) is
in no piece. The SOVA and the estimator are mapped
with the flow's area script (``_ABC_AREA``), as in the unit runs.

Each manager and decoder piece was synthesized alone with the flow's ``synth`` step and its row of
the table, as ``make pnr-<piece>`` runs it. You can run that step by itself with
``make -C syn synth-<piece>``, which prints the cell count and area of the synthesis report and
then the cells and worst setup slack at WC before placement of each sub-unit in the wrapper
(``make -C syn synth-report-<piece>`` alone). The cells are the mapped standard cells of
``1_2_yosys.v``, without macros.
The slack was not printed when the four earlier pieces were synthesized.

.. list-table::
   :header-rows: 1

   * - Piece
     - Cells after synthesis
     - Macros
     - WC setup slack before placement
   * - ``crz_mgr_slots_syn``
     - 17,159
     - 0
     - not printed
   * - ``crz_mgr_sched_syn``
     - 1,398
     - 0
     - not printed
   * - ``crz_mgr_erase_syn``
     - 18,026
     - 0
     - +1,336 ps
   * - ``crz_mgr_llr_write_syn``
     - 26,568
     - 0
     - +1,065.9 ps
   * - ``crz_mgr_llr_buffer_syn``
     - 24,427
     - 55 ``fakeram7_64x28``, 6 ``fakeram7_256x256``
     - -389.7 ps
   * - ``crz_dec_issue_syn``
     - 21,019
     - 64 ``fakeram7_64x28``, 8 ``fakeregfile_32x46``
     - not printed
   * - ``crz_sd_sova_syn``
     - 103,566
     - 0
     - +399.0 ps, from the port ``in_pm`` into ``group_rel9``
   * - ``crz_loop_acq_syn``
     - 117,705
     - 0
     - -181.1 ps, from ``gain_count`` to the port ``est_gain_value``
   * - ``crz_timing_loop_syn``
     - 2,383
     - 0
     - +541.8 ps, from the port ``timing_freeze`` into ``applied``
   * - ``crz_gain_loop_syn``
     - 566
     - 0
     - +1,254.6 ps, from the port ``est_gain_load`` into ``accumulator``

The worst path of the SOVA piece starts at an input port, whose delay of 30 % of the period stands
for the ACS metric flops that feed it in the engine, where the same path keeps +1,009 ps
(:doc:`results`). The SOVA run took 6 minutes and peaked at 1.4 GB in Yosys. The estimator fails
setup before placement. Its worst path runs from a flop to an output port, and the next worst
(-157.2 ps) from the input port ``acq_flag`` into ``estimate``, so each has only the 70 % of the
period that the port budgets leave. In the unit run of the loops, where these paths end and start
at flops of the neighbouring units, the estimator keeps +417 ps. The run with the speed script
was stopped after 12 minutes in mapping, and the row above is from the area script.

The writer piece was synthesized with ``make -C syn synth-crz_mgr_llr_write_syn`` and
``SYNTH_MEMORY_CAP=9000000``. Its worst setup path at WC before placement has +1,065.9 ps, from
the ``llr_first`` port to an info address register (``a_info``), and Yosys peaked at 0.56 GB. It
is under 40,000 cells, so it is in ``PNR_PIECES`` and is laid out whole. It has 3,149 pins, which
at the default 40 % utilization leave about a quarter of the pin positions free, fewer than the
third that the scheduler and erase engine dies keep. It has not been laid out yet.

The one-slot buffer piece synthesized to 24,427 cells and 61 macros
(``make -C syn synth-crz_mgr_llr_buffer_syn``), so it is in ``PNR_PIECES`` as well. Its worst
setup path at WC before placement fails by 389.7 ps, from the ``write_parity_slot`` input port
to an address pin of a parity macro. The port delay of 30 % of the period is counted on that
path, so the layout is expected to fail timing unless the steering logic is registered or the
port budget is changed. It has not been laid out yet.

The scheduler is mostly logic between the slot table's registers and its own. Laid out alone, a
path from the slot table through the scheduler and back is timed in two parts, each with the port
budgets of the constraints below.

The FDTS stopped in detailed routing twice at 40 % utilization and a density of 0.60, at about
6,000 violations after an hour. Its plane tests send every product to many compares, so the
piece is spread over a larger core instead. The ACS is given the same core settings on its first
run, because it has 2,212 pins and every path metric feeds four states.

The manager pieces bring the slot table state out to pins, so their pins set the die size. The slot
table has 4,763 pins. Its run at 40 % utilization stopped in pin placement with 3,304 pin
positions, and the run at 20 % stopped there with 4,668 positions on a perimeter of 454 um (pins
two tracks apart on M4 and M5). The run at 17 % is described under the results below. The scheduler
(1,350 pins) and the erase engine (3,617 pins) are given square dies instead (``_DIE_SIZE``), sized
so that about a third of the pin positions stay free, with a core margin of 1 um.

The ACS piece has no port registers. In the engine its step metrics come from the BMU's output
flops and its outputs are flops, so the 30 % port budget of the constraints is stricter than the
engine's own paths.

Constraints
-----------

Every piece is timed with ``syn/constraint.sdc`` and no exception.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock period
     - 2,353 ps (425 MHz)
   * - Setup uncertainty
     - 40 ps, the phase-step limit of 16/1024 of a period (36.8 ps) and a frequency offset of
       1000 ppm (2.4 ps), rounded up
   * - Hold uncertainty
     - 10 ps
   * - Input and output delay, maximum
     - 30 % of the period on every port but the clock
   * - Input and output delay, minimum
     - 5 % of the period on every port but the clock
   * - Corners
     - WC (slow, setup and hold) and BC (fast, setup and hold)

The port delays stand for the registers of the neighbouring units, so a path through a port is
timed with 70 % of the period on the side of the piece.

Sign-off check
--------------

After the flow, ``syn/report.tcl`` reports the routing state of the final database and the
worst and total slack at each corner with the extracted parasitics, and ``syn/check_pnr.py``
reads that report with the flow's metrics. The check fails on any of the following, and on any
report or field that is missing.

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

The check also prints the cells, the area, the total negative slack of each corner, and the
wall time and peak memory summed and taken over the flow steps.

Results
-------

.. list-table::
   :header-rows: 1

   * - Piece
     - Cells
     - Area (um2)
     - Setup WNS, WC and BC (ps)
     - Hold WNS, WC and BC (ps)
     - DRC, unrouted nets
     - Measured by
   * - ``crz_fdts_syn``
     - 30,023
     - 3,809
     - +489.4, +1,115.3
     - +49.5, +17.2
     - 0, 0
     - ``make pnr-crz_fdts_syn``
   * - ``crz_control_syn``
     - 24,935 and 4 macros
     - 3,236 and 1,404 of macros
     - +472.1, +698.4
     - +81.1, +6.5
     - 0, 0
     - ``make pnr-crz_control_syn``
   * - ``crz_mgr_sched_syn``
     - 2,339
     - 193
     - +30.6, +496.6
     - +79.0, +41.7
     - 0, 0
     - ``make pnr-crz_mgr_sched_syn``
   * - ``crz_mod_encoder``
     - 2,652
     - not recorded
     - +1,197, +1,430
     - +14, +22
     - 0, not counted
     - ``make pnr-crz_mod_encoder``
   * - ``crz_mod_decoder``
     - 2,572
     - not recorded
     - +1,110, +1,374
     - +28, +23
     - 0, not counted
     - ``make pnr-crz_mod_decoder``

The cells are the placed instances without filler cells, and they include the tap cells (1,800
in the FDTS). The total negative slack is 0 at every corner of the FDTS. The FDTS run took
117 minutes of flow steps with ``NUM_CORES=3``, 89 of them in detailed routing, which went from
6,672 violations after its first pass to none after seven passes, and it peaked at 11.6 GB. It
was run on a copy of the tree before the parameter table was added, with the same utilization
and density given on the command line, and the sign-off report and check of this page were then
run on its results. The modulation blocks were laid out before the unrouted-net count and the
total negative slack were added to the check, so their rows come from the earlier check, which
read the router's DRC report and the worst slack of each corner.

The register block (``crz_control_syn``) passed on its second run, with the settings of the first
(utilization 30 %, density 0.50). The first run was stopped in detailed routing before the router
reported. The second took 75 minutes with ``NUM_CORES=3``, 41 of them in detailed routing, which
went from 4,536 violations after its first pass to none after five more, and it peaked at 9.6 GB.
Its total negative slack is 0 at every corner, and its cells include 1,591 tap cells. It was run
on a copy of the main tree, whose register block, wrapper and parameter row are those of this
page.

The scheduler (``crz_mgr_sched_syn``) passed on its first run, with a die of 52 um square. Its
total negative slack is 0 at every corner, and the run took 56 minutes (13 of them in flow steps)
and peaked at 3.0 GB. Its layout netlist passes the Icarus run from X and the twelve 8-lane
manager tests (Gate-level results below).

The slot table (``crz_mgr_slots_syn``) did not pass. At 17 % utilization its pins fit, and it was
placed with 2,595 um2 of cells, but clock-tree synthesis stopped in hold repair with "Max buffer
count reached" (RSZ-0060). Hold repair started from 2,770 failing endpoints, a worst slack of
-188.9 ps and a total of -372.4 ns, and it stopped after 3,980 buffers at -143.3 ps and -243.8 ns.
The failing endpoints are flops of the sector table (``sector_ranges``, ``sector_ctx``,
``sector_erased`` and others) that an input port feeds directly. Their hold check compares the
minimum input delay of 5 % of the period (118 ps) with the clock-tree latency at the capture flop,
which the port delay does not include. The run took 35 minutes and peaked at 0.8 GB. The piece
had its two runs with lower utilization, so it stays at these figures.

The decoder issue piece (``crz_dec_issue_syn``) did not pass either. Its first run, at 40 %
utilization and a density of 0.60, was placed with 24,279 cells and 2,405 um2 and met setup, but
clock-tree synthesis stopped in hold repair with RSZ-0060. Hold repair started from 3,875 failing
endpoints, a worst slack of -313.1 ps and a total of -509.9 ns, and it stopped after 4,905 buffers
at -260.2 ps and -247.2 ns. The worst endpoints are the write data pins (``wdata_in``) of the
check-state macros, which the input port ``state_wdata`` feeds directly. The run took 18 minutes
and peaked at 0.8 GB.

Its second run lifted the buffer cap and resumed from the placement of the first run, which has
the same RTL and settings. Hold repair then closed every endpoint (worst slack +0.001 ps) with
15,817 hold buffers, which added 13.0 % to the cell area. The detailed placement that follows the
repair could not place 138 of these buffers (DPL-0036), so the run stopped in clock-tree synthesis
after 15 minutes at a peak of 0.7 GB. The piece has had its two runs, so it stays at these figures.

A piece whose input ports feed flops or macro pins without logic between them fails hold in this
way. The minimum input delay of the constraints (5 % of the period) is taken from an ideal clock
and does not include the clock-tree latency at the capture flops and macros, so each such path
needs buffers worth up to that latency. In the product the same pins are fed by flops on the same
clock tree. A piece with ``_UNCAPPED_REPAIR`` in its row sources ``syn/repair_buffers.tcl`` before
clock-tree synthesis and global routing, which gives the flow's timing repair
``-max_buffer_percent 100`` in place of the default cap of 20 % of the instances. The margins and
the constraints stay as they are. The erase engine runs with it from its first run on, because its
die is sized for its pins and leaves room for the buffers. The erase engine and the ACS have no
layout result yet.

Gate-level runs
---------------

Every piece has a testbench in ``syn/gls`` that Icarus runs at zero delay, because the flow
writes no SDF. The testbench holds reset with every input but ``rst_n`` unknown and no flop
initialized, so only the reset port can clear a flop. From the end of reset on, it checks at
every falling clock edge that every control output is 0 or 1.

.. list-table::
   :header-rows: 1

   * - Piece
     - Control outputs
     - Stimulus and expected values
   * - ``crz_mod_encoder``, ``crz_mod_decoder``
     - ``out_valid``
     - every input word, expected words from the write-path C model
   * - ``crz_fdts_syn``
     - ``dec_valid``, ``dec_x``
     - 60 sectors of random, noiseless and noisy samples on random targets, with channel resets
       inside sectors, written with the expected decisions by ``syn/gls/fdts_vectors.c``
       (seed ``GLS_SEED``)
   * - ``crz_control_syn``
     - ``pready``, ``pslverr``, ``irq``, global controls, channel reset, zone hand-over,
       retained-sector commands
     - reset values and limits of the register map over APB
   * - ``crz_sd_acs_syn``
     - none
     - 24 windows (first, last and four random ones) of an ideal, a noisy, an erased and a replay
       sector, with parameters and samples drawn as in the soft-detector unit test and more
       erased spans, idle clocks and a reset inside one window, written with the step metrics
       of the C model and the expected ``pm``, ``survivor`` and ``cand`` by
       ``syn/gls/acs_vectors.c`` (seed ``GLS_SEED``)
   * - ``crz_mgr_slots_syn``
     - grant, allocation answer, slot states and flags, capture count
     - four requests after reset, of which the first three take slots 0, 1 and 2 with their stop
       times and order and the fourth is refused, then a channel reset that frees every slot
   * - ``crz_mgr_sched_syn``
     - offer, job request and stop, done and replay decisions, finish, erase start
     - no job while the table is empty, then one job for the one ready sector in slot 1 and none
       once it runs
   * - ``crz_mgr_erase_syn``
     - ``busy``, ``done``, strobes and slot selects
     - 40 passes of random erasure ranges on a slot held in the testbench, with every LLR of the
       slot compared against the erased set computed from the data-to-codeword map and the guard of
       the sector manager page, and the pass time bound of that page
   * - ``crz_mgr_llr_write_syn``
     - ``info_we``, ``parity_we``, ``done``
     - three frames of random LLRs into slots 0, 1 and 2, with every column written exactly once
       to its slot and compared against the data-to-codeword map of the sector manager page
   * - ``crz_mgr_llr_buffer_syn``
     - ``collision``
     - every column of the slot written with random words, info and parity on different writer
       ports, two columns rewritten and read back through the erase port, every column read back,
       then the slot filled again from the other writer ports and read back
   * - ``crz_dec_issue_syn``
     - issue decision, first and last flags, edge, bank queue flags, ``queues_empty``
     - both buffers loaded and one read back, every check-state layer written and read, then two
       iterations issued on each buffer with every read written back 40 and 150 clocks later. In
       the second run the layer and message counts are held open, so only the pending bits keep a
       column from being read again before its write-back. Every issued column, shift and last
       flag is compared with the edge table of the code header (``syn/gls/dec_issue_vectors.c``),
       every read with the newest value written, no column may be read twice without a
       write-back in between, and each buffer is read back at the end.

The FDTS vectors follow the stimulus of the FDTS unit test, and the expected decisions are
the maximum-metric decision over the eight paths, computed independently of the RTL.

The ACS has no control output and no reset on its metric flops, so its outputs are unknown until
the first step of a window (``in_start``) and again after a reset until the next window starts.
Its testbench compares every output on every clock at which the model's metrics are known. The vector writer takes the branch
metrics from the C model of the soft detector and repeats the model's add-compare-select, with
ties to the lowest predecessor. The testbenches share their clock, vector reading and verdict in
``syn/gls/crz_gls_common.svh``.

Each piece that has its own unit tests also runs them on its netlist in Verilator, with the
netlist placed behind the unit's own ports (``syn/gls/crz_fdts_netlist.sv`` and
``crz_control_netlist.sv``) and every flop starting from a random value. The SEQ cells of the
PDK are written with UDP tables, which Verilator does not read, so the flops are modelled at zero
delay in ``syn/gls/asap7_dff_verilator.v`` and the flow's ``dff.v``.

.. list-table::
   :header-rows: 1

   * - Piece
     - Unit tests on the netlist
   * - ``crz_fdts_syn``
     - ``fdts_random_8``
   * - ``crz_control_syn``
     - ``control_apb``, ``control_regs``, ``control_stats``
   * - ``crz_sd_acs_syn``
     - ``sd_live_8``, with the netlist in each of the six engines of the live detector
   * - ``crz_mgr_slots_syn``, ``crz_mgr_sched_syn``, ``crz_mgr_erase_syn``,
       ``crz_mgr_llr_write_syn``
     - the twelve 8-lane manager tests (``mgr_basic``, ``mgr_cap_zero``, ``mgr_deadline``,
       ``mgr_edf``, ``mgr_expire``, ``mgr_order``, ``mgr_overrun``, ``mgr_replay``, ``mgr_reset``,
       ``mgr_retain``, ``mgr_status_lost``, ``mgr_stopped``), with the rest of the manager in RTL
   * - ``crz_mgr_llr_buffer_syn``, ``crz_dec_issue_syn``
     - none
   * - ``crz_sd_sova_syn``
     - ``sd_live_8``, with the netlist in each of the six engines of the live detector
   * - ``crz_loop_acq_syn``, ``crz_timing_loop_syn``, ``crz_gain_loop_syn``
     - ``loop_acquire_8`` and ``loop_random_8``, with the other loops in RTL

Note that ``control_zones`` cannot run on the netlist, because it reads signals inside the
register block. The ACS checker is left out of the ACS runs, because it reads a flop that the
netlist does not keep. The loop checker is left out of every loop run, because it binds into all
three loops and reads their internal signals.

The SOVA and loop pieces have no Icarus testbench, so ``make gls-<piece>`` runs only their unit
tests on the netlist.

The manager, ACS and SOVA pieces are placed behind the ports of their own unit by an adapter
that ``syn/gls/stitch_units.py --piece`` writes from the piece wrapper before the tests are built
(``_STITCH`` in ``syn/config.mk`` and ``syn/Makefile``). The script follows every wrapper port to
the unit port or interface signal that it is tied to, and it fails if a port is tied to anything
else. It writes the adapter with the unit's own RTL header and a copy of the unit's file list
(``rtl/manager/manager.f`` or ``rtl/soft/soft.f``) without the unit and the checker bound to it,
both in ``build/gls/<piece>/adapter``. The loop wrappers gather the zone banks in generate loops,
which the script does not follow, so the loop pieces keep hand-written adapters. The manager tests
differ only in their plusargs, so a run builds the netlist once and takes that build for every test
with the same file list. The writer netlist stands for both writers of the manager. The one-slot
buffer and the decoder piece fit no unit test, so only their Icarus testbenches run.

Pieces still to be laid out
---------------------------

The units below have been synthesized only before placement, unit by unit (README). They are
listed in the order in which they are to be laid out, with the cells of the 8-lane build from
``make -C syn synth-units BLOCK=crz_rdc8``. None of them is in ``PNR_PIECES`` yet, apart from the
timing and gain loops.

.. list-table::
   :header-rows: 1

   * - Piece
     - Cells before placement
     - Planned form
   * - sector manager: sample buffer, replay reader with the a-priori buffer, status and
       descriptor queue, retained slot
     - part of 321,908 (whole unit)
     - sub-unit by sub-unit
   * - decoder layer datapath: rotators, check-node and update lanes, syndrome, sign RAM, message
       buffer, job pipeline and output
     - part of 625,876 (whole unit)
     - needs a lifting-size parameter, or sub-units narrower than the 256-lane rotators
   * - soft-detector SOVA
     - 103,044 (one engine)
     - sub-unit by sub-unit, once its RTL is split into sub-units (``crz_sd_sova_syn`` is
       synthesized only)
   * - timing and gain loops with the acquisition estimator
     - 3,362, 43 and 120,057 (later run of the loops)
     - the loops whole (``crz_timing_loop_syn``, ``crz_gain_loop_syn``), the estimator sub-unit by
       sub-unit once its RTL is split (``crz_loop_acq_syn`` is synthesized only)
   * - front end, loop error, read output
     - 29,676, 18,461 and 24,740
     - whole
   * - equalizer with the LMS, format unit, write path, BMU
     - 191,165, 56,145, 130,213 and 174,637
     - reduced in replication or sub-unit by sub-unit
   * - soft-detector dispatch and reorder
     - 3,636
     - whole

Gate-level results
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Piece
     - Netlist
     - Icarus run from X
     - Unit tests on the netlist
     - Measured by
   * - ``crz_fdts_syn``
     - ``6_final.v``
     - 4,476 clocks, 3,590 valid clocks compared, passed
     - ``fdts_random_8`` seeds 1 to 3 passed
     - ``make gls-crz_fdts_syn``
   * - ``crz_fdts_syn``
     - ``1_2_yosys.v``
     - passed with ``GLS_SEED`` 1 and 2
     - ``fdts_random_8`` seeds 1 to 3 passed
     - ``make gls-crz_fdts_syn``
   * - ``crz_control_syn``
     - ``6_final.v``
     - 161 clocks, no unknown control clock, no access error, passed
     - not run, because the layout results of that run are no longer on the machine
     - ``make gls-crz_control_syn``
   * - ``crz_control_syn``
     - ``1_2_yosys.v``
     - 161 clocks, 11 register accesses, passed
     - ``control_apb`` seeds 1 to 3, ``control_regs`` 1 and 2, ``control_stats`` 1 to 3 passed
     - ``make gls-crz_control_syn``
   * - ``crz_mod_encoder``
     - ``1_2_yosys.v``
     - 65,536 words, 81,718 clocks, passed
     - none
     - ``make gls-crz_mod_encoder``
   * - ``crz_mod_decoder``
     - ``1_2_yosys.v``
     - 131,072 words, 163,854 clocks, passed
     - none
     - ``make gls-crz_mod_decoder``
   * - ``crz_mgr_slots_syn``
     - ``1_2_yosys.v``
     - 201 clocks, three grants and one refusal, passed
     - the twelve manager tests passed, ``mgr_retain`` with seeds 1 to 5 and the others with
       seed 1
     - ``make gls-crz_mgr_slots_syn``
   * - ``crz_mgr_sched_syn``
     - ``6_final.v``
     - 130 clocks, one job offered, no unknown control clock, passed
     - the twelve manager tests passed, ``mgr_retain`` with seeds 1 to 5 and the others with
       seed 1
     - ``make gls-crz_mgr_sched_syn GLS_NETLIST=<layout run>/6_final.v``
   * - ``crz_mgr_sched_syn``
     - ``1_2_yosys.v``
     - 130 clocks, one job offered, passed
     - the twelve manager tests passed, ``mgr_retain`` with seeds 1 to 5 and the others with
       seed 1
     - ``make gls-crz_mgr_sched_syn``
   * - ``crz_mgr_erase_syn``
     - ``1_2_yosys.v``
     - 7,595 clocks, 40 passes with 264 ranges and 296,217 erased codeword bits, passed
     - the twelve manager tests passed, ``mgr_retain`` with seeds 1 to 5 and the others with
       seed 1
     - ``make gls-crz_mgr_erase_syn``
   * - ``crz_mgr_llr_write_syn``
     - ``1_2_yosys.v``
     - 14,548 clocks, three frames written and compared, passed
     - the twelve manager tests passed, ``mgr_retain`` with seeds 1 to 5 and the others with
       seed 1
     - ``make gls-crz_mgr_llr_write_syn``
   * - ``crz_mgr_llr_buffer_syn``
     - ``1_2_yosys.v``
     - 604 clocks, 304 columns read back, no collision, passed
     - none
     - ``make gls-crz_mgr_llr_buffer_syn``
   * - ``crz_sd_acs_syn``
     - ``1_2_yosys.v``
     - 2,061 clocks, 1,974 compared, passed
     - ``sd_live_8`` seeds 1 and 2 passed
     - ``make gls-crz_sd_acs_syn``
   * - ``crz_dec_issue_syn``
     - ``1_2_yosys.v``
     - 3,439 clocks, 1,768 edges issued and read back, 631 clocks held back by pending columns,
       passed
     - none
     - ``make gls-crz_dec_issue_syn``
   * - ``crz_timing_loop_syn``
     - ``1_2_yosys.v``
     - no Icarus testbench
     - ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3 passed
     - ``make gls-crz_timing_loop_syn``
   * - ``crz_gain_loop_syn``
     - ``1_2_yosys.v``
     - no Icarus testbench
     - ``loop_acquire_8`` seeds 1 and 2, ``loop_random_8`` seeds 1 to 3 passed
     - ``make gls-crz_gain_loop_syn``
   * - ``crz_sd_sova_syn``
     - ``1_2_yosys.v``
     - no Icarus testbench
     - not run, because the build of ``sd_live_8`` with six SOVA netlists could not end in the
       time available
     - ``make gls-crz_sd_sova_syn``
   * - ``crz_loop_acq_syn``
     - ``1_2_yosys.v``
     - no Icarus testbench
     - not run, because its synthesis ended too late
     - ``make gls-crz_loop_acq_syn``

The manager rows of ``1_2_yosys.v`` come from the adapters that ``stitch_units.py`` writes, with
netlists synthesized again from the present tree. The slot table, scheduler and erase engine give
the same cell counts and Icarus figures as with the hand-written adapters before them.

The checks were tried on edited copies of the FDTS netlist and vectors, which are not kept. With
one XOR cell of a lane's plane tests changed to XNOR, ``fdts_random_8`` gave 114 errors. With the
expected decisions of five clocks inverted, the Icarus run reported five decision errors, and with
ties given to x = 0 in the vector writer it reported eight. With the flop of one stop-time order
bit of the slot table tied to 0 in a copy of its synthesis netlist, the Icarus run reported the
order as wrong and failed. With the pending flop of block column 58 tied to 0 in a copy of the
decoder piece's netlist, the Icarus run reported a second read of that column before its
write-back and failed. With the flop of bit 6 of the slot table's time count (``now``) tied to 0
in another copy, the Icarus run, ``mgr_basic`` and ``mgr_cap_zero`` passed and ``mgr_deadline``
failed with five errors (grants refused, a missing stop, missing descriptors). The erase
testbench, run on the RTL with its guard set to 7 instead of 8, reported 28 errors in 40 passes
and failed. With the register block's ``pready`` flop fed from its own output, so that no reset
reaches it, the Icarus run reported every clock after reset as unknown and failed. With the D
input of accumulator bit 10 tied to 0 in a copy of the gain loop netlist, ``loop_random_8`` failed
at seed 1, and ``loop_acquire_8`` passed.

Top-level run on unit netlists
------------------------------

The full builds are synthesized only group by group (:doc:`results`), so no top-level test can
run on one netlist of a whole build. ``make -C syn gls-top`` therefore runs the 4-lane chip
testbench (``crz_rd_tb``) with the units named in ``GLS_TOP_UNITS`` taken from the netlist of one
group and every other unit in RTL. The group must be synthesized first, for example with
``make -C syn synth-units BLOCK=crz_rdc4 GROUPS=misc``, which keeps its netlist in
``build/orfs/crz_rdc4-misc``.

``syn/gls/stitch_units.py`` finds the netlist module of each unit, which the slang front end names
after the instance path (for example ``crz_write_path$crz_rdc4.u_core.u_write_path``) and whose
interface ports it flattens into plain ports (``wr.tvalid``). It writes a module with the unit's
RTL name and RTL ports around that netlist module, and it writes the test's file list without the
unit's RTL source and without any checker bound to it. Every vector port is connected through a
left-to-right stream, because the front end flattens an unpacked array (``cfg.bank``) into one
vector with element 0 at the top. In Verilator the flops are modelled as in the unit tests on the
piece netlists, so no UDP table is compiled and no ``delayed_*`` net is left undriven.

Before the chip runs, the netlist of ``GLS_TOP_XSTART_UNIT`` (by default the write path) is
checked alone in Icarus, in a testbench that ``syn/gls/xstart_tb.py`` writes from its ports. Reset
is held for four clocks with every other input unknown, then every input is set to 0, and the
outputs in ``GLS_TOP_XSTART_OUTPUTS`` (``wr_enable``, ``wr_nrz``, ``wr_precomp``, ``wr.tready``,
``status.valid``, ``release_bank_valid``, ``status_lost``) must be 0 or 1 at each of the next 64
falling clock edges. The chip binary then makes two runs with seed ``GLS_TOP_SEED``:

.. list-table::
   :header-rows: 1

   * - Run
     - Plusargs
     - Contents
   * - write
     - ``+bench=wr_back_to_back``
     - four sectors written back to back with a random precompensation table, each compared
       with the write-path C model
   * - read
     - ``+scenario=back_to_back +sectors=1``
     - one sector written through the chip, read back from the channel model and compared with
       the read model and the written data

Only a unit with a module of its own in the netlist can be taken. A unit below the keep size of
2,000 cells (``u_gate``, ``u_status_merge``, ``u_gain_loop``) is merged into ``crz_core`` by
synthesis. The
register block (``u_control``) cannot be taken either, because the read testbench reads its zone
bank by hierarchical name.

``make -C syn gls-top-elab`` checks the run itself without a synthesis run. It elaborates the
write path of ``crz_rdc4`` with the slang front end (``syn/gls/elab_unit.tcl``), keeps it and the
modules below it, lowers its processes and writes it with the module names and flattened ports
that synthesis gives it. ``gls-top`` then runs on that netlist. Because the netlist has no mapped
cells, this checks the stitching, the flattened ports and the testbench, not the synthesis.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Reset check in Icarus
     - Write run
     - Read run
     - Measured by
   * - write path of ``crz_rdc4``, elaborated only
     - 64 clocks, passed
     - four sectors, latency 5 clocks, passed (15.8 CPU s)
     - one sector, 123 bits corrected as in the model, passed (9.7 CPU s)
     - ``make -C syn gls-top-elab``
   * - write path of the ASAP7 synthesis netlist of the ``crz_rdc4`` ``misc`` group
     - 64 clocks, passed
     - four sectors, latency 5 clocks, passed (14.4 CPU s)
     - one sector, 117 bits corrected as in the model, loop codes equal to the model on 25,614
       clocks, passed (8.4 CPU s)
     - ``make -C syn gls-top``

A second run took every unit of the ``misc`` group that has a netlist module of its own
(``GLS_TOP_UNITS="u_write_path u_read_output u_frontend u_loop_acq u_loop_error u_timing_loop
u_format"``, 249,994 cells). The seven units were stitched and the reset check passed, but the
Verilator conversion of the chip testbench had not ended after 31 minutes at 3.0 GB and was
stopped, so its write and read runs were not made.

No other group has been run. The ``datapath`` group of ``crz_rdc4`` got no synthesis slot in the
time available, and the ``manager`` and ``decoder`` groups were not tried, because each is one
unit of several hundred thousand cells (321,908 and 625,876 at 8 lanes). The ``live`` group cannot be taken as it is synthesized, because its netlist holds the
stubs of the soft-detector engines (``GROUP_live_PARTS``), not their logic.

The ``misc`` group was synthesized for this run with ``make -C syn synth-units BLOCK=crz_rdc4
GROUPS=misc SYNTH_MEMORY_CAP=9000000`` (34,493 cells in the write path, 1.8 GB peak in Yosys).
The chip binary of the elaborated run took 491 s to build with two jobs, and that of the
synthesis netlist took 1,259 s on the loaded machine.

Write port at the first clock
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

An earlier try with the write path netlist of the ``crz_rdc4`` ``misc`` group failed
``wr_back_to_back``. The write monitor saw ``wr_enable`` high at the first rising clock edge,
and every sector after it differed from the model. Every flop of the design is reset
synchronously, so until a clock edge has sampled ``rst_n`` low the ports carry the power-up state
of the flops, and the interface page requires them to be idle only from the clock after that
edge. The monitor read ``wr_enable`` from the first edge on. In the RTL, ``wr_enable`` is a flop
variable, and Verilator already shows its reset value to a testbench that wakes on the first
edge. A port of a netlist is usually driven by a cell behind the flop (an inverter behind a
``DFFHQN`` flop, for example), and a small case with one such flop and inverter shows the
inverter output still at its power-up value at the first edge, while a flop variable shows its
reset value. With ``wr_enable`` seen high for one clock, the monitor opened a sector of one clock
ahead of the real ones, and the bench compares sectors by their order, so every real sector was
compared with the packet of the sector before it. The write monitor now reads ``wr_enable`` as
low until a clock edge has sampled ``rst_n`` low.

With the change, ``wr_back_to_back_4``, ``wr_status_lost_4``,
``ctl_reset_4`` and ``e2e_back_to_back_4`` pass
(``python3 dv/bin/run_tests.py '^dv/top/(wr_back_to_back|wr_status_lost|ctl_reset|e2e_back_to_back)_4$'``),
and the same binary passes the write run with seeds 2 and 3 and the read run of ``gls-top`` with
seed 1, in 9.2 CPU seconds. The write run also passes on the mapped write path of the ``misc``
group (table above), where the port is driven by a cell behind its flop.
