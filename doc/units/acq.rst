Acquisition
===========

The acquisition unit (``cup_acq``) finds the preamble that the resampler
predicts, measures the residual CFO on the derotated stream and the channel's
power centroid on the preamble estimate, and hands both to the tracking loops
as corrections. The algorithm and the result it must give are defined in the
waveform specification (section "Arrival time and acquisition"). This note
covers the implementation, its fixed-point formats and where it departs from
floating point.

Structure
---------

::

   i_eslot --> cup_acq_corr (two delay lines, running P and R) --> cup_acq_plateau (gate, best point)
   i_finv  --> cup_acq_disc (12-bin phase-slope sum S) ----------------------+
   i_bin   --> cup_acq_cir (peak, neighbours, total power, power RAM) -------+--> post: CORDIC,
                                                                                 divider, tests,
                                                                                 timing --> o_result

* ``cup_acq_corr`` keeps two delay lines of 2,048 samples (``cup_acq_delay``,
  one-port RAM of 512 words of four samples, read on the first sample of a
  word and written on its last) and the running sums ``P`` and ``2R``.
* ``cup_acq_plateau`` gates the metric on candidate arrivals, normalizes
  ``P`` and ``2R`` by one shift and keeps the gate sample of largest ``|P|``.
* ``cup_acq_disc`` sums ``Hp(k) conj(Hp(k-12))`` over the pairs of the
  specification as the product stream passes in natural order.
* ``cup_acq_cir`` takes one copy of each of the 2,048 lags of the inverse
  block, tracks the peak inside the lag window and the total power, writes
  every lag power into a RAM and reads the two neighbours of the peak once
  the block has passed.
* ``cup_acq_cordic`` (vectoring, 20 micro-rotations) and ``cup_acq_div``
  (restoring, one quotient bit per cycle) serve the post-processing in
  ``cup_acq``.

The correlator runs on every valid slot in every mode. Only the attempt
control looks at the mode.

Attempt sequence
----------------

An attempt runs while ``i_mode`` is ACQUIRE or HOLDOVER.

1. The unit waits until the predicted preamble start ``i_preamble_t`` lies
   more than 512 samples ahead of the current slot, and then follows it.
   256 samples before the predicted start it freezes the prediction, latches
   ``i_cfg`` and raises BUSY. The resampler moves its prediction to the next
   frame once the preamble has started, so the freeze must come first.
2. The gate covers the samples whose candidate arrival ``T - 4095`` lies
   within ``W`` of the prediction. It closes with the first sample past it.
3. The next complete ``i_finv`` block (``first`` to ``last``, 4,096 bins)
   gives ``S``.
4. The next complete inverse block on ``i_bin`` gives the peak, its
   neighbours, the total power, the backoff (from
   ``i_frame_cfg[tag.frame_gen]`` at the first bin) and the frame number.
5. 35 cycles of post-processing later ``o_result`` pulses, ok or fail, and
   the unit waits for the next prediction.

Blocks that start before their step is reached are ignored, as are forward
bins. An attempt that has not received both blocks 65,535 cycles after its
gate closed ends as a failure.

The attempt is abandoned, with no result, when ``i_abort`` is high, when the
mode leaves ACQUIRE and HOLDOVER, or by the datapath reset. An abort or mode
change in the cycle before the result pulse suppresses it. The pulse itself is
not taken back by an abort in its own cycle. After an abort the unit waits for
a prediction more than 512 samples ahead, which after a switch is normally
the next frame's.

Fixed-point formats
-------------------

======================  ==========================================================
quantity                format
======================  ==========================================================
delay-line sample       16-bit I and Q as received, gap slots forced to zero
correlation term        ``r(n) conj(r(n-2048))`` exact, truncated by 4 bits
energy term             ``|r(n)|^2``, truncated by 4 bits
``P``, ``2R``           42-bit running sums, low 21 bits one stage ahead of the
                        high 21 bits
