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
(4 lanes, one shared instance). The specification is in `doc/` (reStructuredText). The ports
are specified in Interface specification and the registers in Register map.

## Repository layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, with `.f` file lists (`rtl/crz_rdc8.f`, `rtl/crz_rdc4.f`) |
| `dv/` | testbenches, C reference models, proofs (`dv/formal`), planted faults (`dv/mutants`) |
| `doc/` | specification and user guide |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/` | register description, its generator and the register header |

## Running the checks

The test command is `make ci`, which runs the `lint`, `test`, `coverage`, `elab`, `formal` and
`mutants` targets and ends with a line `N passed, N failed`. `.ci/run` installs what is missing and
calls it. Each target can also be run alone, except that `make coverage` reads the data that
`make test` leaves. Tests are built with Verilator through `ccache` when it is installed, and the
runner starts the longest builds and seeds first.

These targets run outside CI:

| Target | Run |
|---|---|
| `make acq`, `make acq_model` | acquisition sweep of 45 points per build, on the design and on the C read model |
| `make acq_steps` | gain steps between sectors, read model |
| `make acq_swing`, `make acq_swing_model` | sectors alternating +6 and -6 dB |
| `make acq_defect`, `make acq_defect_model` | 128-bit defects starting on any preamble bit, on the design and on the read model |
| `make acq_defect_compare` | the last design defect sweep against its lockstep model |
| `make acq_gain_phase` | the +-6 dB corners at fixed sampling phases, read model |
| `make acq_corner_points` | narrow Lorentzian sectors at -6 dB started near half a bit, on the design |
| `make acq_phase` | estimator error against the sampling phase |
| `make acq_k_run` | jitter over the longest k run, read model |
| `make gain_settle` | gain code over back-to-back sectors, read model |
| `make slips` | cycle slips of the closed loops, read model |
| `make sync_rate` | sectors lost to framing, read model |
| `make accuracy` | detector BER of the fixed-point chain against floating point |
| `make synth`, `make -C syn synth-units`, `make pnr`, `make gls` | OpenROAD flow and gate-level benches |

`make pnr` lays out the design piece by piece from one config (`syn/config.mk`) and one SDC
(`syn/constraint.sdc`), because a build holds several million cells. A unit of up to 40,000 cells
is laid out whole. A larger unit is laid out at reduced replication (the FDTS at 4 lanes, the BMU
with one of its eight pattern slices, the SOVA with four of its 16 state rows, the channel LLR
buffer with one of its three slots, the LDPC decoder at a lifting size of 8) or sub-unit by
sub-unit (the sector manager, the acquisition estimator, the soft-detector engine and the format
unit). Layout in the specification lists the pieces and what each leaves out.

## Features in this release

- Both builds, `crz_rdc8` and `crz_rdc4`, from one tree, with every unit of the architecture
  instantiated at its final boundary.
- Write path: CRC-32, a table-free rate-16/17 enumerative modulation code (MTR 4, k 14, I 15 at
  its output), the systematic QC-LDPC encoder, a two-slot sector buffer with gate and packet
  pairing, serializer, NRZI precoder and pattern-dependent precompensation. A write status that
  finds its 4-entry queue full is dropped with a sticky interrupt cause and a statistics count.
- Front end with a DC offset loop, asymmetry correction and asperity and dropout detection.
- Gain and timing loops with feed-forward acquisition on the preamble. A coarse quadrature window
  gives the zero-phase start. Its end clocks must keep the 2T shape in every group of four
  samples, and at 8 lanes its sums turn the phase toward the nearer bit centre before its angle
  is known. A least-squares fit of phase and frequency then runs every clock over the preamble
  and the gap field. The gain is averaged over the early windows and read against the applied
  code, with the first group of the preamble left out and the folded third harmonic of the 2T
  pattern taken out of each window level by a zone term. A second fit pass over the clean preamble clocks
  kept since the gate and the accepted fit clocks hands over the frequency of a sector whose
  preamble is partly lost to a defect.
- Decision-directed tracking after the acquisition: a zero-forcing AGC and a Mueller-Muller
  second-order timing loop on FDTS/DF decisions, both held on defects. The timing error is
  doubled while fewer than half of the lanes carry a level and tripled below 3/8, and the integral
  gain is raised for the first 384 updates of a data field that follows a frequency load. Between
  read gates the gain code returns to the next sector's zone default.
- 10-tap equalizer per lane with factory taps and LMS adaptation, projected so that it holds a
  zone-chosen tap and the equalized main-sample amplitude.
- FDTS/DF with tree depth 2. Over a flat track ahead of the preamble its start stays open until
  the first transition shows the track level, so no decision depends on a level assumed before
  the gate, and the clock in which the level is chosen is marked for the units that look back
  across the clock edge.
- A windowed 16-state NP-SOVA with 6 engines per instance. Each
  engine is built from branch-metric slices, an ACS, SOVA rows and a window store.
- Format unit with two sync marks matched on transition bits, so that one error event of the
  target counts as two differences, and a late window. A forced frame is placed by the phase of
  the preamble alternation, so that it does not depend on the read polarity, and at the nominal
  position when the preamble detection follows erased bits.
- Detector-decoder iteration: sector manager with sample, LLR and a-priori buffers,
  earliest-deadline jobs, deadline stop, replay and a second global iteration at the reset
  iteration caps, erasure pointers that zero the LLRs inside each flagged range, a read-stall rule
  under which a stalled read port never makes a sector uncorrectable, and re-decode of the
  retained sector at the lowest priority.
- Layered normalized min-sum LDPC decoder of the project's own code (Z = 256, rate 0.901) with two
  APP buffers, so the load and write-out of one job overlap the iterations of the other. The
  lifting size is a parameter of the decoder and the sector manager for reduced-size layout and
  tests.
- Read output with modulation decoding and CRC check. A read status that finds the manager's
  16-entry descriptor queue full is dropped with its sector, with a sticky interrupt cause and a
  statistics count.
- APB4 control with 16 zones shadowed into two banks, live loop state and tap readback,
  statistics with snapshot-and-clear, and an interrupt. The register header `sw/crz_regs.h` is
  generated by `sw/gen_regs.py` from `sw/crz_regs.yaml`, which also writes the Register map page
  of the specification and the register package of the testbenches.

Verification (Tests by feature) names the tests of each feature. The gain and timing loops are
closed in every whole-chip read test except those that hold or freeze them on purpose (the
polarity, forced-frame and frozen-loops retry tests), and the live read-path tests (`rd_live_*`,
`rd_lms_*`) run the front end, equalizer and FDTS at fixed codes. A frozen-loops retry holds the
phase of the read before, where the specification takes it from the sector's own preamble. The
tests that fail and the targets that are not met are listed under Known issues in the
specification, and the runs behind the figures below are described under Measured results.

## Measured results

Figures measured in the testbench channel (user density 2.0, 23 dB SNR, target [3, 0, -3], seed
1) or by the flow, each with the make target that measured it and the commit of the tree it was
measured on. The margin is the distance from the figure to its target, positive on the good side.
A figure marked stale was measured before a later change to what it measures, and its margin is
stale with it. A figure of a read with the loops closed depends on the
gain and timing loops and is stale after any change to them. Measured results in the specification gives
the runs, the commits that made each figure stale, and the figures not listed here.

| Result | Figure | Target | Margin | Measured by | Measured at |
|---|---|---|---|---|---|
| Back-to-back read sectors, loops closed | 5 of 5 good at 8 lanes, 3 of 3 at 4 lanes, none dropped, 1,024 clocks per packet | no dropped sector | met | `make test` (`rd_throughput_8`, `_4`) | 39f681e, stale (759bb0c) |
| Sector with a 128-bit erasure burst | decodes good in both builds | decodes | met | `make test` (`rd_erasure_burst_8`, `_4`) | 39f681e, stale (759bb0c) |
| 128-bit defect over the preamble, read model | every 21st point of the grid of defects starting on any preamble bit, seed 1, read as two runs that share the grid: 1 of 1,006 points missed at 8 lanes and 1 of 1,006 at 4 lanes on the reference channel, none of 1,006 in either build on the narrow Lorentzian, no slip. The 8-lane miss is an asperity over mark A (from bit 106, gate 21 bits early, -1000 ppm) whose loops lock (1.16 % T RMS) but whose decisions over mark B carry three error events, so no mark is found. The 4-lane miss (dropout from bit 5, gate 3 bits early, -1000 ppm) decodes at 3.71 % T RMS | every point good, no slip, under 3 % T RMS | -1 point in each build (reference channel), met (narrow Lorentzian) | `make acq_defect_model ACQ_DEFECT_ARGS="--stride 21 --seeds 1 --jobs 2"`, and with `--channels narrow` | 7bb1609 |
| 128-bit defect over the preamble, design | every 63rd point of the grid misses 91 of 1,008 at 8 lanes (seeds 1 to 3) and 11 of the 328 points read at 4 lanes (seed 1), and the lockstep model agrees with the design on every point | decodes | -91 and -11 points | `make acq_defect ACQ_DEFECT_ARGS="--stride 63"`, `make acq_defect_compare` | 9d8233d, stale (759bb0c, 7af1743) |
| Decoder iteration | 442 clocks, 10.26 iterations per 4,888-clock sector time | at least 9 | +1.26 iterations | `make test` (`ldpc_decoder`) | 39f681e |
| Second-pass iterations before the stop time, first-pass cap 4, second-pass cap 63 | 4 at 8 lanes, 15 at 4 lanes | 3 at 8 lanes, at least 4 at 4 lanes | +1 iteration at 8 lanes, +11 at 4 lanes | `make test` (`rd_deadline_8`, `_4`) | 39f681e, stale (759bb0c) |
| Sector encoding time | 1,061 clocks | about 1,100 | +39 clocks | `make test` (`write_encode_time`) | 39f681e |
| Fixed point against floating point at BER 1e-5, loops closed | 0.23 dB within 0.03 dB (23.03 and 23.26 dB, 1,000 errors a point) | within 0.5 dB | +0.27 dB | `make accuracy` | 2d879e2, stale (759bb0c) |
| Acquisition in a 160-bit preamble, read model | 45 of 45 points locked in each build, every sector good, no slip, worst jitter 1.52 % T RMS (8 lanes) and 1.22 % (4 lanes) | every point, +-1000 ppm, +-6 dB, under 3 % T RMS | met, with one 8-lane gain error of 1.0 dB on the limit, +1.48 % T of jitter | `make acq_model` | 575c4f3, 7bb1609 |
| Acquisition in a 160-bit preamble, design | 45 of 45 points locked and good in each build, no slip, gain error at the lock samples -0.8 to +0.7 dB (8 lanes) and -0.5 to +0.2 dB (4 lanes), phase error at most 0.102 T (8 lanes) and 0.059 T (4 lanes) | every point, +-1000 ppm, +-6 dB | every point, 0.2 dB (8 lanes) and 0.5 dB (4 lanes) inside the 1 dB lock limit, 0.023 T (8 lanes) and 0.066 T (4 lanes) inside the 0.125 T limit | `make acq` | 70ca53e, stale (759bb0c) |
| Residual timing jitter, design | 1.01 to 1.79 % T RMS at 8 lanes, 0.84 to 1.42 % at 4 lanes | under 3 % T RMS | +1.21 % T (8 lanes), +1.58 % T (4 lanes) | `make acq` | 70ca53e, stale (759bb0c) |
| Acquisition after a gain step, read model | 143 of 144 points at 8 lanes (one phase lock of 0.128 T, sector good), 72 of 72 at 4 lanes, worst jitter 1.56 % T RMS | every point | -1 point (8 lanes), met (4 lanes), +1.44 % T of jitter | `make acq_steps` | 575c4f3, 7bb1609 |
| Sectors alternating +6 and -6 dB, read model | 127 of 128 points at 8 lanes (one gain lock of 1.2 dB, sector good), 128 of 128 at 4 lanes | every point | -1 point (8 lanes), met (4 lanes) | `make acq_swing_model` | 575c4f3, 7bb1609 |
| Gain corners at fixed sampling phases, +-6 dB on four channels, read model | 1,021 of 1,024 points at 8 lanes (3 phase locks of 0.136 to 0.144 T), 512 of 512 at 4 lanes. With the first sample 0.40 to 0.50 T from the bit centres, 2,676 of 2,688 at 8 lanes (12 phase locks of 0.128 to 0.173 T) and 1,344 of 1,344 at 4 lanes. Every point locks its gain, none slips and every sector decodes | every point | -3 and -12 points (8 lanes), met (4 lanes) | `make acq_gain_phase`, `ACQ_ARGS="--dense-phases"` | 575c4f3, and 7bb1609 without the dense set |
| Jitter over the longest k run, read model | seed 1, every case passes, worst sector 2.05 % T RMS | every sector under 3 % T RMS | +0.95 % T | `make acq_k_run` | 575c4f3, 7bb1609 |
| Gain drift over back-to-back sectors, read model | seed 1, 20 sectors, LMS on and off, both builds: 4 runs pass, worst 2.00 codes in both builds | within 3 codes | +1.00 codes | `make gain_settle` | 575c4f3, 7bb1609 |
| Cycle slips, cold start at 0 and +-1000 ppm, read model | 0 in 12,000 sectors, 8 of the 6,000 8-lane sectors unlocked at the preamble end | none | met | `make slips` | 575c4f3, 7bb1609 |
| Sectors lost to framing at 23 and 24 dB, loops closed | 0 in 40,000 | none | met | `make sync_rate` | 7af1743 |
| Equalizer LMS from detuned taps | MSE 10.25 to 10.82 against 23.1 to 80.3 with the taps held | below 12.5 | +1.68 | `make test` (`eq_lms_8`, `_4`) | 39f681e |
| Code coverage of `make test` | lines 99.1 %, branches 97.3 %, 88 of 88 cover points | 90 % of lines and of branches, every cover point | +9.1 % (lines), +7.3 % (branches) | `make coverage` | 46e4a79 |
| Planted faults | 31 rows, 30 killed, M37 proved equivalent, none waived | every fault killed, at most two waived | met | `make mutants` | 46e4a79 |
| Invariants | 8 of 8 proofs of `make formal` pass (Checks) | each invariant proved | met, at the sizes and depths given under Checks | `make formal` | 46e4a79 |
| Lint and elaboration | 4 of 4 lint runs (Verilator `-Wall` and slang on both builds) and 2 of 2 Yosys elaborations pass | no warning without a waiver, no latch, combinational loop, undriven or multiply driven net | met | `make lint`, `make elab` | 46e4a79 |
| Unit synthesis, slow corner before placement | every unit run meets 425 MHz, least slack +78 ps (sector manager, stale) | no negative slack | +78 ps, stale | `make -C syn synth-units` | per unit, Measured results |
| Full-size synthesis | not measured. `crz_rdc8` runs out of the 24 GB of the machine in technology mapping | synthesized and timed at 425 MHz | not measured | `make synth` | |
| Layout, ports timed from one reference pin with the tree's skews, with input drive and output load | 26 of the 35 pieces of `PNR_PIECES` pass layout and sign-off with their present RTL: modulation encoder and decoder, gate qualification, register block, FDTS, BMU, SOVA, status merge, replay dispatch and reorder, timing and gain loops, loop error unit, the estimator's window, reference, gain and refit pieces, both front ends, the scheduler, and the format top, frame and erase pieces of both builds. The write path, read output, erase engine, decoder, ACS, soft-detector window and three manager pieces have no layout result. The ACS and the LLR writer ran and were stopped in detailed routing (Known issues, Layout) | no negative slack, no DRC, every piece | -9 pieces; +11.3 ps least slack of the passing pieces (8-lane front-end hold at the fast corner) | `make pnr-<piece>`, `make -C syn gls-<piece>` | 880b0af, 39f681e, a4bd6d4, 70930c0, a8eb02e, 1ed0f64, 1cda792, b425748, 54d7440, 14e2687, 575c4f3, 8b2d368, 158d94b, 0660193, 7bb1609 (Layout) |
| Piece synthesis, slow corner before placement | LDPC decoder at Z 8: 24,851 cells, +627.4 ps. Format pieces: 6,721 to 23,278 cells, +530.5 ps least (4-lane top piece, stale since 4df7c6a). The 16 pieces synthesized again at 912e748 hold 485 to 26,568 cells with +311.4 ps least (gain loop, from the estimator's gain port), and the timing loop had 2,756 cells and +618.5 ps before d4a486d. The estimator fit piece has 54,260 cells and -35.4 ps, the LLR buffer with one slot -389.6 ps, and the whole estimator (stale) 106,345 cells and -245.8 ps. Other unit pieces: positive slack | no negative slack | -389.6 ps (LLR buffer) | `make -C syn synth-<piece>` | per piece, Layout |
| Top-level test on a synthesized netlist, 4 lanes | 11 mapped units in three runs (loops, equalizer and FDTS, front end, format, read output, write path and detector): four sectors written and one read back pass in each. The reset check fails on the front end's `acq_flag` for one clock | one top-level test passes, every control output known after reset | tests met, reset check missed by one clock | `make -C syn gls-top` | 58c751e |
| CI, cold `.ci/run` | 18.9 minutes, 111 CPU-minutes on 8 cores, quiet machine (7696b57). 46e4a79: 275 passed, 0 failed, 57.9 minutes and 270 CPU-minutes, cold, beside two to three layouts | half an hour, 100 CPU-minutes | +11.1 minutes, -11 CPU-minutes (quiet machine, 7696b57) | `.ci/run` | 7696b57, 46e4a79 |

## Area by unit

Cells and standard-cell area of the units of `crz_core` in both builds, from the unit synthesis
on ASAP7 before placement (`make -C syn synth-units BLOCK=crz_rdc8` and `BLOCK=crz_rdc4`, with
`SYNTH_MEMORY_CAP=9000000`). Macros are counted apart with the area of their outlines. Each soft
detector holds six engines, so the engine rows count six times per detector (twelve engines in
`crz_rdc8`, six in `crz_rdc4`). A row marked stale was measured before a later change to its
unit, and an empty area was not reported by its run (Measured results, Synthesis by unit).

| Unit | `crz_rdc8` cells | Cell area (um2) | Macros (area, um2) | `crz_rdc4` cells | Cell area (um2) | Macros (area, um2) |
|---|---:|---:|---:|---:|---:|---:|
| `crz_core` outside the units (stale) | 3,007 | 463 | 0 | 4,919 | 748 | 0 |
| `u_control` (stale) | 18,115 | 2,796 | 4 (1,404) | 18,155 | 2,793 | 4 (1,404) |
| `u_gate` | 64 | 23 | 0 | 64 | 23 | 0 |
| `u_status_merge` | 66 | 24 | 0 | 66 | 24 | 0 |
| `u_frontend` (stale) | 29,000 | 3,396 | 0 | 17,360 | 2,140 | 0 |
| `u_loop_acq` (stale, before its split) | 122,447 |  |  | 117,367 |  |  |
| `u_gain_loop` (registers only, stale) | 43 |  |  | 43 |  |  |
| `u_timing_loop` (stale) | 3,506 |  |  | 3,395 |  |  |
| `u_loop_error` (stale) | 18,873 |  |  | 9,760 |  |  |
| `u_equalizer` (4 lanes stale) | 229,123 | 27,885 | 0 | 96,889 | 10,988 | 0 |
| `u_fdts` (stale) | 49,023 | 5,366 | 0 | 27,370 | 3,093 | 0 |
| `u_format` (stale) | 56,032 |  |  | 45,315 | 6,224 | 0 |
| `u_write_path` | 34,542 |  |  | 34,440 | 4,173 | 14 (3,613) |
| `u_read_output` (4 lanes stale) | 26,432 |  |  | 24,709 | 3,213 | 2 (5,586) |
| `u_sector_manager` (stale) | 321,908 | 36,734 | 219 (179,561) | 280,474 | 33,017 | 215 (166,013) |
| `u_decoder` (stale) | 625,876 | 73,766 | 734 (74,080) | 626,925 | 73,914 | 734 (74,080) |
| live detector without its engines | 3,481 | 467 | 0 | 4,298 | 626 | 0 |
| replay detector without its engines | 3,790 | 501 | 0 | none |  |  |
| one engine outside its ACS, BMU and SOVA (stale) | 39,768 | 5,954 | 0 | 38,976 | 5,863 | 0 |
| one engine: `u_acs` | 29,304 | 3,310 | 0 | 27,826 | 3,095 | 0 |
| one engine: `u_bmu` (stale) | 174,637 | 20,051 | 0 | 174,491 | 20,043 | 0 |
| one engine: `u_sova` (stale) | 103,044 | 11,127 | 0 | 103,797 | 11,127 | 0 |

## Checks

`make lint` runs Verilator `-Wall`, with the waivers in `rtl/lint.vlt`, and slang on both
builds, and `make elab` elaborates both in Yosys. `make formal` proves the modulation limits, the
good-status rule, the zone bank rules, the descriptor order and the path-metric spread at reduced
widths. It proves the whole FDTS/DF decision of the 4-lane unit
(plane tests, vote, feedback and pipeline) against the brute-force maximum-metric reference for
3-bit samples at two fixed targets, and the ownership, release and order rules of the sector
manager's slot table to a depth of 15 clocks. It also proves, by induction over both lane counts,
that the format unit with planted fault M37 drives the same outputs as the original in every clock
with resets at any time, in at most 2.3 minutes of `make formal`. Failing tests that stay in the
suite are listed in `dv/known_failures.txt`.
