Verification
============

We verify Cupola-OFDMRX at three levels. Every unit has its own
self-checking testbench against an independent model written from the unit
note and the specification. The top-level testbench drives the block through
its ports with a satellite channel and compares its output with the
NumPy/SciPy reference receiver. Formal proofs, line and branch coverage and
mutants check the tests themselves. Expected values never come from the
RTL.

Unit tests
----------

===========  =========================================================  ==============
unit         what the tests check                                       independent
                                                                        model
===========  =========================================================  ==============
time base    lock from +-50 ppm with PPS jitter, T error at each edge,  behavioral
             missing and outlier edges, holdover, epoch load, reset,    model in the
             PPS high through the reset, edges waiting behind a         testbench
             follow-on load
ingest       every slot, gaps, drops, full-scale count, saturation,     testbench
             reset in traffic                                           model
ephemeris    exact polynomial evaluation over a whole segment, arm,     Python
             late rejection, activation on the exact slot, switch       fractions
             load, epoch loads in time, late and follow-on, late loads
             with steps inside and outside the break limits, the mark
             until a late load is followed
derotator    gain, spurs, every sample against a floating-point NCO,    NumPy
             phase load, gap and invalid slots, reset, a two-cycle
             reset with the delay line's flags
resampler    values against a floating-point Farrow and the analytic    NumPy model
             signal, skip and insert on symbol boundaries, +-23 ppm,    from the note
             sign change, anchors, negative TX index, reset, window
             refill after a stream break, prediction valid flag,
             predicted frame after a switch up to 1,000 samples back,
             re-anchors held by marked slots, emission through a mark
FFT          random, OFDM, tones, impulses, zero blocks, forward and    ``numpy.fft``
             inverse, aborted windows, exponent rule edge, reset,
             discontinuity flag only after a re-anchor, head starts
             with a zero head after a re-anchor
channel      flat, two-path and random channels, first data symbol      NumPy model
estimator    after a preamble, comb invalidation, mode, inverse         from the
             stream, coefficient writes, budget, timing, preamble       specification
             ramp, wrapped timing discriminator, older anchor's jobs
             dropped, partial preambles kept off the comb
equalizer    all modulations, LLRs against brute-force max-log,         NumPy
             saturation, modulation change, reset
LLR output   short and long stalls, backlog, datapath reset in mid      reference
             packet, block reset, short symbols, QPSK partial beats     packer in the
                                                                        testbench
registers    every register's reset value and access, PSLVERR, PSTRB,   register model
             commit cycle, sticky bits, snapshots, resets, C header,    read from the
             configuration banks, event FIFO bursts and overflow,       interface
             metrics and their read bank, every interrupt source, the   specification
             epoch load register held through ``TB_EPOCH`` writes
acquisition  CFO to +-30 kHz, delays to +-1,000 samples, window,        NumPy model
             echo against the first path, periodic decoys, noise,       from the
             abort and reset, and runs with the real FFT and channel    specification
             estimator, one at 0.35 to 0.97 subcarrier of CFO, aliases
             at fractional CFO, bin-shift taps, stale predictions,
             first predictions after the preamble start
loops        closed loop at +-30 kHz, +-6 kHz/s and +-23 ppm, gears,    loop equations
             hold bits, lock and loss of lock, blockage, switch and     in the
             datapath reset, colliding requests, SNR on each            testbench,
             threshold, stability margins of every gear, backoffs       z-domain
             up to 511 on the wrapped discriminator                     analysis
switch       arm exactly at the lead and one cycle late, full table,    cycle model in
table and    conflicts, cancel and clear-all, exact mark under steered  the testbench
modes        T, every mode transition, holdover timeout, reset, 20 M
             random cycles
===========  =========================================================  ==============

Every unit test starts the unit from a random two-state register state and
runs with assertions on.

Top-level tests
---------------

The top-level tests use jobs of at most four frames. The reference
transmitter generates the frames, the testbench applies a channel built from
a 550 km circular orbit (delay, Doppler, multipath inside the CP, phase
noise, AWGN, blockage, sample-clock error) and a host model programs the
block over APB. The checker runs the reference receiver on the exact input
samples and compares framing, LLRs, the equalized trace and the FFT window
position against the channel's truth.

