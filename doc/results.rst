Measured results
================

This page gives the figures behind the table of results in the README, with the runs that
produced them. Every figure names the make target that measured it.

Synthesis by unit
-----------------

The full design does not fit in the machine's memory. A flattened ``make synth`` of ``crz_rdc8`` ran
out of the 24 GB in technology mapping (20.8 GB when it was stopped), and a hierarchical one ran
out after technology mapping (17.5 GB, with a test run beside it). Each build is therefore
synthesized in groups of units by ``make -C syn synth-units BLOCK=crz_rdc8`` (or ``crz_rdc4``), from
the same config and SDC, at full size and 425 MHz. The groups are listed in ``syn/Makefile``, and
the target ends with the table of every group.

A group is synthesized in the real top, so each unit keeps the parameters of its build. Every unit
outside the group is replaced by a stub (``syn/unit_stub.tcl``) that registers an XOR fold of its
inputs into each of its outputs, so the logic on the synthesized side of the boundary is kept. Note
what this leaves untimed: a path from a unit into a stubbed unit is timed only up to the stub
register, and a path out of a stubbed unit starts at a stub register, so the logic on the far side
of every boundary between groups is not timed. Paths between two units of one group are timed in
full. Each run is limited to 14 GB of address space (``SYNTH_MEMORY_CAP``), so a run that outgrows
it stops instead of taking the machine. Technology mapping uses the flow's area script
(``ABC_AREA=1``), because the speed script needed over 15 minutes for the smallest group on the
shared machine.

The report gives, for each unit (the first ``u_`` level below ``u_core``), the cells and the worst
setup slack at the slow corner (WC) before placement, with the start and end points of that path.
Only data pins are timed, because the reset net is not buffered before placement. The row ``top``
counts the cells of ``crz_core`` outside the units and ends at the output ports. It is listed for
the ``misc`` groups only, because in every other group its worst path starts at a stub register. The
slack is read against the full 2,353 ps period with 40 ps of setup uncertainty and no exception.
You can run some of the groups with ``GROUPS`` (for example ``GROUPS="datapath manager"``) and keep
the table of an earlier run by giving each run its own ``UNIT_TABLE``, because the target empties
the table it writes.

The ``misc`` group of ``crz_rdc8`` was run again on the present tree, after the read output's
status change and the loop error's slope doubling. Every unit still passes: ``u_read_output``
26,432 cells and +1,213 ps, ``u_loop_error`` 18,873 cells and +1,456 ps, ``u_write_path`` 34,542
cells and +598 ps, ``u_format`` 56,032 cells and +867 ps, and ``u_loop_acq`` 122,447 cells and
+401 ps in this group (Yosys peak 1.9 GB). The table below keeps the figures of the earlier run.

.. list-table::
   :header-rows: 1

   * - Build
     - Group
     - Unit
     - Cells
     - WC setup slack (ps)
     - Worst path
   * - ``crz_rdc8``
     - misc
     - ``top``
     - 3,007
     - +1,264
     - ``u_read_output/u_fifo/read_ptr[0]/Q`` to ``m_axis_rd_tdata[8]``
   * - ``crz_rdc8``
     - misc
     - ``u_control``
     - 18,147
     - +946
     - ``paddr[0]`` to ``u_control/u_zones.u_table/g_macro.g_row[0].g_col[0].g_256x32.u_macro/addr_in[0]``
   * - ``crz_rdc8``
     - misc
     - ``u_format``
     - 56,145
     - +884
     - ``u_format/s4_base[3]/Q`` to ``u_format/request_ctx[286]/D``
   * - ``crz_rdc8``
     - misc
     - ``u_frontend``
     - 29,676
     - +1,180
     - ``u_frontend/u_defect/sample_r[0][7]/Q`` to ``u_frontend/u_defect/ta_hits[0][1]/D``
   * - ``crz_rdc8``
     - misc
     - ``u_gain_loop``
     - 1,501
     - +1,723
     - ``u_loop_acq/est.sector_bank/Q`` to ``u_gain_loop/difference[13]/D``
   * - ``crz_rdc8``
     - misc
     - ``u_gate``
     - 64
     - +1,591
     - ``rd_gate`` to ``u_gate.rd_level/D``
   * - ``crz_rdc8``
     - misc
     - ``u_loop_acq``
     - 6,087
     - +1,368
     - ``u_loop_acq/cordic[1][23]/Q`` to ``u_loop_acq/cordic[2][27]/D``
   * - ``crz_rdc8``
     - misc
     - ``u_loop_error``
     - 18,461
     - +1,518
     - ``u_loop_acq/dec_index_reg[2]/Q`` to ``u_loop_error/gain_shift_pipe[0][0]/D``
   * - ``crz_rdc8``
     - misc
     - ``u_read_output``
     - 24,740
     - +1,224
     - ``u_read_output/u_decode_first/stage_state[2]/Q`` to ``u_read_output/u_crc/remainder_q[22]/D``
   * - ``crz_rdc8``
     - misc
     - ``u_status_merge``
     - 66
     - +1,387
     - ``m_axis_st_tready`` to ``u_status_merge.out.status[0]/D``
   * - ``crz_rdc8``
     - misc
     - ``u_timing_loop``
     - 9,651
     - +1,055
     - ``u_gate.rd.gate/Q`` to ``u_timing_loop/applied[20]/D``
   * - ``crz_rdc8``
     - misc
     - ``u_write_path``
     - 130,213
     - +698
     - ``s_axis_wr_tvalid`` to ``u_write_path/u_crc/remainder_q[24]/D``
   * - ``crz_rdc8``
     - decoder
     - ``u_decoder``
     - 627,527
     - +991
     - ``u_decoder/issue_count[7]/Q`` to ``u_decoder/u_app/g_buffer[0].g_bank[0].g_slice[8].u_bank/g_macro.g_row[0].g_col[0].g_64x28.u_macro/addr_in[0]``
   * - ``crz_rdc8``
     - datapath
     - ``u_equalizer``
     - 191,165
     - +1,215
     - ``u_frontend.out_bits[0]/Q`` to ``u_equalizer/product[0][895]/D``
   * - ``crz_rdc8``
     - datapath
     - ``u_fdts``
     - 48,417
     - +1,004
     - ``u_equalizer/eq.tag[7]/Q`` to ``u_fdts/u_const/square[0][8]/D``
   * - ``crz_rdc8``
     - manager
     - ``u_sector_manager``
     - 322,127
     - +78
     - ``u_sector_manager/u_live_write/c_slot[0]/Q`` to ``u_sector_manager/u_llr/g_slot[2].u_parity/g_macro.g_row[0].g_col[0].g_64x28.u_macro/we_in``
   * - ``crz_rdc4``
     - misc
     - ``top``
     - 4,919
     - +1,264
     - ``u_read_output/u_fifo/read_ptr[0]/Q`` to ``m_axis_rd_tdata[8]``
   * - ``crz_rdc4``
     - misc
     - ``u_control``
     - 18,219
     - +946
     - ``paddr[0]`` to ``u_control/u_zones.u_table/g_macro.g_row[0].g_col[0].g_256x32.u_macro/addr_in[0]``
   * - ``crz_rdc4``
     - misc
     - ``u_format``
     - 45,686
     - +978
     - ``u_format/s4_base[1]/Q`` to ``u_format/request_ctx[100]/D``
   * - ``crz_rdc4``
     - misc
     - ``u_frontend``
     - 17,743
     - +1,105
     - ``u_frontend/u_defect/sample_r[0][1]/Q`` to ``u_frontend/u_defect/ta_hits[0][2]/D``
   * - ``crz_rdc4``
     - misc
     - ``u_gain_loop``
     - 1,422
     - +1,747
     - ``u_gain_loop/accumulator[14]/Q`` to ``u_gain_loop/accumulator[10]/D``
   * - ``crz_rdc4``
     - misc
     - ``u_gate``
     - 64
     - +1,591
     - ``rd_gate`` to ``u_gate.rd_level/D``
   * - ``crz_rdc4``
     - misc
     - ``u_loop_acq``
     - 5,961
     - +1,382
     - ``u_loop_acq/cordic[0][31]/Q`` to ``u_loop_acq/cordic[1][27]/D``
   * - ``crz_rdc4``
     - misc
     - ``u_loop_error``
     - 9,475
     - +1,475
     - ``u_loop_acq/dec_index_reg[0]/Q`` to ``u_loop_error/gain_shift_pipe[0][0]/D``
   * - ``crz_rdc4``
     - misc
     - ``u_read_output``
     - 24,819
     - +1,224
     - ``u_read_output/u_decode_first/stage_state[2]/Q`` to ``u_read_output/u_crc/remainder_q[22]/D``
   * - ``crz_rdc4``
     - misc
     - ``u_status_merge``
     - 66
     - +1,344
     - ``m_axis_st_tready`` to ``u_status_merge.out.status[0]/D``
   * - ``crz_rdc4``
     - misc
     - ``u_timing_loop``
     - 7,174
     - +1,121
     - ``u_gate.rd.gate/Q`` to ``u_timing_loop/applied[22]/D``
   * - ``crz_rdc4``
     - misc
     - ``u_write_path``
     - 130,487
     - +662
     - ``s_axis_wr_tvalid`` to ``u_write_path/u_crc/remainder_q[26]/D``
   * - ``crz_rdc4``
     - decoder
     - ``u_decoder``
     - 626,734
     - +1,017
     - ``u_decoder/u_jobs/_3168_/Q`` to ``u_decoder/u_app/g_buffer[0].g_bank[0].g_slice[8].u_bank/g_macro.g_row[0].g_col[0].g_64x28.u_macro/addr_in[0]``
   * - ``crz_rdc4``
     - datapath
     - ``u_equalizer``
     - 99,480
     - +1,281
     - ``u_frontend.out_bits[0]/Q`` to ``u_equalizer/product[0][589]/D``
   * - ``crz_rdc4``
     - datapath
     - ``u_fdts``
     - 27,218
     - +1,060
     - ``u_equalizer/eq.tag[7]/Q`` to ``u_fdts/u_const/square[0][8]/D``
   * - ``crz_rdc4``
     - manager
     - ``u_sector_manager``
     - 283,059
     - +78
     - ``u_sector_manager/u_live_write/c_slot[0]/Q`` to ``u_sector_manager/u_llr/g_slot[2].u_parity/g_macro.g_row[0].g_col[0].g_64x28.u_macro/we_in``


Every unit of both builds meets 425 MHz at the slow corner before placement. The least slack of
the ``misc`` group (+698 ps in ``crz_rdc8``, +662 ps in ``crz_rdc4``) is on the CRC of the write path
behind the ``s_axis_wr_tvalid`` port budget. The worst equalizer path starts at the stub register
that stands in for the front end, so the front end's own output logic is not part of it.

The ``decoder`` group failed by 1,516 ps and then, after the issue look-ahead, by 2,702 ps, on the
address pins of the check-state RAM and the APP banks. Each of those nets drove 74 to 91 macro
pins with no buffer before placement. The check-state RAM and every APP bank are now split into
slices of eight to ten macros, and each slice has its own registered copy of its addresses and
controls, loaded one clock ahead from the next-state values, so no clock count changed. The worst
path now runs from the issue logic through the issue decision to the port choice of one APP
slice, with +991 ps in ``crz_rdc8`` and +1,017 ps in ``crz_rdc4``. Each decoder run took about an
hour and peaked at 2.8 GB in Yosys.

The ``manager`` group failed by 515 ps in ``crz_rdc8`` and by 420 ps in ``crz_rdc4`` through the
earliest-deadline pick, the cap multiply and the margin compare in one clock. The slot table now
registers the stop-time order of every pair of LLR slots, the clocks left before each stop time
and each slot's first-pass need one clock ahead, from the next stop times and contexts, so the
pick only selects registered bits and ``first_ext`` compares two registers. With that cut alone
``crz_rdc8`` still failed by 201 ps, from the state of the erase engine through the strobe decode
and the column compare into an address pin of the parity macros of an LLR slot, so the erase
engine also registers its strobes and one macro select per LLR slot a clock ahead. No decision
moves by a clock (sector manager page). Both builds now pass with +78 ps, the worst path ending at
the write enable of a parity macro.

The rows come from these runs, each with ``NUM_CORES=2`` and a memory cap of 5 to 6 GB: ``misc`` of
both builds on the present tree, ``decoder`` of ``crz_rdc8`` before the read status drop was added to
the manager (no decoder change since), ``decoder`` of ``crz_rdc4`` on the tree with that drop,
``manager`` of ``crz_rdc8`` on the present tree, and ``manager`` of ``crz_rdc4`` with both cuts but
before the slot table interface and the read status drop. The
``datapath`` rows were measured before the loop error moved into ``u_loop_error``, and the equalizer
and FDTS RTL has not changed since. The runs peaked at 0.6 GB (``crz_rdc4`` ``datapath``) to 2.8 GB
(``decoder``) in Yosys.

