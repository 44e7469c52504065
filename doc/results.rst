Measured results
================

The figures on this page were measured in the testbench channel (user density 2.0, 23 dB SNR,
target [3, 0, -3], seed 1 unless a seed is named) or by the flow on ASAP7 at 425 MHz. Each figure
names the make target that measured it and the commit of the tree it was measured on. A figure is
present when nothing that it measured has changed since that commit. Where something has changed,
the figure is kept as the last one measured and is marked stale, with the commits that changed
it, until it is measured again. The margin is the distance from a figure to its target in the
target's unit, positive on the good side of the target, and the margin of a stale figure is stale
as well. A figure of a read with the loops closed, in a top-level test or on the read model,
depends on the gain and timing loops, so any change to the loops makes it stale.

Targets
-------

.. csv-table::
   :header: "Result", "Figure", "Target", "Margin", "Measured by", "Measured at"
   :widths: 17, 31, 13, 13, 15, 11

   "Back-to-back read sectors, 8 lanes, loops closed", "5 of 5 good, none dropped, every packet of 1,024 words in 1,024 clocks, every status 3 clocks after the last word", "no dropped sector", "met, stale", "``make test`` (``rd_throughput_8``)", "39f681e, stale (759bb0c)"
   "Back-to-back read sectors, 4 lanes, loops closed", "3 of 3 good, none dropped, 1,024 clocks per packet, status 3 clocks after the last word", "no dropped sector", "met, stale", "``make test`` (``rd_throughput_4``)", "39f681e, stale (759bb0c)"
   "Sector with a 128-bit erasure burst", "decodes good in both builds (144 and 143 erased bits)", "decodes", "met, stale", "``make test`` (``rd_erasure_burst_8``, ``_4``)", "39f681e, stale (759bb0c)"
   "128-bit defect over the preamble, read model", "every 21st point of the grid of defects starting on any preamble bit, seed 1, read as two runs that share the grid: 1 of 1,006 points missed at 8 lanes and 1 of 1,006 at 4 lanes on the reference channel, and none of 1,006 in either build on the narrow Lorentzian. No point slips. The 8-lane miss is an asperity from bit 106 with the gate 21 bits early at -1000 ppm, which covers mark A. Its loops lock (1.16 % T RMS), but the decisions over mark B carry three error events, so it ends SYNC_MISSED. The 4-lane miss, a dropout from bit 5 with the gate 3 bits early at -1000 ppm, decodes at 3.71 % T RMS", "every point good, no slip, under 3 % T RMS", "-1 point in each build (reference channel), met (narrow Lorentzian)", "``make acq_defect_model ACQ_DEFECT_ARGS=""--stride 21 --seeds 1 --jobs 2""``, and with ``--channels narrow``", "7bb1609"
   "128-bit defect over the preamble, design", "every 63rd point (``ACQ_DEFECT_ARGS=""--stride 63""``) misses 91 of 1,008 at 8 lanes (seeds 1 to 3) and 11 of the 328 points read at 4 lanes (seed 1), and the lockstep model agrees with the design on every point", "decodes", "-91 and -11 points, stale", "``make acq_defect``, ``make acq_defect_compare``", "9d8233d, stale (759bb0c, 7af1743)"
   "Decoder iteration", "442 clocks, 10.26 iterations per 4,888-clock sector time", "at least 9", "+1.26 iterations", "``make test`` (``ldpc_decoder``)", "39f681e"
   "Decoder job", "355 + 442 n clocks alone, back-to-back jobs of 4 iterations 1,809 clocks apart", "little more than the iterations", "41 clocks per job beyond the iterations", "``make test`` (``ldpc_decoder``)", "39f681e"
   "Second-pass iterations before the stop time, every sector failing its first pass (first-pass cap 4, second-pass cap 63)", "4 at 8 lanes, equal to the model. At 4 lanes 15, and the stopped passes complete 222, 216 and 217 layers against the model's 217, 214 and 210", "3 at 8 lanes, at least 4 at 4 lanes", "+1 iteration at 8 lanes, +11 at 4 lanes, stale", "``make test`` (``rd_deadline_8``, ``_4``)", "39f681e, stale (759bb0c)"
   "Sector encoding time", "1,061 clocks", "about 1,100", "+39 clocks", "``make test`` (``write_encode_time``)", "39f681e"
   "Fixed point against floating point at BER 1e-5, loops closed", "0.23 dB within 0.03 dB (floating point 23.03 dB, fixed point 23.26 dB, 1,000 errors a point)", "within 0.5 dB", "+0.27 dB, stale", "``make accuracy``", "2d879e2, stale (759bb0c)"
   "Acquisition in a 160-bit preamble, 8 lanes", "45 of 45 points locked, 45 of 45 sectors good, no slip, gain error at the lock samples -0.8 to +0.7 dB, phase error at most 0.102 T", "every point, +-1000 ppm, +-6 dB", "every point, 0.2 dB of gain and 0.023 T of phase inside the lock limits, stale", "``make acq``", "70ca53e, stale (759bb0c)"
   "Acquisition in a 160-bit preamble, 4 lanes", "45 of 45 points locked, 45 of 45 sectors good, no slip, gain error -0.5 to +0.2 dB, phase error at most 0.059 T", "every point, +-1000 ppm, +-6 dB", "every point, 0.5 dB of gain and 0.066 T of phase inside the lock limits, stale", "``make acq``", "70ca53e, stale (759bb0c)"
   "Residual timing jitter", "1.01 to 1.79 % T RMS at 8 lanes, 0.84 to 1.42 % at 4 lanes", "under 3 % T RMS", "+1.21 % T (8 lanes), +1.58 % T (4 lanes), stale", "``make acq``", "70ca53e, stale (759bb0c)"
   "Acquisition in a 160-bit preamble, read model", "45 of 45 points in each build, every sector good, no slip, jitter at most 1.52 % T RMS at 8 lanes and 1.22 % at 4 lanes (seed 1)", "every point, +-1000 ppm, +-6 dB, under 3 % T RMS", "met, with one 8-lane gain error of 1.0 dB on the limit, +1.48 % T of jitter", "``make acq_model``", "575c4f3, 7bb1609"
   "Gain corners at fixed sampling phases, +-6 dB on four channels, read model", "1,021 of 1,024 points at 8 lanes (3 phase misses of 0.136 to 0.144 T), 512 of 512 at 4 lanes. With the first sample 0.40 to 0.50 T from the bit centres, 2,676 of 2,688 at 8 lanes (12 phase misses of 0.128 to 0.173 T) and 1,344 of 1,344 at 4 lanes. Every point locks its gain and every sector decodes", "every point", "-3 and -12 points (8 lanes), met (4 lanes)", "``make acq_gain_phase``, ``ACQ_ARGS=""--dense-phases""``", "575c4f3, and 7bb1609 without the dense set"
   "Acquisition after a gain step, read model", "143 of 144 points at 8 lanes (one phase lock of 0.128 T, sector good) and 72 of 72 at 4 lanes, worst jitter 1.56 % T RMS at 8 lanes and 1.29 % at 4 lanes (seed 1)", "every point", "-1 point (8 lanes), met (4 lanes), +1.44 % T of jitter", "``make acq_steps``", "575c4f3, 7bb1609"
   "Sectors alternating +6 and -6 dB, read model", "127 of 128 points at 8 lanes (one gain lock of 1.2 dB, sector good) and 128 of 128 at 4 lanes, worst jitter 1.74 % T RMS (seed 1)", "every point", "-1 point (8 lanes), met (4 lanes)", "``make acq_swing_model``", "575c4f3, 7bb1609"
   "Jitter over the longest k run, read model", "seed 1, every case passes, worst sector 2.05 % T RMS", "every sector under 3 % T RMS", "+0.95 % T", "``make acq_k_run``", "575c4f3, 7bb1609"
   "Gain drift over back-to-back sectors, read model", "seed 1, 20 sectors, LMS on and off, both builds: 4 runs pass, worst 2.00 codes in both builds", "within 3 codes", "+1.00 codes", "``make gain_settle``", "575c4f3, 7bb1609"
   "Long run with every loop closed, 20 sectors", "gain drift 2.00 codes (8 lanes) and 1.89 codes (4 lanes), phase drift 4.77 codes (8 lanes) and 4.43 codes (4 lanes), seed 1", "3 codes of gain, 6 codes of phase", "+1.00 code of gain, +1.23 and +1.57 codes of phase, stale", "``make test`` (``lms_long_run_8``, ``_4``)", "2d879e2, stale (759bb0c)"
   "Cycle slips, cold start at 0 and +-1000 ppm, read model", "0 in 12,000 sectors (2,000 per build and offset). 8 sectors unlocked at the preamble end at 8 lanes, none at 4 lanes (seed 1)", "none", "met", "``make slips``", "575c4f3, 7bb1609"
   "Sectors lost to framing, loops closed, 23 and 24 dB", "0 in 40,000 (10,000 per build and SNR, seed 1)", "none", "met", "``make sync_rate``", "7af1743"
   "Equalizer LMS from detuned taps", "MSE 10.25 to 10.82 after adaptation against 23.1 to 80.3 with the detuned taps held (noise variance 10), seeds 1 to 3", "below 12.5", "+1.68", "``make test`` (``eq_lms_8``, ``_4``)", "39f681e"
   "Equalizer LMS at the top level, one sector replayed", "MSE 324.5 adapted, 326.2 with the factory taps, 437.9 with the detuned taps held. 48 detector errors against 108 (8 lanes), 22 against 104 (4 lanes)", "within 0.5 dB of the factory MSE, fewer errors than detuned", "+0.52 dB of MSE, 60 and 82 errors fewer, stale", "``make test`` (``rd_lms_converge_8``, ``_4``)", "3569017, stale (b096767, cb3b9ce, 8c327bc, 7941be9, 313699b, 30d3bee, 55d2136)"
   "Full-size synthesis", "not measured. ``crz_rdc8`` runs out of the 24 GB of the machine in technology mapping (Synthesis by unit)", "synthesized and timed at 425 MHz", "not measured", "``make synth``", ""
   "CI, cold ``.ci/run``", "18.9 minutes, 111 CPU-minutes on 8 cores", "half an hour, 100 CPU-minutes", "+11.1 minutes, -11 CPU-minutes", "``.ci/run``", "7696b57"

