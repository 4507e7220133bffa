Shared arithmetic
=================

The folder ``rtl/common`` holds the arithmetic that several units need, so
that each mechanism is written once. The units instantiate these modules and
keep no copies of their own. The file list ``rtl/common/cup_common.f`` names
them, package first, and the top-level list and the testbench lists include it.
The RAM wrapper, the FIFO and the synchronizer sit in the same folder but
are not part of this note.

Every module carries concurrent assertions that compare its result with an
independent expression of the same quantity (the quotient against a
multiplication, the split sum against a plain running sum, the product
against the four partial products). These run in every unit test that
instantiates the module, except the split product's check in the time base,
which its wrapper replaces.

===================  =======================================  ========================
module               function                                 used by
===================  =======================================  ========================
``cup_div``          restoring divider, one bit a cycle       ``cup_loops_offset``,
                                                              ``cup_profile_eval``,
                                                              ``cup_profile_arrival``
``cup_add``          two-stage adder or subtractor            ``cup_loops``,
                                                              ``cup_chest_pilot``,
                                                              ``cup_chest_sums``
``cup_acc``          accumulator split into two halves        ``cup_chest_sums``,
                                                              ``cup_slope_sum``
``cup_mul_split``    product over two stages, one operand     ``cup_acq_corr``,
                     split in two halves                      ``cup_chest_fir``,
                                                              ``cup_eq``,
                                                              ``cup_eq_scale``,
                                                              ``cup_eq_recip``,
                                                              ``cup_fft_twiddle``,
                                                              ``cup_ephem_mul``,
                                                              ``cup_profile_smul``,
                                                              ``cup_profile_in``,
                                                              ``cup_timebase_mul``,
                                                              ``cup_loops_snr``
``cup_conj_mul``     ``a conj(b)`` over two stages            ``cup_slope_sum``
``cup_norm``         phase-slope normalizer for a CORDIC      ``cup_slope_sum``
``cup_slope_sum``    block sum of ``a conj(b)``, normalized   ``cup_chest_slope``,
                                                              ``cup_acq_disc``
``cup_sincos``       rotation CORDIC, phase to cos and sin    ``cup_derot``
``cup_cordic_pkg``   angle table and start amplitude          ``cup_sincos``,
                                                              ``cup_chest_cordic``
===================  =======================================  ========================

Divider
-------

``cup_div`` divides an unsigned dividend by a nonzero divisor. The dividend
shifts out at the top of one register while the quotient bits shift in
below. ``o_done`` comes ``DIVIDEND_W + 1`` cycles after ``i_start``, and
``o_quotient`` holds the quotient from then until the next start. A start is
only allowed while the divider is idle.

================  ===  ==============  =========================================
port              dir  width           use
================  ===  ==============  =========================================
``i_clk``         in   1
``i_rst_n``       in   1               synchronous, active low
``i_abort``       in   1               drops a division in flight, no ``o_done``
``i_start``       in   1               takes the operands
``i_dividend``    in   ``DIVIDEND_W``  unsigned
``i_divisor``     in   ``DIVISOR_W``   unsigned, nonzero
``o_done``        out  1               one-cycle pulse
``o_quotient``    out  ``DIVIDEND_W``  ``floor(dividend / divisor)``
================  ===  ==============  =========================================

The acquisition keeps its own fraction divider ``cup_acq_div``. It loads the
numerator as the first remainder and needs 8 cycles for an 8-bit fraction,
where ``cup_div`` would shift a 27-bit dividend through in 27 cycles, so a
merge would need a remainder input on every divider for one user.

Split adder
-----------

``cup_add`` adds or subtracts (``SUBTRACT``) two ``WIDTH``-bit words over
two register stages. The low ``LOW_W`` bits (default half the width) are
added in the first stage and their carry joins the high half in the second.
``o_sum`` and ``o_valid`` follow ``i_a``, ``i_b`` and ``i_valid`` by two
cycles. The loops leave ``o_valid`` open, because their job stages time the
adds.

