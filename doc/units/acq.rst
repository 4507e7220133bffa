Acquisition
===========

The acquisition unit (``cup_acq``) finds the preamble that the resampler
predicts, measures the residual CFO on the derotated stream and the channel's
first path on the preamble's impulse response, and hands both to the
tracking loops as corrections. It also reports the timing loop's offset
``b``, the preamble's 12-bin slope less the first path, and hands its best
plateau point to the channel estimator, which takes the measured CFO out of
the preamble product. The algorithm and the result it must give are defined
in the waveform specification (section "Arrival time and acquisition"). This
note covers the implementation, its fixed-point formats and where it departs
from floating point.

Structure
---------

::

   i_eslot --> cup_acq_corr (two delay lines, running P and R) --> cup_acq_plateau (gate, best point)
   i_finv  --> cup_acq_disc (12-bin phase-slope sum S) ----------------------+
   i_bin   --> cup_acq_cir (peak, total power, power RAM, first path) -------+--> post: CORDIC,
                                                                                 divider, sine,
                                                                                 tests, timing
                                                                                 --> o_result

* ``cup_acq_corr`` keeps two delay lines of 2,048 samples (``cup_acq_delay``,
  one-port RAM of 512 words of four samples, read on the first sample of a
  word and written on its last) and the running sums ``P`` and ``2R``.
* ``cup_acq_plateau`` gates the metric on candidate arrivals, normalizes
  ``P`` and ``2R`` by one shift and keeps the gate sample of largest ``|P|``.
* ``cup_acq_disc`` sums ``Hp(k) conj(Hp(k-12))`` over the pairs of the
  specification as the product stream passes in natural order, with the
  shared ``cup_slope_sum``.
* ``cup_acq_cir`` takes one copy of each of the 2,048 lags of the inverse
  block, tracks the peak inside the lag window and the total power, writes
  every lag power into a RAM and reads the two neighbours of the peak once
  the block has passed. It then scans the RAM for the first path (below).
* ``cup_acq_cordic`` (vectoring, 20 micro-rotations) and ``cup_acq_div``
  (restoring, one quotient bit per cycle) serve the post-processing in
  ``cup_acq``.

The correlator runs on every valid slot in every mode. Only the attempt
control looks at the mode.

Attempt sequence
----------------

An attempt runs while ``i_mode`` is ACQUIRE or HOLDOVER.

1. The unit waits until the resampler marks its prediction valid
   (``i_preamble_valid``) and the predicted preamble start ``i_preamble_t``
   lies more than 512 samples ahead of the T of the current slot, and then
   follows it. 256 samples before the predicted start, and no earlier than
   eight cycles after the prediction became valid, it freezes the
   prediction, latches ``i_cfg`` and raises BUSY. The resampler moves its
   prediction to the next frame once the preamble has started, so the freeze
   must come first. A prediction that loses its valid mark before the freeze
   sends the unit back to waiting. The lead is taken against the T of every
   slot, valid or not, because T runs on while the chain is stopped.
2. The gate covers the samples whose candidate arrival ``T - 4095`` lies
   within ``W`` of the prediction. It closes with the first sample past it.
3. The next complete ``i_finv`` block (``first`` to ``last``, 4,096 bins)
   gives ``S``.
4. The next complete inverse block on ``i_bin`` gives the peak, its
   neighbours, the total power, the backoff (from
   ``i_frame_cfg[tag.frame_gen]`` at the first bin) and the frame number.
5. The first-path scan reads the lag powers, and 41 cycles of
   post-processing later ``o_result`` pulses, ok or fail. The unit then waits
   for the next prediction.

The gate opens 4,095 - W samples after the predicted start, at least 3,095
samples, so a preamble can still be acquired whole on a prediction that
comes after its start. This is what happens after a re-anchor of the
resampler: it withdraws its prediction until its division is done, about 60
cycles after the re-anchored slot enters it, and then names the first frame
that starts at most 1,000 samples before the re-anchored slot, even if that
frame has already started (resampler note, section "Outputs"). The FFT
then takes the part of its preamble window ahead of the resampler's first
sample as zeros. When the unit has waited in ACQUIRE or HOLDOVER without
a valid prediction, as after a switch or an enable, it therefore also takes
the first valid prediction on a shorter or negative lead, down to -3,072
samples, and freezes it eight cycles later. The margin of 23 samples to the
widest gate covers the lead and freeze pipeline. The eight cycles let the
plateau's stages drain the candidates that they judged against the
withdrawn prediction. A first prediction further behind, or any other
prediction within 512 samples, waits for the next frame. Assertion
``a_gate_ahead`` checks that no candidate in or past the gate has reached
the plateau's last stage when an attempt starts.