The coverage, planted-fault, proof, synthesis, layout and gate-level figures are given with their
margins below and in :doc:`layout`.

Acquisition
-----------

``make acq`` reads one sector of each build at 23 dB for every combination of frequency offset
(-1000, -500, 0, +500 and +1000 ppm), gain error (-6, 0 and +6 dB) and initial phase (0, +0.25 and
-0.45 T), with the loops closed. A point is locked when the last 8 preamble samples lie within 0.125
T of a bit centre and the applied gain error is within 1 dB. The jitter is the RMS of the sampling
offset over the data field with its mean removed. Each row holds the three initial phases. The table
was measured at 70ca53e, stale (759bb0c). At 8 lanes the gain error at the lock samples lies between
-0.8 and +0.7 dB and the phase error is at most 0.102 T, and at 4 lanes -0.5 to +0.2 dB and 0.059 T.

.. csv-table::
   :header: "Lanes", "Offset (ppm)", "Gain error (dB)", "Locked", "Good", "Jitter (% T RMS)", "Jitter margin (% T)", "Slipped"

   8, -1000, -6, 3 of 3, 3 of 3, 1.19 to 1.34, +1.66, 0
   8, -1000, 0, 3 of 3, 3 of 3, 1.10 to 1.15, +1.85, 0
   8, -1000, +6, 3 of 3, 3 of 3, 1.08 to 1.67, +1.33, 0
   8, -500, -6, 3 of 3, 3 of 3, 1.12 to 1.22, +1.78, 0
   8, -500, 0, 3 of 3, 3 of 3, 1.10 to 1.36, +1.64, 0
   8, -500, +6, 3 of 3, 3 of 3, 1.12 to 1.54, +1.46, 0
   8, 0, -6, 3 of 3, 3 of 3, 1.31 to 1.31, +1.69, 0
   8, 0, 0, 3 of 3, 3 of 3, 1.11 to 1.15, +1.85, 0
   8, 0, +6, 3 of 3, 3 of 3, 1.14 to 1.33, +1.67, 0
   8, +500, -6, 3 of 3, 3 of 3, 1.10 to 1.15, +1.85, 0
   8, +500, 0, 3 of 3, 3 of 3, 1.01 to 1.24, +1.76, 0
   8, +500, +6, 3 of 3, 3 of 3, 1.33 to 1.79, +1.21, 0
   8, +1000, -6, 3 of 3, 3 of 3, 1.11 to 1.48, +1.52, 0
   8, +1000, 0, 3 of 3, 3 of 3, 1.04 to 1.10, +1.90, 0
   8, +1000, +6, 3 of 3, 3 of 3, 1.09 to 1.41, +1.59, 0
   4, -1000, -6, 3 of 3, 3 of 3, 0.96 to 1.01, +1.99, 0
   4, -1000, 0, 3 of 3, 3 of 3, 0.95 to 1.17, +1.83, 0
   4, -1000, +6, 3 of 3, 3 of 3, 0.86 to 1.21, +1.79, 0
   4, -500, -6, 3 of 3, 3 of 3, 0.99 to 1.06, +1.94, 0
   4, -500, 0, 3 of 3, 3 of 3, 0.97 to 1.13, +1.87, 0
   4, -500, +6, 3 of 3, 3 of 3, 0.84 to 1.03, +1.97, 0
   4, 0, -6, 3 of 3, 3 of 3, 0.91 to 1.17, +1.83, 0
   4, 0, 0, 3 of 3, 3 of 3, 0.94 to 1.15, +1.85, 0
   4, 0, +6, 3 of 3, 3 of 3, 0.93 to 1.04, +1.96, 0
   4, +500, -6, 3 of 3, 3 of 3, 1.05 to 1.24, +1.76, 0
   4, +500, 0, 3 of 3, 3 of 3, 0.90 to 1.06, +1.94, 0
   4, +500, +6, 3 of 3, 3 of 3, 0.98 to 1.06, +1.94, 0
   4, +1000, -6, 3 of 3, 3 of 3, 0.98 to 1.06, +1.94, 0
   4, +1000, 0, 3 of 3, 3 of 3, 0.97 to 1.18, +1.82, 0
   4, +1000, +6, 3 of 3, 3 of 3, 0.92 to 1.42, +1.58, 0

