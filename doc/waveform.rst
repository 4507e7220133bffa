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
configuration (default 32). ``Y_s(k)`` is the FFT of that window. The window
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
  side of DC, ``S = sum of L(a+12) * conj(L(a))``. The slope delay is
  ``tau = -angle(S) * 4096 / (2*pi*12)`` samples relative to the window start,
  and the discriminator is ``tau - B``. It repeats every 4096/12 = 341.33
  samples. Its zero lies on the first path only for a single path: echoes
  turn the slope, so the timing loop subtracts a per-frame offset ``b`` from
  it (section "Timing loop offset").

Preamble timing discriminator
  Over the even active subcarriers two apart on the same side of DC,
  ``S2 = sum of Hp(k+2) * conj(Hp(k))`` with k and k + 2 both in 2..1600 or
  both in -1600..-2, where ``Hp`` is the preamble's LS estimate. Then
  ``tau = -angle(S2) * 4096 / (2*pi*2)`` samples, and the preamble's
  discriminator is ``tau - B``. It is reported in ``CH_TIMING`` and no longer
  feeds the arrival metric.

EVM
  For a set of data bins with transmitted symbols ``d``,
  ``EVM = sum |x - d|^2 / sum |d|^2``, given in dB.

A data symbol produces LLRs only when the comb is valid at the start of its
natural-order pass and the receiver is in TRACK then. A symbol whose LLRs
are produced is always delivered whole or dropped whole.

Arrival time and acquisition
----------------------------

The arrival time of a frame is the receive time of its first TX sample
through the channel's first path, everywhere: in the timing loop, in the
per-frame metric and in the testbench's truth. The first path is the
earliest path whose power stands above a programmed fraction of the
strongest, located by the power centroid of its neighbourhood (section
"Delay profile"). Paths closer than about 1.3 samples cannot be told apart
in the band, so the truth applies the same definition to the noiseless
tapered profile built from the channel's taps.

The timing loop holds the first path B samples after every window start.
B guards only against the first path's jitter and the spread of its main
lobe (about 2.6 samples each side after the taper), so its default is 32.
Every path up to 512 - B = 480 samples after the first stays inside the
prefix, which leaves most of the prefix for the delay spread.

Acquisition takes its timing from the first path of the preamble's channel
impulse response, and initializes the timing loop's offset ``b`` from the
preamble's 12-bin slope. The timing loop then starts with no pull-in while
LLRs flow, so the comb never mixes estimates taken at different timing.

Acquisition runs in ACQUIRE and HOLDOVER, one attempt per frame, on the
preamble that the resampler predicts to start at ``T_p``. It uses the
derotated samples ``r(n)`` with their ``T(n)`` (valid slots only, gap slots
as zeros), the preamble product ``Hp(k) = Yc(k) * conj(Z(k))`` of the
preamble window's spectrum ``Y(k)`` with the measured CFO taken out
(``Yc``, below), and the inverse FFT output ``h(l)`` of that product, which
is 2,048-periodic. Below, ``W = min(ACQ_WINDOW, 1000)``, and B and u are the
backoff and ZC root of the preamble's frame.
When the preamble window starts before the resampler's first sample after
a re-anchor, its samples ahead of that one are zeros (interface
specification, section "Acquisition").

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

Bin shift
  A CFO of e subcarriers puts the preamble's lines at bins 2q + e, so every
  even bin collects its neighbours' lines, which through the ZC sequence
  appear in ``h(l)`` as copies of the channel shifted by multiples of
  ``2048 * u / 1601`` samples. The even bins are cleared of them with three
  taps, ``Yc(k) = w(-1) * Y(k-1) + w(0) * Y(k) + w(1) * Y(k+1)``, which use
  the odd bins because the window's two halves sample the half-period's
  spectrum twice. The taps are taken at ``e = round(64 * 4096 * df) / 64``.
  The line q lines away from an even bin reaches it with the gain
  ``g(q) = sum over j = -1..1 of w(j) * D(2q + e - j) / 4096``, where
  ``D(f) = sum over n = 0..4095 of exp(j*2*pi*f*n/4096)``, and the taps
  minimize
  ``|g(0) - 1|^2 + sum over q = -1024..1023, q != 0 of |g(q)|^2 + 10^-3 * (|w(-1)|^2 + |w(1)|^2)``.
  The remaining copies lie about 30 dB or more below the path. The small
  weight on the odd taps keeps their noise out near e = 0, where the taps
  become ``(0, 1, 0)``.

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

