# Cierzo-RDC

Cierzo-RDC is the digital read channel of a nearline disk-drive SoC, written in SystemVerilog. It
takes 6-bit ADC samples at 8 or 4 samples per clock (3.4 or 1.7 GS/s at 425 MHz), closes the gain
and timing loops on FDTS/DF decisions, detects with a windowed noise-predictive SOVA and corrects
4 KiB sectors with a layered QC-LDPC decoder that iterates with a second detector pass. It also
contains the write path (CRC-32, a rate-16/17 modulation code, the LDPC encoder, NRZI precoding
and write precompensation), APB4 control with zone tables, and statistics.

```
              +------------------------------ crz_core -------------------------------+
 adc_data --->| frontend -> equalizer -> fdts --+--> format --> soft detector (live)  |
 gain code <--| gain loop <---------------------+      |            |                 |
 phase code <-| timing loop <-------------------+      v            v                 |
 ta flag <----|                                   sector manager <- LLRs              |
              |                                 samples | jobs ^  | replay            |
              |                                         v      |  v                   |
              |                                  LDPC decoder   soft detector (replay) |
              |                                         |                             |
 read AXIS <--|                                    read output --> status merge ------|--> status AXIS
 write AXIS ->| write path: CRC, modulation, LDPC encoder, buffer, serializer,        |
 wr_nrz <-----|             precoder, precompensation -------------------------------|--> status merge
 APB, irq <-->| control: registers, zone banks, statistics        gate qualification |<-- rd_gate, wr_gate
              +-----------------------------------------------------------------------+
```

Two tops share one RTL tree: `crz_rdc8` (8 lanes, two soft-detector instances) and `crz_rdc4`
(4 lanes, one shared instance). The specification is in `doc/` (reStructuredText), starting at
`doc/index.rst`; the ports and registers are in `doc/interface.rst` and `doc/registers.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, with `.f` file lists (`rtl/crz_rdc8.f`, `rtl/crz_rdc4.f`) |
| `dv/` | testbenches, C reference models, proofs (`dv/formal`), planted faults (`dv/mutants`) |
| `doc/` | specification and user guide |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/` | register header |

## Running the checks

The test command is `make ci`, which runs the `lint`, `test`, `coverage`, `elab`, `formal` and
`mutants` targets and ends with a line `N passed, N failed`. `.ci/run` installs what is missing
and calls it. Each target can also be run alone, except that `make coverage` reads the data that
`make test` leaves. Tests are built with Verilator through `ccache` when it is installed, and the
runner starts the longest builds and seeds first. `make acq` (the full acquisition sweep),
`make acq_model` (the same sweep on the C read model alone) and `make accuracy` run outside CI, as
do `make synth`, `make -C syn synth-units` and `make pnr`, which run the OpenROAD flow.

## Features in this release

- Both builds, `crz_rdc8` and `crz_rdc4`, from one tree, with every unit of the architecture
  instantiated at its final boundary.
- Write path: CRC-32, a table-free rate-16/17 enumerative modulation code (MTR 4, k 14, I 15 at
  its output), the systematic QC-LDPC encoder, a two-slot sector buffer with gate and packet
  pairing, serializer, NRZI precoder and pattern-dependent precompensation. A write status that
  finds its 4-entry queue full is dropped with a sticky interrupt cause and a statistics count.
- Read path: front end with DC offset loop, asymmetry correction and asperity and dropout
  detection; gain and timing loops with feed-forward acquisition on the preamble (a coarse
  quadrature window for the zero-phase start, then a least-squares fit of phase and frequency
  refreshed every clock over the preamble and gap field, and a gain averaged over the early
  windows and read against the applied code),
  then a zero-forcing AGC and a Mueller-Muller second-order timing loop on FDTS/DF decisions,
  with holds on defects; 10-tap equalizer per lane with factory taps and constrained LMS
  adaptation; FDTS/DF with tree depth 2; windowed 16-state NP-SOVA with 6 engines per instance;
  format unit with two sync marks and a late window.
- Detector-decoder iteration: sector manager with sample, LLR and a-priori buffers,
  earliest-deadline jobs, deadline stop, replay and second global iteration, erasure pointers
  that zero the LLRs inside each flagged range, a read-stall rule under which a stalled read port
  never makes a sector uncorrectable, and re-decode of the retained sector at the lowest
  priority; layered normalized min-sum LDPC decoder (our own code, Z = 256, rate 0.901) with two
  APP buffers, so the load and write-out of one job overlap the iterations of the other; read
  output with modulation decoding and CRC check. A read status that finds the manager's
  16-entry descriptor queue full is dropped with its sector, with a sticky interrupt cause and a
  statistics count.
- APB4 control with 16 zones shadowed into two banks, live loop state and tap readback,
  statistics with snapshot-and-clear, and an interrupt. The register header is `sw/crz_regs.h`,
  generated from `sw/crz_regs.yaml`.

The acquisition was redesigned around the continuous fit, and its sweep, jitter and slip figures
below belong to the earlier design until `make acq` and `make slips` are run on it. Most read tests now run with the loops closed, and the few that still hold
them through the control register are named in `doc/known_issues.rst`, with every failing check
and unmet target.

## Measured results

