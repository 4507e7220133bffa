Channel estimator
=================

The channel estimator (``cup_chest``) stores every FFT block of the data path
in a ping-pong symbol buffer, measures the common phase, noise variance, pilot
power and timing of each data symbol from its pilots, keeps the comb of pilot
estimates, and streams every active bin in natural order with its Wiener
estimate to the equalizer. A preamble initializes the comb and, in ACQUIRE
and HOLDOVER, is streamed back to the FFT as the product for the inverse
transform, because acquisition runs on every frame in both modes.

Structure
---------

::

   i_bin --> cup_chest_wr --> bank 0 / bank 1 (2 x 4,096 x 32, cup_ram_sp)
                                   |                    |
                   cup_chest_pilot (pilot sums,   cup_chest_pass (natural order)
                   CORDIC, nvar, timing) --cfg-->   LS, comb update --> comb (1,067 x 32)
                              |                     cup_chest_fir (Wiener, G) --> o_eq
                           o_disc                   cup_chest_pre (preamble) --> o_finv

* ``cup_chest_wr`` writes a block at its natural bin index into the bank
  that is free, keeps the block's job (tag, exponent, disc, partial,
  preamble, prompt),
  drops blocks older than a re-anchor and counts overruns.
* ``cup_chest_pilot`` reads the symbol's pilots and their comb entries once,
  accumulates the sums in ``cup_chest_sums``, and computes the angles, noise
  variance and pilot power. It hands the pass its cos/sin and noise variance and emits
  ``o_disc``.
* ``cup_chest_pass`` reads the bank in increasing active index ``a``, forms
  the least-squares estimate of each pilot, updates the comb and feeds the
  comb stream to ``cup_chest_fir``, which interpolates, rotates by the common
  phase and scales to the symbol.
* ``cup_chest_pre`` handles the preamble pass in natural bin order and takes
  the acquisition's CFO out of the product it sends on ``o_finv``.
* ``cup_chest_slope`` measures the preamble's timing from its even-bin
  estimate (see Preamble timing).
* ``cup_chest_wrap`` wraps the data symbols' timing discriminator into one
  period for the timing loop.
* ``cup_chest_cordic`` (unrolled, 22 micro-rotations, angle in 2^-24 cycles),
  ``cup_chest_norm`` (block normalization) and ``cup_chest_fscale``
  (multiplication of a wide value by a constant) serve the pilot engine,
  together with the shared ``cup_add`` (a wide add split at its middle bit
  over two stages) and ``cup_acc`` (a 48-bit accumulator whose upper half
  runs one cycle behind the lower). ``cup_chest_slope`` forms its sum with
  the shared ``cup_slope_sum``.
* ``cup_chest_coef`` holds the Wiener coefficients.

Inverse blocks (``inverse = 1``) are ignored, except that a ``disc`` flag on
one is carried to the next forward block.

Schedule
--------

Jobs take the banks in turn. The pilot engine starts a symbol when its bank
is complete, the engine is free, and the previous pass has made its last
comb access. The last condition makes every sum of data symbol s use the comb
as left by all earlier symbols, including the preamble whose pass rewrites
every entry while the first data symbol arrives. We read the pilots back from
the complete bank instead of a separate pilot buffer, which costs 267 reads
in the gap and saves a RAM.

The pass starts when the pilot engine has finished and the previous pass has
drained. The bank is released with the pass's last read.

=====================================  =============================
event (from the last bin written)      cycles
=====================================  =============================
``o_disc`` of a data symbol            351
pass start                             352
first ``o_eq`` bin                     397
last ``o_eq`` bin                      3,596
bank released                          about 3,554
first ``o_finv`` bin                   37
last ``o_finv`` bin                    4,132
``o_comb_init``                        4,132
preamble ``o_disc``                    4,159
=====================================  =============================

A data symbol therefore occupies the unit for about 3,600 cycles and a
preamble for about 4,130, against 4,608 cycles per symbol. The pass starts
352 cycles after the end of the FFT write, inside the 500-cycle allowance.
The noise variance is ready before the cos and sin of the common phase, so
it does not set the pass start.

Overrun
-------

