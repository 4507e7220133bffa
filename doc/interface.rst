Interface specification
=======================

Cupola-OFDMRX has one clock, ``i_clk`` at 400 MHz, equal to the sample rate.
The sample input, the LLR output, the trace port and the APB4 register port
all run on it. The only asynchronous input is ``i_pps``. This note specifies
what is seen at the ports and in the registers, fully enough to verify the
block from. Where requests can meet on one address or resource, the outcome
is given in the section on collisions.

Ports
-----

========================  ====  =====  ==================================================
port                      dir   width  meaning
========================  ====  =====  ==================================================
``i_clk``                 in    1      clock, 400 MHz
``i_rst_n``               in    1      synchronous active-low reset of the whole block
``i_pps``                 in    1      GNSS pulse per second, asynchronous, rising edge
``i_rx_tvalid``           in    N      AXI4-Stream TVALID of the sample inputs (no TREADY),
                                         bit c for chain c
``i_rx_tdata``            in    32 N   sample words, word c for chain c, I in 15:0,
                                         Q in 31:16
``o_llr_tvalid``          out   1      AXI4-Stream TVALID of the LLR output
``i_llr_tready``          in    1      TREADY of the LLR output
``o_llr_tdata``           out   48     eight LLRs, LLR j in bits 6j+5:6j
``o_llr_tlast``           out   1      last beat of a symbol
``o_llr_tuser``           out   32     symbol, frame, modulation, drop flag, LLR count
``i_apb_psel``            in    1      APB4 PSEL
``i_apb_penable``         in    1      APB4 PENABLE
``i_apb_pwrite``          in    1      APB4 PWRITE
``i_apb_paddr``           in    16     APB4 PADDR, byte address
``i_apb_pwdata``          in    32     APB4 PWDATA
``i_apb_pstrb``           in    4      APB4 PSTRB, byte lane 0 is bits 7:0
``i_apb_pprot``           in    3      APB4 PPROT, ignored
``o_apb_pready``          out   1      APB4 PREADY
``o_apb_prdata``          out   32     APB4 PRDATA
``o_apb_pslverr``         out   1      APB4 PSLVERR
``o_irq``                 out   1      interrupt, active high level
``o_obs_valid``           out   1      equalized-symbol trace valid
``o_obs_data``            out   32     equalized symbol, I in 15:0, Q in 31:16, 1.0 = 4096
``o_obs_bin``             out   12     natural FFT bin n of the traced symbol
``o_obs_tag``             out   24     symbol tag {frame_gen, frame[15:0], symbol[6:0]}
``o_obs_chain``           out   1      chain of the traced symbol
========================  ====  =====  ==================================================

N is the top-level parameter ``RX_CHAINS``, 1 or 2 (section "Receive chains
and output selection"). Each sample input belongs to its chain, and
everything said below of the sample input holds for each of them.

Sample input
~~~~~~~~~~~~

The input is AXI4-Stream without TREADY, one complex sample per cycle at
most. I and Q are 16-bit two's complement. A cycle with ``i_rx_tvalid`` low
is a gap. The block inserts a zero sample in its place, so the time base and
the sample stream stay aligned, and counts it (``IN_GAP_COUNT``). While the
chain is disabled or in datapath reset every input cycle with
``i_rx_tvalid`` high is counted as dropped (``IN_DROP_COUNT``) and discarded.
A sample with I or Q at -32768 or 32767 is counted in ``IN_FULLSCALE_COUNT``.

LLR output
~~~~~~~~~~

The LLR output is AXI4-Stream with TREADY. A beat is transferred in a cycle
with ``o_llr_tvalid`` and ``i_llr_tready`` both high. One packet is one data
symbol, and ``o_llr_tlast`` marks its last beat. A beat carries eight 6-bit
two's-complement LLRs in the range -31 to 31. A positive LLR favours bit
value 0. LLRs are in bin order and, within a bin, in bit order with b0 first.
A symbol with ``data_bins`` data bins and ``q`` bits per bin has
``ceil(data_bins * q / 8)`` beats. Unused LLR slots of a partial last beat are
zero. Once TVALID is high it stays high, with the beat unchanged, until the
beat is transferred.

=======  ==========  ==========================================================
bits     field       meaning
=======  ==========  ==========================================================
6:0      symbol      symbol number in the frame, 1 to 127
22:7     frame       frame number modulo 2^16
24:23    modulation  0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
25       drop        set on every beat of the first delivered symbol after one
                     or more dropped symbols
28:26    count       number of valid LLRs in the beat minus 1
29       chain       chain of the symbol
31:30    zero
=======  ==========  ==========================================================

A symbol is admitted to the output FIFO only if the FIFO has room for all of
its beats. Otherwise it is dropped whole and counted in ``LLR_DROP_COUNT``.
A symbol that reaches the output with fewer data bins than its pilot phase
gives is discarded whole in the same way. The next delivered symbol carries
the drop flag in both cases. A symbol is released to the port only when all
of it is in the FIFO, so a packet is never cut. The trace port ``o_obs_*`` shows every data bin of
every demapped symbol, in bin order, without flow control. It is meant for
test and bring-up.

Times and formats
~~~~~~~~~~~~~~~~~

Every time in the register map is in the time-base unit T, an unsigned
64-bit Q48.16 count of nominal sample periods (1.0 = 2.5 ns). Times are
compared by their signed 64-bit difference, so T may wrap. A 64-bit value
is split into a ``_LO`` register (bits 31:0) and a ``_HI`` register
(bits 63:32).

========================  ============================================================
field                     format
========================  ============================================================
``TB_T``                  current T, Q48.16
``TB_EPOCH``              T given to the next PPS edge after a load command, Q48.16
``TB_LAST_ERROR``         stamp of the last evaluated PPS edge minus its expected time,
                          signed Q16.16, clipped
``TB_RATE_OFFSET``        rate word minus 1.0, signed, 2^-40 per cycle
``EPH_START``             segment start time, Q48.16
``EPH_DOPPLERk``          coefficient of tau^k, FCW units with 16 extra fraction bits
                          (2^-64 cycles per sample), signed
``EPH_DELAYk``            coefficient of tau^k, samples, signed Q24.40
``DEROT_PHASE``           NCO phase, unsigned, 2^-48 cycles
``TX_EPOCH``              T of TX sample 0, Q48.16
``RS_PREAMBLE_T``         predicted receive T of the first sample of the preamble that
                          acquisition follows (section "Acquisition"), Q48.16
``SW_TIME``               switch apply time, Q48.16, applied on the first sample with
                          T >= SW_TIME
``MET_ARRIVAL``           T of the frame's first path, Q48.16
``EVQ_T``                 T of the cycle in which the event was raised, Q48.16
========================  ============================================================

In the ephemeris polynomials ``tau = (T - start) / 2^24`` samples. The
segment's Doppler in FCW units is ``sum of EPH_DOPPLERk * tau^k`` and its
delay ``sum of EPH_DELAYk * tau^k``.

Receive chains and output selection
-----------------------------------

The block is built with ``RX_CHAINS`` receive chains, a parameter of the
top level that is 1 or 2 (default 2). Each chain holds ingest, the ephemeris
predictor, the derotator, the resampler, acquisition, the FFT, the channel
estimator, the delay profile, the tracking loops and its own receiver-mode
machine. One time base, one switch table, one register file, the output
selector, one equalizer and one LLR output serve every chain. The
single-chain build is the release-1.0 block. Its register offsets, events
and port behaviour are those of release 1.0, with the additions of this
section.

Chain c has its own sample input (element c of ``i_rx_tvalid`` and
``i_rx_tdata``), timestamped by the one time base, and its own register
window. Its enable, datapath reset, ephemeris segments, TX epoch, ZC root,
shadowed frame configuration, Wiener coefficients, acquisition, loop and
profile settings, counters and metric set are its own. A chain's reset,
mode change, loss of lock or switch never changes the state of the other
chain.

Output selection
~~~~~~~~~~~~~~~~

The selector sits between the chains' channel estimators and the shared
equalizer. It passes the data symbols of exactly one chain at a time to
the equalizer, and it decides per frame. The serving chain is 0 after
``i_rst_n``. A HANDOVER entry of the switch table (section "Switch table")
names a new serving chain and its time ``T_h`` (its ``SW_TIME``).

Every frame carries its commit time C, the T at which its resampler
interpolates its first TX sample (the commit time of ``MET_ARRIVAL``). A
frame belongs to the serving chain by its T when

* no HANDOVER has been applied since ``i_rst_n`` and the frame's chain is
  chain 0, or
* ``C - T_h >= 0`` (signed 64-bit difference) and the frame's chain is the
  chain named by the last applied HANDOVER, or
* ``C - T_h < 0`` and the frame's chain is the serving chain from before
  that HANDOVER.

A frame of a chain is in flight from the commit of its first sample at the
resampler (the commit pulse of section "Per-frame configuration") until
one of these ends:

* the last bin of its symbol 127 leaves the selector,
* a symbol of a later frame of the same chain reaches the selector,
* it is cut, that is its chain re-anchors (a commit pulse inside the
  frame), applies a BEAM or SATELLITE switch, enters the datapath reset,
  is disabled, or leaves TRACK.

A re-anchor commit cuts the chain's frames and starts a new frame in
flight, whose C is the commit time of the re-anchor. Within one cycle the
selector takes a HANDOVER first, then the cuts, then the commits and last
the symbols and their decisions, so a symbol never belongs to a frame
committed in the same cycle.

Every symbol that a chain's FFT delivers reaches the selector with the
channel estimator's pass, in every mode, with its demap flag clear where it
is not demapped. The pass decision is taken when the first data symbol of
the frame (the first symbol with a number from 1 to 127) reaches the
selector. The frame
is passed if, at that moment,

* its chain is in TRACK,
* it belongs to the serving chain by its T, and
* no frame of the other chain blocks it. A frame of the other chain blocks
  while it is in flight and either passed, or not yet decided, belonging to
  the serving chain by its T and with an earlier C.

A passed frame blocks even when a later HANDOVER has made it no longer
belong (two HANDOVER entries within one frame), so two chains never reach
the equalizer at once.

Otherwise the frame is refused whole. A passed frame's data symbols go to
the equalizer until the frame ends. A refused frame's symbols go nowhere.
The preamble never reaches the equalizer. Within a passed frame a symbol
that the channel estimator does not demap (its comb is not valid) is not
passed, as in release 1.0.

A frame refused only because of the third condition is counted in its
chain's ``SEL_REFUSED_COUNT`` and raises FRAME_REFUSED. A passed frame that
is cut is counted in its chain's ``SEL_CUT_COUNT`` and raises FRAME_CUT,
and the symbols that it delivered stay delivered. A cut that falls inside a
symbol stops that symbol at the selector, and the LLR output discards the
partial symbol without counting it as dropped. ``SEL_PASSED_COUNT``
counts the passed frames. A frame that is refused for another reason, or
cut before its decision, is not counted.

So when the new chain's first frame starts after the old chain's last frame
has ended at the terminal, no frame is lost. When the two overlap, the new
chain's frame is refused, because the old one has the earlier C, and the
next frame of the new chain is passed. The exact condition is the one at the
selector: the new frame is refused when its first data symbol arrives while
the old frame is still in flight, so an overlap shorter than about one
symbol (plus the difference of the two backoffs and latencies) loses no
frame either. The order in which the two chains'
first data symbols reach the selector (their backoffs and latencies differ)
does not change the outcome.

A HANDOVER is applied on the first sample with ``T >= T_h``. It raises
SW_APPLIED with the new chain in the cycle of that sample, and the selector
takes it two cycles later: SERVING, ``SEL_HANDOVER_T`` and
``SEL_HANDOVER_COUNT`` change then. If the new chain is not in TRACK in the
cycle of the applied sample the HANDOVER still applies, and
HANDOVER_NOT_READY is raised with the new chain two cycles after
SW_APPLIED. The chain's frames are then passed from its first frame at or after
``T_h`` whose first data symbol finds it in TRACK. A HANDOVER naming the
chain that already serves applies and changes nothing else: it raises no
HANDOVER_NOT_READY and keeps T_h and the chain from before.

The selector hands the chain index on with every symbol, so the equalizer
and the LLR output use that chain's per-frame configuration table. TUSER
bit 29 carries the chain. The equalizer computes the trace, and with it
``MET_EVM_ERR`` and ``MET_EVM_REF``, only for passed symbols, so a chain
that does not serve reports zero EVM. The trace port shows the chain in
``o_obs_chain``.

The equalizer, the selector and the LLR output are shared and are reset by
``i_rst_n`` only. Every symbol in the LLR FIFO keeps its chain. A chain's
datapath reset, its disable (ENABLE low) and any mode change of the chain
discard that chain's symbols that have not started at the port. A packet
that has started finishes through TLAST, and the other chain's symbols are
untouched. The drop flag marks the first delivered symbol after one or more
dropped symbols, whatever their chain, and the sink tells whose symbol was
lost from the LLR_DROP event, which carries the dropped symbol's chain.

Register windows
~~~~~~~~~~~~~~~~

Chain c's registers lie in a window at byte offset ``c * 0x1000``. The
window of every chain has the same layout: the registers of the sections
below that are marked "chain" in their section heading table. The common
block holds the registers marked "common". It lies in the first 4 KB page at
offsets that the window layout leaves free, so chain 0's window and the
common block together give the release-1.0 map.

==================================  ======  =========================================
section                             block   registers
==================================  ======  =========================================
Global control and status           both    ``ID`` common, the others chain
Time base                           common  ``TB_*``
Ingest                              chain   ``IN_*``
Ephemeris                           chain   ``EPH_*``
Derotator                           chain   ``DEROT_*``
Resampler and TX epoch              chain   ``TX_EPOCH_*``, ``RS_*``
Per-frame configuration             chain   ``FRAME_*``
Channel estimator                   chain   ``WIENER_*``, ``CH_*``
FFT and LLR output                  chain   ``FFT_*``, ``LLR_*``
Acquisition                         chain   ``ACQ_*``
Delay profile                       chain   ``PROF_*``
Tracking loops                      chain   ``LOOP_*`` to ``TL_OFFSET``, ``HOLDOVER_TIMEOUT``
Switch table                        common  ``SW_*``
Event FIFO                          common  ``EVQ_*``
Output selection registers          both    ``SEL_STATUS`` common, ``SEL_HANDOVER_*`` common, the others chain
Per-frame metrics                   chain   ``MET_*``
==================================  ======  =========================================

An access to an offset of the common block in any window other than chain
0's, or to the window of a chain that the build does not have, is an
access to an unmapped address and completes with PSLVERR. In the
single-chain build every address from 0x1000 up is therefore unmapped.

``LLR_DROP_COUNT`` and ``LLR_SYMBOL_COUNT`` count the symbols of the
window's chain. The three time-base bits of ``STATUS`` (TB_LOCKED,
PPS_MISSING, TB_HOLDOVER) show the one time base in every window.

