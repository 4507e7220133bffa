Delay profile
=============

The delay-profile unit (``cup_profile``) turns the comb refreshes of a frame
into the frame's first path, its last kept tap, its kept power and the offset
that the register file adds to the commit time. The algorithm is defined in
the waveform specification (sections "Delay profile" and "Frame arrival").
This note covers the implementation, its fixed-point scales, its schedule and
its tests. Its ``i_rst_n`` is the datapath reset.

Structure
---------

::

   i_prof --> cup_profile_in --> bank (512 x 4 points) <--> cup_profile_fft
              (k = 3m, DC fill,          |                  (radix-2 stages
               taper)                    v                   in place)
                                 accumulator <-- cup_profile_power (|h|^2, w_j)
                                      |
   i_loop, i_tl, i_txs --> cup_profile_corr (c_j, sums)   cup_profile_eval
                                      \_________________________/
                                                  |
                                               o_result

* ``cup_profile_in`` picks the bins ``k = 3m`` of an accepted refresh pass,
  multiplies them by the taper, fills the DC entry and writes the 2,048
  points of the transform, zero padding included, into the bank.
* ``cup_profile_fft`` runs the inverse transform in place: nine radix-2
  stages over pairs of words, then one pass that does the last two stages
  inside each word.
* ``cup_profile_power`` forms the tap powers, their sum over the search span
  (the weight ``w_j``) and the frame's accumulated powers ``A(l)``.
* ``cup_profile_eval`` makes the passes over ``A`` when the frame closes and
  computes the results, with ``cup_profile_centroid`` forming the sums of the
  first path's neighbourhood.
* ``cup_profile_corr`` keeps the timing-loop state at the first sample of each
  profile symbol, forms ``c_j`` and the weighted sums of the frame.
* ``cup_profile_smul`` (a wide value times a 16-bit factor, one 16-bit limb a
  cycle) and ``cup_profile_div`` (restoring divider, one quotient bit a cycle)
  serve the last two.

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
``i_commit``       in   resampler commit, closes the previous frame
``i_loop``         in   corrections taken by the resampler (``delay``)
``i_tl``           in   timing-loop update pulses and rate state
``o_result``       out  one pulse per closed frame
=================  ===  =======================================================

A pass is accepted on its first bin when ``refresh`` is set, the comb is
valid and the previous profile has left the bank, which load, transform and
power pass share. The engine takes one profile every 14,600 cycles or so,
against one every 18,432 in TRACK, and the assertion ``a_refresh_taken``
checks that no refresh pass is ever refused.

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
``A(l)``               40 bits, sum of ``p`` over the frame
``w_j``                48 bits, sum of ``p`` over the search span
floor ``f``            ``floor(sum * 54,427 / 2^26)`` over the 1,233 floor taps
threshold              ``A(l) > f + floor(PROF_THRESHOLD * (A_max - f) / 2^16)``
``c_j``                Q16.16 samples
``first_path``         Q16.16 samples from the window start
``last_tap``           ``2 lambda / 3`` in Q16.16, ``lambda`` the tap position
``kept_power``         ``sum (A(l) - f)`` over the kept taps, in the unit of
                       ``p``, saturated to 32 bits
``offset``             ``d_1 - B + c``, Q16.16 samples
=====================  ========================================================

The kept power is therefore the specification's kept power divided by 2^20
when ``H`` is counted in the LSBs of ``i_prof.h``. The floor constant makes
``f`` low by 5.6e-6 of itself. ``2 lambda / 3`` is taken as
``lambda * 2,796,203 / 2^22``, which is off by at most 8e-5 samples over
the span.

Points are stored four to a word, point ``4j + q`` in quarter ``q``. After
the last stage point ``i`` holds tap ``bitrev11(i)``, so quarter ``q`` of word
``j`` holds tap ``bitrev9(j) + 512 bitrev2(q)``. The accumulator uses the same
layout, and the evaluation reads tap ``l`` from word ``bitrev9(l mod 512)``,
quarter ``q`` with ``bitrev2(q) = l / 512``.

The DC entry is ``(H(-3) exp(-j theta3) + H(3) exp(j theta3)) / 2`` with
``theta3 = 2 pi 3 B / 4096``, its cos and sin from the FFT's quarter-wave
table at index ``3B``. It shares word 0 with the entries of ``m = 1, 2, 3``,
and needs the first of them, so word 0 is written after the entry of
``m = 3``, in the first free cycle of the write port.

