Ephemeris predictor
===================

The ephemeris predictor (``cup_ephem``) turns the host's cubic Doppler and
delay segments into an FCW and a delay for every slot. It holds two banks,
active and pending, and switches between them on the exact slot. It sees
only the block reset, so loaded segments survive the datapath reset.

Formats
-------

A segment (``eph_seg_t``) has a start time in T units and two cubics in
``tau = (T - start) / 2^24`` samples, which has 40 fraction bits when T is
Q48.16.

==================  ==========================================================
quantity            format
==================  ==========================================================
Doppler ``c_i``     signed 64 bits, FCW units (cycles per sample x 2^48) with
                    16 extra fraction bits
delay ``d_i``       signed 64 bits, samples in Q24.40
``o_eslot.fcw``     ``round(f / 2^16)``, 48 bits, ties towards plus infinity
``o_eslot.delay``   ``d``, Q24.40
==================  ==========================================================

The segment is valid for ``T - start`` in [0, 2^32) samples. The host must
keep every Horner intermediate (for example ``3 c3 tau + 2 c2``) within
64 bits over that range; the sums wrap.

Slot path and latency
---------------------

``o_eslot`` of cycle n + 4 carries ``i_slot`` of cycle n with the FCW and
delay for its T. The latency is 4 cycles: one to register the slot and the
low halves of the time differences, one for the high halves and the bank
decision, and three in the split-carry ramp, of which the first is shared.
Slots are processed in every cycle whether ``valid`` is set or not.

Evaluation and ramp
-------------------

Every ``BLOCK`` (256) cycles a boundary slot starts an evaluation. It adds
256.0 to the boundary slot's T, selects the segment that will be active then
(the pending one if it is armed and its start is not later), computes
``tau`` and runs Horner on one pipelined 64x48 multiplier (twelve 16x16
partial products in 16x8 halves, column sums and a 16-bit carry ripple,
10 cycles). Each digit of the multiplier reads its own register copy of its
operand, and the last copy settles 3 cycles into a step. Each
polynomial needs five steps of ``h = h * tau / 2^40 + c``: three for the
value and two for the derivative ``3 c3 tau^2 + 2 c2 tau + c1``. The ten
steps take 150 cycles, well inside a block.

At the next boundary the results are loaded into two ramp accumulators
(88 bits, 24 fraction bits) if the evaluated segment is still the active one
and the boundary's T lies within a quarter sample of the evaluation point.
A result is therefore never loaded after T has jumped.
The derivative per ``tau`` unit is, read with 24 fraction bits, the slope per
sample, and every slot adds it once. The rate of the time base is handled
this way: slot T advances by the rate (about 1.0, up to 50 ppm off), while
the ramp assumes 1.0 per slot. The evaluation point is taken from the real T
of the previous boundary, so the difference accumulates only while the
ramps run on without a load, at most three blocks (see Epoch loads). It is
then at most ``768 x 2 x 50e-6`` samples of time, which is below 1e-6 Hz
and 1e-6 samples at the worst coefficients.

The Doppler ramp adds 2^15 on every load, so its bits 63:16 are the rounded
FCW without a further adder.

Banks and switching
-------------------

``i_arm`` copies ``i_seg`` into the pending bank and arms it if
``start - T >= MIN_LEAD`` samples, with T taken from ``i_slot`` of the same
cycle and the signed 64-bit difference. Otherwise the arm is rejected whole
(``o_ev_rejected``), and neither bank changes. An arm is also rejected
while the pending bank holds an armed segment, unless that segment becomes
active in the same cycle. ``i_cancel`` disarms the pending bank and wins
over an arm in the same cycle.

An armed pending segment becomes active on the first slot with
``T - start >= 0`` (``o_ev_activated``). On that slot the ramps are loaded
with ``c0`` and ``c1``, its value and slope at ``tau = 0``. Because the
boundary before the activation already evaluated the pending segment, the
values are exact again from the next boundary. The error of the switch slot
itself is at most one slope times the part of a sample by which T passed
the start.

``i_sw_apply`` with ``i_sw_load`` loads ``i_sw_seg`` into the active bank on
that exact slot and discards the pending bank. An arm in the same cycle is
rejected. The ramps restart from ``c0`` and ``c1`` as above. The switch
controller should give a switch-owned segment a start equal to the switch
time. Otherwise the values are extrapolated from ``tau = 0`` until the
second boundary after the switch, which is the first one evaluated for the
new segment.

Epoch loads
-----------

``i_load_epoch`` is the time base's load register, which holds the epoch
of the pending or last load, commanded or follow-on. The first slot of a
load carries the epoch plus eight increments, so the predictor keeps a
second result for ``epoch + 8.0``, evaluated for the segment that will be
active on that slot (the pending one if it is armed and its start is not
later). The result is current while neither the epoch nor a bank has moved
since its evaluation began.

After a move of the epoch the evaluation starts as soon as the evaluator is
free, also between boundaries. It overwrites the evaluator's outputs, so
the block result that waits for the next boundary is given up, and a
boundary that finds the epoch evaluation running starts no block
evaluation. After a bank move the next boundary evaluates the epoch instead
of ``T + 256``. Either way the epoch is never evaluated twice in a row
without a block evaluation between, and never from a boundary whose block
result was not loaded because T had jumped or the segment had changed. The
ramps then run on for at most three blocks, which the accuracy bounds
below include.