The interrupt registers (``ERR_STATUS``, ``ERR_ENABLE``, ``EVT_STATUS``,
``EVT_ENABLE``) are per window. A bit whose source is a chain unit is set in
that chain's window. The bits whose source is common (ERR_STATUS
PPS_MISSING, PPS_OUTLIER, SW_REJECTED and EVQ_OVERFLOW, EVT_STATUS
EPOCH_LOADED, EVQ_NOT_EMPTY and EVQ_LEVEL) are set in chain 0's window only,
and read zero in the others. SW_APPLIED is set in the window of the applied
entry's chain. ``o_irq`` is the OR of every window's enabled bits.

Events name their chain in ``EVQ_CODE`` bits 9:8. Events of the time base
and the switch table's command results (SW_REJECTED, SW_CANCELLED,
SEG_DISCARDED) carry chain 0, and their masks name the entries. SW_APPLIED
carries the chain named by the applied entry, and every other event the
chain that raised it. Events raised in one cycle enter the FIFO in
increasing code order, and within one code chain 0 first.

Output selection registers
~~~~~~~~~~~~~~~~~~~~~~~~~~

======  ===================  ======  ===========  ====  ==========================================
offset  name                 access  reset        impl  fields
======  ===================  ======  ===========  ====  ==========================================
0x4C0   SEL_CUT_COUNT        RO      0x00000000   yes   passed frames of the chain that were cut
0x4C4   SEL_REFUSED_COUNT    RO      0x00000000   yes   frames of the chain refused for an
                                                        earlier frame of the other chain
0x4C8   SEL_PASSED_COUNT     RO      0x00000000   yes   passed frames of the chain
0x7C0   SEL_STATUS           RO      0x00000000   yes   [0] SERVING, [8] PASSING,
                                                        [9] PASSING_CHAIN
0x7C4   SEL_HANDOVER_T_LO    RO      0x00000000   yes   T_h of the last HANDOVER that moved
                                                        the serving chain, bits 31:0,
                                                        snapshot of the high half
0x7C8   SEL_HANDOVER_T_HI    RO      0x00000000   yes   bits 63:32 from the snapshot
0x7CC   SEL_HANDOVER_COUNT   RO      0x00000000   yes   applied HANDOVER entries
======  ===================  ======  ===========  ====  ==========================================

The three counters at 0x4C0 to 0x4C8 are chain registers and the others are
common. All of them are cleared by ``i_rst_n`` only. SERVING is the serving
chain. PASSING is set while a passed frame is in flight, and PASSING_CHAIN
is its chain. ``SEL_HANDOVER_COUNT`` counts every applied HANDOVER,
including one that names the serving chain.

Register access
---------------

The register port is an APB4 slave on ``i_clk``. Registers are 32 bits wide
at word addresses. ``PADDR[1:0]`` is ignored. ``PPROT`` is ignored, and every
access is allowed whatever its protection type.

* A write completes with no wait state: PREADY is high in the first access
  cycle. The register takes the new value at the end of that cycle.
* A read completes with exactly one wait state: PREADY is low in the first
  access cycle and high in the second. PRDATA is the register's value in the
  first access cycle.
* PSLVERR is high with PREADY for an access to an unmapped address, for a
  write to an RO register, for a write of ``DEROT_CMD`` while its chain's
  datapath reset is in effect, and for a write of ``SW_CMD`` while the
  datapath reset of the chain that ``SW_CFG`` names is in effect (see
  Resets). A write
  that completes with PSLVERR changes nothing. A read with PSLVERR returns
  zero.
* PSTRB selects the byte lanes that a write changes. A byte lane whose PSTRB
  bit is low keeps its old value on RW registers and counts as zero on W1C
  and command (WO) registers. A write with PSTRB zero therefore changes
  nothing. The PSLVERR cases apply whatever PSTRB holds. A write of
  ``WIENER_DATA`` without both PSTRB[1:0] high neither writes the
  coefficient memory nor increments ``WIENER_ADDR``.
* A read of a WO register returns zero without error. Reserved bits read
  zero and ignore writes.

Access types: RW read and write, RO read only, W1C read, write 1 to clear,
WO write only command (each written 1 acts once, the register holds nothing).

Register map
------------

Offsets are byte offsets from the block's base. Every counter is 32 bits,
unsigned and saturates at 2^32 - 1 in its unit. The counters of the time
base, ingest, the switch table, the output selector and the LLR output are
cleared only by ``i_rst_n``. Those of the derotator, resampler, FFT and
channel estimator are also cleared by the chain's datapath reset, and so are
the counters of acquisition and the tracking loops. Fields not listed are
reserved. The column "impl" is
"yes" for every register of this version.

Global control and status
~~~~~~~~~~~~~~~~~~~~~~~~~

======  ==============  ======  ===========  ====  ==============================================
offset  name            access  reset        impl  fields
======  ==============  ======  ===========  ====  ==============================================
0x000   ID              RO      0x43550001   yes   block identifier and version
0x004   CTRL            RW      0x00000000   yes   [0] ENABLE, [1] DP_RESET, [2] ACQ_BYPASS
0x008   STATUS          RO      0x00001000   yes   [2:0] MODE, [3] COMB_VALID, [4] TB_LOCKED,
                                                   [5] PPS_MISSING, [6] TB_HOLDOVER,
                                                   [7] EPH_ACTIVE, [8] EPH_PENDING,
                                                   [9] DP_RESET_ACTIVE, [10] FREQ_LOCKED,
                                                   [11] TIMING_LOCKED, [12] SERVING
0x00C   ERR_STATUS      W1C     0x00000000   yes   [15:0] sticky error bits, table below
0x010   ERR_ENABLE      RW      0x00000000   yes   [15:0] interrupt enable per ERR_STATUS bit
0x014   EVT_STATUS      W1C     0x00000000   yes   [11:0] sticky and level event bits, table below
0x018   EVT_ENABLE      RW      0x00000000   yes   [11:0] interrupt enable per EVT_STATUS bit
======  ==============  ======  ===========  ====  ==============================================

MODE uses the receiver-mode codes: 0 DISABLED, 1 ACQUIRE, 2 SYNC, 3 TRACK,
4 HOLDOVER. DP_RESET_ACTIVE is high while the datapath reset is in effect.
FREQ_LOCKED and TIMING_LOCKED are the lock flags of ``LOOP_STATUS``, each
from its own loop's detector. SERVING is set while the window's chain is the
serving chain of the output selector, so ``STATUS`` resets to 0x00001000 in
chain 0's window and to zero in the others.

``o_irq`` is ``OR(ERR_STATUS & ERR_ENABLE) | OR(EVT_STATUS & EVT_ENABLE)``,
registered, so it rises one cycle after the sticky bit or the enable bit is
set and falls one cycle after the last enabled bit is cleared.

===  ====================  ====  ==============================================================
bit  ERR_STATUS field      impl  set when
===  ====================  ====  ==============================================================
0    SEG_REJECTED          yes   the ephemeris rejects an armed segment (late or refused ARM)
1    PPS_MISSING           yes   the time base reports a missing PPS edge
2    PPS_OUTLIER           yes   the time base rejects a PPS edge outside its window
3    GAP                   yes   ``IN_GAP_COUNT`` changes
4    DROP                  yes   ``IN_DROP_COUNT`` changes
5    DEROT_SAT             yes   ``DEROT_SAT_COUNT`` changes
6    FFT_SAT               yes   ``FFT_SAT_COUNT`` changes
7    FFT_DISCARD           yes   ``FFT_DISCARD_COUNT`` changes
8    RESAMP_WINDOW         yes   ``RS_WINDOW_ERROR_COUNT`` changes
9    CHEST_OVERRUN         yes   ``CH_OVERRUN_COUNT`` changes
10   LLR_DROP              yes   ``LLR_DROP_COUNT`` changes
11   SW_REJECTED           yes   a switch command is rejected (event 0x0A)
12   ACQ_FAIL              yes   acquisition fails on a frame (event 0x0D)
13   LOCK_LOST             yes   loss of lock moves TRACK to HOLDOVER (event 0x0E)
14   HOLDOVER_TIMEOUT      yes   the holdover timeout expires (event 0x0F)
15   EVQ_OVERFLOW          yes   the event FIFO drops one or more events
===  ====================  ====  ==============================================================

