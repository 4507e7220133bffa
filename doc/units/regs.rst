Register file
=============

``cup_regs`` is the APB4 slave of the block. It is built from a common block
and one window per receive chain, ``RX_CHAINS`` of them (1 or 2). The common
block holds identification, the time-base registers, the switch staging
registers and commands with the switch-table status, the event FIFO and the
output-selection status. Each window holds its chain's control and status,
sticky status bits and interrupt enables, ephemeris staging, derotator phase,
TX epoch, per-frame configuration shadow with its two-entry table, the
configuration and status banks of acquisition, the delay profile and the
tracking loops, the chain's counters and its per-frame metrics. The register
map, access rules, resets and collision outcomes are specified in the
interface specification. This note gives what verification and integration
need beyond it.

Structure
---------

We split the register file into modules by bank, each with its own address
decode. The front end decodes the page and the offset once, and gives each
block a write enable and a read select of its own. Every mapped address
belongs to exactly one block and one bank in it, so the read data of the
banks are ORed.

* ``cup_regs_apb`` is the APB front end. It registers the page offset, the
  access type and the block select in the setup phase, so the access phase
  starts from flops. Writes complete in the first access cycle. A read
  selects its word in the first access cycle, registers it and completes in
  the second.
* ``cup_regs_common`` is the common block. It holds ID, the time-base
  registers and the ``TB_T`` snapshot, the switch staging registers,
  ``SW_CMD``, ``SW_STATUS`` and the switch counters, ``SEL_STATUS`` and the
  handover registers with their snapshot, and it instantiates the event
  FIFO ``cup_regs_evq``.
* ``cup_regs_window`` is one chain's window. The register file instantiates
  it ``RX_CHAINS`` times with its chain index as a parameter. It contains:

  * ``cup_regs_core``: CTRL, STATUS, the sticky status and enable registers,
    the ephemeris staging registers and commands, the derotator phase and
    the TX epoch,
  * ``cup_regs_stat``: the read-only counters and measurements, the
    ``RS_PREAMBLE_T`` snapshot, the discriminator read bank, the Wiener
    coefficient window and the counter-change detection for the sticky bits,
  * ``cup_regs_frame``: the shadow and the frame table,
  * ``cup_regs_chain``: the acquisition, profile and loop configuration, their
    status registers and the ``FL_CORR`` and ``TL_CORR`` snapshots,
  * ``cup_regs_met``: the per-frame metrics, with ``cup_regs_sum`` (frame sum
    in two lanes, whose clear and add select behind the adder) and
    ``cup_regs_div`` (sequential divider).

Offsets, field positions and reset values are in ``cup_reg_pkg``, together
with the window constants (``WINDOW_LSB``, ``WINDOW_W``, ``CHAIN_STRIDE``)
and the decode functions: ``reg_access`` gives the access type of a page
offset, ``reg_common`` tells a common offset, and ``reg_window_access`` the
access type of a full address in a build of a given chain count.

Address decode
~~~~~~~~~~~~~~

``PADDR[15:12]`` is the window and ``PADDR[11:2]`` the word in it. The front
end takes the access type of the offset and refuses, as unmapped:

* every address in a window at or above ``RX_CHAINS``,
* every common offset in a window other than 0.

A mapped access selects the common block when its offset is common and the
window of its page otherwise. At most one select is set, and none for an
unmapped access, so an unmapped read has no side effect (no snapshot, no
read bank). The block selects gate the write enable and the read enable that
a block sees, and the read data of a block that is not selected is forced to
zero before the OR.

The front end also refuses two commands, with PSLVERR and no effect:

* ``DEROT_CMD`` while the datapath reset of the window's own chain is in
  effect,
* ``SW_CMD`` while the datapath reset of the chain that ``SW_CFG`` CHAIN
  names is in effect. A CHAIN that names a chain the build does not have
  refuses nothing, because the switch table rejects the ARM as absent.

``WIENER_DATA`` is taken during the datapath reset, because the coefficient
store is reset by ``i_rst_n`` only.

