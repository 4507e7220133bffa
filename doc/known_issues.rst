Known issues
============

Each line names a missed or unmeasured target, a failing test or a known
weakness, with its reason. A failing test listed here is also in
``dv/xfail.txt`` (or, for a test that fails in Verilator only, in
``dv/coverage/xfail.txt``), so that it runs in every CI pass without failing
it. Every feature of the requirements is built.

Targets
-------

* Frame timing meets 1/16 sample RMS at 10 dB SNR in steady tracking, with
  one path (0.0041 samples RMS over 15 frames, ``top_arrival_pool_snr10``)
  and with a -6 dB echo 40 samples late (0.0066 over 15 frames,
  ``top_arrival_pool_echo40``), both in ``make test-long``, and in the
  frames after acquisition with a 1.5 ppm delay-rate error
  (``top_arrival_rate_error``, 0.036 RMS). It is missed in two cases that
  enter TRACK without acquisition, so that the loop pulls the window by
  several samples inside one frame:

  - ``top_timing_pullin`` (a 2.7-sample pull-in) arrives -0.206, -0.058 and
    -0.021 samples off in frames 0 to 2 (0.124 samples RMS). In frame 0 the
    early group's profiles spread over 3.6 samples, and the centroid of
    their summed powers lies 0.19 samples from their mean position. In
    frames 1 and 2 each profile is taken on an estimate that holds the
    pilots of symbols s - 3 to s, while its loop terms are taken at symbol
    s. The reference model gives -0.160, -0.062 and -0.021. In frame 0 the
    block lies 0.046 samples from the model, because the two loops pull in
    along slightly different paths (up to 0.09 samples apart). This is not
    shown to be the only cause.
  - ``top_arrival_offset_step`` (b starts at 0 and the loop first pulls
    about 9 samples towards an echo's slope bias) arrives -1.74 and -4.34
    samples off in frames 0 and 1, and within 0.07 after that. The model
    declares a frequency loss of lock in frame 0 and reacquires, so it
    cannot be compared there.

  This is the second design of the arrival measurement (the line through
  the early and late profile groups). In the model, taking each profile's
  loop terms as the mean over symbols s - 3 to s brings frames 1 and 2 of
  the pull-in to +0.003 and -0.002 but makes frame 0 worse (-0.29), so it
  was not adopted.
* ``loops_pullin`` measures an overshoot of 1.06 samples after a 2.7-sample
  pull-in in TRACK (the unit note's bound is 1.25). The loop's states are
  kept after the gain, so a gear change steps nothing, and the timing gears
  advance only on updates near lock, but a second-order loop still
  overshoots a step.
* The ideal-clock report of ``make synth`` is clean (513,159 cells, worst
  slack +104.8 ps) only because synthesis builds against 300 ps of setup
  uncertainty while the report uses the constraints' 50 ps. Built at 50 ps
  (``make synth SYN_BUILD_UNCERTAINTY=50``), area recovery slows every path
  until the layout estimate just meets (14 ps to spare), and the
  ideal-clock report, which times high fan-out nets without buffers, shows
  799 negative endpoints, worst -257 ps, total -65.3 ns. Two rounds of RTL
  changes (16x16 products taken as 16x8 halves over two stages, operand
  copies per group of multipliers, split adds) did not close it, and which
  endpoints fail moves with unrelated edits (the 343 load paths of the
  ephemeris pending bank failed with unchanged logic). Builds at 150 ps of
  margin (worst -109 ps) and with a fan-out limit of 16 (worst -278 ps) did
  not close it either. The routed units meet 400 MHz at both corners
  (``make pnr``).
* The register file routes with 16 ps of setup slack at the WC corner
  (``make pnr``), the least of the fourteen units. Every unit routes with no
  DRC violation, meets setup and hold at both corners and is proved equal
  to its RTL.
* The SRAM macros hold 1.86 Mbit against the plan's 1.0 Mbit (``make
  synth-units``). The figure is
  macro capacity, so it includes the tiling onto the fixed macro sizes, the
  FFT's input RAM (kept for the reason given in the FFT note) and the
  acquisition delay lines. The delay profile alone holds 245,760 bits
  against about 130 kbit planned, because its points carry 20 bits, its
  power accumulators 40, and the early and late groups have one
  accumulator each.
* Acquisition takes 22,700 to 24,600 cycles from the end of the preamble to
  its result (``acq_chain``), above the plan's figure of about 20,000,
  because the FFT holds the preamble until the next window pushes it out
  and the first-path scan of the CIR adds up to 2,060 cycles.

Known weaknesses
----------------

* The arrival of a frame outside TRACK, or one whose profiles were all
  cleared by an invalidation, is not reported (ARRIVAL_VALID is 0). The
  acquired frame therefore never has an arrival.
* At ``ACQ_PEAK_THRESHOLD`` 16.0 a periodic data symbol with the preamble
  3,800 to 4,200 samples late reaches a peak over mean of 8 to 19, so the
  reset value is 64.0. A periodic pattern that starts less than about 530
  samples ahead of the preamble can still pass the agreement test, and the
  CFO then comes from the mixture.
* The CFO-leakage correction of the preamble's slope covers only +-1/2
  subcarrier. The three-point fraction of the acquisition's first path,
  taken on band-limited powers, is up to 0.18 samples from the truth on a
  single path, the model alike. The timing loop removes it.
* Each loop input has a one-entry pending register. A second record within
  about 14 cycles of the first would be lost (an assertion flags it). The
  channel estimator never sends them that close.
* At the switch unit's own port, an ARM pulse in the first cycle after a
  datapath reset that ends one cycle before or in the cycle of an epoch
  load is taken as a fresh entry and rejected one or two cycles after the
  load, where the interface specification rejects the ARM itself. It never
  applies. The register file never issues a command in that cycle, so the
  block's ports cannot reach it (``switch_load_reset_first`` fails and is
  kept, ``switch_load_reset`` passes at the register file's spacing).
* ``timebase_lock_pullin`` fails. With the reference edge 1.2 cycles late
  and the frequency edge 1.2 cycles early, the rate taken from one interval
  is 2.4 samples per edge off, and the loop with its 16 fast updates leaves
  a T error of 6.5 samples (6.8 in Verilator) at the 100th edge, against
  the time-base note's bound of 5. A noiseless model of the note's loop
  leaves 5.0, so the bound or the fast gear needs a second look. The test
  runs on the shortened second of 200,000 cycles, where this rate error is
  12 ppm, and 2,000 times smaller at the chip's second.
* An EVM bin of frame F that reaches the metrics after F's interval closed
  is not counted (about 1,000 cycles of margin). Two frame closes less than
  46 cycles apart would corrupt a set (an assertion flags it).
* The Farrow interpolator's error averaged over the band reaches -34.9 dB at
  the worst fractional position, only just below the -34 dB that the EVM
  margin allows at 25 dB SNR. The measured EVM stays within 0.04 dB of the
  floating-point model, because the worst position is rare.
* The PPS-loop tests run on a shortened second (``PPS_PERIOD`` of 200,000
  cycles). The chip's 400,000,000-cycle second is not simulated.
* An inverse FFT block carries the tag of the last forward window.
* The channel estimator's CPE drifts from the model by up to 3 LSB
  (5e-5 cycles) over about ten comb updates.
* Where P/nvar is very large and the received point lies far outside the
  constellation, an LLR can be 2 LSB from the floating-point formula before
  clamping (``eq_extremes``).
* The default Wiener set 0 serves a delay spread of up to 48 samples after
  the first path. It hides echoes more than about 250 samples late from the
  profile, so channels with long echoes need set 1.
* Two surviving mutants are waived (``dv/mutants/waived.txt``). M02 changes
  a reset value that is never observed. M49 changes the equalizer's region
  compare only on an exact region boundary, where both regions' lines give
  the same LLR (all 112 boundary cases of the line table agree), but its
  equivalence proof does not finish because of the multipliers. M01, M31,
  M35, M46 and M59 are proved equivalent, as the mutant note lists.
* The switch-table proof is bounded (depth 9 at the reduced and at the real
  lead, with epoch loads), and the event-FIFO proof is unbounded only at 3
  codes and 4 entries.
* The shared arithmetic of ``rtl/common`` serves every user of the split
  adder, the split accumulator, the conjugate-product slope sum, the
  phase-slope normalizer, the sine and cosine CORDIC and the integer
  divider. Four look-alikes stay apart, as the shared-arithmetic note
  explains: the acquisition's fraction divider (8 cycles, where the shared
  divider would take 27), the register file's multi-lane divider, the
  resampler's 64-bit adder (its routed netlist is proved equal as it
  stands) and the channel estimator's normalizer, which follows another
  rule.