``make acq_model`` runs the same points on the C read model alone in about 20 seconds. Its
noise draw differs from the testbench, so its counts can differ by a point. The phase and gain
errors are the largest over the 8 lock samples of each point, and the drift is the largest of any
later sample from the last preamble sample. The table was measured at 575c4f3 with seed 1.

.. csv-table::
   :header: "Figure (``make acq_model``)", "8 lanes", "4 lanes", "Target", "Margin, 8 and 4 lanes"

   "Points locked", "45 of 45", "45 of 45", "45 of 45", "met in both"
   "Largest phase error at the lock samples", "0.121 T", "0.081 T", "0.125 T", "+0.004 and +0.044 T"
   "Largest gain error at the lock samples", "1.0 dB", "0.6 dB", "1 dB", "0.0 (on the limit) and +0.4 dB"
   "Sectors good", "45 of 45", "45 of 45", "45 of 45", "met in both"
   "Slipped, largest drift", "0, 0.173 T", "0, 0.117 T", "0, 0.5 T", "+0.327 and +0.383 T"
   "Jitter over the data field", "1.05 to 1.52 % T RMS", "0.89 to 1.22 % T RMS", "under 3 %", "+1.48 and +1.78 % T"

Every point locks in both builds. Two 8-lane points come nearest a limit. At -1000 ppm, -6 dB and
initial phase 0 the preamble ends 0.121 T from the bit centres. At -500 ppm, 0 dB and initial
phase -0.45 T the gain code is loaded 10 steps (1.0 dB) above the sector level, which lies on the
lock limit and counts as locked.