normalized point        one shift brings ``2R`` below 2^16, so both parts of
                        ``P`` fit 16 bits
best-point key          ``|P|^2`` as a 7-bit exponent and 16-bit mantissa
threshold test          ``2 |P'|^2 >= thr * floor((2R')^2 / 2^16)``
``S``                   44-bit sums, normalized to 15 bits for the CORDIC
lag power               ``I^2 + Q^2`` of the inverse output, 32 bits
total power             44 bits
peak over mean test     both sides as 16-bit mantissas with exponents
interpolation           powers shifted so the peak has 16 bits, quotient with
                        8 fraction bits, clamped to +-1/2
CORDIC angle            units of 3 * 2^-24 cycles
``o_result.cfo``        3 * angle * 2^13 (2^-48 cycles per sample)
``o_result.timing``     Q24.40, from a table of j * 4096 / 12 samples minus the
                        angle times 2^26, wrapped to +-1,024 samples
======================  ==========================================================

The CORDIC works in units of 3 * 2^-24 cycles because the discriminator
turns a phase into ``4096 / 12`` samples per cycle, so in these units the
delay is the angle shifted by 14 bits and no division by three is needed.
The running sums are exact, because every term that leaves the window is
recomputed from the same delay-line values with the same truncation as when
it entered. Until a line has been filled after reset its output is taken as
zero, and a point is used only once its whole window lies after the reset.

Departures from floating point
------------------------------

* The best point is ranked by the 16-bit mantissa of ``|P|^2``, so two
  plateau points within 2^-15 of each other may rank either way.
* The candidate arrival is ``T(n) - 4095`` rather than ``T(n - 4095)``. The
  two differ by the time-base rate error over 4,095 samples, below 0.3
  samples at 73 ppm.
* Over all unit tests the CFO was within 1.4e-4 subcarrier (14 Hz) and the
  timing within 0.005 samples of the floating-point reference on the same
  streams.

Ports
-----

==================  ===  =========================================================
port                dir  use
==================  ===  =========================================================
``i_eslot``         in   derotated slots with T
``i_preamble_t``    in   resampler prediction of the next preamble start, Q48.16
``i_finv``          in   preamble product of the channel estimator
``i_bin``           in   FFT output, inverse blocks only
``i_frame_cfg``     in   backoff of the preamble's frame generation
``i_mode``          in   attempts in ACQUIRE and HOLDOVER
``i_abort``         in   switch applied: abandon the attempt
``i_cfg``           in   window, thresholds, agreement tolerance
``o_result``        out  one pulse per completed attempt
``o_status``        out  BUSY, LAST_OK, CFO, TIMING and the two counts
==================  ===  =========================================================

``o_status.cfo`` is ``o_result.cfo`` shifted right by 8 bits and
``o_status.timing`` is ``o_result.timing`` shifted right by 24 bits, both
taken with every result, ok or fail. The counts saturate and are cleared by
the datapath reset.

Latency and budget
------------------

The unit adds 46 cycles after the last inverse bin. In the unit testbench,
which places the forward bins 4,144 cycles after the window, the product
stream 32 cycles after the forward bins and the inverse bins 4,144 cycles
after the product, the result came 20,520 to 20,710 cycles after the
predicted end of the preamble. The rest of that time belongs to the FFT and
the channel estimator.

SRAM
----

==================  ======================  ===========
array               words                   macros
==================  ======================  ===========
first delay line    512 x 128               8 x 256x32
second delay line   512 x 128               8 x 256x32
lag power           2,048 x 32              1 x 2048x39
==================  ======================  ===========

Synthesis
---------

The unit alone was synthesized at the ASAP7 slow corner with a 2.5 ns clock
and input and output delays of 750 ps. It has 34,396 cells, 7,580 of them
registers, and a reported area of 13,984 um^2 beside its 17 macros. The clock
is met by the layout estimate with 13 ps to spare, and by the estimate of a
build for speed with about 1.2 ns. The latest path is a 16x16 product of the
correlator.

