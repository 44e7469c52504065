Channel model
=============

The testbench channel turns the bits on the write port into the samples on the ADC port. It
holds one long track of NRZ bits, written by the write path (or directly by a test) and read
back by an AFE model that follows the gain and phase codes of the DUT. The head and medium
follow *The Role of SP in Data-Storage*, sections "Communication Channel Model for the
Read/Write Process", "Media Noise", "Nonlinearity" and "Performance Comparison". The code is
in ``dv/model/chan_medium.c``, and ``crz_model.h`` declares it.

Time is counted in code-bit periods T. Bit k of the track occupies the interval k to k + 1,
and its transition (where x(k) differs from x(k-1)) is nominally at time k. Every bit that has
never been written is 0, so the track outside the written sectors is DC-erased.

Readback
--------

The noiseless readback is the sum of the step responses of the transitions within reach,

.. code-block:: text

   z(t) = sum over k of (x(k) - x(k-1)) * A(k) * h(t - t(k), w(k))

so a transition from 0 to 1 gives a positive pulse whose peak is 1. Two step responses are
available:

.. list-table::
   :header-rows: 1

   * - Shape
     - Step response
   * - Lorentzian (``CRZ_SHAPE_LORENTZIAN``)
     - h(t) = 1 / (1 + (2t / PW50)^2), equation (8) with w = PW50 / 2
   * - MR-like (``CRZ_SHAPE_MR``)
     - A Gaussian pulse exp(-ln 2 (2t / W)^2) with a leading half width and a trailing half
       width whose ratio is ``mr_ratio`` (1.25 by default). Their mean is PW50.

A transition that is wider by a factor (1 + dw) has its time axis stretched by that factor and
its peak lowered by the same factor, so its area does not change.

Density
^^^^^^^

The user density follows equation (34), Du = PW50 / user bit period. The user bit period is
the data field length over the user bits, 38,690 T / 32,768 = 1.1807 T, so that

.. code-block:: text

   PW50 = Du * 38,690 / 32,768 T

The reference density is Du = 2.0 (PW50 = 2.3615 T). The preamble, marks and postamble are
format overhead and do not enter the density.

Transition placement
^^^^^^^^^^^^^^^^^^^^

The written position t(k) of a transition at bit k is

.. code-block:: text

   t(k) = k + precomp(k) / 32 - shift(k) + jitter(k)

``precomp(k)`` is the code on ``wr_precomp`` for that bit. ``shift(k)`` is the nonlinear
transition shift: ``nlts1`` when bit k-1 also has a transition, otherwise ``nlts2`` when bit k-2
has one, otherwise 0. The position jitter (``jitter_position``, in T) and the width jitter
(``jitter_width``, a fraction of PW50) are Gaussian, drawn once when the bit is written, so a
re-read sees the same transition noise. The amplitude A(k) is (1 - ``partial_erasure``) to the
power of the number of transitions in bits k-1 and k+1, times (1 - depth) for every media defect
that covers bit k.

MR asymmetry adds ``mr_asymmetry`` * z(t)^2 to the readback. A thermal asperity at bit p adds
a baseline of amplitude a * exp(-(t - p) / d) from time p on, where d is its decay in bits.

Noise
^^^^^

The SNR follows equation (33): the peak of the isolated step response (1) over the RMS noise in
the band from 0 to 1/PW50. The electronics noise is white up to the sampler's Nyquist frequency
1/(2T), so each sample gets an independent Gaussian value with

.. code-block:: text

   sigma_band   = 10^(-SNR/20)
   sigma_sample = sigma_band * sqrt(PW50 / 2T)   when PW50 > 2T, otherwise sigma_band

The noise is drawn afresh on every read.

AFE
---

``crz_chan_clock`` is called once per DUT clock with the codes that the DUT drives in that
clock, and it returns that clock's LANES samples. The codes apply to the samples of two calls
later, and nominal codes (gain 128, phase 0) apply before the first. Sample s after
``crz_chan_read_begin(position)`` is taken at

