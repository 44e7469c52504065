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

The test command is `make ci`, which runs the `lint`, `test`, `elab`, `formal` and `mutants`
targets and ends with a line `N passed, N failed`. `.ci/run` installs what is missing and calls
it. Each target can also be run alone. Tests are built with Verilator through `ccache` when it is
installed, and the runner starts the longest builds and seeds first. `make coverage` (line and
branch coverage per unit), `make acq` (the full acquisition sweep) and `make accuracy` run outside
CI, as do `make synth`, `make -C syn synth-units` and `make pnr`, which run the OpenROAD flow.

## Features in this release

- Both builds, `crz_rdc8` and `crz_rdc4`, from one tree, with every unit of the architecture
  instantiated at its final boundary.
- Write path: CRC-32, a table-free rate-16/17 enumerative modulation code (MTR 4, k 14, I 15 at
  its output), the systematic QC-LDPC encoder, a two-slot sector buffer with gate and packet
  pairing, serializer, NRZI precoder and pattern-dependent precompensation. A write status that
  finds its 4-entry queue full is dropped with a sticky interrupt cause and a statistics count.
- Read path: front end with DC offset loop, asymmetry correction and asperity and dropout
  detection; gain and timing loops with feed-forward acquisition on the preamble (quadrature
  phase and amplitude estimate, zero-phase and zero-gain start, frequency from later windows),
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

The closed loops miss the acquisition target, and at 8 lanes many sectors of the acquisition
sweep miss their sync, so the read tests that check the decoding path hold the loops through the
control register. `doc/known_issues.rst` lists this with every failing check and unmet target.

## Measured results

