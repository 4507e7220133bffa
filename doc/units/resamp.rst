Resampler
=========

The resampler reads the TX sample grid out of the derotated slot stream. TX
sample ``m`` is due at ``T_rx(m) = E + m + delay + L``, with ``delay`` the
ephemeris prediction carried by each slot, ``E`` the resampler's copy of the
TX epoch and ``L`` its copy of the delay-loop correction (see Switches and
loop corrections). We turn this around and compute for every valid slot its
TX time

    ``u = T - E - floor(delay / 2^24) - floor(L / 2^24)``

in Q48.16 samples, that is with both delays truncated to 16 fraction bits.
The TX sample ``c = ceil(u)`` follows the slot by ``mu = c - u`` samples, and
the cubic Farrow interpolator produces it from the eight slots around the
slot. Invalid slots are not samples and are skipped. Gap slots are samples
with zero data.

Design
------

* Three split 64-bit adders (two cycles each) form ``u``. The ceiling, the
  low 16 bits of ``c`` and ``mu`` are registered next.
* A window of nine slots shifts on valid slots. The slot in position 4 is the
  base sample ``n``. The first four slots after a reset or a break (below)
  only fill the window.
* The decision stage keeps the low 16 bits of the next TX index ``m`` and its
  tag (frame, symbol, sample), and compares ``lag = m - c`` (rules below).
  The loop is a 16-bit subtract and a few compares.
* The Farrow filter forms the four branch values of every base sample and
  keeps those of the previous one, so a sample can also be taken from base
  ``n - 1``.

We treat the slot step as exactly 1.0 in ``mu``. The true step differs by
up to 73 ppm (50 ppm time base, 23 ppm delay rate), so the interpolation
point is off by at most 7.3e-5 samples. That is -73 dB of phase error at
0.39 fs.

Modules
-------

=========================  ==============================================================
module                     content
=========================  ==============================================================
``cup_resamp``             TX time of each slot, sample window, decision, emission
                           pipeline, commit time and counters
``cup_resamp_anchor_div``  serial division of a re-anchor's TX index into frame, symbol
                           and sample, with the start of the next frame
``cup_resamp_predict``     delay slope, the preamble prediction ``o_preamble_t`` and its
                           valid mark
``cup_resamp_break``       break in the slot stream from the T step of valid slots
``cup_resamp_farrow``      Farrow interpolator
``cup_resamp_add64``       64-bit add or subtract split over two stages
``cup_resamp_pkg``         TX tag type and the anchor lead
``cup_resamp_farrow_pkg``  coefficient table (generated)
=========================  ==============================================================

Decision rules
--------------

For every base slot, with ``lag = m - ceil(u)``:

======================  ===============================================================
lag                     action
======================  ===============================================================
1 or 2                  skip: no sample this slot (a bubble), counted
0                       emit ``m`` from base ``n``
-1, ``m`` not window    omit ``m`` (counted), emit ``m + 1`` from base ``n``
-1, ``m`` in window     emit ``m`` late from base ``n - 1``
-2                      if ``m`` and ``m + 1`` are outside the window, omit both and
                        emit ``m + 2`` from base ``n``. If only ``m`` is outside,
                        omit it and emit ``m + 1`` from base ``n - 1``. If ``m`` is in
                        the window, drop it with a window error and emit ``m + 1``
                        from base ``n - 1``
above 2 or below -2     re-anchor
switch slot as base     re-anchor on this slot
======================  ===============================================================

When the next base slot carries an anchor mark, a lag outside [-2, 2], and a
lag of -2 with ``m`` in the window, take no action and count nothing. The
next slot re-anchors anyway. An acquisition result reaches the loop copy a
cycle ahead of its anchor pulse, so the slot presented with the update sees
the step unmarked, and a step of one to two samples would otherwise drop a
window sample with a window error, and a larger one would re-anchor twice.