Ports
-----

The unit streams are ``cup_pkg`` types. All outputs are registered unless
the table says otherwise. N is ``RX_CHAINS``. A port of width N, or of type
``T [N]``, is a packed array whose element c belongs to chain c.

============================  ====  ========================  =====================================================
port                          dir   type                      meaning
============================  ====  ========================  =====================================================
``i_clk``                     in    logic                     clock
``i_rst_n``                   in    logic                     block reset (never the datapath reset)
``i_apb_psel``                in    logic                     APB4
``i_apb_penable``             in    logic                     APB4
``i_apb_pwrite``              in    logic                     APB4
``i_apb_paddr``               in    [15:0]                    APB4
``i_apb_pwdata``              in    [31:0]                    APB4
``i_apb_pstrb``               in    [3:0]                     APB4
``i_apb_pprot``               in    [2:0]                     APB4, ignored
``o_apb_pready``              out   logic                     APB4, flop gated by ``i_rst_n``
``o_apb_prdata``              out   [31:0]                    APB4, zero outside the completing cycle of a read
``o_apb_pslverr``             out   logic                     APB4, with PREADY
``o_irq``                     out   logic                     interrupt level, OR of every window's enabled bits
``o_enable``                  out   [N]                       CTRL.ENABLE, to the chain's mode machine
``o_dp_reset``                out   [N]                       CTRL.DP_RESET, the top registers ``i_rst_n & ~o_dp_reset``
``o_acq_bypass``              out   [N]                       CTRL.ACQ_BYPASS, to the chain's mode machine
``o_accept``                  out   [N]                       ENABLE and no datapath reset in effect, to ingest
``i_t``                       in    tstamp_t                  time base T
``i_tb_status``               in    tb_status_t               time-base status
``o_tb_epoch``                out   tstamp_t                  epoch copied at LOAD_EPOCH, zero from reset
``o_tb_epoch_load``           out   logic                     LOAD_EPOCH pulse
``o_tb_kp``                   out   [15:0]                    TB_KP
``o_tb_ki``                   out   [15:0]                    TB_KI
``o_tb_pps_window``           out   [15:0]                    TB_PPS_WINDOW
``o_tb_good_edges``           out   [3:0]                     TB_GOOD_EDGES
``i_in_gap_count``            in    count_t [N]               ingest counter
``i_in_drop_count``           in    count_t [N]               ingest counter
``i_in_fullscale_count``      in    count_t [N]               ingest counter
``o_eph_seg``                 out   eph_seg_t [N]             ephemeris staging registers
``o_eph_arm``                 out   [N]                       ARM pulse
``o_eph_cancel``              out   [N]                       CANCEL pulse
``i_eph_active_valid``        in    [N]                       ephemeris status
``i_eph_pending_armed``       in    [N]                       ephemeris status
``o_phase_load``              out   [N]                       LOAD_PHASE pulse to the derotator
``o_phase_value``             out   [47:0] [N]                DEROT_PHASE
``i_derot_sat_count``         in    count_t [N]               derotator counter
``o_tx_epoch``                out   tstamp_t [N]              TX epoch working copy to the resampler
``i_commit``                  in    [N]                       resampler commit pulse
``i_commit_gen``              in    [N]                       table entry of the commit
``i_preamble_t``              in    tstamp_t [N]              resampler ``o_preamble_t`` (``RS_PREAMBLE_T``)
``i_commit_t``                in    tstamp_t [N]              resampler ``o_commit_t``, valid with ``i_commit``, for ``MET_ARRIVAL``
``i_rs_skip_count``           in    count_t [N]               resampler counter
``i_rs_omit_count``           in    count_t [N]               resampler counter
``i_rs_anchor_count``         in    count_t [N]               resampler counter
``i_rs_window_error_count``   in    count_t [N]               resampler counter
``o_frame_cfg``               out   frame_cfg_tab_t [N]       frame table of the chain, to its resampler and later units and to the equalizer
``i_fft_sat_count``           in    count_t [N]               FFT counter
``i_fft_discard_count``       in    count_t [N]               FFT counter
``o_coef_we``                 out   [N]                       Wiener coefficient write to the channel estimator
``o_coef_addr``               out   [9:0] [N]                 coefficient address
``o_coef_wdata``              out   [15:0] [N]                coefficient word
``i_disc``                    in    disc_t [N]                discriminators, also for the metrics
``i_comb_valid``              in    [N]                       channel estimator comb status
``i_ch_overrun_count``        in    count_t [N]               channel estimator counter
``i_llr_drop_count``          in    count_t [N]               dropped symbols of the chain
``i_llr_symbol_count``        in    count_t [N]               delivered symbols of the chain
``i_sel_status``              in    sel_status_t              serving chain, passing frame, last handover
``i_sel_cut_count``           in    count_t [N]               selector counter of the chain
``i_sel_refused_count``       in    count_t [N]               selector counter of the chain
``i_sel_passed_count``        in    count_t [N]               selector counter of the chain
``i_mode``                    in    mode_e [N]                receiver mode of the chain
``o_acq_cfg``                 out   acq_cfg_t [N]             acquisition configuration
``i_acq_status``              in    acq_status_t [N]          acquisition status and counters
``i_prof``                    in    prof_result_t [N]         delay-profile result, one pulse per closed frame
``o_prof_threshold``          out   [15:0] [N]                PROF_THRESHOLD
``o_loop_cfg``                out   loop_cfg_t [N]            loop gears, schedule, detectors, holds
``i_loop_status``             in    loop_status_t [N]         loop status and corrections
``o_holdover_timeout``        out   [15:0] [N]                HOLDOVER_TIMEOUT to the chain's mode machine
``o_sw_cfg``                  out   sw_cfg_t                  switch staging registers, kind and chain included
``o_sw_cmd``                  out   sw_cmd_t                  SW_CMD bits, one-cycle pulses
``i_sw_status``               in    sw_status_t               switch-table status and counters
``o_sw_eph_seg``              out   eph_seg_t                 ephemeris staging of the chain that ``SW_CFG`` names, not registered
``i_sw_apply``                in    sw_apply_t [N]            switch epoch and root of the chain, with ``apply``
``i_events``                  in    ev_vec_t [N]              raise bits and data words of codes 1 to 20, common events in element 0
``i_obs``                     in    obs_t                     equalized trace with its chain, for the EVM sums
``i_fcw_ephem``               in    fcw_t [N]                 ephemeris FCW, for ``MET_CFO``
============================  ====  ========================  =====================================================

