Accuracy measurement
====================

The accuracy target compares two chains on the same testbench channel. The fixed-point chain is
the bit-exact live model (front end, equalizer with its LMS adaptation, FDTS/DF, gain and timing
loops) fed with the 6-bit ADC samples of the AFE model, followed by the bit-exact model of the
soft detector. Its detector BER counts the hard decisions of the soft detector on the code bits
of the data field, before the decoder. The floating-point chain is ``dv/model/chan_float.c`` in
its adaptive mode, with its own LMS equalizer, AGC, timing loop and 16-state noise-predictive
Viterbi detector (:doc:`channel`, Floating-point channel). Both chains read the data fields of
sectors written by the write model, so the data carry the modulation code and the parity, and
both use the same target.

The user density is Du = 2.0 and the step response is Lorentzian. The SNR follows the channel
definition, with no jitter, no nonlinearity and no AFE offsets.

Running the sweep
-----------------

You run the measurement with ``make accuracy``. The script ``dv/accuracy/run_accuracy.sh``
builds the harness ``dv/accuracy/crz_accuracy.c`` with the C models and writes its output to
``build/accuracy/accuracy.log``. Arguments for the harness go in ``ACCURACY_ARGS``, for example
``make accuracy ACCURACY_ARGS=--hold-loops``.

.. list-table::
   :header-rows: 1

   * - Argument
     - Default
     - Meaning
   * - ``--start``, ``--step``, ``--points``
     - 21, 0.5, 16
     - SNR sweep in dB
   * - ``--errors``
     - 100
     - errors after which a point stops
   * - ``--fixed-bits``, ``--float-bits``
     - 15,000,000, 20,000,000
     - bit limit of a point
   * - ``--target G0 G1 G2``
     - picked
     - target of both chains
   * - ``--lms-shift``
     - 8
     - ``eq.lms_shift`` of the fixed chain
   * - ``--no-adapt``
     - off
     - runs the fixed chain with ``eq_adapt`` low
   * - ``--hold-loops``
     - off
     - sets ``timing_freeze`` and, after the acquisition's gain load, ``gain_freeze``
   * - ``--chain``
     - both
     - ``fixed`` or ``float`` runs one chain alone
   * - ``--gain-offset``
     - off
     - holds the AFE gain code at ``gain_default`` plus the offset for the whole track, for use
       with ``--hold-loops``
   * - ``--seed``, ``--du``
     - 1, 2.0
     - seed and user density

Each chain steps the SNR up until its BER falls below 1e-5, and the crossing is interpolated
linearly in log BER between the two points around it. A crossing whose lower point has no error
is only a bound, and the run then fails. The run ends with the loss of the fixed chain and fails
when the loss is above 0.5 dB.

Setup of the fixed chain
~~~~~~~~~~~~~~~~~~~~~~~~

At every SNR the zone is set up as firmware would do it, following the scaling rules of
:doc:`units/equalizer` (Scaling):

#. The zone comes from ``crz_model_design_zone_loaded`` at that SNR. It loads the ADC to 28
   codes per unit of readback (``gain_default`` 177, ``acq_level`` 4213, amplitude thresholds
   scaled by 1.75, ``llr_shift`` 2), and its factory taps are the adapted design for a gain of
   1.758 with the main cursor on t4 (:doc:`units/equalizer`, Factory taps). A design whose
   largest tap is elsewhere stops the run.
#. The target is the one the floating-point model picks at 23 dB, scaled up as far as the 4-bit
   taps and the detector levels allow. At Du = 2.0 this is [3, 0, -3].
#. Two sectors settle the loops and the taps. The noise predictors are then trained on two
   further sectors against the written bits. Each pattern gets its 2-tap predictor rounded to 7
   fraction bits, a weight of 64 times the smallest residual variance over its own, and a bias
   of the same scale times the log of that ratio.
#. The counted sectors follow. They are read back to back from tracks of 24 sectors, with the
   read gate opened 4 clocks ahead of each, and the codes reach the AFE model two clocks after
   the live model drives them, as they do through the pins of the top.

With ``--hold-loops`` the timing loop is frozen throughout. The gain loop is frozen from clock
60 (8 lanes) or 120 (4 lanes) of each gate to the end of the gate, so that the acquisition's gain
load, read from the preamble, sets the gain code, which then stays there. The first
decision-directed update comes after that clock. The freeze is cleared over the gap, as
:doc:`units/equalizer` (ADC loading) requires for a held measurement, so that every sector
starts at ``gain_default``. A freeze that is kept over the gap starts each sector at the code the
one before it was held at. The start clock then moves the code to ``gain_default`` on the samples
of the fifth preamble clock, the first full preamble window carries two codes and is not a coarse
window, and at 20 dB the next windows often fail the clean test of a late coarse window, which
moves the coarse window and its single-window gain load several clocks later.
Long points report their progress on the terminal every 4 million bits, and the log keeps one
line per point.

A sector framed away from its written position by the format model is reported as a frame miss
and still counted at its written position.

Results
-------

Each point below was run on its own with 1,000 errors, LMS on with ``lms_shift`` 8, for example
``make accuracy ACCURACY_ARGS="--chain fixed --start 23.0 --points 1 --errors 1000 --fixed-bits
80000000"``, and with ``--chain float`` and ``--float-bits`` for the floating-point chain. A point
ends at its error count or at its bit limit, whichever comes first. The errors come in pairs and
short bursts, so the uncertainty of a BER is taken as that of half its error count, and the
uncertainty of a crossing follows from the two points around it. The points were measured at
2d879e2, stale (759bb0c).