Slots marked by the ephemeris (``i_stale``, in step with ``i_eslot``) may
still carry the delay of the time line before an epoch load, and the
derotator has used their old FCW. No re-anchor may take its base from such a
slot. A decision whose window of nine slots holds a marked valid slot
therefore holds a re-anchor, whether it is a pending request, an anchor mark
or its own on a lag outside [-2, 2], and leaves it for the first decision
whose window holds no marked slot. The count of valid unmarked slots since
the last marked one decides this. Every other decision is taken as without
the mark, so emission goes on in the run, and the wait after a re-anchor
ends at ``lag <= 0`` as usual. Without a break the marked slots differ from
their time line only by the delay's change over less than half a sample,
and they are interpolated like any other.

A mark alone thus never re-anchors. A load that breaks the stream costs the
one re-anchor of its break, on the first unmarked window. A switch slot as
base re-anchors as usual, because the ephemeris never marks the slot that
takes the switch segment.

The FFT window of every symbol is ``[512 - B, 4608 - B)`` in symbol samples,
with B from ``i_frame_cfg[frame & 1].backoff``. Samples 0 to 31 of symbol 0
also count as window samples, because the new frame's backoff is committed
with its first sample, after these decisions. Under drift, a late window
sample is emitted from base ``n - 1`` until the next sample outside the window,
where one omission catches up. Over one window the lag grows by at most
0.3 samples at 73 ppm, so base ``n - 1`` always covers it.

Re-anchor
---------

A re-anchor happens on the first base slot after the datapath reset, on a
lag outside [-2, 2], on a base slot that carries an anchor mark or a
switch flag, and on the first unmarked window after marked slots held a
re-anchor. It sets
``m = ceil(u) + 64`` for that slot, counts an anchor and stops emission.
A serial division by 9 of ``m / 512`` (``cup_resamp_anchor_div``) then gives
frame, symbol and sample in 45 cycles. The lead of 64 samples covers the division (assertion
``a_lead_covers_division``). Emission restarts at the slot where
``lag <= 0`` under the rules above, and the first sample carries ``disc``.
An ``i_anchor`` pulse in cycle ``k`` marks the slot presented in cycle
``k``, or the next valid slot when that one is invalid, and the re-anchor
happens when that slot is the base. The mark rides with the slot because the
pulse follows an acquisition's loop update by a cycle. Had the request been
taken by the next decision, the base would be a slot still in flight with the
old correction, and a step of a hundred samples would leave ``lag`` far below
zero while the division runs.

Breaks in the slot stream
-------------------------

A valid slot whose T is not 0.5 to 1.5 samples after the T of the previous
valid slot follows lost samples, because the chain was stopped or T was
loaded. The window's older slots do not belong to the new stream, so the
window restarts on this slot: it and the next three slots only fill the
window, and the first base slot after them re-anchors, as after the
datapath reset. Samples already decided leave as usual, and the counters are
kept. The break is found from the low 32 bits of
the step and an equality test of the high halves, one stage apart
(``cup_resamp_break``).

Switches and loop corrections
-----------------------------

The slot that carries ``slot.sw`` is the commanded sample of a switch. It is
decided like any base slot, but it re-anchors with its own ``u``, which uses
its own delay and the epoch copy taken with it. Any partly emitted window is
dropped and the next sample carries ``disc``, as for every re-anchor. A
switch flag on an invalid slot moves to the next valid slot.

