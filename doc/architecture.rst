Microarchitecture
=================

Cupola-OFDMRX is one streaming pipeline on a single 400 MHz clock, equal to
the sample rate. Every unit handles one sample, bin or LLR group per cycle
and none of them stalls its input. Two feedback paths (the tracking loops)
and one control plane (register file and switch controller) sit beside the
pipeline.

::

   i_pps --> timebase --T-------------------------------------------+
                |                                                   |
   rx in --> ingest --> ephem --> derot --+--> resamp --> fft --> chest --> eq --> llr_out --> LLR out
                                    ^     |       ^  ^     ^ |       |  |     |
                                    |     +-> acq |  |     | +--CIR--+--+->acq|
                                    |             |  |     +--inverse-+       |
                                  loops (freq) <--+--+---- discriminators <---+
                                        (timing) ----+
   APB --> regs (shadow, frame table, events, metrics, irq) <--> switch (modes, table)

Acquisition (``cup_acq``) watches the derotated stream and the inverse FFT
blocks, the tracking loops (``cup_loops``) close the frequency and timing
paths through the derotator and the resampler, and the switch controller
(``cup_switch``) owns the switch table and the receiver mode. The delay
profile (``cup_profile``) is a measurement branch beside the channel
estimator. It takes the Wiener estimates of every fourth data symbol in
TRACK and gives each frame's first path to the register file (the arrival
metric) and to the timing loop (its offset b).

Units and streams
-----------------

The streams between units are packed structures from ``cup_pkg``. Each
carries its own sideband, so no unit has to align a side signal with a
pipeline delay of another unit.

============  ==================  ====================================================
from          to                  stream (``cup_pkg`` type) and content
============  ==================  ====================================================
ingest        ephem               ``slot_t``: one slot per cycle, sample, gap flag, T
ephem         derot               ``eslot_t``: slot with predicted FCW and delay
derot         resamp              ``eslot_t``: derotated slot
resamp        fft                 ``txs_t``: TX-grid sample with symbol tag, sample
                                  index and discontinuity flag
chest         fft                 ``finv_t``: natural-order block for an inverse FFT
fft           chest (and acq)     ``fbin_t``: bit-reversed bins with natural index,
                                  tag, block exponent, framing and direction
chest         eq                  ``eqin_t``: active bins in natural order with
                                  ``Y``, ``G``, noise variance and demap flag
chest         regs, loops         ``disc_t``: per-symbol CPE, timing discriminator,
                                  noise variance, pilot power
chest         fft, acq            ``finv_t``: preamble product ``Y * conj(Z)``
                                  in ACQUIRE and HOLDOVER
derot         acq                 ``eslot_t``: derotated slot stream
acq           loops, switch       ``acq_result_t``: one pulse per attempt with
                                  the CFO and delay corrections to add and the
                                  timing loop's offset
chest         profile             ``prof_in_t``: Wiener estimate of every active
                                  bin of a pass, with the refresh flag
resamp        profile             ``txs_t``, commit strobe and ``loop_corr_t``
loops         profile             ``tl_state_t`` for the arrival correction
profile       loops, regs         ``prof_result_t``: one pulse per closed frame
                                  with the first path, offset and profile count
loops         derot, resamp       ``loop_corr_t``: frequency and delay
                                  corrections with an update strobe
switch        ingest              switch mark, copied into ``slot_t.sw`` of the
                                  commanded sample
switch        ephem, regs, loops  entry polynomials, ``sw_apply_t`` and the
                                  apply strobe
all units     regs                ``ev_vec_t``: one raise bit and data word per
                                  event code, assembled at the top level
eq            llr_out             ``llrbin_t``: LLRs of one data bin
eq            top trace port      ``obs_t``: equalized data symbol
============  ==================  ====================================================