A block whose first bin arrives while the target bank still belongs to an
unfinished job is dropped whole and ``o_overrun_count`` is incremented. In
the same cycle ``o_overrun_tag`` takes the tag of the dropped block and holds
it until the next overrun. Its disc flag is carried to the next block. Nothing of the dropped block reaches
the outputs, and the pass never reads a bank that is being written (an
assertion checks this). With the FFT's 4,608-cycle symbol spacing no overrun
occurs. Back-to-back blocks (no gap) drop the second data symbol after a
preamble, because the preamble pass holds its bank for 4,096 reads.

Re-anchor
---------

Every symbol in the unit at a re-anchor of the resampler is older than it.
Two pulses report the re-anchor:

* ``i_mode_anchor``, the mode machine's re-anchor pulse (enable with
  ACQ_BYPASS, or an acquisition result), in the cycle in which the mode
  enters SYNC,
* ``i_fft_anchor``, the FFT's pulse for the first sample after any
  re-anchor of the resampler.

Either pulse acts in its own cycle:

* The comb becomes invalid.
* Jobs whose bank the pilot engine has not taken are dropped with their
  banks, and a block being written is abandoned. Writes restart on the bank
  of the next job.
* A job in the pilot engine finishes its sums, but its discriminator set is
  not sent and its pass never starts. Its bank is freed once the pass in
  flight has ended.
* A pass in flight runs to its end. A data pass delivers its symbol whole
  with the demap flag of its start, and the selector cuts its frame at the
  re-anchor commit. A preamble pass still writes every comb entry and sends
  ``o_finv``, but it neither validates the comb nor pulses ``o_comb_init``,
  and its discriminator set is not sent.
* ``o_comb_init`` is held low in that cycle, because the mode machine
  enters SYNC in the cycle of ``i_mode_anchor``.

Blocks that the FFT completed before the re-anchor arrive after
``i_fft_anchor``. The FFT marks exactly one block with ``disc`` for each of
its pulses, so the unit counts the pulses whose block has not arrived and
drops every block that starts while that count, after the block, is above
zero. The marked block takes one off the count and is the first one kept.
A block that starts in the cycle of either pulse is dropped too. Dropped
blocks are not overruns. The count holds three pulses (assertion
``a_anchor_wait_room``), more than the FFT's ring and its two runs in flight
can hold back.

This costs the new run nothing. Its first block reaches the unit at least
a window and one FFT block of latency, about 8,200 cycles, after
``i_fft_anchor``, and by then the pass in flight, which needs at most 4,132
cycles, has ended and every bank is free again.

Partial preamble
----------------

The first forward block after a re-anchor may be a preamble whose window
starts before the re-anchor. The FFT reads the window samples ahead of the
re-anchor as zeros and sets ``partial`` on every bin of that block, which
also carries ``disc``. The job keeps the flag. The pilot engine raises no
discriminator set for a partial job, and its pass runs on the schedule of a
whole preamble but writes no comb entry and gives the preamble timing no
estimate. The comb's entries, exponent and valid flag stay as they were, and
``o_comb_init`` is not pulsed. In ACQUIRE and HOLDOVER the pass sends the
product on ``o_finv`` as it would for a whole preamble, so the acquisition
still makes its attempt on that frame. The symbols behind it read the old
comb and are not demapped, because the ``disc`` has left the comb invalid
until a whole preamble initializes it. Assertions check that a partial pass
never accesses the comb and that the flag comes only with the ``disc`` block
of a preamble.

Fixed-point formats
-------------------

The FFT delivers ``y`` with ``DFT sum = y * 2^e``. The comb is kept in
units of ``2^(E_c - 3)``, where ``E_c`` is the exponent of the last preamble,
so entries carry three fraction bits below the preamble's LSB. Each data
symbol brings its own estimates to that scale with ``d = e_s - E_c``,
clamped to [-8, 8].

======================  =====================================================
quantity                format
======================  =====================================================
``o_eq.y``              FFT data as received
``o_eq.h``              ``G = H * exp(j phi)`` in units of ``2^e_s``,
                        rounded, each component saturated to +-32,767
``o_eq.nvar``           noise variance in LSB^2 of ``y``, unsigned Q24.8,
                        saturated
``o_disc.nvar``         same value
``o_disc.pilot_power``  ``sum |Y|^2 / (|P| * 16/9)`` in LSB^2 of ``y``,
                        Q24.8, saturated