* The 16x16 product taken as two 16x8 halves and joined in the next stage,
  which the timing work added, is written with its own functions in each
  user (the acquisition's autocorrelator, the Wiener FIR, the equalizer,
  the FFT twiddles, the ephemeris multiplier and the delay profile). It is
  the next candidate for a shared module in ``rtl/common``.

Coverage
--------

* ``make coverage`` runs the unit tests, the control-plane tests and one
  chain test per feature of the top level. The other chain tests run in the
  simulator only, because a chain test costs several times its simulator
  CPU time in Verilator.
* An inverse FFT block refused by a busy ring cannot occur from the ports
  (``fft_flush_edge`` and the coverage note give the reason), so its cover
  point was replaced by an assertion and the refusal path is a guard that no
  test reaches.
* ``.ci/run`` takes 32.5 minutes (1,948 s) on 8 cores on a clean clone,
  against an aim of 30. The longest single job is the coverage run of
  ``top_pps_outlier``, 125 PPS edges of 200,000 cycles (25 million cycles)
  of the whole block in Verilator, about 25 CPU minutes, which starts first
  but bounds the run from below.
* Verilator 5.052 prints ``$signed`` of a positive struct field wrongly in
  ``$display`` (it shows bits of the next field). Assigned values are right,
  and the testbenches print such fields through casts.
