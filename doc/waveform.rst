Waveform and receiver algorithm specification
=============================================

This note defines the downlink waveform that Cupola-OFDMRX receives and the
receiver algorithm that the RTL and the floating-point reference model both
implement. Fixed-point formats and unit-level details are in the unit notes
(``doc/units``). Where the RTL and this note disagree, this note decides.

Sampling and time
-----------------

The sample rate is 400 Msps, equal to the block clock. Times are kept in the
time-base unit T, an unsigned 64-bit Q48.16 count of nominal sample periods
(1.0 = 2.5 ns). All comparisons of two times use their signed 64-bit
difference, so T may wrap.

The transmitter emits TX sample ``m`` (an integer, counted from zero) at TX
time ``TX_EPOCH + m``. Frame ``f``, symbol ``s`` and symbol sample ``i`` of TX
sample ``m`` are::

    f = floor(m / 589824)
    s = floor((m mod 589824) / 4608)
    i = m mod 4608

The frame number carried in symbol tags and LLR beats is ``f mod 2^16``.
TX sample ``m`` reaches the receiver at ``T_rx(m) = TX_EPOCH + m + d``, where
``d`` is the propagation delay in sample periods as seen on the receiver's
time base.

Symbols and bins
----------------

=========================  ==========================================
quantity                   value
=========================  ==========================================
FFT size                   4,096
cyclic prefix              512 samples
symbol                     4,608 samples (11.52 us)
frame                      128 symbols, 589,824 samples (1.47456 ms)
subcarrier spacing         97.65625 kHz
active subcarriers         k = -1600..-1 and 1..1600 (3,200)
null bins                  k = 0 and 1600 < abs(k) <= 2048 (896)
=========================  ==========================================

FFT bin ``n`` (0..4095) holds subcarrier ``k = n`` for ``n < 2048`` and
``k = n - 4096`` otherwise. The active index ``a`` numbers the active
subcarriers from 0 to 3199 in increasing ``k``::

    a = k + 1600    for k < 0
    a = k + 1599    for k > 0

Symbol ``s`` of a frame carries frequency-domain values ``X_s(k)``. Its time
samples are::

    x_s[j] = sum over k of X_s(k) * exp(j*2*pi*k*j/4096),   j = 0..4095
    TX symbol sample i = x_s[(i - 512) mod 4096],            i = 0..4607

so samples 0..511 are the cyclic prefix. The absolute scale of the
transmitted signal is not part of the waveform. The receiver expects its
input at about -12 dBFS RMS (complex), with the digital front end's gain
control holding it there.

Symbol 0 of every frame is the preamble. Symbols 1 to 127 are data symbols.

Preamble
--------

The preamble uses a Zadoff-Chu sequence of prime length 1,601 with root
``u`` (1 to 1600, from the per-frame configuration)::

    z_u(m) = exp(-j*pi*u*m*(m+1)/1601),   m = 0..1599

Sequence element ``m`` is placed on the ``m``-th even active subcarrier in
increasing ``k`` (``k = -1600, -1598, .., -2, 2, 4, .., 1600``) with
amplitude sqrt(2), so the preamble carries the same power as a data symbol::

    X_0(k) = sqrt(2) * z_u(m(k))   for even k, 2 <= abs(k) <= 1600
    X_0(k) = 0                     otherwise

Because only even subcarriers are used, the 4,096-sample body is two
identical halves of 2,048 samples.

Pilots
------

Data symbol ``s`` has pilot phase ``p = (s - 1) mod 4``. Active index ``a`` is
a pilot in that symbol when ``a mod 12 = 3p``. Over four consecutive data
symbols the pilots visit every active index with ``a mod 3 = 0``, which is the
comb of 1,067 positions. Each data symbol has 267 pilots for ``p`` = 0, 1 and 2
and 266 for ``p = 3``.

The pilot value depends only on ``a``, so it can be looked up for bins that
arrive in any order::

    X_s(k) = (4/3) * (1 - 2*w[a])

The bit sequence ``w`` is defined by the recursion of the polynomial
x^11 + x^2 + 1::

    w[n] = 1                      for n = 0..10
    w[n] = w[n-9] xor w[n-11]     for n >= 11

Data and constellations
-----------------------

Every active subcarrier that is not a pilot carries data: 2,933 data bins for
``p`` = 0, 1 and 2 and 2,934 for ``p = 3``. Data bins are taken in increasing
``a``. With ``q`` bits per bin (2, 4, 6 or 8 for QPSK, 16-QAM, 64-QAM and
256-QAM), data bin ``j`` of a symbol carries the bits ``b_0 .. b_(q-1)`` =
bits ``q*j .. q*j+q-1`` of that symbol's bit stream. The modulation is fixed
for a frame and comes from the per-frame configuration.