``o_accept`` and ``o_dp_reset`` are combined from flops. ``o_accept`` is low
from the cycle after the DP_RESET write until the cycle after the clearing
write, which covers every cycle in which the chain is held in reset.
``o_sw_eph_seg`` is a multiplexer of staging flops selected by the CHAIN
flop of ``SW_CFG``.

Every sticky status bit is set from ``i_events``, the counters and the FIFO,
so the register file has no event port of its own. The raise bits of
MODE_CHANGE, SEG_ACTIVATED, SEG_REJECTED and SEG_EXPIRED set the chain's
bits, and those of the time base and of SW_REJECTED set window 0's.

Windows and the common block
----------------------------

The windows are identical but for their chain index. A window sees the
time-base status bits for STATUS, ``SERVING`` as ``i_sel_status.serving``
equal to its index, its own element of every per-chain port and its own
raise vector. Window 0 also takes the FIFO status from the common block.

The common-source bits (ERR_STATUS PPS_MISSING, PPS_OUTLIER, SW_REJECTED,
EVQ_OVERFLOW and EVT_STATUS EPOCH_LOADED, EVQ_NOT_EMPTY, EVQ_LEVEL) are
masked by a constant in every window other than 0, so they read zero there
and never reach the interrupt, whatever the enable bits hold. A raise of a
common code in another chain's element therefore sets nothing. SW_APPLIED
of chain c arrives in element c and sets window c's bit.