.. code-block:: text

   t(s) = position + s * (1 + ppm * 1e-6) + 0.5 + read_offset + phase / 128

where ``phase`` is the applied phase code unwrapped by the shorter way, so a change from 127
to 0 moves one step later and a change of exactly 64 codes moves back. With nominal codes and
no offsets, the samples are at the bit centres. The sample is scaled by
10^(((gain_code - 128) * 0.1 + gain_error_db) / 20) and by ``adc_scale``, rounded to the
nearest integer (halves away from zero) and saturated to -32..31. Note that with a symmetric
step response the sample at the centre of bit k does not depend on x(k), so the equalizer must
provide the delay to its target.

Sampling instants
^^^^^^^^^^^^^^^^^

The model records the instant t(s) of every sample it takes, so that you can measure how well
the timing loop tracks. The residual timing error of a sample is its instant minus the nearest
bit centre,

.. code-block:: text

   e(s) = t(s) - floor(t(s)) - 0.5        (-0.5 <= e < 0.5, in T)

and the bit it samples is floor(t(s)). A cycle slip shows as a change of floor(t(s)) - s by
one between two samples of a locked read. The record holds the newest 131,072 samples.

.. list-table::
   :header-rows: 1

   * - Function
     - Returns
   * - ``crz_chan_instants(h, instant)``
     - The instants of the LANES samples of the last ``crz_chan_clock`` call
   * - ``crz_chan_next_instant(h)``
     - The instant of lane 0 of the next ``crz_chan_clock`` call. Its phase code is already
       known, so a testbench can raise the read gate on the clock whose first sample reaches a
       given track position, whatever the frequency offset and the phase.
   * - ``crz_chan_timing_error(t)``
     - e for an instant t
   * - ``crz_chan_instant_ptr(chan, s)``
     - t(s), or NaN for a sample outside the record

Parameters
----------

Set a parameter by name with ``crz_chan_set(handle, name, value)``. The defaults are these.

.. list-table::
   :header-rows: 1

   * - Name
     - Default
     - Meaning
   * - ``user_density``
     - 2.0
     - Du
   * - ``shape``
     - 0
     - 0 Lorentzian, 1 MR-like
   * - ``mr_ratio``
     - 1.25
     - MR-like trailing over leading half width
   * - ``snr_db``
     - 200
     - SNR of equation (33), in dB. 200 and above turn the noise off
   * - ``jitter_position``, ``jitter_width``
     - 0
     - RMS transition jitter
   * - ``nlts1``, ``nlts2``
     - 0
     - Nonlinear transition shift, in T
   * - ``partial_erasure``
     - 0
     - Amplitude loss per adjacent transition
   * - ``mr_asymmetry``
     - 0
     - Quadratic readback coefficient
   * - ``ppm``
     - 0
     - Sampling frequency offset
   * - ``gain_error_db``
     - 0
     - AFE gain error
   * - ``adc_scale``
     - 16
     - ADC LSBs per unit readback at the nominal gain code
   * - ``read_offset``
     - 0
     - Sampling instant offset, in T

Media defects and asperities are added with ``crz_chan_add_defect(handle, position, length,
depth)`` and ``crz_chan_add_asperity(handle, position, amplitude, decay_bits)``, at any bit
position. A 128-bit defect of depth 1 is a full dropout.

Floating-point channel
----------------------

``dv/model/chan_float.c`` is the accuracy reference. It records random NRZ bits on the same medium,
samples them at the bit centres without quantization, designs a least-squares FIR (10 taps by
default, best delay) toward an integer target, and detects with a 16-state Viterbi whose branch
metric uses a data-dependent 2-tap noise predictor and a variance per pattern of the three
newest bits, trained on known data. With prediction off it is the plain Viterbi detector for
the target. The error rate counts code bits c(k) = x(k) xor x(k-1). When no target is given,
every zero-sum integer target with g0 > 0 and a sum of tap magnitudes of at most 7 is tried, and the one with
the largest target energy over equalized error is kept.

