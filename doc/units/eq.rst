Equalizer and demapper (cup_eq)
===============================

The equalizer takes the channel estimator's natural-order pass, one active bin
per cycle with ``y``, the CPE-rotated channel ``h = G`` and the symbol's noise
variance, and produces for every data bin of a demapped symbol the equalized
symbol ``x`` (trace port) and the max-log LLRs of its bits. It is a fixed
pipeline without stalls or flow control. Pilots and symbols with ``demap = 0``
pass through the pipeline and produce nothing.

The receive chains share the equalizer. Its input is the output selector's
stream (``seleq_t``), which carries the chain of every bin, so the unit reads
the per-frame table of that chain. The parameter ``RX_CHAINS`` (1 or 2) sets
the number of tables on ``i_frame_cfg``. In the single-chain build the chain
field is not read and table 0 is used.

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
* ``cup_eq_scale`` forms ``A * llr_scale / nvar`` as a normalized 20-bit
  mantissa and an exponent. Both ``A`` and ``llr_scale`` are per-frame fields,
  so their product is formed and normalized to 18 bits while the reciprocal
  of ``nvar`` is computed. Its product with the reciprocal is taken as two
  18 x 9 partial products in one stage and their sum in the next. The scale
  leaves in one register per LLR bit and dimension, zero when the modulation
  does not use the bit and negated for the Q dimension, whose demapper flips
  the sign back at the magnitude. These registers differ, so synthesis keeps
  them apart and each loads the multipliers of one LLR bit.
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

==================  ==============  ===============================================
quantity            format          notes
==================  ==============  ===============================================
``y``, ``h``        s16             LSBs of the FFT output
``u``               s33             ``conj(h) y``, exact
``P``               u32             ``|h|^2``, exact
shift ``k``         s6, -16..15     leading one of ``|u_i|``, ``|u_q|``, ``P`` at bit 16
``un``, ``Pn``      s18, u17        ``u * 2^-k``, ``P * 2^-k``, truncated
``A``               u0.20           741455, 331588, 161798, 80422
``W``               u17.4           ``Pn * A``, truncated
``uf``              s18.4           ``un``
``Dq``              u42.8 (50 b)    ``Pn + nvar * 2^-(8+k)``, MMSE denominator
reciprocal          u1.17 + exp     ``1/v = r * 2^-(e + 17)``
LLR line            s27.4 (31 b)    ``alpha * uf + beta * W``
LLR scale           u20 + exp       ``A * llr_scale / nvar`` mantissa
``o_obs.data``      s3.12           1.0 = 4096, saturated at +-32767
``o_llr.llr``       s6              -31..31
==================  ==============  ===============================================

The signed normalization keeps 17 significant bits for every channel level,
small or large. The LLR product ``line * scale`` is shifted right by
``44 + e_nvar - e_scale - k - 6`` with one extra bit, rounded half away from
zero and saturated at 31. The MMSE product ``un * r`` is shifted right by
``e_Dq - 3`` the same way and saturated at 32767 in each component.

Output rules
------------

* ``o_llr`` and ``o_obs`` are valid together, once per data bin (``pilot = 0``)
  of a symbol with ``demap = 1``, in input order.
* ``o_llr.first`` is set on the symbol's first data bin and ``o_llr.last`` on
  the bin with ``i_eq.last``. The last active bin (``a = 3199``) is never a
  pilot, so it is the last data bin. An assertion checks this.
* ``llr[i]`` is bit ``b_i`` of the bin. Even bits come from the I dimension and
  odd bits from Q.
* The modulation and ``llr_scale`` are read from
  ``i_frame_cfg[chain][tag.frame_gen]`` in the bin's input cycle and travel
  with it. The two table entries can therefore hold different frames, and a
  symbol of the old frame is demapped at the old modulation after the new
  frame's entry has been written.
* The chain travels with the bin to ``o_llr.chain`` and ``o_obs.chain``.
* ``i_eq.cut`` travels to ``o_llr.cut`` with the latency of a bin, in a cycle
  of its own or with the bin of its input cycle. It ends the symbol that was
  open before that cycle, so the LLR output discards it. Bins of that symbol
  already traced stay traced, and nothing more of it comes.
* The output is ``clamp(round(L * llr_scale / 64), -31, 31)`` with
  ``llr_scale`` the raw Q6.6 field (64 is a gain of 1.0).
