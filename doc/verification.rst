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

==========  =========================================================  ==============
unit        what the tests check                                       independent
                                                                       model
==========  =========================================================  ==============
time base   lock from +-50 ppm with PPS jitter, T error at each edge,  behavioral
            missing and outlier edges, holdover, epoch load, reset     model in the
                                                                       testbench
ingest      every slot, gaps, drops, full-scale count, saturation,     testbench
            reset in traffic                                           model
ephemeris   exact polynomial evaluation over a whole segment, arm,     Python
            late rejection, activation on the exact slot, switch load  fractions
derotator   gain, spurs, every sample against a floating-point NCO,    NumPy
            phase load, gap and invalid slots, reset
resampler   values against a floating-point Farrow and the analytic    NumPy model
            signal, skip and insert on symbol boundaries, +-23 ppm,    from the note
            sign change, anchors, negative TX index, reset
FFT         random, OFDM, tones, impulses, zero blocks, forward and    ``numpy.fft``
            inverse, aborted windows, exponent rule edge, reset
channel     flat, two-path and random channels, first data symbol      NumPy model
estimator   after a preamble, comb invalidation, mode, inverse         from the
            stream, coefficient writes, budget, timing, preamble ramp  specification
equalizer   all modulations, LLRs against brute-force max-log,         NumPy
            saturation, modulation change, reset
LLR output  short and long stalls, backlog, datapath reset in mid      reference
            packet, block reset, short symbols, QPSK partial beats     packer in the
                                                                       testbench
registers   every register's reset value and access, PSLVERR, PSTRB,   register model
            commit cycle, sticky bits, snapshots, resets, C header     read from the
                                                                       interface
                                                                       specification
modes       directed and random mode sequences                         transition
                                                                       table model
==========  =========================================================  ==============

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

=====================  ====================================================
test                   case
=====================  ====================================================
top_bypass_*           QPSK to 256-QAM end to end
top_evm_snr*           EVM against the floating-point model, 0 to 25 dB
top_drift23            23 ppm delay drift, window inside the CP
top_skip_boundary,     a resampler skip or omission on a symbol boundary
top_omit_boundary
top_doppler_zero       Doppler zero crossing at peak rate during a preamble
top_eph_error          ephemeris off by 400 Hz and 0.35 samples
top_mod_change         modulation change between frames
top_sink_short,        LLR sink stalls, whole-symbol drops with the flag
top_sink_long
top_reset_dp,          each reset alone in mid-traffic, with an APB access,
top_reset_block        an input sample and an LLR handshake in the first
                       cycle after it ends
top_pps,               time base with PPS jitter, dropouts and glitches on
top_pps_outlier        a shortened second
top_blockage           (``make test-long``) a blockage of 300,000 cycles
=====================  ====================================================

The invariants of the requirements are checked as follows. Every input
sample is consumed or counted as dropped: an assertion in ``cup_ingest``, a
formal proof, and the top-level testbench's comparison of the driven samples
with the counters. Timestamps are monotonic: an assertion in ``cup_ingest``
and a formal proof. The NCO phase has no step except a commanded one: an
assertion in ``cup_derot``. A switch changing all of its state on one sample
cannot be checked until the switch table exists.

Corner cases of the requirements that need units not built yet (a switch
commanded mid-symbol or one cycle late, a preamble-like pattern inside the
search window, 100 ms of blockage with reacquisition) have no test yet.

Formal proofs
-------------

``make formal`` proves the FIFO wrapper, the ingest accounting, the mode
machine, the frame-configuration table and the LLR output with SymbiYosys.
The first four are unbounded or k-induction proofs. The LLR output is
bounded at depth 12 on a reduced copy of its package. Each property also
runs as concurrent SVA in the simulator (``formal_sim_*`` in ``make test``).
The properties are listed in the Formal proofs note in ``dv/formal``.

Mutants
-------

The mutant table ``dv/mutants/mutants.csv`` holds 30 deliberate one-line test
bugs, drawn with ``shuf`` across the units and each applied only to a copy of
the tree. ``make mutants`` runs every row against the test named in it. A
mutant counts as killed only if its test fails, never if the copy does not
build or the run times out.

========================  ========================================
result                    mutants
========================  ========================================
killed                    28
waived (reset value       M01, M02
never observed)
========================  ========================================

Coverage
--------

Line and branch coverage is measured with Verilator by ``make coverage``,
which runs the unit tests and a subset of the top-level tests from a random
register state. It reaches 99.1 % of the RTL's lines and 98.0 % of its
branches, against a target of 90 %, and 33 of the 34 cover points of the test
plan. Every exclusion has its reason in the exclusion file, and the per-unit
results and the cover points are in the coverage note in ``dv/coverage``.

Not run
-------

Place and route, the equivalence check of the routed netlist, and the
gate-level test from an unknown start state have not been run.

Planned tests
-------------

These tests wait for units that are not built yet. Their rules are already
in the specification.

=====================  ====================================================
test                   case
=====================  ====================================================
acquisition echo       a direct path and a -6 dB echo 40 samples later:
                       acquisition re-anchors on the power centroid, the
                       timing loop sees no pull-in, and LLRs of the first
                       TRACK frame match the model at the band edge
metrics read bank      the host reads the metric frame number, then the
                       other metrics a whole frame later: every value
                       belongs to the frame of the number read
switch late by one     a switch armed one cycle inside the minimum lead is
cycle                  rejected whole with its segment and an event
switch mid-symbol      applied on its sample, the partial symbol discarded,
                       LLRs again by the second full frame
two satellite          two armed switches, each with its own polynomials,
switches               beside a time-started pending segment
preamble-like data     a data pattern that mimics the preamble inside the
                       search window is not taken
100 ms blockage        holdover on the ephemeris and reacquisition
residual CFO, timing   the requirement targets, measured against the
                       channel's truth
=====================  ====================================================