Soft detector
~~~~~~~~~~~~~

Each soft detector holds six engines, and every engine of an instance is the same
``crz_sd_engine`` with the same parameters (``LANES`` and ``SHARED`` of the instance). The engine
number is used only by the routing logic in ``crz_soft_detector``. The slang front end still makes
a module of each copy, and mapping them one by one had not finished after 60 minutes. The ``live``
and ``replay`` groups therefore stub every engine below a kept unit as well (``GROUP_live_PARTS`` in
``syn/Makefile``, read by ``syn/unit_stub.tcl``), and ``synth-units`` first synthesizes one engine of
the build on its own in ``syn/wrappers/crz_sd_engine_syn.sv`` (``make -C syn synth-engine
BLOCK=crz_rdc8``, with ``LANES 8 SHARED 0``, or ``BLOCK=crz_rdc4`` with ``LANES 4 SHARED 1``). The
wrapper registers every port of the engine, as a stub does, so each path of the engine is timed
from a flop to a flop over the full period. Nothing is reduced: the engine keeps its full widths,
and the detector keeps its six engines as stubs. The rows named ``engine`` come from this run.
``u_bmu``, ``u_acs`` and ``u_sova`` are the engine's own submodules, and ``top`` holds the rest of the
engine (window stores, sample read and LLR stores) with the wrapper registers. The detector
rows (``u_live_detector``, ``u_replay_detector``, ``u_detector``) hold the dispatch, routing and reorder
logic and the six engine stubs.

Every output of an engine is a register except the LLR read (``rd_llr``), so two kinds of path
cross the cut and are timed only in two pieces. The first runs from the dispatch through the
routing compare into an engine's store write, store state and window start. The second runs from
the reorder row pointer through an engine's LLR read multiplexer into the reorder output
register. The detector run times each up to the stub register, and the engine run times each
from the wrapper register.

.. list-table::
   :header-rows: 1

   * - Build
     - Group
     - Unit
     - Cells
     - WC setup slack (ps)
     - Worst path
   * - ``crz_rdc8``
     - engine
     - ``top``
     - 39,768
     - +1,509
     - ``half_end[0]/Q`` to the port ``half_end[0]`` (wrapper)
   * - ``crz_rdc8``
     - engine
     - ``u_bmu``
     - 174,637
     - +1,411
     - ``u_bmu/weight5[6]/Q`` to ``u_bmu/weighted6[41]/D``
   * - ``crz_rdc8``
     - engine
     - ``u_acs``
     - 29,304
     - +1,295
     - ``u_bmu/out_tag[28]/Q`` to ``u_acs/pm[129]/D``
   * - ``crz_rdc8``
     - engine
     - ``u_sova``
     - 103,044
     - +1,009
     - ``u_acs/pm[7]/Q`` to ``u_sova/group_rel9[1][10]/D``
   * - ``crz_rdc8``
     - live
     - ``u_live_detector``
     - 3,636
     - +1,650
     - ``u_reorder/rd_engine[0]/Q`` to the stub of ``g_engine[0].u_engine``
   * - ``crz_rdc8``
     - replay
     - ``u_replay_detector``
     - 3,964
     - +1,631
     - ``u_dispatch.offset[0]/Q`` to the stub of ``g_engine[4].u_engine``
   * - ``crz_rdc4``
     - engine
     - ``top``
     - 38,976
     - +1,509
     - ``half_end[0]/Q`` to the port ``half_end[0]`` (wrapper)
   * - ``crz_rdc4``
     - engine
     - ``u_bmu``
     - 174,491
     - +1,418
     - ``u_bmu/weight5[39]/Q`` to ``u_bmu/weighted6[1193]/D``
   * - ``crz_rdc4``
     - engine
     - ``u_acs``
     - 27,826
     - +1,299
     - ``u_bmu/out_tag[28]/Q`` to ``u_acs/pm[65]/D``
   * - ``crz_rdc4``
     - engine
     - ``u_sova``
     - 103,797
     - +988
     - ``u_acs/pm[4]/Q`` to ``u_sova/group_rel9[3][10]/D``
   * - ``crz_rdc4``
     - live
     - ``u_detector``
     - 4,422
     - +1,666
     - ``u_dispatch.window[1]/Q`` to the stub of ``g_engine[0].u_engine``


The rows were measured by the two steps that ``synth-units`` runs for these groups, one at a
time: ``make -C syn synth-engine BLOCK=crz_rdc8`` (or ``crz_rdc4``) and ``make -C syn synth-group
BLOCK=crz_rdc8 GROUP=live`` (``GROUP=replay``, and ``GROUP=live`` for ``crz_rdc4``), with
``SYNTH_MEMORY_CAP=9000000`` and ``NUM_CORES=2``.

Every part of the soft detector meets 425 MHz at the slow corner before placement in both
builds. The least slack is in the reliability unit (+988 ps in ``crz_rdc4``, +1,009 ps in
``crz_rdc8``), on the path from the path metrics through the subtractions and the three compares
that find the best state of each group. The worst path into the add-compare-select metrics starts
at the window start flag of the branch metric unit and keeps +1,295 ps. The worst ``top`` path ends
at a wrapper output port, so every path that ends in the engine's own logic outside its
submodules has at least +1,509 ps. One engine with its wrapper is about 346,000 cells, so the six
engines of an instance are about 2.1 million cells, and ``crz_rdc8`` holds two instances. The engine runs took 20 and 30 minutes
on the shared machine and peaked at 2.9 GB in Yosys. The detector runs peaked at 0.2 GB.

Loops after the retiming
------------------------

The rows of ``u_loop_acq``, ``u_timing_loop``, ``u_gain_loop`` and ``u_loop_error`` above, and
those of ``u_write_path`` and ``u_equalizer``, predate the continuous-fit acquisition, the write
path encoder on a row RAM and the LMS projection. The loops were synthesized again on their own
with ``make -C syn synth-units BLOCK=crz_rdc8 GROUPS=loops`` (and ``BLOCK=crz_rdc4``), after the
fit was retimed with look-ahead registers. Before the retiming the 8-lane run gave -607 ps in
``u_loop_acq`` (75,982 cells, from the stage-D product into the frequency fit) and -575 ps in
``u_timing_loop`` (from the fit target into the applied phase). The rows below are from the
present loops, with the rail extension of the acquisition tap, the 4-lane ``GAIN_SPAN`` of 25, the
energy balance of the coarse window on each clock and on the groups of its first clock, the
doubled timing error over sparse data and the coarse gain value read without the first group.
Each run took about 11 minutes at 1.9 GB peak in Yosys. Against the run before the last two
changes, ``u_loop_acq`` moved from +417 to +395 ps at 8 lanes and from +362 to +410 ps at 4 lanes,
and ``u_loop_error`` grew by about 100 and 190 cells, and no path through the new logic limits
either unit.

The gain loop row counts only its 43 registers. The flow keeps a unit as a module of its own only
above ``SYNTH_MINIMUM_KEEP_SIZE`` (2,000 cells), and in this group the gain loop falls below it,
so its logic is flattened into ``crz_core`` and its gates, which lose their unit name in
technology mapping, are counted in the row of the core (4,520 and 4,635 cells). The
1,484 cells of the table above were counted in an earlier run of the ``misc`` group, on a gain
loop that still formed its own error (its worst path ends in a register ``difference`` that the
present unit does not have). Neither figure is the size of the present gain loop.

.. list-table::
   :header-rows: 1

   * - Build
     - Unit
     - Cells
     - WC setup slack (ps)
     - Worst path
   * - ``crz_rdc8``
     - ``u_loop_acq``
     - 119,740
     - +395
     - ``u_loop_acq/sum_k[3]`` to ``u_loop_acq/frequency_fit[21]``
   * - ``crz_rdc8``
     - ``u_timing_loop``
     - 3,506
     - +526
     - ``u_gate.out_bits[56]`` to ``u_timing_loop/applied[15]``
   * - ``crz_rdc8``
     - ``u_gain_loop``
     - 43 (registers only)
     - +431
     - ``u_loop_acq/gain_count[0]`` to ``u_gain_loop.accumulator[19]``
   * - ``crz_rdc8``
     - ``u_loop_error``
     - 18,862
     - +1,421
     - ``u_loop_acq/dec_index_reg[0]`` to ``u_loop_error/ki_pipe[0][1]``
   * - ``crz_rdc4``
     - ``u_loop_acq``
     - 117,367
     - +410
     - ``u_loop_acq/window_e[8]`` to ``u_loop_acq/landing_prior[15]``
   * - ``crz_rdc4``
     - ``u_timing_loop``
     - 3,395
     - +462
     - ``u_format.out_bits[707]`` to ``u_timing_loop/applied[21]``
   * - ``crz_rdc4``
     - ``u_gain_loop``
     - 43 (registers only)
     - +444
     - ``u_loop_acq/gain_count[1]`` to ``u_gain_loop.accumulator[19]``
   * - ``crz_rdc4``
     - ``u_loop_error``
     - 9,760
     - +1,450
     - ``u_loop_acq/dec_index_reg[2]`` to ``u_loop_error/ki_pipe[0][1]``

The datapath group of ``crz_rdc8`` was synthesized again after the LMS projection
(``make -C syn synth-units BLOCK=crz_rdc8 GROUPS=datapath``). ``u_equalizer`` has 229,123 cells
(27,885 um2) and +710 ps of slack, on a path inside the projection (``u_lms/free_amp_s2`` to
``u_lms/norm_s3``), and ``u_fdts`` has 48,560 cells and +1,004 ps. The 4-lane datapath group was
not run again.

Area by unit
------------

The unit synthesis also gives the size of every unit. For each unit, ``syn/report.tcl`` counts the
standard cells and adds up their area, and it counts the macros and their area apart. Areas are
the cell and macro outlines of the LEF views in um^2, without the 2 um macro halo. The slack is
the worst setup slack at the slow corner (WC) before placement, read as in the synthesis by unit
above. Each stubbed engine of a soft detector is left out of its detector's row and counted in
the report (``parts``). One engine is synthesized on its own, and its rows (``engine``) count once for
each of the six engines of a detector. The row ``top`` holds the logic of ``crz_core`` outside the
units. It is taken from the ``misc`` group only, so that it is counted once.

You get the table of a build with ``make -C syn synth-units BLOCK=crz_rdc4`` (or ``crz_rdc8``) and
``SYNTH_MEMORY_CAP=9000000``. The rows below come from that target, run one group at a time with
``GROUPS`` and ``NUM_CORES=2`` on the present tree, each group run waiting for free memory through
``UNIT_RUN``. A group that runs out of memory under the cap is listed as such in the table of the
target, never with zero cells.