Each window forms the OR of its enabled status bits from flops. The
register file ORs the windows and registers the result as ``o_irq``, so the
interrupt timing of the single-chain build is unchanged.

The metrics of window c take only the trace bins whose chain is c. The
equalizer traces passed symbols only, so a chain that does not serve reports
zero EVM sums.

Timing
------

============================================  =========================================
event                                         effect
============================================  =========================================
write completes in cycle w                    register holds the value from w + 1
LOAD_EPOCH, ARM, CANCEL, LOAD_PHASE in w      output pulse in cycle w + 1
LOAD_EPOCH in w                               ``o_tb_epoch`` takes ``TB_EPOCH`` of w
                                              in w + 1 and holds it until the next
                                              LOAD_EPOCH
WIENER_DATA in w                              ``o_coef_we`` in w + 1, address then incremented
counter changes at a port in cycle k          sticky bit set from k + 2
sticky or enable bit set in cycle s           ``o_irq`` high from s + 1, in any window
shadow write in w, chain disabled             both table entries from w + 2
commit in cycle c, chain running              table entry from c + 1, with the shadow of c
SW_CMD in w                                   ``o_sw_cmd`` pulse in cycle w + 1
``i_sw_apply.apply`` in cycle a               working epoch and shadow root from a + 1
event raised at ``i_events`` in cycle n       sticky bit from n + 2, FIFO entry from n + 3
events dropped at the FIFO write in n + 2     ``EVQ_DROP_COUNT`` from n + 4, ERR bit n + 5
frame closed by ``i_disc`` in cycle c         set held from c + 46 at most, c + 5 without
                                              data-symbol sets
``i_prof`` of the held frame in cycle r       live set from r + 5; METRICS_READY 2 later
no result by the next close in cycle c        held set live from c + 1
============================================  =========================================

``o_tb_epoch`` is a load register apart from ``TB_EPOCH``, and a later
``TB_EPOCH`` write must never reach it. The time base reads its epoch input
after the pulse, and for a command that it defers behind a load in flight
only in the cycle after the flight ends, so a port that followed ``TB_EPOCH``
would load the rewritten value.

The read multiplexer works on the registered address, and its result is
registered before PRDATA. The wide sums of the metrics add 32 bits per cycle
and carry into their upper part one cycle later, and the 64-bit and 48-bit
sums of the arrival time and the CFO take a low and a high step. No input
port feeds an adder: the discriminator terms are registered before the sums,
and the drop and gap counts are stored at the close and subtracted in the
last step of the set.

Synthesis of the two-chain ``cup_regs`` alone at the ASAP7 slow corner
(``make synth`` with ``SYN_TOP=cup_regs``, ``SYN_SDC=syn/cup_unit.sdc`` and
``SYN_F`` naming a list of ``rtl/pkg/cup_pkg.sv``, ``rtl/common/cup_common.f``
and ``rtl/regs/cup_regs.f``, 750 ps of input and output delay) gives 85,169
cells, 17,162 of them flops. It meets the 2.5 ns clock with 12 ps to spare by
the layout estimate, and the ideal-clock report has no negative endpoint.
Its worst endpoint (124 ps) is the EVM decision of the metrics, as in the
single-chain build, and the event FIFO's worst stage has 266 ps.

Switch commands and apply
-------------------------

``SW_CMD`` passes every bit written 1 to ``o_sw_cmd`` as a one-cycle pulse,
with CANCEL_INDEX beside it. The register file does not rank bits written
together, because the switch table defines what a combined command does. A
write of ``SW_CMD`` while the datapath reset of the chain that ``SW_CFG``
names is in effect completes with PSLVERR and gives no pulse, because the
table clears that chain's entries then and would lose the command.

``SW_CFG`` keeps the bits as written. ``o_sw_cfg.kind`` is HANDOVER when
HANDOVER is set, SATELLITE when only SATELLITE is set, and BEAM otherwise.
``SW_STATUS`` shows ARMED entries 3:0 in bits 3:0 and entries 7:4 in bits
15:12, as the switch table reports them.