Figures measured in the testbench channel (user density 2.0, 23 dB SNR, target [3, 0, -3]) or by
the flow, each with the make target that measured it.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Back-to-back read sectors, 8 lanes, loops closed | 5 of 5 good, none dropped | no dropped sector | `make test` (`dv/top/rd_throughput_8`) |
| Back-to-back read sectors, 4 lanes, loops closed | 3 of 3 good, none dropped | no dropped sector | `make test` (`dv/top/rd_throughput_4`) |
| Sector with a 128-bit erasure burst | decodes good in both builds | decodes | `make test` (`dv/top/rd_erasure_burst_8`, `rd_erasure_burst_4`) |
| Decoder iteration | 442 clocks, 10.26 iterations per 4,888-clock sector time | at least 9 | `make test` (`dv/unit/ldpc_decoder`) |
| Decoder job | 355 + 442 n clocks alone; back-to-back jobs of 4 iterations 1,809 clocks apart | little more than the iterations | `make test` (`dv/unit/ldpc_decoder`) |
| Second-pass iterations, every sector failing its first pass | 3 at 8 lanes, 14 at 4 lanes | 3 at 8 lanes, at least 4 at 4 lanes | `make test` (`dv/top/rd_deadline_8`, `rd_deadline_4`) |
| Sector encoding time | 1,060 clocks | about 1,100 | `make test` (`dv/unit/write_encode_time`) |
| Fixed point against floating point at BER 1e-5 (Du 2.0, target [3, 0, -3], detector BER before the decoder, zones loaded as `doc/units/equalizer.rst` states) | 0.32 dB with the gain and timing loops held (floating point 23.11 dB, fixed point 23.43 dB); 1.37 dB with the loops closed (fixed point 24.48 dB), because about one sector in 76 slips | within 0.5 dB | `make accuracy ACCURACY_ARGS=--hold-loops` and `make accuracy` (`dv/accuracy/accuracy.rst`) |
| Acquisition in a 160-bit preamble, 8 lanes | earlier design: 27 of 45 sweep points locked, 43 of 45 sectors good, 1 slip | every point locked and good, +-1000 ppm, +-6 dB | `make acq` |
| Acquisition in a 160-bit preamble, 4 lanes | earlier design: 39 of 45 sweep points locked, 43 of 45 sectors good, no slip | every point locked and good, +-1000 ppm, +-6 dB | `make acq` |
| Residual timing jitter | earlier design: 1.08 to 11.81 % T RMS at 8 lanes (1.08 to 2.38 % in every good sector), 0.98 to 2.06 % T RMS at 4 lanes (0.98 to 1.37 % in every good sector) | under 3 % T RMS | `make acq` |
| Equalizer LMS from detuned taps (unit) | MSE 10.25 to 10.82 after adaptation against 23.1 to 80.3 with the detuned taps held, noise variance 10 | below 12.5 | `make test` (`dv/unit/eq_lms_8`, `eq_lms_4`) |
| Equalizer LMS at the top level, one sector's samples replayed | MSE 324.5 adapted against 326.2 with the factory taps and 437.9 with the detuned taps held; 48 detector errors against 108 (8 lanes), 22 against 104 (4 lanes) | within 0.5 dB of the factory MSE, fewer errors than the detuned taps | `make test` (`dv/top/rd_lms_converge_8`, `rd_lms_converge_4`) |
| `crz_mod_encoder` layout, ASAP7, 425 MHz | 2,652 cells, setup slack +1,197 ps (slow) and +1,430 ps (fast), hold slack +14 ps and +22 ps, no DRC | no negative slack | `make pnr` (`pnr-crz_mod_encoder`) |
| `crz_mod_decoder` layout, ASAP7, 425 MHz | 2,572 cells, setup slack +1,110 ps (slow) and +1,374 ps (fast), hold slack +28 ps and +23 ps, every net routed, no DRC | no negative slack | `make pnr` (`pnr-crz_mod_decoder`) |
| `crz_fdts` 8-lane layout, ASAP7, 425 MHz | 27,099 cells after synthesis, worst setup slack +439 ps and no negative slack after global routing; detailed routing not completed in two runs (the second stopped after about an hour in its first optimization pass, at 5,986 violations from 7,984) | no negative slack, no DRC | `make pnr` (`pnr-crz_fdts_syn`), stopped in detailed routing |
| Unit synthesis of `crz_rdc8`, ASAP7, 425 MHz, slow corner before placement | every unit passes: `misc` (least slack +698 ps), `datapath` (+1,004 ps), `decoder` (+991 ps), `manager` (+78 ps), and every part of the soft detector with one engine synthesized on its own (+1,009 ps) | no negative slack | `make -C syn synth-units BLOCK=crz_rdc8` |
| Unit synthesis of `crz_rdc4`, ASAP7, 425 MHz, slow corner before placement | every unit passes: `misc` (least slack +662 ps), `datapath` (+1,060 ps), `decoder` (+1,017 ps), `manager` (+78 ps), and every part of the soft detector with one engine synthesized on its own (+988 ps) | no negative slack | `make -C syn synth-units BLOCK=crz_rdc4` |

### Synthesis by unit

The full design does not fit in the machine's memory. A flattened `make synth` of `crz_rdc8` ran
out of the 24 GB in technology mapping (20.8 GB when it was stopped), and a hierarchical one ran
out after technology mapping (17.5 GB, with a test run beside it). Each build is therefore
synthesized in groups of units by `make -C syn synth-units BLOCK=crz_rdc8` (or `crz_rdc4`), from
the same config and SDC, at full size and 425 MHz. The groups are listed in `syn/Makefile`, and
the target ends with the table of every group.

A group is synthesized in the real top, so each unit keeps the parameters of its build. Every unit
outside the group is replaced by a stub (`syn/unit_stub.tcl`) that registers an XOR fold of its
inputs into each of its outputs, so the logic on the synthesized side of the boundary is kept. Note
what this leaves untimed: a path from a unit into a stubbed unit is timed only up to the stub
register, and a path out of a stubbed unit starts at a stub register, so the logic on the far side
of every boundary between groups is not timed. Paths between two units of one group are timed in
full. Each run is limited to 14 GB of address space (`SYNTH_MEMORY_CAP`), so a run that outgrows
it stops instead of taking the machine. Technology mapping uses the flow's area script
(`ABC_AREA=1`), because the speed script needed over 15 minutes for the smallest group on the
shared machine.

The report gives, for each unit (the first `u_` level below `u_core`), the cells and the worst
setup slack at the slow corner (WC) before placement, with the start and end points of that path.
Only data pins are timed, because the reset net is not buffered before placement. The row `top`
counts the cells of `crz_core` outside the units and ends at the output ports. It is listed for
the `misc` groups only, because in every other group its worst path starts at a stub register. The
slack is read against the full 2,353 ps period with 40 ps of setup uncertainty and no exception.
You can run some of the groups with `GROUPS` (for example `GROUPS="datapath manager"`) and keep
the table of an earlier run by giving each run its own `UNIT_TABLE`, because the target empties
the table it writes.