* ``nvar = 0`` is taken as one Q24.8 LSB (1/256). ``P = 0`` gives
  ``x = 0`` and zero LLRs. ``llr_scale = 0`` gives zero LLRs.
* ``nvar`` must be constant through a symbol (asserted).

Latency and reset
-----------------

The latency from ``i_eq`` to ``o_llr`` and ``o_obs`` is 20 cycles for every
bin and for the cut mark (``cup_eq_pkg::LATENCY``). The equalizer is shared
by the chains, so only the block reset ``i_rst_n`` resets it, and a chain's
datapath reset does not. The reset clears the bin flags of every stage, so
bins in flight are lost and nothing is presented after it. A bin in the
first cycle after the reset is processed normally. Bins offered during the
reset are ignored. The data registers are not reset.

Accuracy
--------

Against the floating-point formula, computed by brute force over the
constellation:

* LLR: at most 1 LSB apart from clamping for received points that are
  constellation points plus noise, at SNRs up to 60 dB. Near a decision
  threshold the LLR is a small difference of two large line terms. Where
  ``P/nvar`` is very large and the point lies far out, the bound is 1 LSB plus
  2^-13 of the larger term (``(P/nvar) * llr_scale/64 * (2|x_u||c0 - c1| +
  |c0|^2 + |c1|^2)``). The test with random ``y`` reached 2 LSB there.
* Rounding: at most 0.21 % of the unclamped LLRs differ from the rounded
  float value in any test (they sit next to a half LSB). The tests allow 1 %.
* ``x``: error power 77 to 80 dB below the signal in every test. The tests
  allow -70 dB, well inside the -50 dB that the receiver needs. Per bin
  the error is at most ``1 + |x|^2 / 8`` LSB, which is 1 LSB inside the
  constellation. It grows outside because ``Pn`` then has fewer significant
  bits than ``un``.

Synthesis
---------

The unit is synthesized with the whole design (``make synth-units`` keeps its
boundary) at the ASAP7 slow corner against the 2,500 ps clock. The figures
are in the synthesis section of the microarchitecture note. No multiplier in
a stage has both operands wider than 10 bits. Every wider product (``h * y``,
``Pn * A``, the two Newton products, ``line * scale``, ``un * r``) is taken as
partial products of 8 to 10-bit slices in one stage and summed in the next,
and the 50-bit denominator and the 51-bit LLR product are added in two
lanes, the upper one a stage behind the lower one.

Tests
-----

Each test drives full symbols (3,200 active bins in natural order, pilots by
phase) from a stimulus written by ``dv/eq/eq_model.py``, records every output
bin and every cut mark, and compares them with the NumPy model in the same
script. The model checks the count of output bins, the bin, tag, chain,
first, last, modulation, all eight LLRs and ``x``, and the place of each cut
mark between the bins. The testbench also checks that ``o_obs`` and
``o_llr`` agree every cycle, chain included. Every test starts from a random
register state. The tests other than ``eq_chains`` send chain 0 only.

================  ==================================================  ===============================
test              content                                             result
================  ==================================================  ===============================
eq_tables         the committed tables equal the generator output     pass
eq_random         four modulations, random channels, SNR -5..35 dB,   pass, 1 LSB, x -79.5 dB
                  random ``llr_scale``, a ``demap = 0`` symbol, gaps
eq_saturation     SNR 25..60 dB, large ``llr_scale``, ``h = 0`` bins  pass, 1 LSB, x -80.0 dB
eq_extremes       random ``y``, tiny to large ``h``, SNR -20..60 dB   pass, 2 LSB (bound), x -77.3 dB
eq_modchange      symbols 1, 2, 126, 127 of frames on alternating     pass, 1 LSB, x -79.8 dB
                  table entries, the modulation changing, the next
                  entry written before the old frame ends
eq_reset          block reset in mid-symbol with bins offered         pass, 1 LSB, x -79.9 dB
                  during it, next symbol in the first cycle after
eq_back2back      symbols back to back without gaps                   pass, 1 LSB, x -79.6 dB
eq_chains         symbols of both chains in turn, each chain with     pass, 1 LSB, x -80.1 dB
                  its own table, and symbols cut at a random bin,
                  the cut on an idle cycle or on the next first bin
================  ==================================================  ===============================

``make test-eq`` runs them. The same testbench also runs in Verilator, where
the six simulation tests of the single-chain unit together covered every line
except the default branches of the two generated tables (measured once, not
part of the test target).
