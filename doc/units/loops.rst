Tracking loops
==============

``cup_loops`` closes the frequency and timing loops of the receiver. Once per
data symbol in TRACK it takes the channel estimator's common phase error and
timing discriminator, updates a third-order frequency loop and a
second-order timing loop, and presents the corrections that the derotator
adds to the ephemeris FCW and the resampler adds to the predicted delay. The
timing loop runs on its discriminator less an offset ``b``, which it sets
once per frame from the delay profile, so that it holds the channel's first
path. The unit also adds acquisition results to the loop states, shifts
gears on a schedule, and runs three lock detectors: one on the pilot SNR and
one on each loop's own error. Its ``i_rst_n`` is the datapath reset.

Loop equations
--------------

Both loops update from one discriminator record ``i_disc`` with ``valid`` set
and ``preamble`` clear, seen while ``i_mode`` is TRACK. ``e`` is
``i_disc.cpe`` (2^-16 cycles), sign-extended, and ``t`` is the timing error
of the record against the offset (section "Timing-loop offset"), in Q8.8
samples. The shifts ``K1``, ``K2`` and ``K3`` are those of the gear in use
(``FL_GEARn``, ``TL_GEARn``). All states are 64-bit two's complement and
wrap.

Frequency loop, states in units of 2^-64 cycles per sample:

=========================================  ================================
step                                       meaning
=========================================  ================================
``rate += e << (34 - K3)``                 Doppler-rate integrator
``freq += (e << (36 - K2)) + rate``        frequency integrator
``fcw = freq + (e << (37 - K1))``          output with the proportional term
=========================================  ================================

``o_corr.fcw`` is ``fcw[63:16]``, so the output is in the FCW units of the
derotator (2^-48 cycles per sample) with 16 fraction bits kept inside.

Timing loop, ``speed`` in 2^-48 samples per symbol, ``delay`` in Q24.40
samples:

===================================================  ============================
step                                                 meaning
===================================================  ============================
``speed += t << (39 - K2)``                          delay-rate integrator
``delay += (t << (32 - K1)) + (speed >>> 8)``        output, ``>>>`` rounds down
===================================================  ============================

``o_corr.delay`` is ``delay``. The shift bases make the normalized gains per
symbol (error in cycles or samples, correction in cycles or samples per
symbol):

=========  ==========================  ===========================
loop       proportional                integral, rate
=========  ==========================  ===========================
frequency  ``a = 2.25 * 2^-K1``        ``b = 1.125 * 2^-K2``,
                                       ``c = 0.28125 * 2^-K3``
timing     ``a = 2^-K1``               ``b = 2^-(K2 + 1)``
=========  ==========================  ===========================

The factor 1.125 is 4,608 / 4,096, the symbol length against the power of
two in the FCW scaling. We chose the bases so that the register defaults,
which halve ``a`` and quarter ``b`` from gear to gear, give the same loop
shape at every gear. The timing loop then has a damping of 0.71 at every
gear.

Signs follow the derotator and the resampler. A positive residual frequency
turns the CPE positive, and a positive FCW removes a positive shift. A
positive ``tau - B`` means the channel arrives late, and a larger delay reads
every TX sample later. Both loops therefore use positive gains.

Timing-loop offset
------------------

The offset ``b`` is kept in Q16.16 samples. A record's timing error is formed
in the same unit and then rounded to Q8.8:

* ``d = (i_disc.timing_wrapped << 8) - b``, where ``timing_wrapped`` is the
  discriminator ``tau - B`` wrapped into one period of 4096/12 samples
  (Q9.8), so the loop sees it for every backoff below 512,
* ``e16 = d - P`` when ``d > H``, ``d + P`` when ``d < -H``, else ``d``, with
  ``P = 22,369,621`` (4096/12 samples, rounded) and ``H = 11,184,810``,
* ``t = (e16 + 128) >>> 8``, an 18-bit value, because the wrapped error
  reaches 170.7 samples.

Each record the timing loop takes adds ``v = b + e16`` (the slope unwrapped
around ``b``) to a sum for the record's frame and counts it. The sums sit in
two slots chosen by the frame number's low bit, so the records of the next
frame accumulate while a profile result is being evaluated. A record of a
frame other than the one in its slot restarts the slot.

A profile result ``i_prof`` with ``found`` set whose frame has a slot with at
least one record starts an update of ``b``:

* ``mean = sum / count``, truncated toward zero, from a restoring divider
  that takes one quotient bit per cycle (33 cycles),
* ``x = mean - mean_path + (backoff << 16)``, with ``mean_path`` the
  profile's mean first path ``d_m``,
* ``x`` is wrapped into ``[-H, H]`` one period per cycle, and ``b = x``.

The update ends about 45 cycles after the result, and the slot is freed.
``b`` applies from the next record. A successful acquisition result loads
``b`` with bits 55:24 of ``offset``, frees both slots and ends an update in
progress. Reset, the datapath reset and ``i_sw_reset`` clear ``b``. The
profile results of frames whose records arrive after the result, such as
the last symbols of a frame, leave those records unused.

TRACK entry without acquisition
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After reset, the datapath reset or ``i_sw_reset`` the timing loop waits
until ``b`` is known. An acquisition result ends the wait at once. Without
one (``ACQ_BYPASS``) the slope's zero can lie several samples from the first
path, and a loop that steered on it with ``b = 0`` pulled the window about 9
samples towards a -6 dB echo 40 samples late, then back once the first
result set ``b``. While it waits:

* records are taken into the frame sums of ``b`` as usual (``TIMING_HOLD``
  clear),
* the timing loop's update moves neither ``speed`` nor ``delay`` and sends
  no ``o_tl`` pulse, though ``o_corr.update`` still pulses,
* the timing gear does not count and the timing detector sees no record.

The first update of ``b`` in the wait also latches the step
``mean_path - (backoff << 16)`` (Q16.16, the frame's mean first path against
B). The step waits for the next ``i_commit``, which is a frame commit: a
resampler commit whose sample lies in a newer frame than the open one
(modulo 2^16, half range). A re-anchor inside a frame also commits, but the
top does not pass it on, so a pending step is neither taken nor dropped by
it. If the mode is TRACK in the cycle of the frame commit, step jobs add
the step to ``delay`` in parts of at most one sample
(``65,536`` in Q16.16, shifted left by 24), one job after the other.
Otherwise the step is dropped, and the next result latches a new one. With
``TIMING_HOLD`` set no step is latched and the wait goes on.

The parts are needed because the resampler re-anchors on a lag beyond two
samples, and a re-anchor invalidates the comb. A part takes
about 8 cycles, so a step of 40 samples is done about 330 cycles after the
commit, ahead of the preamble's window at symbol sample 480. The result of
frame F arrives after the commit of frame F + 1, so the step lands at the
start of frame F + 2. A step job keeps ``speed``, adds no ``speed >>> 8``
and sends no ``o_tl`` pulse, so the profile's ``n`` does not count it, and
its ``u`` terms carry it.

The wait ends with the preamble record (``i_disc.preamble``) that follows
the commit, because the records of the last symbols of frame F + 1 arrive
after the commit but were measured before the step. An acquisition result
drops a pending step and ends the wait at once.

The preamble
~~~~~~~~~~~~

The comb keeps the phase reference of the last preamble, so the CPE of a
data symbol is the phase accumulated since that preamble. A preamble that
refreshes the comb takes the current phase as the new reference, and the
CPE of the next data symbol starts again near zero. We let the loop see this
reset as it is. The phase error left at the end of a frame is forgiven, the
integrators keep the frequency and rate, and no phase is carried across the
preamble. Carrying it would need the phase at the preamble, which is not
measured, and an extrapolated value would add noise every frame. The
preamble record updates nothing, so the rate integrator skips one symbol per
frame. At 6 kHz/s that is 0.07 Hz per frame, which the loop absorbs.

Loop analysis
-------------

A correction first shows in the discriminator about two symbols after the
record that produced it: the record of symbol ``n`` arrives while symbol
``n + 1`` passes the derotator, so the correction acts from symbol ``n + 2``.
We analyse the loops in z with that delay of two symbols,
``L(z) = z^-2 F(z) / (1 - z^-1)``, with ``F = a + b / (1 - z^-1) + c / (1 -
z^-1)^2`` for the frequency loop and ``c = 0`` for the timing loop.
``dv/loops/loop_analysis.py`` reads the register defaults from the register
package and the shift bases from the RTL and computes the figures below.
It fails if any gear has a pole outside the unit circle at two or three
symbols of delay, a phase margin below 45 degrees, a gain margin below 6 dB,
peaking above 3 dB, a delay margin below one symbol, or a ramp error that
does not vanish (frequency ramp for the frequency loop, delay ramp for the
timing loop).