=======================  ====================================================
test                     case
=======================  ====================================================
top_bypass_*             QPSK to 256-QAM end to end, acquisition bypassed
top_evm_snr*             EVM against the floating-point model, 0 to 25 dB
top_drift23              23 ppm delay drift, window inside the CP
top_skip_boundary,       a resampler skip or omission on a symbol boundary
top_omit_boundary
top_doppler_zero         Doppler zero crossing at peak rate during a preamble
top_eph_error            ephemeris off by 400 Hz and 0.35 samples
top_mod_change           modulation change between frames
top_sink_short,          LLR sink stalls, whole-symbol drops with the flag
top_sink_long
top_reset_dp,            each reset alone in mid-traffic, with an APB access,
top_reset_block          an input sample and an LLR handshake in the first
                         cycle after it ends
top_pps,                 time base with PPS jitter, dropouts and glitches on
top_pps_outlier          a shortened second
top_pps_reload           epoch loads while locked, commands written from one
                         cycle before a load edge's stamp cycle to seven
                         cycles after it and taken at the next edge,
                         ``TB_EPOCH`` rewritten right after them, each load
                         with the value at its command
top_acq_*                acquisition from an 8 kHz and 120-sample ephemeris
                         error, a Doppler zero crossing in the acquired
                         preamble, a failure then a success, noise only, a
                         preamble-like pattern in and out of the gate
top_reset_acq            datapath reset and disable in mid-acquisition, with a
                         register access in the first cycle after each
top_cfo_rate,            residual CFO at 10 dB with a 30 kHz ephemeris error,
top_cfo_norate           with and without a predicted Doppler rate
top_timing_*             frame arrival against the first path under 23 ppm
                         drift, with an echo, from a pull-in, and at 10 dB
top_arrival_echo*        a -6 dB echo 40 samples late at 10 dB, and 200 and 450
                         samples late at 25 dB with the default backoff
top_arrival_rate_error   a 30 kHz Doppler error with the ephemeris delay rate
                         1.5 ppm off, which the timing loop's rate must follow
top_arrival_offset_step  no acquisition, so the timing loop waits for the
                         first profile result, which sets b and steps the
                         delay at the start of frame 2
top_arrival_switch,      a satellite switch and a datapath reset at symbol 60,
top_arrival_reset_dp     which clear the frame's profiles: no arrival
top_arrival_no_tap       a frame blocked without noise after its preamble,
                         whose profiles are zero: no kept tap and no arrival
top_arrival_fl_lol       a CPE loss-of-lock threshold below the CPE noise at
                         25 dB: the frequency loop's loss of lock enters
                         HOLDOVER
top_arrival_outside      an echo kept 517 samples after the window start:
                         OUTSIDE and a timing loss of lock
top_arrival_backoff300,  BACKOFF 300, where tau - B lies near -341.33
top_timing_backoff300    samples: the timing loop's offset comes from the
                         wrapped discriminator, without acquisition at
                         25 dB, and with acquisition and a 2.5-sample
                         ephemeris delay error at 20 dB
top_arrival_snr10_*,     (``make test-long``) five jobs each of the one-path
top_arrival_echo40_*     10 dB case and the 40-sample echo at 10 dB, pooled by
                         ``top_arrival_pool_snr10`` and
                         ``top_arrival_pool_echo40``
top_evm_loops_*          EVM with the loops closed, at 10 and 25 dB
top_switch_*             beam and satellite switches mid-symbol, exactly at
                         the minimum lead and one cycle late, a full table, a
                         conflict, cancel and clear-all, two satellite switches
                         armed together, a switch during acquisition and one
                         during a sink stall
top_switch_pps           a beam switch while the PPS loop steers T: the time
                         base runs on a 200,000-cycle second with a 4 ppm fast
                         clock, the reference takes T of every slot from the
                         run's log, and the switch must land on the first slot
                         whose T reaches ``SW_TIME``
top_switch_beam_g200,    a beam switch in TRACK at 22 dB with NEW_EPOCH
top_switch_beam_g500     predicting the next frame 200 and 500 samples after
                         the switch, the new path 25 samples early and 90
                         late: that frame acquires and the next is delivered
                         and matches the reference
