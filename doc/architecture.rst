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
pipeline delay of another unit. The one exception is the ephemeris mark,
which stays off ``eslot_t`` because every unit that takes the derotated
slot would carry it. The chain delays it by the derotator's latency
(27 cycles, checked by an assertion on T).

============  ==================  ====================================================
from          to                  stream (``cup_pkg`` type) and content
============  ==================  ====================================================
ingest        ephem               ``slot_t``: one slot per cycle, sample, gap flag, T
ephem         derot               ``eslot_t``: slot with predicted FCW and delay
derot         resamp              ``eslot_t``: derotated slot
ephem         resamp              mark of slots not yet on their time line, past the
                                  derotator
resamp        fft                 ``txs_t``: TX-grid sample with symbol tag, sample
                                  index and discontinuity flag
chest         fft                 ``finv_t``: natural-order block for an inverse FFT
fft           chest (and acq)     ``fbin_t``: bit-reversed bins with natural index,
                                  tag, block exponent, framing and direction
fft           chest               re-anchor pulse, one for each block marked
                                  ``disc``
chest         eq                  ``eqin_t``: active bins in natural order with
                                  ``Y``, ``G``, noise variance and demap flag
chest         regs, loops         ``disc_t``: per-symbol CPE, saturated timing
                                  discriminator, noise variance, pilot power
chest         loops               timing discriminator of a data symbol wrapped
                                  into one pilot period, valid with ``disc_t``
chest         fft, acq            ``finv_t``: preamble product ``Yc * conj(Z)``
                                  in ACQUIRE and HOLDOVER
acq           chest               ``cplx16_t``: autocorrelation at the best
                                  plateau point, whose CFO the product leaves
                                  out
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

Receive chains and handover
---------------------------

The top level holds ``RX_CHAINS`` receive chains (``cup_rx_chain``, 1 or 2,
default 2). A chain holds everything that belongs to one satellite: ingest,
ephemeris predictor, derotator, resampler, acquisition, FFT, channel
estimator, delay profile, tracking loops, its mode machine
(``cup_switch_mode``), its datapath-reset register and its frame-commit
register. One time base, one switch table (``cup_switch``), one register
file, the output selector (``cup_select``), one equalizer and one LLR output
serve both chains. The single-chain build is the release-1.0 block.

::

   rx in 0 --> chain 0 (ingest .. chest, acq, profile, loops, mode) --+
   rx in 1 --> chain 1 (same, own ephemeris, modes and settings)    --+--> select --> eq --> llr_out
   i_pps --> timebase (one T)      switch table (entries name a chain) --> chains, select
   APB --> regs (common block, one window per chain)

============  ==================  ====================================================
from          to                  stream (``cup_pkg`` type) and content
============  ==================  ====================================================
chain         select              ``eqin_t``: the chain's estimator output
chain         select              ``sel_frame_t``: commit pulse, re-anchor flag,
                                  frame number, commit time C, cut
switch        select              ``handover_t``: a HANDOVER applied, its chain
                                  and time T_h
select        eq                  ``seleq_t``: passed symbols with their chain and
                                  the cut of a symbol in progress
eq            llr_out, trace      ``llrbin_t``, ``obs_t`` with the chain
============  ==================  ====================================================

The selector works on frames. A frame is in flight from its commit at the
resampler, so the order in which the two chains' first symbols arrive does
not matter, and the pass decision waits for the frame's first data symbol, so
the second full frame after a switch, which starts in SYNC, is still passed.
A frame is cut by any event of its own chain that stops its symbols (a
re-anchor, a switch, a datapath reset, a disable, leaving TRACK), so a stalled
old frame never blocks the new chain. Frames are assigned to a chain by their
commit time against T_h, and an older frame of the old chain wins over an
overlapping one of the new chain.