.. list-table::
   :header-rows: 1

   * - Build
     - Group
     - Unit
     - Cells
     - Cell area (um^2)
     - Macros
     - Macro area (um^2)
     - WC setup slack (ps)
   * - ``crz_rdc8``
     - misc
     - ``top``
     - 3,007
     - 463
     - 0
     - 0
     - +1,264
   * - ``crz_rdc8``
     - misc
     - ``u_control``
     - 18,115
     - 2,796
     - 4
     - 1,404
     - +1,026
   * - ``crz_rdc8``
     - misc
     - ``u_format``
     - 55,420
     - 7,483
     - 0
     - 0
     - +873
   * - ``crz_rdc8``
     - misc
     - ``u_frontend``
     - 29,000
     - 3,396
     - 0
     - 0
     - +1,260
   * - ``crz_rdc8``
     - misc
     - ``u_gain_loop``
     - 1,484
     - 165
     - 0
     - 0
     - +1,728
   * - ``crz_rdc8``
     - misc
     - ``u_gate``
     - 64
     - 23
     - 0
     - 0
     - +1,591
   * - ``crz_rdc8``
     - misc
     - ``u_loop_acq``
     - 6,083
     - 754
     - 0
     - 0
     - +1,376
   * - ``crz_rdc8``
     - misc
     - ``u_loop_error``
     - 18,499
     - 2,151
     - 0
     - 0
     - +1,522
   * - ``crz_rdc8``
     - misc
     - ``u_read_output``
     - 24,714
     - 3,220
     - 2
     - 5,586
     - +1,216
   * - ``crz_rdc8``
     - misc
     - ``u_status_merge``
     - 66
     - 24
     - 0
     - 0
     - +1,387
   * - ``crz_rdc8``
     - misc
     - ``u_timing_loop``
     - 9,687
     - 1,124
     - 0
     - 0
     - +1,082
   * - ``crz_rdc8``
     - misc
     - ``u_write_path``
     - 34,519
     - 4,182
     - 14
     - 3,613
     - +598
   * - ``crz_rdc8``
     - datapath
     - ``u_equalizer``
     - 189,352
     - 21,294
     - 0
     - 0
     - +1,241
   * - ``crz_rdc8``
     - datapath
     - ``u_fdts``
     - 49,023
     - 5,366
     - 0
     - 0
     - +1,004
   * - ``crz_rdc8``
     - manager
     - ``u_sector_manager``
     - 321,908
     - 36,734
     - 219
     - 179,561
     - +78
   * - ``crz_rdc8``
     - decoder
     - ``u_decoder``
     - 625,876
     - 73,766
     - 734
     - 74,080
     - +1,016
   * - ``crz_rdc8``
     - engine
     - ``top``
     - 39,768
     - 5,954
     - 0
     - 0
     - +1,509
   * - ``crz_rdc8``
     - engine
     - ``u_acs``
     - 29,304
     - 3,310
     - 0
     - 0
     - +1,295
   * - ``crz_rdc8``
     - engine
     - ``u_bmu``
     - 174,637
     - 20,051
     - 0
     - 0
     - +1,410
   * - ``crz_rdc8``
     - engine
     - ``u_sova``
     - 103,044
     - 11,127
     - 0
     - 0
     - +1,009
   * - ``crz_rdc8``
     - live
     - ``u_live_detector`` (6 engine stubs left out)
     - 3,481
     - 467
     - 0
     - 0
     - +1,650
   * - ``crz_rdc8``
     - replay
     - ``u_replay_detector`` (6 engine stubs left out)
     - 3,790
     - 501
     - 0
     - 0
     - +1,631
   * - ``crz_rdc4``
     - misc
     - ``top``
     - 4,919
     - 748
     - 0
     - 0
     - +1,264
   * - ``crz_rdc4``
     - misc
     - ``u_control``
     - 18,155
     - 2,793
     - 4
     - 1,404
     - +967
   * - ``crz_rdc4``
     - misc
     - ``u_format``
     - 45,315
     - 6,224
     - 0
     - 0
     - +960
   * - ``crz_rdc4``
     - misc
     - ``u_frontend``
     - 17,360
     - 2,140
     - 0
     - 0
     - +1,141
   * - ``crz_rdc4``
     - misc
     - ``u_gain_loop``
     - 1,507
     - 168
     - 0
     - 0
     - +1,736
   * - ``crz_rdc4``
     - misc
     - ``u_gate``
     - 64
     - 23
     - 0
     - 0
     - +1,591
   * - ``crz_rdc4``
     - misc
     - ``u_loop_acq``
     - 5,961
     - 760
     - 0
     - 0
     - +1,382
   * - ``crz_rdc4``
     - misc
     - ``u_loop_error``
     - 9,557
     - 1,122
     - 0
     - 0
     - +1,475
   * - ``crz_rdc4``
     - misc
     - ``u_read_output``
     - 24,709
     - 3,213
     - 2
     - 5,586
     - +1,216
   * - ``crz_rdc4``
     - misc
     - ``u_status_merge``
     - 66
     - 24
     - 0
     - 0
     - +1,344
   * - ``crz_rdc4``
     - misc
     - ``u_timing_loop``
     - 7,245
     - 900
     - 0
     - 0
     - +1,129
   * - ``crz_rdc4``
     - misc
     - ``u_write_path``
     - 34,440
     - 4,173
     - 14
     - 3,613
     - +667
   * - ``crz_rdc4``
     - datapath
     - ``u_equalizer``
     - 96,889
     - 10,988
     - 0
     - 0
     - +1,267
   * - ``crz_rdc4``
     - datapath
     - ``u_fdts``
     - 27,370
     - 3,093
     - 0
     - 0
     - +1,060
   * - ``crz_rdc4``
     - manager
     - ``u_sector_manager``
     - 280,474
     - 33,017
     - 215
     - 166,013
     - +78
   * - ``crz_rdc4``
     - decoder
     - ``u_decoder``
     - 626,925
     - 73,914
     - 734
     - 74,080
     - +964
   * - ``crz_rdc4``
     - engine
     - ``top``
     - 38,976
     - 5,863
     - 0
     - 0
     - +1,509
   * - ``crz_rdc4``
     - engine
     - ``u_acs``
     - 27,826
     - 3,095
     - 0
     - 0
     - +1,299
   * - ``crz_rdc4``
     - engine
     - ``u_bmu``
     - 174,491
     - 20,043
     - 0
     - 0
     - +1,418
   * - ``crz_rdc4``
     - engine
     - ``u_sova``
     - 103,797
     - 11,127
     - 0
     - 0
     - +988
   * - ``crz_rdc4``
     - live
     - ``u_detector`` (6 engine stubs left out)
     - 4,298
     - 626
     - 0
     - 0
     - +1,666


In ``crz_rdc8`` one engine with its wrapper registers is 346,753 cells and 40,441 um^2, so the six
engines of a detector are 2.08 million cells and 242,646 um^2. In ``crz_rdc4`` one engine with its
wrapper registers is 345,090 cells and 40,128 um^2, so the six engines of a detector are 2.07
million cells and 240,769 um^2.

The ``decoder`` rows come from ``make -C syn synth-units BLOCK=crz_rdc8 GROUPS=decoder`` (and
``BLOCK=crz_rdc4``) with ``SYNTH_MEMORY_CAP=9000000``, run one after the other on the present tree.
The runs took 30 and 21 minutes, and Yosys peaked at 2.8 GB in each. The worst path of both ends
at the address pin of an APP buffer macro, from ``u_decoder/wb_released[4]`` at 8 lanes and from a
flop of ``u_decoder/u_jobs`` at 4 lanes.

The report step of the ``live`` group of ``crz_rdc4`` failed on a quoting error in ``syn/report.tcl``
and was run again on the same synthesis after the fix.

Write path
~~~~~~~~~~

The write path was 129,766 cells and 16,508 um^2 of standard cells in ``crz_rdc8``, about five
times the read output. The rows below were measured on a group of only ``u_write_path`` (``make -C
syn synth-group BLOCK=crz_rdc8 GROUP=write GROUP_write=u_write_path SYNTH_MEMORY_CAP=9000000``),
with the cells of each module from the Yosys statistics of the same run. Two parts held most of
it. The LDPC encoder kept the 15 syndrome rows of 256 bits in flops and added the three rotated
circulants of a block column to them in one clock, through three 256-bit rotators. The two parity
RAMs of 15 words of 256 bits were built from flops, because each is under the 4,096-bit limit of
the RAM wrapper.

A block column completes at most once every 7 clocks, so the encoder now adds one circulant per
clock, by reading the syndrome row, adding the rotated block and writing the row back. The
syndrome rows of the slot being encoded live in a row RAM of 32 words of 256 bits, 16 per slot,
and the solved parity blocks are written over them, so the row RAM also replaces both parity RAMs.
It maps to six ``fakeregfile_32x46`` macros. The 1,025th code pair of each slot moved into a
register, so that each code RAM takes four ``fakeram7_256x34`` macros instead of five. A sector now
takes 1,061 clocks to encode (``dv/unit/write_encode_time``), one more than before.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells before
     - Cells after
   * - ``crz_write_encoder``, without the modulation encoders
     - 71,002
     - 18,691
   * - ``crz_mod_encoder``, two instances
     - 6,824
     - 6,838
   * - Parity RAMs, two ``crz_ram_sp`` of 15 x 256 bits in flops
     - 42,424
     - none
   * - Row RAM, ``crz_ram_1r1w`` of 32 x 256 bits
     - none
     - 8 and 6 macros
   * - Code RAMs, two ``crz_ram_sp``
     - 732 and 10 macros
     - 694 and 8 macros
   * - ``crz_write_serializer``
     - 5,437
     - 5,533
   * - ``crz_crc32``
     - 817
     - 817
   * - ``crz_write_path``, own logic
     - 2,540
     - 2,298
   * - Write path in total
     - 129,766
     - 34,865
   * - Standard-cell area (um^2)
     - 16,508
     - 4,213
   * - Macro area (um^2)
     - 3,751
     - 3,613
   * - WC setup slack (ps)
     - +698
     - +598


The worst path of the write path is the same before and after, from the ``s_axis_wr_tvalid`` port
through the CRC. The write-path unit tests (``dv/unit/write_path``, ``write_path_4``, ``write_crc``,
``write_encode_time``, ``mod_exhaustive``) and the top-level tests ``dv/top/wr_*`` and ``dv/top/e2e_*``
pass bit for bit against the C model, and the write path's checker holds in all of them.

Acquisition sweep
-----------------

``make acq`` reads one sector of each build at 23 dB for every combination of frequency offset
(-1000, -500, 0, +500 and +1000 ppm), gain error (-6, 0 and +6 dB) and initial phase (0, +0.25
and -0.45 T from the bit centre), with the loops of :doc:`units/loops` closed, and ends with the
table below. A point is locked when the last 8 preamble samples lie within 0.125 T of a bit centre
and the applied gain error is within 1 dB. The jitter is the RMS of the sampling offset over the
data field with its mean removed. ``make test`` runs four corners of each build
(``dv/top/rd_acq_corners_8``, ``rd_acq_corners_4``). The figures are those of the present loops
(continuous-fit acquisition with rail samples extended, the coarse window balanced on each
group, the 4-lane gain load in a1 + 25, the coarse gain value read without the first group and
the timing error doubled over sparse data), seed 1. Both builds were run at the same time with
``make acq ACQ_ARGS="--builds 8 --reuse"`` and ``--builds 4 --reuse``, on the binaries that the
read tests had just built, and took about 20 minutes on a loaded machine.

.. list-table::
   :header-rows: 1

   * - Lanes
     - Offset (ppm)
     - Gain error (dB)
     - Points locked
     - Sectors good
     - Jitter (% T RMS)
     - Slipped
   * - 8
     - -1000
     - -6
     - 3 of 3
     - 3 of 3
     - 1.23 to 1.54
     - 0
   * - 8
     - -1000
     - +0
     - 3 of 3
     - 3 of 3
     - 1.11 to 1.33
     - 0
   * - 8
     - -1000
     - +6
     - 3 of 3
     - 3 of 3
     - 1.07 to 1.59
     - 0
   * - 8
     - -500
     - -6
     - 3 of 3
     - 3 of 3
     - 1.08 to 1.67
     - 0
   * - 8
     - -500
     - +0
     - 3 of 3
     - 3 of 3
     - 1.16 to 1.23
     - 0
   * - 8
     - -500
     - +6
     - 3 of 3
     - 3 of 3
     - 1.11 to 1.29
     - 0
   * - 8
     - +0
     - -6
     - 3 of 3
     - 3 of 3
     - 1.10 to 1.24
     - 0
   * - 8
     - +0
     - +0
     - 3 of 3
     - 3 of 3
     - 1.12 to 1.35
     - 0
   * - 8
     - +0
     - +6
     - 3 of 3
     - 3 of 3
     - 1.12 to 1.27
     - 0
   * - 8
     - +500
     - -6
     - 3 of 3
     - 3 of 3
     - 1.27 to 1.91
     - 0
   * - 8
     - +500
     - +0
     - 3 of 3
     - 3 of 3
     - 1.01 to 1.20
     - 0
   * - 8
     - +500
     - +6
     - 3 of 3
     - 3 of 3
     - 1.30 to 1.95
     - 0
   * - 8
     - +1000
     - -6
     - 3 of 3
     - 3 of 3
     - 1.16 to 2.06
     - 0
   * - 8
     - +1000
     - +0
     - 3 of 3
     - 3 of 3
     - 1.07 to 1.85
     - 0
   * - 8
     - +1000
     - +6
     - 3 of 3
     - 3 of 3
     - 1.10 to 1.28
     - 0
   * - 4
     - -1000
     - -6
     - 3 of 3
     - 3 of 3
     - 0.97 to 1.14
     - 0
   * - 4
     - -1000
     - +0
     - 3 of 3
     - 3 of 3
     - 0.97 to 1.08
     - 0
   * - 4
     - -1000
     - +6
     - 3 of 3
     - 3 of 3
     - 1.05 to 1.08
     - 0
   * - 4
     - -500
     - -6
     - 3 of 3
     - 3 of 3
     - 0.97 to 1.15
     - 0
   * - 4
     - -500
     - +0
     - 3 of 3
     - 3 of 3
     - 0.95 to 1.06
     - 0
   * - 4
     - -500
     - +6
     - 3 of 3
     - 3 of 3
     - 0.89 to 0.99
     - 0
   * - 4
     - +0
     - -6
     - 3 of 3
     - 3 of 3
     - 0.91 to 1.20
     - 0
   * - 4
     - +0
     - +0
     - 3 of 3
     - 3 of 3
     - 0.99 to 1.32
     - 0
   * - 4
     - +0
     - +6
     - 3 of 3
     - 3 of 3
     - 0.98 to 1.04
     - 0
   * - 4
     - +500
     - -6
     - 3 of 3
     - 3 of 3
     - 0.93 to 1.09
     - 0
   * - 4
     - +500
     - +0
     - 3 of 3
     - 3 of 3
     - 0.96 to 1.11
     - 0
   * - 4
     - +500
     - +6
     - 3 of 3
     - 3 of 3
     - 0.97 to 1.02
     - 0
   * - 4
     - +1000
     - -6
     - 3 of 3
     - 3 of 3
     - 1.00 to 1.48
     - 0
   * - 4
     - +1000
     - +0
     - 3 of 3
     - 3 of 3
     - 1.00 to 1.11
     - 0
   * - 4
     - +1000
     - +6
     - 3 of 3
     - 3 of 3
     - 0.97 to 1.27
     - 0