``o_disc.cpe``          ``phi`` in 2^-16 cycles, rounded
``o_disc.timing``       ``tau - B`` in samples, Q8.8, saturated (data symbols
                        and preamble, each with its own ``tau``)
``o_finv.data``         ``Yc(k) conj(X_0(k)) / 2`` in units of the
                        preamble's ``2^e``, zero off the even active bins
comb entry              16-bit components, units ``2^(E_c - 3)``
pilot sums              exact, 48 bits
``R'`` for the CORDIC   normalized to 32-bit components
``24 |R'|``             34-bit CORDIC magnitude times ``1.5 * 2^32 / K``
                        (32-bit constant), shifted back by the
                        normalization and by 7
noise numerator         56 bits, units ``2^-6`` LSB^2 of ``y``
cos and sin of ``phi``  Q2.14 from a rotation CORDIC with 8 guard bits
ramp step               cos and sin of ``2 pi B / 4096``, Q2.14, from a
                        table of 512 entries
Wiener coefficients     16-bit components, Q1.14
======================  =====================================================

The saturated ``o_disc.timing`` loses the discriminator once ``|tau - B|``
passes 128 samples, which every backoff above 170.67 samples causes. The
pilot engine therefore also registers ``o_timing_wrapped`` with the set, the
same ``tau - B`` of a data symbol wrapped into [-170.67, 170.67] samples
(Q9.8), which goes to the timing loop alone. Because ``tau`` lies within half
a period and B below 512, ``cup_chest_wrap`` registers the unsaturated
difference and adds zero, one or two periods (87,381 and 174,763 in Q8.8) in
the next stage. The value is zero with the preamble's set.

Note that Q24.8 holds powers up to 2^24 LSB^2. With the FFT's block exponent
rule, OFDM at -12 dBFS gives ``y`` near 600 LSB RMS and a pilot power near
2^18.3, well inside the range.

Pilot sums
----------

For pilot phase ``p = (s - 1) mod 4`` the engine reads ``a = 3p + 12i``
(267 pilots, 266 for p = 3) and comb entry ``c = p + 4i``. With
``C'`` the comb entry scaled to the symbol and ``s_a = 1 - 2 w[a]``:

* ``R' = sum s_a Y conj(C')``, ``R = (4/3) R'``, ``phi = angle(R')``,
* ``SY = sum |Y|^2``, ``SC = sum |C'|^2``,
* ``S = sum s_a s_(a-12) Y(a) conj(Y(a-12))`` over pairs on one side of DC.

