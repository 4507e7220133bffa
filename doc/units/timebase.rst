Time base
=========

The time base (``cup_timebase``) keeps the sample time T and steers its rate
so that T at every PPS edge is the host epoch plus a whole number of
nominal seconds (400,000,000 samples). It sees only the block reset.

Counter
-------

The accumulator X has 88 bits, 48 integer and 40 fraction, and adds the rate
word ``2^40 + rate_offset`` every cycle. ``o_t`` publishes X[87:24] as
Q48.16. X is held as three chunks of 24, 32 and 32 bits that step one cycle
apart, each adding the registered carry of the chunk below, so no adder is
wider than 32 bits and T still advances every cycle. ``o_t`` of cycle n is
X of step n - 2, which costs nothing but a fixed offset.

- After ``i_rst_n`` is released, ``o_t`` is 0 in the first cycle and
  advances by exactly 1.0 per cycle (rate offset zero) until the loop
  steers it.
- ``rate_offset`` is a signed 32-bit word in units of 2^-40 (about
  1e-12 per unit, range +-1953 ppm). It is published in the status.
- Ingest stamps a sample that is on the input port in cycle c with ``o_t``
  of cycle c.

PPS edge stamp
--------------

``i_pps`` passes through the two-flop synchronizer wrapper and a rising-edge
register. The stamp of an edge is ``o_t`` of cycle c, the cycle whose
closing clock edge first samples ``i_pps`` high. The two synchronizer cycles
are removed by taking T from a two-deep delay line, so nothing else is
subtracted. The edge quantization is therefore one cycle.

The synchronizer and the edge register leave reset high, so an edge needs a
low sample of ``i_pps`` after ``i_rst_n``. A pulse that is still high when
the reset ends is no edge.

Loop states
-----------

=========  ================================================================
state      behaviour
=========  ================================================================
FREE       no reference. The first edge becomes the reference and the next
           edge is expected one period later. No missing-edge check.
ACQ        the next edge measures the frequency. If it lies within
           ``ACQ_WINDOW`` cycles (default 50,000, 125 ppm) of the expected
           time, the rate is set from the measured interval and the state
           goes to LOCK. Otherwise it is an outlier and becomes the new
           reference. A load edge outside the window becomes the new
           reference as well, but it is accepted, not an outlier, and
           arms a follow-on load (see Epoch load).
LOCK       every edge within ``i_pps_window`` cycles of the expected time
           updates the PI loop. The expected time then advances by one
           period.
HOLD       holdover after a missing edge. The rate is frozen. The expected
           time advances by one period per edge or missing edge.
=========  ================================================================

The reference set in FREE and ACQ is the stamp of that edge (or the epoch,
below), so before the first epoch load the phase of T is free and only the
rate is disciplined.

The frequency step is ``rate_offset -= e * 2^24 / PPS_PERIOD`` for an edge
error e in Q16.16 samples, computed as a multiply by the constant
``round(2^(24 + FREQ_SHIFT) / PPS_PERIOD)`` with ``FREQ_SHIFT = 20``. The
integrator is loaded with the new rate.

PI loop
-------

For an edge error e (stamp minus expected, Q16.16, clipped to 32 bits):

- integrator (48 bits, 2^-56 units): ``I -= e * i_ki / 2^(KI_SHIFT - 16)``
- rate: ``rate_offset = I / 2^16 - e * i_kp / 2^KP_SHIFT``, saturated to
  32 bits

with ``KP_SHIFT = 24`` and ``KI_SHIFT = 30``. One sample of error per edge
corresponds to a rate change of ``2^40 / PPS_PERIOD`` units, so the gains
per edge are ``Kp = i_kp * PPS_PERIOD / 2^(KP_SHIFT + 24)`` and
``Ki = i_ki * PPS_PERIOD / 2^(KI_SHIFT + 24)``.

===========  =============  =================================================
register     reset value    meaning
===========  =============  =================================================
``kp``       43,980         Kp = 1/16 per edge
``ki``       43,980         Ki = 1/1024 per edge
``window``   64             cycles around the expected edge (160 ns)
``good``     3              good edges in a row to leave holdover
===========  =============  =================================================

With these values the loop has a damping of 1.0, a natural frequency of
1/32 rad per edge and a noise bandwidth of 0.0195 per edge, so it averages
over about 26 edges. For the first ``FAST_EDGES`` (48) loop updates after
the frequency step the loop uses Kp x 4 and Ki x 16 (damping 1.0,
1/8 rad per edge) to pull in the error left by a one-interval frequency
measurement (see Error bound). The gear is chosen in the classify step of
an edge and already serves that edge's update.