``make acq_model ACQ_ARGS="--sweep corners"`` reads the four corners of ``rd_acq_corners`` in both
builds. At c215ddc, stale (759bb0c), with seed 1, every sector is good and the 4-lane corners lock
with 1.01 to 1.09 % T RMS of jitter. At 8 lanes the corner at -1000 ppm and -6 dB misses phase lock
by less than 0.001 T (printed as -0.125 T), and the other three lock with 1.16 to 1.51 % T RMS. You
can trace point N clock by clock with ``build/acq_model/read_acq_sweep 8 full 1 N`` (N = 9 x offset
index + 3 x gain index + phase index).

Gain steps between sectors
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make acq_steps`` reads each sector after one at another gain error, on the C read model, so
that it starts with a gain code that is off by the step. The pairs are -6 dB followed by +6, +3
and 0 dB, and +6 dB followed by -6, -3 and 0 dB, each at -1000, 0 and +1000 ppm. The track is
slid so that the preamble starts once on every sample from half a clock before to half a clock
after the gate's clock edge (24 points per pair at 8 lanes, 12 at 4 lanes). A point is judged as
in ``make acq``. The table was measured at 575c4f3 with seed 1.

.. csv-table::
   :header: "Lanes", "Points", "Meet every figure", "Margin (points)", "Gain error at the preamble end (dB)", "Worst jitter (% T RMS)", "Jitter margin (% T)"

   8, 144, 143, -1, "-0.8 to +0.7", 1.56, +1.44
   4, 72, 72, 0, "-0.5 to +0.5", 1.29, +1.71

The largest phase error at the lock samples is 0.128 T at 8 lanes and 0.066 T at 4 lanes. The
8-lane miss (+1000 ppm, -6 dB after +6 dB, initial phase 0.25 T, preamble from gate sample 31)
locks its gain at 0.0 dB and ends the preamble 0.128 T from the bit centres. Every sector
decodes and none slips.

You can trace point N with ``build/acq_model/read_acq_sweep 8 steps 1 N`` (N = 3 x LANES x pair
index + LANES x offset index + position index).

Gain swing between sectors
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make acq_swing_model`` reads 64 pairs of sectors per build on the C read model, each pair a
+6 dB sector followed by a -6 dB sector whose gate rises 400 clocks after the first gate falls.
Half the pairs are read on the ideal PR4 channel and half on the loaded Lorentzian, at -1000 and
+1000 ppm, each sector at a random sampling phase with the gate 0 to 32 bits ahead of the
preamble. A point is judged as in ``make acq``. The table was measured at 575c4f3 with seed 1.

.. csv-table::
   :header: "Channel", "Lanes", "Points", "Meet every figure", "Gain error at the preamble end (dB)", "Largest phase error (T)", "Worst jitter (% T RMS)"

   PR4, 8, 64, 64, "-0.4 to +0.2", 0.048, 0.56
   Lorentzian, 8, 64, 63, "-0.4 to +1.2", 0.118, 1.74
   PR4, 4, 64, 64, "-0.3 to +0.2", 0.047, 0.41
   Lorentzian, 4, 64, 64, "-0.3 to +0.6", 0.065, 1.25

The miss is the -6 dB sector of an 8-lane pair at +1000 ppm on the loaded Lorentzian (initial
phase -0.27 T, gate 32 bits early). It ends the preamble 1.2 dB high with its phase 0.004 T from
the bit centres, and it decodes.

Gain corners at fixed sampling phases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make acq_gain_phase`` reads one sector at +6 dB and one at -6 dB for each of -1000 and
+1000 ppm on the C read model, on the reference channel, ideal PR4, the loaded Lorentzian and the
narrow Lorentzian. The first gate sample lies k/8 T from its bit centre (k = -3 to 4), and the
preamble starts once on every sample of a clock (gate samples 28 to 35 at 8 lanes and 14 to 17 at
4 lanes). With ``ACQ_ARGS="--dense-phases"`` the first sample lies 0.40 to 0.50 T and -0.40 to
-0.49 T from its bit centre in steps of 0.01 T. A point is judged as in ``make acq``. Both sets
were measured at 575c4f3 with seed 1.

.. csv-table::
   :header: "Phases", "Lanes", "Points", "Meet every figure", "Margin (points)", "Phase misses", "Gain misses", "Slipped", "Worst jitter (% T RMS)"

   eighths, 8, "1,024", "1,021", -3, 3, 0, 0, 1.76
   eighths, 4, 512, 512, 0, 0, 0, 0, 1.42
   dense, 8, "2,688", "2,676", -12, 12, 0, 0, 1.88
   dense, 4, "1,344", "1,344", 0, 0, 0, 0, 1.33

Every sector of both sets decodes and none slips. Every point locks its gain, so every gain load
reaches the lock samples, and the gain error at the lock samples reaches 1.0 dB, on the lock
limit, at one 8-lane point of the eighths and four of the dense set. Every miss is an 8-lane phase
miss on the reference channel or the loaded Lorentzian, with the preamble ending 0.136 to 0.144 T
(eighths) and 0.128 to 0.173 T (dense) from the bit centres. On the reference channel the largest
offset of the lock samples scatters by 0.049 T (standard deviation over the 672 dense points at 8
lanes), with a mean of 0.021 T in the direction of the drift, so about one 8-lane point in 100 on
these two channels misses phase lock near the +-1000 ppm corners. The noise of a point depends on
the points read before it.

