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
                                                                                 divider, sine,
                                                                                 tests, timing
                                                                                 --> o_result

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
* ``cup_acq_cordic`` (vectoring, 20 micro-rotations), ``cup_acq_sine``
  (rotation, 16 micro-rotations) and ``cup_acq_div`` (restoring, one
  quotient bit per cycle) serve the post-processing in ``cup_acq``.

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
5. 37 cycles of post-processing later ``o_result`` pulses, ok or fail, and
   the unit waits for the next prediction.

Blocks that start before their step is reached are ignored, as are forward
bins. An attempt that has not received both blocks 65,535 cycles after its
gate closed ends as a failure. It then reports the frame of the last forward
block of a symbol 0.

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
                        angle times 2^26, plus the leakage term, wrapped to
                        +-1,024 samples
leakage phase           ``6u / 1601`` cycles as ``6u * round(2^32 / 1601)``
                        modulo 2^32, then 24 bits
leakage term            ``eps`` in Q1.15, weights in 2^-12 samples, sines with
                        a peak of 32,760, sum in 2^-27 samples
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
* Over all unit tests the CFO was within 3.3e-4 subcarrier (32 Hz) and the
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
taken with every result, ok or fail. Neither can leave 32 bits, because the
CFO stays within one subcarrier and the timing within 1,024 samples. The
counts saturate and are cleared by the datapath reset.

Latency and budget
------------------

The unit adds 48 cycles after the last inverse bin. With the FFT and the
channel estimator in the loop (``acq_chain``) the result came 22,662 to
22,707 cycles after the predicted end of the preamble, under 4 % of a
frame. Nearly all of it belongs to the FFT, which releases the preamble only
when the next window pushes it out, and to the channel estimator. The
testbench's own stream model, which releases it 4,144 cycles after the
window, gives 20,526 to 20,712 cycles.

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
and input and output delays of 750 ps. It has 41,854 cells, 9,122 of them
registers, and a reported area of 15,178 um^2 beside its 17 macros. The clock
is met by the layout estimate with 13 ps to spare. Synthesis trades spare
time for area here, and by its estimate a build for speed has more than
1 ns to spare. The latest path is a 16x16 product of the correlator.

Tests
-----

The generator ``dv/acq/gen.py`` builds preambles and data symbols with the
waveform code of the reference model, passes them through a channel (delay,
echo, CFO, AWGN) and plays the derotated slots with 1 % invalid and 0.5 %
gap slots. In ``tb_acq`` it also computes the FFT and channel-estimator
streams from the formats of their unit notes with NumPy (block exponent,
bit-reversed order, ``Hp = Y conj(X_0) / 2``). ``tb_acq_chain`` instead
feeds the TX-grid samples to the real ``cup_fft`` and ``cup_chest`` and
records the streams they produce for the reference. The checker
``dv/acq/check.py`` runs the floating-point reference ``dv/acq/model.py`` on
the same streams and compares every result with it (ok exactly, CFO within
1e-3 subcarrier, timing within 0.02 samples) and with the channel truth. The
testbench checks the status against each result. Every run starts from a
random register state. In simulation the correlator also recomputes ``P``
and ``2R`` from a sample history every 1,024 samples and asserts that the
running sums are equal to them, and the divider asserts every quotient.

==================  =============================================  ================
test                stimulus                                       truth limits
==================  =============================================  ================
``acq_cfo``         CFO from -30 to +30 kHz, 10 and 15 dB SNR      see below
``acq_delay``       preamble 1,000 samples early and late,         see below
                    fractional delays, peak at the lag wrap,
                    HOLDOVER, ACQ_WINDOW 1,023 taken as 1,000
``acq_window``      W of 300 and a tolerance of 8, preambles       fail outside
                    just inside and well outside the window        the window
``acq_multipath``   -6 dB echo 40 samples late, against the        see below
                    power centroid
``acq_pattern``     stronger 2,048-periodic pattern with another   fail, or the
                    CFO whose plateau lies in the gate ahead of    preamble's own
                    the preamble                                   values
``acq_decoy``       periodic symbol 127 at +6 dB with the          fail, ok when
                    preamble 3,800 to 4,200 samples late, and      the preamble is
                    900 early or 700 late                          in the gate
``acq_noise``       noise only, and a silent stream                fail every time
``acq_abort``       abort in the gate, product, CIR and post       no result, unit
                    phases, mode changes, late ACQUIRE entry,      busy at the
                    attempt without product and inverse blocks     event, timeout
``acq_reset``       datapath reset in the gate, CIR and post       no result, counts
                    phases                                         cleared
``acq_chain``       FFT and channel estimator in the loop, CFO     see below
                    up to 25 kHz, echo, 900 samples late,
                    HOLDOVER, noise
==================  =============================================  ================

Against the channel the CFO must be within 0.01 subcarrier (977 Hz). The
timing must be within 0.5 samples of the power centroid when the whole FFT
window lies in the preamble (offsets from -B to 512 - B) and within 2
samples otherwise. The limit grows by 0.25 samples above 8 kHz of CFO and by
0.5 samples for the echo. ``acq_decoy`` sets ACQ_PEAK_THRESHOLD to 64.0.
Eight of the ``tb_acq`` tests also passed with 15 further seeds each and
``acq_chain`` with 5. Run them with ``make test-acq``.

Known weaknesses
----------------

* The leakage correction follows a first-order model of the bin leakage
  and holds only for half a subcarrier (49 kHz) of CFO. At 15 dB SNR and
  15 to 30 kHz it took the centroid error from 0.31 to 0.06 samples RMS for
  one path. With the echo the error stayed near 0.5 samples RMS.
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