The apply of chain c comes in element c of ``i_sw_apply`` and acts on window
c only. With ``new_epoch`` the TX-epoch working copy takes ``tx_epoch``.
While the chain is disabled the working copy follows ``TX_EPOCH`` and an
apply leaves no trace in it. With ``new_root`` the ZC_ROOT field of the
``FRAME_CFG0`` shadow takes ``zc_root``, whatever the state of the chain,
and it reaches the frame table with the next commit. A host write of
``FRAME_CFG0`` completing in the apply cycle lands in the other fields, and
ZC_ROOT takes the switch's root.

Event FIFO
----------

The event FIFO is a 32-entry circular buffer of flops (32 x 105 bits, below
the 4,096-bit limit for macros). A RAM does not serve, because a burst
writes up to 32 entries in one cycle. An entry holds the code, the chain and
the data word, and every written entry of a burst shares the burst's T stamp.

The raise bits of the chains are interleaved by code: raise i stands for
code i / N + 1 of chain i mod N, so the FIFO order (increasing code, chain 0
first within a code) is the order of the interleaved vector. Three stages
lead to the write:

* The raise bits, data words and T of the cycle are registered, with no
  logic between the ports and the flops.
* The interleaved raises are ranked in groups of 10 (the parameter
  ``RANK_GROUP``), two groups in the single-chain build and four in the
  two-chain build. A raise's rank is the number of raises below it in its
  group, and slot k of the group takes the raise of rank k. The group
  totals, the burst total and each group's base (the raises of the groups
  before it) are registered with the slots.
* Slot k of group g is written to entry ``wr_ptr + base + k`` (mod 32) when
  k is below the group's total and ``count + base + k`` is below 32, where
  the count is taken before the pop of that cycle. The rest are counted as
  dropped. The pointers and the count move in the same cycle, with the pop.

The single-chain FIFO of release 1.0 already ranked its raises behind the
capture register, because a rank adder fed by the input ports missed setup
in the layout. With groups of one chain's 20 codes, the rank stage missed
the ideal-clock report of synthesis by 23 ps, so the groups hold 10 raises
and the stage is a 10-bit prefix count and a 10-way selection, whatever the
chain count. The write stage compares ``wr_ptr + base`` with the constant
``e - k`` for entry e and ``count + base`` with the constant ``32 - k``, one
5-bit and one 6-bit addition per group ahead of constant compares. At most
one slot meets an entry, so the slots are ORed into the entry rather than
selected in priority order. The head registers are a 32-way select on the read pointer,
gated to zero while the FIFO is empty.

Assertions check that the count never passes 32, equals the pointer
difference, moves by the writes minus the pops, that nothing is written
beyond the room or into a full FIFO, that exactly as many entries are
written as the room allows, that nothing is popped from an empty FIFO, and
that every event of a burst is written or counted as dropped.

Per-frame metrics
-----------------

``cup_regs_met`` keeps an open frame interval as the interface
specification defines it, with these sums:

* the count of data-symbol sets (at most 127),
* the sums of their noise variance and pilot power (40 bits each),
* the EVM error and reference sums (51 bits each, which no frame of
  127 x 2,934 bins can overflow),
* the LLR drop and input gap counters taken at the open.

The EVM path has four stages: trace bin registered, decision and error
(15 comparators per axis against constant thresholds, no divide), squares
(16 x 16 multiplies), sums of I and Q. A bin is added only if its frame
number equals the open frame's in the last stage.

The commit pulse stores ``i_commit_t``, ``i_fcw_ephem`` and the loop's
``freq_corr`` in one of two entries by ``i_commit_gen``. The close copies the
sums and the entry of the closing frame's generation, and a small state
machine finishes the set: two 40-step restoring divisions by the count in
parallel, then the low and the high step of the CFO. The finished set goes
into a held register with its frame number and commit time. A frame closes
at the earliest one symbol after the previous close, far more than the 45
cycles this takes, which an assertion checks.