You can trace point N of a set with ``build/acq_model/read_acq_sweep 8 gain_phase_dense 1 N``
(or ``gain_phase``), where N counts the rows of the set in the order of the log.

Cycle slips
-----------

``make slips`` reads 2,000 sectors per build and offset on the C read model with the loops closed
from a cold start at 23 dB, and counts a slip when the true sampling offset crosses half a bit from
the bit on which it started (:doc:`verification`). ``make test`` runs one sector at +1000 ppm and
one at -1000 ppm of each build on the design (``rd_slips_8``, ``rd_slips_4``). The table was
measured at 575c4f3 with seed 1. No sector of the 12,000 slips. An
unlocked sector ends the preamble more than 0.125 T from the bit centres.

.. csv-table::
   :header: "Lanes", "Offset (ppm)", "Sectors", "Slipped", "Unlocked at the preamble end", "Worst drift (T)"

   8, -1000, "2,000", 0, 2, 0.226
   8, 0, "2,000", 0, 2, 0.188
   8, +1000, "2,000", 0, 4, 0.191
   4, -1000, "2,000", 0, 0, 0.141
   4, 0, "2,000", 0, 0, 0.125
   4, +1000, "2,000", 0, 0, 0.168

You can repeat one sector with ``build/acq_model/read_slips 8 1000 <sector> 1 1 4`` after
``make slips``.

Jitter over the longest k run
-----------------------------

``make acq_k_run`` reads 20 cold-started sectors per case on the C read model at -3 dB of gain
error, each with a random start phase. The k-run sectors hold the user word of ``rd_k_run`` in
every 16-bit slot, so that every codeword boundary without parity bits between its codewords
holds the longest zero run of the code. A case passes when every sector stays under 3 % T RMS.
The slope is the regression of the timing error of each data bit on the true offset of its two
samples, before the doubling of :doc:`units/loops`.

The table gives the jitter of the worst sector of each case in % T RMS, measured at 575c4f3 with
seed 1. Every case passes, and the worst sector is 2.05 % T RMS, 0.95 % T under the target. Other
seeds are read with ``ACQ_ARGS="--seed N"``.

.. csv-table::
   :header: "Lanes", "Offset (ppm)", "Data", "SNR (dB)", "Worst sector (% T RMS)"

   8, -1000, k run, 23, 1.97
   8, +1000, k run, 23, 2.05
   8, -1000, k run, noise-free, 1.03
   8, -1000, random, 23, 1.27
   4, -1000, k run, 23, 1.77
   4, +1000, k run, 23, 1.77
   4, -1000, random, 23, 1.24

You can repeat one case with ``build/acq_model/read_k_run 8 -1000 k 23 1 6 20 1``, where the
fifth and sixth arguments are kp and ki for both modes.

Gain settling over back-to-back sectors
---------------------------------------

``make gain_settle`` reads 20 back-to-back sectors per build on the C read model with the zone and
the LMS of ``lms_long_run`` (``lms_shift`` 3, 0 ppm, 23 dB), once with the LMS on and once off.
Each sector passes when the 512-bit average of the gain code stays within 3 codes of its value at
bit 8,192. The zero-forcing level of a sector is the code at which a line fitted to the 512-bit
means of the gain error crosses zero.

The zone's gain default is the zero-forcing level of its taps and its ``acq_level`` the preamble
level at that code, which puts the reference zone at 177 and 4213 (:doc:`units/loops`). The table
was measured at 575c4f3 with seed 1 and 20 sectors per run. The distance is the
mean over the sectors of the code less the sector's zero-forcing level.

.. csv-table::
   :header: "Lanes", "LMS", "Worst drift (codes)", "Margin (codes)", "Sectors over 3 codes", "Distance of the acquired code (codes)", "At bit 8,192", "At the sector end"

   8, on, 2.00, +1.00, 0, -1.67, -0.83, +0.21
   8, off, 2.00, +1.00, 0, -1.16, -0.72, +0.03
   4, on, 2.00, +1.00, 0, -0.07, -0.19, +0.39
   4, off, 2.00, +1.00, 0, -0.17, -0.14, +0.49

The long runs ``lms_long_run_8`` and ``lms_long_run_4`` (``make test``, seed 1, 20 sectors) keep
the gain within 2.00 and 1.89 codes and the phase within 4.77 and 4.43 codes. With
``+seed=2 +sectors=60`` one 8-lane sector drifts 6.67 codes against 6, 0.67 code over the limit
(:doc:`known_issues`). Both runs were made at 2d879e2, stale (759bb0c).

Sync rate
---------

``make sync_rate`` reads 10,000 sectors per build at 23 and 24 dB with the loops closed (seed 1,
about 4 CPU-minutes) and counts the sectors lost to framing. At 7af1743, none of the 40,000 was
lost. Mark A was missed and the sector framed on mark B in these counts of sectors:

.. csv-table::
   :header: "SNR (dB)", "8 lanes", "4 lanes"

   23, "22 of 10,000", "24 of 10,000"
   24, "3 of 10,000", "3 of 10,000"

