Delay profile
=============

The delay-profile unit (``cup_profile``) turns the comb refreshes of a frame
into the frame's first path, its mean first path, its last kept tap, its kept
power and the offset that the register file adds to the commit time. The
algorithm is defined in the waveform specification (sections "Delay
profile", "Frame arrival" and "Timing loop offset"). This note covers the
implementation, its fixed-point scales, its schedule and its tests. Its
``i_rst_n`` is the datapath reset.

Structure
---------

::

   i_prof --> cup_profile_in --> bank (512 x 4 points) <--> cup_profile_fft
              (k = 3m, DC fill,          |                  (radix-2 stages
               taper)                    v                   in place)
                       early and late accumulators <-- cup_profile_power
                                      |                    (|h|^2, w_j)
                                      v
   i_loop, i_tl, i_txs --> cup_profile_corr        cup_profile_eval
                           (u_j, n_j, c_j, sums)   (one group at a time)
                                      \_________________________/
                                                  |
                                         cup_profile_arrival --> o_result

* ``cup_profile_in`` picks the bins ``k = 3m`` of an accepted refresh pass,
  multiplies them by the taper, fills the DC entry and writes the 2,048
  points of the transform, zero padding included, into the bank.
* ``cup_profile_fft`` runs the inverse transform in place: nine radix-2
  stages over pairs of words, then one pass that does the last two stages
  inside each word.
* ``cup_profile_power`` forms the tap powers, their sum over the search span
  (the weight ``w_j``) and the accumulated powers ``A_g(l)`` of the
  profile's group.
* ``cup_profile_eval`` makes the passes over one group's ``A_g`` and gives
  that group's first path ``d_g``, last kept tap, kept power and outside
  flag, with ``cup_profile_centroid`` forming the sums of the first path's
  neighbourhood.
* ``cup_profile_corr`` keeps the timing-loop state at the first sample of
  each profile symbol, forms ``u_j``, ``n_j`` and ``c_j``, and sums them
  over each group with the profile weights.
* ``cup_profile_arrival`` runs the evaluation of the early group, then of
  the late group, and combines them into the frame's result: the line or
  the rate-state fallback, the mean first path and the frame's flags.
* ``cup_profile_smul`` multiplies a wide value by a 16-bit factor, one
  16-bit limb a cycle, each limb through the shared split product
  ``cup_mul_split``. The loop terms have one of their own. The arrival block
  holds the other one and the shared restoring divider ``cup_div``, and
  lends both to the evaluation.

A profile belongs to the early group when its symbol is below 68 and to the
late group otherwise.

Ports
-----

=================  ===  =======================================================
port               dir  use
=================  ===  =======================================================
``i_prof``         in   channel estimator's estimates in increasing ``k``
``i_frame_cfg``    in   backoff ``B`` of a pass, through ``tag.frame_gen``
``i_comb_valid``   in   comb valid flag, its fall clears the frame
``i_threshold``    in   ``PROF_THRESHOLD``, unsigned Q0.16
``i_txs``          in   resampler output, first emitted sample of each symbol
``i_commit``       in   frame commit, closes the open frame
``i_loop``         in   corrections taken by the resampler (``delay``)
``i_tl``           in   timing-loop update pulses and rate state
``o_result``       out  one pulse per closed frame
=================  ===  =======================================================

A pass is accepted on its first bin when ``refresh`` is set, the comb is
valid and the previous profile has left the bank, which load, transform and
power pass share. A profile takes about 14,600 cycles from its accept to the
end of its power pass, unless its power pass waits for an evaluation. The
assertion ``a_refresh_taken`` checks that no
refresh pass is ever refused, and the channel estimator's refresh rule makes
that hold for every spacing of symbols that the chain can give:

* The estimator sets ``refresh`` only on a prompt block (waveform
  specification, section "Delay profile"), which the FFT releases with the
  window of the next symbol. A refresh pass of symbol s therefore starts a
  fixed time after the window of s + 1 is complete, and the next one, of
  s + 4 or later, at least four windows later, 18,432 cycles less the few
  samples that delay steps omit.
* A dropped window delays only the block before it, which then is not
  prompt and carries no ``refresh``. This holds for a run of dropped
  windows too, and for the flush that can release such a block.
* Skips and inserts move a window by one sample, and a delay step of more
  than two samples re-anchors the resampler, which invalidates the comb.
* A frame boundary adds the preamble's window, so the last profile of a
  frame and the first of the next lie eight windows apart. The first one's
  power pass waits for the previous frame's evaluation, about 6,000 cycles a
  group, which starts after the frame commit. The frame's last profile
  starts two windows before that commit, so the evaluation ends long before
  the first profile's transform does.

The result carries ``first_path = o``, ``mean_path = d_m``,
``offset = o - B``, the profile count of both groups, ``found`` when either
group is found, ``outside`` when a found group has a kept tap outside the
window, the later of the two last kept taps and the sum of the kept powers.
The timing loop takes ``mean_path`` for its offset ``b``, and the register
file takes ``first_path`` and ``offset``.

Formats and scales
------------------

The estimates arrive in the comb format of the channel estimator (16-bit
components, units ``2^(E_c - 3)``), so every profile between two preambles
has one scale.

=====================  ========================================================
quantity               format
=====================  ========================================================
taper ``v(m)``         unsigned Q1.15 table, ``rtl/profile/gen/gen_taper.py``,
                       zero above ``m = 533`` up to its 1,024 entries
transform input        ``round(8 v H)``, 20-bit components
transform stages       each stage halves its sums and rotated differences,
                       twiddles Q1.14 from the FFT's quarter-wave table
transform output       ``h / 256``, with ``h`` the specification's sum
tap value              ``round(h / 1024)``, saturated to 16 bits
tap power ``p``        square magnitude of the tap value, 32 bits, about
                       ``|h|^2 / 2^20``
``A_g(l)``             40 bits, sum of ``p`` over the group's profiles
``w_j``                48 bits, sum of ``p`` over the search span
floor ``f``            ``floor(sum * 54,427 / 2^26)`` over the 1,233 floor taps
threshold              ``A(l) > f + floor(PROF_THRESHOLD * (A_max - f) / 2^16)``
``u_j``, ``c_j``       Q16.16 samples
``n_j``                8 bits, saturated at 255
``m_g``                Q8.16 updates
``d_g``, ``o``,        Q16.16 samples from the window start
``d_m``
``last_tap``           ``2 lambda / 3`` in Q16.16, ``lambda`` the tap position
``kept_power``         ``sum (A(l) - f)`` over the kept taps of the found
                       groups, in the unit of ``p``, saturated to 32 bits
``offset``             ``o - B``, Q16.16 samples
=====================  ========================================================

The kept power is therefore the specification's kept power divided by 2^20
when ``H`` is counted in the LSBs of ``i_prof.h``. The floor constant makes
``f`` low by 5.6e-6 of itself. ``2 lambda / 3`` is taken as
``lambda * 2,796,203 / 2^22``, which is off by at most 8e-5 samples over
the span.

Points are stored four to a word, point ``4j + q`` in quarter ``q``. After
the last stage point ``i`` holds tap ``bitrev11(i)``, so quarter ``q`` of word
``j`` holds tap ``bitrev9(j) + 512 bitrev2(q)``. Each accumulator uses the
same layout, and the evaluation reads tap ``l`` from word
``bitrev9(l mod 512)``, quarter ``q`` with ``bitrev2(q) = l / 512``.

The DC entry is ``(H(-3) exp(-j theta3) + H(3) exp(j theta3)) / 2`` with
``theta3 = 2 pi 3 B / 4096``, its cos and sin from the FFT's quarter-wave
table at index ``3B``. Its four products go through one 17 x 9 multiplier as
eight partial products, one byte of the ramp step each. The entry shares word 0 with the entries of ``m = 1, 2, 3`` and needs the first
of them, so word 0 is written after the entry of ``m = 3``, in the first
free cycle of the write port.

Group evaluation
----------------

The evaluation reads one tap every two cycles and splits every 40-bit add and
compare into two lanes of 20 bits. It runs once for each group that holds a
profile, the early group first.

1. Floor pass over all 2,048 taps: the floor sum over ``l = 792 .. 2024`` and
   ``A_max`` over the span ``lambda = -12 .. 780``.
2. ``f`` by the floor constant, ``A_max - f``, the threshold product and the
   bound. When ``A_max <= f`` no tap is kept.
3. Kept pass over ``lambda = -12 .. 784``: the earliest and last kept taps,
   their count, the sum of their ``A``, the outside flag (a kept tap with
   ``lambda < 0`` or ``lambda > 768``) and the path tap, the largest ``A``
   among ``l_e .. l_e + 4``, the earliest on a tie.
4. Centroid over ``l_f - 4 .. l_f + 4``: ``q = max(A - f, 0)`` is cut to 24
   significant bits of ``A_max - f``, and the sums ``S = sum q`` and
   ``N = sum o q`` (``o = -4 .. 4``) stay within 32 bits.
5. ``d_g = 2 lambda_f / 3 + 2N / (3S)``, the kept power and the last tap.

A group is found when it holds a profile and a kept tap.

Loop terms
----------

``cup_profile_corr`` registers its inputs once. It holds the loop delay in
Q16.16 (``i_loop.delay`` bits 55 to 24) and the rate state in Q8.24
(``i_tl.rate >>> 16``, saturated). A commit stores the delay as ``D(0)`` and
clears the update count. On the first emitted sample of a symbol with
``symbol mod 4 = 0`` one of four slots takes ``D(s) - D(0)``, ``r(s)`` and
``n(s)``, all before any update of that cycle. A slot that was never
written since the datapath reset gives zero terms. When the profile's
transform starts, ``u_j = D(s) - D(0)``, ``n_j = n(s)`` and
``c_j = u_j - r(s) n_j`` are formed, and they are stored with ``w_j`` and
the group when the profile has been accumulated. The table holds 32
profiles.

When the frame closes, each group's weights are cut to 16 bits, each ``w_j``
shifted by the amount that brings the group's ``sum w_j`` below 2^16. The
unit then forms, per group, ``W' = sum w'``, ``sum w' (u + 2^31)``,
``sum w' (c + 2^31)`` and ``sum w' n``. The delay terms enter the products
as offset binary so that every term is positive, and the sign bit of each
quotient is inverted afterwards. The full-width totals of the late group
and of the frame are cut by one common shift below 2^30 for the weight of
``d_m``.

Frame arrival
-------------

``cup_profile_arrival`` divides, for each found group, the sums of ``u``
and ``n`` by ``W'`` to get the mean of ``u`` and ``m_g``, and forms
``y_g = d_g + mean u``. Then:

* When both groups are found and ``m_late - m_early >= 16``, the line gives
  ``o = y_early - (y_late - y_early) m_early / (m_late - m_early)``. The
  product ``|y_late - y_early| m_early`` is taken in two passes of the
  multiplier (the low and high bits of ``m_early``) and divided by the
  update span. ``|y_late - y_early|`` is saturated at 256 samples.
* Otherwise ``o = d_g + mean c`` of the early group, or of the late group
  when only that one is found. The sum of ``c`` is divided for that group
  alone, once the line has been ruled out.
* ``d_m = d_early + (d_late - d_early) W_late / (W_early + W_late)`` when
  both groups are found, with the weight ratio a Q0.16 quotient, and the
  ``d_g`` of the found group otherwise.
* ``offset = o - B``, with ``B`` the backoff of the frame's last accumulated
  profile.

A frame in which neither group is found gives ``found = 0`` with every delay
and power field zero.

Shared multiplier and divider
-----------------------------

The evaluation has no multiplier or divider of its own. It drives the start
and the operands of the arrival block's pair through its ports, and the done
pulses and results go to both blocks. The arrival block starts an evaluation
and then waits in ``ST_EVAL_WAIT`` for its result, and the evaluation is
never busy at any other time, so that state alone hands the evaluation the
pair. No arbiter is needed, and each block reads a done pulse only after a
start of its own.

The loop terms keep their own multiplier. They take a product at the start
of every transform, and the next frame's transforms run while a frame is
evaluated.

==========================  =================================================
assertion                   checks
==========================  =================================================
``a_users_apart``           the two blocks never request in the same cycle
``a_eval_lent``             the evaluation requests only in ``ST_EVAL_WAIT``
``a_rate_unused_line``      the sum of ``c`` is divided only when the line is
                            not taken
==========================  =================================================

Frame close and clearing
------------------------

Every profile carries a two-bit tag of the frame in which it was accepted
and its group. A frame commit closes the frame. The top forms it from the
resampler's commit and a register of the open frame number, and passes a
commit only when its sample lies in a newer frame, modulo 2^16 in the half
range, and in TRACK only. A re-anchor inside the open frame therefore neither closes the frame
nor stores ``D(0)``. It still invalidates the comb, which clears the frame
as described below, and the frame closes at the next frame commit.

The evaluation starts once no profile of the closed frame is in load,
transform or power pass, so the profile in
progress at the commit is counted. A profile of the new frame may load and
transform meanwhile, but its power pass waits for the evaluation. The
first profile of each group overwrites its accumulator.

Only a re-anchor can bring frame commits closer together than a close
takes (a switch, or an anchor mark with a large step). A re-anchor's
commit (``disc`` set) that arrives while a close is still pending opens no
frame. The tag, the closing frame and the pending close stay as they are,
so the pending close reports its own frame and the profiles since the last
frame commit stay in the open frame. The re-anchor also invalidates the
comb, which clears the profiles of the interrupted frame. If that
invalidation arrives before the evaluation starts, it clears the closing
frame as well.

Any other frame commit that meets a pending close, such as the new time
line's first frame commit after a re-anchor, closes the open frame
behind it. Its close waits in a second slot and starts, with its own frame
number, once the first evaluation has finished and its own profiles have
left the pipeline. Profiles of the frame that it opens load and transform
meanwhile and wait for their power pass. A close never starts in the cycle
of the previous frame's clear. Assertion ``a_close_done`` checks that a
frame commit never finds both slots taken, and ``a_queue_behind_close``
that the second slot is only taken behind the first.

The fall of ``i_comb_valid`` abandons the profile in flight and clears both
groups, their counts and the loop terms, so the frame reports only the
profiles taken after it. An evaluation already running is finished. The
datapath reset clears the same state and every pipeline, and a pass may be
accepted in the first cycle after it.

Transform
---------

A pair stage ``s`` (0 to 8) pairs word ``j`` with word ``j + 256 / 2^s`` and
repeats four cycles per pair: read the first word, read the second, then
write the two words of the pair two periods back. The four butterflies of a
pair go through one butterfly pipeline, one a cycle, and are collected into
the two words. The twiddle of point ``i`` is ``W^e`` with
``e = (i mod h) 2^s`` and ``h = 1024 / 2^s``, taken from the FFT's
quarter-wave table at index ``2e``. The angle of each butterfly is
registered one cycle ahead of its table lookup. The last pass reads a word
in even cycles, does the stages of ``h = 2`` (twiddles 1 and ``j``) and
``h = 1`` (twiddle 1) inside it, and writes it back in the odd cycle three
cycles later. Every stage halves, and the next stage starts when the writes
of the previous one are done.

Schedule
--------

Measured in ``profile_dc``, ``profile_corr``, ``profile_line`` and
``profile_span``:

=======================================================  ===========
step                                                     cycles
=======================================================  ===========
load, first bin to last word                             3,205
transform, 9 pair stages and the last pass               10,363
power pass and accumulation                              1,034
evaluation, close to ``o_result``, one group             6,049
evaluation, close to ``o_result``, two groups, line      12,112
evaluation, close to ``o_result``, two groups, fallback  12,095
=======================================================  ===========

A profile occupies the engine for about 14,600 cycles before the next one
can load, inside the 18,432 cycles between profile symbols. The result of a
frame leaves about 12,100 cycles after the last profile of the frame has
been accumulated, before the first profile of the next frame reaches its
power pass.

Timing
------

Every stage holds at most a 17 x 9 product, the square of a 16-bit tap or
one add of 33 bits, with these exceptions: the butterfly adds four partial
products of the rotated difference in one stage, the taper's and the
multiplier's partial products are summed with their rounding constant in a
three-input add, the loop-term sums pass a 32-way table select and a barrel
shift ahead of a 16-bit register, and the shift amounts of the centroid and
the weights come from 40- and 54-bit priority encoders.

Products are split by a byte of their narrower operand. The taper products
and the limb product of ``cup_profile_smul`` are instances of the shared
split product (``cup_mul_split``). The butterfly and the DC entry keep their
own partial products, because they sum them in other ways. The imaginary
part of an entry is tapered a cycle after the real part from its own copy of
the taper, and the butterfly's imaginary products take negated copies of the
twiddles, so fewer products hang on each register. Without these, 16 x 16
products and registers that fed four products missed the clock by up to
120 ps in the ideal-clock report. The twiddles and the DC ramp step are
looked up in three stages: table entry, table, sign.

We synthesized the unit alone at the ASAP7 slow corner with the unit
constraints (``syn/cup_unit.sdc``) and the setup uncertainty of the
constraints (50 ps). We ran ``make synth`` with ``SYN_TOP=cup_profile``,
``SYN_SDC=syn/cup_unit.sdc``, ``SYN_BUILD_UNCERTAINTY=50`` and a file list of
the shared package, the RAM wrapper, the divider, the split product, the
FFT's twiddle package and ``rtl/profile/cup_profile.f``. The table compares
the earlier design, with a multiplier and a divider in each of the
evaluation and the arrival block, against the current one with the shared
pair. Areas exclude the macros.

============================  ==============  ==============
figure (``make synth``)       two pairs       shared pair
============================  ==============  ==============
cells                         59,339          57,751
registers                     13,880          13,465
area                          19,009 um^2     18,758 um^2
ideal-clock worst endpoint    +129.9 ps       +65.2 ps
layout estimate, spare        17 ps           45 ps
============================  ==============  ==============

The ideal-clock report before repair has no negative endpoint. Its worst
endpoint with the shared pair is the saturated sum of the kept powers in
the arrival block, which is logic that the sharing did not change and which
area recovery built as a ripple adder. In the build that keeps the blocks
apart (``make synth-units`` with ``SYN_UNITS`` naming the unit's modules)
a multiplier takes about 1,200 cells and the divider about 475, and the
evaluation and the arrival block together take 9,269 cells against 9,634
with a pair in each. The elaboration check on the same list finds no latch,
loop, or undriven or multiply driven net.

RAM
---

================  =============  ======================
array             words x bits   bits
================  =============  ======================
bank              512 x 160      81,920
early group       512 x 160      81,920
late group        512 x 160      81,920
================  =============  ======================

The three arrays hold 245,760 bits in ``cup_ram_sp``, against about 130 kbit
in the architecture's budget. The excess comes from the 20-bit points of the
transform, the 40-bit accumulated powers and the second group. A second
wrapper instance keeps each accumulator on the small macros, where one
wrapper of twice the depth would take the large ones. The bank is read and
written through one port, one access a cycle, and the accumulator of the
profile's group is read in even cycles and written in odd ones. The loop-term
table and the slots are flops (3,872 and 288 bits).

Verification
------------

The testbench (``dv/profile``) drives scripts made by ``gen.py``: refresh
passes with the channel of given paths on every active bin, commits, symbol
samples, loop updates, invalidations and resets. ``check.py`` replays the
script through the reference model (``cupref.profile``, its ``Group`` and
``frame_result``) and compares every result. It also compares the DC word of
every accepted profile, which the testbench logs from the write port of the
bank. Each test starts from a random two-state register state, with
assertions on, and the testbench also builds and runs in Verilator.

===================  ===========================================================
test                 checks
===================  ===========================================================
profile_frac         one path at 3 + i/8 samples (i = 0..7), noiseless, B = 32
profile_dc           a -6 dB echo 200 samples late, B = 100, the DC words
profile_edge         an echo at ``d = 514.3`` (outside set), at ``502.6``
                     (outside clear) and at ``519.6``, whose last kept tap is
                     the span's last (520)
profile_late         a -6 dB echo 420.4 samples late at 25 dB SNR, thresholds
                     0x1000 and 0x0800
profile_empty        zero estimates, a frame without profiles and a frame of
                     passes without ``refresh``: no arrival
profile_invalid      comb invalidation between the second and third profile
profile_reset        datapath reset during a transform and a pass in the first
                     cycle after it
profile_corr         a loop that ramps at its rate state, steps by 0.75 samples
                     and changes its rate, with profile weights of 1.0, 0.16,
                     0.64 and 0.36
profile_random       three frames with random paths inside the prefix, backoffs,
                     thresholds, SNR from 10 to 25 dB, gains and a drifting loop
profile_strong       a path near full scale, so the centroid cuts its powers,
                     and a frame at 3 dB SNR
profile_close        a commit on bin 1,500 of a refresh pass: the frame closes
                     with that profile in it
profile_jump         as ``profile_close``, then 20 cycles later a commit with
                     ``disc`` of frame 3 while frame 1 still waits for that
                     profile: results for frames 1 and 3 only
profile_queue        as ``profile_jump``, then 2,000 cycles later the new line's
                     first frame commit (frame 4) while frame 1 still waits:
                     results for frame 1, for frame 3 without profiles, and for
                     frame 4 with its two profiles
profile_queue_start  as ``profile_queue``, with the commit of frame 4 in the
                     cycle in which the close of frame 1 starts, which the
                     check confirms from the logged cycles
profile_line         both groups found, a loop that moves 0.006 samples an
                     update with its rate state at 0.0025, and a path that
                     drifts 0.004 samples an update: all 31 profiles
                     noiseless, then eight profiles at 20 dB with an echo,
                     then eight noiseless profiles with loop, rate state and
                     drift negated and an echo in the late group only
profile_fallback     the early group alone, the late group alone, and a late
                     group whose profiles keep no tap
profile_span         groups 15.5, 16.5 and 18 updates apart, so the first
                     frame falls back and the others take the line
profile_split        comb invalidation between the groups, and inside the
                     late group
===================  ===========================================================

Every result must have the model's count, found and outside flags, ``o``,
``d_m`` and the offset within 1/256 sample, the last tap within 0.001 sample
and the kept power within 0.5 % of the model's at thresholds 0.5 % either
side. In ``profile_frac`` ``o - B`` must also be within 1/64 sample of
``truth_first_path``. In ``profile_line``, ``profile_fallback`` and
``profile_span`` the model must take the line, or the fallback, in the
frames that the case was drawn for, and in the noiseless frames of
``profile_line`` the offset must be within 1/64 sample of the path that the
line was drawn from (6.3 samples). Every DC word must be within 1.5 LSB.

======================================  =======================================
figure (``make test-profile``)          measured
======================================  =======================================
bias against the truth, profile_frac    -0.00027 to +0.00007 samples
offset of the noiseless lines           -0.00085 and -0.00082 samples
``o`` and offset against the model      -0.0015 to +0.0004 samples
``d_m`` against the model               -0.0015 to +0.0003 samples
DC word against the model               0.49 LSB
kept power against the model            -0.01 % to +0.10 %, and +2.1 % in
                                        one frame of profile_frac
======================================  =======================================

The largest ``o`` difference (``profile_dc`` and the first frame of
``profile_frac``) comes from paths that fall halfway between two taps, where
the two powers differ by less than the rounding and the path tap of the RTL
and the model differ by one. In the seventh frame of ``profile_frac`` one tap
lies within the rounding of the threshold, and the RTL keeps it where the
model does not, which the threshold band of the check allows.

The coverage flow (``make coverage``), run on these fifteen tests alone,
gives 98.6 % of the unit's lines and 95.1 % of its branches in Verilator.
The uncovered lines and arms are saturations (rate state, tap value,
centroid cut, update mean, line step, weight ratio, kept power and counts),
two arms of the group evaluation that these groups never take, the default
arms of the state machines and the package's full cosine lookup, which only
an assertion calls.

The channel estimator's test ``chest_late`` runs the unit behind the
estimator, with blocks held back by dropped windows, and checks that every
refresh pass is taken and that the result matches the model.

``make test-profile`` runs the eighteen tests in about 35 seconds of CPU
time. The
mutant rows of the unit (M45 to M48 and M51 to M54) are killed by their
tests, except M46, which is proved equivalent (``make mutants``).