Frame evaluation
----------------

The evaluation reads one tap every two cycles and splits every 40-bit add and
compare into two lanes of 20 bits.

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
5. ``d_1 = 2 lambda_f / 3 + 2N / (3S)``, the kept power, the last tap and
   ``c``, then the offset.

``c`` is the weighted mean of ``c_j`` with 16-bit weights, each ``w_j``
shifted by the amount that brings ``sum w_j`` below 2^16. The corrections
enter the products as ``c_j + 2^31`` so that every term is positive, and the
sign bit of the quotient is inverted afterwards.

Corrections
-----------

``cup_profile_corr`` registers its inputs once. It holds the loop delay in
Q16.16 (``i_loop.delay`` bits 55 to 24) and the rate state in Q8.24
(``i_tl.rate >>> 16``, saturated). A commit stores the delay as ``D(0)`` and
clears the update count. On the first
emitted sample of a symbol with ``symbol mod 4 = 0`` one of four slots takes
``D(s) - D(0)``, ``r(s)`` and ``n(s)``, all before any update of that cycle.
A slot that was never written since the datapath reset gives a correction of
zero. When the profile's transform starts, ``c_j = (D(s) - D(0)) - r(s) n(s)``
is formed, and it is stored with ``w_j`` when the profile has been
accumulated. The table holds 32 profiles.

Frame close and clearing
------------------------

Every profile carries the parity of the frame in which it was accepted. A
commit closes the frame. The evaluation starts once no profile of the closed
frame is in load, transform or power pass, so the profile in progress at the
commit is counted. A profile of the new frame may load and transform
meanwhile, but its power pass waits for the evaluation.

The fall of ``i_comb_valid`` abandons the profile in flight and clears the
count and the corrections, so the frame reports only the profiles taken
after it. An evaluation already running is finished. The datapath reset
clears the same state and every pipeline, and a pass may be accepted in the
first cycle after it. A frame without a profile or without a kept tap gives
``found = 0`` with every delay and power field zero.

Transform
---------

A pair stage ``s`` (0 to 8) pairs word ``j`` with word ``j + 256 / 2^s`` and
repeats four cycles per pair: read the first word, read the second, then
write the two words of the pair two periods back. The four butterflies of a
pair go through one butterfly pipeline, one a cycle, and are collected into
the two words. The twiddle of point ``i`` is ``W^e`` with
``e = (i mod h) 2^s`` and ``h = 1024 / 2^s``, taken from the FFT's
quarter-wave table at index ``2e``. The last pass reads a word in even cycles,
does the stages of ``h = 2`` (twiddles 1 and ``j``) and ``h = 1`` (twiddle 1)
inside it, and writes it back in the odd cycle three cycles later. Every
stage halves, and the next stage starts when the writes of the previous one
are done.

Schedule
--------

Measured in ``profile_dc`` and ``profile_corr``:

=========================================  ===========
step                                       cycles
=========================================  ===========
load, first bin to last word               3,204
transform, 9 pair stages and the last pass 10,363
power pass and accumulation                1,034
evaluation, close to ``o_result``          5,895
=========================================  ===========

A profile occupies the engine for about 14,600 cycles before the next one
can load, inside the 18,432 cycles between profile symbols. The result of a
frame leaves about 6,000 cycles after the last profile of the frame has been
accumulated.

Every stage holds at most one 16 x 16 product or one add of 33 bits, with
these exceptions: the DC fill adds two 33-bit products and a rounding
constant in one stage, the correction sums pass a 32-way table select and a
barrel shift ahead of a 31-bit add, and the shift amounts of the centroid and
the weights come from 40- and 54-bit priority encoders.

Synthesized alone at the ASAP7 slow corner with the unit constraints
(``syn/cup_unit.sdc``), the unit has 45,912 cells, 9,905 of them registers,
and an area of 13,508 um^2 beside its macros. The clock is met with 2 ps to
spare by the layout estimate, and synthesis reports about 1,030 ps to spare
in a build for speed, because it trades spare time for area. The latest
path is a product of the DC fill. We ran ``make synth`` with
``SYN_TOP=cup_profile``, ``SYN_SDC=syn/cup_unit.sdc`` and a file list of the
shared package, the RAM wrapper, the FFT's twiddle package and
``rtl/profile/cup_profile.f``. The elaboration check of ``make elab`` on the
same list finds no latch, loop, or undriven or multiply driven net.