Preamble slope
  ``S = sum of Hp(k+12) * conj(Hp(k))`` over even k with k and k + 12 both in
  2..1600 or both in -1600..-2, and ``phi = -angle(S) / (2*pi)``. The slope
  delay is ``tau_p = phi * 4096/12`` samples from the window start.

First path
  With ``thr = ACQ_FP_THRESHOLD / 2^16``, the earliest tap ``l_e`` is the tap
  of smallest ``lambda(l)`` with ``|lambda(l)| <= W``,
  ``lambda(l) <= lambda(l_p)`` and ``p(l) >= thr * p0``. The path tap ``l_f``
  is the tap of largest ``p`` among ``l_e .. l_e + 3`` (the earliest on a tie;
  ``l_f = l_p`` when ``l_p`` is among them). With ``q0``, ``q-`` and ``q+`` the
  powers at ``l_f``, ``l_f - 1`` and ``l_f + 1``, the fractional lag is
  ``d = (q+ - q-) / (2 * (2*q0 - q- - q+))``, and ``d = +-1/2`` by the sign of
  ``q+ - q-`` (0 if equal) when that denominator is not larger than
  ``|q+ - q-|``. The first path lies ``lambda(l_f) + d`` samples after the
  reference B samples into the window.

Result
  The attempt succeeds when the autocorrelation, CIR-peak and agreement tests
  pass. The CFO correction is ``df * 2^48`` in FCW units, added to the
  frequency loop. The timing correction is ``lambda(l_f) + d`` samples in
  Q24.40, added to the timing loop, which puts the first path B samples
  after the window start. The timing loop's offset is loaded with
  ``b = wrap(tau_p - B - lambda(l_f) - d)``, where ``wrap`` takes a value
  into ``[-2048/12, 2048/12)`` modulo 4096/12 samples: the preamble's slope
  moved by the correction. The corrections are reported on a failure too,
  and ``b`` is loaded only on success.

Delay profile
-------------

In TRACK the block measures the channel's delay profile once per comb
refresh. The profile symbols are the data symbols of pilot phase 3
(``s = 4, 8, .., 124``), up to 31 in a frame, whose natural-order pass starts
while the comb is valid and the mode is TRACK, and whose FFT block is prompt.
A block is prompt when it leaves the FFT at most 6,912 cycles (1.5 symbol
periods) after the block before it. The FFT releases a block when the next
window is complete, so the blocks of an intact stream are one symbol period
apart, and a dropped window holds back the block of the symbol before it by
at least 4,096 cycles. A profile symbol whose next window is dropped is
therefore not measured. Every profile of a frame is released by the window
of the symbol after it, which puts it at least four symbol periods after the
previous profile and two symbol periods ahead of the next frame's first
sample. Each takes the Wiener-interpolated
estimate ``H(k)`` of its pass (the CPE rotation changes no power, so
``G(k)`` serves as well) on the bins ``k = 3m``,
``m = -533..533``, ``m != 0``. The entry on DC, which is a null bin, is
filled from its neighbours with the backoff's ramp taken out, as the odd
comb entries of the preamble are::

    H(0) = (H(-3) * exp(-j*theta3) + H(3) * exp(j*theta3)) / 2,
    theta3 = 2*pi*3*B/4096

The entries are tapered and inverse-transformed on 2,048 points::

    v(m)  = cos(pi*m/1068)^2                       m = -533..533
    h(l)  = sum over m of v(m) * H(3m) * exp(j*2*pi*m*l/2048),   l = 0..2047
    p(l)  = |h(l)|^2