Whole-chip read tests
---------------------

``make test TEST_ARGS='^dv/top/rd_'`` ran 56 read tests at 78ef451, stale (b096767, cb3b9ce,
8c327bc, 7941be9, 313699b, 30d3bee, 55d2136). 54 passed, and the 2 that failed were listed failures
of the second-pass iterations. In no clock of the 44 tests on the read testbench did the gain or
phase code differ from the read model. The tests of the live read-path testbench clock the channel
at fixed codes and do not compare the loops.

.. csv-table::
   :header: "Test", "Figure", "Target", "Margin"

   "``rd_k_run_8``", "2.11 and 1.65 % T RMS at -1000 and +1000 ppm, one sector each", "under 3 % T RMS", "+0.89 % T, stale"
   "``rd_k_run_4``", "1.27 and 1.19 % T RMS", "under 3 % T RMS", "+1.73 % T, stale"
   "``rd_acq_corners_8``, ``rd_acq_corners_4``", "all four corners locked, worst jitter 1.67 and 1.13 %", "every corner locked, under 3 % T RMS", "+1.33 and +1.87 % T, stale"
   "``rd_slips_8``, ``rd_slips_4``", "no slip, no sector lost", "no slip", "met, stale"

At ddba5e7, stale (b096767, a9e9c7c, 4901e06), every sector of the whole-chip read tests was framed
as the read model framed it, with no ``SYNC_MISSED``. Three were framed on mark B (the asperity
sectors of ``rd_asperity_sync_a_8``, ``rd_asperity_sync_a_4`` and ``rd_asperity_preamble_8``), the
forced frames of ``rd_retry_modes_8`` and ``rd_retry_modes_4`` were placed as specified, and the
rest were framed on mark A.

Synthesis by unit
-----------------

The full design does not fit in the machine's memory. A flattened ``make synth`` of ``crz_rdc8``
ran out of the 24 GB in technology mapping, and a hierarchical one ran out after it. Each build is
therefore synthesized in groups of units by ``make -C syn synth-units BLOCK=crz_rdc8`` (or
``crz_rdc4``), from the same config and SDC, at full size and 425 MHz, with
``SYNTH_MEMORY_CAP=9000000``. You can run some of the groups with ``GROUPS`` (for example
``GROUPS="datapath manager"``). The groups are listed in ``syn/Makefile``.

A group is synthesized in the real top, so each unit keeps the parameters of its build. Every unit
outside the group is replaced by a stub (``syn/unit_stub.tcl``) that registers an XOR fold of its
inputs into each of its outputs. A path into a stubbed unit is therefore timed only up to the stub
register, and a path out of one starts at a stub register. Paths between two units of one group
are timed in full. Technology mapping uses the flow's area script (``ABC_AREA=1``).

The slack is the worst setup slack at the slow corner (WC) before placement, against the full
2,353 ps period with 40 ps of setup uncertainty and no exception. Because the target is no
negative slack, the slack is also the margin. Only data pins are timed,
because the reset net is not buffered before placement. Areas are the cell and macro outlines of
the LEF views in um2, without the macro halo. The row ``top`` counts the logic of ``crz_core``
outside the units, from the ``misc`` group. A unit below ``SYNTH_MINIMUM_KEEP_SIZE`` (2,000 cells)
is flattened into ``crz_core``, so the gain loop of the ``loops`` group counts only its 43
registers, and its gates are counted in the core.

A row is present when the unit's RTL folder has not changed since the run. Changes to the shared
package that only add zone fields or constants are not counted.

.. csv-table:: ``crz_rdc8``
   :header: "Unit", "Group", "Cells", "Cell area (um2)", "Macros (area, um2)", "WC slack (ps)", "Measured at"
   :widths: 20, 10, 10, 10, 14, 10, 26

   "``top``", misc, "3,007", 463, 0, "+1,264", "04fb7dd, stale (930f262)"
   "``u_control``", misc, "18,115", "2,796", "4 (1,404)", "+1,026", "04fb7dd, stale (f476212, f46eeaa, 960d544, 5e650f0)"
   "``u_gate``", misc, 64, 23, 0, "+1,591", "04fb7dd, present"
   "``u_status_merge``", misc, 66, 24, 0, "+1,387", "04fb7dd, present"
   "``u_frontend``", misc, "29,000", "3,396", 0, "+1,260", "04fb7dd, stale (b54635a)"
   "``u_format``", misc, "56,032", , , "+867", "d827007, stale (10450a1)"
   "``u_read_output``", misc, "26,432", , , "+1,213", "d827007, present"
   "``u_write_path``", misc, "34,542", , , "+598", "d827007, present"
   "``u_loop_error``", misc, "18,873", , , "+1,456", "d827007, stale (a0eb295, f057bab)"
   "``u_loop_acq``", misc, "122,447", , , "+401", "d827007, stale (b096767)"
   "``u_loop_acq``", loops, "119,740", , , "+395", "bb39901, stale (b096767)"
   "``u_timing_loop``", loops, "3,506", , , "+526", "bb39901, stale (b680d75)"
   "``u_gain_loop``", loops, "43 (registers)", , , "+431", "bb39901, stale (930f262)"
   "``u_equalizer``", datapath, "229,123", "27,885", 0, "+710", "a2ba618, present"
   "``u_fdts``", datapath, "49,023", "5,366", 0, "+1,004", "a511b81, stale (a9e9c7c)"
   "``u_sector_manager``", manager, "321,908", "36,734", "219 (179,561)", "+78", "1ac1195, stale (43ec58d, d3158d4, 69bc41a)"
   "``u_decoder``", decoder, "625,876", "73,766", "734 (74,080)", "+1,016", "8a6ed71, stale (43ec58d)"
   "``u_live_detector`` without its engines", live, "3,481", 467, 0, "+1,650", "5ad0e77, present"
   "``u_replay_detector`` without its engines", replay, "3,790", 501, 0, "+1,631", "79be44a, present"
   "one engine outside its ACS, BMU and SOVA", engine, "39,768", "5,954", 0, "+1,509", "5ad0e77, stale (234dfb0)"
   "one engine: ``u_acs``", engine, "29,304", "3,310", 0, "+1,295", "5ad0e77, present"
   "one engine: ``u_bmu``", engine, "174,637", "20,051", 0, "+1,410", "5ad0e77, stale (0e3d7e7, 86c249f)"
   "one engine: ``u_sova``", engine, "103,044", "11,127", 0, "+1,009", "5ad0e77, stale (dcd40ac)"