top_switch_sat_g200,     the same with a satellite switch, the first path 60
top_switch_sat_g500      samples late and 25 early
top_switch_late_path     a beam switch with NEW_EPOCH predicting the next
                         frame 50 samples before the switch and its path 100
                         samples late, so the frame arrives 50 samples after
                         the switch: that frame acquires and the next is
                         delivered
top_switch_cut_preamble  the same with the frame predicted 250 samples
                         before the switch, so its preamble begins 150
                         samples before it: that frame acquires and the next
                         two are delivered
top_switch_early_path    a beam switch with NEW_EPOCH predicting the next
                         frame 700 samples after the switch and its path 750
                         samples early, so the frame straddles the switch:
                         the frame after it may be delivered, the one after
                         that must be, and nothing of the straddling frame
top_switch_beam_b288,    beam and satellite switches onto a frame predicted
top_switch_beam_x900,    195, 900, 370 and 90 samples before the switch at
top_switch_sat_b102,     backoffs 288, 32, 102 and 389, whose path arrives
top_switch_sat_b389      366, 950, 485 and 250 samples after the prediction,
                         one with a 15 kHz CFO: that frame acquires on a
                         preamble window with a zero head, the next is
                         delivered and matches the reference
top_skip_boundary_loop   a resampler skip on the boundary before frame 0
                         symbol 75, in TRACK with the loops closed while the
                         timing loop waits for its first profile result
top_blockage_reacq       a short blockage with HOLDOVER and reacquisition
top_acq_epoch_load       T of 2^40 loaded at a PPS edge, a positive TX epoch
                         and frame 40,000 3,000 samples after the enable: its
                         preamble acquires
top_acq_reenable         a disable 4,000 cycles after an acquisition and an
                         enable on a new TX epoch two frames on: its first
                         preamble acquires and the next frame is delivered
top_acq_short_reset      a reset of two cycles from the random start state
                         and an enable a few cycles later, with no segment
                         loaded: the first preamble acquires
top_enable_stale_symbol  a disable while an attempt is busy and an enable
                         with ACQ_BYPASS on the same frame again: every
                         symbol is delivered once
top_enable_restart       an enable cleared by the next write and set 60
                         cycles later, then a disable in TRACK and an enable
                         on a new TX epoch, with every assertion holding
top_load_enable          an epoch load with the chain disabled that moves the
                         active segment's delay by 5.2 samples, and an enable
                         100 cycles after the load edge: one anchor and TRACK
                         on the first preamble
top_load_lead5,          the same with the LOAD_EPOCH write completing 5
top_load_lead2           cycles and 2 cycles (the latest that the edge takes)
                         before the load edge: one anchor and TRACK on the
                         first preamble
top_load_follow          a load edge outside the frequency range on the
                         200,000-cycle second, whose follow-on load moves T
                         by 150,000 samples at the next edge, and an enable
                         100 cycles after that edge: one anchor and TRACK on
                         the first preamble
top_load_track_*         epoch loads in TRACK at symbol 7 or 8 of a frame,
                         with the input following T: steps of +0.381 and
                         -0.389 samples commanded 5 and 24 cycles before the
                         edge and 2,000 cycles ahead, with one anchor, TRACK
                         kept, both frames whole and no wrong LLR sign, and
                         a step of +0.8 samples commanded 5 and 2,000 cycles
                         ahead, with one re-anchor each and the same counters
                         and symbols in both runs
top_switch_epoch_up,     a beam switch in TRACK with NEW_EPOCH into a higher
top_switch_epoch_close   frame, 40,000 and 12,000 samples after the switch:
                         that frame acquires, the next is delivered and every
                         assertion holds
top_window_step          a time-started segment whose delay steps by -1.5
                         samples inside the window of symbol 22: every later
                         symbol of the frame is delivered
top_window_step_s21,     steps of -1.5 samples inside the windows of symbols
top_window_step_s25,     21 and 25, and of -1.06 samples inside that of
top_window_step_small    symbol 25, each right after a profile symbol: one
                         window error, only that symbol lost, TRACK kept,
                         the later LLRs checked against the reference
                         receiver, no assertion firing and 30 profiles in
                         the frame's metric set (the held-back profile
                         symbol is not prompt)