Blocks that start before their step is reached are ignored, as are forward
bins. An attempt that has not received both blocks 65,535 cycles after its
gate closed ends as a failure. It then reports the frame of the last forward
block of a symbol 0.

The attempt is abandoned, with no result, when ``i_abort`` is high, when the
mode leaves ACQUIRE and HOLDOVER, or by the datapath reset. An abort or mode
change in the cycle before the result pulse suppresses it. The pulse itself is
not taken back by an abort in its own cycle. After an abort the unit waits
for the next prediction under the rules above. A switch withdraws the
resampler's prediction until it has re-anchored on the switch slot, so the
first frame of the new line whose preamble window lies after the switch
gets an attempt. When that preamble began before the switch, the candidates
before the switch correlate samples of the old link and only the part of
the plateau after it is clean. The attempt then either succeeds on that part
or fails, and the next frame gets an attempt.

First path and offset
---------------------

Once the peak ``l_p`` and its neighbours are known, the unit reads the lag
powers in increasing ``lambda`` from ``-W`` up to ``lambda(l_p)``, one per
cycle, and compares each as ``p * 2^16 >= ACQ_FP_THRESHOLD * p0``. The first
pass is ``l_e``. The peak itself always passes, so the scan takes at most
``W + lambda(l_p) + 1`` reads. It then reads the six lags ``l_e - 1`` to
``l_e + 4`` and picks the path tap ``l_f``, the largest of ``l_e`` to
``l_e + 3`` (the earliest on a tie, ``l_p`` when it is among them), with its
two neighbours. The three-point interpolation runs on these powers.

* ``o_result.timing`` is ``lambda(l_f) + d`` in Q24.40, with ``d`` in steps of
  1/256 sample.
* ``o_result.offset`` is ``wrap(tau_p - B - lambda(l_f) - d)`` in Q24.40 with
  16 fraction bits filled. ``tau_p`` is the slope delay from the CORDIC angle
  of ``S`` in Q16.16, and any turn of the slope is removed by the wrap. The wrap subtracts ``k`` periods of 22,369,621
  (4096/12 samples in Q16.16, rounded), ``k`` from the value times 3/2^26,
  and then at most one more period.

The timing does not depend on the slope, which only sets ``b``.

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
``o_result.timing``     Q24.40, lag and fraction, within +-1,024 samples
``o_result.offset``     Q24.40, from Q16.16 within +-170.7 samples
first-path test         ``p * 2^16`` against ``thr * p0``, 48 bits, compared in
                        two halves
======================  ==========================================================

The CORDIC works in units of 3 * 2^-24 cycles because the discriminator
turns a phase into ``4096 / 12`` samples per cycle, so in these units the
delay is the angle shifted by 14 bits and no division by three is needed.
The running sums are exact, because every term that leaves the window is
recomputed from the same delay-line values with the same truncation as when
it entered. Until a line has been filled after reset its output is taken as
zero, and a point is used only once its whole window lies after the reset.

CFO in the preamble product
---------------------------

A fractional CFO puts the preamble's lines between the even bins, so each
even bin of the product also carries its neighbours' lines. Through the ZC
sequence these appear in the CIR as copies of the channel shifted by
multiples of ``2048 u / 1601`` samples, about 4 dB below the path at 0.6
subcarrier. The first-path scan took such a copy whenever it stood above
ACQ_FP_THRESHOLD and ahead of the path. We considered three mends:

* Derotate the window in time by ``df`` before its FFT. ``df`` is known
  only when the gate closes, up to 1,000 samples after the window has left
  the FFT's input ring, so this needs a second copy of the window (128 kbit)
  and another forward pass.
* Reject attempts that may have taken a copy. Without a sure test for a
  copy, every attempt above about 0.3 subcarrier would fail, and a CFO
  that the ephemeris leaves there would not be acquired.
* Take the CFO out of the bins. The window's two halves sample the
  half-period's spectrum twice, so three taps over ``Y(k-1)``, ``Y(k)`` and
  ``Y(k+1)`` put each even bin back on its own line. The copies fall below
  -30 dB over the whole +-1 subcarrier.