Every point of both builds locks, every sector decodes and none slips. The jitter lies between
1.01 and 2.06 % T RMS at 8 lanes and between 0.89 and 1.48 % at 4 lanes, and the gain error at
the lock samples between -0.5 and +0.8 dB at 8 lanes and between -0.4 and +0.7 dB at 4 lanes.
The 8-lane point that missed before (+500 ppm, -6 dB, initial phase 0) follows the point at 0 ppm
and +6 dB, so it is read 12 dB low at the code it inherits. With the coarse gain value read
without the first group it ends the preamble 0.4 dB off, against 1.1 dB before. The five 8-lane
sectors read 12 dB low (-6 dB, initial phase 0) end it 0.0 to 0.8 dB off, against -0.6 to +1.1 dB
before.

``make acq_model`` runs the same points on the C read model alone, closed on the channel model
(``dv/model/read_acq_sweep.c``), in about 20 seconds. Its noise draw differs from the testbench,
so its counts can differ by a point. The table gives the run on the present loops (rail
extension, 4-lane ``GAIN_SPAN`` of 25, the balance of the coarse window taken on each clock
and on each group of its first clock, the timing error doubled while few lanes carry a level,
and the coarse gain value read without the first group of the window), seed 1, against the
acquisition target. The phase and
gain errors are the largest over the 8 lock samples of each point, and the drift is the largest
of any later sample from the last preamble sample.

.. list-table::
   :header-rows: 1

   * - Figure (``make acq_model``, seed 1)
     - 8 lanes
     - 4 lanes
     - Target
   * - Points locked
     - 45 of 45
     - 45 of 45
     - 45 of 45
   * - Largest phase error at the lock samples
     - 0.099 T
     - 0.081 T
     - 0.125 T
   * - Largest gain error at the lock samples, locked points
     - 0.9 dB
     - 0.5 dB
     - 1 dB
   * - Sectors good
     - 45 of 45
     - 45 of 45
     - 45 of 45
   * - Slipped, largest drift
     - 0, 0.160 T
     - 0, 0.138 T
     - 0, 0.5 T
   * - Jitter over the data field
     - 0.99 to 1.71 % T RMS
     - 0.92 to 1.64 % T RMS
     - under 3 %

Every point meets the target. The doubled timing error alone leaves every point as it was,
because the sweep reads random data. The coarse gain value raises the 8-lane gain loads by
about 3 codes and the 4-lane loads by a fraction of a code, so the figures of both builds change.
Before that change the 8-lane point at 0 ppm, 0 dB and initial phase +0.25 T ended the preamble
with a phase error of 0.125 T, at the limit, and it now ends with 0.070 T. With the groups tested
in every clock
of the window, the sweep missed one 8-lane point, a -6 dB sector read after a +6 dB one
(-500 ppm, initial phase 0) and so 12 dB low at the code it inherits. A group of 4 energy units
after the first clock of its first preamble window, against a window sum of 54, kept the
coarse window out for 3 clocks, and the new gain code reached ``adc`` after the preamble (gain 11.5 dB
low at the lock samples). That window is now taken as the coarse window, and the point locks
with 0.3 dB. It is the only point of the sweep whose coarse window holds a weak group after its
first clock, and the later points differ only because the sectors they follow differ. On the
earlier loops the sweep locked 45 and 44 points, and the 4-lane miss was also a -6 dB sector
read after a +6 dB one (+1000 ppm, initial phase 0, gain 11.4 dB low).
``make acq_model ACQ_ARGS="--sweep corners"`` runs the four corners with the preamble starts of
``rd_acq_corners`` and locks all of them in both builds with the present loops, with 0.93 to
1.35 % T RMS of jitter and every sector good. On the loops before the balance on groups it
locked 1 of 4 at 8 lanes.
``ACQ_ARGS="--seed 2"`` draws other noise, and ``build/acq_model/read_acq_sweep 8 full 1 N``
traces point N clock by clock (N = 9 x offset index + 3 x gain index + phase index).

Gain steps between sectors
--------------------------

``make acq_steps`` measures on the C read model alone how a sector acquires when the sector
before it had another gain error, so that it starts with a gain code that is off by the step.
Each point reads the sector twice at the first gain error, which leaves the loops settled there,
and then once at the second, which is measured. The pairs are -6 dB followed by +6, +3 and 0 dB,
and +6 dB followed by -6, -3 and 0 dB, each at -1000, 0 and +1000 ppm, at 23 dB. A point is
judged as in ``make acq``. The target also counts the ADC samples on the rails (31 or -32) among
the first 32 preamble samples, which the coarse window reads when the preamble starts on a clock
edge.

The gate opens on the clock whose first sample lies nearest 4 clocks ahead of the preamble, so
the preamble can start on any sample from half a clock before to half a clock after that edge.
``make acq_steps`` slides the track by whole bits so that, for each pair and offset, the preamble
starts once on every one of these samples (28 to 35 at 8 lanes, 14 to 17 at 4 lanes), with the
initial phase cycling through 0, +0.25 and -0.45 T. That gives 24 points per pair at 8 lanes and
12 at 4 lanes. The phase moves the start by one sample at some points, and each point prints the
sample on which its preamble started. ``make acq_model`` does not control the start, and on seed
1 it places the preamble on samples 30 to 33 and 15 to 17 only.
You can trace the measured read of point N clock by clock with
``build/acq_model/read_acq_sweep 8 steps 1 N`` (N = 3 x LANES x pair index + LANES x offset
index + position index).

The table compares the earlier loops with the present ones, seed 1. Three changes lie between
them: rail samples are moved 6 steps out in the acquisition tap, the 4-lane gain load comes one
clock earlier, and the energy balance of the coarse window is taken on each group of its first
clock besides each clock. Both runs used the same sweep, the first built with the read model of
the earlier loops page. A test on every group of the window gave the same figures at every
point. The gain error of a point is the one of its 8 lock samples that lies furthest from 0, and
the clipped count is the mean over the points of the pair.

.. list-table::
   :header-rows: 1

   * - Lanes
     - Before (dB)
     - After (dB)
     - Clipped of 32, earlier and present loops
     - Gain error (dB), earlier loops, mean, min to max
     - Locked, earlier loops
     - Gain error (dB), present loops, mean, min to max
     - Locked, present loops
     - Sectors good, earlier and present loops
   * - 8
     - -6
     - +6
     - 13.3, 13.0
     - +1.8, +0.0 to +3.4
     - 5 of 24
     - +0.3, -0.2 to +0.7
     - 23 of 24
     - 24, 24
   * - 8
     - -6
     - +3
     - 3.1, 2.6
     - +0.5, -0.4 to +1.7
     - 19 of 24
     - +0.0, -0.6 to +0.6
     - 24 of 24
     - 24, 24
   * - 8
     - -6
     - 0
     - 0.0, 0.0
     - +0.6, -0.6 to +1.7
     - 17 of 24
     - +0.1, -0.6 to +0.5
     - 24 of 24
     - 23, 24
   * - 8
     - +6
     - -6
     - 0.0, 0.0
     - +0.4, -0.6 to +2.2
     - 19 of 24
     - +0.1, -1.0 to +1.5
     - 21 of 24
     - 24, 24
   * - 8
     - +6
     - -3
     - 0.0, 0.0
     - +0.6, -0.4 to +1.5
     - 18 of 24
     - +0.4, -0.5 to +1.0
     - 23 of 24
     - 24, 24
   * - 8
     - +6
     - 0
     - 0.0, 0.0
     - +0.4, -0.8 to +1.8
     - 19 of 24
     - +0.2, -0.5 to +1.1
     - 23 of 24
     - 24, 24
   * - 4
     - -6
     - +6
     - 13.5, 12.8
     - +7.9, +0.5 to +12.6
     - 1 of 12
     - +0.1, -0.3 to +0.6
     - 12 of 12
     - 12, 12
   * - 4
     - -6
     - +3
     - 3.2, 2.8
     - +4.0, -0.2 to +9.6
     - 7 of 12
     - -0.1, -0.8 to +0.5
     - 12 of 12
     - 12, 12
   * - 4
     - -6
     - 0
     - 0.1, 0.0
     - +2.8, -0.3 to +6.6
     - 7 of 12
     - +0.1, -0.2 to +0.5
     - 12 of 12
     - 12, 12
   * - 4
     - +6
     - -6
     - 0.0, 0.0
     - -1.9, -11.4 to +0.3
     - 10 of 12
     - +0.0, -0.6 to +0.6
     - 12 of 12
     - 12, 12
   * - 4
     - +6
     - -3
     - 0.0, 0.0
     - -3.6, -8.4 to +0.2
     - 7 of 12
     - +0.0, -0.4 to +0.5
     - 12 of 12
     - 12, 12
   * - 4
     - +6
     - 0
     - 0.0, 0.0
     - -0.8, -5.4 to +0.5
     - 10 of 12
     - +0.1, -0.4 to +0.9
     - 12 of 12
     - 12, 12

The 4-lane build locks all 72 points with the present loops, against 42 before. On the earlier
loops the 4-lane gain code reached ``adc`` one clock too late for the first lock samples
whenever the preamble started off the clock edge (7 of 18 points locked on sample 14 and 7 of
19 on sample 15), and those samples read the old code, off by the whole step.

The 8-lane build locks 138 of 144 points, against 97 before, and 137 meet every figure. On the
earlier loops every 8-lane miss but one was a gain more than 1 dB high with the phase locked,
and the misses followed the preamble start rather than the step (4 of 18 points locked on
sample 28 and 4 of 16 on sample 35). The balance test then took each clock as a whole and
passed a first clock that still held up to 4 samples of erased track, and the 8-lane gain load
is taken from the coarse window alone. With the rail extension and the 4-lane load alone, the
8-lane build locked 107 of 144.

The present 8-lane misses are these:

* Three points end the preamble with the phase 0.136 to 0.148 T off: +6 dB after -6 dB
  (-1000 ppm, 9 samples on the rails), -6 dB after +6 dB (0 ppm) and -3 dB after +6 dB
  (+1000 ppm). The coarse window of the second one ends in the usual clock.
* Three points land the gain 1.1 to 1.5 dB high with the preamble on samples 33 or 35, after a
  step down from +6 dB. Three of the 144 settling reads at an unchanged gain, all with the
  preamble on sample 35, miss by +1.1 to +1.4 dB as well.
* One point (-3 dB after +6 dB, +1000 ppm, preamble on sample 29) locks but gives 3.27 % T RMS
  of jitter, with a mean of -1.24 % and a drift of 0.232 T over the sector.

The phase locked at every point of the earlier loops. The jitter stays at or below 2.73 % T RMS
at 8 lanes on the earlier loops, and at or below 1.48 % at 4 lanes in both runs. Every sector
that failed reported ``SYNC_MISSED`` with both loops locked at the marks, which is the sync-mark
error event of :doc:`known_issues`: one of the measured 8-lane sectors on the earlier loops, and
three settling reads and no measured sector on the present ones.

With the timing error doubled while few lanes carry a level and the coarse gain value read
without the first group of the window, ``make acq_steps`` (seed 1) locks 136 of 144 points at
8 lanes and 72 of 72 at 4 lanes, with every sector good and no slip. The model just before these
two changes locked 141 of 144 at 8 lanes on the same seed. The doubling alone gives the same
figures at every point, because the sweep reads random data, so the difference comes from the
coarse gain value. Its 8-lane misses are these:

* Two points missed before as well and end the preamble with the phase 0.136 and 0.154 T off
  (-1000 ppm, +6 dB after -6 dB and -6 dB after +6 dB, initial phase 0).
* Two new points end with the phase 0.132 and 0.144 T off (+1000 ppm, -6 dB after +6 dB and
  +3 dB after -6 dB).
* Four new points land the gain 1.1 to 1.4 dB off, all with the initial phase -0.45 T: +3 dB
  after -6 dB at 0 ppm (-1.4 dB), -6 dB after +6 dB at -1000 ppm (+1.1 dB) and -3 dB after
  +6 dB at 0 ppm on two preamble positions (+1.1 and +1.2 dB).

The miss of the earlier model at 0 ppm, 0 dB after +6 dB (gain 2.0 dB high) is gone. Each of
the new gain misses follows a step of 9 to 12 dB, and at 8 lanes its gain load still rests on
one window, now of seven groups (:doc:`known_issues`).

Sync search
-----------

The whole-chip read tests that ``make test`` runs were run on the transition-bit match, seed 1
of each, on the binaries that ``make test`` builds without coverage. The first run used the read
model before it stopped cut second passes by the decoder's write-back rule, and the second used
that rule with the testbench that compares a cut pass field by field.

.. list-table::
   :header-rows: 1

   * - Run
     - Build
     - Tests run
     - Passed
     - Failed
   * - Before the stop rule
     - 8 lanes
     - 26 (every ``rd_*_8`` and ``e2e_*_8`` test on the chip testbench)
     - 25
     - ``rd_acq_corners_8``
   * - Before the stop rule
     - 4 lanes
     - 19 (every ``rd_*_4`` and ``e2e_*_4`` test on the chip testbench)
     - 18
     - ``rd_acq_corners_4``
   * - With the stop rule
     - 8 lanes
     - 26
     - 23
     - ``rd_acq_corners_8``, ``rd_deadline_8``, ``rd_redecode_erased_8``
   * - With the stop rule
     - 4 lanes
     - 19
     - 17
     - ``rd_acq_corners_4``, ``rd_deadline_4``

In both runs every read status that is not a cut pass, and the loop codes of every clock, equal
the read model's, and the framing is the same. Of the 191 sectors that the tests print, 188 are framed on mark A and 3 on
mark B, which are the asperity sectors of ``rd_asperity_sync_a_8``, ``rd_asperity_sync_a_4``
and ``rd_asperity_preamble_8``. The other 2 are the forced frames of ``rd_retry_modes_8`` and
``rd_retry_modes_4``, whose marks are destroyed on purpose, and no sector reports
``SYNC_MISSED``. ``rd_postamble_fall_8`` frames all 8 of its sectors on mark A. The failures of
the second run come from the cut passes alone (:doc:`known_issues`). The present testbench
requires only the model's iteration count of a cut pass and one word per clock in every packet.
With it ``rd_deadline_4`` passes, and ``rd_throughput_4`` and ``rd_throughput_8`` fail (listed),
every packet taking 1,276 clocks. ``rd_deadline_8`` (sectors 2 and 3) and
``rd_redecode_erased_8`` (sectors 1 and 2) fail (listed) on cut passes with 3 iterations where
the model gives 4. These runs predate the deeper read-output FIFO, after which the packets take
1,024 clocks, ``rd_throughput_8``, ``rd_throughput_4`` and ``rd_deadline_8`` pass and
``rd_deadline_4`` fails (:doc:`known_issues`). With the erase passes of the model at their exact
length, ``rd_redecode_erased_8`` passes as well (``make test``, seed 1). ``rd_deadline_4`` passes
only if its stopped 4-lane second passes may report one iteration more than the model, as
:doc:`units/sector_manager` allows, and the testbench does not allow it (:doc:`known_issues`). ``rd_slips_8``, which has
its own binary, and the tests of the live read-path testbench (``rd_live_*`` and ``rd_lms_*``),
which frame no sector, were not run. The format unit tests (18 of 18) and the two sync mark
scripts pass in the same tree.

Cycle slips
-----------

``make slips`` reads 2,000 sectors per build at 0, +1000 and -1000 ppm on the C read model with
the loops closed from a cold start at 23 dB, and counts a slip when the true sampling offset
crosses half a bit from the bit on which it started (the definition in :doc:`verification`). It
takes about 4 minutes on 2 jobs. ``make test`` runs one sector at +1000 ppm and one at
-1000 ppm of each build on the design against the model (``dv/top/rd_slips_8``,
``rd_slips_4``). The table gives the present loops, with the timing error doubled while few
lanes carry a level and the coarse gain value read without the first group of the window (seed
1, 35 minutes on a loaded machine). The loops before these two changes gave the same counts,
with a worst 8-lane drift of 0.234 T at 0 ppm.

.. list-table::
   :header-rows: 1

   * - Lanes
     - Offset (ppm)
     - Sectors
     - Slipped
     - Unlocked at the preamble end
     - Worst drift (T)
   * - 8
     - -1000
     - 2,000
     - 0
     - 4
     - 0.243
   * - 8
     - 0
     - 2,000
     - 0
     - 3
     - 0.242
   * - 8
     - +1000
     - 2,000
     - 0
     - 6
     - 0.213
   * - 4
     - -1000
     - 2,000
     - 0
     - 0
     - 0.137
   * - 4
     - 0
     - 2,000
     - 0
     - 0
     - 0.133
   * - 4
     - +1000
     - 2,000
     - 0
     - 1
     - 0.209

No sector slips. With the groups tested in every clock of the coarse window, the 8-lane sector
1662 at +1000 ppm came within 0.005 T of a slip. One group of its first clean windows holds 13
energy units against a mean of 22, so its coarse window ended 4 clocks late, its phase was
0.405 T off at the end of the preamble and it drifted by 0.495 T (7 unlocked sectors at that
offset). With the groups tested in the first clock alone the sector ends the preamble 0.109 T
off and drifts by 0.175 T. You can repeat one sector with
``build/acq_model/read_slips 8 1000 1662 1 1 4`` after ``make slips``.

Jitter over the longest k run
-----------------------------

``make acq_k_run`` reads cold-started sectors on the C read model with the loops closed at
-3 dB of gain error, each with a random start phase. The k-run sectors hold the user word of
``rd_k_run`` in every 16-bit slot, so that every boundary between two codewords without parity
bits between them holds the longest zero run of the code. The random sectors are the
comparison. Each case reads 20 sectors on seed 1 and passes when every sector stays under 3 % T
RMS. The run takes about 30 seconds. The jitter is the RMS over the 20 sectors of the
sector jitter of :doc:`verification`, and the slope is the regression of the timing error term
of each data bit on the true offset of its two samples.

.. list-table::
   :header-rows: 1

   * - Lanes
     - Offset (ppm)
     - Data
     - SNR (dB)
     - Jitter (% T RMS)
     - Worst sector (% T RMS)
     - Sectors at 3 % or more
     - Detector slope (per T and bit)
   * - 8
     - -1000
     - k run
     - 23
     - 1.53
     - 1.93
     - 0
     - 234
   * - 8
     - +1000
     - k run
     - 23
     - 1.70
     - 2.74
     - 0
     - 236
   * - 8
     - -1000
     - k run
     - noise off
     - 1.12
     - 1.98
     - 0
     - 154
   * - 8
     - -1000
     - random
     - 23
     - 1.20
     - 1.41
     - 0
     - 833
   * - 4
     - -1000
     - k run
     - 23
     - 1.46
     - 1.96
     - 0
     - 248
   * - 4
     - +1000
     - k run
     - 23
     - 1.35
     - 1.88
     - 0
     - 248
   * - 4
     - -1000
     - random
     - 23
     - 1.08
     - 1.35
     - 0
     - 844

Every case meets the target on seed 1, with the timing error doubled while fewer than half the
lanes carry a level and the coarse gain value read without the first group of the window.
``ACQ_ARGS="--seed 2"`` also passes, and ``--seed 3`` fails one case, because 1 of the 20 4-lane
sectors at +1000 ppm reaches 3.09 % (:doc:`known_issues`). The detector slope is that of e_t
before the doubling. Before the doubling the target failed in 5 of the 7 cases on seed 1, every
k-run case of both builds, with 1.56 to 2.47 % T RMS per case and worst sectors of 3.29 to
4.69 %. With the doubling alone, seeds 2 and 3 each had one 8-lane sector over the target (3.23
and 3.12 %). Each row of ``build/acq_k_run.log`` also gives the frequency left when the data field reaches ``adc`` and
the jitter of the first and last quarter of the data field, which show the slow pull-in of that
frequency (:doc:`known_issues`). You can repeat one case with
``build/acq_model/read_k_run 8 -1000 k 23 1 6 20 1``, where the fifth and sixth arguments are
kp and ki for both modes.

The same loops were run on the design in every whole-chip read test (``make test
TEST_ARGS='^dv/top/rd_'``, seed 1, 56 tests). In no clock of the 44 tests on the read
testbench did the gain or phase code differ from the read model. The tests of the live read-path
testbench clock the channel at fixed codes and do not compare the loops. 54 tests passed, and the
2 that failed are the listed failures of the decoder iterations. ``rd_k_run_8`` gives 2.11 and 1.65 % T RMS at -1000 and +1000 ppm, and
``rd_k_run_4`` 1.27 and 1.19 %. ``rd_acq_corners_8`` and ``rd_acq_corners_4`` lock all four
corners (worst jitter 1.67 and 1.13 %), and ``rd_slips_8`` and ``rd_slips_4`` neither slip nor
lose a sector. The run took 42 minutes and 47 CPU minutes with 2 jobs.

Gain settling over back-to-back sectors
---------------------------------------

``make gain_settle`` reads 20 back-to-back sectors per build on the C read model with the zone
and the LMS of ``lms_long_run`` (loaded zone, ``lms_shift`` 3, 0 ppm, 23 dB, seed 1), once with
the LMS on and once with it off. Each sector is judged as in ``lms_long_run``: the 512-bit
average of the gain code must stay within 3 codes of its value at bit 8,192. The zero-forcing
level of a sector is the code at which a line fitted to the 512-bit means of the gain error term
crosses zero. With the LMS on, the run gives the same worst sector as ``lms_long_run`` in both
builds.

.. list-table::
   :header-rows: 1

   * - Lanes
     - LMS
     - Worst drift (codes)
     - Sectors over 3 codes
     - Acquired code from the zero-forcing level (codes, mean)
     - At bit 8,192
     - At the end
   * - 8
     - on
     - 3.00
     - 0 of 20
     - -4.11
     - -1.71
     - -0.16
   * - 8
     - off
     - 3.00
     - 0 of 20
     - -4.41
     - -1.93
     - -0.44
   * - 4
     - on
     - 3.00
     - 0 of 20
     - -3.07
     - -1.57
     - +0.01
   * - 4
     - off
     - 3.00
     - 0 of 20
     - -3.20
     - -1.69
     - -0.11

The target is met in both builds, at its limit. The gain code of every sector climbs from the
acquired code to the zero-forcing level, so the drift measures how far below that level the
acquisition lands (:doc:`known_issues`). Before the coarse gain value was read without the first
group of the window, the 8-lane acquisition landed 6.49 codes below the level (LMS on) and one
sector drifted by 4.00 codes, and the 4-lane figures were within 0.2 codes of the present ones.

Other draws exceed the limit. ``make gain_settle ACQ_ARGS="--seed 2"`` fails all four runs, with
a worst drift of 3.16 and 4.00 codes at 8 lanes (LMS on and off) and 4.00 and 3.44 codes at
4 lanes, and 1 or 2 sectors of 20 over 3 codes in each. With 60 sectors, ``read_gain_settle 4 60 1 1``
gives 3 sectors over 3 codes (worst 4.00) and seed 2 gives 3 at 4 lanes (worst 5.00) and 1 at
8 lanes (3.16), with the acquired code 3.6 to 4.0 codes below the level. You can pass another
``acq_level`` as the fifth argument of ``build/acq_model/read_gain_settle 8 20 1 1``. With 4239
in place of the zone's 4214, the 60-sector runs land 0.2 to 1.0 codes below the level in both
builds on seeds 1 and 2, and no sector moves by more than 3.00 codes with the LMS on or off.

Gate-level simulation
---------------------