.. list-table::
   :header-rows: 1

   * - Chain
     - Points around the crossing
     - Crossing of 1e-5
     - Loss
   * - Floating point
     - 1.066e-5 at 23.0 dB (1,002 errors in 94 million bits), 3.73e-6 at 23.5 dB (224 errors
       in 60 million bits, stopped there)
     - 23.03 dB, within 0.02 dB
     -
   * - Fixed point, loops closed
     - 1.789e-5 at 23.0 dB (1,000 errors in 55.9 million bits), 5.862e-6 at 23.5 dB (469
       errors in 80.0 million bits, at the limit)
     - 23.26 dB, within 0.02 dB
     - 0.23 dB, within 0.03 dB

The floating-point chain also read 3.650e-5 at 22.5 dB (1,022 errors). The format model framed
every fixed-point sector at its written position. With 100 errors a point the crossing moves by
about 0.1 dB between runs. The held mode, with its freeze cleared over the gap, has not been
swept at these SNRs.

Fixed-point scaling
~~~~~~~~~~~~~~~~~~~

Without the scaling rules, with the ADC at 16 codes per unit and weight 255, the fixed chain
crossed at 23.67 dB, 0.58 dB behind. These single changes were measured on a copy of the models
outside the repository, with the loops held, 200 errors a point and the same data and noise
for every row.

.. list-table::
   :header-rows: 1

   * - Change from that set-up
     - BER at 23.0 dB
     - BER at 23.5 dB
   * - None
     - 3.99e-5
     - 1.46e-5 (a separate run, 400 errors)
   * - Equalizer output saturating at ±255 or ±511 (9 or 10 bits)
     - 3.87e-5 (the same decisions for both)
     - 1.50e-5
   * - 12 or 8 LSB per target unit
     - 3.17e-5, 3.18e-5
     - 1.08e-5, 1.20e-5
   * - Weight 64 or 128 for the smallest variance, or the metric clamp at 4,095
     - 2.94e-5, 2.90e-5, 2.94e-5
     - 1.23e-5 (weight 64 and 128)

A wider equalizer output therefore buys nothing, and the 8-bit saturation is not the cause.
The clipped branch metric of the soft detector is, together with the loading of the 6-bit ADC.
The zone rules of :doc:`units/equalizer` (Scaling) fix both, and the sweep above uses them.

Known limits
------------

* The equalizer output saturates at 127, 31 LSB above the outer level of [3, 0, -3]. With the
  adapted factory taps 3.7 % of the samples reach it at 23 dB, loops closed. On a copy of the
  models with the output widened to 10 bits, the same 200 sectors read 94 errors in place of
  126, so the 8-bit output costs about 0.1 dB at the crossing.
* With the loops closed at 20 dB the timing loop can slip a cycle inside a sector. The harness
  then counts that sector and the rest of its track at the written position, which reads a BER
  near 0.2. Over seeds 1 to 6 with 48 counted sectors each, seed 2 slips with both the adapted
  and the least-squares factory taps, and seed 3 with the adapted taps only (on a copy of the
  harness that takes either design). No slip has been seen at 23 dB.
* ``acc_held`` and ``acc_closed`` run seed 1, where the fixed chain reads 2.869e-3 and 3.153e-3
  against 4.367e-3. With seed 2 they read 2.585e-3 and 2.882e-3 against 3.793e-3. With seed 3
  the held check passes (3.089e-3 against 3.973e-3) and the closed one fails on such a slip
  (2.588e-1). The other seeds were run on the binary of ``acc_closed`` with ``+seed=N`` and
  ``+hold_loops=0`` or ``1``.
* No sector is lost to framing at 23 and 24 dB with the loops closed, and a few are framed on
  mark B (``make sync_rate``, :doc:`results`, Sync rate).
* The RTL match of the fixed chain rests on the lockstep tests (``dv/top/rd_live_*`` and
  ``dv/top/rd_lms_*``), which compare every output of the live units with the same model each
  clock. ``dv/top/rd_lms_accuracy_8`` does this at the set-up of the sweep (23 dB, loaded zone,
  target [3, 0, -3], ``lms_shift`` 8, adaptation on, no asymmetry) with the AFE gain held at
  ``gain_default``. It trains the predictors on two sectors of the design's own samples and
  counts the detector errors of four more (10 errors in 154,760 bits in ``make test``).
  With ``+sectors=40`` it showed no mismatch in 40 sectors and a detector BER of 2.04e-5 (30
  errors in 1,470,220 bits), against 1.789e-5 in the sweep at the same SNR with the loops
  closed.

Checks
------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``dv/unit/acc_held``
     - With the loops held, the fixed chain at 20 dB has no higher BER than the floating-point
       chain at 19.5 dB (four counted sectors against 300,000 bits).
   * - ``dv/unit/acc_closed``
     - The same with the loops closed.
   * - ``dv/top/rd_lms_accuracy_8``
     - The RTL front end, equalizer and FDTS match the model every clock at the set-up of the
       sweep, over six sectors (``+sectors=N`` for more).
   * - ``dv/unit/lms_long_run_8``, ``lms_long_run_4``
     - 20 sectors of the live model at 23 dB and 0 ppm with every loop closed and
       ``lms_shift`` 3. Every 512-bit average of the phase code, the gain code and the tap
       energy from bit 8,192 to the end of a sector stays within 6 codes, 3 codes and 0.5 dB of
       the average at bit 8,192.