On every slot whose T lies within a quarter sample of the result's point the
ramps take the result, if its segment is the one active on that slot (also
when the pending segment activates on it) and the segment has not expired.
The result stays exact at its point after the load register has moved on, so
it is taken then too. The time base arms its follow-on load a few cycles
after a load edge, before the load's first slot arrives here. A load whose
epoch enters the load register two evaluations (about 320 cycles) before its
first slot is therefore followed from that slot, with the error of a switch
slot, unless the last evaluation was the epoch's, which adds up to a block
and one more evaluation. A late load before it blocks the evaluation
while its mark lasts. The follow-on load, armed a second ahead of its edge,
is followed from its first slot. The lead that the host must give is in the
interface specification, section "Ephemeris". A slot that reaches the point
without a load takes the same values, which are exact there. A load that
sets T back by 0.75 to 1.25 samples puts the slot before it within a quarter
sample of the point too. That slot takes the result, and the load slot takes
it again, so the output is exact from the load slot.

Once ``T - start`` reaches 2^32 samples the ramps hold their last value and
``o_ev_expired`` pulses once. Loading a new segment clears the state. A
segment whose start lies after T (only possible through a switch load) is
evaluated at ``tau = 0`` with zero slope.

Before any segment is active, ``o_active_valid`` is low and the FCW and delay
are zero. ``o_active_valid`` and ``o_pending_armed`` show the banks'
present state, not that of the slot on ``o_eslot``.

Time line mark
--------------

``o_stale`` marks the slots on ``o_eslot`` whose FCW and delay still belong
to the time line before a load. Slots come in every cycle, so a step of T
outside [0.5, 1.5) samples between consecutive slots is a load. These are
the resampler's break limits. A step that the resampler's window continues
across needs no new anchor, so it is not marked. A load
slot that takes no epoch result is marked, and so is every later slot until
the ramps are loaded with a result on the new line: a block result (its
point is checked against T), an activation on a later slot, or a switch
load. While the output is marked, no epoch evaluation starts and every
boundary evaluates the block, so the mark ends at the second boundary after
the load, or at the third if the first found the evaluator busy with an
epoch evaluation, within three blocks of the load slot. An arm or cancel
while a block evaluation is prepared stops that evaluation and adds a block.
Nothing is marked while no segment is active or after the segment has
expired, because the output does not follow T there. ``o_stale`` has the
latency of ``o_eslot``, and the chain carries it past the derotator to the
resampler.

After a step inside the limits the ramps run on. Until the next result is
loaded, the output differs from the loaded line only by the change of delay
and Doppler over the step's offset from one sample, which is below half a
sample (at most 5.3 FCW LSB and 1.2e-5 samples at the worst coefficients).
A block result whose point misses the boundary's T by a quarter sample or
more is given up as after any load, the boundary evaluates the block on the
new line, and that result is taken at the next boundary. The ramps therefore
follow the loaded line again within three blocks. A load in time takes its
epoch result on its first slot, whatever its step.

Accuracy
--------

The Horner steps truncate at 2^-40 of ``tau``, so the evaluation error stays
below a few LSBs of the coefficient units. Against exact rational
evaluation over the segment the test measured:

=====================  ======================  =========================
quantity               bound checked           worst measured
=====================  ======================  =========================
Doppler                16 FCW LSB (2.3e-5 Hz)  8.5e-6 Hz
delay                  2^-14 samples           1.2e-5 samples
=====================  ======================  =========================

The bounds include the switch slot, where the error is one slope (about
10 FCW LSB and 2.3e-5 samples at 6 kHz/s and 23 ppm).

Tests
-----

``make test-ephem`` runs ``ephem_segments``, ``ephem_epoch``, ``ephem_step``
and ``ephem_reset``. ``gen.py`` writes three
segments at the worst coefficients (+-600 kHz, +-6 kHz/s, 40 Hz/s^2,
3 Hz/s^3, 23 ppm of delay rate with second and third order terms), the
testbench drives slots with T advancing by 1.0 + 46 ppm and random gaps,
and ``check.py`` replays the host commands by T and compares every logged
unmarked slot with an exact evaluation in Python fractions. The log gives
every jump and load with the T of the slot before it. After a step from 0.5
up to 1.5 samples no slot may be marked. After any other step without a
result ready the first slot must be marked, and the mark must end once,
within 784 samples. It covers:

- an arm in the first cycle after reset that is too late (rejected)
- activation on the exact slot, with the slot before it still at zero
- spot checks across the segment at 1e8, 1e9, 2^31, 3e9 and
  2^32 - 7,000 samples, marked after each jump of T until followed
- expiry at 2^32 samples, one event and held values
- cancel, then a second activation of another segment
- a switch load that discards an armed pending segment and applies on its
  own slot
- the numbers of rejected, activated and expired events

``ephem_epoch`` drives the same segments with epoch loads as the time base
gives them. It checks every slot, without a settling time, after four
forward loads on the active segment (epoch in the load register 400 to 691
cycles ahead of the edge), one onto a pending segment whose start lies
between the two time lines, which activates on the load's first slot, and
one backwards. Loads whose epoch comes 20, 5 and 2 cycles ahead of the edge
are marked until followed. Two follow-on loads, a period after a late load
and after one in time whose follow-on epoch enters the load register two
cycles ahead of its first slot, are checked from their first slots.

``ephem_step`` commands loads 5 to 24 cycles before their edges, at
several phases of the block. Their first slots lie off the T they would have
had by +0.3, +0.45, -0.3 and -0.45 samples, which are not marked, and by
+0.55, -0.55, +0.8 and 5e6 samples, which are marked until followed. Four
more loads with offsets of +-0.45, -0.8 and -1.0 samples are commanded in
time and checked from their first slots.