We build the third. It costs a 3-tap complex filter and a second rotation
CORDIC in the channel estimator's preamble path, a vectoring CORDIC and a
table of 129 tap sets, and one 32-bit port from this unit. It also removes
the CFO's bias from the preamble's slope, so the specification's leakage
term is gone. In a floating-point study of the specified algorithm over
random roots, delays and backoffs at 15 to 27 dB, the unshifted product
took a copy in 27 % of attempts at 0.31 to 0.5 subcarrier and 75 % at 0.5
to 1, and the shifted product in none, with the offset within 0.24 samples
of zero. Near zero CFO the odd taps add up to 1.2 dB of noise to the CIR,
which the peak over mean absorbs.

Departures from floating point
------------------------------

* The best point is ranked by the 16-bit mantissa of ``|P|^2``, so two
  plateau points within 2^-15 of each other may rank either way.
* The estimator rounds the plateau's angle to its tap table in a CORDIC, so
  within about 10^-4 subcarrier of a step edge it may take the
  neighbouring entry. On the chain tests the product was 61 dB from the
  model's.
* The candidate arrival is ``T(n) - 4095`` rather than ``T(n - 4095)``. The
  two differ by the time-base rate error over 4,095 samples, below 0.3
  samples at 73 ppm.
* Over all unit tests the CFO was within 2.5e-4 subcarrier and the timing
  and offset within 0.006 samples of the reference model on the same streams
  (``make test-acq``).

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
``i_cfg``           in   window, thresholds, agreement tolerance, first-path threshold
``o_result``        out  one pulse per completed attempt
``o_status``        out  BUSY, LAST_OK, CFO, TIMING and the two counts
``o_plateau_p``     out  ``P`` at the best plateau point, normalized, zero
                         without one, held until the next gate
==================  ===  =========================================================

``o_status.cfo`` is ``o_result.cfo`` shifted right by 8 bits and
``o_status.timing`` is ``o_result.timing`` shifted right by 24 bits, both
taken with every result, ok or fail. Neither can leave 32 bits, because the
CFO stays within one subcarrier and the timing within 1,024 samples. The
counts saturate and are cleared by the datapath reset.

Latency and budget
------------------

The unit adds the first-path scan and 52 cycles after the last inverse bin,
at most about 2,060 cycles with ``W = 1000``. With the FFT and the channel
estimator in the loop (``acq_chain``) the result came 69 to 1,972 cycles
after the last inverse bin and 22,723 to 24,586 cycles after the predicted
end of the preamble, about 4 % of a frame. Most of the latency from the preamble belongs to the FFT, which releases the
preamble only when the next window pushes it out, and to the channel
estimator.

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
and input and output delays of 750 ps. It has 40,895 cells, 9,186 of them
registers, and a reported area of 14,984 um^2 beside its 17 macros. The clock
is met by the layout estimate with 11 ps to spare. Synthesis trades spare
time for area here, and by its estimate a build for speed has more than
1 ns to spare. The latest path runs in the correlator.

Tests
-----

The generator ``dv/acq/gen.py`` builds preambles and data symbols with the
waveform code of the reference model, passes them through a channel (delay,
echo, CFO, AWGN) and plays the derotated slots with 1 % invalid and 0.5 %
gap slots. An invalid slot carries the T of the last sample. In ``tb_acq`` it also computes the FFT and channel-estimator
streams from the formats of their unit notes with NumPy (block exponent,
bit-reversed order, ``Hp = Yc conj(X_0) / 2`` with the CFO of the model's
own plateau). ``tb_acq_chain`` instead
feeds the TX-grid samples to the real ``cup_fft`` and ``cup_chest`` and
records the streams they produce for the reference. The checker
``dv/acq/check.py`` runs the detection tests of ``dv/acq/model.py`` and the
first path, slope and offset functions of the reference model
(``cupref.acq``) on the same streams, and compares every result with them (ok
exactly, CFO within 1e-3 subcarrier, timing and offset within 0.02 samples,
the offset modulo its period) and with the channel truth. With the real
estimator it also compares the product with the model's, computed from the
FFT's own preamble bins, within -30 dB. The
testbench checks the status against each result. Every run starts from a
random register state. In simulation the correlator also recomputes ``P``
and ``2R`` from a sample history every 1,024 samples and asserts that the
running sums are equal to them, and the divider asserts every quotient.