Tests
-----

The generator ``dv/acq/gen.py`` builds preambles and data symbols with the
waveform code of the reference model, passes them through a channel (delay,
echo, CFO, AWGN) and plays the derotated slots with 1 % invalid and 0.5 %
gap slots. It computes the FFT and channel-estimator streams from the
formats of their unit notes with NumPy (block exponent, bit-reversed order,
``Hp = Y conj(X_0) / 2``) instead of instantiating those units. The checker
``dv/acq/check.py`` runs the floating-point reference ``dv/acq/model.py`` on
the same streams and compares every result with it (ok exactly, CFO within
1e-3 subcarrier, timing within 0.02 samples) and with the channel truth. The
testbench checks the status against each result. Every run starts from a
random register state.

==================  =============================================  ================
test                stimulus                                       truth limits
==================  =============================================  ================
``acq_cfo``         CFO from -30 to +30 kHz, 10 and 15 dB SNR      see below
``acq_delay``       preamble 1,000 samples early and late,         see below
                    fractional delays, peak at the lag wrap,
                    HOLDOVER
``acq_multipath``   -6 dB echo 40 samples late, against the        see below
                    power centroid
``acq_pattern``     stronger 2,048-periodic pattern with another   fail, or the
                    CFO whose plateau lies in the gate ahead of    preamble's own
                    the preamble                                   values
``acq_decoy``       periodic symbol 127 at +6 dB with the          fail; ok when
                    preamble 3,800 to 4,200 samples late, and      the preamble is
                    900 early or 700 late                          in the gate
``acq_noise``       noise only                                     fail every time
``acq_abort``       abort in the gate, product, CIR and post       no result, unit
                    phases, mode changes, late ACQUIRE entry       busy at the event
``acq_reset``       datapath reset in the gate, CIR and post       no result, counts
                    phases                                         cleared
==================  =============================================  ================

Against the channel the CFO must be within 0.01 subcarrier (977 Hz). The
timing must be within 0.5 samples of the power centroid when the whole FFT
window lies in the preamble (offsets from -B to 512 - B) and within 2
samples otherwise. The limit grows by 0.5 samples above 8 kHz of CFO and for
the echo, and is 3 samples above 20 kHz. ``acq_decoy`` sets
ACQ_PEAK_THRESHOLD to 64.0. All eight tests also passed with 15 further
seeds each. Run them with ``make test-acq``.

Known weaknesses
----------------

* The residual CFO is still on the preamble when it is transformed, and its
  leakage between bins shows through the ZC sequence as weak paths away
  from the main one. At 40 dB SNR they pull the centroid by up to about 1
  sample (0.5 RMS) at 30 kHz, 0.35 at 20 kHz and under 0.1 at 10 kHz. The
  timing loop removes the rest after SYNC.
* A preamble that starts more than B samples early or 512 - B samples late
  leaves part of a data symbol in the FFT window. For offsets of 700 to
  1,000 samples at 15 dB SNR the centroid error was 0.37 samples RMS and
  1.1 at most, against 0.06 RMS inside that range.
* With the -6 dB echo at 40 samples the discriminator's zero lies about 0.35
  samples before the power centroid. The timing loop uses the same
  discriminator and holds the same point.
* A periodic pattern whose plateau overlaps the preamble's own arrival
  (one that starts less than about 530 samples ahead of it) can pass the
  agreement test, and the CFO then comes from the mixture.
* With the preamble outside the gate and a periodic symbol 127 inside it,
  the few hundred preamble samples in the FFT window give a CIR peak
  aliased onto the end of the decoy's plateau with a peak over mean of 8 to
  19. The reset value of ACQ_PEAK_THRESHOLD (16.0) does not reject it
  reliably. A threshold of 64.0 does, and preambles inside the gate gave at
  least 390 at -3 dB SNR.