Figures measured in the testbench channel (user density 2.0, 23 dB SNR, target [3, 0, -3]) or by
the flow, each with the make target that measured it.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Back-to-back read sectors, 8 lanes, loops held | 5 of 5 good, none dropped | no dropped sector | `make test` (`dv/top/rd_throughput_8`) |
| Back-to-back read sectors, 4 lanes, loops held | 3 of 3 good, none dropped | no dropped sector | `make test` (`dv/top/rd_throughput_4`) |
| Sector with a 128-bit erasure burst | decodes good in both builds | decodes | `make test` (`dv/top/rd_erasure_burst_8`, `rd_erasure_burst_4`) |
| Decoder iteration | 442 clocks, 10.26 iterations per 4,888-clock sector time | at least 9 | `make test` (`dv/unit/ldpc_decoder`) |
| Decoder job | 355 + 442 n clocks alone; back-to-back jobs of 4 iterations 1,809 clocks apart | little more than the iterations | `make test` (`dv/unit/ldpc_decoder`) |
| Second-pass iterations, every sector failing its first pass | 3 at 8 lanes, 14 at 4 lanes | at least 4 | `make test` (`dv/top/rd_deadline_8`, `rd_deadline_4`) |
| Sector encoding time | 1,060 clocks | about 1,100 | `make test` (`dv/unit/write_encode_time`) |
| Fixed point against floating point at BER 1e-5 (Du 2.0, target [3, 0, -3], detector BER before the decoder, zones loaded as `doc/units/equalizer.rst` states) | 0.32 dB with the gain and timing loops held (floating point 23.11 dB, fixed point 23.43 dB); 1.37 dB with the loops closed (fixed point 24.48 dB), because about one sector in 76 slips | within 0.5 dB | `make accuracy ACCURACY_ARGS=--hold-loops` and `make accuracy` (`dv/accuracy/accuracy.rst`) |
| Acquisition in a 160-bit preamble, 8 lanes | 25 of 45 sweep points locked, 38 of 45 sectors good, 1 slip | every point locked and good, +-1000 ppm, +-6 dB | `make acq` |
| Acquisition in a 160-bit preamble, 4 lanes | 39 of 45 sweep points locked, 43 of 45 sectors good, no slip | every point locked and good, +-1000 ppm, +-6 dB | `make acq` |
| Residual timing jitter | 1.17 to 4.66 % T RMS at 8 lanes (1.17 to 1.94 % in every good sector), 0.98 to 2.06 % T RMS at 4 lanes | under 3 % T RMS | `make acq` |
| Equalizer LMS from detuned taps (unit) | MSE 9.98 to 10.47 after adaptation against 27.8 to 123 with the detuned taps held, noise variance 10 | below 12.5 | `make test` (`dv/unit/eq_lms_8`, `eq_lms_4`) |
| Equalizer LMS at the top level, one sector's samples replayed | MSE 314.0 adapted against 326.2 with the factory taps and 482.0 with the detuned taps held; 42 detector errors against 184 (8 lanes), 22 against 178 (4 lanes) | within 0.5 dB of the factory MSE, fewer errors than the detuned taps | `make test` (`dv/top/rd_lms_converge_8`, `rd_lms_converge_4`) |
| `crz_mod_encoder` layout, ASAP7, 425 MHz | 2,652 cells, setup slack +1,197 ps (slow) and +1,430 ps (fast), hold slack +14 ps and +22 ps, no DRC | no negative slack | `make pnr` (`pnr-crz_mod_encoder`) |
| `crz_mod_decoder` layout, ASAP7, 425 MHz | 2,572 cells, setup slack +1,110 ps (slow) and +1,374 ps (fast), hold slack +28 ps and +23 ps, every net routed, no DRC | no negative slack | `make pnr` (`pnr-crz_mod_decoder`) |
| `crz_fdts` 8-lane layout, ASAP7, 425 MHz | 27,099 cells after synthesis, worst setup slack +468 ps after global routing; detailed routing not completed | no negative slack | `make pnr` (`pnr-crz_fdts_syn`), stopped in detailed routing |
| Unit synthesis of `crz_rdc8`, ASAP7, 425 MHz, slow corner before placement | every unit of the `misc` and `datapath` groups passes (least slack +698 ps); `u_sector_manager` fails by 515 ps and `u_decoder` by 2,702 ps (1,516 ps before the issue look-ahead); the `live` and `replay` groups not run to the end | no negative slack | `make -C syn synth-units BLOCK=crz_rdc8` |
| Unit synthesis of `crz_rdc4`, ASAP7, 425 MHz, slow corner before placement | every unit of the `misc` and `datapath` groups passes (least slack +662 ps); `u_sector_manager` fails by 420 ps; the `live` group not run | no negative slack | `make -C syn synth-units BLOCK=crz_rdc4` |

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
| `crz_rdc8` | misc | `u_control` | 17,170 | +1,032 | `penable` to `u_control/u_zones.u_table/g_macro.g_row[0].g_col[0].g_256x32.u_macro/ce_in` |
| `crz_rdc8` | misc | `u_format` | 57,653 | +847 | `u_format/s4_base[4]/Q` to `u_format/request_ctx[284]/D` |
| `crz_rdc8` | misc | `u_frontend` | 30,111 | +1,180 | `u_frontend/u_defect/sample_r[0][7]/Q` to `u_frontend/u_defect/ta_hits[0][1]/D` |
| `crz_rdc8` | misc | `u_gain_loop` | 20,247 | +1,481 | `u_loop_acq/dec_index_reg[0]/Q` to `u_gain_loop/u_error/gain_shift_pipe[0][3]/D` |
| `crz_rdc8` | misc | `u_gate` | 64 | +1,591 | `rd_gate` to `u_gate.rd_level/D` |
| `crz_rdc8` | misc | `u_loop_acq` | 6,101 | +1,362 | `u_loop_acq/cordic[0][31]/Q` to `u_loop_acq/cordic[1][24]/D` |
| `crz_rdc8` | misc | `u_read_output` | 24,821 | +1,224 | `u_read_output/u_decode_first/stage_state[2]/Q` to `u_read_output/u_crc/remainder_q[22]/D` |
| `crz_rdc8` | misc | `u_status_merge` | 66 | +1,387 | `m_axis_st_tready` to `u_status_merge.out.status[0]/D` |
| `crz_rdc8` | misc | `u_timing_loop` | 24,239 | +1,147 | `u_gate.rd.gate/Q` to `u_timing_loop/applied[21]/D` |
| `crz_rdc8` | misc | `u_write_path` | 129,566 | +698 | `s_axis_wr_tvalid` to `u_write_path/u_crc/remainder_q[24]/D` |
| `crz_rdc8` | decoder | `u_decoder` | 626,993 | -1,516 | `u_decoder/issue_edge[1]/Q` to `u_decoder/u_app/g_buffer[1].g_bank[1].u_bank/g_macro.g_row[0].g_col[0].g_64x28.u_macro/addr_in[5]` |
| `crz_rdc8` | datapath | `u_equalizer` | 191,165 | +1,215 | `u_frontend.out_bits[0]/Q` to `u_equalizer/product[0][895]/D` |
| `crz_rdc8` | datapath | `u_fdts` | 48,417 | +1,004 | `u_equalizer/eq.tag[7]/Q` to `u_fdts/u_const/square[0][8]/D` |
| `crz_rdc8` | manager | `u_sector_manager` | 316,525 | -515 | `u_sector_manager/u_slots/sector_stop[17]/Q` to `u_sector_manager/u_slots/sector_ap[1]/D` |
| `crz_rdc4` | misc | `top` | 4,941 | +1,264 | `u_read_output/u_fifo/read_ptr[0]/Q` to `m_axis_rd_tdata[8]` |
| `crz_rdc4` | misc | `u_control` | 17,170 | +1,032 | `penable` to `u_control/u_zones.u_table/g_macro.g_row[0].g_col[0].g_256x32.u_macro/ce_in` |
| `crz_rdc4` | misc | `u_format` | 46,775 | +908 | `u_format/s4_base[7]/Q` to `u_format/request_ctx[100]/D` |
| `crz_rdc4` | misc | `u_frontend` | 17,743 | +1,105 | `u_frontend/u_defect/sample_r[0][1]/Q` to `u_frontend/u_defect/ta_hits[0][2]/D` |
| `crz_rdc4` | misc | `u_gain_loop` | 10,888 | +1,483 | `u_loop_acq/dec_index_reg[0]/Q` to `u_gain_loop/u_error/gain_shift_pipe[0][3]/D` |
| `crz_rdc4` | misc | `u_gate` | 64 | +1,591 | `rd_gate` to `u_gate.rd_level/D` |
| `crz_rdc4` | misc | `u_loop_acq` | 5,961 | +1,382 | `u_loop_acq/cordic[0][31]/Q` to `u_loop_acq/cordic[1][27]/D` |
| `crz_rdc4` | misc | `u_read_output` | 24,810 | +1,224 | `u_read_output/u_decode_first/stage_state[2]/Q` to `u_read_output/u_crc/remainder_q[22]/D` |
| `crz_rdc4` | misc | `u_status_merge` | 66 | +1,346 | `m_axis_st_tready` to `u_status_merge.out.status[0]/D` |
| `crz_rdc4` | misc | `u_timing_loop` | 14,872 | +1,158 | `u_gate.rd.gate/Q` to `u_timing_loop/phase[11]/D` |
| `crz_rdc4` | misc | `u_write_path` | 130,144 | +662 | `s_axis_wr_tvalid` to `u_write_path/u_crc/remainder_q[26]/D` |
| `crz_rdc4` | manager | `u_sector_manager` | 276,934 | -420 | `u_sector_manager/u_slots/sector_stop[1]/Q` to `u_sector_manager/u_slots/sector_ap[0]/D` |
| `crz_rdc4` | datapath | `u_equalizer` | 99,480 | +1,281 | `u_frontend.out_bits[0]/Q` to `u_equalizer/product[0][589]/D` |
| `crz_rdc4` | datapath | `u_fdts` | 27,218 | +1,060 | `u_equalizer/eq.tag[7]/Q` to `u_fdts/u_const/square[0][8]/D` |