=========  ====  ========  =========  ======  =======  =======  ======  ======  ========
loop       gear  crossing  ``B_L T``  PM      GM up    GM down  margin  peak    jitter
                 (Hz)                 (deg)   (dB)     (dB)     (sym)   (dB)    10 dB
=========  ====  ========  =========  ======  =======  =======  ======  ======  ========
frequency  0     2,007     0.0550     65.5    16.8     30.9     7.9     1.42    5.1e-4 cy
frequency  1     990       0.0244     71.5    22.9     25.0     17.4    1.46    3.6e-4 cy
frequency  2     488       0.0116     74.2    29.0     19.1     36.7    1.78    2.5e-4 cy
frequency  3     237       0.0058     75.0    35.1     13.1     76.2    2.82    1.8e-4 cy
timing     0     959       0.0264     60.1    23.8     none     15.1    2.29    0.184 sa
timing     1     477       0.0124     62.8    30.0     none     31.8    2.18    0.127 sa
timing     2     238       0.0060     64.2    36.1     none     65.1    2.14    0.088 sa
timing     3     59        0.0015     65.2    48.1     none     265.0   2.10    0.044 sa
=========  ====  ========  =========  ======  =======  =======  ======  ======  ========

* ``B_L T`` is the one-sided noise bandwidth times the symbol period.
* The frequency loop has three integrators and is conditionally stable, so
  it also tolerates only a limited gain decrease (GM down).
* The delay margin is the extra loop delay, beyond two symbols, that brings
  the phase margin to zero.
* The jitter is the output error for discriminator noise at 10 dB SNR per
  data subcarrier with the 16/9 pilot boost: ``1 / (2 pi sqrt(2 * 267 *
  SNR_p))`` cycles of CPE (0.0016) and ``4096 / (24 pi) * sqrt((1 / SNR_p +
  1 / (2 SNR_p^2)) / 265)`` samples of timing (0.80).

The frequency jitter is a few hertz, far below the residual-CFO target. The
12-bin phase-slope discriminator is noisy (0.8 samples per symbol at 10 dB),
so the reset value of the last timing gear is ``K1 = 8``, ``K2 = 16``. With
the ``K1 = 7``, ``K2 = 14`` of the earlier gears' pattern, the gear 3 jitter
would sit at 0.062 samples, right at the 1/16-sample target. The table
above is for the reset values.

Gears
-----

Each loop counts its own updates since it started in TRACK. The timing loop
counts only the updates whose ``|t|`` is at or below the ``TL_LOCK_CFG``
threshold. The count is cleared while the mode is not TRACK and by
``i_sw_reset``, so it starts again at every entry into TRACK (after SYNC,
that is after every acquisition). With ``L0``, ``L1`` and ``L2`` from
``GEAR_SCHED``, counted update ``n`` (from 0) of a loop uses

* gear 0 for ``n < L0``,
* gear 1 for ``L0 <= n < L0 + L1``,
* gear 2 for ``L0 + L1 <= n < L0 + L1 + L2``,
* gear 3 after that.

A length of zero skips its gear. A schedule written while the loop runs
applies from the next update. A loop that is held does not count, so the two
loops can be in different gears. ``FREQ_GEAR`` and ``TIMING_GEAR`` show the
gear that the next update of each loop will use.

Gear changes are bumpless. The integrators hold their states after the gain,
so a change of gear changes no correction. What remains is the dynamics of
the narrower gear, which takes over the integrator's pull-in velocity with a
smaller proportional gain. On a schedule of plain update counts a 2.7-sample
step in TRACK overshot by 1.45 samples at 20 dB in the unit's model, against
0.6 for gear 0 alone. The timing loop therefore counts only updates near its
lock point, so the schedule waits while a pull-in is large. The overshoot is
then about 1.0 samples (``loops_pullin``). At 10 dB about half the updates
count, and gear 3 is reached after about 750 updates instead of 336. A
re-scaling of the rate integrator would remove the rest, but the loop cannot
tell the pull-in velocity from the drift that the integrator has learned,
and scaling both lost the drift.

Modes and holds
---------------

The loops update only in TRACK. In DISABLED, ACQUIRE, SYNC and HOLDOVER
every state is held. On entry into HOLDOVER the frequency loop drops its last
proportional term, ``fcw = freq``, with one update pulse, because that term
belongs to the last noisy record and would bias the held frequency. The
timing loop holds its delay as it is. Its proportional term is integrated
into the delay, so it has no separate term to drop. ``FREQ_HOLD`` holds the
frequency loop and ``TIMING_HOLD`` the timing loop in TRACK as well. A record
is taken when it arrives, with the mode, hold bits and gear of that cycle.