========================  =============================================  ================
test                      stimulus                                       truth limits
========================  =============================================  ================
``acq_cfo``               CFO from -30 to +30 kHz, 10 and 15 dB SNR      see below
``acq_delay``             preamble 1,000 samples early and late,         see below
                          fractional delays, peak at the lag wrap,
                          HOLDOVER, ACQ_WINDOW 1,023 taken as 1,000
``acq_window``            W of 300 and a tolerance of 8, preambles       fail outside
                          just inside and well outside the window        the window
``acq_multipath``         -6 dB echo 40 samples late                     see below
``acq_pattern``           stronger 2,048-periodic pattern with another   fail, or the
                          CFO whose plateau lies in the gate ahead of    preamble's own
                          the preamble                                   values
``acq_decoy``             periodic symbol 127 at +6 dB with the          fail, ok when
                          preamble 3,800 to 4,200 samples late, and      the preamble is
                          900 early or 700 late                          in the gate
``acq_noise``             noise only, and a silent stream                fail every time
``acq_abort``             abort in the gate, product, CIR and post       no result, unit
                          phases, mode changes, late ACQUIRE entry,      busy at the
                          attempt without product and inverse blocks     event, timeout
``acq_reset``             datapath reset in the gate, CIR and post       no result, counts
                          phases                                         cleared
``acq_chain``             FFT and channel estimator in the loop, CFO     see below
                          up to 25 kHz, echo, 900 samples late,
                          HOLDOVER, noise
``acq_first_path``        B of 32, first path 6 dB below the peak 40     see below
                          samples ahead, a -16.5 dB early path under
                          the threshold, paths 4 and 1.5 samples apart,
                          an echo 300 samples late
``acq_alias``             real FFT and estimator, root 1404, B = 70,     see below
                          CFO 0.35 to 0.97 subcarrier, 25 to 27 dB,
                          the path 80 samples late at -0.6 subcarrier
                          and an echo at -0.7
``acq_shift_taps``        tap table against its generator                equal
``acq_bypass``            samples in TRACK and SYNC before the first     no result, then
                          attempt, run from unknown state instead of a   ok, and no
                          random one                                     assertion fires
``acq_stale_prediction``  predictions not marked valid ahead of each     ok every time
                          attempt: the epoch after a two-cycle reset,
                          an old frame start after 3,000 stopped slots
                          with ACQUIRE entered 40 slots before the
                          stream, and a future then a past frame start
                          after an abort
``acq_late_prediction``   first valid predictions 300 samples ahead      ok, none for the
                          and 150 and 2,950 samples behind T, held       last, whose gate
                          until the end of the preamble, and one 3,300   has begun
                          samples behind
========================  =============================================  ================

Against the channel the CFO must be within 0.01 subcarrier (977 Hz). The
timing must be within 0.5 samples of the first path (the earliest tap at or
above the threshold fraction of the strongest) when the whole FFT window
lies in the preamble (offsets from -B to 512 - B) and within 2 samples
otherwise. The limit grows by 0.25 samples above 8 kHz of CFO and by 0.5
samples for an echo. On a single path inside the window the offset must be
within 0.5 samples of zero. ``acq_decoy`` sets ACQ_PEAK_THRESHOLD to 64.0.
Run them with ``make test-acq``.

Known weaknesses
----------------

* The three-point fraction on the powers of a band-limited path is pulled
  toward the integer lag: on single paths at 15 dB the timing was up to 0.18
  samples from the truth, while the model agreed within 0.006.
* A preamble that starts more than B samples early or 512 - B samples late
  leaves part of a data symbol in the FFT window, which spreads the lag
  powers that the first-path scan compares.
* A periodic pattern whose plateau overlaps the preamble's own arrival
  (one that starts less than about 530 samples ahead of it) can pass the
  agreement test, and the CFO then comes from the mixture.
* With the preamble outside the gate and a periodic symbol 127 inside it,
  the few hundred preamble samples in the FFT window give a CIR peak
  aliased onto the end of the decoy's plateau with a peak over mean of 8 to
  19. The reset value of ACQ_PEAK_THRESHOLD (16.0) does not reject it
  reliably. A threshold of 64.0 does, and preambles inside the gate gave at
  least 390 at -3 dB SNR.