=============  ===  =========  =========================================
port           dir  width      use
=============  ===  =========  =========================================
``i_clk``      in   1
``i_rst_n``    in   1          resets the valid pipe
``i_valid``    in   1
``i_a``        in   ``WIDTH``  signed
``i_b``        in   ``WIDTH``  signed
``o_valid``    out  1          ``i_valid`` two cycles later
``o_sum``      out  ``WIDTH``  ``i_a + i_b`` or ``i_a - i_b``, wrapping
=============  ===  =========  =========================================

Split accumulator
-----------------

``cup_acc`` adds a ``TERM_W``-bit term, zero- or sign-extended
(``SIGNED``), to a ``SUM_W``-bit sum, or subtracts it. The low ``LOW_W``
bits update in the cycle of the term, and the high half adds the term's
upper bits and the carry one cycle later. ``i_clear`` starts a new sum with
the term of the same cycle, so a user that must drop that term masks
``i_valid`` with the clear.

=================  ===  ==========  ==============================================
port               dir  width       use
=================  ===  ==========  ==============================================
``i_clk``          in   1
``i_rst_n``        in   1           clears the sum
``i_clear``        in   1           new sum from this cycle's term
``i_valid``        in   1           adds the term
``i_subtract``     in   1           subtracts it instead
``i_term``         in   ``TERM_W``
``o_sum``          out  ``SUM_W``   see below
=================  ===  ==========  ==============================================

With ``SETTLED`` clear, ``o_sum`` is the register pair and is complete one
cycle after the last term reached the low half. With ``SETTLED`` set, the
pending high add is folded into ``o_sum`` by a short adder on the flops, so
it holds every term added before the current cycle. The frame metrics use
the settled form, and the channel estimator and the acquisition read their
sums only after a drain and use the register pair.

Split product
-------------

``cup_mul_split`` multiplies ``i_a`` by ``i_b`` over two register stages.
The first stage forms two partial products of ``i_a``, one with the low
``LOW_W`` bits of ``i_b``, which are always unsigned, and one with the upper
bits. The second stage shifts the upper partial product into place and adds
the lower one and ``i_addend``, or subtracts both from ``i_addend``. A 16 x 16
product then needs no more than a 16 x 9 multiplier in one stage, which is
what the 400 MHz clock allows next to the operand loads of the users.

Both stages load on every cycle. ``o_valid`` follows ``i_valid`` by two
cycles and is the only reset state. Users that time the product with their
own pipe leave ``o_valid`` open, and synthesis removes the valid pipe.

=============  =============  =================================================
parameter      default        use
=============  =============  =================================================
``A_W``        16             width of ``i_a``
``B_W``        16             width of ``i_b``, the split operand
``LOW_W``      ``B_W / 2``    bits of ``i_b`` in the lower partial product
``A_SIGNED``   1              ``i_a`` is two's complement
``B_SIGNED``   1              ``i_b`` is two's complement
``SUBTRACT``   0              the product is subtracted from ``i_addend``
``PRODUCT_W``  ``A_W + B_W``  width of the result, which wraps
=============  =============  =================================================

=============  ===  ===============  ============================================
port           dir  width            use
=============  ===  ===============  ============================================
``i_clk``      in   1
``i_rst_n``    in   1                resets the valid pipe
``i_valid``    in   1
``i_a``        in   ``A_W``
``i_b``        in   ``B_W``          split at ``LOW_W``
``i_addend``   in   ``PRODUCT_W``    signed, one cycle after ``i_a`` and ``i_b``
``o_valid``    out  1                ``i_valid`` two cycles later
``o_product``  out  ``PRODUCT_W``    ``i_addend + i_a i_b`` or
                                     ``i_addend - i_a i_b``, two cycles after
                                     the operands
=============  ===  ===============  ============================================

Note that ``i_addend`` joins in the second stage, so it must be presented one
cycle after its operands. The twiddle multiplier passes its low data part in
this way, the Wiener FIR the rounding half of h on its first tap, and the
reciprocal its doubled seed.

=====================  ========  ===========================================
user                   products  form
=====================  ========  ===========================================
``cup_acq_corr``       12        16 x 16 signed, ``i_valid`` from the mask
                                 stage