* ``i_sw_apply`` (the switch controller's apply strobe) opens a hold that
  lasts from the next cycle until a slot with ``slot.sw`` is presented. The
  apply comes while the flagged slot is still upstream, and the loops present
  their cleared state a cycle later.
* ``E`` follows ``i_tx_epoch`` while the datapath reset is asserted, on a
  switch slot and on every invalid slot outside the hold, and holds otherwise.
  The register file loads a switch's epoch some cycles before the flagged slot
  arrives, and the slots still ahead of it keep the old epoch.
* ``L`` takes ``i_loop.delay`` in a cycle with ``i_loop.update`` high outside
  the hold, and is cleared by a switch slot, so the flagged slot is the first
  without the old correction. An update in the same cycle as a switch slot
  wins. ``L`` is zero after reset. Without the hold, the cleared loop state
  would reach the old link's last slots, and a loop correction of more than
  two samples would re-anchor on one of them just before the flagged slot.
* The slot presented in cycle ``k`` uses the ``E`` and ``L`` that these rules
  give in cycle ``k``.

Outputs
-------

* ``o_txs`` carries ``frame = floor(m / 589824) mod 2^16``, symbol, sample,
  ``frame_gen = frame & 1`` and ``disc``. At most one sample per cycle.
* ``o_commit`` pulses with the first emitted sample of every frame, which
  is sample 0 of symbol 0 unless a window error dropped it, and with the
  first sample after a re-anchor. ``o_commit_gen`` is its frame_gen.
* ``o_commit_t`` is valid with ``o_commit`` and holds until the next one. It
  is the receive time of TX sample ``M`` of the committed sample's frame,
  ``M = 589824 * floor(m / 589824)``, seen from the base slot ``n`` that
  interpolates the committed sample:
  ``T(n) + M - u(n) = E + M + floor(delay / 2^24) + floor(L / 2^24)`` in
  Q48.16, with the ``E``, delay and ``L`` of that slot. For sample 0 of
  symbol 0 this is exactly the time at which the sample is interpolated
  (with the slot step taken as 1.0). A commit after a re-anchor or a window
  error extrapolates back to ``M`` with the same slot's delay.
* ``o_preamble_t = E + M + floor(delay / 2^24) + floor(L / 2^24) + X``
  in Q48.16, where ``M`` is the first TX index of the predicted frame, delay
  is that of the latest slot and ``X`` carries that delay to the frame
  start. It follows the delay with a few cycles of latency. The predicted
  frame is the one after the frame of the next sample ``m``, except after a
  re-anchor. A re-anchor predicts the first frame that starts at most 1,000
  samples (``ACQ_WINDOW_MAX``, the widest acquisition gate) before
  ``ceil(u)`` of its slot, whatever the backoff. That is the frame of its
  first sample ``m = ceil(u) + 64`` when ``m`` lies in that frame's symbol 0
  at sample 1,064 or earlier, and the next frame otherwise. The prediction
  keeps it until ``m`` reaches its symbol 1. The path of such a frame can
  arrive after the slot anywhere in the gate, and the FFT counts the part of
  its preamble window before ``m`` as zeros. The prediction becomes valid
  only after the division, when that frame may have started, and
  acquisition must still be able to take it.
* ``o_preamble_valid`` is high while ``o_preamble_t`` holds for the current
  ``E`` and the last re-anchor. It rises 51 cycles after the decision of a
  re-anchor (45 for the division and six for the prediction's adders). It
  falls in the cycle after each of these events, and a re-anchor whose
  division one of them meets does not raise it:

  * a re-anchor decision,
  * ``i_sw_apply``, and every cycle of the hold that follows it,
  * the cycle after a slot that loads a different ``E``,
  * the sixth cycle after a break slot is presented, when it reaches the
    window.

  It is low after reset. A switch or a break always leads to a re-anchor.
  At the block level ``E`` changes only on a switch slot or while the chain
  is stopped, so the prediction is valid again by the first re-anchor after
  every event above.
* ``X = (s * floor(l / 32)) >>> 7``, with the lead ``l = (M - floor(u))``
  taken modulo 2^21 (zero when bit 20 is set) and the slope ``s`` in 2^-28
  samples per slot. ``s`` is the difference of bits 47:16 of the delays of
  two valid slots 4,096 valid slots apart, shifted right by 8 and saturated
  to 16 bits (122 ppm). The first checkpoint is the first valid slot after
  the datapath reset, and ``s`` is zero until the second. A switch's delay
  step spoils one span. The loop correction is not extrapolated, and neither
  is a slope that changes over the lead.
* Counters: skips, omitted samples, anchors and window errors, cleared by
  reset.

Latency
-------

A slot presented in cycle ``k`` reaches the decision stage in cycle ``k + 7``
as slot ``n + 4``, that is the decision for base slot ``n`` is made in the
cycle ``7`` after slot ``n + 4`` arrives. The sample leaves on ``o_txs`` 15
cycles after its decision. The datapath reset removes every slot and sample
in flight and starts again with a re-anchor. The first valid slot after
the reset is accepted.

Farrow interpolator
-------------------

The output is ``y = sum over k of mu^k * v_k`` with
``v_k = sum over j of C[k][j] * x[n - 3 + j]``. We designed ``C`` by least
squares over ``mu`` in [0, 1] (41 points) and frequency in [0, 0.39] fs
(300 points) on the error ``sum_j h_j(mu) * exp(j*w*j) - exp(j*w*mu)``, and
rounded it to 16 fraction bits (script ``rtl/resamp/gen/farrow_coeffs.py``,
generated package ``cup_resamp_farrow_pkg``). Table in units of 2^-16:

=====  ======  ======  ======  =======  ======  ======  ======  ======
k      j=0     j=1     j=2     j=3      j=4     j=5     j=6     j=7
=====  ======  ======  ======  =======  ======  ======  ======  ======
0      76      -181    267     65360    -63     196     -152    68
1      -8821   23925   -62127  -740     66648   -32341  16854   -7139
2      10481   -30908  91699   -128142  62234   2769    -9871   5479
3      -1667   7012    -29643  63459    -63459  29643   -7012   1667
=====  ======  ======  ======  =======  ======  ======  ======  ======

Error of the quantized table against an ideal fractional delay for a flat
signal up to 0.39 fs:

=========================================  =========
figure                                     value
=========================================  =========
worst ``mu``, averaged over the band       -34.9 dB
averaged over ``mu`` and the band          -37.9 dB
peak, at the band edge near ``mu = 0.5``   -21.3 dB
=========================================  =========

Eight taps cannot do better. The best unconstrained 8-tap fractional delay
filter at ``mu = 0.5`` also reaches only -35.0 dB over the band, so the
cubic costs nothing at the worst point. The -34 dB budget is met with little
margin, and the error sits at the band edge, on the outermost subcarriers.
Measured on the test signal (40 tones up to 0.39 fs) the error against the
exact TX samples is -39.7 to -42.6 dB.

Formats: products are truncated to 2^-4 LSB, branch values to 2^-2 LSB
(22 bits), ``mu`` has 16 bits, and each Horner step is one 22x17 product and
one add. We split every Horner step over three stages, so that no stage
holds more than a 16x9 product or one add. The 22-bit multiplicand is cut
into a signed high part of 16 bits and an unsigned low part of 6 bits, the
high part is multiplied by the two 8-bit halves of ``mu``, and the three
partial products are joined by one add before the branch value is added.
The result is bit-exact with the full product. The Q lane runs one
stage behind the I lane and joins and adds its last step in one stage, so
each step of each lane reads ``mu`` from its own stage of the ``mu`` pipeline
and synthesis cannot merge the registers that load the two lanes. Constant offsets in the branch sums cancel the mean truncation
error. The result is rounded and saturated to 16 bits.

Tests
-----

The checker compares every sample with a behavioral model of the rules
above (``dv/resamp/model.py``): TX index, tags, ``disc``, ``o_commit``,
output cycle, counters, ``o_commit_t``, ``o_preamble_valid`` in every cycle
and ``o_preamble_t`` (at the end of the run, with the slope from the
stimulus, and to the frame in every valid cycle after a switch). Values are
compared with the floating-point Farrow sum (bound 2 LSB) and, unless their
window holds a marked slot, with the analytic signal at the exact TX times
(limit -34 dB). Runs start from a random register state.

=====================================  ==============================================================
test                                   content
=====================================  ==============================================================
``resamp_values``                      +23 ppm delay rate and +46 ppm time base, 50,000 slots
``resamp_insert_boundary``             inserts at -23 ppm, the first late sample is sample 0 of a
                                       symbol and is omitted on the boundary
``resamp_insert_late_window``          the first late sample falls 1,000 samples into a window,
                                       emitted late until the next prefix
``resamp_skip_boundary``               skips at +23 ppm, the first bubble falls between sample
                                       4,607 and sample 0
``resamp_sign_change``                 delay rate from +46 ppm to -46 ppm, skip and insert
``resamp_anchor``                      frame boundary and commit, backoff 100 then 300, anchor
                                       pulses (two in a row), a 500-sample loop step (self
                                       re-anchor), a -1.6 sample step, epoch step on an invalid
                                       slot
``resamp_reset``                       three datapath resets in traffic, 10 % invalid and 2 % gap
                                       slots, a valid slot in the first cycle after each reset
``resamp_negative_index``              the TX index is negative at the anchor and crosses the
                                       epoch, frames -1 and 0
``resamp_window_error``                five timing-loop steps of about -1.7 samples, three of them
                                       inside a window (window errors counted against the model)
``resamp_window_error_frame``          a -2 sample loop step drops sample 0 of a frame by a window
                                       error, the frame still commits its new backoff
``resamp_switch``                      four switch slots: with epoch and delay steps, with a loop
                                       update in the same cycle, on an invalid slot, with an epoch
                                       step back. Loop updates and an anchor pulse between them
``resamp_acq_small_step``              acquisition steps of -1.99, -2 and -4.51 samples, each with its
                                       anchor pulse a cycle after the update: no window error and one
                                       anchor each (the model counts the slots that waited), and the
                                       preamble prediction carried by the slope over a frame's lead
``resamp_restart``                     an enable of three slots followed by 60 lost slots (T runs
                                       on), later 2,000, 500 (with a new epoch) and one lost slots:
                                       each break restarts the window and re-anchors, and
                                       ``a_lead_covers_division`` holds
``resamp_switch_frame_start``          backoff 32, switch slots 0, 10, 40, 150 and 400 samples
                                       before a frame start of the new epoch and 5, 300, 416, 417
                                       and 1,000 samples after one: the prediction names that
                                       frame from its first valid cycle until the decision
                                       reaches symbol 1, and the frame after it from then on
``resamp_switch_frame_start_backoff``  the same at backoff 480 with frame starts 0, 10, 31, 32, 40
                                       and 400 samples after the slot and 5 and 100 samples
                                       before it
``resamp_switch_frame_reach_B``        one test each at backoff B of 32, 102, 288 and 480, switch
                                       slots 161, 195, 500, 750, 999 and 1,000 samples after a
                                       frame start (that frame is named) and 1,001, 1,064 and
                                       1,500 samples after one (the next frame is named)
``resamp_stale``                       marked slots with the old line's delay: an enable into a mark,
                                       a 0.05 tau epoch load in the run with a 5.2-sample delay step,
                                       a mark without a step of T, an anchor pulse inside a mark and
                                       a switch slot right after one. No re-anchor is based on a
                                       marked window, the mark without a step re-anchors nowhere and
                                       emits every sample, and each other mark ends in one re-anchor,
                                       on the first unmarked window or on the switch slot
``resamp_stale_run``                   marks in the run with T steps of +0.4 and -0.4 samples: the
                                       anchor count holds and emission goes on. A third with a
                                       4-sample delay step inside the mark re-anchors once, on the
                                       first unmarked window
``resamp_anchor_step``                 an acquisition step of -117.3 samples with its anchor pulse
                                       a cycle later, and a satellite switch applied 30 cycles
                                       ahead of its flagged slot, with the cleared loop update,
                                       the new epoch and three invalid slots in between and a
                                       1.3 ms delay step on the flagged slot. Both steps broke
                                       ``a_lead_covers_division`` before the anchor mark and the
                                       hold
=====================================  ==============================================================

Run them with ``make test-resamp``.