Every unit of the `misc` group meets 425 MHz at the slow corner before placement in both builds,
with the least slack (+698 ps in `crz_rdc8`, +662 ps in `crz_rdc4`) on the CRC of the write path
behind the `s_axis_wr_tvalid` port budget. The
equalizer and the FDTS detector of the `datapath` group pass in both builds. The worst equalizer
path starts at the stub register that stands in for the front end, so the front end's own output
logic is not part of it.

The `decoder` group fails by 1,516 ps. The report names only the start point, the edge counter
`issue_edge`, and the end point, the address pin of an APP bank macro. Between them the RTL looks up
the column in the edge table, checks that column's pending and bank-queue flags to decide
`issue_go`, and selects the port user in `crz_ldpc_app_mem`, so the path most likely runs through
all three. The issue look-ahead now registers the column, the shift and the pending bit of the
next edge one clock ahead, with no clock count changed (`dv/unit/ldpc_decoder` and the top-level
tests pass, and the decoder checker asserts the registered values against the table). A run of the
decoder group on it (`make -C syn synth-group BLOCK=crz_rdc8 GROUP=decoder`) gave 622,606 cells
and a worst slack of -2,702 ps, on the read address of the decoder's state RAM (`r_layer[5]` to
`u_state_ram` `raddr_in[1]`), and -1,118 ps on the old APP address path. Both nets drive 74 to 91
macro pins without buffers before placement (an AND2x2 with 91 loads takes 1,473 ps, an AO21x1
into 90 macros 3,335 ps), so the figure is dominated by unbuffered fan-out that placement repairs,
but the slack after buffering has not been measured. Registered copies of each address, one per
group of macros, would take the fan-out off the path without a latency change.

