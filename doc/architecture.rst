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
resamp, loops profile             ``txs_t``, commit strobe, ``loop_corr_t`` and
                                  ``tl_state_t`` for the arrival correction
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

``make synth`` synthesizes the whole design at the ASAP7 slow corner against
the 2,500 ps clock of the constraints and reports the ideal-clock endpoints
before repair. Synthesis gives every spare picosecond back to area, and its
ideal-clock report takes wires from the area of the whole design. On long
carry chains that report ran up to about 250 ps behind the layout estimate
that synthesis builds against. The build therefore aims at a setup
uncertainty of 300 ps instead of the constraints' 50 ps, and the reports time
against the constraints as written. This costs less than 1% of cell area.
The target fails if the report is missing or names an endpoint with negative
slack.

====================================  ======================================
item                                  figure (``make synth``)
====================================  ======================================
cells                                 480,249
registers                             116,803
cell area, macros included            148,557 um^2
layout estimate, 300 ps uncertainty   met, 74 ps to spare
ideal clocks, worst slack             +58.4 ps
ideal clocks, negative total          none
====================================  ======================================

A second build keeps the unit boundaries for the split below
(``make synth-units``). Kept boundaries stop optimization across them, so
the split gives cells, registers and SRAM only, and its totals differ a
little from the flat build. SRAM is counted as macro capacity.

===========  =======  =========  =========
unit         cells    registers  SRAM bits
===========  =======  =========  =========
chest        147,520  36,556     399,360
fft          47,956   11,573     522,240
regs         46,757   9,859      0
profile      46,139   9,897      163,840
acq          45,393   9,661      210,944
eq           33,820   5,123      0
resamp       33,815   9,473      0
ephem        23,124   6,167      0
derot        17,340   6,851      0
switch       16,270   5,799      0
loops        10,184   2,787      0
timebase     7,714    1,642      0
llr_out      6,718    1,686      479,232
ingest       821      195        0
top level    267      65         0
total        483,838  117,334    1,775,616
===========  =======  =========  =========

The ten worst endpoints of the ideal-clock report of ``make synth``:

==  ========  ======================================================  ==========
#   unit      endpoint                                                slack (ps)
==  ========  ======================================================  ==========
1   derot     ``prod_is_r[30]``                                       +58.4
2   chest     ``u_pass.u_fir.prod_ir_r[5][30]``                       +64.4
3   fft       ``u_core.g_pair[1].g_twiddle.u_twiddle.high_r[2][28]``  +69.8
4   derot     ``prod_ic_r[30]``                                       +74.0
5   chest     ``u_pass.u_fir.prod_ir_r[5][31]``                       +78.3
6   fft       ``u_core.g_pair[1].g_twiddle.u_twiddle.high_r[2][29]``  +81.6
7   chest     ``u_pass.u_fir.prod_ir_r[5][29]``                       +87.9
8   fft       ``u_core.g_pair[1].g_twiddle.u_twiddle.high_r[0][28]``  +90.3
9   fft       ``u_core.g_pair[1].g_twiddle.u_twiddle.high_r[0][29]``  +95.2
10  chest     ``u_pilot.u_sums.slope_rr_r[30]``                       +95.4
==  ========  ======================================================  ==========

The equalizer, resampler and channel estimator reach these figures by their
structure:

* The LLR scale takes ``llr_scale * A`` while the reciprocal of ``nvar`` is
  computed and splits its product with the reciprocal over two stages. It
  leaves in one register per LLR bit and dimension, each different from the
  others, so no scale bit loads more than one LLR bit's multipliers.
* The amplitude of the MMSE weight comes from a register, not from a
  multiplexer in front of the multiplier.
* The Farrow filter splits every constant product at the coefficient's middle
  bit over two stages and sums four terms in one stage. Its Q lane runs one
  stage behind the I lane, so each Horner step of each lane reads ``mu`` from
  its own stage of the ``mu`` pipeline.
* The channel estimator's vectoring CORDIC, 34 bits wide, adds the low and
  high halves of each micro-rotation in two stages.

Unit notes
----------

Each unit has a note under ``doc/units`` with its formats, latency, error
cases and tests.