.. csv-table:: ``crz_rdc4``
   :header: "Unit", "Group", "Cells", "Cell area (um2)", "Macros (area, um2)", "WC slack (ps)", "Measured at"
   :widths: 20, 10, 10, 10, 14, 10, 26

   "``top``", misc, "4,919", 748, 0, "+1,264", "04fb7dd, stale (930f262)"
   "``u_control``", misc, "18,155", "2,793", "4 (1,404)", "+967", "04fb7dd, stale (f476212, f46eeaa, 960d544, 5e650f0)"
   "``u_gate``", misc, 64, 23, 0, "+1,591", "04fb7dd, present"
   "``u_status_merge``", misc, 66, 24, 0, "+1,344", "04fb7dd, present"
   "``u_frontend``", misc, "17,360", "2,140", 0, "+1,141", "04fb7dd, stale (b54635a)"
   "``u_format``", misc, "45,315", "6,224", 0, "+960", "04fb7dd, stale (f11b6ea, 19a7bd1, 10450a1)"
   "``u_read_output``", misc, "24,709", "3,213", "2 (5,586)", "+1,216", "04fb7dd, stale (933746a, cb3b9ce, 8c327bc)"
   "``u_write_path``", misc, "34,440", "4,173", "14 (3,613)", "+667", "04fb7dd, present"
   "``u_loop_acq``", loops, "117,367", , , "+410", "dbdec09, stale (b096767)"
   "``u_timing_loop``", loops, "3,395", , , "+462", "dbdec09, stale (b680d75)"
   "``u_gain_loop``", loops, "43 (registers)", , , "+444", "dbdec09, stale (930f262)"
   "``u_loop_error``", loops, "9,760", , , "+1,450", "dbdec09, stale (a0eb295, f057bab)"
   "``u_equalizer``", datapath, "96,889", "10,988", 0, "+1,267", "965d146, stale (4c73b8a)"
   "``u_fdts``", datapath, "27,370", "3,093", 0, "+1,060", "965d146, stale (a9e9c7c)"
   "``u_sector_manager``", manager, "280,474", "33,017", "215 (166,013)", "+78", "ea97a69, stale (43ec58d, d3158d4, 69bc41a)"
   "``u_decoder``", decoder, "626,925", "73,914", "734 (74,080)", "+964", "94d7bfb, stale (43ec58d)"
   "``u_detector`` without its engines", live, "4,298", 626, 0, "+1,666", "44ef60e, present"
   "one engine outside its ACS, BMU and SOVA", engine, "38,976", "5,863", 0, "+1,509", "429715a, stale (234dfb0)"
   "one engine: ``u_acs``", engine, "27,826", "3,095", 0, "+1,299", "429715a, present"
   "one engine: ``u_bmu``", engine, "174,491", "20,043", 0, "+1,418", "429715a, stale (0e3d7e7, 86c249f)"
   "one engine: ``u_sova``", engine, "103,797", "11,127", 0, "+988", "429715a, stale (dcd40ac)"

An empty cell was not reported by the run that gave the row. The ``misc`` run at d827007 gave
cells and slack for the five units that it names only.

Each soft detector holds six engines of the same ``crz_sd_engine``. Mapping them one by one did
not finish in 60 minutes, so the ``live`` and ``replay`` groups stub every engine
(``GROUP_live_PARTS`` in ``syn/Makefile``), and ``synth-units`` first synthesizes one engine of
the build alone in ``syn/wrappers/crz_sd_engine_syn.sv`` (``make -C syn synth-engine``). The
wrapper registers every port of the engine, and those registers are in the row of the engine
outside its ACS, BMU and SOVA. Two kinds of path cross this cut and are timed in two pieces: from
the dispatch through the routing compare into an engine's stores, and from the reorder row
pointer through an engine's LLR read multiplexer. In ``crz_rdc8`` one engine with its wrapper
registers is 346,753 cells and 40,441 um2, so the six engines of a detector are 2.08 million cells
and 242,646 um2. In ``crz_rdc4`` one engine is 345,090 cells and 40,128 um2, and six are 2.07
million cells and 240,769 um2.