The equalizer and the LLR output are shared, so only ``i_rst_n`` resets them.
Every symbol carries its chain from the selector on: the equalizer reads that
chain's per-frame table, the LLR FIFO keeps the chain in every entry and
discards only that chain's unstarted symbols on its reset, disable or mode
change, and TUSER shows it. The switch table is shared too. A chain's
datapath reset clears only that chain's BEAM and SATELLITE entries and never
a HANDOVER, so the handover to a chain that is being reset still lands.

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
and the worst endpoint of each unit in each chain. The target fails if the
report is missing, lacks a unit or names an endpoint with negative slack.

Synthesis gives every spare picosecond back to area, measured against its
own layout estimate, and it does so path by path. A multiplier or a carry
chain that has time to spare is rebuilt from smaller and slower cells until
the estimate just meets the clock. The estimate sizes and buffers every
driver as repair will, while the ideal-clock report times the netlist as it
stands, with the smallest cells driving their loads. A register of the
smallest size that loads a 16-bit multiplier operand (16 to 32 pins) costs
0.4 to 0.5 ns there, and so does a Booth select net inside a 16x16 product
that drives a whole row of partial products. A path that ends in a full
carry chain behind such nets misses in that report by about the difference.
We therefore build against 300 ps of setup uncertainty and report against
50 ps.

The same RTL built at the constraints' 50 ps still misses in the
ideal-clock report. The sign-off note gives the totals of both builds of the
two-chain block. In the single-chain build, before the copies, splits and
registered selections listed below, the 50 ps build showed 799 negative
endpoints, worst -257 ps and -65.3 ns in total. Its figures move by up to
100 ps between builds of nearly the same RTL, because area recovery picks
other cells each time, so one endpoint is no measure of a single change.

A second build keeps the unit boundaries for the split below (``make
synth-units``, commit dab8cc9). Kept boundaries stop optimization across
them, so the split gives cells, registers and SRAM only, and its totals
differ a little from the flat build.
Cells include the SRAM macros, and SRAM is counted as macro capacity. The
worst slack of each unit in each chain comes from the flat builds of the
same commit (``make synth`` at 300 ps and ``make synth
SYN_BUILD_UNCERTAINTY=-`` at 50 ps). The two chains are the same RTL and
come out of the kept build alike, but the flat builds place and size each
copy on its own, so their slacks differ.

==============  ======  =========  =========  ======  =========  ===========  ===========
unit            chain     cells    registers  macros  SRAM bits  worst slack  worst slack
                                                                 (ps)         at 50 ps
                                                                              (ps)
==============  ======  =========  =========  ======  =========  ===========  ===========
chest           0         172,039     42,531       5    399,360        +83.9       -351.5
chest           1         172,039     42,531       5    399,360       +102.6       -201.3
profile         0          58,150     13,511      30    245,760       +143.8       -119.8
profile         1          58,150     13,511      30    245,760       +181.5       -147.0
fft             0          51,262     12,313      20    522,240       +180.6        +22.8
fft             1          51,262     12,313      20    522,240       +204.5        +20.6
acq             0          41,045      9,195      17    210,944       +172.5        -45.9
acq             1          41,045      9,195      17    210,944       +132.4       -100.4
resamp          0          35,287      9,725       0          0       +140.6        -58.3
resamp          1          35,287      9,725       0          0       +168.3        -58.3
ephem           0          27,817      7,828       0          0       +222.0       -102.9
ephem           1          27,817      7,828       0          0       +210.0        -97.8
derot           0          17,960      7,007       0          0       +198.3       +172.5
derot           1          17,960      7,007       0          0       +198.5        -30.3
loops           0          10,894      2,858       0          0       +187.9        -88.8
loops           1          10,894      2,858       0          0        +19.2        -98.4
ingest          0             827        195       0          0       +775.8       +734.7
ingest          1             827        195       0          0       +776.0       +734.7
switch_mode     0             179         26       0          0       +864.7      +1009.2
switch_mode     1             179         26       0          0       +875.7      +1032.3
regs            shared     70,535     15,495       0          0       +229.1        -38.4
switch          shared     37,360     10,606       0          0       +301.1        +76.2
eq              shared     39,492      7,735       0          0       +166.2         +1.6
select          shared      5,531      1,323       0          0       +333.6       +176.7
timebase        shared      7,816      1,682       0          0       +137.0       -377.2
llr_out         shared      7,938      1,833       6    479,232       +388.6       +195.6
chain glue      0           1,115         77       0          0
chain glue      1           1,115         77       0          0
top level                     246         66       0          0
total                   1,002,068    249,272     150  3,235,840
==============  ======  =========  =========  ======  =========  ===========  ===========