A bit set from a counter change is set two cycles after the counter's new
value appears at the unit's port, and only if the new value is not zero, so
a counter cleared by the datapath reset sets nothing. A counter that has
saturated sets no further bits. A bit set from a unit's event is set two
cycles after the unit raises the event.

===  ====================  ====  ==============================================================
bit  EVT_STATUS field      impl  set when
===  ====================  ====  ==============================================================
0    MODE_CHANGE           yes   the receiver mode changes (not by a reset)
1    EPOCH_LOADED          yes   the time base loads ``TB_EPOCH`` at a PPS edge
2    SEG_ACTIVATED         yes   a pending ephemeris segment becomes active
3    SEG_EXPIRED           yes   the ephemeris reports that the active segment has expired
4    SW_APPLIED            yes   a scheduled switch is applied (event 0x09)
5    ACQ_DONE              yes   acquisition succeeds (event 0x0C)
6    METRICS_READY         yes   a new per-frame metric set is latched
7    EVQ_NOT_EMPTY         yes   the event FIFO holds an entry (level)
8    EVQ_LEVEL             yes   ``EVQ_LEVEL`` is not zero and ``EVQ_STATUS.COUNT`` is at least
                                 ``EVQ_LEVEL`` (level)
9    FRAME_CUT             yes   a passed frame of the chain is cut (event 0x12)
10   FRAME_REFUSED         yes   a frame of the chain is refused for an earlier frame of the
                                 other chain (event 0x13)
11   HANDOVER_NOT_READY    yes   a HANDOVER to the chain finds it outside TRACK (event 0x14)
===  ====================  ====  ==============================================================

EVQ_NOT_EMPTY and EVQ_LEVEL are not sticky. They show the event FIFO in the
cycle of the read, a write of 1 does not clear them, and they enter ``o_irq``
like the sticky bits. METRICS_READY is set two cycles after the new live set
can be read.

Time base
~~~~~~~~~

======  ==================  ======  ===========  ====  ==========================================
offset  name                access  reset        impl  fields
======  ==================  ======  ===========  ====  ==========================================
0x100   TB_EPOCH_LO         RW      0x00000000   yes   epoch bits 31:0
0x104   TB_EPOCH_HI         RW      0x00000000   yes   epoch bits 63:32
0x108   TB_CMD              WO      0x00000000   yes   [0] LOAD_EPOCH
0x10C   TB_KP               RW      0x0000ABCC   yes   [15:0] proportional gain
0x110   TB_KI               RW      0x0000ABCC   yes   [15:0] integral gain
0x114   TB_PPS_WINDOW       RW      0x00000040   yes   [15:0] accepted edge distance, cycles
0x118   TB_GOOD_EDGES       RW      0x00000003   yes   [3:0] good edges to leave holdover
0x120   TB_T_LO             RO      0x00000000   yes   T bits 31:0, snapshot of TB_T_HI
0x124   TB_T_HI             RO      0x00000000   yes   T bits 63:32 from the snapshot
0x128   TB_STATUS           RO      0x00000000   yes   [0] LOCKED, [1] PPS_MISSING, [2] HOLDOVER
0x12C   TB_PPS_COUNT        RO      0x00000000   yes   accepted PPS edges
0x130   TB_OUTLIER_COUNT    RO      0x00000000   yes   rejected PPS edges
0x134   TB_MISSING_COUNT    RO      0x00000000   yes   missing PPS edges
0x138   TB_LAST_ERROR       RO      0x00000000   yes   signed Q16.16
0x13C   TB_RATE_OFFSET      RO      0x00000000   yes   signed, 2^-40 per cycle
======  ==================  ======  ===========  ====  ==========================================

An edge needs a low sample of ``i_pps`` after ``i_rst_n``, so a pulse that
is still high when the reset ends is no edge. The first edge after
``i_rst_n`` sets the reference and counts in ``TB_PPS_COUNT``. The next
edge measures the frequency. Within 50,000 samples of one second after the
reference it sets the rate and locks the time base, and otherwise it is an
outlier and becomes the new reference.
Once locked, the time base expects the next edge one
nominal second (400,000,000 samples of T) after the last. An edge within
``TB_PPS_WINDOW`` samples of the expected time is good and counts in
``TB_PPS_COUNT``. An edge farther away is an outlier. It counts in
``TB_OUTLIER_COUNT``, raises PPS_OUTLIER and is otherwise ignored. When T
passes the expected time plus the window without an edge, the edge is
missing. It counts in ``TB_MISSING_COUNT``, raises PPS_MISSING, sets
PPS_MISSING and HOLDOVER in ``TB_STATUS`` and freezes the rate. PPS_MISSING
clears at the next good edge. HOLDOVER clears, and the loop resumes, after
``TB_GOOD_EDGES`` good edges in a row (0 counts as 1). An outlier or a
missing edge restarts that count.

The time base evaluates one edge at a time, in 13 cycles, and decides
whether it is good or an outlier in the fourth of them. An edge that
arrives while another is evaluated waits, with its own stamp, and its
evaluation starts in the cycle after the other's ends. An edge that arrives
while another one waits is dropped without evaluation. It counts as an outlier and raises
PPS_OUTLIER with data zero, which no evaluated outlier carries, because its
error lies outside the window. An edge that falls in one of the seven
cycles after a load edge is dropped in the same way, because T reads the
loaded epoch only from the eighth cycle and the edge's stamp lies on the
time line that the load leaves. When a dropped edge and an evaluated outlier
fall in one cycle, ``TB_OUTLIER_COUNT`` grows by two and one PPS_OUTLIER is
raised, with the evaluated edge's error. ``TB_LAST_ERROR`` is the error of
the last evaluated edge, good or outlier, and a dropped edge leaves it
unchanged.

LOAD_EPOCH copies ``TB_EPOCH`` into a load register that the time base takes
at its next PPS edge, so a later write of ``TB_EPOCH`` does not change a
load already commanded. An edge that only sets the reference (the first
edge after ``i_rst_n``, or the first after a missing edge during frequency
acquisition) does not take the load, and the next edge does. The edge that
takes the load is accepted whatever its distance from the expected edge. It
counts in ``TB_PPS_COUNT`` and never as an outlier, so a load also recovers
a time base whose edges have left the window. The next edge is expected one
second after the load edge. EPOCH_LOADED is raised in the sixth cycle after
the load edge's cycle, so its stamp is T of that cycle on the time line that
the load leaves. A load edge during frequency acquisition that lies more
than 50,000 samples from its expected time does not lock the time base.
The time base then loads the epoch plus one second (400,000,000 samples) at
the next edge by itself, so the edge that sets the rate keeps T on the
loaded time line. That load raises EPOCH_LOADED and is accepted like
a commanded one, so an edge that again misses the range repeats it. A
LOAD_EPOCH written before that edge replaces it, and a missing edge, which
restarts the acquisition, cancels it.

When edges wait, the follow-on load goes to the first edge that arrives
after the sixth of the load edge's 13 cycles and is not dropped, whether
that edge waits or not. When the load edge is evaluated as it arrives,
every edge that arrives before its sixth cycle ends is one of the seven
dropped ones, so the first edge after the load edge that is not dropped
takes the follow-on load. When the load edge
itself waited, another edge can arrive by its sixth cycle and wait behind
it. That edge is judged first, as an ordinary edge, and the next one takes
the follow-on load. If the waiting edge took a LOAD_EPOCH, that load wins
and no follow-on load is armed.

The edge falls in the cycle at whose end ``i_pps`` is first sampled high,
and T of that cycle is its stamp. A LOAD_EPOCH whose ``TB_CMD`` write
completes in the cycle before that one or later is written after the edge,
and one that completes two cycles before it or earlier is taken at that
edge. A LOAD_EPOCH written while an earlier load is being taken, from the
load edge until T reads the loaded epoch, is kept. The load in progress
completes with its own value and raises its own EPOCH_LOADED, and the new
command is taken at the next edge that can take a load, like any LOAD_EPOCH
written after the load edge. It uses the ``TB_EPOCH`` value at the command,
and it wins over a follow-on load, which is then not armed.

In holdover the load edge is a good edge: it clears PPS_MISSING and counts
as the first of the ``TB_GOOD_EDGES`` good edges that end the holdover, so
with ``TB_GOOD_EDGES`` at 1 (or 0) the load edge itself ends it. The gain formats are in the time-base unit note.
The reset values above are the register file's and are the ones the time
base must work with.

Ingest
~~~~~~

======  ==================  ======  ===========  ====  ==========================================
offset  name                access  reset        impl  fields
======  ==================  ======  ===========  ====  ==========================================
0x180   IN_GAP_COUNT        RO      0x00000000   yes   gap cycles while accepting
0x184   IN_DROP_COUNT       RO      0x00000000   yes   samples dropped while not accepting
0x188   IN_FULLSCALE_COUNT  RO      0x00000000   yes   full-scale samples
======  ==================  ======  ===========  ====  ==========================================

Ephemeris
~~~~~~~~~

The staging registers hold one segment. ARM copies them into the pending
bank of the ephemeris, which activates the segment on the first sample with
``T >= EPH_START``. An ARM whose start is not at least 65,536 samples
(``MIN_LEAD``) ahead of T is rejected whole.

The pending segment fires in the cycle after the cycle of the first sample
with ``T >= EPH_START``, so an ARM or CANCEL whose write completes in that
sample's cycle comes in the fire cycle (section "Collisions and
ordering"), and one whose write completes a cycle earlier finds the segment
still armed. SEG_ACTIVATED is raised, and ``EPH_STATUS`` ACTIVE_VALID is
set, three cycles after the sample's cycle.

======  ==================  ======  ===========  ====  ==========================================
offset  name                access  reset        impl  fields
======  ==================  ======  ===========  ====  ==========================================
0x200   EPH_START_LO        RW      0x00000000   yes   start bits 31:0
0x204   EPH_START_HI        RW      0x00000000   yes   start bits 63:32
0x208   EPH_DOPPLER0_LO     RW      0x00000000   yes   c0 bits 31:0
0x20C   EPH_DOPPLER0_HI     RW      0x00000000   yes   c0 bits 63:32
0x210   EPH_DOPPLER1_LO     RW      0x00000000   yes   c1 bits 31:0
0x214   EPH_DOPPLER1_HI     RW      0x00000000   yes   c1 bits 63:32
0x218   EPH_DOPPLER2_LO     RW      0x00000000   yes   c2 bits 31:0
0x21C   EPH_DOPPLER2_HI     RW      0x00000000   yes   c2 bits 63:32
0x220   EPH_DOPPLER3_LO     RW      0x00000000   yes   c3 bits 31:0
0x224   EPH_DOPPLER3_HI     RW      0x00000000   yes   c3 bits 63:32
0x228   EPH_DELAY0_LO       RW      0x00000000   yes   d0 bits 31:0
0x22C   EPH_DELAY0_HI       RW      0x00000000   yes   d0 bits 63:32
0x230   EPH_DELAY1_LO       RW      0x00000000   yes   d1 bits 31:0
0x234   EPH_DELAY1_HI       RW      0x00000000   yes   d1 bits 63:32
0x238   EPH_DELAY2_LO       RW      0x00000000   yes   d2 bits 31:0
0x23C   EPH_DELAY2_HI       RW      0x00000000   yes   d2 bits 63:32
0x240   EPH_DELAY3_LO       RW      0x00000000   yes   d3 bits 31:0
0x244   EPH_DELAY3_HI       RW      0x00000000   yes   d3 bits 63:32
0x248   EPH_CMD             WO      0x00000000   yes   [0] ARM, [1] CANCEL
0x24C   EPH_STATUS          RO      0x00000000   yes   [0] ACTIVE_VALID, [1] PENDING_ARMED
======  ==================  ======  ===========  ====  ==========================================