A second state machine waits for the held frame's profile result. Every
``i_prof`` pulse is kept in a one-entry store, so a result that comes before
its frame's close is not lost. When the store holds a result with the held
frame number, the arrival is formed in a low and a high step (commit time
plus the offset, sign extended from Q16.16) and the set goes live with the
profile fields. The next close, a disable or the datapath reset sends a
waiting set live without a result, with zero in the arrival and profile
fields. That comes at least a symbol after the previous close, and the
arrival steps take three cycles, so the held register is free before the
next set is finished. ``a_held_free`` checks it, and ``a_take_matches``
checks that a set goes live only with its own frame's result. The store is
cleared while the chain is off, so a result of a frame before a datapath
reset never reaches a set after it.

The live set and the read bank are flops. An assertion checks that the read
bank changes only on a ``MET_FRAME`` read. Each window has its own metric
set, read bank and result store, fed by its chain's ports, and its EVM sums
take only the trace bins of its chain.

Reset values
------------

The time-base defaults (``TB_KP`` and ``TB_KI`` 0xABCC, ``TB_PPS_WINDOW`` 64
cycles, ``TB_GOOD_EDGES`` 3) are the register file's and are the ones that
the time base works with. ``EVQ_LEVEL`` resets to zero, which turns the
EVQ_LEVEL interrupt off. The frame table entries reset to the shadow's
value, and ``cup_reg_pkg`` gives them reset constants of their own so that
the C header carries them. The header has a reset value for every register,
zero where the package has no constant. STATUS of the serving chain's window
reads SERVING after ``i_rst_n``, because the selector serves chain 0 from the
reset on, so window 0's STATUS reads 0x00001000 with its other inputs quiet.

The C header ``sw/cup_rx_regs.h`` is generated from ``cup_reg_pkg``. Besides
the offsets, fields, reset values and codes it gives the window stride
(``CUP_RX_CHAIN_STRIDE``), the window field of an address
(``CUP_WINDOW_SHIFT`` and ``CUP_WINDOW_MASK``) and
``CUP_RX_CHAIN_ADDR(chain, offset)``, the address of a chain register in a
chain's window. A common register is addressed by its offset alone.

Tests
-----

The testbench drives the register file through an APB driver that checks the
wait-state count of every transfer. Its register model is built from the
register tables of the interface specification by ``dv/regs/regmodel.py``,
so the expected offsets, access types, reset values, field masks and the
block of each register (common or chain, from the register-window table)
never come from the RTL. Every test starts from a random state of
``cup_regs``.

The testbench has the chain count as a parameter, and ``tb_regs_dual`` is its
two-chain build. The scalar stimulus and probes of the testbench stand for
the chain chosen by ``+chain``. A chain register is addressed in that chain's
window, a common register in the first page. The other chain's inputs hold
distinct non-zero constants, so a read of the wrong window or a port of the
wrong chain shows.

=======================  ==========================================================================
test                     checks (single-chain build)
=======================  ==========================================================================
``regs_map``             reset value of every register; PSLVERR and zero data on every unmapped
                         word of the first two pages (0x1000 up is unmapped) and 64 above;
                         ignored PADDR[1:0]; every RW register written with random data and byte
                         strobes three times and read back against the model; RO writes refused
                         without change; WO reads zero; PSTRB zero; CTRL outputs
``regs_commit_cycle``    table follows the shadow while disabled, one cycle behind; commits into
                         either entry while running; a shadow write completing exactly in the
                         commit cycle lands after the copy and applies at the next commit;
                         the datapath reset makes both entries follow; commits ignored then
``regs_sticky``          every implemented ERR and EVT bit from its source, set timing of a counter
                         change, no set on a counter cleared to zero, W1C with byte strobes, a
                         counter set in the clearing cycle wins, ``o_irq`` on and off
``regs_snapshot``        TB_T read in halves across a carry of the low half, RS_PREAMBLE_T
                         snapshot, discriminator read bank across a new symbol