The `manager` group fails by 515 ps in `crz_rdc8` and by 420 ps in `crz_rdc4`. The start point is
a stop-time bit of an LLR slot (`sector_stop` holds 16 bits a slot) and the end point is the
a-priori slot number of the same slot, both in `crz_manager_slots`. In the RTL between them,
`crz_manager_scheduler` picks the earliest deadline by a chain of stop-time subtractions, each
against the stop time of the slot picked so far, then looks up the iteration cap of the picked
slot, multiplies it by `ITER_CLOCKS` and compares the result with that slot's margin to decide
`first_ext`, which enables the write of `sector_ap`.
The path most likely runs through all of these. It can be cut by registering the pairwise
stop-time comparisons and a per-slot `first_ext` condition one clock ahead, so that `pick` only
selects them. The margin is then one clock old, which one more clock in `first_need` covers. This
has not been done.

Every row was measured before the loop error moved from the gain and timing loops into
`u_loop_error`, before the forced frame of a detected sector in the format unit and before the
issue look-ahead of the decoder, so the rows of those units do not cover these changes. The runs
peaked at 0.6 GB (`crz_rdc4` `datapath`) to 2.8 GB (`crz_rdc8` `decoder`) in Yosys.

The `live` group of `crz_rdc8` has no row. A first run was stopped after 21 minutes, still in
technology mapping at 6.9 GB. A second run was stopped after 60 minutes at 6.9 GB, below the
limit, while ABC mapped the branch metric unit of the fifth soft-detector engine, after the
add-compare-select units of every engine. The `replay` group of `crz_rdc8` and the `live` group of
`crz_rdc4` have not been run.

### Acquisition sweep

`make acq` reads one sector of each build at 23 dB for every combination of frequency offset
(-1000, -500, 0, +500 and +1000 ppm), gain error (-6, 0 and +6 dB) and initial phase (0, +0.25
and -0.45 T from the bit centre), with the loops of `doc/units/loops.rst` closed, and ends with
the table below. A point is locked when the last 8 preamble samples lie within 0.125 T of a bit
centre and the applied gain error is within 1 dB. The jitter is the RMS of the sampling offset
over the data field with its mean removed. `make test` runs four corners of each build
(`dv/top/rd_acq_corners_8`, `rd_acq_corners_4`). The figures are from the second design of the
loops and the format unit (phase-step limit of 2 x LANES codes per clock, acquired frequencies
beyond the build's range dropped, both sync marks searched from the preamble detection to
mark B), run on the landed RTL before the decoder's issue look-ahead, which changes no clock.