A write with both ARM and CANCEL set acts as CANCEL alone.

An epoch load moves the ephemeris output with T. The output follows the
loaded time line from the load's first sample when LOAD_EPOCH completes at
least 1,024 cycles before the edge that takes it, no segment is armed,
cancelled, activated or loaded by a switch in those cycles, and no other
load is taken in the 2,048 cycles before that edge. The time base's
follow-on load, whose epoch is armed with the load edge before it, is
followed in the same way when its edge comes the expected second later.

After any other load the output can still follow the old time line for a
while. Where T steps by 0.5 to 1.5 samples from one sample to the next, the
resampler's limits for an unbroken stream, the output is used as it is.
It then differs from the loaded line by the change of the delay and
Doppler over less than half a sample, and a chain in TRACK goes on without
a re-anchor, as after an early command. A larger step breaks the
resampler's stream, which re-anchors it in any case. The chain then marks
the ephemeris output internally, from the load's first sample until the
output follows the loaded line. The mark lasts at most 768 samples if no
segment is armed or cancelled meanwhile. No unit anchors on a marked
sample, and the resampler re-anchors once, on the loaded line, when its
interpolation window no longer holds a marked sample. A marked sample is
interpolated only where the resampler's stream has no break, which takes a
gap of lost samples that the load's step makes up. A load commanded late
therefore costs a chain what the same load commanded early costs, that is
nothing for a step below half a sample and one re-anchor
(``RS_ANCHOR_COUNT``) otherwise.

Derotator
~~~~~~~~~

======  ==================  ======  ===========  ====  ==========================================
offset  name                access  reset        impl  fields
======  ==================  ======  ===========  ====  ==========================================
0x280   DEROT_PHASE_LO      RW      0x00000000   yes   phase bits 31:0
0x284   DEROT_PHASE_HI      RW      0x00000000   yes   [15:0] phase bits 47:32
0x288   DEROT_CMD           WO      0x00000000   yes   [0] LOAD_PHASE
0x28C   DEROT_SAT_COUNT     RO      0x00000000   yes   saturated output samples
======  ==================  ======  ===========  ====  ==========================================

LOAD_PHASE sets the NCO phase to ``DEROT_PHASE`` on one sample, the one
commanded step of the phase.

Resampler and TX epoch
~~~~~~~~~~~~~~~~~~~~~~

======  =====================  ======  ===========  ====  =======================================
offset  name                   access  reset        impl  fields
======  =====================  ======  ===========  ====  =======================================
0x2C0   TX_EPOCH_LO            RW      0x00000000   yes   TX epoch bits 31:0
0x2C4   TX_EPOCH_HI            RW      0x00000000   yes   TX epoch bits 63:32
0x2C8   RS_SKIP_COUNT          RO      0x00000000   yes   skipped input slots
0x2CC   RS_OMIT_COUNT          RO      0x00000000   yes   omitted prefix samples
0x2D0   RS_ANCHOR_COUNT        RO      0x00000000   yes   re-anchors
0x2D4   RS_WINDOW_ERROR_COUNT  RO      0x00000000   yes   FFT windows that could not be kept whole
0x2D8   RS_PREAMBLE_T_LO       RO      0x00000000   yes   bits 31:0, snapshot of RS_PREAMBLE_T_HI
0x2DC   RS_PREAMBLE_T_HI       RO      0x00000000   yes   bits 63:32 from the snapshot
======  =====================  ======  ===========  ====  =======================================

The resampler uses a working copy of ``TX_EPOCH``. The copy follows the
register while the chain is disabled (ENABLE low or the datapath reset in
effect) and holds while the chain runs, so the host sets the epoch before it
enables the chain. A write while the chain runs takes effect at the next
disable. A switch that carries an epoch loads it at the switch.

Per-frame configuration
~~~~~~~~~~~~~~~~~~~~~~~

The per-frame fields are shadowed. Host writes land in the shadow
(``FRAME_CFG0``, ``FRAME_CFG1``). The resampler pulses a commit with the
first TX-grid sample it emits of every frame (sample 0 of symbol 0, or the
next emitted sample if a window error dropped it) and with the first sample
after a re-anchor. In that cycle the register file copies the shadow into
entry ``o_commit_gen`` of the two-entry table that the later units read. While the chain is disabled both entries follow the shadow, one
cycle behind it.

======  ==================  ======  ===========  ====  ==========================================
offset  name                access  reset        impl  fields
======  ==================  ======  ===========  ====  ==========================================
0x300   FRAME_CFG0          RW      0x00010000   yes   [1:0] MODULATION, [4] WIENER_SET,
                                                       [26:16] ZC_ROOT
0x304   FRAME_CFG1          RW      0x00200040   yes   [11:0] LLR_SCALE, [24:16] BACKOFF
0x308   FRAME_TAB0_CFG0     RO      0x00010000   yes   table entry 0, layout of FRAME_CFG0
0x30C   FRAME_TAB0_CFG1     RO      0x00200040   yes   table entry 0, layout of FRAME_CFG1
0x310   FRAME_TAB1_CFG0     RO      0x00010000   yes   table entry 1, layout of FRAME_CFG0
0x314   FRAME_TAB1_CFG1     RO      0x00200040   yes   table entry 1, layout of FRAME_CFG1
======  ==================  ======  ===========  ====  ==========================================

The defaults are QPSK, ZC root 1, Wiener set 0, LLR scale 64 (1.0 in
unsigned Q6.6) and backoff 32. The register file does not check the
fields. The host keeps ZC_ROOT in 1 to 1600 and BACKOFF below 512.

Channel estimator
~~~~~~~~~~~~~~~~~

======  ==================  ======  ===========  ====  ==========================================
offset  name                access  reset        impl  fields
======  ==================  ======  ===========  ====  ==========================================
0x400   WIENER_ADDR         RW      0x00000000   yes   [9:0] coefficient address
0x404   WIENER_DATA         WO      0x00000000   yes   [15:0] coefficient word
0x408   CH_DISC_TAG         RO      0x00000000   yes   [6:0] SYMBOL, [22:7] FRAME, [23] FRAME_GEN,
                                                       [24] PREAMBLE, [31] VALID
0x40C   CH_CPE              RO      0x00000000   yes   CPE, 2^-16 cycles, sign-extended
0x410   CH_TIMING           RO      0x00000000   yes   timing discriminator, Q8.8 samples,
                                                       sign-extended
0x414   CH_NVAR             RO      0x00000000   yes   noise variance
0x418   CH_PILOT_POWER      RO      0x00000000   yes   pilot power
0x41C   CH_OVERRUN_COUNT    RO      0x00000000   yes   estimator overruns
======  ==================  ======  ===========  ====  ==========================================

A write of ``WIENER_DATA`` with PSTRB[1:0] both high writes its low 16 bits
to coefficient address ``WIENER_ADDR`` of the channel estimator, one cycle
after the APB access, and then increments ``WIENER_ADDR`` (1023 wraps to
0). The coefficient layout is in the channel estimator's unit note.

The measurement registers show the last discriminator set that the channel
estimator delivered. Reading ``CH_DISC_TAG`` copies the current set into a
read bank and returns its tag. ``CH_CPE`` to ``CH_PILOT_POWER`` read from the
bank, so reading the tag first and the others after it gives one symbol's
set. VALID is set once the first set has been received after ``i_rst_n``.

FFT and LLR output
~~~~~~~~~~~~~~~~~~

======  ==================  ======  ===========  ====  ==========================================
offset  name                access  reset        impl  fields
======  ==================  ======  ===========  ====  ==========================================
0x440   FFT_SAT_COUNT       RO      0x00000000   yes   saturated butterfly outputs
0x444   FFT_DISCARD_COUNT   RO      0x00000000   yes   windows and inverse blocks dropped
0x480   LLR_DROP_COUNT      RO      0x00000000   yes   symbols dropped whole
0x484   LLR_SYMBOL_COUNT    RO      0x00000000   yes   symbols delivered
======  ==================  ======  ===========  ====  ==========================================

Acquisition
~~~~~~~~~~~

======  ==================  ======  ===========  ====  ==========================================
offset  name                access  reset        impl  fields
======  ==================  ======  ===========  ====  ==========================================
0x500   ACQ_WINDOW          RW      0x000003E8   yes   [9:0] W in samples, values above 1000
                                                       act as 1000
0x504   ACQ_AC_THRESHOLD    RW      0x00004CCD   yes   [15:0] thr of ``|P|^2 >= thr * R^2``,
                                                       unsigned Q1.15
0x508   ACQ_PEAK_THRESHOLD  RW      0x00004000   yes   [15:0] peak over mean of the CIR,
                                                       unsigned Q8.8
0x50C   ACQ_AGREE_TOL       RW      0x00000010   yes   [9:0] peak and plateau agreement, samples
0x510   ACQ_STATUS          RO      0x00000000   yes   [0] BUSY, [1] LAST_OK
0x514   ACQ_CFO             RO      0x00000000   yes   last measured CFO, signed, 2^-40 cycles
                                                       per sample
0x518   ACQ_TIMING          RO      0x00000000   yes   last timing offset, signed Q16.16 samples
0x51C   ACQ_FAIL_COUNT      RO      0x00000000   yes   failed attempts
0x520   ACQ_SUCCESS_COUNT   RO      0x00000000   yes   successful attempts
0x524   ACQ_FP_THRESHOLD    RW      0x00001000   yes   [15:0] first-path fraction of the CIR
                                                       peak, unsigned Q0.16
======  ==================  ======  ===========  ====  ==========================================