The mapping is the Gray mapping below, with unit average power::

    QPSK     d = [(1-2b0) + j(1-2b1)] / sqrt(2)
    16-QAM   d = [(1-2b0)(2-(1-2b2)) + j(1-2b1)(2-(1-2b3))] / sqrt(10)
    64-QAM   d = [(1-2b0)(4-(1-2b2)(2-(1-2b4)))
                  + j(1-2b1)(4-(1-2b3)(2-(1-2b5)))] / sqrt(42)
    256-QAM  d = [(1-2b0)(8-(1-2b2)(4-(1-2b4)(2-(1-2b6))))
                  + j(1-2b1)(8-(1-2b3)(4-(1-2b5)(2-(1-2b7))))] / sqrt(170)

Even bits select the in-phase level and odd bits the quadrature level.

Receiver algorithm
------------------

The receiver maps the input onto the TX grid (derotation by the predicted
Doppler and the frequency loop, resampling by the predicted delay and the
timing loop) and takes for every symbol the FFT window that starts at symbol
sample ``512 - B``, where ``B`` is the backoff from the per-frame
configuration (default 128). ``Y_s(k)`` is the FFT of that window. The window
start B samples into the prefix makes every estimate include the known ramp
``exp(-j*2*pi*k*B/4096)``, which the estimator keeps except where stated.

Channel estimation keeps a comb ``C(c)``, ``c = 0..1066``, one entry for each
active index ``a = 3c``. The comb holds channel estimates in the phase
reference of the last preamble. It is valid only after a preamble has
initialized it, and it is invalidated by every re-anchor of the resampler,
every switch and every datapath reset.

Preamble (symbol 0)
  The LS estimate on the even subcarriers is
  ``Hp(k) = Y_0(k) * conj(X_0(k)) / 2``. Every comb entry is replaced: an entry
  on an even ``k`` takes ``Hp(k)``, an entry on an odd ``k`` takes
  ``(Hp(k-1) * exp(-j*theta) + Hp(k+1) * exp(j*theta)) / 2``, except
  ``k = -1``, which takes ``Hp(-2) * exp(-j*theta)``. The angle
  ``theta = 2*pi*B/4096`` takes the backoff's known ramp out of the step to the
  neighbouring bin, so an odd entry is neither attenuated nor turned by it.
  The comb becomes valid.

Data symbol ``s`` with pilot set ``P``
  Every quantity below uses the comb as left by all earlier symbols, the
  preamble included, and none of symbol s's own updates.

  * Common phase: ``R = sum over a in P of Y(a) * conj(X(a) * C(a/3))`` and
    ``phi = angle(R)``.
  * Noise variance:
    ``nvar = sum over a in P of |Y(a) - X(a) * C(a/3) * exp(j*phi)|^2 / (2 * |P|)``.
  * Pilot power: ``ppow = sum over a in P of |Y(a)|^2 / (|P| * 16/9)``.
  * LS estimates: ``L(a) = Y(a) / X(a) * exp(-j*phi)`` for ``a`` in ``P``.
  * Comb update: ``C(a/3) = L(a)`` for every ``a`` in ``P``.
  * Frequency interpolation: for every active index ``a``, ``H(a)`` is an
    8-tap FIR over the updated comb, with the taps and the band-edge rule of
    the channel estimator note (section "Wiener interpolation"), selected by the
    frame's Wiener set.
  * The equalizer receives ``G(a) = H(a) * exp(j*phi)`` with ``Y(a)`` and
    ``nvar``.

Equalizer
  For every data bin, with ``P = |G|^2``::

      x   = conj(G) * Y / (P + nvar)        equalized symbol (MMSE)
      x_u = conj(G) * Y / P                 unbiased symbol

Log-likelihood ratios
  For bit ``b_i`` of the bin, with ``S_i^0`` and ``S_i^1`` the constellation
  points whose bit ``i`` is 0 and 1::

      L_i = (P / nvar) * ( min over c in S_i^1 of |x_u - c|^2
                          - min over c in S_i^0 of |x_u - c|^2 )

  A positive LLR favours bit value 0. The output LLR is the 6-bit signed value
  ``clamp(round(L_i * llr_scale / 64), -31, 31)``, with ``llr_scale`` an
  unsigned Q6.6 field of the per-frame configuration and rounding half away
  from zero. The code -32 is never produced.

Timing discriminator
  For every pair of pilots of the symbol 12 active indices apart on the same
  side of DC, ``S = sum of L(a+12) * conj(L(a))``. The delay of the channel's
  power centroid relative to the window start is
  ``tau = -angle(S) * 4096 / (2*pi*12)`` samples, and the discriminator is
  ``tau - B``: it reads zero when the centroid sits B samples after the window
  start. It is unambiguous over about +-170 samples.

Preamble timing discriminator
  Over the even active subcarriers two apart on the same side of DC,
  ``S2 = sum of Hp(k+2) * conj(Hp(k))`` with k and k + 2 both in 2..1600 or
  both in -1600..-2, where ``Hp`` is the preamble's LS estimate. Then
  ``tau = -angle(S2) * 4096 / (2*pi*2)`` samples, and the preamble's
  discriminator is ``tau - B``. It is unambiguous over about +-1,024
  samples, and it stays within about 0.02 samples of the power centroid for
  a -8 dB echo 60 samples late, where the 12-bin slope of the data symbols
  is off by up to 1.1 samples. It is six times noisier per pair than the
  12-bin slope.