| Build | Group | Unit | Cells | WC setup slack (ps) | Worst path |
|---|---|---|---|---|---|
| `crz_rdc8` | misc | `top` | 3,007 | +1,264 | `u_read_output/u_fifo/read_ptr[0]/Q` to `m_axis_rd_tdata[8]` |
| `crz_rdc8` | misc | `u_control` | 18,147 | +946 | `paddr[0]` to `u_control/u_zones.u_table/g_macro.g_row[0].g_col[0].g_256x32.u_macro/addr_in[0]` |
| `crz_rdc8` | misc | `u_format` | 56,145 | +884 | `u_format/s4_base[3]/Q` to `u_format/request_ctx[286]/D` |
| `crz_rdc8` | misc | `u_frontend` | 29,676 | +1,180 | `u_frontend/u_defect/sample_r[0][7]/Q` to `u_frontend/u_defect/ta_hits[0][1]/D` |
| `crz_rdc8` | misc | `u_gain_loop` | 1,501 | +1,723 | `u_loop_acq/est.sector_bank/Q` to `u_gain_loop/difference[13]/D` |
| `crz_rdc8` | misc | `u_gate` | 64 | +1,591 | `rd_gate` to `u_gate.rd_level/D` |
| `crz_rdc8` | misc | `u_loop_acq` | 6,087 | +1,368 | `u_loop_acq/cordic[1][23]/Q` to `u_loop_acq/cordic[2][27]/D` |
| `crz_rdc8` | misc | `u_loop_error` | 18,461 | +1,518 | `u_loop_acq/dec_index_reg[2]/Q` to `u_loop_error/gain_shift_pipe[0][0]/D` |
| `crz_rdc8` | misc | `u_read_output` | 24,740 | +1,224 | `u_read_output/u_decode_first/stage_state[2]/Q` to `u_read_output/u_crc/remainder_q[22]/D` |
| `crz_rdc8` | misc | `u_status_merge` | 66 | +1,387 | `m_axis_st_tready` to `u_status_merge.out.status[0]/D` |
| `crz_rdc8` | misc | `u_timing_loop` | 9,651 | +1,055 | `u_gate.rd.gate/Q` to `u_timing_loop/applied[20]/D` |
| `crz_rdc8` | misc | `u_write_path` | 130,213 | +698 | `s_axis_wr_tvalid` to `u_write_path/u_crc/remainder_q[24]/D` |
| `crz_rdc8` | decoder | `u_decoder` | 627,527 | +991 | `u_decoder/issue_count[7]/Q` to `u_decoder/u_app/g_buffer[0].g_bank[0].g_slice[8].u_bank/g_macro.g_row[0].g_col[0].g_64x28.u_macro/addr_in[0]` |
| `crz_rdc8` | datapath | `u_equalizer` | 191,165 | +1,215 | `u_frontend.out_bits[0]/Q` to `u_equalizer/product[0][895]/D` |
| `crz_rdc8` | datapath | `u_fdts` | 48,417 | +1,004 | `u_equalizer/eq.tag[7]/Q` to `u_fdts/u_const/square[0][8]/D` |
| `crz_rdc8` | manager | `u_sector_manager` | 322,127 | +78 | `u_sector_manager/u_live_write/c_slot[0]/Q` to `u_sector_manager/u_llr/g_slot[2].u_parity/g_macro.g_row[0].g_col[0].g_64x28.u_macro/we_in` |
| `crz_rdc4` | misc | `top` | 4,919 | +1,264 | `u_read_output/u_fifo/read_ptr[0]/Q` to `m_axis_rd_tdata[8]` |
| `crz_rdc4` | misc | `u_control` | 18,219 | +946 | `paddr[0]` to `u_control/u_zones.u_table/g_macro.g_row[0].g_col[0].g_256x32.u_macro/addr_in[0]` |
| `crz_rdc4` | misc | `u_format` | 45,686 | +978 | `u_format/s4_base[1]/Q` to `u_format/request_ctx[100]/D` |
| `crz_rdc4` | misc | `u_frontend` | 17,743 | +1,105 | `u_frontend/u_defect/sample_r[0][1]/Q` to `u_frontend/u_defect/ta_hits[0][2]/D` |
| `crz_rdc4` | misc | `u_gain_loop` | 1,422 | +1,747 | `u_gain_loop/accumulator[14]/Q` to `u_gain_loop/accumulator[10]/D` |
| `crz_rdc4` | misc | `u_gate` | 64 | +1,591 | `rd_gate` to `u_gate.rd_level/D` |
| `crz_rdc4` | misc | `u_loop_acq` | 5,961 | +1,382 | `u_loop_acq/cordic[0][31]/Q` to `u_loop_acq/cordic[1][27]/D` |
| `crz_rdc4` | misc | `u_loop_error` | 9,475 | +1,475 | `u_loop_acq/dec_index_reg[0]/Q` to `u_loop_error/gain_shift_pipe[0][0]/D` |
| `crz_rdc4` | misc | `u_read_output` | 24,819 | +1,224 | `u_read_output/u_decode_first/stage_state[2]/Q` to `u_read_output/u_crc/remainder_q[22]/D` |
| `crz_rdc4` | misc | `u_status_merge` | 66 | +1,344 | `m_axis_st_tready` to `u_status_merge.out.status[0]/D` |
| `crz_rdc4` | misc | `u_timing_loop` | 7,174 | +1,121 | `u_gate.rd.gate/Q` to `u_timing_loop/applied[22]/D` |
| `crz_rdc4` | misc | `u_write_path` | 130,487 | +662 | `s_axis_wr_tvalid` to `u_write_path/u_crc/remainder_q[26]/D` |
| `crz_rdc4` | decoder | `u_decoder` | 626,734 | +1,017 | `u_decoder/u_jobs/_3168_/Q` to `u_decoder/u_app/g_buffer[0].g_bank[0].g_slice[8].u_bank/g_macro.g_row[0].g_col[0].g_64x28.u_macro/addr_in[0]` |
| `crz_rdc4` | datapath | `u_equalizer` | 99,480 | +1,281 | `u_frontend.out_bits[0]/Q` to `u_equalizer/product[0][589]/D` |
| `crz_rdc4` | datapath | `u_fdts` | 27,218 | +1,060 | `u_equalizer/eq.tag[7]/Q` to `u_fdts/u_const/square[0][8]/D` |
| `crz_rdc4` | manager | `u_sector_manager` | 283,059 | +78 | `u_sector_manager/u_live_write/c_slot[0]/Q` to `u_sector_manager/u_llr/g_slot[2].u_parity/g_macro.g_row[0].g_col[0].g_64x28.u_macro/we_in` |

Every unit of both builds meets 425 MHz at the slow corner before placement. The least slack of
the `misc` group (+698 ps in `crz_rdc8`, +662 ps in `crz_rdc4`) is on the CRC of the write path
behind the `s_axis_wr_tvalid` port budget. The worst equalizer path starts at the stub register
that stands in for the front end, so the front end's own output logic is not part of it.

The `decoder` group failed by 1,516 ps and then, after the issue look-ahead, by 2,702 ps, on the
address pins of the check-state RAM and the APP banks. Each of those nets drove 74 to 91 macro
pins with no buffer before placement. The check-state RAM and every APP bank are now split into
slices of eight to ten macros, and each slice has its own registered copy of its addresses and
controls, loaded one clock ahead from the next-state values, so no clock count changed. The worst
path now runs from the issue logic through the issue decision to the port choice of one APP
slice, with +991 ps in `crz_rdc8` and +1,017 ps in `crz_rdc4`. Each decoder run took about an
hour and peaked at 2.8 GB in Yosys.

The `manager` group failed by 515 ps in `crz_rdc8` and by 420 ps in `crz_rdc4` through the
earliest-deadline pick, the cap multiply and the margin compare in one clock. The slot table now
registers the stop-time order of every pair of LLR slots, the clocks left before each stop time
and each slot's first-pass need one clock ahead, from the next stop times and contexts, so the
pick only selects registered bits and `first_ext` compares two registers. With that cut alone
`crz_rdc8` still failed by 201 ps, from the state of the erase engine through the strobe decode
and the column compare into an address pin of the parity macros of an LLR slot, so the erase
engine also registers its strobes and one macro select per LLR slot a clock ahead. No decision
moves by a clock (sector manager page). Both builds now pass with +78 ps, the worst path ending at
the write enable of a parity macro.

The rows come from these runs, each with `NUM_CORES=2` and a memory cap of 5 to 6 GB: `misc` of
both builds on the present tree, `decoder` of `crz_rdc8` before the read status drop was added to
the manager (no decoder change since), `decoder` of `crz_rdc4` on the tree with that drop,
`manager` of `crz_rdc8` on the present tree, and `manager` of `crz_rdc4` with both cuts but
before the slot table interface and the read status drop. The
`datapath` rows were measured before the loop error moved into `u_loop_error`, and the equalizer
and FDTS RTL has not changed since. The runs peaked at 0.6 GB (`crz_rdc4` `datapath`) to 2.8 GB
(`decoder`) in Yosys.

#### Soft detector