Acquisition results
-------------------

A result with ``valid`` and ``ok`` set is added in any mode and regardless of
the hold bits:

* ``fcw += cfo << 16``, and ``freq`` takes the new ``fcw``, which folds the
  last proportional term into the integral path,
* ``delay += timing``,
* ``b`` takes ``offset``,
* ``rate`` and ``speed`` are kept.

A correction held through a blockage is therefore kept, and the result only
adds what the acquisition measured on the corrected stream. The new
corrections are presented with ``o_corr.update`` and ``o_acq_applied`` in the
same cycle. A result with ``ok`` clear is ignored.

Lock detection
--------------

Three detectors run on the data records seen in TRACK:

=================  =================================  ===========================
detector           measure                            lock side of a threshold
=================  =================================  ===========================
pilot SNR          ``pilot_power * 256`` against      at or above
                   ``threshold * nvar``
frequency loop     ``|cpe|``, 2^-16 cycles            at or below
timing loop        ``|t|``, Q8.8 samples              at or below
=================  =================================  ===========================

* The pilot-SNR detector sees every record. A record below its loss-of-lock
  threshold is not qualified. The loop detectors see only the qualified
  records of a loop that is not held, and the timing detector none while
  the loop waits for ``b``.
* A detector declares lock after its lock count of records in a row on the
  lock side of its lock threshold, and loss of lock after its loss-of-lock
  count in a row beyond its loss-of-lock threshold. A count of zero acts as
  one. Between the thresholds a lock is kept.
* A profile result with ``outside`` set is a timing loss of lock in the
  cycle after it arrives.
* ``o_lol`` is one pulse for any loss of lock. It clears all three detectors,
  so two declared together count once, and it increments
  ``LOCK_LOST_COUNT``, which saturates at 2^32 - 1 and is cleared only by
  reset.
* ``FREQ_LOCKED`` is the frequency detector's lock with ``FREQ_HOLD`` clear,
  and ``TIMING_LOCKED`` the timing detector's with ``TIMING_HOLD`` clear. Both
  read zero outside TRACK. The pilot-SNR lock is not shown.

A record waits for its SNR test before it starts its loop update, about six
cycles. One that fails the loss-of-lock threshold is dropped: it moves
neither loop, adds nothing to the frame sums and does not advance the gear
counts. During a blockage the discriminators are noise, so without this rule
the loops would integrate that noise for the ``LOL_CFG`` count of symbols
before HOLDOVER holds the result (a 26-sample walk of the delay was seen at
the top level).

With the reset values the timing detector's lock threshold of 0.5 samples
lies below the discriminator's noise at 10 dB (0.8 samples per record), so
``TIMING_LOCKED`` is rarely set there.

Updates and resets
------------------

``o_corr.update`` is a one-cycle pulse after each loop update (even one that
leaves both values equal) and after each acquisition result. Between pulses
``o_corr`` is constant, except that ``i_sw_reset`` clears it.

* ``i_sw_reset`` sets every state and ``b`` to zero, drops any pending or
  in-flight job and offset update, frees the frame sums, clears the gear
  counts, the lock state and the SNR pipeline, and presents zero corrections
  without an update pulse. The derotator and the
  resampler clear their own copies on the switch's sample, which reaches
  them several cycles later, so a pulse here would strip the correction
  from the last samples of the old link. A record or result that arrives in
  the same cycle is dropped, and no later update comes from work started
  before it.
* The datapath reset does the same, and the derotator and the resampler are
  reset with it. It also clears
  ``LOCK_LOST_COUNT``. A record or result is accepted in the first cycle
  after the reset.
* A record and a result that arrive in the same cycle are both applied, the
  loop update first. Otherwise jobs run in arrival order.

Datapath
--------

