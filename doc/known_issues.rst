Known issues
============

Each line names a missing feature, a missed target, a failing test or a
known weakness, with its reason. Tests listed here are also in
``dv/xfail.txt``, so that they run in every CI pass without failing it.

Features not built yet
----------------------

* Acquisition (``cup_acq``): autocorrelation, CIR peak search, false-alarm
  tests. Until it exists the receiver runs with acquisition bypassed, on the
  predicted timing.
* Tracking loops (``cup_loops``): the frequency-loop input of the derotator
  and the timing-loop input of the resampler are tied to zero.
* Switch table, late rejection and atomic application (``cup_switch``): only
  the mode machine exists. The ephemeris predictor's switch-load input is tied
  to zero at the top level.
* Event FIFO, per-frame metrics and interrupt sources beyond the sticky error
  bits.

Targets not measured yet
------------------------

* Residual CFO, frame timing and beam-switch targets need the loops,
  acquisition and the switch table.

Sign-off steps not run yet
--------------------------

* Coverage, formal proofs, place and route with equivalence checks, and the
  gate-level test are not set up.
