Equalizer and demapper (cup_eq)
===============================

The equalizer takes the channel estimator's natural-order pass, one active bin
per cycle with ``y``, the CPE-rotated channel ``h = G`` and the symbol's noise
variance, and produces for every data bin of a demapped symbol the equalized
symbol ``x`` (trace port) and the max-log LLRs of its bits. It is a fixed
pipeline without stalls or flow control. Pilots and symbols with ``demap = 0``
pass through the pipeline and produce nothing.

The math is the one of the waveform specification, sections "Equalizer" and
"Log-likelihood ratios". No per-bin division is needed for the LLRs: with
``u = conj(G) Y`` and ``P = |G|^2``, the max-log LLR of a Gray PAM bit is
piecewise linear in the unbiased symbol ``x_u = u / P``, so

::

   L_i = (P / nvar) * D_i(z),   z = x_u / A,   D_i(z) = alpha * z + beta  per region
       = A * (alpha * u + beta * W) / nvar,    W = A * P

with ``A = 1/sqrt(K)`` the level unit of the constellation (K = 2, 10, 42,
170) and the regions bounded by ``z = 2m``, that is ``u`` against ``2m * W``.
Only ``1/nvar`` is needed, and it is computed per bin by the same pipelined
reciprocal as ``1/(P + nvar)`` for ``x``.

Structure
---------

::

   i_eq --> input  --> products --> u, P --> normalize --> W, Dq --+--> reciprocal(Dq) --> x = u * r --> o_obs
            stage      (16x16)               (signed shift)         +--> 2 x cup_eq_llr_dim ------------> o_llr
   nvar, llr_scale --> cup_eq_scale (1/nvar, * llr_scale, * A) -----^

* ``cup_eq`` holds the input stage, the products, the normalization, the MMSE
  path and the output alignment.
* ``cup_eq_recip`` is the reciprocal: leading one, normalization to a Q1.17
  mantissa in [1, 2), a 128-entry seed table indexed by the seven bits below
  the leading one, and one Newton step ``r = s * (2 - m * s)``. The relative
  error is below 2^-16. A zero input is taken as one.
* ``cup_eq_scale`` forms ``A * llr_scale / nvar`` as a 20-bit mantissa and an
  exponent.
* ``cup_eq_llr_dim`` (one for I, one for Q) compares ``u`` against the 15
  thresholds, looks up ``alpha`` and ``beta`` for the four bits of its
  dimension, forms ``alpha * u + beta * W``, scales, rounds and saturates.
* ``cup_eq_llr_table`` and ``cup_eq_recip_seed`` are generated constant
  tables. ``rtl/eq/gen/gen_tables.py`` writes both from the waveform's Gray
  mapping; run it after a change and commit its output.

LLR line table
--------------

Region ``r`` (0..15) covers ``2(r - 8) <= z < 2(r - 7)``, with region 0 open
to the left and region 15 open to the right. It is the number of the 15
thresholds ``z = -14, -12, .., 14`` that ``z`` reaches. Inside a region the
nearest point of each bit set is fixed, so with ``l0`` and ``l1`` the nearest
levels (odd integers) whose bit is 0 and 1, ``alpha = 2 (l0 - l1)`` and
``beta = l1^2 - l0^2``. The table is indexed by modulation, bit of the
dimension (b0/b1 is 0, b2/b3 is 1 and so on) and region. Regions beyond the
modulation's outer level repeat the outer line. Bits that the modulation does
not have read ``alpha = beta = 0``, so unused LLR slots are zero. The largest
entries are ``alpha = 32`` and ``beta = 224``.

Fixed-point formats
-------------------

==================  ==================================================  ===============================
test              content                                             result
================  ==================================================  ===============================
eq_random         four modulations, random channels, SNR -5..35 dB,   pass, 1 LSB, x -79.6 dB
                  random ``llr_scale``, a ``demap = 0`` symbol, gaps
eq_saturation     SNR 25..60 dB, large ``llr_scale``, ``h = 0`` bins  pass, 1 LSB, x -80.0 dB
eq_extremes       random ``y``, tiny to large ``h``, SNR -20..60 dB   pass, 2 LSB (bound), x -77.9 dB
eq_modchange      frames on alternating table entries, modulation     pass, 1 LSB
                  changes, the next entry written before the old
                  frame ends
eq_reset          datapath reset in mid-symbol with bins offered      pass
                  during it, next symbol in the first cycle after
eq_back2back      symbols back to back without gaps                   pass
================  ==================================================  ===============================

``make test-eq`` runs them.