A job runs through a fixed sequence: the record or result waits in a
one-entry pending register, the gain terms are formed by shifting, and three
rows of 64-bit adds follow, each split at bit 32 over two register stages.
Only one job is in flight, because each reads the states that the previous
one wrote. The jobs are a record's update, the holdover entry, an
acquisition result and the first step, in that order of priority. The
timing error is formed in five stages of 34-bit adds and selects while the SNR test runs, and the
offset update (``cup_loops_offset``, with the shared divider ``cup_div``) runs beside
the jobs. ``o_tl.update`` pulses with ``o_corr.update`` after every timing
update, and ``o_tl.rate`` is the ``speed >>> 8`` that the update added. ``o_corr.update`` comes 9 cycles after the cycle in which the
record or result is presented, and ``o_lol`` 6 cycles after the record. The
SNR tests form each 16 x 32 threshold product as two 16 x 16 products and
one add, and compare the 48-bit halves in two stages. Records arrive about
4,600 cycles apart, so the sequence is idle nearly all the time. Assertions
check that no record or result arrives while one of its kind is still
pending.

The unit alone was synthesized at the ASAP7 slow corner with a 2.5 ns clock
and port delays of 750 ps. It has 10,590 cells, 2,849 of them registers, and
meets the clock by the layout estimate with 3 ps to spare. Synthesis trades
spare time for area here, and estimates about 650 ps to spare in a build for
speed. The latest path is the frame compare and add of the offset sums.

Modules
-------

=====================  ================================================================
module                 content
=====================  ================================================================
``cup_loops``          requests, job sequence, loop states and corrections, first step
``cup_loops_offset``   wrapped timing error of each record, frame sums and the update
                       of ``b``
``cup_loops_snr``      pilot-SNR tests against the lock and loss-of-lock thresholds
``cup_loops_lock``     lock and loss-of-lock detector, one per test
``cup_loops_gear``     gear of one loop from its update count
``cup_add``            shared wide adder split over two stages
``cup_div``            shared restoring divider of the offset update
=====================  ================================================================

Ports
-----

===================  ===  ===============  ===============================================
port                 dir  type             use
===================  ===  ===============  ===============================================
``i_clk``            in   logic            clock
``i_rst_n``          in   logic            datapath reset
``i_disc``           in   disc_t           one record per symbol from the channel estimator
``i_mode``           in   mode_e           receiver mode
``i_acq``            in   acq_result_t     acquisition result, added when ``ok``
``i_sw_reset``       in   logic            switch applied: states to zero
``i_commit``         in   logic            frame commit, for the first step
``i_cfg``            in   loop_cfg_t       gears, schedule, holds, lock settings
``i_prof``           in   prof_result_t    profile result of a closed frame
``o_corr``           out  loop_corr_t      corrections and update pulse
``o_acq_applied``    out  logic            pulse with the update that carries a result
``o_lol``            out  logic            pulse: loss of lock in TRACK
``o_status``         out  loop_status_t    lock flags, gears, corrections, ``b``, loss count
``o_tl``             out  tl_state_t       timing update pulse and the rate it used
===================  ===  ===============  ===============================================

``o_status.freq_corr`` and ``o_status.delay_corr`` equal ``o_corr.fcw`` and
``o_corr.delay``. ``o_status.timing_offset`` is ``b`` in Q24.40.

Verification
------------

The testbench (``dv/loops``) closes the loop around the unit with a
behavioural model of the discriminators. Each symbol is received with the
corrections present at its start. The phase integrates the residual
frequency (true offset minus correction, averaged over adjacent symbols),
the CPE is that phase since the last preamble, wrapped, and the timing
discriminator is the true delay minus the delay correction plus a slope
bias, the distance of the slope's zero from the first path. Both carry
Gaussian noise from the formulas above, and the record of a symbol arrives
in the next symbol's slot. A commit pulse starts every frame, and three
slots after each frame the testbench sends that frame's profile result,
with the first path at B plus the mean residual delay of its profile symbols and 0.02 samples RMS of noise. The channel has a ±30 kHz frequency error, a
Doppler ramp of ±6 kHz/s and a delay drift of ±23 ppm that the ephemeris
does not predict. The testbench also plays the mode machine (acquisition in
ACQUIRE or HOLDOVER with 100 Hz and 0.25-sample errors, SYNC until the next
preamble, HOLDOVER on ``o_lol``). Acquisition reports ``b`` as the slope bias
with 0.1 samples RMS of noise, less its own timing error.

Every correction update and ``o_tl`` pulse is compared bit for bit with a
model of the equations above, and every symbol compares the gears, the three
detectors' lock flags, ``o_lol`` count, loss count and ``TL_OFFSET`` with the
model. Runs start from a random two-state
register state and use a 64-cycle symbol slot unless stated, because the
unit has no timing of its own between records. After 1,500 updates in
TRACK the residual frequency must stay below 50 Hz RMS and the first-path
error below 0.1 samples RMS. At the end ``b`` must be within 0.3 samples of
the slope bias (one frame's estimate spreads by about 0.07 samples RMS at
10 dB).