``cup_chest_fir``      36        16 x 16 signed, rounding addend on tap 0
``cup_eq``             9         16 x 16 and 18 x 18 signed by unsigned,
                                 17 x 20 unsigned for the amplitude weight
``cup_eq_scale``       2         12 x 20 and 18 x 18 unsigned
``cup_eq_recip``       2         18 x 18 unsigned, and 18 x 19 unsigned
                                 subtracted from the doubled seed
``cup_fft_twiddle``    4         16 x 16 signed, low data part as addend
``cup_ephem_mul``      12        16 x 16 digits, unsigned ``i_b``, the top
                                 digit of ``i_a`` signed
``cup_profile_smul``   1         16 x 16 unsigned
``cup_profile_in``     2         16 x 16 signed by unsigned
``cup_timebase_mul``   1         16 x 32 unsigned gain by the signed loop
                                 error, split at bit 16, once for each
                                 loop term
``cup_loops_snr``      2         16 x 32 unsigned, threshold by noise
                                 variance, split at bit 16
=====================  ========  ===========================================

The autocorrelator used to load its partial products only on a valid
sample. The shared stages load on every cycle, and the terms that follow
still load on the valid, so its sums are the same bit for bit. The
amplitude weight, the reciprocal and the root step keep only some bits of
the product. Synthesis removes the flops of the bits they drop.

The time base and the SNR tests had split their products at bit 16 before,
and keep that split, so their results and latency are unchanged.
``cup_timebase_mul`` passes the block reset to the shared module and holds
``i_valid`` high, so the shared check covers the loop products as well.

Conjugate product
-----------------

``cup_conj_mul`` forms ``a conj(b)`` of two ``cplx16_t`` samples. The four
16 x 16 products are registered in the first stage, and the 33-bit real and
imaginary terms in the second. ``i_flush`` clears the valid bits in flight,
so products of a block that ends early never reach the next one.

=============  ===  ============  =========================================
port           dir  type          use
=============  ===  ============  =========================================
``i_clk``      in   1
``i_rst_n``    in   1             resets the valid pipe
``i_valid``    in   1
``i_flush``    in   1             drops the products in flight
``i_a``        in   ``cplx16_t``
``i_b``        in   ``cplx16_t``
``o_valid``    out  1             ``i_valid`` two cycles later
``o_re``       out  33 bits       ``a.i b.i + a.q b.q``
``o_im``       out  33 bits       ``a.q b.i - a.i b.q``
=============  ===  ============  =========================================

Phase-slope normalizer
----------------------

``cup_norm`` shifts a wide complex sum right until its larger part fits
``OUT_W - 2`` bits, which leaves headroom for the gain of the vectoring
CORDIC that follows. The leading one is searched on the one's complement of
negative parts, registered, and applied in the next cycle, so the sum must
hold still in the cycle before ``i_take``. The result is registered on
``i_take``, and a sum that already fits passes unshifted.

=============  ===  =========  =========================================
port           dir  width      use
=============  ===  =========  =========================================
``i_clk``      in   1
``i_rst_n``    in   1          qualifies the assertions only
``i_take``     in   1          registers the shifted pair
``i_re``       in   ``IN_W``   signed
``i_im``       in   ``IN_W``   signed
``o_re``       out  ``OUT_W``  ``i_re >>> shift``
``o_im``       out  ``OUT_W``  ``i_im >>> shift``
=============  ===  =========  =========================================

The pilot engine's block normalizer ``cup_chest_norm`` follows a different rule
(exact magnitude, shifts in both directions, exponent output) and stays in
the channel estimator.

Phase-slope sum
---------------

``cup_slope_sum`` is the phase-slope measurement that the acquisition
(bins 12 apart) and the channel estimator (bins 2 apart) both make on a
preamble. It chains ``cup_conj_mul``, one ``cup_acc`` for each part and
``cup_norm``. A term that meets ``i_clear`` is dropped, so the clear on the
first bin of a block starts an empty sum. The user drains the sum before
``i_take``, which an assertion checks.