The loop arithmetic runs once per edge in a sequencer of 13 cycles: two
32-bit subtracts for the error, a classification step, a two-stage 32x16
multiplier per gain, two 24-bit halves of the integrator add, the rate and
its application. The expected time and the missing-edge deadline are added
in 32-bit halves in the same steps. The new rate is used from about 15
cycles after the edge is detected.

Missing edges and outliers
--------------------------

- An edge farther than the window from its expected time (``i_pps_window``
  in LOCK and HOLD, ``ACQ_WINDOW`` in ACQ) is an outlier, unless it is a
  load edge. An outlier is counted, pulses ``o_ev_pps_outlier`` and is
  otherwise ignored, so the expected time stays (in ACQ it becomes the
  reference).
- When T passes the expected time plus the window without an accepted
  edge, the edge is missing. It is counted and pulses ``o_ev_pps_missing``.
  In LOCK and HOLD it sets ``pps_missing`` and ``holdover``, freezes the
  rate and advances the expected time by one period. In ACQ the state goes
  back to FREE.
- ``pps_missing`` clears at the next good edge. ``holdover`` clears, and the
  loop resumes, after ``i_good_edges`` good edges in a row (0 counts as 1).
  An outlier or a missing edge restarts that count.
- An edge that arrives while the sequencer is busy waits in a one-entry
  holding register with its stamp. An edge that arrives in the cycle in
  which the waiting edge starts takes its place in the register. Any other
  edge that finds the register full is counted as an outlier without
  evaluation and never takes a pending load. Its event carries
  ``o_ev_outlier_error`` zero, while an evaluated outlier carries its
  clipped error, which is never zero.
- An edge detected in the seven cycles after a load edge (``load_age_r``)
  is dropped in the same way. Its stamp comes from cycles c + 1 to c + 7,
  before T reads the loaded epoch, so it lies on the time line that the
  load leaves.
- ``pps_count`` counts accepted edges: every edge that reaches the classify
  step and is not an outlier. All counters saturate.
- ``last_error`` is the error of the last edge evaluated in ACQ, LOCK or
  HOLD, in Q16.16 samples, clipped.
- ``locked`` is set in LOCK.

After a holdover longer than the window allows, every edge is an outlier.
An epoch load recovers, because a load edge is accepted whatever its
distance, in every state (below).

Epoch load
----------

``i_epoch_load`` captures ``i_epoch`` and arms a load. The load is applied
at the next edge detected in ACQ, LOCK or HOLD (in FREE it waits, so that
the frequency step that follows does not move the loaded phase). The load
sets the counter so that the load edge's cycle c reads exactly the epoch:
``o_t`` of cycle c + j is ``epoch + floor(j * (2^40 + rate_offset) / 2^24)``
for j >= 8, and cycles c + 1 to c + 7 still show the old time line.
``o_ev_epoch_loaded`` pulses in cycle c + 6. The expected time becomes the
epoch plus one period, and the load edge starts no loop update. A load
that moves T backwards breaks the monotonic slot times that ingest checks,
so the host loads the epoch while the chain is disabled, or moves it
forward.

The load edge is accepted wherever it falls. It counts in ``pps_count``,
clears ``pps_missing`` and counts as a good edge towards leaving holdover.
In ACQ, a load edge inside ``ACQ_WINDOW`` also sets the rate from the
measured interval and moves the state to LOCK, and one outside it leaves
the state in ACQ with the loaded epoch as the reference.

Such a load edge outside the window arms a follow-on load. In the
``STEP_MUL_B`` step that writes the expected time, the epoch register takes
the same value, the epoch plus one period, and the load is pending again.
The frequency edge that follows takes it like any load, so T reads the
epoch plus one period at that edge, and the frequency step and the
reference use that value. Without it, the frequency edge would become the
reference by its own stamp, and T would keep the drift of that second (the
clock error times ``PPS_PERIOD``, up to ``ACQ_WINDOW`` samples) as an
offset that the loop cannot remove. The follow-on load goes through the
same path as a commanded one, with the preview and ``o_ev_epoch_loaded``.
An edge that misses the window again arms the next one.

A command on ``i_epoch_load`` passes through two registers
(``command_pipe_r``), in step with the synchronizer of ``i_pps``. A pulse
sampled by the same clock edge as the first high sample of ``i_pps`` (in
cycle c) therefore comes after that edge, and one in cycle c - 1 is taken by
it. The register file adds one cycle, so a ``TB_CMD`` write that completes
in cycle c - 1 is already after the edge.

