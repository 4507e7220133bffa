Known issues
============

Each line names a missed or unmeasured target, a failing test or a known
weakness, with its reason. A failing test listed here is also in
``dv/xfail.txt`` (or, for a test that fails in Verilator only, in
``dv/coverage/xfail.txt``), so that it runs in every CI pass without failing
it. Every feature of the requirements is built.

Targets
-------

* Frame timing meets 1/16 sample RMS in steady tracking at 10 dB SNR, with
  one path (0.038 samples RMS over 15 frames, ``top_arrival_pool_snr10``) and
  with a -6 dB echo 40 samples late (0.050 over 15 frames,
  ``top_arrival_pool_echo40``), both in ``make test-long``. It is missed in
  the frames where the timing loop's rate state is in a transient, because
  each profile's correction takes that rate state for the drift:

  - after acquisition with a 1.5 ppm delay-rate error in the ephemeris, the
    first three frames arrive 0.48, 0.20 and 0.04 samples early
    (``top_arrival_rate_error``),
  - during a 2.7-sample pull-in from a TRACK entry without acquisition, two
    frames are off by -1.86 and 1.40 samples (``top_timing_pullin``),
  - without acquisition, b starts at 0 and the loop first pulls up to 9.5
    samples towards the echo's slope bias, so the frame's powers are smeared
    and the following values of b overshoot. The arrivals are off by up to
    3.9 samples (``top_arrival_offset_step``).

  The reference model gives the same figures, so the block follows the
  specification. This is the first attempt with the delay profile. The next
  step is to locate the first path in each profile and fit the drift over
  the frame from those positions, which does not depend on the loop's
  state.
* A pull-in of 2.7 samples in TRACK still overshoots by 0.74 samples (it was
  4.05). The loop's states are kept after the gain, so a gear change steps
  nothing, and the timing gears advance only on updates near lock, but a
  second-order loop still overshoots a step.
* ``make synth`` (480,249 cells, 116,803 registers) reports no negative
  ideal-clock endpoint, worst +58 ps, only because synthesis builds against
  a setup uncertainty of 300 ps while the reports use the constraints' 50 ps.
  Without that margin, chest FIR multiplies and one acquisition product come
  out at -5 to -23 ps in some runs, because area recovery gives back every
  spare picosecond. The wide-fanout registers that feed several 16x16
  multiplies are the next place to fix in the RTL.
* Place and route (``make pnr``) routes all fourteen units at full size with
  no DRC violation and no negative setup or hold slack at the WC and BC
  corners, but the equivalence proofs of the routed resampler and register
  file ended undecided after 13 and 20 minutes, so those two units fail
  sign-off. The other twelve routed netlists are proved equal to their RTL.
* ``top_skip_boundary_loop`` fails: its TX epoch was tuned to put a
  resampler skip on a symbol boundary with the earlier loop, and with the
  loop on the first path and the backoff at 32 its skips fall 250 to 800
  samples from a boundary. A scan of TX epochs 240 to 266 samples earlier
  found none. The open-loop cases ``top_skip_boundary`` and
  ``top_omit_boundary`` still land on a boundary and pass.
* The SRAM macros hold 1.78 Mbit against the plan's 1.0 Mbit. The figure is
  macro capacity, so it includes the tiling onto the fixed macro sizes, the
  FFT's input RAM (kept for the reason given in the FFT note) and the
  acquisition delay lines. The delay profile alone holds 163,840 bits
  against about 130 kbit planned, because its points carry 20 bits and its
  power accumulators 40.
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
* A switch lands on its exact sample only while T advances by less than 8
  samples per cycle. A datapath reset that ends inside an epoch load's
  announcement can turn an ARM's own rejection into an entry rejection one
  cycle after the load. The switch is never applied late.
* The switch unit testbench's model judges an ARM written one cycle before
  or in the cycle of an epoch load against the old T only, and keeps an
  entry that leads the loaded T by less than the minimum lead. The design
  follows the specification there. No present case reaches it.
* The specification leaves open whether a load edge in holdover counts
  towards the good edges that end holdover and clears the missing-PPS flag,
  what data PPS_OUTLIER carries for an edge dropped without evaluation,
  which rule wins for an entry exactly on the loaded T whose ARM is short of
  the loaded T, and two orderings of the mode table (a comb init in the
  cycle of the third SYNC frame start, a frame start in the cycle that
  leaves holdover). SW_APPLIED is stamped with T of the cycle after the
  switch sample, which the specification does not state.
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
  M35 and M46 are proved equivalent, as the mutant note lists.
* The switch-table proof is bounded (depth 9 at the reduced and at the real
  lead, with epoch loads), and the event-FIFO proof is unbounded only at 3
  codes and 4 entries.
* The same arithmetic is still written more than once: the wide split adders
  of the loops, the register file and the channel estimator, the
  conjugate-product accumulators of acquisition and the channel estimator,
  the acquisition's sine CORDIC stage beside the derotator's, the
  phase-slope normalizers of both, and the sequential dividers of
  acquisition, the loops and the delay profile.

Coverage
--------

* ``make coverage`` runs the unit tests, the control-plane tests and one
  chain test per feature of the top level. The other chain tests run in the
  simulator only, because a chain test costs several times its simulator
  CPU time in Verilator.
* The cover point ``c_inv_refuse`` of the FFT window (an inverse block
  refused while a forward window is in progress) is not reached. The other
  33 are.
* ``.ci/run`` takes 36 minutes on 8 cores on a clean clone, against an aim
  of 30. The test and coverage streams each take about 35 minutes, and
  tests that wait for a shared Verilator build hold a job slot meanwhile.
* Verilator 5.052 prints ``$signed`` of a positive struct field wrongly in
  ``$display`` (it shows bits of the next field). Assigned values are right,
  and the testbenches print such fields through casts.