``make -C syn gls-crz_mod_decoder`` and ``make -C syn gls-crz_mod_encoder`` simulate the synthesized
netlist of a layout block in Icarus, and ``make -C syn gls`` runs every block of ``PNR_BLOCKS`` in turn
and fails if any block fails or has no testbench. The target uses the block's layout netlist
``6_final.v`` in ``build/orfs/<block>/results/asap7/<block>/base/`` when a layout exists, and
otherwise ``1_2_yosys.v``, the synthesis netlist that ``1_synth.odb`` is loaded from (this version of
the flow writes no ``1_synth.v``). It prints the netlist it took. It runs the flow's synthesis step
only when neither netlist exists, so you must delete the block's flow folder to simulate a newer
synthesis. The cells are the ASAP7 RVT Verilog models and the empty filler models in
``$(FLOW_HOME)/platforms/asap7/verilog/stdcell``, read in place. The flow writes no SDF, so the
run is at zero delay: Icarus is given ``-gno-specify``, and every delay in those models is 0 as
well.

The testbench (``syn/gls/crz_gls_mod_tb.sv``) starts from X. Nothing is initialized, and the inputs
are driven X through the 4 clocks of reset, so only ``rst_n`` can clear a flop. The outputs are
checked at every falling clock edge from the end of reset to the end of the run.

.. list-table::
   :header-rows: 1

   * - Check
     - Fails on
   * - ``out_valid``, the only control output of both blocks
     - any value other than 0 or 1
   * - ``out_code`` or ``out_word`` while ``out_valid`` is 1
     - any difference from the model, X included
   * - ``out_valid`` with no word in flight
     - any occurrence
   * - words sent and received
     - an input word left unsent, or a received count that differs


The stimulus is that of ``dv/unit/mod_exhaustive``: every 16-bit word into the encoder and every
17-bit word into the decoder, with 20 % random idle clocks (plusargs ``+seed``, set by ``GLS_SEED``,
default 1, and ``+gap``). The expected values come from the write-path C model
(``crz_wr_mod_encode`` and ``crz_wr_mod_decode``) through ``syn/gls/mod_vectors.c``, which the target
builds and runs into ``build/gls/<block>/vectors.txt`` on every run, so the vectors always match the
model and are not committed.

.. list-table::
   :header-rows: 1

   * - Block
     - Netlist
     - Words
     - Clocks checked
     - Result
     - Measured by
   * - ``crz_mod_encoder``
     - ``1_2_yosys.v``, 2,373 cells
     - 65,536
     - 81,718
     - passed, no unknown ``out_valid``
     - ``make -C syn gls-crz_mod_encoder``
   * - ``crz_mod_decoder``
     - ``1_2_yosys.v``, 2,269 cells
     - 131,072
     - 163,854
     - passed, no unknown ``out_valid``
     - ``make -C syn gls-crz_mod_decoder``
   * - ``crz_fdts_syn``
     - ``6_final.v`` and ``1_2_yosys.v``
     -
     - 4,476 (3,590 valid clocks compared)
     - passed, every control output known after reset, 0 decision errors
     - ``make gls-crz_fdts_syn``
   * - ``crz_control_syn``
     - ``1_2_yosys.v``
     - 11 register accesses
     - 161
     - passed, every control output known after reset
     - ``make gls-crz_control_syn``


The clock counts are those of seed 1. Seed 2 passed on the modulation blocks and the FDTS
synthesis netlist as well. The FDTS and register block testbenches and their results are described
in :doc:`layout`, where the unit tests that also run on these netlists in Verilator are listed.
Each block takes 1 to 3 minutes. The checks were tried on edited copies of the netlists, which are not
kept. With one XOR cell changed to XNOR, the decoder gave 13,298 mismatches and the encoder 65,536.
With the decoder's ``out_valid`` flop fed from an unreset datapath flop, the run gave 18 unknown
``out_valid`` clocks and failed.

CI time
-------

The last full ``.ci/run``, in a fresh clone with an empty ``HOME`` and a cold ``ccache`` on the
8-core machine, ended with 213 passed and 0 failed (lint 4, test 161, coverage 7, mutants 31 with
M37 proved equivalent, elab 2, formal 8), with ``rd_deadline_4`` and ``rd_frozen_retry_4`` listed.
It took 35.0 minutes and used 175 CPU-minutes (9,976 s user and 528 s system,
``/usr/bin/time -v``), against the budget of 100. One unit synthesis and one layout ran beside it.
Its peak resident set was 5.1 GB. From the runner's logs, the test builds took 74 CPU-minutes (the
two whole-chip builds 40 of them, 18 and 22), the seeds 58 (top level 42, units 16), the planted
faults 20, and lint, elab, formal, coverage and the script checks 23. Against the run before, the
read seeds taken from the write model saved 12 CPU-minutes of top-level seeds, and the whole-chip
builds grew by 7 CPU-minutes with the read-path trace and the new port checks of the read
testbench.

The run before that, on the same machine with nothing else running, ended with 211 passed and 0 failed (lint 4, test 159,
coverage 7, mutants 31 with M37 proved equivalent, elab 2, formal 8). It took 30.5 minutes and
used 183 CPU-minutes (10,535 s user and 442 s system, ``/usr/bin/time -v``), against the budget of
100. Its peak resident set was 5.1 GB. Where the 43 CPU-minutes above the run before went has not
been measured target by target.

The run before that, on the merged tree in a fresh clone with an empty ``HOME`` and a cold
``ccache``, ended with 203 passed and 0 failed (lint 4, test 152, coverage 7, mutants 30 with M37
a listed survivor, elab 2, formal 8). It took 23 minutes on the 8-core machine, with two unit
synthesis runs beside it, and used 140 CPU-minutes (7,923 s user and 483 s system, measured with
``/usr/bin/time -v``), against the budget of 100. The figures below were measured piece by piece
while the changes were made.

CI must finish within 2 hours on 8 cores and on a machine with 2 cores, so a cold ``make ci`` must
stay below 100 CPU-minutes (user plus system time of the whole run). The run before the changes
below used 201 CPU-minutes. Most of the time goes into Verilator builds and top-level seeds. Unit
binaries are compiled at ``-O0`` and top-level binaries at ``-O1``.

The whole-chip tests of each build now share one binary: the control, reset and write benches sit
in the read testbench ``crz_rd_tb`` (file list ``dv/tb/chip_tb.f``) and run when ``+bench`` names one.
A cold ``make test`` therefore compiles one whole-chip binary for each lane count and coverage
setting, which is two with the present ``COVERAGE_TESTS`` where it used to be four. The planted-fault copies build their test with the flags
of ``make test``, so ``ccache`` serves every object that the fault does not change.

The pieces below were measured one at a time on the shared machine (load average 9 to 18), with
``ccache`` empty or disabled for every build:

.. list-table::
   :header-rows: 1

   * - Piece
     - CPU time
     - Measured by
   * - ``make lint``
     - 92 s
     - ``time make lint``
   * - ``make elab``
     - 341 s
     - ``time make elab``
   * - ``make formal``
     - 219 s: ``fdts`` 109, ``sd_pm`` 54, ``mgr_desc_order`` 28, ``modcode`` 25, ``control_banks`` 3, ``status_judge`` 1
     - ``time sby`` of each proof with its tasks
   * - 8-lane read binary with coverage, before the merge
     - 546 s
     - ``run_tests.py --coverage``, build line
   * - Its 26 seeds
     - 912 s, of which ``rd_status_lost_8`` takes 169 s
     - the same run, seed lines
   * - 4-lane whole-chip binary after the merge (27 tests)
     - 361 s
     - ``run_tests.py``, build line
   * - 8-lane whole-chip binary after the merge, with coverage (36 tests)
     - 630 s
     - the same run
   * - Seeds of the 63 tests on the two merged binaries
     - 1,802 s (632 s at 4 lanes, 1,170 s at 8 lanes), 56 passed, 7 listed failures
     - the same run
   * - Planted fault M05 (``mgr_basic`` build and seeds), copy built with the plain flags
     - 35 s, 3 of 12 compiler calls from ``ccache``
     - ``run_mutants.py M05`` before the change
   * - M05 in a copy built with the flags of ``make test``
     - 27 s, 10 of 14 calls from ``ccache``
     - ``run_tests.py --coverage`` in a planted copy, after ``make test`` had built ``mgr_basic``
   * - M16 (``mgr_basic``) the same way
     - 22 s, 12 of 14 calls from ``ccache``
     - ``run_mutants.py M16``
   * - Five unit builds with coverage (``eq_lms_8``, ``sd_live_8``, ``write_path``, ``fmt_erase_8``, ``control_apb``)
     - 26 to 74 s each, 4.4 minutes in all
     - ``run_tests.py --build-only --coverage``


The unit tests were then measured the same way. A cold build of every unit binary with
coverage, as ``make test`` builds them, took 1,742 CPU s (29.0 CPU-minutes, 44 binaries) with
``python3 dv/bin/run_tests.py --coverage --coverage-tests '^dv/unit/' --build-only --jobs 2 dv/unit/``
and ``CCACHE_DISABLE=1`` at a load average of 12 to 15. Most unit build figures in ``dv/bin/costs.tsv`` come
from that run and the runs below. The largest were the soft-detector binaries (70 to 86 CPU s), the
equalizer adaptation binaries (55 and 64 CPU s) and the write path (56 and 65 CPU s).

The equalizer and loop benches of one lane count now share one binary, as ``doc/verification.rst``
describes under "Test kinds". Verilator generates a separate copy of the design's code for each
bench (a merged soft-detector binary had 45 MB of C++ against 24 MB before, and a ``no_inline`` on
the detector did not change that), so a merged binary saves the runtime, models and bench code of
one build but not its design code. The same builds, cold and with coverage, before and after the
change (the untouched ``sd_replay_8`` is the control for the load, which was higher in the second
run):

.. list-table::
   :header-rows: 1

   * - Build
     - Before
     - After
   * - ``eq_fir_8``, ``eq_lms_8``
     - 100 CPU s in 2 binaries
     - 80 CPU s
   * - ``eq_fir_4``, ``eq_lms_4``
     - 84 CPU s in 2 binaries
     - 60 CPU s
   * - ``loop_random_8``, ``loop_acquire_8``
     - 59 CPU s in 2 binaries
     - 38 CPU s
   * - ``loop_random_4``, ``loop_acquire_4``
     - 63 CPU s in 2 binaries
     - 37 CPU s
   * - ``sd_live_8``, ``sd_reset_8``, ``sd_short_8``, merged and then left separate
     - 147 CPU s in 2 binaries
     - 126 CPU s
   * - ``sd_shared_4``, ``sd_short_4``, merged and then left separate
     - 168 CPU s in 2 binaries
     - 127 CPU s
   * - ``sd_replay_8``, unchanged
     - 75 CPU s
     - 86 CPU s


The soft-detector merge was taken back because of the planted faults. Seven of them run on these
tests, and with ``ccache`` warm from the test build a fault recompiles the detector's code in both
copies. ``run_mutants.py M06`` (a fault in ``crz_sd_engine``) took 27 CPU s on the separate binary and
66 CPU s on the merged one, and M11 (in ``crz_soft_detector``) 14 and 21 CPU s. That cost more than
the 62 CPU s that the merge saved in builds. The loop faults M39 and M40 run on ``loop_random_8``
and were not measured on the merged binary. No planted fault runs on the equalizer tests.

A second cold build of every unit binary, with the soft-detector merge and the coverage change
below and with the same command, took 1,460 CPU s (24.3 CPU-minutes, 38 binaries) at a load
average of 9 to 13, against 1,742 CPU s before. With the soft-detector binaries separate again,
their own figures above give about 1,520 CPU s (25.4 CPU-minutes, 40 binaries) for the committed
tree, which was not built as a whole. Single builds vary by up to 20 % between runs on the shared
machine (``ldpc_decoder``, the largest unit build, took 158 and 189 CPU s with the same sources).

All 14 tests passed on the merged binaries, soft-detector tests included. The seeds of the
equalizer and loop tests take 0 to 1 CPU s on either binary. The soft-detector seeds took 5 to
20 % more CPU time on the merged binaries (for example ``sd_short_4`` 36 against 43 CPU s), where
the separate binaries ran one seed at a time and the merged ones two at a time.

Line coverage is no longer compiled into the testbench files (``dv/bin/benches.vlt``), because the
coverage report reads only ``rtl/`` lines and the cover modules of ``dv/coverage``, which stay
instrumented. This cuts the generated C++ of bench-heavy builds, for example ``write_path`` from
6.37 to 5.81 MB (65 to 53 CPU s) and ``fmt_erase_8`` from 9.41 to 8.30 MB (51 to 45 CPU s), and
leaves the soft-detector builds, where the design dominates, unchanged.

