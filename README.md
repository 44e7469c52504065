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
`make acq_model` (the same sweep on the C read model alone), `make acq_phase` (the estimator error
against the sampling phase), `make slips` (the cycle-slip count) and `make accuracy` run outside
CI, as do `make synth`, `make -C syn synth-units`, `make pnr` and `make gls`, which run the
OpenROAD flow and the gate-level benches. The last cold `.ci/run` (fresh clone, empty `HOME`, cold
`ccache`, 8 cores) ended with 213 passed and 0 failed in 35.0 minutes and used 175 CPU-minutes
(9,976 s user, 528 s system), over the budget of 100 that a 2-core machine sets. The test builds
took 74 of them, the seeds 58, the planted faults 20 and the other targets 23
(`doc/results.rst`, `doc/known_issues.rst`).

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
  windows and read against the applied code, with the first group of the preamble left out),
  then a zero-forcing AGC and a Mueller-Muller second-order timing loop on FDTS/DF decisions,
  whose error is doubled while fewer than half of the lanes carry a level, with holds on
  defects; 10-tap equalizer per lane with factory taps and LMS
  adaptation projected so that it holds a zone-chosen tap and the equalized main-sample amplitude; FDTS/DF with tree depth 2; windowed 16-state NP-SOVA with 6 engines per instance;
  format unit with two sync marks matched on transition bits, so that one error event of the
  target counts as two differences, a late window and a forced frame for a sector whose
  preamble detection follows erased bits.
- Detector-decoder iteration: sector manager with sample, LLR and a-priori buffers,
  earliest-deadline jobs, deadline stop, replay and a second global iteration at the reset
  iteration caps, erasure pointers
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

The gain and timing loops are closed in every read test except the frozen-loop retry tests. The
tests that still fail and the targets that are not met are listed in `doc/known_issues.rst`, and
the runs behind the figures below are described in `doc/results.rst`.

## Measured results