Each soft detector holds six engines, and every engine of an instance is the same
`crz_sd_engine` with the same parameters (`LANES` and `SHARED` of the instance). The engine
number is used only by the routing logic in `crz_soft_detector`. The slang front end still makes
a module of each copy, and mapping them one by one had not finished after 60 minutes. The `live`
and `replay` groups therefore stub every engine below a kept unit as well (`GROUP_live_PARTS` in
`syn/Makefile`, read by `syn/unit_stub.tcl`), and `synth-units` first synthesizes one engine of
the build on its own in `syn/wrappers/crz_sd_engine_syn.sv` (`make -C syn synth-engine
BLOCK=crz_rdc8`, with `LANES 8 SHARED 0`, or `BLOCK=crz_rdc4` with `LANES 4 SHARED 1`). The
wrapper registers every port of the engine, as a stub does, so each path of the engine is timed
from a flop to a flop over the full period. Nothing is reduced: the engine keeps its full widths,
and the detector keeps its six engines as stubs. The rows named `engine` come from this run.
`u_bmu`, `u_acs` and `u_sova` are the engine's own submodules, and `top` holds the rest of the
engine (window stores, sample read and LLR stores) with the wrapper registers. The detector
rows (`u_live_detector`, `u_replay_detector`, `u_detector`) hold the dispatch, routing and reorder
logic and the six engine stubs.

Every output of an engine is a register except the LLR read (`rd_llr`), so two kinds of path
cross the cut and are timed only in two pieces. The first runs from the dispatch through the
routing compare into an engine's store write, store state and window start. The second runs from
the reorder row pointer through an engine's LLR read multiplexer into the reorder output
register. The detector run times each up to the stub register, and the engine run times each
from the wrapper register.

| Build | Group | Unit | Cells | WC setup slack (ps) | Worst path |
|---|---|---|---|---|---|
| `crz_rdc8` | engine | `top` | 39,768 | +1,509 | `half_end[0]/Q` to the port `half_end[0]` (wrapper) |
| `crz_rdc8` | engine | `u_bmu` | 174,637 | +1,411 | `u_bmu/weight5[6]/Q` to `u_bmu/weighted6[41]/D` |
| `crz_rdc8` | engine | `u_acs` | 29,304 | +1,295 | `u_bmu/out_tag[28]/Q` to `u_acs/pm[129]/D` |
| `crz_rdc8` | engine | `u_sova` | 103,044 | +1,009 | `u_acs/pm[7]/Q` to `u_sova/group_rel9[1][10]/D` |
| `crz_rdc8` | live | `u_live_detector` | 3,636 | +1,650 | `u_reorder/rd_engine[0]/Q` to the stub of `g_engine[0].u_engine` |
| `crz_rdc8` | replay | `u_replay_detector` | 3,964 | +1,631 | `u_dispatch.offset[0]/Q` to the stub of `g_engine[4].u_engine` |
| `crz_rdc4` | engine | `top` | 38,976 | +1,509 | `half_end[0]/Q` to the port `half_end[0]` (wrapper) |
| `crz_rdc4` | engine | `u_bmu` | 174,491 | +1,418 | `u_bmu/weight5[39]/Q` to `u_bmu/weighted6[1193]/D` |
| `crz_rdc4` | engine | `u_acs` | 27,826 | +1,299 | `u_bmu/out_tag[28]/Q` to `u_acs/pm[65]/D` |
| `crz_rdc4` | engine | `u_sova` | 103,797 | +988 | `u_acs/pm[4]/Q` to `u_sova/group_rel9[3][10]/D` |
| `crz_rdc4` | live | `u_detector` | 4,422 | +1,666 | `u_dispatch.window[1]/Q` to the stub of `g_engine[0].u_engine` |

The rows were measured by the two steps that `synth-units` runs for these groups, one at a
time: `make -C syn synth-engine BLOCK=crz_rdc8` (or `crz_rdc4`) and `make -C syn synth-group
BLOCK=crz_rdc8 GROUP=live` (`GROUP=replay`, and `GROUP=live` for `crz_rdc4`), with
`SYNTH_MEMORY_CAP=9000000` and `NUM_CORES=2`.

Every part of the soft detector meets 425 MHz at the slow corner before placement in both
builds. The least slack is in the reliability unit (+988 ps in `crz_rdc4`, +1,009 ps in
`crz_rdc8`), on the path from the path metrics through the subtractions and the three compares
that find the best state of each group. The worst path into the add-compare-select metrics starts
at the window start flag of the branch metric unit and keeps +1,295 ps. The worst `top` path ends
at a wrapper output port, so every path that ends in the engine's own logic outside its
submodules has at least +1,509 ps. One engine with its wrapper is about 346,000 cells, so the six
engines of an instance are about 2.1 million cells, and `crz_rdc8` holds two instances. The engine runs took 20 and 30 minutes
on the shared machine and peaked at 2.9 GB in Yosys. The detector runs peaked at 0.2 GB.

### Area by unit

The unit synthesis also gives the size of every unit. For each unit, `syn/report.tcl` counts the
standard cells and adds up their area, and it counts the macros and their area apart. Areas are
the cell and macro outlines of the LEF views in um^2, without the 2 um macro halo. The slack is
the worst setup slack at the slow corner (WC) before placement, read as in the synthesis by unit
above. Each stubbed engine of a soft detector is left out of its detector's row and counted in
the report (`parts`). One engine is synthesized on its own, and its rows (`engine`) count once for
each of the six engines of a detector. The row `top` holds the logic of `crz_core` outside the
units. It is taken from the `misc` group only, so that it is counted once.

You get the table of a build with `make -C syn synth-units BLOCK=crz_rdc4` (or `crz_rdc8`) and
`SYNTH_MEMORY_CAP=9000000`. The rows below come from that target, run one group at a time with
`GROUPS` and `NUM_CORES=2` on the present tree, each group run waiting for free memory through
`UNIT_RUN`. A group that runs out of memory under the cap is listed as such in the table of the
target, never with zero cells.