The symbol tag ``sym_tag_t`` holds the frame number, the symbol number and the
frame-generation bit (the frame number's least significant bit).

Per-frame configuration
-----------------------

Modulation, ZC root, Wiener set, LLR scaling and the backoff B are per-frame
fields. The host writes them into a shadow in the register file. The
resampler pulses a commit on the first TX-grid sample it emits of every frame,
and the register file copies the shadow into entry ``frame_gen`` of a
two-entry table in that cycle. While the chain is disabled or in datapath
reset both entries follow the shadow. Every unit after the resampler reads
its fields from the table entry selected by the tag of the symbol it is
working on, never from the shadow. A change therefore applies from exactly
the first symbol of its frame in every unit, although the FFT and the symbol
buffer put two symbols of latency between the resampler and the demapper.
An entry is rewritten only two frames after it was last committed, far more
than the pipeline latency.

Switches
--------

A switch reaches every unit on one sample. The switch controller compares
each armed time with T and raises its mark in the cycle whose T is the first
at or after the switch time. Ingest copies the mark into ``slot_t.sw`` of the
slot it stamps in that cycle, so the flag travels with that sample. The
ephemeris predictor loads the entry's polynomials on the flagged slot, the
derotator and the resampler clear their copies of the loop corrections on
it, and the resampler re-anchors on it. The register file takes the new TX
epoch and ZC root, the loops reset and acquisition abandons its attempt on
the apply strobe one cycle after the mark, long before the flagged slot
reaches the derotator. The loops send no correction between the reset and
the next acquisition result, so the held copies stay clear.

Acquisition results and the loop outputs are corrections. The loops add an
acquisition result to their states, present the sum with an update strobe,
and only then does the mode machine enter SYNC and re-anchor the resampler,
so the re-anchor uses the corrected delay.

Resets
------

``i_rst_n`` resets the whole block. The datapath-reset bit of the control
register holds the receive chain in reset: derotator, resampler, FFT, channel
estimator, equalizer, the input side of the LLR output, acquisition, the
tracking loops, the switch table and the mode machine.
The time base, the register file, the ingest counters and the loaded
ephemeris segments keep their state. The top level registers the combined
reset ``dp_rst_n = i_rst_n & ~datapath_reset`` once and fans it out. While
the chain is disabled or in datapath reset, ingest counts every input sample
as dropped and the LLR port only completes a packet that had already
started.

Receiver modes
--------------

The mode machine in ``cup_switch`` owns the receiver mode. Enabling the
chain enters ACQUIRE. Acquisition runs on every frame until a preamble
passes its tests, the loops add the result, and the mode enters SYNC with a
re-anchor of the resampler. The next preamble, taken at the corrected timing,
initializes the comb and the mode moves to TRACK, where the loops run and
LLRs flow. Loss of lock moves TRACK to HOLDOVER, where the corrections are
held and acquisition runs again on every frame. A switch moves any mode to
ACQUIRE on its sample. With acquisition bypassed, a test and bring-up mode,
enabling the chain moves DISABLED straight to SYNC on the ephemeris timing. A data symbol is demapped only if the comb is valid and the mode is
TRACK when its natural-order pass starts, and it then leaves the block whole
or is dropped whole.

Budgets
-------

=====================================  ==============================================
item                                   figure
=====================================  ==============================================
front end, FFT, equalizer              one sample or bin per cycle, no stall
FFT duty                               4,096 of every 4,608 cycles
LLR beats per symbol                   up to 2,934 (256-QAM) in 4,608 cycles
estimator work per symbol              at most 4,608 cycles, pass included
gap from FFT write end to pass start   at most about 500 cycles
clock                                  400 MHz, ASAP7 slow corner: one 16x16
                                       multiply or one 32-bit add per stage
SRAM                                   every array above 4,096 bits in
                                       ``cup_ram_sp``, tiled onto one-port macros
=====================================  ==============================================

Synthesis
---------

``make synth`` synthesizes the whole design at the ASAP7 slow corner and
times it against the constraints as written, a 2,500 ps clock with 50 ps of
setup uncertainty. It prints the layout estimate that the build aims at,
every endpoint with negative slack in the ideal-clock report before repair,
and the worst endpoint of each unit. The target fails if the report is
missing or names an endpoint with negative slack.

Synthesis gives every spare picosecond back to area, measured against its
own layout estimate, and it does so path by path. A multiplier or a carry
chain that has time to spare is rebuilt from smaller and slower cells until
the estimate just meets the clock. The ideal-clock report takes its wires
from the area of the whole die and times every net without the buffers that
layout adds. A register of the smallest size that loads a 16-bit multiplier
operand (16 to 32 pins) costs 0.4 to 0.5 ns there. We therefore build
against 300 ps of setup uncertainty and report against 50 ps. Built at
50 ps (``make synth SYN_BUILD_UNCERTAINTY=50``), the same RTL reports 799
negative endpoints, worst -257 ps, and which endpoints fail changes with
edits elsewhere (known issues).

====================================  ======================================
item                                  figure (``make synth``)
====================================  ======================================
cells                                 513,159
registers                             127,472
cell area, macros included            157,061 um^2
layout estimate                       met, 3 ps to spare
ideal clocks, worst slack             +104.8 ps
ideal clocks, negative endpoints      0
====================================  ======================================

A second build keeps the unit boundaries for the split below
(``make synth-units``). Kept boundaries stop optimization across them, so
the split gives cells, registers and SRAM only, and its totals differ a
little from the flat build. SRAM is counted as macro capacity. The worst
slack of each unit comes from the flat build of ``make synth``.

===========  =======  =========  =========  ===========
unit         cells    registers  SRAM bits  worst slack
                                            (ps)
===========  =======  =========  =========  ===========
chest        153,312  38,488     399,360    +104.8
profile      59,789   13,874     245,760    +190.6
fft          49,068   11,893     522,240    +156.4
acq          48,774   10,526     210,944    +133.3
regs         46,975   9,856      0          +162.7
eq           39,058   7,455      0          +107.7
resamp       34,317   9,569      0          +135.8
ephem        25,504   7,286      0          +241.3
derot        17,383   6,851      0          +171.9
switch       16,824   5,797      0          +252.9
loops        10,154   2,765      0          +164.1
timebase     7,823    1,674      0          +175.0
llr_out      6,687    1,686      479,232    +341.9
ingest       808      195        0          +403.2
top level    272      65         0
total        516,748  127,980    1,857,536
===========  =======  =========  =========  ===========

In builds at 50 ps, most negative endpoints are the outputs of 16x16
products whose operand register loads two or more multipliers (the pilot
engine's sums, the slope products, the derotator, the time base, the
preamble ramp), and the wide
loads behind one decision (343 bits of the ephemeris pending bank behind the
arm check). The RTL keeps its stages short in these ways:

* No stage holds a multiplier whose operands are both wider than about 10
  bits. A 16x16 product is taken as two 16x8 halves in one stage and summed
  in the next. This holds in the Wiener FIR and its common phase, the FFT
  twiddles, every product of the equalizer, the ephemeris multiplier, the
  autocorrelator, the first-path threshold and the Farrow filter, whose
  Horner steps sum their three parts in the join stage.
* A register that loads several multipliers is copied, one copy for each
  group, and the copies differ so that synthesis keeps them apart. The
  demapper's scale, ``uf`` and ``W`` have a copy per LLR bit that is zero
  where the bit is unused, and the autocorrelator's new and old terms read
  copies of their samples that are zero where the term is zero. The
  ephemeris multiplier's digits read copies of the operand and of ``tau``
  that load in different cycles. The Wiener phase factors, steady through a
  pass, have a second copy one stage behind the first.
* Wide adds are split into lanes, the upper lane a stage behind: the
  Wiener adder tree, the equalizer's 50-bit denominator and 51-bit LLR
  product, the ephemeris column sums and the channel estimator's vectoring
  CORDIC.
* A selection in front of a multiplier is made a stage ahead and
  registered: the ephemeris operand and addend, the least-squares factors of
  the channel estimator's pass, and the amplitude of the MMSE weight.

Unit notes
----------

Each unit has a note under ``doc/units`` with its formats, latency, error
cases and tests.