Figures measured in the testbench channel (user density 2.0, 23 dB SNR, target [3, 0, -3]) or by
the flow, each with the make target that measured it.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Back-to-back read sectors, 8 lanes, loops closed | 5 of 5 good, none dropped; each packet of 1,024 words takes 1,024 clocks | no dropped sector | `make test` (`dv/top/rd_throughput_8`) |
| Back-to-back read sectors, 4 lanes, loops closed | 3 of 3 good, none dropped; each packet of 1,024 words takes 1,024 clocks | no dropped sector | `make test` (`dv/top/rd_throughput_4`) |
| Sector with a 128-bit erasure burst | decodes good in both builds | decodes | `make test` (`dv/top/rd_erasure_burst_8`, `rd_erasure_burst_4`) |
| Decoder iteration | 442 clocks, 10.26 iterations per 4,888-clock sector time | at least 9 | `make test` (`dv/unit/ldpc_decoder`) |
| Decoder job | 355 + 442 n clocks alone; back-to-back jobs of 4 iterations 1,809 clocks apart | little more than the iterations | `make test` (`dv/unit/ldpc_decoder`) |
| Second-pass iterations, every sector failing its first pass, reset caps | 4 at 8 lanes, equal to the model; at 4 lanes the stopped passes run 2 to 7 layers beyond the model's, and one reports 15 iterations against 14 (listed) | 3 at 8 lanes, at least 4 at 4 lanes | `make test` (`dv/top/rd_deadline_8`, `rd_deadline_4`) |
| Sector encoding time | 1,061 clocks | about 1,100 | `make test` (`dv/unit/write_encode_time`) |
| Fixed point against floating point at BER 1e-5 (Du 2.0, target [3, 0, -3], detector BER before the decoder, zones loaded as `doc/units/equalizer.rst` states) | 0.43 dB with the loops closed (floating point 23.11 dB, fixed point 23.54 dB) | within 0.5 dB | `make accuracy` (`dv/accuracy/accuracy.rst`) |
| Acquisition in a 160-bit preamble, 8 lanes | 45 of 45 sweep points locked, 45 of 45 sectors good, no slip; gain error at the lock samples -0.5 to +0.8 dB | every point locked and good, +-1000 ppm, +-6 dB | `make acq` |
| Acquisition in a 160-bit preamble, 4 lanes | 45 of 45 sweep points locked, 45 of 45 sectors good, no slip; gain error at the lock samples -0.4 to +0.7 dB | every point locked and good, +-1000 ppm, +-6 dB | `make acq` |
| Residual timing jitter | 1.01 to 2.06 % T RMS at 8 lanes, 0.89 to 1.48 % at 4 lanes, at every point | under 3 % T RMS | `make acq` |
| Jitter over the longest k run, read model, 20 cold-started sectors per case | seed 1: 1.53 and 1.70 % T RMS at -1000 and +1000 ppm (worst 2.74 %) at 8 lanes, 1.46 and 1.35 % (worst 1.96 %) at 4 lanes, random data 1.20 and 1.08 %; seed 3: 1 of 20 sectors at 3.09 % (4 lanes, +1000 ppm) | every sector under 3 % T RMS | `make acq_k_run` |
| Gain drift over back-to-back sectors with the LMS, read model | seed 1: 3.00 codes at both 8 and 4 lanes, 20 sectors; seed 2: 3.16 and 4.00 codes at 8 lanes, 4.00 and 3.44 at 4 lanes (LMS on and off) | within 3 codes | `make gain_settle` (`dv/unit/lms_long_run_8`, `lms_long_run_4`) |
| Cycle slips, loops closed, cold start at 0 and +-1000 ppm | none in 12,000 sectors (2,000 per build and offset) | none | `make slips` |
| Equalizer LMS from detuned taps (unit) | MSE 10.25 to 10.82 after adaptation against 23.1 to 80.3 with the detuned taps held, noise variance 10 | below 12.5 | `make test` (`dv/unit/eq_lms_8`, `eq_lms_4`) |
| Equalizer LMS at the top level, one sector's samples replayed | MSE 324.5 adapted against 326.2 with the factory taps and 437.9 with the detuned taps held; 48 detector errors against 108 (8 lanes), 22 against 104 (4 lanes) | within 0.5 dB of the factory MSE, fewer errors than the detuned taps | `make test` (`dv/top/rd_lms_converge_8`, `rd_lms_converge_4`) |
| `crz_fdts_syn` (8-lane FDTS) layout, ASAP7, 425 MHz | 30,023 cells, 3,809 um2, setup slack +489 ps (slow) and +1,115 ps (fast), hold slack +50 ps and +17 ps, every net routed, no DRC | no negative slack, no DRC | `make pnr-crz_fdts_syn` |
| `crz_control_syn` (register block with its zone table) layout, ASAP7, 425 MHz | 24,935 cells, 3,236 um2 and four macros of 1,404 um2, setup slack +472 ps (slow) and +698 ps (fast), hold slack +81 ps and +6.5 ps, every net routed, no DRC | no negative slack, no DRC | `make pnr-crz_control_syn` |
| `crz_mgr_sched_syn` (sector manager scheduler) layout, ASAP7, 425 MHz | 2,339 cells, 193 um2, setup slack +30.6 ps (slow) and +497 ps (fast), hold slack +79 ps and +42 ps, every net routed, no DRC | no negative slack, no DRC | `make pnr-crz_mgr_sched_syn` |
| `crz_mod_encoder` layout, ASAP7, 425 MHz | 2,652 cells, setup slack +1,197 ps (slow) and +1,430 ps (fast), hold slack +14 ps and +22 ps, no DRC | no negative slack | `make pnr-crz_mod_encoder` (earlier flow) |
| `crz_mod_decoder` layout, ASAP7, 425 MHz | 2,572 cells, setup slack +1,110 ps (slow) and +1,374 ps (fast), hold slack +28 ps and +23 ps, every net routed, no DRC | no negative slack | `make pnr-crz_mod_decoder` (earlier flow) |
| Unit synthesis, ASAP7, 425 MHz, slow corner before placement | every unit of both builds that was run passes; the loops with the doubled timing error and the trimmed coarse gain: `u_loop_acq` +395 ps, `u_timing_loop` +526 ps, `u_gain_loop` +431 ps, `u_loop_error` +1,421 ps at 8 lanes and +410 ps, +462 ps, +444 ps, +1,450 ps at 4 lanes (`GROUPS=loops`); the write path +598 ps (8 lanes) and +667 ps (4 lanes); the equalizer with the LMS projection +710 ps (229,123 cells) and the FDTS +1,004 ps at 8 lanes; the decoder +1,016 ps at 8 lanes and +964 ps at 4 lanes; other rows in `doc/results.rst` | no negative slack | `make -C syn synth-units BLOCK=crz_rdc8` (and `crz_rdc4`, `GROUPS=...`) |
| Top-level test on a synthesized netlist, 4 lanes | ASAP7 write path of the `misc` group under the RTL top: reset from unknown state, four back-to-back sectors written and one sector read back pass (seed 1) | the synthesized netlist passes one top-level test | `make -C syn gls-top` |
| Layout pieces synthesized alone, ASAP7, 425 MHz, slow corner before placement | timing loop +541.8 ps (2,383 cells), gain loop +1,254.6 ps (566 cells), SOVA +399.0 ps (103,566 cells), each from an input port; acquisition estimator -181.1 ps (117,705 cells) from a flop to an output port, which fails | no negative slack | `make -C syn synth-crz_timing_loop_syn` (`synth-crz_gain_loop_syn`, `synth-crz_sd_sova_syn`, `synth-crz_loop_acq_syn`) |
| Write path cells | 34,865 (was 129,766) | what a 32-bit-per-clock encoder needs | `make -C syn synth-units BLOCK=crz_rdc8 GROUPS=misc` |