| Build | Group | Unit | Cells | Cell area (um^2) | Macros | Macro area (um^2) | WC setup slack (ps) |
|---|---|---|---|---|---|---|---|
| `crz_rdc8` | misc | `top` | 3,007 | 463 | 0 | 0 | +1,264 |
| `crz_rdc8` | misc | `u_control` | 18,115 | 2,796 | 4 | 1,404 | +1,026 |
| `crz_rdc8` | misc | `u_format` | 55,420 | 7,483 | 0 | 0 | +873 |
| `crz_rdc8` | misc | `u_frontend` | 29,000 | 3,396 | 0 | 0 | +1,260 |
| `crz_rdc8` | misc | `u_gain_loop` | 1,484 | 165 | 0 | 0 | +1,728 |
| `crz_rdc8` | misc | `u_gate` | 64 | 23 | 0 | 0 | +1,591 |
| `crz_rdc8` | misc | `u_loop_acq` | 6,083 | 754 | 0 | 0 | +1,376 |
| `crz_rdc8` | misc | `u_loop_error` | 18,499 | 2,151 | 0 | 0 | +1,522 |
| `crz_rdc8` | misc | `u_read_output` | 24,714 | 3,220 | 2 | 5,586 | +1,216 |
| `crz_rdc8` | misc | `u_status_merge` | 66 | 24 | 0 | 0 | +1,387 |
| `crz_rdc8` | misc | `u_timing_loop` | 9,687 | 1,124 | 0 | 0 | +1,082 |
| `crz_rdc8` | misc | `u_write_path` | 34,519 | 4,182 | 14 | 3,613 | +598 |
| `crz_rdc8` | datapath | `u_equalizer` | 189,352 | 21,294 | 0 | 0 | +1,241 |
| `crz_rdc8` | datapath | `u_fdts` | 49,023 | 5,366 | 0 | 0 | +1,004 |
| `crz_rdc8` | manager | `u_sector_manager` | 321,908 | 36,734 | 219 | 179,561 | +78 |
| `crz_rdc8` | engine | `top` | 39,768 | 5,954 | 0 | 0 | +1,509 |
| `crz_rdc8` | engine | `u_acs` | 29,304 | 3,310 | 0 | 0 | +1,295 |
| `crz_rdc8` | engine | `u_bmu` | 174,637 | 20,051 | 0 | 0 | +1,410 |
| `crz_rdc8` | engine | `u_sova` | 103,044 | 11,127 | 0 | 0 | +1,009 |
| `crz_rdc8` | live | `u_live_detector` (6 engine stubs left out) | 3,481 | 467 | 0 | 0 | +1,650 |
| `crz_rdc8` | replay | `u_replay_detector` (6 engine stubs left out) | 3,790 | 501 | 0 | 0 | +1,631 |
| `crz_rdc4` | misc | `top` | 4,919 | 748 | 0 | 0 | +1,264 |
| `crz_rdc4` | misc | `u_control` | 18,155 | 2,793 | 4 | 1,404 | +967 |
| `crz_rdc4` | misc | `u_format` | 45,315 | 6,224 | 0 | 0 | +960 |
| `crz_rdc4` | misc | `u_frontend` | 17,360 | 2,140 | 0 | 0 | +1,141 |
| `crz_rdc4` | misc | `u_gain_loop` | 1,507 | 168 | 0 | 0 | +1,736 |
| `crz_rdc4` | misc | `u_gate` | 64 | 23 | 0 | 0 | +1,591 |
| `crz_rdc4` | misc | `u_loop_acq` | 5,961 | 760 | 0 | 0 | +1,382 |
| `crz_rdc4` | misc | `u_loop_error` | 9,557 | 1,122 | 0 | 0 | +1,475 |
| `crz_rdc4` | misc | `u_read_output` | 24,709 | 3,213 | 2 | 5,586 | +1,216 |
| `crz_rdc4` | misc | `u_status_merge` | 66 | 24 | 0 | 0 | +1,344 |
| `crz_rdc4` | misc | `u_timing_loop` | 7,245 | 900 | 0 | 0 | +1,129 |
| `crz_rdc4` | misc | `u_write_path` | 34,440 | 4,173 | 14 | 3,613 | +667 |
| `crz_rdc4` | datapath | `u_equalizer` | 96,889 | 10,988 | 0 | 0 | +1,267 |
| `crz_rdc4` | datapath | `u_fdts` | 27,370 | 3,093 | 0 | 0 | +1,060 |
| `crz_rdc4` | manager | `u_sector_manager` | 280,474 | 33,017 | 215 | 166,013 | +78 |
| `crz_rdc4` | engine | `top` | 38,976 | 5,863 | 0 | 0 | +1,509 |
| `crz_rdc4` | engine | `u_acs` | 27,826 | 3,095 | 0 | 0 | +1,299 |
| `crz_rdc4` | engine | `u_bmu` | 174,491 | 20,043 | 0 | 0 | +1,418 |
| `crz_rdc4` | engine | `u_sova` | 103,797 | 11,127 | 0 | 0 | +988 |
| `crz_rdc4` | live | `u_detector` (6 engine stubs left out) | 4,298 | 626 | 0 | 0 | +1,666 |

In `crz_rdc8` one engine with its wrapper registers is 346,753 cells and 40,441 um^2, so the six
engines of a detector are 2.08 million cells and 242,646 um^2. In `crz_rdc4` one engine with its
wrapper registers is 345,090 cells and 40,128 um^2, so the six engines of a detector are 2.07
million cells and 240,769 um^2.

The `decoder` group was not run in either build, because each run takes about an hour and the
runs are made one at a time on the shared machine, so this table has no row for `u_decoder`.

The report step of the `live` group of `crz_rdc4` failed on a quoting error in `syn/report.tcl`
and was run again on the same synthesis after the fix.

#### Write path

The write path was 129,766 cells and 16,508 um^2 of standard cells in `crz_rdc8`, about five
times the read output. The rows below were measured on a group of only `u_write_path` (`make -C
syn synth-group BLOCK=crz_rdc8 GROUP=write GROUP_write=u_write_path SYNTH_MEMORY_CAP=9000000`),
with the cells of each module from the Yosys statistics of the same run. Two parts held most of
it. The LDPC encoder kept the 15 syndrome rows of 256 bits in flops and added the three rotated
circulants of a block column to them in one clock, through three 256-bit rotators. The two parity
RAMs of 15 words of 256 bits were built from flops, because each is under the 4,096-bit limit of
the RAM wrapper.

A block column completes at most once every 7 clocks, so the encoder now adds one circulant per
clock, by reading the syndrome row, adding the rotated block and writing the row back. The
syndrome rows of the slot being encoded live in a row RAM of 32 words of 256 bits, 16 per slot,
and the solved parity blocks are written over them, so the row RAM also replaces both parity RAMs.
It maps to six `fakeregfile_32x46` macros. The 1,025th code pair of each slot moved into a
register, so that each code RAM takes four `fakeram7_256x34` macros instead of five. A sector now
takes 1,061 clocks to encode (`dv/unit/write_encode_time`), one more than before.

| Module | Cells before | Cells after |
|---|---|---|
| `crz_write_encoder`, without the modulation encoders | 71,002 | 18,691 |
| `crz_mod_encoder`, two instances | 6,824 | 6,838 |
| Parity RAMs, two `crz_ram_sp` of 15 x 256 bits in flops | 42,424 | none |
| Row RAM, `crz_ram_1r1w` of 32 x 256 bits | none | 8 and 6 macros |
| Code RAMs, two `crz_ram_sp` | 732 and 10 macros | 694 and 8 macros |
| `crz_write_serializer` | 5,437 | 5,533 |
| `crz_crc32` | 817 | 817 |
| `crz_write_path`, own logic | 2,540 | 2,298 |
| Write path in total | 129,766 | 34,865 |
| Standard-cell area (um^2) | 16,508 | 4,213 |
| Macro area (um^2) | 3,751 | 3,613 |
| WC setup slack (ps) | +698 | +598 |

The worst path of the write path is the same before and after, from the `s_axis_wr_tvalid` port
through the CRC. The write-path unit tests (`dv/unit/write_path`, `write_path_4`, `write_crc`,
`write_encode_time`, `mod_exhaustive`) and the top-level tests `dv/top/wr_*` and `dv/top/e2e_*`
pass bit for bit against the C model, and the write path's checker holds in all of them.

### Acquisition sweep