top_blockage_100ms,      (``make test-long``) 100 ms of blockage with the
top_blockage             holdover timeout and reacquisition, and a blockage of
                         300,000 cycles with the loops held
=======================  ====================================================

The tests from ``top_acq_epoch_load`` to ``top_window_step`` restart the
transmitter, move T or switch onto a new TX epoch. The reference receiver
follows one TX epoch and one time line per block reset, so the testbench
judges them alone, from the acquisition events, the counters, the mode
probe and the LLR sequence.

The tests with acquisition and the loops run the reference receiver with its
own acquisition and loops (``--sync loops``), which follow the specification.
A second host process polls the loop corrections, the metrics and the event
FIFO once per symbol, and probes on the streams between units record the FFT
window of every symbol, the T of every slot, the switch-flagged slot and the
NCO phase. The testbench and the checker measure the targets against the
channel truth:

=========================  ===================================  ==============  =======================
target                     measured by                          limit           test
=========================  ===================================  ==============  =======================
residual CFO after lock    truth minus ephemeris minus loop,    200 Hz RMS      ``top_cfo_rate``,
                           every symbol from the 33rd in                        ``top_cfo_norate``
                           TRACK with FREQ_LOCKED
frame timing               ``MET_ARRIVAL`` of every frame in    1/16 sample     ``top_timing_*``,
                           TRACK with ARRIVAL_VALID against     RMS             ``top_arrival_*``,
                           the first-path arrival                               ``top_arrival_pool_*``
FFT window                 every path inside the CP on every    always          every chain test
                           symbol in SYNC and TRACK
beam and satellite         the first changed sample of every    0 samples,      ``top_switch_*``
switches                   quantity against the commanded T,    LLRs by the
                           then the LLRs against the model      second frame
equalized EVM              against the floating-point model     0.5 dB          ``top_evm_*``
=========================  ===================================  ==============  =======================

Frame arrival
~~~~~~~~~~~~~

The truth of frame F's arrival is the receive time of TX sample 589,824 F
through the channel's first path. When a case is generated, the reference
model builds the noiseless tapered profile of each link's taps (the
specification's section "Delay profile", with the path delays taken B
samples into the window) and finds its first path with the case's
``PROF_THRESHOLD``. The testbench maps the TX sample through the link's
orbit delay, which carries the drift, plus that first path. Paths closer
than the profile resolves are therefore judged as the block sees them, and
for a single path the first path is the path itself to within 1/1,000
sample.

* The checker compares ``MET_ARRIVAL`` of every metric set latched in TRACK
  with ARRIVAL_VALID set against the truth, and reports the RMS, the mean
  and the worst error. A set without ARRIVAL_VALID must read 0 in both
  halves.
* The reference receiver runs the same early and late profile groups, the
  same line through their points and the same rate-state fallback on the
  block's input, and its timing loop takes b from the groups' mean first
  path. Each frame's arrival must lie within 0.02 samples of the model's,
  and ARRIVAL_VALID and OUTSIDE must agree with the model's whenever both
  counted the same number of profiles.
* Every symbol's FFT window in SYNC and TRACK is checked against the first
  path and the last tap of the link, so no path may leave the prefix. The
  first window after an entry into SYNC is left out, because it was placed
  before the acquisition result moved the mapping.
* The statistics over at least 12 frames come from jobs of four frames,
  whose errors ``dv/top/pool_arrival.py`` pools. A job or a pool without an
  arrival figure fails.

The arrival figures below were measured on the current design, the timing
loop's wait for its first profile result included. Each row names its make
target, and the pooled rows come from ``make test-long``. The last column is
the RMS of the reference model's own arrivals in the same runs.

============================  ======  =========  =========  =======  =========
test                          frames  RMS        worst      prefix   model RMS
                                      (samples)  (samples)  margin   (samples)