The acquisition algorithm is in the waveform and receiver algorithm
specification, section "Arrival time and acquisition". A preamble is
predicted only once the resampler has re-anchored after an enable, a switch
or the datapath reset. The prediction (``RS_PREAMBLE_T``)
names the next frame, except after a re-anchor. The resampler's first sample
after a re-anchor is TX sample ``ceil(u) + 64`` of the re-anchored slot, and
its first prediction names the first frame whose predicted start lies at
most 1,000 samples, the widest gate, before ``ceil(u)``. It keeps that frame
until its preamble has passed, even when the frame started before the
re-anchored sample or before the prediction was ready. When the frame's
preamble FFT window (samples ``512 - B`` to ``4607 - B`` of symbol 0, with B
the BACKOFF of the table entry of the frame's parity) starts before the
resampler's first sample, the FFT takes the window with the samples before
that one as zeros. Such a partial window serves the acquisition only and
never initializes the comb. An attempt starts on a preamble predicted more
than 512 samples ahead of T. When acquisition has waited in ACQUIRE or
HOLDOVER without a prediction, as after an enable or a switch, it also
starts on the first prediction that follows if that lies at most 3,072
samples behind T, where the whole gate is still ahead. A switch therefore
gets an attempt on the first frame of the new line whose preamble arrives
after the switch on any path inside the gate, and the zeros stand only for
samples ahead of that preamble's arrival. If the frame's preamble began
before the switch and the attempt fails, the
next frame gets the attempt. An attempt starts 256 samples
before its predicted preamble, or eight cycles after the prediction is ready
if that is later. It takes the configuration registers then, so a write
applies from the next attempt. BUSY is high from the start until the result
or until the attempt is abandoned. ``ACQ_CFO`` is the CFO correction shifted
right by 8 and ``ACQ_TIMING`` the timing correction shifted right by 24,
both updated by every result, successful or not. The datapath reset clears
the counts, LAST_OK, ``ACQ_CFO`` and ``ACQ_TIMING``. An attempt is abandoned
without a result when a switch is applied or the mode leaves ACQUIRE and
HOLDOVER, and an abort in the cycle of the result does not suppress it. An
attempt that receives no preamble product or inverse block fails 65,535
cycles after its gate closes. ``ACQ_FP_THRESHOLD`` is the ``thr`` of the
first-path search, so the default keeps taps down to 1/16 of the CIR peak.
A successful result also loads the timing loop's offset (``TL_OFFSET``).

Delay profile
~~~~~~~~~~~~~

======  ==================  ======  ===========  ====  ==========================================
offset  name                access  reset        impl  fields
======  ==================  ======  ===========  ====  ==========================================
0x560   PROF_THRESHOLD      RW      0x00001000   yes   [15:0] kept-tap fraction of the strongest
                                                       profile tap, unsigned Q0.16
======  ==================  ======  ===========  ====  ==========================================

``PROF_THRESHOLD`` is the ``thr`` of the kept-tap test in the waveform and
receiver algorithm specification, section "Delay profile". It is not
shadowed. The profile reads it when a frame's powers are evaluated, so a
write applies from the next evaluation. The profile's results are the
``MET_FIRST_PATH`` to ``MET_PROFILE`` metrics.

Tracking loops
~~~~~~~~~~~~~~

Gains are powers of two, given as right shifts.

======  ==================  ======  ===========  ====  ==========================================
offset  name                access  reset        impl  fields
======  ==================  ======  ===========  ====  ==========================================
0x600   LOOP_CTRL           RW      0x00000000   yes   [0] FREQ_HOLD, [1] TIMING_HOLD
0x604   FL_GEAR0            RW      0x000E0804   yes   [4:0] K1, [12:8] K2, [20:16] K3 shifts
0x608   FL_GEAR1            RW      0x00100A05   yes   as FL_GEAR0
0x60C   FL_GEAR2            RW      0x00120C06   yes   as FL_GEAR0
0x610   FL_GEAR3            RW      0x00140E07   yes   as FL_GEAR0
0x614   TL_GEAR0            RW      0x00000804   yes   [4:0] K1, [12:8] K2 shifts
0x618   TL_GEAR1            RW      0x00000A05   yes   as TL_GEAR0
0x61C   TL_GEAR2            RW      0x00000C06   yes   as TL_GEAR0
0x620   TL_GEAR3            RW      0x00001008   yes   as TL_GEAR0
0x624   GEAR_SCHED0         RW      0x00400010   yes   [15:0] symbols in gear 0,
                                                       [31:16] symbols in gear 1
0x628   GEAR_SCHED1         RW      0x00000100   yes   [15:0] symbols in gear 2, then gear 3
0x62C   LOCK_CFG            RW      0x00080400   yes   [15:0] pilot SNR threshold, unsigned Q8.8,
                                                       [23:16] symbols
0x630   LOL_CFG             RW      0x00100100   yes   [15:0] pilot SNR threshold, unsigned Q8.8,
                                                       [23:16] symbols
0x634   HOLDOVER_TIMEOUT    RW      0x00000044   yes   [15:0] frames
0x638   LOOP_STATUS         RO      0x00000000   yes   [0] FREQ_LOCKED, [1] TIMING_LOCKED,
                                                       [3:2] FREQ_GEAR, [5:4] TIMING_GEAR
0x63C   FL_CORR_LO          RO      0x00000000   yes   frequency correction bits 31:0, snapshot
0x640   FL_CORR_HI          RO      0x00000000   yes   [15:0] bits 47:32 (FCW units), sign-extended
0x644   TL_CORR_LO          RO      0x00000000   yes   delay correction bits 31:0, snapshot
0x648   TL_CORR_HI          RO      0x00000000   yes   bits 63:32, Q24.40 samples
0x64C   LOCK_LOST_COUNT     RO      0x00000000   yes   TRACK to HOLDOVER transitions
0x650   FL_LOCK_CFG         RW      0x00080100   yes   [15:0] CPE-residual lock threshold,
                                                       2^-16 cycles, [23:16] records
0x654   FL_LOL_CFG          RW      0x00082000   yes   [15:0] CPE-residual loss-of-lock
                                                       threshold, 2^-16 cycles, [23:16] records
0x658   TL_LOCK_CFG         RW      0x00080200   yes   [15:0] timing-error lock threshold,
                                                       unsigned Q8.8 samples, [23:16] records
0x65C   TL_LOL_CFG          RW      0x00100800   yes   [15:0] timing-error loss-of-lock
                                                       threshold, Q8.8 samples, [23:16] records
0x660   TL_OFFSET           RO      0x00000000   yes   timing-loop offset b, signed Q16.16
                                                       samples
======  ==================  ======  ===========  ====  ==========================================

The pilot SNR is ``CH_PILOT_POWER / CH_NVAR`` and is compared as
``pilot_power * 256 >= threshold * nvar``, without a division.

Both loops update once per data symbol in TRACK and hold every state in the
other modes. On entry into HOLDOVER the frequency loop drops its last
proportional term (``fcw = freq``) with one correction update. FREQ_HOLD and
TIMING_HOLD each hold one loop, and a held loop does not advance its gear
count. With ``cpe`` in 2^-16 cycles and ``t`` the
timing discriminator in Q8.8 samples, the frequency loop runs in units of
2^-64 cycles per sample:

* ``rate += cpe << (34 - K3)``
* ``freq += (cpe << (36 - K2)) + rate``
* ``fcw = freq + (cpe << (37 - K1))``, and ``FL_CORR = fcw[63:16]``

The timing loop runs on the error ``e = wrap(t - b)`` of the waveform and
receiver algorithm specification, section "Timing loop offset", with
``speed`` in 2^-48 samples per symbol and the delay in Q24.40 samples:

* ``speed += e << (39 - K2)``
* ``delay += (e << (32 - K1)) + (speed >>> 8)``, and ``TL_CORR = delay``

``TL_OFFSET`` is the offset ``b`` in use, bits 55:24 of its Q24.40 value.
It is replaced once per frame from the frame's profile result, loaded by a
successful acquisition result, and cleared by a switch and by either reset.

A successful acquisition result is added in any mode and whatever the hold
bits: ``fcw += cfo << 16``, ``freq = fcw`` and ``delay += timing``. Update n
(from 0) of a loop since it entered TRACK uses gear 0 for n < L0, gear 1
below L0 + L1, gear 2 below L0 + L1 + L2 and gear 3 after that, with L0 to L2
from ``GEAR_SCHED0`` and ``GEAR_SCHED1``. A length of 0 skips its gear. The
count restarts at every entry into TRACK and on a switch. The timing loop
counts only the updates whose ``|e|`` is at or below the ``TL_LOCK_CFG``
threshold. FREQ_GEAR and TIMING_GEAR show the gear that the next update of
the loop will use.

Three detectors watch the loops in TRACK, each with a lock count and a
loss-of-lock count:

===============  =================  ==============================  ==========================
detector         settings           measure of a data symbol        lock when the measure is
===============  =================  ==============================  ==========================
pilot SNR        ``LOCK_CFG``,      pilot SNR                       at or above the threshold
                 ``LOL_CFG``
frequency loop   ``FL_LOCK_CFG``,   ``|cpe|``, 2^-16 cycles         at or below the threshold
                 ``FL_LOL_CFG``
timing loop      ``TL_LOCK_CFG``,   ``|e|``, Q8.8 samples           at or below the threshold
                 ``TL_LOL_CFG``
===============  =================  ==============================  ==========================

The pilot-SNR detector qualifies the records. A data symbol whose pilot SNR
is below the ``LOL_CFG`` threshold moves neither loop and does not advance
the gear counts, so a fade or a blockage leaves the corrections as they were
while the loss of lock is counted. The loop detectors count only qualified
records, and a loop held by FREQ_HOLD or TIMING_HOLD gives its detector no
records, so a held loop never declares loss of lock from its error. Each
detector declares lock after its lock count of symbols in a row on the lock
side of its lock threshold, and loss of lock after its loss-of-lock count of
symbols in a row on the far side of its loss-of-lock threshold (below it for
the pilot SNR, above it for the loop errors). A count of 0 acts as 1. A lock
is held until loss of lock, leaving TRACK, a switch or a reset.

A profile result with OUTSIDE set (``MET_PROFILE``) is a timing loss of lock
in the cycle in which it arrives, whatever the hold bits, because a kept tap
outside the window's span reaches into the next symbol. Any loss of lock in
TRACK moves the mode
to HOLDOVER, clears the locks and increments ``LOCK_LOST_COUNT`` once, also
when two detectors declare it in the same cycle. FREQ_LOCKED is the
frequency-loop detector's lock without FREQ_HOLD, and TIMING_LOCKED the
timing-loop detector's lock without TIMING_HOLD. The pilot-SNR lock is not
shown.

A switch zeroes every loop state and correction without an update strobe,
because the derotator and the resampler clear their copies on the switch's
own sample. A discriminator set or an acquisition result in the cycle of a
switch is dropped.

Switch table
~~~~~~~~~~~~

The switch table has four entries per chain, four in the single-chain build
and eight in the two-chain build, shared by the chains. The staging
registers describe one switch. ARM copies them, and for a satellite switch
also the ephemeris staging registers of the chain that it names, into a free
entry. Each entry names its chain (CHAIN) and has one of three kinds:

* BEAM (HANDOVER and SATELLITE clear): the chain's TX epoch and ZC root,
* SATELLITE (SATELLITE set, HANDOVER clear): as BEAM, and the chain's
  ephemeris polynomials,
* HANDOVER (HANDOVER set): the named chain becomes the serving chain of the
  output selector (section "Output selection"). SATELLITE, NEW_EPOCH,
  NEW_ROOT, ZC_ROOT and ``SW_TX_EPOCH`` are ignored.

======  ==================  ======  ===========  ====  ==========================================
offset  name                access  reset        impl  fields
======  ==================  ======  ===========  ====  ==========================================
0x700   SW_TIME_LO          RW      0x00000000   yes   apply time bits 31:0
0x704   SW_TIME_HI          RW      0x00000000   yes   apply time bits 63:32
0x708   SW_TX_EPOCH_LO      RW      0x00000000   yes   new TX epoch bits 31:0
0x70C   SW_TX_EPOCH_HI      RW      0x00000000   yes   new TX epoch bits 63:32
0x710   SW_CFG              RW      0x00010000   yes   [0] SATELLITE, [1] NEW_EPOCH,
                                                       [2] NEW_ROOT, [3] HANDOVER, [12] CHAIN,
                                                       [26:16] ZC_ROOT
0x714   SW_CMD              WO      0x00000000   yes   [0] ARM, [1] CANCEL, [6:4] CANCEL_INDEX,
                                                       [8] CLEAR_ALL
0x718   SW_STATUS           RO      0x00000000   yes   [3:0] ARMED (entries 3:0),
                                                       [6:4] LAST_INDEX, [8] LAST_REJECTED,
                                                       [9] LAST_LATE, [10] LAST_CONFLICT,
                                                       [11] LAST_ABSENT,
                                                       [15:12] ARMED_HI (entries 7:4)
0x71C   SW_APPLIED_COUNT    RO      0x00000000   yes   applied switches
0x720   SW_REJECTED_COUNT   RO      0x00000000   yes   rejected switch commands
======  ==================  ======  ===========  ====  ==========================================

A switch command is rejected whole if its time is not at least ``MIN_LEAD``
(65,536 samples) ahead of T when it is armed, if no entry is free, if its
time is within one frame of an armed entry's that names the same chain or
is a HANDOVER like itself, or if it names a chain that the build does not
have. Entries of different chains may share a time, and all of them apply
on that sample.

ARM copies the staging registers in the cycle of the write. The command is
judged two cycles after its write completes, against the entries armed in
that cycle, and an accepted switch takes the lowest free entry. All reasons
are reported together:

* late when ``SW_TIME - T < 65536 * 65536``, as a signed 64-bit difference
  with T of the cycle in which the ``SW_CMD`` write completes,
* conflict when ``|SW_TIME - SW_TIME_e| < 589824 * 65536`` for an armed
  entry e that names the same chain, or when both are HANDOVER entries,
* table full when no entry is free,
* absent when CHAIN names a chain that the build does not have.

CANCEL frees entry ``CANCEL_INDEX`` and CLEAR_ALL frees every entry, in the
cycle of the write. An ARM written together with CANCEL or CLEAR_ALL is
judged after the cancel, and the cancel stands even if the ARM is rejected.
An accepted ARM fills its entry at the end of the second cycle after its
``SW_CMD`` write completes, and ``SW_STATUS`` shows the entry from the third
cycle. Two APB writes complete at least two cycles apart, so a later CANCEL
or CLEAR_ALL acts from the third cycle at the earliest and always finds the
entry either free or filled.
LAST_INDEX is the entry taken, or for a rejected ARM the lowest conflicting
entry (0 without a conflict). Only ARM updates LAST_INDEX, LAST_REJECTED,
LAST_LATE, LAST_CONFLICT and LAST_ABSENT. ``SW_APPLIED_COUNT`` counts every
applied entry, HANDOVER entries included, and ``SW_REJECTED_COUNT`` every
rejected ARM and every entry rejected at an epoch load. Both are common and
cleared by ``i_rst_n`` only. While the datapath reset of the chain that
``SW_CFG`` CHAIN names is in effect, a write of ``SW_CMD`` completes with
PSLVERR and does nothing.

The datapath reset of chain c clears every armed BEAM and SATELLITE entry
that names chain c in the first cycle in which the reset is in effect, and
discards their segments (SEG_DISCARDED with the mask of the cleared
satellite entries). It never clears a HANDOVER entry, whichever chain that
names, and it leaves the other chain's entries alone. ``i_rst_n`` clears the
whole table.

A switch is applied on the first sample with ``T >= SW_TIME``. This sample
is exact while T advances by less than 8 samples (2^19 units) per cycle,
which the time base keeps to at any rate it can steer. Only an epoch load
moves T further, and it is handled as described below. On the applied
sample the following change together:

* a satellite switch loads its entry's polynomials into the active
  ephemeris bank with ``SW_TIME`` as their start and discards a pending
  time-started segment,
* with NEW_EPOCH the TX-epoch working copy takes ``SW_TX_EPOCH``,
* with NEW_ROOT the ZC_ROOT field of the ``FRAME_CFG0`` shadow takes the
  entry's root, which commits with the next frame,
* the loop states are reset and an acquisition in progress is abandoned,
* the resampler re-anchors and drops the partial symbol, which invalidates
  the comb,
* the mode enters ACQUIRE.

Each of these acts on the chain that the entry names, and the other chain
is untouched. A HANDOVER applies as section "Output selection" describes.

SW_APPLIED is raised in the cycle of the applied sample, so its ``EVQ_T``
is the T of that sample, the first T at or after ``SW_TIME``, and
EVT_STATUS SW_APPLIED is set two cycles later. The host can therefore
check the landing of every switch from its event. The apply strobe that
moves the mode is seen in the next cycle, so MODE_CHANGE to ACQUIRE is
raised two cycles after SW_APPLIED (none if the chain is already in
ACQUIRE).

A switch applied while ENABLE is low changes the ephemeris and the ZC root
as usual and leaves the mode DISABLED. Its TX epoch does not persist,
because the working copy follows ``TX_EPOCH`` while the chain is disabled.

An epoch load (``TB_CMD`` LOAD_EPOCH, taken at a PPS edge) moves T in one
step, forwards or backwards. In the cycle in which T takes the loaded value,
every armed entry with ``SW_TIME - T < 0`` for the new T, as a signed 64-bit
difference, is rejected whole as late:

* the entry is freed and never applies, and a satellite entry's
  polynomials are discarded (SEG_DISCARDED with the mask of those entries),
* SW_REJECTED is raised once, with data bit 0 (late) set and bits 11:4
  holding the mask of the rejected entries (entry e in bit 4 + e), and
  ERR_STATUS SW_REJECTED is set,
* ``SW_REJECTED_COUNT`` grows by the number of rejected entries,
* LAST_INDEX, LAST_REJECTED, LAST_LATE and LAST_CONFLICT keep their values.

An entry with ``SW_TIME`` at or ahead of the new T stays armed and applies on
the first sample with ``T >= SW_TIME``, which is the load cycle itself when
the two are equal. SW_REJECTED and SEG_DISCARDED are raised in the cycle
after the load cycle. A CANCEL that takes effect in the load cycle takes its
entry, which is then not rejected. An ARM rejected for its own reasons in
the same cycle as the load's rejection shares the event, with its reasons
ORed into bits 2:0.

An ARM whose ``SW_CMD`` write completes in one of the four cycles before T
takes the loaded value is judged against both values of T. It is also late
when ``SW_TIME - T_L < 65536 * 65536``, with ``T_L`` the loaded value, so
it must lead the loaded T by ``MIN_LEAD`` as well. Because the ARM is judged
two cycles after its write, the rejection takes one of two forms:

* After a write three or four cycles before the load, the ARM is judged
  before the load with the usual outcome. If it takes an entry and is late
  against ``T_L``, the load rejects that entry together with the entries
  behind the new T. It is in the mask of bits 7:4, in SEG_DISCARDED if it
  is a satellite switch, and in ``SW_REJECTED_COUNT``, and the LAST fields
  keep the accepted ARM.
* After a write one or two cycles before the load, the ARM is judged in the
  load cycle or the cycle after it. It is rejected by itself as late, with
  data bit 0 and LAST_LATE set, and shares the load's event when it is
  judged in the load cycle.

The minimum lead wins over the rule for an entry on the new T. An entry
whose ARM was written three or four cycles before the load and whose
``SW_TIME`` equals ``T_L`` exactly is rejected at the load and never
applies. An ARM written five or more cycles before the load is judged
against the old T only, and its entry applies in the load cycle when its
time equals ``T_L``.

These rules hold for the first ``SW_CMD`` write after a datapath reset as
well, wherever the end of the reset falls relative to the load. That write
completes at the earliest in the first cycle with DP_RESET_ACTIVE low.

A switch therefore never applies after its time, wherever its ARM falls
around a load.

Event FIFO
~~~~~~~~~~

The event FIFO holds 32 entries. An entry is an event code, the T of the
cycle in which the event was raised and a data word. The units raise events
with the codes of the table below. The host reads the head entry through
``EVQ_CODE``, ``EVQ_T_LO``, ``EVQ_T_HI`` and ``EVQ_DATA`` and removes it by
writing ``EVQ_POP``. A host that services the FIFO reads ``EVQ_CODE``, and
while VALID is set it reads the other head registers and pops.

======  ==================  ======  ===========  ====  ==========================================
offset  name                access  reset        impl  fields
======  ==================  ======  ===========  ====  ==========================================
0x780   EVQ_STATUS          RO      0x00000100   yes   [5:0] COUNT, [8] EMPTY, [9] FULL
0x784   EVQ_CODE            RO      0x00000000   yes   head entry [7:0] CODE, [9:8] CHAIN,
                                                       [31] VALID
0x788   EVQ_T_LO            RO      0x00000000   yes   head entry stamp bits 31:0
0x78C   EVQ_T_HI            RO      0x00000000   yes   head entry stamp bits 63:32
0x790   EVQ_DATA            RO      0x00000000   yes   head entry data word
0x794   EVQ_POP             WO      0x00000000   yes   [0] POP, removes the head entry
0x798   EVQ_DROP_COUNT      RO      0x00000000   yes   events dropped on a full FIFO
0x79C   EVQ_LEVEL           RW      0x00000000   yes   [5:0] LEVEL of the EVQ_LEVEL interrupt,
                                                       0 turns it off
======  ==================  ======  ===========  ====  ==========================================

====  ==================  ==============================================
code  event               data word
====  ==================  ==============================================
0x01  MODE_CHANGE         new mode
0x02  PPS_MISSING         missing count
0x03  PPS_OUTLIER         edge error, signed Q16.16, zero for an edge dropped
                          without evaluation
0x04  EPOCH_LOADED        zero
0x05  SEG_ACTIVATED       zero
0x06  SEG_REJECTED        zero
0x07  SEG_EXPIRED         zero
0x08  SEG_DISCARDED       mask of the switch entries whose segments were discarded
0x09  SW_APPLIED          switch entry index
0x0A  SW_REJECTED         [0] late, [1] conflict, [2] table full, [3] absent,
                          [11:4] entries rejected at an epoch load
0x0B  SW_CANCELLED        mask of the cancelled switch entries
0x0C  ACQ_DONE            timing offset, signed Q16.16
0x0D  ACQ_FAIL            frame number
0x0E  LOCK_LOST           frame number
0x0F  HOLDOVER_TIMEOUT    frame number
0x10  LLR_DROP            frame and symbol, as TUSER bits 22:0
0x11  CHEST_OVERRUN       frame and symbol, as TUSER bits 22:0
0x12  FRAME_CUT           [15:0] frame number of the cut frame
0x13  FRAME_REFUSED       [15:0] frame number of the refused frame
0x14  HANDOVER_NOT_READY  [2:0] mode of the new serving chain at the handover
====  ==================  ==============================================

An event raised in cycle n is stamped with the T of cycle n and is in the
FIFO (counted in COUNT, and at the head if the FIFO was empty) from cycle
n + 3. Every event raised in one cycle is written in the same cycle, in
increasing code order, behind every event of earlier cycles, so the FIFO
holds the events in the order in which they were raised. The head registers
change only by a pop, or when an entry enters an empty FIFO, so the host
can read them in any order. While the FIFO is empty they read zero (VALID
is zero).

Room for the events of one cycle is judged in the cycle in which they are
written, as 32 minus COUNT before any pop of that cycle. If the cycle raised
k events and the room is r, the first min(k, r) of them in code order are
written and the other k - min(k, r) are dropped. The dropped events are
added to ``EVQ_DROP_COUNT`` (cycle n + 4, saturating at 2^32 - 1) and set
ERR_STATUS EVQ_OVERFLOW (cycle n + 5). A burst of all 20 codes therefore
fits whole in a FIFO that holds at most 12 entries in the single-chain
build. The two-chain build can raise more events in one cycle than the
FIFO holds, and the rule above then drops the last of them.

* A write of ``EVQ_POP`` with bit 0 set (byte lane 0 enabled) removes the
  head entry at the end of its write cycle. The next read sees the next
  entry.
* A pop of an empty FIFO does nothing. This holds also when events enter
  the empty FIFO in the same cycle: none of them is removed.
* A pop and a write of events in one cycle both take effect. Because the
  room is judged before the pop, a full FIFO drops every event of that
  cycle while the pop removes the head entry.
* METRICS_READY has no event code and does not enter the FIFO.

``i_rst_n`` empties the FIFO and clears ``EVQ_DROP_COUNT`` and
``EVQ_LEVEL``. Events raised while it is low are lost. The datapath reset
leaves the FIFO, its count and its level untouched, and the FIFO keeps
taking events through it.

Per-frame metrics
~~~~~~~~~~~~~~~~~

The register file measures each frame over a frame interval. The interval
of frame F opens with the first discriminator set that the channel
estimator delivers for F (normally the preamble's) and closes with the
first set delivered for another frame (normally the preamble of F + 1). At
the close the metrics of F are computed, within 50 cycles, and held until
F's delay-profile result is there. The profile delivers one result for
every frame that the resampler commits, a few thousand cycles after the
commit of the next frame, so the result can come before or after the
close. A frame interrupted by a re-anchor that jumps the frame number
gets no result. The held set is latched into the live set together with the
result, and EVT_STATUS METRICS_READY is set. The set can be read at most
50 cycles after the close and at most 5 cycles after the result, whichever
is later.

A result is matched to a held set by its frame number. The register file
keeps the last result that has not been used, so a result that comes before
its frame's close waits for it. A held set whose result has not come by the
next close, or by the time the chain is disabled or enters the datapath
reset, is latched without a result in that cycle. Its ``MET_ARRIVAL``,
``MET_FIRST_PATH``, ``MET_LAST_TAP``, ``MET_KEPT_POWER`` and ``MET_PROFILE``
then read zero. A frame whose interval is open when the chain is disabled or
enters the datapath reset is dropped without a set.

======  ==================  ======  ===========  ====  ==========================================
offset  name                access  reset        impl  fields
======  ==================  ======  ===========  ====  ==========================================
0x800   MET_FRAME           RO      0x00000000   yes   [15:0] frame number, [31] VALID,
                                                       copies the live set into the read bank
0x804   MET_ARRIVAL_LO      RO      0x00000000   yes   arrival T bits 31:0
0x808   MET_ARRIVAL_HI      RO      0x00000000   yes   arrival T bits 63:32
0x80C   MET_CFO             RO      0x00000000   yes   total frequency correction, signed,
                                                       2^-40 cycles per sample
0x810   MET_PPOW            RO      0x00000000   yes   mean pilot power
0x814   MET_NVAR            RO      0x00000000   yes   mean noise variance
0x818   MET_EVM_ERR         RO      0x00000000   yes   sum of ``|x - d|^2`` over decided symbols
0x81C   MET_EVM_REF         RO      0x00000000   yes   sum of ``|d|^2`` over the same symbols
0x820   MET_DROP_COUNT      RO      0x00000000   yes   LLR symbols dropped in the frame
0x824   MET_GAP_COUNT       RO      0x00000000   yes   input gaps in the frame
0x828   MET_FIRST_PATH      RO      0x00000000   yes   first path o, signed Q16.16 samples
                                                       from the window start
0x82C   MET_LAST_TAP        RO      0x00000000   yes   last kept tap, signed Q16.16 samples
                                                       from the window start
0x830   MET_KEPT_POWER      RO      0x00000000   yes   kept power, the profile's scale
0x834   MET_PROFILE         RO      0x00000000   yes   [7:0] COUNT, [8] ARRIVAL_VALID,
                                                       [9] OUTSIDE
======  ==================  ======  ===========  ====  ==========================================

Reading ``MET_FRAME`` returns the frame number of the live set and copies
the live set into a read bank in the same cycle. The other metric registers
read the bank, which holds until ``MET_FRAME`` is read again, so a host that
reads ``MET_FRAME`` first gets one frame's set however late it reads the
rest. If the live set is latched in the cycle of a ``MET_FRAME`` read, the
read returns and copies the set before the latch. VALID is set by the first
latch after ``i_rst_n``. The bank reads zero until the first ``MET_FRAME``
read.

The definitions below use the data-symbol sets of the interval, that is
the discriminator sets of frame F without the preamble flag. ``n`` is their
number and every sum runs over them.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - register
     - value
   * - ``MET_ARRIVAL``
     - ``C + o``, modulo 2^64, when ARRIVAL_VALID is set, and zero in both
       halves otherwise. C is the resampler's commit time of F, the receive
       time in Q48.16 at which F's first TX sample is interpolated, taken at
       the last commit of F's frame generation before the close. ``o`` is
       the profile result's offset ``o - B`` in signed Q16.16
       samples, sign-extended to 64 bits (waveform and receiver algorithm
       specification, section "Frame arrival").
   * - ``MET_FIRST_PATH``
     - The result's ``o``, the first path relative to the window start at
       the frame's first sample, when ARRIVAL_VALID is set, zero otherwise.
   * - ``MET_LAST_TAP``
     - The position of the result's last kept tap when ARRIVAL_VALID is
       set, zero otherwise.
   * - ``MET_KEPT_POWER``
     - The result's kept power, the sum of ``A(l) - f`` over the kept taps,
       when ARRIVAL_VALID is set, zero otherwise.
   * - ``MET_PROFILE``
     - COUNT is the number of profiles accumulated for F, ARRIVAL_VALID
       that F has a kept tap and OUTSIDE that a kept tap lies outside the
       window's span. All three are zero for a set latched without a result.
   * - ``MET_CFO``
     - ``floor((E + L) / 2^8)``, saturated to the signed 32-bit range. E is
       the ephemeris FCW and L the frequency-loop correction (``FL_CORR``),
       both in 2^-48 cycles per sample, in the cycle of the same commit.
   * - ``MET_PPOW``
     - ``floor(sum(CH_PILOT_POWER) / n)``, in the format of
       ``CH_PILOT_POWER``, zero when n is zero.
   * - ``MET_NVAR``
     - ``floor(sum(CH_NVAR) / n)``, in the format of ``CH_NVAR``, zero when
       n is zero.
   * - ``MET_EVM_ERR``
     - ``floor(sum(|x - d|^2) / 2^12)``, saturated at 2^32 - 1, over every
       trace bin (``o_obs``) that carries frame F while the interval is
       open. x is the traced symbol and d its decision.
   * - ``MET_EVM_REF``
     - ``floor(sum(|d|^2) / 2^12)`` over the same bins, saturated likewise.
   * - ``MET_DROP_COUNT``
     - ``LLR_DROP_COUNT`` at the close minus its value at the open,
       modulo 2^32.
   * - ``MET_GAP_COUNT``
     - ``IN_GAP_COUNT`` at the close minus its value at the open,
       modulo 2^32.

The decision d is taken on I and Q separately, in the constellation of the
bin's frame generation in the frame table, at the trace scale 1.0 = 4096.
The levels of a constellation of N points per unit power (N = 2, 10, 42 and
170 for QPSK, 16-QAM, 64-QAM and 256-QAM) are
``+-round((2j + 1) * 4096 / sqrt(N))`` and the thresholds between them
``+-round(2j * 4096 / sqrt(N))``. A component takes the nearest level. A
component on a threshold takes the level farther from zero, and zero takes
the positive level. Each
component of ``x - d`` is saturated to +-32,767 before it is squared. The
frame's EVM is ``MET_EVM_ERR / MET_EVM_REF``.

Every address from 0x000 to 0xFFFC that is not listed above is unmapped.
Section "Register windows" gives the addresses from 0x1000 up.

Resets
------

``i_rst_n`` is synchronous and active low. It resets the whole block: every
register takes its reset value, the time base restarts, the ephemeris banks
are emptied, the mode machine is DISABLED and every FIFO is emptied. While
``i_rst_n`` is low the block accepts no transfer on any port:

* ``o_apb_pready`` is low, so no APB transfer completes. The first cycle with
  ``i_rst_n`` high may be the setup phase of a transfer, which then completes
  normally. A transfer whose setup phase lay inside the reset is never
  completed, and the master must not keep PSEL high across the end of a
  reset.
* Input samples are ignored and not counted.
* From the first clock edge inside the reset, ``o_llr_tvalid`` and ``o_irq``
  are low.

Each chain has its own datapath reset, the DP_RESET bit of ``CTRL`` in its
window, and what follows describes one chain's. The top level forms
``dp_rst_n = i_rst_n & ~DP_RESET`` in a register and resets the receive chain
with it: derotator, resampler, FFT, channel estimator, equalizer, the input
side of the LLR output, the mode machine, the tracking loops, acquisition
and the armed switch entries. The register file, the time base, the ingest
counters, the loaded ephemeris segments, the event FIFO and the metrics keep
their state. If the write of DP_RESET = 1 completes in cycle n and the write
of DP_RESET = 0 in cycle m, the chain is in reset from cycle n + 2 to cycle
m + 1. The datapath reset is said to be in effect from cycle n + 1 to cycle
m + 1, and ``STATUS.DP_RESET_ACTIVE`` is high in exactly those cycles.

* The APB port works normally through a datapath reset, and an access in the
  first cycle after it ends completes normally.
* While the datapath reset is in effect, writes of ``DEROT_CMD`` and, for
  an ``SW_CFG`` naming the chain, ``SW_CMD`` complete with PSLVERR and do
  nothing, because the derotator is in reset and the chain's switch entries
  are being cleared. A write of ``WIENER_DATA`` completes normally, because
  the coefficient store is reset by ``i_rst_n`` only.
* Input samples are counted as dropped, as while the chain is disabled.
* The LLR port finishes a packet that it had already started, through
  TLAST, with TREADY honoured. It then presents nothing (TVALID low) until
  symbols arrive again after the reset. Symbols that had not started are
  discarded.
* The mode returns to DISABLED without a MODE_CHANGE event. When the reset
  ends with ENABLE set, the mode machine starts as after an enable.
* Both per-frame table entries follow the shadow, and the TX epoch working
  copy follows ``TX_EPOCH``.
* The armed BEAM and SATELLITE entries of the chain are cleared and their
  segments discarded. SEG_DISCARDED (with the mask of the cleared satellite
  entries) is raised as the datapath reset begins. HANDOVER entries stay
  armed (section "Switch table").
* The Wiener coefficient sets keep their values. They are configuration,
  like the other registers, and return to their defaults only with
  ``i_rst_n``.
* The chain's frame in flight at the output selector is cut, and the
  chain's symbols not yet started at the LLR port are discarded. The
  selector, the equalizer, the LLR output and the other chain go on.

Clearing ENABLE without the datapath reset stops the chain at the input (every
sample is counted as dropped) and returns the mode to DISABLED with a
MODE_CHANGE event. The chain units are not reset by it. When ENABLE is set
again, the resampler re-anchors on the first samples, as after the datapath
reset.

Receiver modes
--------------

Each chain has its own mode machine, with the states DISABLED, ACQUIRE,
SYNC, TRACK and HOLDOVER. ``STATUS.MODE`` of the chain's window shows the
state. Only the chain's own enable, reset, acquisition, loops and switch
entries move it.

============  ==========================================  ============  =================
from          condition                                   to            re-anchor pulse
============  ==========================================  ============  =================
DISABLED      ENABLE and ACQ_BYPASS                       SYNC          yes
DISABLED      ENABLE and not ACQ_BYPASS                   ACQUIRE       no
ACQUIRE       acquisition result added to the loops       SYNC          yes
HOLDOVER      acquisition result added to the loops       SYNC          yes
SYNC          a preamble initializes the comb             TRACK         no
SYNC          third frame start in SYNC without a comb    ACQUIRE       no
              initialization (every commit of the
              resampler, the first sample after a
              re-anchor included)
TRACK         loss of lock                                HOLDOVER      no
any           switch applied, ENABLE high                 ACQUIRE       no
any           ENABLE low                                  DISABLED      no
any           datapath reset                              DISABLED      no (reset)
============  ==========================================  ============  =================

The mode changes one cycle after its condition is seen. Disable wins over a
switch, and a switch wins over every other condition in the same cycle.
ACQ_BYPASS is looked at only when leaving DISABLED. A comb initialization in
the cycle of the third frame start in SYNC wins, and the mode goes to
TRACK. A frame start counts for the mode of its own cycle, before the
change. The frame start in the cycle that leaves HOLDOVER therefore still
counts towards ``HOLDOVER_TIMEOUT`` and can raise HOLDOVER_TIMEOUT in that
cycle, and it is not one of the three frame starts that SYNC allows.
Acquisition runs on every frame in ACQUIRE and in HOLDOVER. After ``HOLDOVER_TIMEOUT`` frames in
HOLDOVER the HOLDOVER_TIMEOUT error is raised once and HOLDOVER continues (0
turns the timeout off). In ACQUIRE, SYNC and HOLDOVER no LLRs are produced,
and the loops hold their corrections. The mode machine enters the datapath
reset one cycle ahead of the rest of the chain, so DP_RESET written together
with ENABLE never moves the mode.

Collisions and ordering
-----------------------

APB transfers are serial, so two host accesses never meet. The cases below
are where a host access meets the hardware, or two hardware requests meet.
A register takes a written value at the end of the access cycle, so a
command or a control bit acts from the next cycle. Where a row below says
that a command, a reset or a write comes "in" a cycle n, its APB write
completes in cycle n - 1, unless the row names the completing cycle itself.
For example, an ARM whose write completes in cycle a - 1 meets the applied
sample of cycle a, and one whose write completes in cycle a - 2 comes in the
cycle before it.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - case
     - outcome
   * - shadow write in the commit cycle (the APB write completes in the
       cycle of the resampler's commit pulse)
     - The table entry takes the shadow as it was before the write. The
       write lands in the shadow after the commit copy, so it applies from
       the next frame.
   * - shadow write while the chain is disabled
     - Both table entries take the new value one cycle after the write.
   * - commit pulse while the chain is disabled
     - No effect beyond the following of the shadow.
   * - W1C write in a cycle where hardware sets the same bit
     - The set wins and the bit stays 1, so no event is lost.
   * - ephemeris ARM in the cycle in which the pending segment fires
       (becomes active)
     - The firing segment becomes active and the new segment is armed into
       the pending bank, which is free from that cycle. Both take effect.
   * - ephemeris ARM while a segment is armed (not firing)
     - The ARM is rejected (SEG_REJECTED) and the armed segment stays. The
       host cancels first to replace it.
   * - ephemeris CANCEL in the fire cycle
     - The firing segment becomes active. The cancel finds the pending bank
       empty and does nothing.
   * - write of the ephemeris staging registers while a segment is armed
     - The armed segment is a copy taken at ARM and is unchanged. The
       staging registers are used again only by the next ARM.
   * - switch entry with its own ephemeris polynomials (satellite switch)
     - The entry holds its own copy of the polynomials, taken at its ARM. On
       apply they are loaded into the active bank and a pending time-started
       segment is discarded. The pending bank serves time-started segments
       only, so an armed satellite switch never blocks it or is blocked by it.
   * - switch ARM in the apply cycle of another entry
     - The applying entry is freed in that cycle and is no longer a conflict.
   * - switch ARM written in the cycle before another entry's applied
       sample
     - The applying entry still counts, as a conflict or as a full table.
   * - CANCEL of an entry in the cycle of its applied sample
     - The switch is applied and the cancel does nothing.
   * - ARM written together with CANCEL or CLEAR_ALL
     - The cancel acts first, and it stands even if the ARM is rejected.
   * - acquisition result and switch in the same cycle
     - The switch wins. The mode enters ACQUIRE without a re-anchor pulse
       and the loops drop the result.
   * - datapath reset in the cycle of a switch's applied sample
     - No switch. The entry is cleared with the table.
   * - switch with NEW_ROOT applied in the cycle of a ``FRAME_CFG0`` write
     - ZC_ROOT takes the switch's root and the other fields take the write.
       Both commit with the next frame. The shadow takes the root at the end
       of cycle a + 1, with a the cycle of the applied sample, so a write
       that completes in cycle a + 1 or earlier loses ZC_ROOT to the switch
       and one that completes in cycle a + 2 or later sets it.
   * - switch with NEW_EPOCH applied while the chain is disabled
     - The working copy keeps following ``TX_EPOCH``.
   * - pop of an empty event FIFO while events enter
     - Nothing is removed.
   * - 64-bit counter or time read in two halves (``TB_T``,
       ``RS_PREAMBLE_T``, ``FL_CORR``, ``TL_CORR``)
     - Reading ``_LO`` returns the live low half and copies the live high
       half into a snapshot in the same cycle. Reading ``_HI`` returns the
       snapshot. The host reads ``_LO`` first. A ``_HI`` read without a
       ``_LO`` read returns the last snapshot (zero after reset).
   * - 64-bit RW value written in two halves (``TB_EPOCH``, ``EPH_*``,
       ``TX_EPOCH``, ``DEROT_PHASE``, ``SW_*``)
     - Each half is used only by a later command or while the chain is
       disabled, so the order of the two writes is free.
   * - metric set read across a frame end
     - Reading ``MET_FRAME`` copies the latched set into a read bank, which
       is held until ``MET_FRAME`` is read again. A frame end between the
       host's reads changes only the live set.
   * - profile result of F before the close of F, or after it
     - Both orders give the same set. The set is latched once both the
       computed metrics and the result are there.
   * - profile result in the cycle of the next close
     - The result comes too late. The held set is latched without it, and
       the result is kept for a later match.
   * - epoch load while switches are armed
     - Every armed entry whose time lies before the new T is rejected as
       late and freed. The others stay armed and apply on their own sample
       (section "Switch table").
   * - ARM written in the four cycles before T takes a loaded epoch
     - Judged against the old and the loaded T. If it leads the loaded T by
       less than ``MIN_LEAD``, the load rejects its entry, or the ARM itself
       is rejected when it is judged in or after the load cycle (section
       "Switch table").
   * - entry on exactly the loaded T whose ARM was written three or four
       cycles before the load
     - Rejected at the load, because the ARM is short of the loaded T by
       the minimum lead. The switch never applies.
   * - first ``SW_CMD`` write after a datapath reset that ends inside an
       epoch load's announcement
     - Judged by the same rules as any ARM around a load.
   * - PPS edge while one edge is evaluated and another waits
     - Dropped without evaluation, counted as an outlier, PPS_OUTLIER with
       data zero (section "Time base").
   * - PPS edge in the seven cycles after a load edge
     - Dropped without evaluation, counted as an outlier, PPS_OUTLIER with
       data zero (section "Time base").
   * - comb initialization in the cycle of the third frame start in SYNC
     - The mode goes to TRACK.
   * - frame start in the cycle that leaves HOLDOVER
     - Counts towards ``HOLDOVER_TIMEOUT``, not towards the frame starts of
       SYNC.
   * - CANCEL of an entry that an ARM is filling
     - Cannot happen, because the entry is filled at the end of the second
       cycle after the ARM's write completes, and the next APB write
       completes in that cycle at the earliest and acts from the next. The
       design asserts it.
   * - discriminator set read across a symbol end
     - As for the metrics, with ``CH_DISC_TAG`` as the first register.
   * - event push and pop on a full FIFO in one cycle
     - The push is dropped and counted, because fullness is judged before
       the pop. The pop removes the head entry.
   * - events raised in one cycle
     - All are written, in increasing code order, as long as there is room.
       Those that find the FIFO full are dropped and counted.
   * - HANDOVER and a BEAM or SATELLITE entry of the other chain on one
       sample
     - Both apply. A switch of the old serving chain cuts its passed frame,
       and the stream goes on with the new chain's first frame that passes.
   * - HANDOVER and a datapath reset or disable of either chain in the same
       cycle
     - The HANDOVER applies, because a datapath reset never clears it. The
       reset or disable cuts that chain's frame in flight. If the new chain
       is not in TRACK, HANDOVER_NOT_READY is raised.
   * - ARM naming chain c while chain c's datapath reset is in effect
     - The ``SW_CMD`` write completes with PSLVERR and does nothing. An ARM
       naming the other chain is judged as usual.
   * - ARM of a BEAM or SATELLITE entry of chain c accepted just before
       chain c's datapath reset takes effect
     - The entry is filled and then cleared in the first cycle of the
       reset, with SEG_DISCARDED for a satellite entry. A HANDOVER entry
       stays armed.
   * - first data symbols of both chains' frames reach the selector in the
       same cycle
     - Each decision is taken as if the other frame's had come first: the
       frame with the later C is refused if the earlier one belongs to the
       serving chain.
   * - ``WIENER_DATA`` write while the chain runs
     - The coefficient changes from the next bin that reads it. The host
       writes the Wiener set that no frame in flight uses, or writes while
       the chain is disabled.
   * - ENABLE and DP_RESET both set
     - The datapath reset wins.
   * - LOAD_EPOCH written twice before a PPS edge
     - The second value is loaded.
   * - ``TB_EPOCH`` written after LOAD_EPOCH and before the PPS edge
     - The load uses the value at the command.
   * - LOAD_EPOCH pending at the edge that follows a load edge outside
       the acquisition range
     - The commanded epoch is loaded. The time base does not load the
       earlier epoch plus one second.
   * - LOAD_EPOCH written while an earlier load is being taken (from the
       load edge until T reads the loaded epoch)
     - The earlier load completes unchanged. The new command is kept and
       taken at the next edge that can take a load, with the ``TB_EPOCH``
       value at the command, and no follow-on load is armed.