===========================  ===================================================================
test                         checks
===========================  ===================================================================
``loops_track_pos``          +30 kHz, +6 kHz/s, +23 ppm at 10 dB, slope bias 49 samples, 26
                             frames, bounds
``loops_track_neg``          the same with all signs negative and a slope bias of -0.35
``loops_spacing``            three frames at the real symbol spacing of 4,608 cycles
``loops_gears``              schedule 3, 0, 12 with a zero-length gear, FREQ_HOLD and
                             TIMING_HOLD in TRACK (separate gears), schedule shortened while
                             running, gear 3 reached
``loops_blockage``           SNR drop to loss of lock, one ``o_lol``, corrections held over two
                             frames of HOLDOVER, reacquisition adds to the held corrections
                             (residual below 400 Hz at once), bounds after the new lock
``loops_sw_reset``           switch reset 0 to 11 cycles after a record (job in flight or done),
                             a result in the reset cycle dropped, reacquisition, bounds
``loops_dp_reset``           datapath resets of 1 to 3 cycles 0 to 9 cycles after a record, a
                             result in the first cycle after each, reacquisition, bounds
``loops_collide``            record and result in one cycle (update first) and 1 to 11 cycles
                             apart, failed results, records in every other mode, a preamble
                             record in TRACK
``loops_snr_edge``           records exactly on the pilot-SNR thresholds and on the frequency
                             lock threshold, one record past each loop's loss threshold
``loops_detectors``          each loop detector alone reaches loss of lock, one ``o_lol`` each,
                             HOLDOVER without the proportional term, records with both loops
                             held counted by no detector
``loops_outside``            a profile result with OUTSIDE set in TRACK: one ``o_lol``, timing
                             lock cleared, reacquisition, slope bias of 3 samples at 20 dB
``loops_pullin``             a 2.7-sample pull-in from TRACK entry at 20 dB without drift,
                             overshoot at most 1.25 samples
``loops_bypass``             TRACK entry without acquisition at 20 dB without drift, the first
                             path 3.2 samples off and a slope bias of 9 samples: no delay
                             move before the step, one step in four parts at the commit of
                             frame 2, error at most 0.25 samples after it and 0.5 over the
                             next three frames, no loss of lock, ``b`` on the slope bias
``loops_backoff``            as ``loops_bypass`` with a backoff of 300 samples, and of 511
                             (``loops_backoff_max``), where the saturated timing reads
                             -128 samples on every record
``loops_backoff_wrap``       as ``loops_bypass`` with a backoff of 161 samples and a slope bias
                             of 12 samples, which moves the slope delay past 170.67 samples
``loops_timing_wrap``        ``cup_chest_wrap`` of the channel estimator for every backoff from 0
                             to 511 with ``tau`` swept over one period, and the inputs at its
                             branch edges, against a real-valued wrap
``loops_held``               both loops held from reset through acquisition, SYNC and two
                             frames of TRACK at 20 dB: no ``o_lol``, no lock reported, from a
                             random start (seeds 43 and 44, ``loops_held_seed``)
``loops_analysis``           the loop analysis of the register defaults
``loops_analysis_detects``   the analysis rejects a gear that the delay makes unstable
===========================  ===================================================================

Measured at 10 dB (``make test-loops``):

======================  ==================  ====================
test                    residual frequency  timing error
======================  ==================  ====================
``loops_track_pos``     2.4 Hz RMS          0.071 samples RMS
``loops_track_neg``     2.7 Hz RMS          0.053 samples RMS
``loops_blockage``      4.3 Hz RMS          0.081 samples RMS
``loops_sw_reset``      3.9 Hz RMS          0.068 samples RMS
``loops_dp_reset``      5.9 Hz RMS          0.075 samples RMS
======================  ==================  ====================

The timing figures are first-path errors and include the tail of the
pull-in from the 23 ppm drift, which the loop learns from zero after every
acquisition. ``loops_pullin`` measured an overshoot of 1.06 samples.
``loops_bypass`` measured 0.042 samples of error right after a 3.24-sample
step and a peak of 0.093 samples over the three frames after it. The
testbench also runs in Verilator.