``regs_commands``        time-base defaults, ``o_tb_epoch`` at the reset value before the first
                         LOAD_EPOCH and at ``TB_EPOCH`` of each of two commands from its one
                         pulse on, checked in every cycle through rewrites of the low half, the
                         high half and both back to back (before any command and after each)
                         and through ``TB_CMD`` writes with LOAD_EPOCH zero or its strobe clear,
                         ephemeris staging to ``o_eph_seg``, ARM, ARM with CANCEL, LOAD_PHASE,
                         TX epoch follow and hold, Wiener writes with auto-increment and wrap,
                         partial strobe refused, status inputs with SERVING
``regs_resets``          ``i_rst_n`` in the wait state of a read and in a write access cycle
                         (PREADY stays low, the write is lost), an access in the first cycle after
                         the reset, LOAD_PHASE refused with PSLVERR and a Wiener write taken during
                         the datapath reset, register contents kept through it, a Wiener write as
                         the first access after it ends
``regs_chain``           acquisition, profile, loop and switch configuration at the unit ports
                         after reset and after random writes with random strobes, the kind and
                         chain of ``SW_CFG`` included; every status register from its input,
                         ``TL_OFFSET`` with both signs, ``SW_STATUS`` with eight entries;
                         STATUS lock flags; ``FL_CORR`` and ``TL_CORR`` read in halves with the
                         input changing between them, and a high read without a low read;
                         SW_CMD pulses for each bit and strobe, CANCEL_INDEX up to 7; SW_CMD
                         refused with PSLVERR in the datapath reset of the chain ``SW_CFG``
                         names and taken in the first access after it, and taken when
                         ``SW_CFG`` names a chain the build lacks; switch epoch and root, the
                         root committed with the next frame, a FRAME_CFG0 write in the apply
                         cycle, an apply while disabled
``regs_evq_burst``       FIFO latency at the interrupt; a burst of all 20 codes; four consecutive
                         bursts; two full bursts back to back (12 of the second written, 8
                         dropped, EVQ_OVERFLOW)
``regs_evq_full``        fill to 32 and drop with count; full FIFO with a burst in the pop cycle
                         (burst dropped, head removed); pop and push in one cycle; partial burst
                         (room judged per burst); pop of an empty FIFO, also with a burst
                         entering; pop with its strobe off
``regs_evq_random``      3,000 cycles of random bursts against random pops, with overflow, then
                         every entry compared
``regs_evq_reset``       datapath reset keeps the FIFO and takes events through it, a pop as the
                         first access after it; ``i_rst_n`` with entries queued and bursts in
                         flight, an access in its first cycle after; a burst in the first cycle
                         after ``i_rst_n``
``regs_metrics``         one frame per modulation across the frame-number wrap against the metric
                         model (arrival from the commit time and the profile offset, the profile
                         fields, CFO with saturation, means, EVM sums with bins on thresholds, at
                         zero and at full scale, drop and gap counts, a bin of another frame
                         ignored), each frame's result sent before or after its close at random;
                         a frame without data symbols; the read bank across a frame end; a frame
                         cut by the datapath reset or a disable gives no set; carries of the
                         arrival with offsets of both signs; a result without a kept tap; a
                         result of another frame ignored; a set without a result latched at the
                         next close while the next set takes its early result; a waiting set
                         latched at the datapath reset and a late result ignored;
                         METRICS_READY; ``i_rst_n`` clears the sets
``regs_irq``             ERR 11 to 15 and EVT 4 to 6 each raised, masked, enabled, cleared and
                         raised again; set timing of an event bit and the interrupt; EVQ_NOT_EMPTY
                         and EVQ_LEVEL follow the FIFO, ignore W1C and are masked
``regs_header``          every ``#define`` of ``sw/cup_rx_regs.h`` against ``cup_reg_pkg`` as
                         compiled by the simulator, every package constant present in the
                         header, the header compiled as C, and ``CUP_RX_CHAIN_ADDR`` of five
                         registers of both windows computed by a C program against the stride
                         and offsets of the package. A reset value without a package constant
                         must be zero