============================  ======  =========  =========  =======  =========
``top_arrival_pool_snr10``    15      0.0041     0.0090     31.8     0.0043
``top_arrival_pool_echo40``   15      0.0066     0.0162     31.8     0.0062
``top_timing_snr10``          3       0.0031     0.0047     31.9     0.0049
``top_timing_echo``           3       0.0007     0.0009     31.9     0.0010
``top_timing_drift23``        3       0.0011     0.0019     32.0     0.0009
``top_timing_pullin``         3       0.0013     0.0021     32.0     0.0008
``top_arrival_echo200``       3       0.0005     0.0009     32.0     0.0034
``top_arrival_echo450``       3       0.0020     0.0033     29.9     0.0011
``top_arrival_offset_step``   4       0.0027     0.0052     32.0     0.0033
``top_arrival_rate_error``    3       0.038      0.063      31.7     0.034
============================  ======  =========  =========  =======  =========

In every one of these runs the block's arrival lies within 0.008 samples of
the reference model's on the same input. With a 1.5 ppm delay-rate error the
first frame after acquisition still arrives 0.063 samples late (0.056 in the
model), and the next two 0.015 and 0.009. The switch, datapath-reset and no-tap
cases report no arrival for the affected frame, the outside case sets
OUTSIDE and enters HOLDOVER, and the CPE loss-of-lock case enters HOLDOVER
through the frequency detector, each as the model does.

``top_timing_pullin`` and ``top_arrival_offset_step`` enter TRACK without
acquisition, with an echo whose slope bias used to pull the window several
samples before the first profile result set b. The timing loop now waits for
that result and takes its step at the start of frame 2, in parts of at most
one sample, so the window stays in place. Each frame's arrival error is given below in samples, the block's
first and the model's in parentheses:

===========================  ==================  ==================  ==================  ==================  ==========
test                         frame 0             frame 1             frame 2             frame 3             model step
===========================  ==================  ==================  ==================  ==================  ==========
``top_timing_pullin``        +0.0006 (+0.0006)   -0.0007 (-0.0007)   -0.0021 (-0.0010)                       +0.0003
``top_arrival_offset_step``  +0.0002 (+0.0002)   -0.0014 (-0.0014)   +0.0052 (+0.0062)   -0.0002 (-0.0014)   +0.0007
===========================  ==================  ==================  ==================  ==================  ==========

The steps are small because the ephemeris of both cases puts the first path
on the window reference, so the wait alone removes the pull-in.

The TX epoch of ``top_skip_boundary_loop`` was found from the run's own skip
log. Moving the epoch by d samples moves the skips of the first frame by
close to d TX samples, and an epoch of -2,314,071 samples puts the skip of
frame 0 symbol 75 exactly on its boundary, with both symbols in TRACK. Since
the timing loop waits for its first profile result after a TRACK entry
without acquisition, the loop does not move the window in frame 0. The
checker's ``boundary`` check fails the case when no skip falls on a boundary
in TRACK. Skips in the second frame were not used, because they follow the
loop's state and moved by up to 9 samples for a one-sample change of the
epoch.

The invariants of the requirements are checked as follows. Every input
sample is consumed or counted as dropped: an assertion in ``cup_ingest``, a
formal proof, and the top-level testbench's comparison of the driven samples
with the counters. Timestamps are monotonic: an assertion in ``cup_ingest``
and a formal proof. The NCO phase has no step except a commanded one: an
assertion in ``cup_derot`` and a check of the derotator's output phase on
every slot of every chain test. A switch changes all of its state on one
sample or on none: the switch proof shows that the apply strobe, the applied
event, the freed entry, the satellite load and the counts change only in the
cycle after the mark and the mode one cycle later, the assertions in
``cup_switch`` check the same in every test, and the ``top_switch_*`` tests
compare the first sample of every changed quantity with the commanded T.

The control-plane testbench ``tb_ctrl`` drives the block through its ports
with its own APB master and an event model written from the interface
specification, whose register table it reads at every run. It checks every
register's reset value and access, the receiver-mode timing, event codes,
data and T stamps, same-cycle code order, a full FIFO with drops, pop and
push in one cycle, the FIFO across both resets, each interrupt source's
timing and the set-wins rule, the switch table, acquisition failures on
noise, and the per-frame metrics with a read split across a frame end
(``make test-ctrl``).