Every row of these tables meets 425 MHz at the slow corner before placement. The least slack
is in the sector manager (+78 ps, stale), on the path from a writer's output register through
the slot steering to the write enable of a parity macro.

Pieces
~~~~~~

The layout pieces are synthesized alone with ``make -C syn synth-<piece>``, at 425 MHz with the
port budgets of :doc:`layout` (Constraints). Their cells and slack before placement are given with
their contents in :doc:`layout` (Pieces). The ``u_loop_acq`` rows above come from the estimator
before it was split into its sub-units.

Write path
~~~~~~~~~~

The write path was measured alone at 04fb7dd with ``make -C syn synth-group
BLOCK=crz_rdc8 GROUP=write GROUP_write=u_write_path SYNTH_MEMORY_CAP=9000000``, with the cells of
each module from the Yosys statistics of the same run. The LDPC encoder adds one circulant per
clock to a syndrome row held in a row RAM, which also holds the solved parity.

.. csv-table::
   :header: "Module", "Cells"

   "``crz_write_encoder`` without the modulation encoders", "18,691"
   "``crz_mod_encoder``, two instances", "6,838"
   "Row RAM, ``crz_ram_1r1w`` of 32 x 256 bits", "8 cells and 6 ``fakeregfile_32x46`` macros"
   "Code RAMs, two ``crz_ram_sp``", "694 cells and 8 ``fakeram7_256x34`` macros"
   "``crz_write_serializer``", "5,533"
   "``crz_crc32``", "817"
   "``crz_write_path`` own logic", "2,298"
   "Write path in total", "34,865 cells, 4,213 um2 of cells, 3,613 um2 of macros, +598 ps"

Gate-level and layout results are in :doc:`layout`.

CI
--

The last cold ``.ci/run`` on an idle machine ran the tree at 7696b57 in a fresh clone on 8 cores,
with an empty ``HOME`` and nothing in ``ccache``, while every other job on the machine was stopped.
It took 18.9 minutes. ``make ci`` counted 6,664 CPU seconds (111 CPU-minutes) in its targets, 11
over the budget of 100, and ``/usr/bin/time`` of the whole run counted 6,271 s (5,750 user, 521
system). The difference of 393 s between the two counts has not been traced. The split that
``make ci`` prints:

.. csv-table::
   :header: "Part", "CPU seconds", "Of which top level"

   "Test builds (49)", "2,790", "1,463"
   "Test seeds", "1,915", "1,401"
   "Planted faults (31)", "1,066", ""
   "Lint, elab, formal, coverage and the script checks", "892", ""
   "Total", "6,664", ""

That run ended with 224 passed and 4 failed: ``acc_closed`` (:doc:`known_issues`),
``rd_model_check``, the generated-file check and coverage.

The latest run, of 46e4a79 in a fresh clone with an empty ``HOME`` and a cold ``ccache``, ran
beside two to three layouts, so its times are not quiet-machine figures. It took 57.9 minutes
and 270 CPU-minutes (test builds 119, seeds 94, planted faults 28) and gave 275 passed and 0
failed. ``rd_frozen_retry_4``, ``rd_acq_corners_8``, ``rd_acq_corner_points_8`` and
``rd_preamble_defect_8`` were reported as listed failures, and ``rd_defect_mark_8``, then still
listed, passed. Line and branch coverage were 99.1 % (3,082 of 3,109) and 97.3 % (1,735 of
1,784), with 88 of 88 cover points hit, all 31 planted faults were killed or proved equivalent,
and the 8 proofs and 2 elaborations passed.

.. csv-table::
   :header: "Figure", "Value", "Target", "Margin", "Measured at"

   "Wall-clock time, 8 cores", "18.9 minutes", "half an hour", "+11.1 minutes", "7696b57"
   "CPU time, user and system", "111 CPU-minutes (``make ci``)", "100 CPU-minutes, so that a 2-core machine finishes within 2 hours", "-11 CPU-minutes", "7696b57"

Coverage and planted faults
---------------------------

``make coverage`` merges the data that ``make test`` leaves and fails if lines or branches fall
below 90 %, if a cover point of :doc:`verification` is missed, or if a selected seed left no data.
The exclusions are in ``dv/coverage/exclusions.vlt``, each with its reason.

.. csv-table::
   :header: "Figure", "Value", "Target", "Margin", "Measured at"

   "Lines", "3,082 of 3,109 (99.1 %)", "90 %", "+9.1 %", "46e4a79"
   "Branches", "1,735 of 1,784 (97.3 %)", "90 %", "+7.3 %", "46e4a79"
   "Cover points", "88 of 88", "every point", "met", "46e4a79"
   "Planted faults", "31 rows, 30 killed, M37 proved equivalent by ``fmt_mutant_m37``", "every fault killed, at most two waived", "met, both waivers unused", "46e4a79"
   "Lint and elaboration (``make lint``, ``make elab``)", "4 of 4 lint runs and 2 of 2 elaborations pass", "no warning without a waiver, no latch, loop or bad driver", "met", "46e4a79"
   "Proofs (``make formal``)", "8 of 8 pass, at the sizes and depths of :doc:`verification` (Proofs)", "every invariant proved", "met at those sizes and depths", "46e4a79"

The coverage figures come from the data that the tests of the CI run of 46e4a79 left. That run
ended with 0 failed, and no proof is a listed failure, so every lint run, elaboration and proof
passed in it.