EVM
  For a set of data bins with transmitted symbols ``d``,
  ``EVM = sum |x - d|^2 / sum |d|^2``, given in dB.

A data symbol produces LLRs only when the comb is valid at the start of its
natural-order pass and the receiver is in TRACK then. A symbol whose LLRs
are produced is always delivered whole or dropped whole.

Arrival time and acquisition
----------------------------

The arrival time of a frame is the receive time of its first TX sample
through the power centroid of the channel, everywhere: in the timing loop,
in the per-frame metric and in the testbench's truth. The timing loop drives
the discriminator above to zero, so the centroid sits B samples after every
window start.

The block reports the arrival of frame F as ``T_c + delta``. ``T_c`` is the
receive time at which the resampler interpolates TX sample ``589824 * F``,
and ``delta`` is F's preamble timing discriminator, which is the power
centroid's delay from the TX grid because the window starts B samples into
the prefix.

Acquisition finds the preamble's channel impulse response peak, which can
lie well away from the centroid when echoes are strong. It therefore also
evaluates the timing discriminator on the preamble's estimate, with the CIR
peak resolving its ambiguity, and re-anchors the resampler on the
discriminator's zero rather than on the peak. The timing loop then starts
with no pull-in while LLRs flow, so the comb never mixes estimates taken at
different timing.

Acquisition runs in ACQUIRE and HOLDOVER, one attempt per frame, on the
preamble that the resampler predicts to start at ``T_p``. It uses the
derotated samples ``r(n)`` with their ``T(n)`` (valid slots only, gap slots
as zeros), the preamble product ``Hp(k) = Y(k) * conj(Z(k))`` and the inverse
FFT output ``h(l)`` of that product, which is 2,048-periodic. Below,
``W = min(ACQ_WINDOW, 1000)``, and B and u are the backoff and ZC root of the
preamble's frame.

Autocorrelation
  ``P(n) = sum over m = n-2047..n of r(m) * conj(r(m-2048))`` and
  ``R(n) = 1/2 * sum over m = n-4095..n of |r(m)|^2``. The candidate arrival
  of sample n is ``c(n) = T(n) - 4095``. The gate holds the samples with
  ``|c(n) - T_p| <= W``, and the best point ``n*`` is the gate sample with the
  largest ``|P|^2``. The test passes when ``R(n*) > 0`` and
  ``|P(n*)|^2 >= thr * R(n*)^2`` with ``thr = ACQ_AC_THRESHOLD / 2^15``. The
  CFO is ``df = angle(P(n*)) / (2*pi*2048)`` cycles per sample. A preamble
  arriving at a has its plateau at candidates a to a + 512. The plateaus of
  data symbols lie 4,608 samples apart and never enter the gate.

CIR peak
  For l = 0..2047, ``p(l) = |h(l)|^2`` and
  ``lambda(l) = ((l - B + 1024) mod 2048) - 1024``. The peak ``l_p`` has the
  largest ``p(l)`` with ``|lambda(l)| <= W``. With ``p0``, ``p-`` and ``p+``
  the powers at ``l_p``, ``l_p - 1`` and ``l_p + 1`` (indices mod 2048), the
  test passes when ``p0 > 0`` and
  ``p0 * 2045 * 256 >= ACQ_PEAK_THRESHOLD * (sum of p - p- - p0 - p+)``.

Agreement
  With ``c* = floor(c(n*) - T_p)``, the test passes when
  ``c* - 512 - ACQ_AGREE_TOL <= lambda(l_p) <= c* + ACQ_AGREE_TOL``. The
  plateau's soft edges give no sharper estimate of the arrival at moderate
  SNR, so the agreement is a range.

Centroid
  ``S = sum of Hp(k+12) * conj(Hp(k))`` over even k with k and k + 12 both in
  2..1600 or both in -1600..-2, and ``phi = -angle(S) / (2*pi)``. The
  fractional peak is ``d = (p+ - p-) / (2 * (2*p0 - p- - p+))``, and
  ``d = +-1/2`` by the sign of ``p+ - p-`` (0 if equal) when that denominator
  is not larger than ``|p+ - p-|``. With ``j = round((l_p + d) * 12/4096 -
  phi)``, the centroid is ``D = (j + phi) * 4096/12 + L``. The term
  ``L = 4096/(24*pi) * e^3 * ((1/2 + e^2/4) * sin(2*pi*theta) +
  sin(4*pi*theta)/16 + sin(6*pi*theta)/54)``, with ``e = df * 4096`` limited
  to +-1/2 and ``theta = 6u/1601``, removes the bias that a residual CFO
  leaves in the phase slope through the ZC sequence.

Result
  The attempt succeeds when all three tests pass. The CFO correction is
  ``df * 2^48`` in FCW units, added to the frequency loop. The timing
  correction is ``((D - B + 1024) mod 2048) - 1024`` samples in Q24.40,
  added to the timing loop, which puts the centroid B samples after the
  window start. Both are reported on a failure too.