The noise variance of the specification expands without a second pass to
``nvar = (9 SY + 16 SC - 24 |R'|) / (18 |P|)``, since
``sum |Y - X C exp(j phi)|^2 = SY + (16/9) SC - 2 |R|``. The sums are exact,
and the numerator is formed as ``16 (36 SY + SC) - 24 |R'|`` in 56 bits,
every add split over two stages of 28 bits. ``tau = -angle(S) * 4096 /
(2 pi 12)``, computed as ``-theta / 12`` with ``theta`` in 2^-20 cycles. The
factor 9/16 of ``L(a+12) conj(L(a))`` and the CPE rotation cancel in the
angle.

Each sum is built from products of at most 16x16 bits and adds of at most
32 bits per stage. ``C'`` has 18 significant bits, so it is split into a
16-bit high part and a 2-bit low part. The products with ``Y`` are joined
from two partial products in one add, and ``|C'|^2`` from three partial
products in two adds. Every product then has its own 48-bit accumulator,
which adds or subtracts it (the sign ``s_a`` and the differences of the
complex products). The upper 24 bits of an accumulator run one cycle behind
the lower ones. When the last pilot is in, pairs of accumulators are added
over two stages to give ``R'``, ``SY``, ``SC`` and ``S``. The results are
bit-exact with a single-stage sum.

At high SNR the numerator is only a few 1e-5 of ``24 |R'|``, so it carries
the relative error of ``|R'|`` magnified by several 1e4. We therefore
normalize ``R'`` to 32-bit components, run the vectoring CORDIC with a 34-bit
data path, and take out the gain ``K = 1.6467603`` of the 22 micro-rotations
with the 32-bit constant 3,912,197,244 (``1.5 * 2^32 / K``), multiplied as
three 16-bit partial products. The residual angle of the CORDIC changes the
magnitude only in second order, below 1e-12. The magnitude then has a
relative error near 1e-9, and the numerator matches the exact value of the
engine's own sums to 3e-5. Note that a 16-bit gain constant alone is off by
1.8e-6, which is enough to put ``nvar`` 4 % low on the worst symbols.
``nvar`` is scaled by ``2^28 / (18 |P|)`` as a 16-bit constant and a 16-bit
mantissa of the numerator, which adds at most 7e-5.

Preamble
--------

The preamble pass reads all 4,096 bins in natural order. ``Hp`` is ``Y``
scaled by ``1 / (sqrt 2 * 1.6468)`` and rotated by ``+2 pi q / 1601`` in a
rotation CORDIC, where ``q(m) = u m (m+1) / 2 mod 1601`` is stepped exactly
(positive bins start at m = 800 with q = -u/8 and step u/2 mod 1601).

Comb entries follow the specification. An even ``k`` takes ``Hp(k)``
rounded to the comb format. An odd ``k`` takes
``(Hp(k-1) exp(-j theta) + Hp(k+1) exp(j theta)) / 2`` with
``theta = 2 pi B / 4096``, and ``k = -1`` takes ``Hp(-2) exp(-j theta)``.
``B`` is the backoff of the preamble's frame generation, read when the pass
starts, and its cos and sin come from the ramp-step table. We form the odd
entry as ``cos (A + B) + j sin (B - A)`` from the two neighbours A and B in
comb format, which needs four real multiplies of 17 by 16 bits in one
stage. The edge entry uses ``A = 2 Hp(-2)`` and ``B = 0``. The sum is
rounded half up after the halving and saturated to +-32,767. The rounded
even entries are registered before the neighbour sums, and the rotation adds
three stages, so the comb writes trail the ``o_finv`` stream by four cycles.

``E_c`` is set at the start of the pass. The comb becomes valid and
``o_comb_init`` pulses one cycle after the last comb write.

In ACQUIRE or HOLDOVER (``i_mode`` at the start of the pass) every bin of
the preamble is sent on ``o_finv``, ``first`` on bin 0 and ``last`` on bin
4,095, in 4,096
consecutive cycles. The comb is initialized in every mode.

The product on ``o_finv`` is formed from ``Yc``, the bins with the CFO of
the acquisition's last plateau taken out (waveform specification, section
"Arrival time and acquisition", bin shift). A vectoring CORDIC turns
``i_plateau_p`` into its angle, which is pi times the CFO in subcarriers,
and the angle rounded to 1/128 cycle selects one of the 129 tap sets of
``cup_chest_shift_pkg`` (written by ``rtl/chest/gen/gen_shift.py``). A zero
``i_plateau_p`` selects the middle set, which passes the bins unchanged. The
set is taken at bin 0, and outside ACQUIRE and HOLDOVER the middle set is
taken instead. The taps carry the preamble's prescale, so three complex
products of 16 by 16 bits replace the prescale ahead of a second rotation
CORDIC. Bin ``k`` leaves the filter when bin ``k + 1`` has arrived. The
products lose their low 8 bits, which keeps three bits below the rotation
input's LSB and no add wider than 27 bits, and the middle tap set still
gives exactly the prescaled bins. The products, the tap sums, the pair
sum, the sum of the three taps and the rounding take one stage each, so
``o_finv`` trails the comb path by five cycles. The comb and the preamble
timing keep the unshifted ``Hp``.

Preamble timing
---------------

The preamble's discriminator set carries a timing measured on the preamble
itself. Over the even active bins two apart on the same side of DC,

    ``S2 = sum of Hp(k+2) * conj(Hp(k))``,   k and k + 2 both in 2..1600 or both in -1600..-2

and ``tau = -angle(S2) * 4096 / (2 pi 2)`` samples, unambiguous over
about +-1,024 samples. The set delivers ``tau - B`` with the backoff of the
preamble's frame generation. The 12-bin slope of the data symbols is not
linear in the delay once echoes spread 40 to 60 samples (it reads -0.31 and
-1.10 samples away from the power centroid there), while the 2-bin slope
stays within about 0.02 samples of it for a -8 dB echo at 60 samples. The
price is noise: with one path, a single preamble gives a standard deviation
of about 0.26 samples at 10 dB SNR and 0.012 samples at 25 dB.