`make acq` reads one sector of each build at 23 dB for every combination of frequency offset
(-1000, -500, 0, +500 and +1000 ppm), gain error (-6, 0 and +6 dB) and initial phase (0, +0.25
and -0.45 T from the bit centre), with the loops of `doc/units/loops.rst` closed, and ends with
the table below. A point is locked when the last 8 preamble samples lie within 0.125 T of a bit
centre and the applied gain error is within 1 dB. The jitter is the RMS of the sampling offset
over the data field with its mean removed. `make test` runs four corners of each build
(`dv/top/rd_acq_corners_8`, `rd_acq_corners_4`). The figures are from the third design of the
loops (second and third windows 96 and 192 bits after the first at 8 lanes, estimates divided by
the window distance through constant products) with the late-detection rule of the format unit,
under which a preamble detected in the gap field still searches mark A.

| Lanes | Offset (ppm) | Gain error (dB) | Points locked | Sectors good | Jitter (% T RMS) | Slipped |
|---|---|---|---|---|---|---|
| 8 | -1000 | -6 | 0 of 3 | 3 of 3 | 1.70 to 1.95 | 0 |
| 8 | -1000 | 0 | 0 of 3 | 3 of 3 | 1.26 to 1.50 | 0 |
| 8 | -1000 | +6 | 1 of 3 | 2 of 3 | 1.19 to 3.67 | 0 |
| 8 | -500 | -6 | 1 of 3 | 2 of 3 | 1.25 to 11.81 | 1 |
| 8 | -500 | 0 | 2 of 3 | 3 of 3 | 1.29 to 2.09 | 0 |
| 8 | -500 | +6 | 2 of 3 | 3 of 3 | 1.57 to 2.38 | 0 |
| 8 | 0 | -6 | 3 of 3 | 3 of 3 | 1.24 to 1.76 | 0 |
| 8 | 0 | 0 | 3 of 3 | 3 of 3 | 1.26 to 1.57 | 0 |
| 8 | 0 | +6 | 2 of 3 | 3 of 3 | 1.08 to 1.45 | 0 |
| 8 | +500 | -6 | 3 of 3 | 3 of 3 | 1.29 to 1.37 | 0 |
| 8 | +500 | 0 | 3 of 3 | 3 of 3 | 1.42 to 1.65 | 0 |
| 8 | +500 | +6 | 2 of 3 | 3 of 3 | 1.77 to 2.00 | 0 |
| 8 | +1000 | -6 | 2 of 3 | 3 of 3 | 1.58 to 2.10 | 0 |
| 8 | +1000 | 0 | 1 of 3 | 3 of 3 | 1.22 to 1.87 | 0 |
| 8 | +1000 | +6 | 2 of 3 | 3 of 3 | 1.25 to 1.84 | 0 |
| 4 | -1000 | -6 | 2 of 3 | 3 of 3 | 1.05 to 1.15 | 0 |
| 4 | -1000 | 0 | 3 of 3 | 3 of 3 | 1.04 to 1.27 | 0 |
| 4 | -1000 | +6 | 2 of 3 | 2 of 3 | 1.04 to 2.06 | 0 |
| 4 | -500 | -6 | 3 of 3 | 3 of 3 | 1.20 to 1.25 | 0 |
| 4 | -500 | 0 | 3 of 3 | 3 of 3 | 1.01 to 1.15 | 0 |
| 4 | -500 | +6 | 3 of 3 | 2 of 3 | 1.09 to 1.99 | 0 |
| 4 | 0 | -6 | 3 of 3 | 3 of 3 | 1.09 to 1.18 | 0 |
| 4 | 0 | 0 | 3 of 3 | 3 of 3 | 1.07 to 1.20 | 0 |
| 4 | 0 | +6 | 2 of 3 | 3 of 3 | 1.03 to 1.37 | 0 |
| 4 | +500 | -6 | 3 of 3 | 3 of 3 | 1.09 to 1.11 | 0 |
| 4 | +500 | 0 | 3 of 3 | 3 of 3 | 1.10 to 1.13 | 0 |
| 4 | +500 | +6 | 2 of 3 | 3 of 3 | 0.98 to 1.30 | 0 |
| 4 | +1000 | -6 | 3 of 3 | 3 of 3 | 1.05 to 1.14 | 0 |
| 4 | +1000 | 0 | 2 of 3 | 3 of 3 | 1.07 to 1.33 | 0 |
| 4 | +1000 | +6 | 2 of 3 | 3 of 3 | 1.22 to 1.29 | 0 |

At 8 lanes no frequency estimate reaches the samples before the preamble ends, so at +-1000 ppm
about 0.13 T is left at its end and few of those points lock, although most of their sectors
frame and decode. Every jitter figure above 3 % belongs to a sector that did not decode. The
second design locked 25 and decoded 38 of the 45 points at 8 lanes, and 39 and 43 at 4 lanes,
and the third design before the late-detection rule locked 24 and decoded 42 at 8 lanes. At 4
lanes the third design changes only the rounding of the estimates, and the sweep gives the same
figures as the second.

`make acq_model` runs the same points on the C read model alone, closed on the channel model
(`dv/model/read_acq_sweep.c`), in under a minute. Its noise draw differs from the testbench, so
its counts differ by a few points. With the third loop design and the late-detection rule of the
format unit, it gives 29 locked, 44 good and 1 slip at 8 lanes and 36 locked and 44 good at 4
lanes. `ACQ_ARGS="--seed 2"` draws other noise, and
`build/acq_model/read_acq_sweep 8 full 1 N` traces point N clock by clock (N = 9 x offset index +
3 x gain index + phase index). Over seeds 1 to 4 at 8 lanes and before that rule, the model
detected the preamble run only in the gap field in 102 of 180 sectors, because the preamble
decisions are wrong until the first correction lands. Window A then started after mark A, and the
sector depended on mark B, which got more than 4 FDTS errors in 10 of the 180 sectors (bursts in
its NRZ run of seven ones). The rule searches mark A behind such a detection.

### Gate-level simulation

`make -C syn gls-crz_mod_decoder` and `make -C syn gls-crz_mod_encoder` simulate the synthesized
netlist of a layout block in Icarus, and `make -C syn gls` runs every block of `PNR_BLOCKS` in turn
and fails if any block fails or has no testbench. The target uses the block's layout netlist
`6_final.v` in `build/orfs/<block>/results/asap7/<block>/base/` when a layout exists, and
otherwise `1_2_yosys.v`, the synthesis netlist that `1_synth.odb` is loaded from (this version of
the flow writes no `1_synth.v`). It prints the netlist it took. It runs the flow's synthesis step
only when neither netlist exists, so you must delete the block's flow folder to simulate a newer
synthesis. The cells are the ASAP7 RVT Verilog models and the empty filler models in
`$(FLOW_HOME)/platforms/asap7/verilog/stdcell`, read in place. The flow writes no SDF, so the
run is at zero delay: Icarus is given `-gno-specify`, and every delay in those models is 0 as
well.

The testbench (`syn/gls/crz_gls_mod_tb.sv`) starts from X. Nothing is initialized, and the inputs
are driven X through the 4 clocks of reset, so only `rst_n` can clear a flop. The outputs are
checked at every falling clock edge from the end of reset to the end of the run.

