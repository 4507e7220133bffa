Known issues
============

Each line names a missing feature, a missed or unmeasured target, a failing
test or a known weakness, with its reason. A failing test listed here is
also in ``dv/xfail.txt``, so that it runs in every CI pass without failing
it. No test fails today.

Features not built yet
----------------------

* Acquisition (``cup_acq``): autocorrelation, CIR peak search and
  false-alarm tests. The receiver runs with acquisition bypassed, on the
  timing predicted by the ephemeris. Without the bypass the mode waits in
  ACQUIRE until the chain is disabled.
* Tracking loops (``cup_loops``): the frequency-loop input of the derotator
  and the timing-loop input of the resampler are tied to zero at the top
  level, so the receiver follows the ephemeris prediction only. A residual
  frequency error is absorbed by the CPE removal, and a small timing error by
  the channel estimate (``top_eph_error``).
* Switch table, late rejection and atomic application: only the mode machine
  of ``cup_switch`` exists. The ephemeris predictor's switch-load port is
  built and tested at unit level and tied to zero at the top level.
* Event FIFO, per-frame metrics and the interrupt sources beyond the sticky
  error and event bits. Their registers are in the interface specification
  and read zero.

Targets not measured yet
------------------------

* Residual CFO, frame timing (1/16 sample RMS) and beam switches: they need
  the loops, acquisition and the switch table.
* The 100 ms blockage with reacquisition needs acquisition. ``top_blockage``
  in ``make test-long`` covers a shorter blockage without reacquisition.

Known weaknesses
----------------

* The Farrow interpolator's error averaged over the band reaches -34.9 dB at
  the worst fractional position, only just below the -34 dB that the EVM
  margin allows at 25 dB SNR. The measured EVM stays within 0.04 dB of the
  floating-point model (``make test``), because the worst position is rare.
* A frame whose first TX-grid sample is lost to a resampler window error
  gets no commit pulse, so its per-frame table entry keeps the values of two
  frames earlier. ``resamp_window_error`` produces window errors inside
  symbols, but none on a frame's first sample.
* The time base accepts the load edge in holdover at any distance, and counts
  an edge that arrives while two are waiting as an outlier without
  evaluating it. Neither path is tested. The PPS-loop tests run on a
  shortened second (``PPS_PERIOD`` of 200,000 cycles); the chip's
  400,000,000-cycle second is not simulated.
* A switch-loaded ephemeris segment whose start differs from the switch time
  is extrapolated from its start values until the second evaluation block
  after the switch. The switch controller, once built, must give such
  segments the switch time as start.
* The ephemeris predictor has no test of a reset in mid-traffic.
* An inverse FFT block carries the tag of the last forward window.
* The FFT keeps a whole input block in an extra 128 kbit RAM so that a window
  can be dropped at any point, which brings the SRAM total to about
  0.88 Mbit against the plan's 0.85 Mbit.
* Several arithmetic stages (FFT twiddle rounding, resampler Horner products,
  channel-estimator pilot sums) use adders or multipliers wider than the
  one-32-bit-add-per-stage guide. Synthesis at the slow corner still meets
  2.5 ns (``make synth``) with 12 ps of estimated margin, because synthesis
  trades spare time for area. By its own guess a build for speed would have
  about 740 ps to spare.
* The channel estimator's CPE drifts from the model by up to 3 LSB
  (5e-5 cycles) over about ten comb updates.
* Where P/nvar is very large and the received point lies far outside the
  constellation, an LLR can be 2 LSB from the floating-point formula before
  clamping (``eq_extremes``).
* Top-level runs with PPS steering log no per-slot T, so the reference model
  assumes the nominal time base and the chain is not compared against the
  model under PPS steering.
* The cover point of an inverse FFT block refused while the FFT flushes is
  never reached, and the time base's branch coverage is 89.6 % (an edge
  arriving while another is processed, a missing edge during acquisition,
  rate saturation). The whole RTL is at 98.0 % of branches
  (``make coverage``).
* Two surviving mutants are waived (``dv/mutants/waived.txt``): both change
  a reset value that is never observed.

Sign-off steps not run
----------------------

* Place and route, the equivalence check of the routed netlist and the
  gate-level test have not been run. Only synthesis with its timing estimate
  has (``make synth``).