``cup_chest_slope`` takes ``o_finv``'s data and flags with a valid of its
own, so it runs in every mode. Four 16x16 products and one 33-bit term per
pair feed a 44-bit accumulator split into two 22-bit halves. After the last
bin the sum is shifted so that its larger component fits 22 bits, and a
vectoring CORDIC of 24-bit inputs gives the angle in 2^-24 cycles. The
timing is ``round(-angle / 2^5) - 256 B`` in Q8.8, saturated. A sum of zero
reads as an angle of zero.

The pilot engine raises the preamble's set when the job starts, long before
the estimate exists. ``cup_chest`` holds that set and sends it with the
measured timing 27 cycles after ``o_comb_init``. In the tests this is 778
cycles ahead of the first data symbol's set, whose pilot engine waits for the
preamble pass to release the comb (assertion ``a_disc_apart``). The CPE, noise variance and
pilot power of the preamble's set stay zero, and the loops ignore preamble
sets as before.

Data pass
---------

The pass reads ``a = 0 .. 3199`` in consecutive cycles. Each pilot of the
symbol gives ``L(a) = s_a (3/4) Y exp(-j phi)``, which replaces its comb
entry. Every comb entry, new or old, enters the Wiener window store in entry
order, 23 bins ahead of the bin being interpolated, so the window always
sees this symbol's updates. Comb reads fall on cycles with ``a mod 3 = 0`` and
writes five cycles later, so the one-port comb never sees both in one cycle.

``o_eq`` carries all 3,200 active bins of every data symbol in increasing
``a`` (natural order of ``k``, bins 2,496 .. 4,095 then 1 .. 1,600), with
``first`` on ``a = 0``, ``last`` on ``a = 3199``, ``pilot`` on the symbol's
pilots, ``nvar`` and the tag. The preamble produces no ``o_eq`` bins.