No seed was shortened, and no whole-chip seed was run for this change. The seeds with the most
sectors were read against their checks. ``rd_status_lost_8`` and ``rd_status_lost_4`` (22 sectors,
116 to 141 CPU s) must stall more gates than the descriptor queue owes, and with 20 stalled gates
the model drops only 2 statuses. ``rd_postamble_fall_8`` cuts six gates, more than the 4 sample
slots, to show that the slots come back. ``rd_overrun_8`` and ``rd_overrun_4`` report 2 overruns in
7 sectors, so one sector could go, which would save about 5 CPU s per seed and was not tried.

Two other changes were measured and left out. Building without module inlining (``-fno-inline``)
took the 8-lane read binary from 546 to 486 CPU s, but six of its seeds took up to 32 % more CPU
time and five unit builds 4 to 38 % more. A profile of ``e2e_back_to_back_8`` with ``perf`` puts 87 % of a
top-level seed in the verilated design (40 % in the twelve SOVA engines) and 5 % in the C models,
so faster model code would not shorten the seeds.

Against the last run, the whole-chip merge saves the two binaries of the control and write
benches (400 to 503 CPU s each when they were last built plain, and about a quarter more with
coverage), and each planted fault saves a quarter to a third of its CPU time. Together that is an
estimated 20 to 28 CPU-minutes. The unit changes save about 4 CPU-minutes of builds. The estimate
of 175 CPU-minutes for ``make ci`` took the unit builds as about 40 CPU-minutes, from figures of a
loaded machine, and about 25 were measured cold, so the estimate falls to about 160
CPU-minutes. That is still well above the budget of 100. A cold run on 2 idle cores would still
take longer than the 2-hour limit. A full cold ``.ci/run`` of the merged tree is needed to measure
it.

Cuts after the last full run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The log of the last full run showed four whole-chip builds where two were planned. ``rd_slips_8``,
``rd_slips_4`` and ``rd_asperity_sync_a_4`` had arrived in a merge with their own list of the
chip's files, so each lane count compiled a second read testbench without the benches
(``rd_slips_8`` alone took 558 CPU s). Their ``files.f`` now holds only the two lines of every
whole-chip test, and ``run_tests.py`` prints a line for a top-level test that compiles the chip on
its own. Each change below was measured on its own pieces, cold (``CCACHE_DISABLE=1`` or an
empty private ``CCACHE_DIR``), with the coverage flags of ``make test``, on the shared machine at a
load average of 10 to 15.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Change
     - Before
     - After
     - Measured by
   * - ``rd_slips_8`` in the shared 8-lane binary
     - 558 CPU s for its own binary (last full run)
     - no build of its own; the shared binary took 659 CPU s, seed 23 CPU s, passed
     - ``run_tests.py --coverage``, build and seed lines
   * - ``rd_slips_4`` and ``rd_asperity_sync_a_4`` in the shared 4-lane binary
     - one more 4-lane binary (293 CPU s built plain in an earlier run, not measured with coverage)
     - no build of their own; the shared binary took 586 CPU s, seeds 17 and 25 CPU s, both passed
     - the same run
   * - A planted fault whose test pattern names several binaries stops at the first failure and
       builds the cheapest test first, with its seeds before the next build
     - M09 25 CPU s, M14 24 CPU s (all three control binaries built)
     - M09 17 CPU s, M14 17 CPU s
     - ``run_mutants.py M09`` after the three control tests had filled ``ccache``
   * - ``rd_closed_plus1000_8``, 4 sectors to 2
     - 40.1 CPU s
     - 19.9 CPU s
     - the seed run alone on the coverage binary
   * - ``rd_closed_minus1000_8``, 4 sectors to 2
     - 33.9 CPU s
     - 18.9 CPU s
     - the same
   * - ``rd_erasure_burst_8``, 3 sectors to 2
     - 26.0 CPU s
     - 18.5 CPU s
     - the same
   * - ``rd_erasure_burst_4``, 3 sectors to 2
     - 29.3 CPU s
     - 20.1 CPU s
     - the same
   * - ``e2e_back_to_back_8``, 4 sectors to 2
     - 28.6 CPU s
     - 18.9 CPU s
     - the same
   * - ``e2e_back_to_back_4``, 3 sectors to 2
     - 27.9 CPU s
     - 20.1 CPU s
     - the same
   * - Tests without design RTL (``chan_*``, ``acc_*``, ``lms_long_run_*``) at ``-O1``
     - 124 CPU s for ``lms_long_run_8``, ``chan_float``, ``acc_closed`` and ``acc_held``
       (builds 67, seeds 57)
     - 93 CPU s (builds 71, seeds 22)
     - ``run_tests.py --coverage`` with ``CCACHE_DISABLE=1``
   * - ``ldpc_decoder``, seeds 1 and 2 to seed 1
     - 195 CPU s of seeds (97 and 98)
     - 97 CPU s. The merged coverage of the same run without seed 2 keeps 2,627 of 2,652 lines,
       1,585 of 1,629 branches and 86 of 86 cover points, as with it. Planted fault M27 is still
       killed with the one seed (112 CPU s)
     - the cold ``make test`` below, seed lines, ``dv/coverage/report.py`` on its data, and
       ``run_mutants.py M27`` in the same clone

The seeds drop from a fixed cost of about 9 CPU s (reset, zone design and load, the drain of the
last sector) plus about 5 CPU s per sector at 8 lanes. A seed writes its sectors through the
design's write path before it reads them, so half of each sector's cost is the write.

Three other changes were measured and left out:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Change
     - Result
     - Measured by
   * - ``--output-groups 0``, one compiler call per generated file instead of the two groups that
       Verilator forms at ``-j 2``
     - ``mgr_basic`` cold build 45 to 83 CPU s, planted fault M05 28 to 29 CPU s (55 of 59 calls
       from ``ccache`` against 10 of 14)
     - ``run_tests.py --coverage`` and ``run_mutants.py M05`` in a clone
   * - ``--output-groups 1``
     - ``mgr_basic`` cold build 58 CPU s
     - the same
   * - C models at ``-O1`` in every unit build, the generated code kept at ``-O0``
       (``OPT_FAST=-O1`` with ``-CFLAGS -O0``)
     - ``sd_shared_4`` build 77 to 81 CPU s and seed 39 to 38, ``ldpc_decoder`` build 164 to 166
       and its two seeds 148 to 135, 7.1 against 7.0 CPU-minutes in all
     - ``run_tests.py --coverage`` with ``CCACHE_DISABLE=1``, both variants side by side

A plain 8-lane whole-chip build spends 63 CPU s in Verilator and the rest in the C++ compiler. It
generates 124 MB of C++, of which 46 MB is one-time code compiled at ``-O0``. The soft-detector
and decoder seeds run in the design, not in the C models, so a faster model does not shorten
them. ``ldpc_decoder`` runs the longest unit seeds (74 CPU s each).

Cold run of the targets
~~~~~~~~~~~~~~~~~~~~~~~

The targets of ``make ci`` were then measured cold on the tree with the fixed runner and the
solver check, before the ``ldpc_decoder`` cut. Each ran alone under ``/usr/bin/time -v`` in a fresh
clone with an empty ``HOME`` and an empty ``CCACHE_DIR``, one after the other, with ``JOBS=2`` and
``TOP_BUILDS=1`` (one whole-chip build at a time, to stay within one memory slot of the shared
machine). ``make test``, ``make mutants`` and ``make coverage`` ran in that order in one clone,
and ``make formal``, ``make lint`` and ``make elab`` in a second one. ``ccache`` was not installed
on the machine at first, and it was installed from the distribution, as ``.ci/run`` does. The load
average was 12 to 21 throughout.

.. list-table::
   :header-rows: 1

   * - Target
     - CPU time (user + system)
     - Wall-clock time
     - Result
   * - ``make test``
     - 7,826 s (130.4 CPU-minutes)
     - 70.5 minutes
     - 153 passed, 0 failed, 5 listed failures
   * - ``make mutants``
     - 1,341 s (22.3 CPU-minutes)
     - 11.7 minutes
     - 30 passed, 0 failed, M37 a listed survivor
   * - ``make coverage``
     - 4 s
     - 4 s
     - 7 passed, 0 failed
   * - ``make formal``
     - 779 s (13.0 CPU-minutes)
     - 18.2 minutes
     - 8 passed, 0 failed
   * - ``make elab``
     - 542 s (9.0 CPU-minutes)
     - 8.3 minutes
     - 2 passed, 0 failed
   * - ``make lint``
     - 136 s (2.3 CPU-minutes)
     - 3.2 minutes
     - 4 passed, 0 failed
   * - Sum of the targets
     - 10,628 s (177.1 CPU-minutes)
     - 112 minutes, one target after the other
     - 204 passed, 0 failed

These are the targets of ``make ci`` one after the other, not one ``make ci`` run, which starts
``make elab`` and ``make formal`` beside the others. The CPU time of the sum is that of
``make ci`` apart from its own summary step. The run ended over the budget of 100 CPU-minutes. The machine was more loaded than in the earlier
measurements, and every piece that was measured both times took about half as long again:
``make lint`` 136 against 92 CPU s, ``make elab`` 542 against 341, the 8-lane whole-chip binary
1,011 against 630 to 659, ``sd_shared_4`` 128 against 86 and the seed of ``rd_status_lost_8`` 218
against 141, and ``make mutants`` 1,341 against about 1,150. The figures above are as measured,
and the run was not repeated on an idle machine. Divided by that factor of about 1.5, the sum
would be about 118 CPU-minutes, which is an estimate and not a measurement. The cut of
``ldpc_decoder`` (97 CPU s) came after this run, and no whole run was measured after it.

In ``make test`` the 46 builds took 3,667 CPU s (the two whole-chip binaries 1,011 and 784, the
two live read binaries 67 and 61, the other 42 binaries 1,744) and the seeds 4,137 CPU s (3,158 in
the 78 top-level tests and 979 in the 77 unit tests). The tests with the most CPU time in their
seeds were these:

.. list-table::
   :header-rows: 1

   * - Test
     - Seeds
     - CPU s
   * - ``rd_status_lost_4``
     - 1
     - 224
   * - ``rd_status_lost_8``
     - 1
     - 218
   * - ``ldpc_decoder``
     - 2
     - 194
   * - ``wr_errors``
     - 1
     - 111
   * - ``rd_uncorrectable_pair_8``
     - 1
     - 95
   * - ``rd_postamble_fall_8`` (listed failure)
     - 1
     - 92
   * - ``rd_overrun_4``
     - 1
     - 87
   * - ``wr_errors_4``
     - 1
     - 86
   * - ``rd_redecode_4``
     - 1
     - 82
   * - ``rd_redecode_8``
     - 1
     - 81
   * - ``ctl_soft_reset_busy_4``
     - 1
     - 76
   * - ``mgr_retain``
     - 5
     - 72
   * - ``ctl_reset_busy_4``
     - 1
     - 67
   * - ``rd_uncorrectable_pair_4``
     - 1
     - 65
   * - ``rd_overrun_8``
     - 1
     - 62

The largest unit builds were ``ldpc_decoder`` (235 CPU s) and the five soft-detector binaries (97
to 128 CPU s). Of the tests above only ``ldpc_decoder`` runs more than one seed of a fixed case
list, and its second seed is now gone (see the table of cuts). ``mgr_retain`` keeps its five seeds,
because they were added with the fix that offers a re-decode job only after the erase pass of its
LLR slot, and which of them show that race is not recorded. The top-level tests run one seed
each and keep the sector counts given in :doc:`verification` under "Seed length".

Three build settings were tried on single tests and left out, each cold with the coverage flags:

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Change
     - Result
     - Measured by
   * - ``ldpc_decoder`` at ``-O1``
     - build 723 against 246 CPU s, seeds 35 against 213, so 758 against 459 CPU s in all
     - ``run_tests.py --coverage``
   * - The live read binary (``rd_live_8`` and the five ``rd_lms_*_8`` tests) at ``-O0``
     - build 77 against 105 CPU s, seeds 70 against 15, so 147 against 120
     - the same
   * - ``--output-split 5000 --output-split-cfuncs 500`` on the live read binary at ``-O1``
     - build 103 against 105 CPU s, no change
     - the same

Read seeds without the design's write
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

40 whole-chip read tests now put their sectors on the track from the write model
(``+model_write``, :doc:`verification` under "Seed length"), and three of them read fewer
sectors: ``rd_status_lost_*`` 20 with 19 stalled (were 22 and 20), ``rd_overrun_*`` 6 (were 7)
and ``rd_postamble_fall_8`` 7 (were 8). The seeds were run on the two whole-chip binaries built
with the coverage flags of ``make test``, two at a time, on the shared machine at a load average of
15 to 26. The same binaries also ran seven of the largest tests with the plusargs from before the
change, one at a time beside the others, which gives a comparison under the same load.