| Lanes | Offset (ppm) | Gain error (dB) | Points locked | Sectors good | Jitter (% T RMS) | Slipped |
|---|---|---|---|---|---|---|
| 8 | -1000 | -6 | 0 of 3 | 2 of 3 | 1.34 to 4.07 | 0 |
| 8 | -1000 | 0 | 0 of 3 | 3 of 3 | 1.49 to 1.79 | 0 |
| 8 | -1000 | +6 | 0 of 3 | 3 of 3 | 1.31 to 1.35 | 0 |
| 8 | -500 | -6 | 2 of 3 | 3 of 3 | 1.19 to 1.71 | 0 |
| 8 | -500 | 0 | 2 of 3 | 2 of 3 | 1.22 to 4.48 | 0 |
| 8 | -500 | +6 | 2 of 3 | 3 of 3 | 1.17 to 1.67 | 0 |
| 8 | 0 | -6 | 2 of 3 | 3 of 3 | 1.36 to 1.45 | 0 |
| 8 | 0 | 0 | 2 of 3 | 3 of 3 | 1.30 to 1.72 | 0 |
| 8 | 0 | +6 | 2 of 3 | 2 of 3 | 1.56 to 4.66 | 0 |
| 8 | +500 | -6 | 2 of 3 | 0 of 3 | 3.61 to 4.51 | 1 |
| 8 | +500 | 0 | 2 of 3 | 3 of 3 | 1.17 to 1.33 | 0 |
| 8 | +500 | +6 | 3 of 3 | 3 of 3 | 1.29 to 1.94 | 0 |
| 8 | +1000 | -6 | 3 of 3 | 2 of 3 | 1.40 to 3.77 | 0 |
| 8 | +1000 | 0 | 2 of 3 | 3 of 3 | 1.27 to 1.75 | 0 |
| 8 | +1000 | +6 | 1 of 3 | 3 of 3 | 1.22 to 1.50 | 0 |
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

At 8 lanes the first phase correction is applied while the frequency register still holds the
zone value, so at -1000 ppm about 0.13 to 0.34 T is left when the preamble ends and no point
locks, although most of those sectors still frame and decode. Every 8-lane point with an initial
phase of -0.45 T is outside the lock criterion at the end of the preamble. Every jitter figure above
3 % belongs to a sector that did not decode, and every sector that decoded stayed within 1.94 %. The first design of the loops and the format unit framed 14 of 45 sectors
at 8 lanes and 16 of 45 at 4 lanes in the same sweep.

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

## Checks

`make lint` (Verilator `-Wall` with the waivers in `rtl/lint.vlt`, and slang) and `make elab`
(Yosys) pass on both builds. `make formal` proves the modulation limits, the good-status rule, the
zone bank rules, the descriptor order, the path-metric spread at reduced widths, and the whole
FDTS/DF decision (planes, vote and pipeline) against the brute-force maximum-metric reference for
3-bit samples at two fixed targets. Failing tests that stay in the suite are listed in
`dv/known_failures.txt`.

`make mutants` runs all 31 rows of `dv/mutants/mutants.tsv`, every unit's own tests now passing.
Rows M01 and M25, whose lines in the format unit are gone after its second design, left the table,
and two rows were drawn (M35 and M36). In the last full run 28 rows were killed and M07 survived;
it is listed in `dv/mutants/known_survivors.tsv` with the test it still needs. M31, M35 and M36
were then run alone and killed. The runner refuses a row whose test is listed as failing, and it
counts a test stopped after a failing seed as a kill.