RAM
---

============  =============  ======================
array         words x bits   bits
============  =============  ======================
bank          512 x 160      81,920
accumulator   512 x 160      81,920
============  =============  ======================

The two arrays hold 163,840 bits in ``cup_ram_sp``, against about 130 kbit in
the architecture's budget. The excess comes from the 20-bit points of the
transform and the 40-bit accumulated powers. The bank is read and written
through one port, one access a cycle, and the accumulator is read in even
cycles and written in odd ones. The weight table and the slots are flops
(2,560 and 288 bits).

Verification
------------

The testbench (``dv/profile``) drives scripts made by ``gen.py``: refresh
passes with the channel of given paths on every active bin, commits, symbol
samples, loop updates, invalidations and resets. ``check.py`` replays the
script through the reference model (``cupref.profile``) and compares every
result. It also compares the DC word of every accepted profile, which the
testbench logs from the write port of the bank. Each test starts from a random
two-state register state, with assertions on, and the testbench also builds
and runs in Verilator.

==================  ===========================================================
test                checks
==================  ===========================================================
profile_frac        one path at 3 + i/8 samples (i = 0..7), noiseless, B = 32
profile_dc          a -6 dB echo 200 samples late, B = 100, the DC words
profile_edge        an echo at ``d = 514.3`` (outside set), at ``502.6``
                    (outside clear) and at ``519.6``, whose last kept tap is
                    the span's last (520)
profile_late        a -6 dB echo 420.4 samples late at 25 dB SNR, thresholds
                    0x1000 and 0x0800
profile_empty       zero estimates, a frame without profiles and a frame of
                    passes without ``refresh``: no arrival
profile_invalid     comb invalidation between the second and third profile
profile_reset       datapath reset during a transform and a pass in the first
                    cycle after it
profile_corr        a loop that ramps at its rate state, steps by 0.75 samples
                    and changes its rate, with profile weights of 1.0, 0.16,
                    0.64 and 0.36
profile_random      three frames with random paths inside the prefix, backoffs,
                    thresholds, SNR from 10 to 25 dB, gains and a drifting loop
profile_strong      a path near full scale, so the centroid cuts its powers,
                    and a frame at 3 dB SNR
profile_close       a commit on bin 1,500 of a refresh pass: the frame closes
                    with that profile in it
==================  ===========================================================

Every result must have the model's count, found and outside flags, ``d_1``
and the offset within 1/256 sample, the last tap within 0.001 sample and the
kept power within 0.5 % of the model's at thresholds 0.5 % either side. In
``profile_frac`` ``d_1 - B`` must also be within 1/64 sample of
``truth_first_path``. Every DC word must be within 1.5 LSB.

======================================  =======================================
figure                                  measured
======================================  =======================================
bias against the truth, profile_frac    -0.00027 to +0.00007 samples
``d_1`` against the model               -0.0015 to +0.0002 samples
offset against the model                -0.0015 to +0.0002 samples
DC word against the model               0.49 LSB
kept power against the model            -0.01 % to +0.10 %, and +2.1 % in
                                        one frame of profile_frac
======================================  =======================================

The coverage flow (``make coverage``), run on these eleven tests alone, gives
98.6 % of the unit's lines and 95.2 % of its branches in Verilator. The
uncovered lines are the saturations of the rate state and of the tap value,
the default arms of the state machines, one arm of the centroid's cut and
the arms of the package's cosine lookup, for which no hit is recorded.

The largest ``d_1`` difference (``profile_dc`` and the first frame of
``profile_frac``) comes from paths that fall halfway between two taps, where
the two powers differ by less than the rounding and the path tap of the RTL
and the model differ by one. In the seventh frame of ``profile_frac`` one tap
lies within the rounding of the threshold, and the RTL keeps it where the
model does not, which the threshold band of the check allows.

``make test-profile`` runs the eleven tests in about 25 seconds. Seeds 11 to
13 of ``profile_random`` were also run once, and all pass.