A load is in flight from cycle c + 2, in which the edge is detected and
takes it, until cycle c + 5, in which the counter takes the epoch register.
The register is frozen in those cycles, because the held edge's base, the
preview and the counter all read it. A delayed command that meets the
flight (a pulse in cycles c to c + 3) sets ``load_deferred_r`` and is taken
in the first cycle after the flight. The load in flight completes
unchanged, with its own ``o_ev_epoch_loaded``, and the deferred one waits
for the next edge that can take a load. A second command replaces the
value, as one before an edge does.

Both the delayed and the deferred take read ``i_epoch`` late, so the port
assumes that ``i_epoch`` holds its value from a command until the next one.
The register file does this (``o_tb_epoch`` is its load register, and two
LOAD_EPOCH commands with different values are at least four cycles apart).
``a_epoch_held_for_command`` and ``a_epoch_held_while_deferred`` check the
assumption, and ``a_command_taken`` checks the take.

A commanded load wins. The follow-on load is not armed when a load is
pending, commanded in that cycle or still in ``command_pipe_r``, deferred
or in flight, or when the edge waiting in the holding register has taken
one. A command that comes later replaces it (``follow_pending_r`` clears).
A missing edge in ACQ drops it, because the state returns to FREE and the
next edges are no longer one period from the loaded one.

The first edge detected after ``STEP_MUL_B`` that is not dropped takes the
follow-on load, also one that then waits. For a load edge evaluated as it
is detected, in cycle c + 2, that step is cycle c + 7, and the edges
detected up to cycle c + 9 are dropped as edges of the old time line. Only
behind a load edge that itself waited can an edge without a load wait at
``STEP_MUL_B``. It is stamped on the loaded time line, is judged first as
an ordinary edge and does not cancel the follow-on load, which the next
edge takes.

The switch table must know the new T before it arrives, so the time base
forms the value of cycle c + 8 ahead of time, from the epoch and the same
rate word, in two 32-bit steps. ``o_load_t`` holds it and ``o_load_ahead``
is high in cycles c + 5 to c + 7. The rate word does not change while a
load is in flight (``a_preview_rate_stable``), and ``a_preview_exact``
checks that ``o_t`` of cycle c + 8 equals ``o_load_t``.

``o_load_epoch`` is the load register itself, the epoch of the pending or
last load, commanded or follow-on. The ephemeris predictors read it to
evaluate a load's first slot before its edge.

Error bound
-----------

We follow the loop from edge to edge in samples. With ``x_k`` the error of
T at the true instant of edge k, ``w_k`` what jitter and stamp
quantization add to its stamp, and ``u`` the integrator as a drift per
edge, an update is:

.. code-block:: text

   e_k     = x_k + w_k
   u       = u - Ki * e_k
   x_(k+1) = x_k + u - Kp * e_k

The 15 cycles from an edge to its new rate are left out. The jitter is
+-1.2 cycles and the stamp quantization is one cycle wide. The loop takes
out the mean of ``w_k``, so around that mean ``w_k`` lies within +-1.7.

The frequency step takes the rate from one interval, which leaves a drift
of ``w_0 - w_1`` per edge. The load on the frequency edge leaves
``x_1 = -w_1``. Every later error is linear in the ``w_k``. The worst
first rate has its two edges at opposite limits (``w_0 = 1.7``,
``w_1 = -1.7``), a drift of 3.4 samples per edge, and the equations give
the largest error that it leaves from the 100th edge on:

============  =================================================
fast updates  largest error from the first rate, edge 100 on
============  =================================================
16            7.6 samples
32            2.5 samples
48            0.75 samples
============  =================================================

With 16 fast updates the pull-in alone breaks the bound, so
``FAST_EDGES`` is 48. A longer fast gear gains little, because more of
its own noise is then left at the 100th edge.

The jitter of the later edges adds its own ``w_k`` (up to 1.7) and what
the loop passes on from earlier edges. For independent, uniform jitter
that part is at most 0.28 samples RMS at and after the 100th edge. The
bound of 5 samples thus holds with 0.75 + 1.7 + 4 x 0.28 = 3.6 samples.
A jitter sequence that follows the loop's own impulse response over
100 edges could reach 5.8 samples (1.7 times the sum of the absolute
coefficients), which we do not take as a design case. The same budget
holds at the chip's second, because the gains per edge are the same.

Tests
-----