.. list-table::
   :header-rows: 1

   * - Test
     - Clocks before
     - Clocks after
     - CPU s before, same load
     - CPU s after
   * - ``rd_status_lost_8``
     - 233,500
     - 111,000
     - 223
     - 114
   * - ``rd_overrun_4``
     - 148,500
     - 66,500
     - 105
     - 34
   * - ``rd_postamble_fall_8``
     - 85,000
     - 37,500
     - 104
     - 35
   * - ``rd_redecode_4``
     - 139,500
     - 77,000
     - 86
     - 41
   * - ``rd_uncorrectable_pair_8``
     - 79,000
     - 56,000
     - 98
     - 58
   * - ``rd_deadline_8``
     - 53,500
     - 30,500
     - 73
     - 53
   * - ``rd_replay_8``
     - 52,500
     - 30,000
     - 70
     - 49
   * - All 40 tests
     - 2,774,000
     - 1,482,000
     - 2,071 in the last full run
     - 1,283

The clocks before come from the seed logs of the last full run, and they equal those of the
same-load runs. A seed that decodes a lot per sector, such as ``rd_deadline_8``, saves less than
its clocks suggest, because the clocks of a write are cheaper than those of a read. 39 of the 40
tests passed. ``rd_frozen_retry_4`` fails with the new track and is listed in
``dv/known_failures.txt`` (:doc:`known_issues`). The unit seeds, the other top-level seeds and
the builds are unchanged. No whole ``make test`` or ``make ci`` was run after the change.

``make coverage`` was run on the coverage data of the 40 new seeds together with that of the last
full run for every unchanged test, whose RTL and testbench paths are the same. It passed all 7
checks, with 86 of 86 cover points, 2,636 of 2,661 lines (99.1 %) and 1,588 of 1,633 branches
(97.2 %), the figures of the last full run. Over the data of that run every cover point is also
reached by at least one test that still writes through the design or by a unit test.

Each shortened test still fails when its case is broken. No planted fault of
``dv/mutants/mutants.tsv`` runs against a top-level test, so three faults were planted in copies
of the tree and run against the 8-lane binary built from each copy. The second and third were
planted together in one copy, and the failure messages show which of them each test hit:

.. list-table::
   :header-rows: 1

   * - Fault
     - Test
     - Result
   * - Descriptor queue full at 15 entries (``crz_manager_desc``)
     - ``rd_status_lost_8``, 19 stalled gates
     - Fails: the statuses after the stall never all arrive, and the clock limit ends the seed
   * - Sample slot of a cut sector never freed (``crz_manager_slots``)
     - ``rd_postamble_fall_8``, 7 sectors
     - Fails: the fifth cut gate finds no sample slot and reports ``OVERRUN``, and the two full
       sectors after it fail too
   * - ``OVERRUN`` reported as ``GATE_ERROR`` at the frame end (``crz_format``)
     - ``rd_overrun_8``, 6 sectors
     - Fails: sector 5 reports ``GATE_ERROR`` and no sector reports ``OVERRUN``

Build and proof settings
~~~~~~~~~~~~~~~~~~~~~~~~

The changes below were measured one at a time on the shared machine (load average 9 to 20), with
``/usr/bin/time`` around the command named in the last column and ``ccache`` empty or disabled.
Where two settings are compared, both ran side by side in fresh clones with their own empty
``CCACHE_DIR``, so that they saw the same load.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Change
     - Before
     - After
     - Measured by
   * - ``fdts`` proof: the vote and decision tasks on Bitwuzla instead of Yices, with the same
       modes and depths
     - 158 CPU s (``decision_a`` 55, ``decision_b`` 75, ``vote`` 8), and 171 CPU s in the
       side-by-side run
     - 45 CPU s (``decision_a`` 6, ``decision_b`` 9, ``vote`` 3), and 49 CPU s side by side,
       every task passed
     - ``sby -f fdts.sby`` with the tasks of ``make formal``, each task alone on both solvers,
       and both setups side by side

``make formal`` took 527 CPU s before this change and 591 CPU s after it, in two runs at different
loads (the second beside two test runs), with 8 passed and 0 failed both times. The whole target
therefore does not show the saving, and the side-by-side run of the proof does. Its other proofs
took, alone: ``mgr_slots`` 180 CPU s, ``fmt_mutant_m37`` 128 (of which 53 in Yosys before the
solver), ``sd_pm`` 76, ``modcode`` 35, ``mgr_desc_order`` 34, ``control_banks`` 3 and
``status_judge`` 1. SymbiYosys prints an "Elapsed process time" for each task that counts the
tasks that run beside it, so the CI log overstates the proofs (1,882 s summed over the tasks
of the last full run, against 68 CPU s measured for all of ``sd_pm``).

A planted fault whose pattern names several tests now starts with the test that killed it when
``dv/bin/costs.tsv`` was last recorded. The killers of the 13 such rows that ran (M05, M09, M10,
M13, M14, M16, M21, M24, M26, M32, M33, M36 and M38) were recorded with ``--record-costs``. Their
saving was not measured on a cold ``ccache``, and the figures of those lines come from a warm one.

A profile of the 8-lane whole-chip binary with coverage, built with one compiler call per
generated file (``--output-groups 0``) so that each file could be timed, gave these figures:

.. list-table::
   :header-rows: 1

   * - Step
     - CPU time
   * - Verilator
     - 79 s
   * - Design and bench code at ``-O1`` (79 files, 100 MB)
     - 665 s
   * - One-time code without optimization (117 files, 66 MB)
     - 208 s
   * - The two precompiled headers
     - 18 s
   * - Verilator runtime and C models
     - 33 s
   * - Whole build (``--output-groups 0``)
     - 1,008 s, against 1,044 s with the two default groups in the last full run
   * - Seeds of ``ctl_gates_8``, ``rd_status_lost_8`` and ``rd_throughput_8``
     - 28 s, 250 s and 74 s, all passed

Three files hold the initial blocks of ``crz_rd_tb``, whose tasks Verilator inlines into a few
coroutines (the largest has 48,000 lines). They take 268 CPU s at ``-O1``, and the largest alone
172 to 181 s. Verilator cannot keep these tasks out of line, because they use the variables of the
module (``no_inline_task`` is refused as impure). The coverage tables take 60 CPU s of the
one-time code. The build passes no ``-g``, so ``-fno-var-tracking`` has nothing to remove, and
``clang`` is not installed, so it was not tried.

These settings were tried and left out:

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Change
     - Result
     - Measured by
   * - The three bench files of the whole-chip binary compiled without optimization
     - their compile 268 to 45 CPU s, but the seeds of ``ctl_gates_8`` 28 to 52 CPU s,
       ``rd_status_lost_8`` 250 to 350 and ``rd_throughput_8`` 74 to 86, all passed. The binary
       runs 36 seeds, so the saving is lost many times over
     - the profiled build, its three objects compiled again, and the seed run on both binaries
   * - Other options on the largest bench file
     - ``-O1`` 166 CPU s, ``-fno-inline-functions-called-once`` 164, ``-fno-tree-sra`` 175,
       ``-Og`` 97 (seeds not measured)
     - the file compiled alone
   * - Unit binaries at ``-Og``
     - ``ldpc_decoder`` build and seed 274 + 25 against 210 + 101 CPU s at ``-O0``,
       ``sd_replay_8`` 125 + 10 against 96 + 40. The manager and format binaries with their 36
       tests, at ``-Og`` with the bench files at ``-O0`` and one compiler call per file, took 708
       CPU s against 667 at ``-O0`` with the default groups (builds 420 against 255, seeds 288
       against 410). Against ``-O0`` with one call per file (next row) the builds took 420 against
       438 and the seeds 288 against 463, so ``-Og`` may pay for these binaries. That needs the
       bench files apart and was not measured with the default groups
     - ``run_tests.py --coverage`` in clones side by side, and each build alone
   * - ``--output-groups 0`` for unit binaries, one compiler call per generated file, so that a
       planted fault recompiles only the files that it changes
     - the four manager and format binaries took 438 CPU s against 255 with ``ccache`` on (not
       profiled, possibly ``ccache`` hashing the precompiled header for every call). Without ``ccache`` the ``mgr_basic`` build was
       81 to 89 CPU s against 78 to 80. The eight planted faults on these binaries took 269 CPU s
       against 258, each clone with the ``ccache`` of its own test run
     - ``run_tests.py --coverage`` on the 36 tests and ``run_mutants.py`` on M05, M13, M16, M21,
       M26, M32, M38 and M41, in two clones side by side
   * - Verilator on one thread (``--verilate-jobs 1``, the compile still at ``-j 2``)
     - ``ldpc_decoder`` 64.2 CPU s against 64.3
     - ``verilator`` without the build, both side by side
   * - ``mgr_slots`` bounded check on other engines (the depth of 15 kept)
     - ``abc bmc3`` 153 CPU s, ``smtbmc bitwuzla`` 216 s, ``smtbmc yices`` and ``smtbmc
       boolector`` stopped after 5 and 20 CPU-minutes
     - ``sby`` of the task alone

Coverage
--------

``make test`` builds every unit and top-level test with line coverage and the bound cover modules
of ``dv/coverage``, and every passing seed writes its own data file to ``build/coverage/data``.
The 4-lane whole-chip binary counts the logic that only the 4-lane build has, such as the shared
soft-detector instance. ``make coverage`` merges the data and fails if a selected seed left no data file, if
an RTL file with an ``always`` block has no data, if lines or branches fall below 90 %, if a cover
point of ``doc/verification.rst`` is missed, or if a cover module holds an assertion that
``doc/verification.rst`` does not name with its reason. An assertion in a cover module stands for a
case that cannot occur. The exclusions are in ``dv/coverage/exclusions.vlt``,
each with its reason, and the report prints them. You can choose other tests with
``COVERAGE_TESTS`` (a regular expression over the test folders) on both targets, and
``python3 dv/coverage/report.py --by-test`` names the tests that reach each cover point.

A coverage build replaces the plain build of its test, so CI pays the coverage overhead once
instead of running the suite a second time. The overhead was measured on cold builds (no
``ccache``) of the same three tests, first plain and then with coverage, with
``python3 dv/bin/run_tests.py '<tests>' --no-cache --jobs 2`` and the same command with
``--coverage``, on the shared machine under load:

.. list-table::
   :header-rows: 1

   * - Step
     - Plain
     - Coverage
     - Increase
   * - ``dv/unit/fe_defect_4`` build
     - 51 CPU s
     - 63 CPU s
     - +24 %
   * - ``dv/unit/mgr_basic`` build
     - 79 CPU s
     - 104 CPU s
     - +32 %
   * - ``dv/top/rd_replay_8`` build (one binary for 23 tests)
     - 616 CPU s
     - 791 CPU s
     - +28 %
   * - ``dv/top/rd_replay_8`` seed 1
     - 53 CPU s
     - 65 CPU s
     - +23 %
   * - All of the above
     - 13.3 CPU min
     - 17.1 CPU min
     - +29 %


Every top-level test now builds with coverage, because the tests of one lane count share one
binary, so the coverage overhead is paid once per lane count and the 4-lane-only logic, such as
the shared soft-detector instance, is counted. In the last ``.ci/run`` the coverage report merged
212 data files and gave 99.1 % of lines (2,627 of 2,652) and 97.3 % of branches (1,585 of 1,629),
with 86 of 86 cover points hit and the two cover-module assertions named in the test plan.

``make mutants`` runs the 31 rows of ``dv/mutants/mutants.tsv``, every unit's own tests now
passing. Row M39 left the table because the continuous-fit acquisition removed its line, and row
M20 because the sync correlator now counts transition bits and its line is gone. Row M41 replaces
M20 on the new logic. It erases a transition bit only when both of its code bits are erased, and
``fmt_mark_b_8`` kills it. The format rows alone were run after that change
(``python3 dv/mutants/run_mutants.py M13 M37 M41``), with M13 and M41 killed. In the last full run,
with 31 rows before M20 left, 30 rows were killed and M37 survived. M37 has since been proved
equivalent to the design by ``fmt_mutant_m37`` in ``make formal`` (:doc:`verification`, Proofs),
so the runner counts it from ``dv/mutants/equivalent.tsv`` and no longer runs its tests. The
runner refuses a row whose test is listed as failing, and it counts a test stopped after a
failing seed as a kill.