Tap ``l`` lies ``d(l) = 2*l/3`` samples after the window start for
``l < 1024`` and ``d(l) = 2*(l - 2048)/3`` otherwise, so the profile is
unambiguous over 4096/3 = 1,365.33 samples. The scale of ``p`` is the unit's
own, and the same for every profile of a frame whatever the symbols' FFT
exponents. Each profile ``j`` of a frame also yields its weight
``w_j = sum of p_j(l)`` over the search span below, and the loop terms of
section "Frame arrival".

The profiles of a frame fall into two groups by symbol: the early group
holds symbols ``s = 4 .. 64`` (16 profiles) and the late group symbols
``s = 68 .. 124`` (15 profiles). Each group ``g`` sums its own powers
``A_g(l) = sum over j in g of p_j(l)``, and each ``A_g`` is evaluated on its
own once the frame closes, with the rules below (``A`` stands for
``A_g``):

* The search span holds the taps with ``-8 <= d(l) <= 520``, the prefix
  widened by 8 samples on each side. The floor region holds the taps with
  ``528 <= d(l) <= 1365.33 - 16``, 8 samples clear of the span on each side.
  The floor ``f`` is the mean of ``A`` over the floor region.
* ``A_max`` is the largest ``A`` in the span. With
  ``thr = PROF_THRESHOLD / 2^16``, a tap of the span is kept when
  ``A(l) - f > thr * (A_max - f)``. There is no kept tap when
  ``A_max <= f``.
* The earliest kept tap ``l_e`` has the smallest ``d(l)``. The path tap
  ``l_f`` is the tap of largest ``A`` among the taps ``l_e .. l_e + 4``
  (within 3 samples, the earliest on a tie).
* The group's first path ``d_g`` is the power centroid of the taps within
  3 samples of it: ``d_g = sum d(l) * q(l) / sum q(l)`` over ``l_f - 4 .. l_f + 4``,
  with ``q(l) = max(A(l) - f, 0)``.
* The kept power is the sum of ``A(l) - f`` over the kept taps, and the last
  kept tap is the kept tap of largest ``d(l)``.
* A kept tap with ``d(l) < 0`` or ``d(l) > 512`` lies outside the window's
  span, which the timing loop treats as a loss of lock.

A group is found when it has at least one profile and a kept tap. The
frame's kept power is the sum of both groups' kept powers, its last kept tap
the later of the two, and it is outside the span when either group is.

A frame closes at a frame commit, after the profile in progress, if any,
has been accumulated. A frame commit is a resampler commit whose sample lies
in a newer frame than the open one, that is 1 to 2^15 - 1 frames ahead
modulo 2^16. The resampler also commits the first sample after every
re-anchor, and such a commit in the open frame or an earlier one is not a
frame commit. It closes no frame and stores no ``D(0)``, and the timing
loop's first step does not take it (section "Timing loop offset"). The
re-anchor invalidates the comb, which clears the powers as below, and the
frame stays open until the next frame commit. Outside TRACK, after a
switch and during the datapath reset no frame is open, and every commit is
a frame commit whatever its number, because acquisition, a switch or an
epoch load while the chain is disabled can restart the numbering.

A frame commit cannot follow the previous one while its close is still
pending, except after a re-anchor that jumps the frame number (a switch, or
an anchor mark with a large step), which also invalidates the comb. Such a
commit opens the new frame without a second close, so the pending close
keeps its frame and the interrupted frame is never reported. The powers are
cleared when the comb becomes invalid (acquisition, switch, datapath reset),
so a frame that sees an invalidation reports only the profiles taken after
it. A frame in which neither group is found reports no arrival.

Frame arrival
-------------

Each profile locates the first path relative to the mapping of its own
symbols. With ``D(s)`` the timing loop's delay in effect for the first
sample of symbol s, ``n(s)`` the number of timing-loop updates applied from
the frame's first sample to that sample, and ``r(s)`` the loop's rate state
then (``speed >>> 8`` of the tracking-loops note, in samples per update),
profile ``j`` of symbol s carries three terms::

    u_j = D(s) - D(0)
    n_j = n(s)
    c_j = u_j - r(s) * n_j