The testbench ``tb_timebase`` counts time in block cycles. A clock error of
``ppm`` makes the true second ``PPS_PERIOD * (1 + ppm * 1e-6)`` cycles, and
each PPS pulse is placed at its true instant plus uniform jitter of
+-1.2 cycles (3 ns). The behavioural model is the ideal time line: the
target of true second k is ``epoch + (k - k_load) * PPS_PERIOD``. The
testbench runs the block with ``PPS_PERIOD = 200,000`` and the gains scaled
to give the same Kp and Ki per edge as the reset values above.

The T error bound is 5 samples at every edge from the 100th edge after the
frequency step (see Error bound). During holdover the bound grows by one
sample per missing edge, which covers a rate error of 5 ppm at the scaled
period (it is 2.5 ppb at 400,000,000). The rate must be within 2 ppm of
``1 / (1 + ppm) - 1`` at the scaled period.

========================  ====================================================
test                      what it checks
========================  ====================================================
timebase_lock_fast        +49.8 ppm: epoch load at the frequency edge with
                          the exact T after the load, 160 edges, T error
                          bound, rate, counts, states
timebase_lock_slow        the same at -49.9 ppm
timebase_lock_random      the same at a clock error drawn from +-50 ppm
timebase_holdover         -31.25 ppm: four missing edges (flags, counts,
                          events, T drift at the missing instants), return
                          after three good edges, a glitch pulse in
                          mid-second (outlier), an edge 300 cycles late
                          (outlier and missing), a second epoch load while
                          locked
timebase_reset            block reset in mid-run: T is 0 in the first cycle
                          and steps by 1.0, status cleared, a host load in
                          that first cycle is kept and applied at the second
                          edge, relock within the bound
timebase_busy_edges       +17.3 ppm: edges a few cycles apart while locked
                          (one evaluated, one held with its own stamp, one
                          outlier), and an outlier just before a good edge
timebase_holdover_load    -22.7 ppm: holdover with the PPS phase moved 300,
                          -20,000, 90,000 and -60,000 cycles, an outlier
                          without a load, then a load edge that is accepted,
                          keeps the held rate and ends the holdover after
                          good edges
timebase_acq_load         +8.6 ppm: a load edge in ACQ 5,000 cycles from the
                          expected edge, far outside ``ACQ_WINDOW`` (40 in
                          the testbench), accepted and not an outlier, then
                          lock within the bound
timebase_acq_load_far     the same at +40 ppm, where the drift of the second
                          after the load (8 samples) is larger than the bound
timebase_holdover_good    a load edge in holdover clears the missing flag and
                          counts as the first good edge, on time and far off,
                          with 3, 1 and 0 good edges required
timebase_lock_pullin      -14.2 ppm with the reference edge 1.2 cycles late
                          and the frequency edge 1.2 cycles early
timebase_load_in_flight   -37.5 ppm: a command 0 to 9, 12, 16 and 20 cycles
                          after each load edge, in lock and at a load edge
                          far outside the window in ACQ, kept for the next
                          edge, which loads it exactly
timebase_pps_at_reset     +21.3 ppm: ``i_rst_n`` released 20 and 150 cycles
                          into a PPS pulse, no edge until the next rise,
                          which sets the reference, then lock on the load
                          edge, T error bound and rate
timebase_follow_close     +8.6 ppm: an edge 2 to 8 cycles after a load edge
                          that takes a follow-on load in ACQ, dropped up to
                          7 cycles and taking the next follow-on load at 8,
                          no lock on a close edge after it, and lock with
                          the exact T one second later
timebase_follow_held      +8.6 ppm: a load edge that waits and an edge that
                          waits behind it, without a load (the next edge
                          takes the follow-on load) and with a second
                          command (which wins)
========================  ====================================================

The largest T error over the checked edges, as the tests print it
(``make test-timebase``):

========================  ===========  ===============  =============
test                      clock error  checked edges    worst error
========================  ===========  ===============  =============
timebase_lock_fast        +49.8 ppm    61               1.61 samples
timebase_lock_slow        -49.9 ppm    61               1.91 samples
timebase_lock_random      +41.8 ppm    61               1.68 samples
timebase_lock_pullin      -14.2 ppm    61               1.95 samples
timebase_acq_load         +8.6 ppm     29               1.64 samples
timebase_acq_load_far     +40.0 ppm    29               1.69 samples
timebase_pps_at_reset     +21.3 ppm    21               1.65 samples
========================  ===========  ===============  =============

Every test starts the block from a random register state and runs with
the assertions on. ``make test-timebase`` runs them all, in under 20 s each.
At the block's ports, ``ctrl_pps_burst`` checks edges that wait, take a
waiting edge's place or are dropped, with their event data and counts, and
``ctrl_holdover_load`` checks a load edge in holdover on a shortened second.