| Check | Fails on |
|---|---|
| `out_valid`, the only control output of both blocks | any value other than 0 or 1 |
| `out_code` or `out_word` while `out_valid` is 1 | any difference from the model, X included |
| `out_valid` with no word in flight | any occurrence |
| words sent and received | an input word left unsent, or a received count that differs |

The stimulus is that of `dv/unit/mod_exhaustive`: every 16-bit word into the encoder and every
17-bit word into the decoder, with 20 % random idle clocks (plusargs `+seed`, set by `GLS_SEED`,
default 1, and `+gap`). The expected values come from the write-path C model
(`crz_wr_mod_encode` and `crz_wr_mod_decode`) through `syn/gls/mod_vectors.c`, which the target
builds and runs into `build/gls/<block>/vectors.txt` on every run, so the vectors always match the
model and are not committed.

| Block | Netlist | Words | Clocks checked | Result | Measured by |
|---|---|---|---|---|---|
| `crz_mod_encoder` | `1_2_yosys.v`, 2,373 cells | 65,536 | 81,718 | passed, no unknown `out_valid` | `make -C syn gls-crz_mod_encoder` |
| `crz_mod_decoder` | `1_2_yosys.v`, 2,269 cells | 131,072 | 163,854 | passed, no unknown `out_valid` | `make -C syn gls-crz_mod_decoder` |
| `crz_fdts_syn` | not run | | | fails, no testbench | `make -C syn gls` |

The clock counts are those of seed 1. Seed 2 passed on both blocks as well (`make -C syn gls
GLS_SEED=2`, which then failed on `crz_fdts_syn` as expected). No layout netlist was simulated. Each
block takes 1 to 3 minutes. The checks were tried on edited copies of the netlists, which are not
kept. With one XOR cell changed to XNOR, the decoder gave 13,298 mismatches and the encoder 65,536.
With the decoder's `out_valid` flop fed from an unreset datapath flop, the run gave 18 unknown
`out_valid` clocks and failed.

### CI time

CI must finish within 2 hours on 8 cores and on a machine with 2 cores, so a cold `make ci` must
stay below 100 CPU-minutes (user plus system time of the whole run). The last full `.ci/run`, in a
fresh clone with an empty `HOME` and a cold `ccache` on the shared 8-core machine, took 39 minutes
and used 201 CPU-minutes. That run came before the changes below, and no full run has been made
since. Most of the time goes into Verilator builds and top-level seeds. Unit binaries are compiled
at `-O0` and top-level binaries at `-O1`.

The whole-chip tests of each build now share one binary: the control, reset and write benches sit
in the read testbench `crz_rd_tb` (file list `dv/tb/chip_tb.f`) and run when `+bench` names one.
A cold `make test` therefore compiles one whole-chip binary for each lane count and coverage
setting, which is two with the present `COVERAGE_TESTS` where it used to be four. The planted-fault copies build their test with the flags
of `make test`, so `ccache` serves every object that the fault does not change.

The pieces below were measured one at a time on the shared machine (load average 9 to 18), with
`ccache` empty or disabled for every build:

| Piece | CPU time | Measured by |
|---|---|---|
| `make lint` | 92 s | `time make lint` |
| `make elab` | 341 s | `time make elab` |
| `make formal` | 219 s: `fdts` 109, `sd_pm` 54, `mgr_desc_order` 28, `modcode` 25, `control_banks` 3, `status_judge` 1 | `time sby` of each proof with its tasks |
| 8-lane read binary with coverage, before the merge | 546 s | `run_tests.py --coverage`, build line |
| Its 26 seeds | 912 s, of which `rd_status_lost_8` takes 169 s | the same run, seed lines |
| 4-lane whole-chip binary after the merge (27 tests) | 361 s | `run_tests.py`, build line |
| 8-lane whole-chip binary after the merge, with coverage (36 tests) | 630 s | the same run |
| Seeds of the 63 tests on the two merged binaries | 1,802 s (632 s at 4 lanes, 1,170 s at 8 lanes), 56 passed, 7 listed failures | the same run |
| Planted fault M05 (`mgr_basic` build and seeds), copy built with the plain flags | 35 s, 3 of 12 compiler calls from `ccache` | `run_mutants.py M05` before the change |
| M05 in a copy built with the flags of `make test` | 27 s, 10 of 14 calls from `ccache` | `run_tests.py --coverage` in a planted copy, after `make test` had built `mgr_basic` |
| M16 (`mgr_basic`) the same way | 22 s, 12 of 14 calls from `ccache` | `run_mutants.py M16` |
| Five unit builds with coverage (`eq_lms_8`, `sd_live_8`, `write_path`, `fmt_erase_8`, `control_apb`) | 26 to 74 s each, 4.4 minutes in all | `run_tests.py --build-only --coverage` |

The unit tests were then measured the same way. A cold build of every unit binary with
coverage, as `make test` builds them, took 1,742 CPU s (29.0 CPU-minutes, 44 binaries) with
`python3 dv/bin/run_tests.py --coverage --coverage-tests '^dv/unit/' --build-only --jobs 2 dv/unit/`
and `CCACHE_DISABLE=1` at a load average of 12 to 15. Most unit build figures in `dv/bin/costs.tsv` come
from that run and the runs below. The largest were the soft-detector binaries (70 to 86 CPU s), the
equalizer adaptation binaries (55 and 64 CPU s) and the write path (56 and 65 CPU s).

The equalizer and loop benches of one lane count now share one binary, as `doc/verification.rst`
describes under "Test kinds". Verilator generates a separate copy of the design's code for each
bench (a merged soft-detector binary had 45 MB of C++ against 24 MB before, and a `no_inline` on
the detector did not change that), so a merged binary saves the runtime, models and bench code of
one build but not its design code. The same builds, cold and with coverage, before and after the
change (the untouched `sd_replay_8` is the control for the load, which was higher in the second
run):

| Build | Before | After |
|---|---|---|
| `eq_fir_8`, `eq_lms_8` | 100 CPU s in 2 binaries | 80 CPU s |
| `eq_fir_4`, `eq_lms_4` | 84 CPU s in 2 binaries | 60 CPU s |
| `loop_random_8`, `loop_acquire_8` | 59 CPU s in 2 binaries | 38 CPU s |
| `loop_random_4`, `loop_acquire_4` | 63 CPU s in 2 binaries | 37 CPU s |
| `sd_live_8`, `sd_reset_8`, `sd_short_8`, merged and then left separate | 147 CPU s in 2 binaries | 126 CPU s |
| `sd_shared_4`, `sd_short_4`, merged and then left separate | 168 CPU s in 2 binaries | 127 CPU s |
| `sd_replay_8`, unchanged | 75 CPU s | 86 CPU s |

The soft-detector merge was taken back because of the planted faults. Seven of them run on these
tests, and with `ccache` warm from the test build a fault recompiles the detector's code in both
copies. `run_mutants.py M06` (a fault in `crz_sd_engine`) took 27 CPU s on the separate binary and
66 CPU s on the merged one, and M11 (in `crz_soft_detector`) 14 and 21 CPU s. That cost more than
the 62 CPU s that the merge saved in builds. The loop faults M39 and M40 run on `loop_random_8`
and were not measured on the merged binary. No planted fault runs on the equalizer tests.