=============  ===  ============  =========================================
port           dir  type          use
=============  ===  ============  =========================================
``i_clk``      in   1
``i_rst_n``    in   1
``i_clear``    in   1             starts a new sum
``i_valid``    in   1             a pair to multiply
``i_flush``    in   1             drops the products in flight
``i_a``        in   ``cplx16_t``
``i_b``        in   ``cplx16_t``  partner, conjugated
``i_take``     in   1             registers the normalized sum
``o_re``       out  ``OUT_W``
``o_im``       out  ``OUT_W``
=============  ===  ============  =========================================

The acquisition flushes on its clear, because a block can end early and the
next one start at once. The channel estimator does not flush, because its
preamble passes come a frame apart. Sums are 44 bits in both, and the outputs are
16 bits for the acquisition and 24 bits for the channel estimator.

Sine and cosine CORDIC
----------------------

``cup_sincos`` takes a phase in 2^-24 turns. The top two bits pick a start
vector on an axis, and ``STAGES`` micro-rotations turn the remaining quarter
turn. The start amplitude is pre-divided by the CORDIC gain, so no gain
correction follows, and cosine and sine are rounded to 16 bits with a peak
of 32,760, ``STAGES + 2`` cycles after the phase.

=============  ===  ============  =========================================
port           dir  type          use
=============  ===  ============  =========================================
``i_clk``      in   1
``i_phase``    in   24 bits       turns, 2^-24 units
``o_cos``      out  ``sample_t``
``o_sin``      out  ``sample_t``
=============  ===  ============  =========================================

The derotator runs 18 stages on 21-bit vectors. The table package
``cup_cordic_pkg`` is written by ``rtl/common/gen/cordic_table.py``. It
holds 22 angles, which the channel estimator's 22-stage CORDIC also reads.
The script checks that the start amplitude is the same for every stage
count from 16 to 22, because one value serves both rotation users.

What stays apart
----------------

We merged only mechanisms that give the same result bit for bit. These
look alike but stay where they are:

* ``cup_regs_div`` divides three lanes by one divisor in the frame metrics.
  It is the same restoring step with a lane dimension.
* ``cup_resamp_add64`` is ``cup_add`` at 64 bits without the valid pipe.
* The split power accumulator and the block state machine of
  ``cup_acq_cir`` repeat those of ``cup_acq_disc``. The accumulator has a
  different clear and peak logic around it.
* The vectoring CORDICs of the acquisition and the channel estimator differ
  in angle unit, width and stage split, and the acquisition's angle table is
  in units of 3 * 2^-24 cycles.
* The LLR line products of ``cup_eq_llr_dim`` split both operands into
  four quarter products, and the two joined pairs feed a split sum of their
  own, so no single product is formed there.
* The Horner products of ``cup_resamp_farrow`` split both operands into
  three partial products of at most 16 x 9. On the shared module one
  partial product would be 17 x 16 (or 22 x 9 with mu split).
* The twiddle products of ``cup_profile_fft`` split both operands, and the
  join adds the two real products of each part of the rotation in one
  stage. The shared module completes one real product in its second stage,
  so the pair would need a third.

One candidate remains:

* The constant tap products of the branch filters in ``cup_resamp_farrow``
  are 16 x 18 signed, split at bit 9 of the coefficient, and joined in the
  next stage. That is the shared module with its default split, and the
  truncation to the term width is a bit select of its result. The
  interpolator has no reset, so it would hold the valid pipe in reset as the
  time base does.

Verification
------------

``common_rtl_random`` drives every module with random and corner operands
for 40,000 cycles and compares each result with a plain expression in the
testbench: quotients against the divide operator, with aborts, sums against
a running sum, products against the four partial products, the
normalizer against the smallest shift that fits, and sine and cosine
against the real functions to within 2 LSB. ``common_rtl_mul_split`` runs the split
product in nine width sets (those of the users, an uneven split, a wide low
half and a result that wraps) for 20,000 cycles with a reset halfway. Each
product is compared with the plain product of the operands plus the addend.
Operands are random or at the ends of their range, and every set must see
at least 20 products with both operands at their most negative (or largest
unsigned) value. ``common_rtl_tables`` checks the
committed angle table against its script.

The mutant rows of these modules are M47 and M55 to M60. M59 is proved equivalent,
because the shift is zero either way when the leading one sits at the
limit.