## Area by unit

The table gives the cells and the standard-cell area of every unit of `crz_core` in both builds,
from the unit synthesis on ASAP7 before placement (`make -C syn synth-units BLOCK=crz_rdc8` and
`BLOCK=crz_rdc4`, with `SYNTH_MEMORY_CAP=9000000`). Macros are counted apart with the area of
their outlines. Each soft detector holds six engines, so the engine rows count six times per
detector (twelve engines in `crz_rdc8`, six in `crz_rdc4`). They come from one engine
synthesized in a wrapper that registers its ports, and those registers are in the row of the
engine outside its ACS, BMU and SOVA. A later run of the 8-lane `datapath` group, after the LMS
projection was added, gave the equalizer 229,123 cells and 27,885 um2.
The results document describes the runs (section "Area by unit").

| Unit | `crz_rdc8` cells | Cell area (um2) | Macros (area, um2) | `crz_rdc4` cells | Cell area (um2) | Macros (area, um2) |
|---|---:|---:|---:|---:|---:|---:|
| `crz_core` outside the units | 3,007 | 463 | 0 | 4,919 | 748 | 0 |
| `u_control` | 18,115 | 2,796 | 4 (1,404) | 18,155 | 2,793 | 4 (1,404) |
| `u_gate` | 64 | 23 | 0 | 64 | 23 | 0 |
| `u_status_merge` | 66 | 24 | 0 | 66 | 24 | 0 |
| `u_frontend` | 29,000 | 3,396 | 0 | 17,360 | 2,140 | 0 |
| `u_loop_acq` (`GROUPS=loops`, later run) | 119,740 | 12,938 | 0 | 117,367 | 12,765 | 0 |
| `u_gain_loop` (`GROUPS=loops`, later run, registers only) | 43 | 16 | 0 | 43 | 16 | 0 |
| `u_timing_loop` (`GROUPS=loops`, later run) | 3,506 | 376 | 0 | 3,395 | 363 | 0 |
| `u_loop_error` | 18,499 | 2,151 | 0 | 9,557 | 1,122 | 0 |
| `u_equalizer` | 189,352 | 21,294 | 0 | 96,889 | 10,988 | 0 |
| `u_fdts` | 49,023 | 5,366 | 0 | 27,370 | 3,093 | 0 |
| `u_format` | 55,420 | 7,483 | 0 | 45,315 | 6,224 | 0 |
| `u_write_path` | 34,519 | 4,182 | 14 (3,613) | 34,440 | 4,173 | 14 (3,613) |
| `u_read_output` | 24,714 | 3,220 | 2 (5,586) | 24,709 | 3,213 | 2 (5,586) |
| `u_sector_manager` | 321,908 | 36,734 | 219 (179,561) | 280,474 | 33,017 | 215 (166,013) |
| `u_decoder` | 625,876 | 73,766 | 734 (74,080) | 626,925 | 73,914 | 734 (74,080) |
| live detector without its engines | 3,481 | 467 | 0 | 4,298 | 626 | 0 |
| replay detector without its engines | 3,790 | 501 | 0 | none |  |  |
| one engine outside its ACS, BMU and SOVA | 39,768 | 5,954 | 0 | 38,976 | 5,863 | 0 |
| one engine: `u_acs` | 29,304 | 3,310 | 0 | 27,826 | 3,095 | 0 |
| one engine: `u_bmu` | 174,637 | 20,051 | 0 | 174,491 | 20,043 | 0 |
| one engine: `u_sova` | 103,044 | 11,127 | 0 | 103,797 | 11,127 | 0 |

## Checks

`make lint` (Verilator `-Wall` with the waivers in `rtl/lint.vlt`, and slang) and `make elab`
(Yosys) pass on both builds. `make formal` proves the modulation limits, the good-status rule, the
zone bank rules, the descriptor order, the path-metric spread at reduced widths, and the whole
FDTS/DF decision (planes, vote and pipeline) against the brute-force maximum-metric reference for
3-bit samples at two fixed targets, and the ownership, release and order rules of the sector
manager's slot table to a depth of 15 clocks. It also proves, by induction over both lane counts,
that the format unit with planted fault M37 drives the same outputs as the original in every clock
with resets at any time, in at most 2.3 minutes of `make formal`. Failing tests that stay in the
suite are listed in `dv/known_failures.txt`.