In the 50 ps build of commit dab8cc9 the 165 negative endpoints are mostly
outputs of 16x16 products and of the sums right behind them, where the
operand register and the Booth selects of one multiplier are the slow nets:

* the channel estimator's slope products, pass terms and pilot sums (81,
  39 in chain 0 and 42 in chain 1),
* the time base's integral and proportional products (18), whose worst
  endpoint, -377 ps, is the worst of the build,
* the loops' SNR test products, offset sums and delay speed (16),
* the ephemeris multiplier and delay ramp (14) and the acquisition's
  discriminator products and threshold compare (14),
* the resampler's Farrow taps, delay prediction and window flag (8), the
  derotator's products in chain 1 (7), the delay profile's path step and
  correlator (5) and the register file's metric error (2).

The time base's RTL has not changed since the build of commit 40d20a7, in
which its worst endpoint missed by less than 115 ps, and its layout meets
setup with 172 ps to spare at the WC corner. Area recovery builds these
multipliers differently from one build to the next.

The RTL keeps its stages short in these ways:

* No stage holds a multiplier whose operands are both wider than about 10
  bits. A 16x16 product is taken as two 16x8 halves in one stage and summed
  in the next. This holds in the Wiener FIR and its common phase, the FFT
  twiddles, every product of the equalizer, the ephemeris multiplier, the
  autocorrelator, the first-path threshold and the Farrow filter, whose
  Horner steps sum their three parts in the join stage. The derotator and
  the channel estimator's least-squares value join their halves in the
  stage that sums the products.
* A register that loads several multipliers is copied, one copy for each
  group, and the copies differ so that synthesis keeps them apart. The
  demapper's scale, ``uf`` and ``W`` have a copy per LLR bit that is zero
  where the bit is unused, and the autocorrelator's new and old terms read
  copies of their samples that are zero where the term is zero. The
  derotator's four products, the equalizer's cross products and squares,
  the second cosine product of each FFT twiddle and the channel estimator's
  least-squares products read copies that are zero in invalid slots, beats
  or entries. The ephemeris multiplier's digits read copies of the operand
  and of ``tau`` that load in different cycles. The Wiener phase factors
  and the preamble ramp factors, steady through a pass, have a second copy
  one stage behind the first. The register file decides each EVM axis with
  its own copy of the modulation.
* Wide adds are split into lanes, the upper lane a stage behind: the
  Wiener adder tree, the equalizer's 50-bit denominator and 51-bit LLR
  product, the ephemeris column sums, the channel estimator's vectoring
  CORDIC and the register file's frame sums.
* A selection in front of a multiplier is made a stage ahead and
  registered: the ephemeris operand and addend, the least-squares factors of
  the channel estimator's pass, and the amplitude of the MMSE weight.
* A control that loads every bit of a sum selects behind the adder, not in
  front of it. The register file's frame sums clear and add that way, and
  its discriminator sums clear a cycle late, together with their first
  term.
* A decision that feeds itself back selects values formed for every outcome
  while it is made. The resampler keeps its lag and the window flags of its
  next tag in registers formed for every step, the register file ranks the
  events before their capture register, and the acquisition's offset wrap
  registers its compares and both wrapped values before it selects.
* The channel estimator's least-squares value adds its rounding half in the
  sum of the products, so the last stage only shifts and saturates.

Unit notes
----------

Each unit has a note under ``doc/units`` with its formats, latency, error
cases and tests.