=======================  ==========================================================================

=======================  ==========================================================================
test                     checks (two-chain build)
=======================  ==========================================================================
``regs_dual_map``        reset values of both windows and of the common block; every common
                         offset in window 1 refused with PSLVERR and zero data, its common
                         register unchanged; windows 2 to 15 refused; two passes over every
                         register of both windows (RW writes with random strobes and reads
                         against the model, RO reads against each chain's own input, RO writes
                         refused); each chain's outputs from its own window
``regs_dual_evq``        a chain-1 event alone, with CHAIN in EVQ_CODE and its latency; one code
                         on both chains (chain 0 first); interleaved codes of both chains;
                         chain 1's events only in the low codes and chain 0's only in the high
                         ones; all 40 raises in one cycle (32 written, 8 dropped, EVQ_OVERFLOW);
                         a room that ends inside a burst; 3,000 cycles of random bursts of both
                         chains against random pops, then every entry compared
``regs_dual_irq``        every chain-sourced ERR and EVT bit (EVT 9 to 11 included) raised on
                         each chain and set in that chain's window only; counter bits of chain 1
                         in window 1 only; the common bits set in window 0 only, from chain 0's
                         element only; EVQ_NOT_EMPTY, EVQ_LEVEL and EVQ_OVERFLOW in window 0 only,
                         and common bits enabled in window 1 raise no interrupt; the interrupt
                         from window 1 with its set timing; both windows enabled, the interrupt
                         held until the last enabled bit clears
``regs_dual_select``     STATUS.SERVING of both windows and SEL_STATUS for either serving chain;
                         SEL_HANDOVER_T read in halves, SEL_HANDOVER_COUNT, no snapshot from a
                         refused read in window 1; ``o_sw_eph_seg`` from the window that
                         ``SW_CFG`` names; HANDOVER, SATELLITE and BEAM kinds; chain 1's datapath
                         reset refuses SW_CMD naming chain 1 and its LOAD_PHASE, takes SW_CMD
                         naming chain 0, chain 0's LOAD_PHASE and chain 1's Wiener write; CTRL
                         of each window at its own chain's ports; a switch apply of one chain
                         leaves the other chain's epoch and root
``regs_dual_window``     for each window in turn, the chain's own ports against its window with
                         the other chain left alone: frame table and commit, ephemeris staging
                         and ARM, EPH_STATUS, phase load, TX epoch, switch apply at each chain's
                         epoch and root, Wiener write, the acquisition, loop and switch outputs,
                         the status inputs, RS_PREAMBLE_T, the discriminator bank and one
                         metric set
=======================  ==========================================================================

Both windows are instances of one module, so the behaviour inside a window
(a write in the commit cycle, snapshot order, Wiener wrap, the metric
scenarios) is checked in window 0 by the single-chain tests, and the
two-chain tests check window 1's wiring and that each window leaves the
other chain alone.

The event FIFO model in the testbench samples the raise bits of every chain,
T and every pop at each rising edge, writes a burst two edges later with the
room of that cycle in code order, chain 0 first within a code, and pops
after the write. The metric model computes each frame's set from the
stimulus with the formulas of the interface specification, with its own
decision levels taken from ``sqrt``. The read-bank test (``regs_metrics``,
section "read bank") reads ``MET_FRAME`` and four metric registers, lets the
next frame end and latch, reads the other nine and expects the first
frame's values, then reads ``MET_FRAME`` again and expects the new set.

The LLR output testbench checks ``o_drop_tag`` at every step of the drop
count against the symbols that the sink never received, including a step
of two where a refused first bin aborts the symbol before it
(``llr_out_malformed``).

All tests pass with ``make test-regs``. The header is regenerated with
``python3 dv/regs/gen_header.py rtl/regs/cup_reg_pkg.sv sw/cup_rx_regs.h``.