With ``adaptive`` set, the model also runs its own loops, all in floating point and all driven
by the written bits, so they show what the loops can reach without decision errors. The
equalizer starts from the least-squares taps with every tap except the largest scaled by
1 - ``detune`` (0.5), and adapts by LMS with a step of ``lms_step`` / (taps x input power). The
largest tap is held, because a zero-forcing AGC (step ``gain_step``) scales the samples ahead of
the equalizer. A Mueller-Muller detector on the equalized samples drives a second-order timing
loop (``timing_kp``, ``timing_ki``) that moves the sampling instant, so a ``read_offset``, a
``ppm`` offset and a ``gain_error_db`` of the channel are tracked. The loops adapt for
``adapt_bits`` bits, the noise predictors are then trained, and the loops keep running while the
error rate is counted. Chunks are recorded afresh every 65,536 bits, and the loops skip the 128
bits at either end of a chunk. A ``source`` callback can supply the NRZ bits, for example the
data fields of written sectors.

Note that the joint solution of the LMS and the AGC is not the least-squares one. Its MSE is
higher, because the AGC removes the shrinkage of the least-squares taps, but the error rate of the
noise-predictive detector is lower (3.3e-3 for least squares and 2.9e-3 adaptive at 20 dB with
target [3, 0, -3], measured by the ``chan_float`` check).

``crz_float_ber(snr_db, du, bits, seed)`` returns the error rate, and
``crz_float_snr_for_ber(ber, du, bits, seed)`` the SNR at which the rate falls to a given value
(1 dB steps, then interpolation of log BER).

The figures below were measured with ``crz_float_ber`` (Lorentzian step response, Du = 2.0, the
target picked by the model, noise prediction on, random NRZ data without the modulation code,
seed 7, 3 million bits per point). The error rate reaches 10^-5 at about
23.3 dB by interpolation.

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - Code-bit error rate
   * - 20
     - 3.6e-3
   * - 21
     - 8.9e-4
   * - 22
     - 1.7e-4
   * - 23
     - 2.7e-5
   * - 24
     - 6.7e-7
   * - 25
     - 0 (no error in 3 million bits)

Checks
------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``dv/unit/chan_snr``
     - For five shape, density and SNR cases: PW50 of the measured step response within 0.5 %
       of Du x 1.1807 T, and the SNR measured from the step peak and the periodogram of
       2^17 noise samples over 0..1/PW50 within 0.15 dB of the request, with a flat noise
       spectrum. Also the precompensation delay, the cancellation of a nonlinear shift by the
       matching code, defects and asperities, the AFE sampling instants and their record, the
       two-clock code latency, the phase wrap and a phase ramp through it, the gain code,
       frequency offsets of +1000, -1000 and -500 ppm, gain errors of +6 and -6 dB and the
       gain code that cancels one, and the timing error.
   * - ``dv/unit/chan_env_8``, ``chan_env_4``
     - The testbench environment without a DUT: one sector built by the write model is played on
       the write port, the write monitor and the stored track must hold its bits, and every
       sample of a read window aligned to the first written bit must equal the readback at its
       expected instant.
   * - ``dv/unit/chan_wr_model``
     - The write model on its own: the CRC check value, the precoder, the modulation code (the
       count of valid words, the examples of the modulation page, every round trip and the run
       limits of a random coded stream), the LDPC parity, the sector layout against the read
       model's own position map, and the rules of the write status queue.
   * - ``dv/unit/chan_float``
     - No error on a noiseless channel, an error rate that falls from 16 to 20 to 24 dB, noise
       prediction better than the plain detector at 20 dB, and the adaptive mode at 20 dB with a
       0.15 T sampling offset, 300 ppm and a 2 dB gain error below 1.3 times the least-squares
       error rate on an ideal AFE and below half the rate of the detuned taps.
