Known issues
============

Each line names a missed or unmeasured target, a failing test or a known
weakness, with its reason. A failing test listed here is also in
``dv/xfail.txt``, so that it runs in every CI pass without failing it.
Every feature of the requirements is built.

Targets
-------

* Frame timing is measured per frame by ``MET_ARRIVAL`` (``make test``,
  ``top_timing_*``). It meets 1/16 sample RMS at 20 dB and above. At low
  SNR the preamble discriminator of one frame is too noisy for it: the
  reference model gives a spread of 0.34, 0.12, 0.041 and 0.017 samples at
  10, 15, 20 and 25 dB with one path. The 12-bin pilot slope that the
  timing loop uses averages well over a frame but is biased by echoes, so
  neither estimate alone meets the target below about 18 dB.
  ``top_timing_snr10`` measures 0.35 samples RMS at 10 dB and fails, and is
  listed in ``dv/xfail.txt``. This is the
  second attempt at the figure (the first used the frame's mean 12-bin slope
  and missed by 0.3 to 1.1 samples on echoes). A slope over the comb
  entries three bins apart, averaged over the frame's data symbols, is the
  next step and is not built.
* The timing loop settles on the zero of the 12-bin discriminator, which
  lies 0.3 samples (-6 dB echo at 40 samples) to 1.1 samples (-8 dB echo at
  60 samples) before the power centroid. The window stays inside the prefix
  (``window_outside`` is 0 on every symbol of every chain test), and the
  arrival metric does not use this estimate, but the window position is not
  the centroid.
* The bias of the preamble discriminator itself depends on the echo's
  phase: up to 0.05 samples for -8 dB at 60 samples and up to 0.09 samples
  for -6 dB at 40 samples, without noise.
* A pull-in of 2.7 samples in TRACK (the acquisition bypass with a
  two-path channel, ``top_timing_pullin``) overshoots to 4.05 samples
  because the gear schedule narrows the loop while its integrator still
  carries the pull-in, and it is 0.75 samples off a frame later. The comb
  mixes timings during the pull-in, so that frame's EVM falls by about
  9 dB. After acquisition the re-anchor on the centroid leaves no such
  pull-in.
* Synthesis of the full design at the slow corner meets 2.5 ns by the
  layout estimate with 28 ps to spare (``make synth``), but the report of
  ideal-clock paths before repair shows the equalizer's LLR scaling stage
  (``scale_r10``) at -494 ps and the resampler's Farrow multiplies, fed by a
  ``mu`` register of high fan-out, at -349 ps. The equalizer's stage was not
  pipelined further, and the resampler's second attempt (a copy of ``mu``
  per part) was merged away by synthesis. Place and route will show whether
  repair closes them.
* The switch table holds 5,630 registers, most of them the entries' copies
  of the ephemeris polynomials (four entries of 512 bits), a next-switch
  copy kept for timing, and the held copy that the ephemeris predictor
  reads.
* In the FFT, resampler, derotator and channel estimator no stage holds more
  than one 16x16 product or one add of 32 bits, except the micro-rotations
  of the channel estimator's vectoring CORDIC for the pilot correlation
  magnitude. Those add 34 bits, because the 32-bit mantissa that the noise
  variance needs sets the width and each direction needs the whole previous
  sum.
* The SRAM macros hold 1.61 Mbit (channel estimator 399 kbit, FFT 522 kbit,
  LLR output 479 kbit, acquisition 211 kbit), against the plan's 0.85 Mbit.
  The figure is macro capacity, so it includes the tiling of the arrays onto
  the fixed macro sizes, and it includes the FFT's extra input RAM and the
  acquisition delay lines.
* Acquisition takes 22,700 cycles from the end of the preamble to its
  result (``acq_chain``), above the plan's figure of about 20,000, because
  the FFT holds the preamble until the next window pushes it out.

Known weaknesses
----------------

* ``RS_PREAMBLE_T`` is predicted with the delay of the latest slot, so it is
  off by the delay drift over its lead: up to 13.6 samples one frame ahead
  at 23 ppm, more after a re-anchor. Acquisition gates on it with a window
  of up to 1,000 samples, and the arrival metric no longer uses it.