``demap`` is ``comb valid and i_mode == MODE_TRACK`` at the start of the
symbol's pass. The comb becomes invalid on reset, on a re-anchor pulse and
when the pilot engine starts a job whose block carried ``disc`` (before that
symbol's pass). It becomes valid one cycle after the last comb write of a
preamble whose pass started after the last re-anchor pulse.

The comb RAM holds no written value until the first preamble after reset has
filled it. A pilot job that starts before then takes zero for every comb
entry, so its correlation and comb energy are zero and its CPE, noise
variance and timing are known values instead of whatever the RAM powered up
with. Such a symbol is not demapped, because the comb is not valid. The flag
that selects this is set with comb valid but is cleared only by reset, so a
symbol that follows a ``disc`` block still reads the old comb as before.

The Wiener set of the pass, the ZC root of the preamble and the backoff of
the timing discriminator come from ``i_frame_cfg[tag.frame_gen]`` when the
job starts.

Profile tap
-----------

``o_prof`` carries the Wiener estimate of every bin of ``o_eq``, in the same
cycle and order, for the delay profile. Its ``h`` is the interpolated
estimate rounded to the comb format, before the common-phase rotation and
the scaling to the symbol, so every pass between two preambles is on the
comb's scale whatever the symbols' exponents. ``refresh`` is set on every bin
of a pass whose symbol has pilot phase 3, whose block was prompt, and that
starts while the comb is valid and ``i_mode`` is TRACK, so ``refresh``
implies ``demap``.

The write side counts the cycles from the first bin of each forward block to
the first bin of the next one, inverse blocks aside, and holds the count at
its limit. A block is prompt when that count is at most 6,912 cycles (1.5
symbol periods, ``PROMPT_GAP``). The count starts at its limit after reset,
so the first block is never prompt. The FFT releases a block when the next
window is complete, so in an intact stream blocks come one symbol period
apart. A dropped window holds back the block of the symbol before it until
the next window is complete or the ring flushes. Its first bin then comes
8,704 cycles or more after that of the block before it (the 4,096-cycle run
that released that block and 4,608 idle cycles ahead of a flush), and it is
not prompt. A block after a gap in the stream is not prompt either. Every
pass with ``refresh`` is therefore released by the window of the next
symbol, and two such passes start at least four symbol periods apart.

Wiener interpolation
--------------------

The comb is split at DC into two uniform halves, entries 0 .. 533 (``k < 0``)
and 534 .. 1,066 (``k > 0``). Within a half, entry ``c`` sits at active index
``3c`` and the bins are uniform in ``a``, so DC is treated as a band edge.
For active index ``a`` in the half ``[lo, hi]`` the window starts at

``w = min(max(floor(a / 3) - 3, lo), hi - 7)``

and the estimate is ``H(a) = sum over t = 0..7 of coef[set][j][t] * C(w + t)``
with position ``j = a - 3w + 2`` (0 .. 24). Interior bins use ``j`` = 11, 12
and 13, bins near an edge use the others. The product is complex, summed in
full precision, rounded to the comb format and then rotated by the common
phase.

The 16x16 products are summed by a tree of 36-bit adds, each split into an
18-bit low lane and a high lane that runs one cycle behind and takes the
low lane's carry. The rounding half rides in the first tap's products, so
the rounded sum needs only a shift and a saturation.

The default sets are MMSE interpolators. For a uniform power-delay profile
over delays ``[t1, t2)`` samples after the window start, the frequency
correlation is

``r(D) = exp(-j 2 pi D (t1 + t2) / 8192) * sinc(D (t2 - t1) / 4096)``

with ``sinc(x) = sin(pi x) / (pi x)``. With ``R[t1, t2] = r(3 (t1 - t2)) +
n I`` (8 x 8) and ``rho[t] = r(j - 2 - 3t)``, the taps of position ``j`` solve
``R^T coef = rho``. The noise term is ``n = 10^(-25/10)``. Each component is
``round(value * 2^14)``. ``rtl/chest/gen/gen_tables.py`` computes them into
``rtl/chest/cup_chest_tables_pkg.sv``.

===  =====================  ===========================================
set  profile ``[t1, t2)``   use
===  =====================  ===========================================
0    [16, 80)               short delay spread after a first path at the default B
1    [0, 512)               paths anywhere in the cyclic prefix
===  =====================  ===========================================

The largest default component is 1.21, inside Q1.14.

Coefficient memory
------------------

The sets are configuration. ``i_coef_rst_n``, the block reset, returns them
to the defaults, and the datapath reset leaves them alone. They can be
overwritten one 16-bit word at a time with ``i_coef_we``. The address is
``{set[9], position[8:4], tap[3:1], imag[0]}``, so word
``512 set + 16 j + 2 t + part`` holds the real (part 0) or imaginary
(part 1) component of ``coef[set][j][t]`` in Q1.14. Positions 25 to 31 are
ignored. A write takes effect in the next cycle. A pass that reads the same
set during the writes mixes old and new taps, so the host rewrites a set only
while no frame uses it.

The two sets hold 2 x 25 x 8 taps of 32 bits, 12,800 bits, which is above
the 4,096 bits that the RAM wrapper leaves in flops. We keep them in flops
all the same, for these reasons:

* The FIR reads a whole row of eight taps (256 bits) in every cycle of the
  pass, and interior bins step through positions 11, 12 and 13 bin by bin, so
  a new row is read in every cycle for 3,200 cycles.
* A host write of one 16-bit word may come in any cycle. The ASAP7 macros
  are one-port with no write mask, so a RAM would need a read-modify-write
  that takes cycles from the pass, or a write buffer that holds the word
  until the pass ends.
* The defaults return with every block reset. A RAM cannot be reset, so it
  would need a sequencer that copies the 50 default rows into it after
  ``i_rst_n``, and the default table would be built as logic anyway.
* The wrapper would tile 50 x 256 bits onto eight 256 x 32 macros, 65,536
  bits installed for 12,800 used.

Reset
-----

``i_rst_n`` is the datapath reset. It clears the bank state, the job queue,
the comb valid flag, ``E_c``, the overrun count, the count of re-anchors
waiting for their block, and every valid bit, flag and tag of the
pipelines.
The coefficient sets have their own reset, ``i_coef_rst_n``, which the top
level drives from the block reset, so they keep their values through a
datapath reset. Work in flight is lost and no output
of it appears after the reset. The RAM enables are held low during reset. The comb RAM keeps its contents, but the comb
is invalid until the next preamble. A block may start in the first cycle
after the reset.

Synthesis
---------

The unit alone was synthesized at the ASAP7 slow corner with a 2.5 ns clock
and the top level's port delays. It has 169,119 cells, 42,485 of them
registers (12,800 in the coefficient sets), and a reported area of
42,907 um^2 beside its five SRAM macros. The preamble's bin shift accounts
for about 17,900 cells and 2,800 um^2 of this. The clock is met by the
layout estimate with 20 ps to spare. Synthesis trades spare time for area
here, and by its estimate a build for speed would have about 1.2 ns to spare.
The latest path runs in the pilot sums.

No stage holds more than one 16x16 product or one add of 32 bits. The
vectoring CORDIC that measures ``|R'|`` works on 34 bits, because the 32-bit
mantissa sets the width, so each of its micro-rotations adds the low halves
in one stage and the high halves with the carry in the next. Its latency is
44 cycles instead of 22.

Ports
-----

====================  ===  ===================================================
port                  dir  use
====================  ===  ===================================================
``i_bin``             in   FFT bins, bit-reversed order, no backpressure
``i_fft_anchor``      in   FFT's pulse for the first sample after a re-anchor
``i_mode_anchor``     in   mode machine's re-anchor pulse
``i_frame_cfg``       in   Wiener set, ZC root and backoff per frame generation
``i_mode``            in   ACQUIRE and HOLDOVER (``o_finv``), TRACK
                           (``demap``), sampled at the start of each pass
``i_plateau_p``       in   acquisition's best plateau point, sets the CFO
                           shift of ``o_finv``
``i_coef_rst_n``      in   block reset of the coefficient sets, to the defaults
``i_coef_*``          in   coefficient memory write port
``o_eq``              out  active bins of data symbols with ``y``, ``h``,
                           ``nvar``
``o_prof``            out  comb-format estimates of the same bins, ``refresh``
                           on profile symbols
``o_finv``            out  preamble product in ACQUIRE and HOLDOVER
``o_disc``            out  one per job except a partial preamble, ``preamble``
                           set for a preamble (other fields zero)
``o_timing_wrapped``  out  wrapped ``tau - B`` (signed Q9.8), valid with ``o_disc``,
                           zero for a preamble
``o_comb_init``       out  one-cycle pulse after a preamble's comb write
``o_comb_valid``      out  comb valid flag
``o_overrun_count``   out  dropped blocks
``o_overrun_tag``     out  tag of the last dropped block, valid from the cycle
                           in which the count changes
====================  ===  ===================================================

Verification
------------

The testbench (``dv/chest``) drives block scripts made by ``gen.py``: frames
built in the frequency domain with a channel of given paths, additive noise,
a common phase per symbol, exponents from the FFT's block-exponent rule, and
bins in bit-reversed order. ``check.py`` runs ``chest_model.py``, a
floating-point model written from the waveform specification and the rule
above, on the same 16-bit inputs and compares every output. The testbench
also logs the preamble's comb writes from inside the pass, because the comb
is not visible at the ports, and every preamble's 1,067 entries are compared
with the model's comb. In ``chest_late`` the testbench also runs the delay
profile on ``o_prof`` and gives it frame commits. ``check_profile.py``
derives the profile symbols from the block timing by the rule above and
compares the profile's result with the reference model (``cupref.profile``)
fed the offered estimates. In the other tests the profile stays in reset.
Every test
starts from a random two-state register state, with assertions on.

====================  ==========================================================
test                  checks
====================  ==========================================================
chest_flat            one path, eight data symbols, all pilot phases
chest_twopath         two paths inside the CP, two frames, set 1, exponents
                      varying by one or two per symbol, CPE steps of 0.3 rad
chest_first           second frame with a new channel and root: the first data
                      symbol's CPE and noise use the new preamble's comb
chest_disc            disc clears the comb valid flag and ``demap`` until the
                      next preamble
chest_anchor          frame taken by an old run, re-anchor request while its
                      preamble pass runs and symbol 1 waits, FFT pulse, an
                      old block dropped, the same frame taken again and each
                      symbol delivered once, a re-anchor while the pilot
                      engine holds a job (no output) and while a demapped
                      pass runs (delivered whole)
chest_mode            ``demap`` follows SYNC, TRACK and HOLDOVER, a preamble in
                      HOLDOVER is sent on ``o_finv``
chest_acq             ``o_finv`` in ACQUIRE against ``Hp`` (``i_plateau_p``
                      zero, as in every test here), inverse block
                      ignored, its disc flag carried to the next block
chest_coef            coefficient writes to set 1 used by a frame
chest_keep            coefficient writes to set 1 used by a frame, kept
                      through a datapath reset (``i_rst_n`` alone) for the
                      next frame, and back to the defaults after a block
                      reset (both resets)
chest_long            46 data symbols of 256-QAM at the normal spacing, bank
                      and comb assertions, no overrun
chest_reset           reset in the middle of a block and a pass, new block in
                      the first cycle after it
chest_timing          timing discriminator against a known delay of 48 samples
                      (B = 100), data symbols and preamble
chest_echo            preamble timing with a -8 dB echo 60 samples late and a
                      -6 dB echo 40 samples late, against the model and the
                      power centroid (within 0.05 samples)
chest_overrun         back-to-back blocks, one dropped block, its count and its
                      tag
chest_random          four frames with random roots, backoffs, paths, SNR (10
                      to 35 dB), modulation and CPE steps, set 0 for short and
                      set 1 for long channels
chest_ramp            flat channel without noise at B = 128 and B = 300: the
                      odd and ``k = -1`` comb entries against the true channel
chest_late            dropped windows of symbols 9, 25 and 26 hold the blocks
                      of symbols 8 and 24 back by one and two periods: their
                      passes carry no ``refresh``, and the delay profile, run
                      on ``o_prof`` with frame commits, takes symbols 4, 12,
                      16, 20 and 28 and gives the model's result for them
chest_partial         re-anchor in TRACK onto a partial preamble with another
                      channel and exponent: no comb write, ``o_comb_init`` or
                      discriminator set, the next symbols use the old comb
                      and are not demapped, the next whole preamble
                      initializes; partial preambles in ACQUIRE and HOLDOVER
                      (heads of 700 and 1,064 zero samples) give the model's
                      product of the zero-head window on ``o_finv``
chest_random_seed111  chest_random on seed 111, high-SNR ``nvar``
chest_random_seed113  the same on seed 113
chest_random_seed119  the same on seed 119
====================  ==========================================================

Each test compares, per data symbol: bin order, pilot flags, first and last,
``demap``, ``y`` exactly, ``G`` with an error below -40 dB (measured -55 to
-62 dB), ``nvar`` within 1 % and pilot power within 0.2 %, CPE within 4 LSB
and timing within 3 LSB. The preamble's timing must be within 2 LSB of the
model of Preamble timing, computed on the floating-point ``Hp``. The CPE margin covers the chain of comb updates
over ten symbols of one phase, where the RTL and the model drift apart by up
to 3.2 LSB (5e-5 cycles). ``o_finv`` and the preamble's comb are compared
with an error below -50 dB (measured -55.7 dB and -61.7 to -68.6 dB).
Every tag must leave ``o_eq`` and ``o_disc`` exactly as often as the model
expects, so a symbol delivered twice under a reused tag fails.

In chest_ramp the true comb entry is ``g exp(-j 2 pi k B / 4096)``, with the
gain ``g`` fitted on the even bins of the input. Every odd entry and the
``k = -1`` entry must be within 0.5 % in magnitude and 5 mrad in angle, and
the former plain average must miss one of the limits, so the test can tell
the two rules apart. The limits sit above the rounding of the 16-bit input
bins, which are near 400 LSB here.

=====  ===============================  ===============================
B      odd entries, this rule           plain average (former rule)
=====  ===============================  ===============================
128    2.4e-3 magnitude, 2.2e-3 rad     2.1e-2 magnitude, 0.197 rad
300    2.2e-3 magnitude, 2.5e-3 rad     0.105 magnitude, 0.461 rad
=====  ===============================  ===============================

Forty further seeds of chest_random (101 to 140) were run once on the
current design, and all pass. The largest ``nvar`` difference to the model
is 0.47 % (seed 135), and 0.28 % on seeds 111, 113 and 119. On the symbols
we probed, the RTL's ``nvar`` equals the residual computed in floating point
from the engine's own inputs within 7e-5. What remains against the model
comes from the 16-bit comb entries, which the model keeps in floating point.
Seeds 111, 113 and 119 are kept as tests because their high-SNR frames give
the smallest noise numerators against ``24 |R'|`` that we have seen.
``make test-chest`` runs all the tests in about 35 seconds. The testbench also
runs in Verilator (``chest_flat`` checked).