The collision rules of the interface specification are tested at the ports
where the ports can place both requests. Each case learns the unit's own
cycle from an event stamp or a register read of the same run and then puts
the host's access one or two cycles before it, in it and after it:

=========================  ====================================================
test                       rules
=========================  ====================================================
``ctrl_eph_fire``          ephemeris ARM and CANCEL in the fire cycle
``ctrl_switch_apply``      switch ARM in and before another entry's apply
                           cycle, CANCEL in the apply cycle, ARM with CANCEL
                           or CLEAR_ALL, datapath reset on an applied sample,
                           NEW_ROOT against a ``FRAME_CFG0`` write, NEW_EPOCH
                           while disabled
``ctrl_evq_collide``       pop of an empty FIFO as an event enters, two events
                           with room for one, 64-bit values read and written
                           in two halves, LOAD_EPOCH twice and ``TB_EPOCH``
                           after the command
``ctrl_frame_commit``      shadow write in the commit cycle and while disabled
``ctrl_eph_copy``          staging written while a segment or a satellite
                           switch is armed
``ctrl_reset_access``      commands refused with PSLVERR in the datapath reset
                           and taken in the first cycle after it
``ctrl_disc_bank``         discriminator set read across a symbol end
=========================  ====================================================

The rule-by-rule list, with the rules that the ports cannot reach and the
reason for each, is in the control-plane testbench note in ``dv/ctrl``.
Each reset alone in mid-traffic, with an APB access, an input sample and an
LLR handshake in the first cycle after it ends, is checked by
``top_reset_dp`` and ``top_reset_block``, and the event FIFO and an access
in the first cycle after each reset by ``ctrl_resets``.

Two receive chains
------------------

Every test of the single-chain build is a release-1.0 test and runs on the
single-chain build (``RX_CHAINS`` = 1), so the release-1.0 block keeps its
checks. Only what depends on the chain count runs on the two-chain build:

==========================  ====================================================
tests                       what they check
==========================  ====================================================
``select_*``                the selector against a frame-level model: handover
                            with and without overlap, cuts by each of the old
                            chain's events, both backoff orders, not ready,
                            HANDOVER to the serving chain, one-cycle decisions,
                            random traffic
``switch_*`` (two chains)   kinds, same-time entries, HANDOVER with a satellite
                            switch of the other chain, chain clear, conflicts,
                            the full eight-entry table, random traffic
``regs_dual_*``             both windows, event order and chain, per-window
                            status and interrupt, selector registers
``eq_chains``,              per-chain frame tables, per-chain flush under
``llr_out_flush``,          stalls, cut symbols
``llr_out_cut``
``ctrl2_*``                 the control plane of the two-chain build through the
                            ports (register windows, switch table, HANDOVER
                            rules, per-chain resets, collisions, interrupts)
``top_ho_*``,               handovers against the reference receiver of two
``top_chain1_*``            chains and its selector model, and chain 1's
                            acquisition, switch, CFO and arrival targets
==========================  ====================================================

The single-chain build also runs ``switch_absent``, ``ctrl_switch_absent``
and ``top_switch_absent``, which arm entries naming a chain that it does
not have. The selector proof (``make formal``) shows at small sizes that
never two chains reach the equalizer, that a passed frame ends only at its
last symbol or by its own chain's cut, and that, once the old frame has
ended, the new chain's next frame in TRACK is passed at its first data
symbol (the bound is given under Formal proofs).

Formal proofs
-------------