* The arrival of a frame in which the resampler re-anchors after the
  preamble (the acquired frame, or a switch) mixes the two mappings. The
  set is latched before TRACK, and the checks skip it.
* At ``ACQ_PEAK_THRESHOLD`` 16.0 a periodic data symbol with the preamble
  3,800 to 4,200 samples late reaches a peak over mean of 8 to 19, so the
  reset value is 64.0. A periodic pattern that starts less than about 530
  samples ahead of the preamble can still pass the agreement test, and the
  CFO then comes from the mixture.
* When the preamble starts more than B early or 512 - B late, the FFT
  window holds part of a data symbol, and the acquisition timing error is
  0.37 samples RMS and 1.1 samples at most at 15 dB. The CFO-leakage
  correction of the centroid covers only +-1/2 subcarrier.
* In HOLDOVER the frequency loop holds its last proportional term as well,
  which can leave a few hundred hertz that the next acquisition measures
  and removes.
* The lock detectors run only in TRACK, so FREQ_LOCKED and TIMING_LOCKED
  differ only through the hold bits.
* Each loop input has a one-entry pending register. A second record within
  about 14 cycles of the first would be lost (an assertion flags it). The
  channel estimator never sends them that close.
* A switch lands on its exact sample only while T advances by less than 8
  samples per cycle. An epoch load while switches are armed applies them up
  to three cycles late.
* A CANCEL written in the cycle in which an ARM fills the same entry leaves
  the new switch armed. The APB spacing makes this unreachable.
* The model inside the switch unit testbench was written with the RTL. The
  top-level switch tests and the switch proof are independent of it.
* An EVM bin of frame F that reaches the metrics after F's interval closed
  is not counted (about 1,000 cycles of margin). Two frame closes less than
  46 cycles apart would corrupt a set (an assertion flags it).
* After an acquisition step of one to two samples, ``RS_WINDOW_ERROR_COUNT``
  can count one spurious window error.
* The Farrow interpolator's error averaged over the band reaches -34.9 dB at
  the worst fractional position, only just below the -34 dB that the EVM
  margin allows at 25 dB SNR. The measured EVM stays within 0.04 dB of the
  floating-point model (``make test``), because the worst position is rare.
* The time base accepts the load edge in holdover at any distance, and counts
  an edge that arrives while two are waiting as an outlier without
  evaluating it. Neither path is tested. The PPS-loop tests run on a
  shortened second (``PPS_PERIOD`` of 200,000 cycles); the chip's
  400,000,000-cycle second is not simulated.
* An inverse FFT block carries the tag of the last forward window.
* The FFT keeps a whole input block in an extra 128 kbit RAM so that a window
  can be dropped at any point.
* The channel estimator's CPE drifts from the model by up to 3 LSB
  (5e-5 cycles) over about ten comb updates.
* Where P/nvar is very large and the received point lies far outside the
  constellation, an LLR can be 2 LSB from the floating-point formula before
  clamping (``eq_extremes``).
* Two surviving mutants are waived (``dv/mutants/waived.txt``): both change
  a reset value that is never observed. Two more are proved equivalent.
* The switch-table proof is bounded (depth 10 at a reduced lead, depth 9 at
  the real size), and the event-FIFO proof is unbounded only at 3 codes and
  4 entries.

Coverage
--------

* Verilator 5.052 stops with an internal fault in its delayed-assignment
  pass while it builds the chain testbench ``tb_top``, so the chain tests do
  not count toward line and branch coverage. The control-plane tests
  (``ctrl_*``) build in Verilator but fail there, because their first APB
  access never completes, while the simulator passes them. So no test
  covers ``cup_rx_top.sv`` itself in the coverage run, and the coverage
  figures are those of the units. The simulator runs every chain and
  control-plane test in ``make test``.
* ``ingest_random`` fails in Verilator only: the assertion
  ``a_sample_dropped`` fires at cycle 100,008 of the random run, while the
  simulator passes the same test. The cause is not found, and the test is in
  the coverage run's known-failure list.

Sign-off steps not run
----------------------

* Place and route, the equivalence check of the routed netlist and the
  gate-level test have not been run. Only synthesis with its timing estimate
  has (``make synth``).