The position of the first path in the frame's first mapping is
``x_j + u_j`` for a profile whose own first path is ``x_j``. It moves only
with the drift that the ephemeris leaves, which is constant over a frame, so
it is a straight line in ``n``. The loop's own moves (a pull-in, a gear
change, a change of b, a rate state that has not yet settled, the first
step of section "Timing loop offset") are all in ``u_j``. Each group therefore gives one point of that line, weighted by the
profiles' span powers::

    W_g = sum over j in g of w_j
    y_g = d_g + sum w_j * u_j / W_g
    m_g = sum w_j * n_j / W_g

where ``d_g`` is the group's first path. When both groups are found and
``m_late - m_early >= 16`` updates, the frame's offset is the line
extrapolated to the frame's first sample::

    o = y_early - (y_late - y_early) * m_early / (m_late - m_early)

Otherwise the frame falls back on the loop's rate state, with the group that
is found (the early one when both are)::

    o = d_g + sum w_j * c_j / W_g

which is exact in steady tracking, where the loop's delay moves only by its
rate. The block reports the arrival of frame F as::

    MET_ARRIVAL = T_c + o - B

``T_c`` is the receive time at which the resampler interpolates TX sample
``589824 * F`` (the commit time), and B is the frame's backoff.
MET_FIRST_PATH reports ``o``, the first path relative to the window start
at the frame's first sample. The metric set of F is latched when its
arrival is ready, a few thousand cycles after F closes.

The line costs some noise, because its slope is taken from the frame's own
profiles: with ``m_early`` about a quarter and ``m_late`` about three
quarters of the frame, the offset carries about 1.6 times a group's noise,
or 2.2 times that of a single centroid over the whole frame. In exchange a
rate state in transient adds no error.

Timing loop offset
------------------

The timing loop's error for a data symbol is ``e = wrap(tau - B - b)``, with
``tau`` its slope delay and ``wrap`` as above. Over the frame the loop sums
``v = b + e`` of every record it takes, with the ``b`` in use then, and
counts the records. When frame F's profile result has a kept tap and the
frame has at least one record, ``b`` is replaced by::

    b = wrap(sum v / count - (d_m - B))

with ``d_m = (W_early * d_early + W_late * d_late) / (W_early + W_late)``
over the groups that are found, which is the frame's mean slope less the
mean first path relative to the window reference. Both are means over the
frame's own mappings, so the loop's moves within the frame cancel. The new ``b`` applies from the next record. A change
of ``b`` is a step of the error that the loop pulls in at its bandwidth.
Acquisition loads ``b`` (section "Result" above). Reset, the datapath reset
and a switch clear it to zero.

A TRACK entry without acquisition (``ACQ_BYPASS``) starts with ``b`` at
zero, and with an echo the slope's zero can lie several samples from the
first path. The timing loop therefore does not steer until its first
profile result. While it waits it takes its records into the frame's sum of
``v`` as above, but it moves neither its delay nor its rate state, counts no
gear update and runs no timing lock detector. The first result that
replaces ``b`` also gives a step::

    step = d_m - B

which is added to the loop's delay right after the first frame commit that
follows the result, when the mode is TRACK then. The result of frame F is
ready after the commit of frame F + 1, so the step lands at the start of
frame F + 2, in the prefix of its preamble and ahead of its window. No comb
then holds estimates from both sides of the step. The step is not a timing
loop update: it is not counted in ``n(s)``, it leaves the rate state as it
is, and ``D(0)`` of frame F + 2 is the delay before it. The step reaches
the resampler in parts of at most one sample, because a move of more than
two samples at once would re-anchor it. A step of up to 40 samples is
complete before the preamble's window. The loop steers on the records of
frame F + 2 and later. The last records of frame F + 1 arrive after the
commit but were measured before the step, so they do not steer. A step
that finds the mode outside TRACK at that commit is dropped, and the loop
waits for the next result, which is that of the following frame. With ``TIMING_HOLD`` set no step is made and the loop keeps
waiting, so the first result after the hold is cleared gives the step.

The loop waits again after reset, the datapath reset and a switch. An
acquisition result that loads ``b`` ends the wait and drops a pending step.