``make formal`` proves the FIFO wrapper, the ingest accounting, the mode
machines, the frame-configuration table, the event FIFO of two chains (at 3
event codes and 4 entries) and the output selector (by k-induction at depth
6, frames of 4 symbols) without a bound. Bounded runs cover the two-chain
switch table (depth 9 on a package copy with a minimum lead of 40 samples
and two entries a chain, depth 9 at its real size, depth 8 for commands in
the first cycle after a chain's reset), the event FIFO at its real size on
the single-chain build (depth 9) and the LLR output (depth 12 on a reduced
package). Each property also runs as concurrent SVA in the
simulator (``formal_sim_*`` in ``make test``). The properties, sizes and run
times are listed in the Formal proofs note in ``dv/formal``.

The selector proof states the three rules of the two-chain block for free
inputs, with a HANDOVER, a cut or a commit allowed in the cycle of every
decision:

* never two chains at the equalizer, as passed frames and as bins,
* a passed frame ends only at its last symbol, by its own chain's cut, at a
  symbol of its chain's newer frame or at a third commit of its chain, and
  its data symbols with demap set reach the equalizer whole until then,
* once the old chain holds no passed frame and no undecided frame from
  before T_h, the next frame of the new chain whose first data symbol finds
  it in TRACK is passed, with that first bin at the equalizer input two
  cycles after it reached the selector.

The bound is counted from the first data symbol, because the selector
decides there and the symbol's arrival is set by the chain's frame timing.
The simulation twin fails on each of four faults planted in copies of the
selector, one for each of these rules and one in which an undecided old
frame never blocks.

Mutants
-------

The mutant table ``dv/mutants/mutants.csv`` holds deliberate one-line test
bugs, drawn with ``shuf`` across the units. Each is applied only to a copy of
the tree, never to the RTL itself. ``make mutants`` first runs every named
test on a clean copy, then each row against its test on a mutated copy. A
mutant counts as killed only when its test fails, a failed assertion or the
cycle watchdog included, and never when the copy does not build, the test
fails without the mutant, or the run reaches its time limit. The table, the
draw and the equivalence proofs are described in the note in ``dv/mutants``.

The table holds 64 rows, four of them drawn from the selector and two more
from the switch table when their tests first passed. M67 was added by hand
for a register-file fault that passed every test, and ``top_pps_reload``
was written to catch it. Rows whose lines moved follow them, and rows whose
lines are gone are listed in ``dv/mutants/removed.txt`` with the reason.
The last run of ``make mutants`` gave:

==============================  ==========================================
result                          mutants
==============================  ==========================================
killed                          57
proved equivalent (eqy)         M01, M31, M35, M46, M59
waived                          M02 (reset value never observed), M49
                                (region boundary, proof does not finish)
==============================  ==========================================

Coverage
--------

Line and branch coverage is measured with Verilator. The full set of
coverage tests holds the unit tests, the control-plane tests of both builds,
a directed FFT case and one chain test for each feature of the top level,
every one from a random register state. ``make coverage COV_SET=full`` runs
them all, and ``make coverage-select`` then chooses from that run's
per-test data the set that reaches every line, branch and cover point of
the full run, with the same totals, at the least CPU time it finds. ``make
coverage`` and ``make ci`` run only that set. Tests without data from the
full run, and tests named in the hand-kept list of the coverage folder,
always run.

The last full run, on the RTL of commit 210d856, measured 246 tests.

==============================  =====  ===========  ======  ========  ============
tests                           count  CPU seconds  lines   branches  cover points
==============================  =====  ===========  ======  ========  ============
full run                        246    4,743        99.4 %  97.9 %    52 of 52
chosen from it                  61     1,358        99.4 %  97.9 %    52 of 52
``make ci``, clean clone        61     2,012        99.4 %  97.9 %    52 of 52
==============================  =====  ===========  ======  ========  ============

The figures are those of the whole two-chain block, the top level, the
selector and both receive chains included, against a target of 90 %. The
CI run reaches the same lines, branches and cover points as the full run.
The selector's points exist only in builds with a second chain, and the
report fails the run when any cover point is not reached. An inverse FFT block refused by a busy ring
cannot occur from the ports and is an assertion. Every exclusion has its reason in the
exclusion file, and the choice, the per-unit results, the cover points and
the differences between the two simulators are in the coverage note in
``dv/coverage``. The 60 top-level tests of ``make test`` when that note's
table was made also passed in Verilator, in runs outside CI that the note
lists, and ``top_pps``, ``top_pps_outlier`` and ``top_pps_reload`` passed
there again on the current PPS testbench. The top-level tests added in
between run in Verilator only where the coverage set takes them.

Not run
-------

The gate-level tests run with ``make gate`` and the layouts with ``make
pnr``, outside the per-landing checks. In CI the chain tests outside the
chosen coverage set, and the PPS testbench, run in the simulator only. The
full coverage set runs only with ``make coverage COV_SET=full``.