A second cold build of every unit binary, with the soft-detector merge and the coverage change
below and with the same command, took 1,460 CPU s (24.3 CPU-minutes, 38 binaries) at a load
average of 9 to 13, against 1,742 CPU s before. With the soft-detector binaries separate again,
their own figures above give about 1,520 CPU s (25.4 CPU-minutes, 40 binaries) for the committed
tree, which was not built as a whole. Single builds vary by up to 20 % between runs on the shared
machine (`ldpc_decoder`, the largest unit build, took 158 and 189 CPU s with the same sources).

All 14 tests passed on the merged binaries, soft-detector tests included. The seeds of the
equalizer and loop tests take 0 to 1 CPU s on either binary. The soft-detector seeds took 5 to
20 % more CPU time on the merged binaries (for example `sd_short_4` 36 against 43 CPU s), where
the separate binaries ran one seed at a time and the merged ones two at a time.

Line coverage is no longer compiled into the testbench files (`dv/bin/benches.vlt`), because the
coverage report reads only `rtl/` lines and the cover modules of `dv/coverage`, which stay
instrumented. This cuts the generated C++ of bench-heavy builds, for example `write_path` from
6.37 to 5.81 MB (65 to 53 CPU s) and `fmt_erase_8` from 9.41 to 8.30 MB (51 to 45 CPU s), and
leaves the soft-detector builds, where the design dominates, unchanged.

No seed was shortened, and no whole-chip seed was run for this change. The seeds with the most
sectors were read against their checks. `rd_status_lost_8` and `rd_status_lost_4` (22 sectors,
116 to 141 CPU s) must stall more gates than the descriptor queue owes, and with 20 stalled gates
the model drops only 2 statuses. `rd_postamble_fall_8` cuts six gates, more than the 4 sample
slots, to show that the slots come back. `rd_overrun_8` and `rd_overrun_4` report 2 overruns in
7 sectors, so one sector could go, which would save about 5 CPU s per seed and was not tried.

Two other changes were measured and left out. Building without module inlining (`-fno-inline`)
took the 8-lane read binary from 546 to 486 CPU s, but six of its seeds took up to 32 % more CPU
time and five unit builds 4 to 38 % more. A profile of `e2e_back_to_back_8` with `perf` puts 87 % of a
top-level seed in the verilated design (40 % in the twelve SOVA engines) and 5 % in the C models,
so faster model code would not shorten the seeds.

Against the last run, the whole-chip merge saves the two binaries of the control and write
benches (400 to 503 CPU s each when they were last built plain, and about a quarter more with
coverage), and each planted fault saves a quarter to a third of its CPU time. Together that is an
estimated 20 to 28 CPU-minutes. The unit changes save about 4 CPU-minutes of builds. The estimate
of 175 CPU-minutes for `make ci` took the unit builds as about 40 CPU-minutes, from figures of a
loaded machine, and about 25 were measured cold, so the estimate falls to about 160
CPU-minutes. That is still well above the budget of 100. A cold run on 2 idle cores would still
take longer than the 2-hour limit. A full cold `.ci/run` of the merged tree is needed to measure
it.

## Checks

`make lint` (Verilator `-Wall` with the waivers in `rtl/lint.vlt`, and slang) and `make elab`
(Yosys) pass on both builds. `make formal` proves the modulation limits, the good-status rule, the
zone bank rules, the descriptor order, the path-metric spread at reduced widths, and the whole
FDTS/DF decision (planes, vote and pipeline) against the brute-force maximum-metric reference for
3-bit samples at two fixed targets. It also compares the format unit with planted fault M37
against the original up to the sixth (8 lanes) or seventh (4 lanes) clock after a hard reset, a
bounded check that takes about 3.5 minutes. Failing tests that stay in the suite are listed in
`dv/known_failures.txt`.

### Coverage

`make test` builds the unit tests, the 8-lane top-level tests, `wr_errors`, and the 4-lane
read tests `rd_replay_4`, `rd_redecode_4` and `rd_deadline_4` with line coverage and the bound
cover modules of `dv/coverage`, and every passing seed writes its own data file to
`build/coverage/data`. The three 4-lane tests share one binary and count the logic that only the
4-lane build has, such as the shared soft-detector instance. The other 4-lane top-level tests
build plain. `make coverage` merges the data and fails if a selected seed left no data file, if
an RTL file with an `always` block has no data, if lines or branches fall below 90 %, if a cover
point of `doc/verification.rst` is missed, or if a cover module holds an assertion that
`doc/verification.rst` does not name with its reason. An assertion in a cover module stands for a
case that cannot occur. The exclusions are in `dv/coverage/exclusions.vlt`,
each with its reason, and the report prints them. You can choose other tests with
`COVERAGE_TESTS` (a regular expression over the test folders) on both targets, and
`python3 dv/coverage/report.py --by-test` names the tests that reach each cover point.

A coverage build replaces the plain build of its test, so CI pays the coverage overhead once
instead of running the suite a second time. The overhead was measured on cold builds (no
`ccache`) of the same three tests, first plain and then with coverage, with
`python3 dv/bin/run_tests.py '<tests>' --no-cache --jobs 2` and the same command with
`--coverage`, on the shared machine under load:

| Step | Plain | Coverage | Increase |
|---|---|---|---|
| `dv/unit/fe_defect_4` build | 51 CPU s | 63 CPU s | +24 % |
| `dv/unit/mgr_basic` build | 79 CPU s | 104 CPU s | +32 % |
| `dv/top/rd_replay_8` build (one binary for 23 tests) | 616 CPU s | 791 CPU s | +28 % |
| `dv/top/rd_replay_8` seed 1 | 53 CPU s | 65 CPU s | +23 % |
| All of the above | 13.3 CPU min | 17.1 CPU min | +29 % |

Running every test with coverage would add about 29 % to the CPU time of `make test`. The chosen
set leaves out about half of the top-level builds, which are the largest part of that time. The
last `.ci/run`, in a fresh clone with an empty `HOME` and a cold `ccache`, took 39 minutes on the
8-core machine with coverage on, while an acquisition sweep and two unit synthesis runs shared the
machine, and used 201 CPU-minutes. It ended with 189 passed and 0 failed (lint 4, test 140,
coverage 6, mutants 31, elab 2, formal 6). Over its data the coverage report gave 99.0 % of lines
and 97.3 % of branches, and 83 of the 88 cover points of that time were hit.

`make mutants` runs all 32 rows of `dv/mutants/mutants.tsv`, every unit's own tests now passing.
Rows M07, M31 and M35, whose lines in the sector manager are gone after the slot table interface,
left the table, and four rows were drawn with `dv/mutants/draw.py` (M37 to M40). In the last full
run 31 rows were killed and M37 survived. It is listed in `dv/mutants/known_survivors.tsv` with
its reason, because the formal comparison above is bounded and its unbounded tasks gave no result. The runner refuses a row whose test is listed as failing, and it counts a test
stopped after a failing seed as a kill.