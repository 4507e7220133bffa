Register file
=============

``cup_regs`` is the APB4 slave of the block. It holds every host-visible
register, the per-frame configuration shadow with its two-entry table, the
configuration and status banks of acquisition, the tracking loops and the
switch table, the event FIFO, the per-frame metrics, the sticky status bits
and the interrupt. The register map, access rules, resets and collision
outcomes are specified in the interface specification. This note gives what
verification and integration need beyond it.

Structure
---------

We split the register file into modules by bank, each with its own address
decode. Their read data are ORed, because every address belongs to exactly
one bank.

* ``cup_regs_apb`` is the APB front end. It registers the address and its
  access decode in the setup phase, so the access phase starts from flops.
  Writes complete in the first access cycle. A read selects its word in the
  first access cycle, registers it and completes in the second.
* ``cup_regs_core`` holds CTRL, STATUS, the sticky status and enable
  registers, the interrupt, the time-base registers, the ephemeris staging
  registers and commands, the derotator phase and the TX epoch.
* ``cup_regs_stat`` holds the read-only counters and measurements, the
  64-bit snapshots, the discriminator read bank and the Wiener coefficient
  window. It also turns counter changes into sticky-bit sets.
* ``cup_regs_frame`` holds the shadow and the frame table.
* ``cup_regs_chain`` holds the acquisition, loop and switch-table
  configuration, the switch commands, their status registers and the
  ``FL_CORR`` and ``TL_CORR`` snapshots.
* ``cup_regs_evq`` is the event FIFO.
* ``cup_regs_met`` computes the per-frame metrics. It uses ``cup_regs_sum``
  (frame sum in two lanes, whose clear and add select behind the adder) and
  ``cup_regs_div`` (sequential divider).

Offsets, field positions and reset values are in ``cup_reg_pkg``, together
with the decode function ``reg_access`` that the front end uses for PSLVERR
and ``reg_chain_cmd``, the list of commands into the receive chain that are
refused while the datapath reset is in effect (``WIENER_DATA``,
``DEROT_CMD`` and ``SW_CMD``).

Ports
-----

The unit streams are ``cup_pkg`` types. All outputs are registered unless
the table says otherwise.

============================  ====  ================  =====================================================
port                          dir   type              meaning
============================  ====  ================  =====================================================
``i_clk``                     in    logic             clock
``i_rst_n``                   in    logic             block reset (never the datapath reset)
``i_apb_psel``                in    logic             APB4
``i_apb_penable``             in    logic             APB4
``i_apb_pwrite``              in    logic             APB4
``i_apb_paddr``               in    [15:0]            APB4
``i_apb_pwdata``              in    [31:0]            APB4
``i_apb_pstrb``               in    [3:0]             APB4
``i_apb_pprot``               in    [2:0]             APB4, ignored
``o_apb_pready``              out   logic             APB4, flop gated by ``i_rst_n``
``o_apb_prdata``              out   [31:0]            APB4, zero outside the completing cycle of a read
``o_apb_pslverr``             out   logic             APB4, with PREADY
``o_irq``                     out   logic             interrupt level
``o_enable``                  out   logic             CTRL.ENABLE, to ``cup_switch`` ``i_enable``
``o_dp_reset``                out   logic             CTRL.DP_RESET, the top registers ``i_rst_n & ~o_dp_reset``
``o_acq_bypass``              out   logic             CTRL.ACQ_BYPASS, to ``cup_switch``
``o_accept``                  out   logic             ENABLE and no datapath reset in effect, to ``cup_ingest``
``i_t``                       in    tstamp_t          time base T
``i_tb_status``               in    tb_status_t       time-base status
``i_tb_ev_pps_missing``       in    logic             time-base event pulse
``i_tb_ev_pps_outlier``       in    logic             time-base event pulse
``i_tb_ev_epoch_loaded``      in    logic             time-base event pulse
``o_tb_epoch``                out   tstamp_t          epoch copied at LOAD_EPOCH
``o_tb_epoch_load``           out   logic             LOAD_EPOCH pulse
``o_tb_kp``                   out   [15:0]            TB_KP
``o_tb_ki``                   out   [15:0]            TB_KI
``o_tb_pps_window``           out   [15:0]            TB_PPS_WINDOW
``o_tb_good_edges``           out   [3:0]             TB_GOOD_EDGES
``i_in_gap_count``            in    count_t           ingest counter
``i_in_drop_count``           in    count_t           ingest counter
``i_in_fullscale_count``      in    count_t           ingest counter
``o_eph_seg``                 out   eph_seg_t         ephemeris staging registers
``o_eph_arm``                 out   logic             ARM pulse
``o_eph_cancel``              out   logic             CANCEL pulse
``i_eph_active_valid``        in    logic             ephemeris status
``i_eph_pending_armed``       in    logic             ephemeris status
``i_eph_ev_rejected``         in    logic             ephemeris event pulse
``i_eph_ev_activated``        in    logic             ephemeris event pulse
``i_eph_ev_expired``          in    logic             ephemeris event pulse
``o_phase_load``              out   logic             LOAD_PHASE pulse to ``cup_derot``
``o_phase_value``             out   [47:0]            DEROT_PHASE
``i_derot_sat_count``         in    count_t           derotator counter
``o_tx_epoch``                out   tstamp_t          TX epoch working copy to ``cup_resamp``
``i_commit``                  in    logic             resampler commit pulse
``i_commit_gen``              in    logic             table entry of the commit
``i_preamble_t``              in    tstamp_t          resampler ``o_preamble_t`` (``RS_PREAMBLE_T``)
``i_commit_t``                in    tstamp_t          resampler ``o_commit_t``, valid with ``i_commit``, for ``MET_ARRIVAL``
``i_rs_skip_count``           in    count_t           resampler counter
``i_rs_omit_count``           in    count_t           resampler counter
``i_rs_anchor_count``         in    count_t           resampler counter
``i_rs_window_error_count``   in    count_t           resampler counter
``o_frame_cfg``               out   frame_cfg_tab_t   frame table to the resampler and every later unit
``i_fft_sat_count``           in    count_t           FFT counter
``i_fft_discard_count``       in    count_t           FFT counter
``o_coef_we``                 out   logic             Wiener coefficient write to ``cup_chest``
``o_coef_addr``               out   [9:0]             coefficient address
``o_coef_wdata``              out   [15:0]            coefficient word
``i_disc``                    in    disc_t            discriminators, also for the metrics
``i_comb_valid``              in    logic             channel estimator comb status
``i_ch_overrun_count``        in    count_t           channel estimator counter
``i_llr_drop_count``          in    count_t           LLR output counter
``i_llr_symbol_count``        in    count_t           LLR output counter
``i_mode``                    in    mode_e            ``cup_switch`` mode
``i_ev_mode``                 in    logic             ``cup_switch`` mode-change pulse
``o_acq_cfg``                 out   acq_cfg_t         acquisition configuration
``i_acq_status``              in    acq_status_t      acquisition status and counters
``i_prof``                    in    prof_result_t     delay-profile result, one pulse per closed frame
``o_prof_threshold``          out   [15:0]            PROF_THRESHOLD to ``cup_profile``
``o_loop_cfg``                out   loop_cfg_t        loop gears, schedule, detectors, holds
``i_loop_status``             in    loop_status_t     loop status and corrections
``o_holdover_timeout``        out   [15:0]            HOLDOVER_TIMEOUT to ``cup_switch``
``o_sw_cfg``                  out   sw_cfg_t          switch staging registers
``o_sw_cmd``                  out   sw_cmd_t          SW_CMD bits, one-cycle pulses
``i_sw_status``               in    sw_status_t       switch-table status and counters
``i_sw_apply``                in    sw_apply_t        switch epoch and root, with ``apply``
``i_events``                  in    ev_vec_t          raise bits and data words of codes 1 to 17
``i_obs``                     in    obs_t             equalized trace, for the EVM sums
``i_fcw_ephem``               in    fcw_t             ephemeris FCW, for ``MET_CFO``
============================  ====  ================  =====================================================

``o_accept`` and ``o_dp_reset`` are combined from flops. ``o_accept`` is low
from the cycle after the DP_RESET write until the cycle after the clearing
write, which covers every cycle in which the chain is held in reset.

Timing
------

============================================  =========================================
event                                         effect
============================================  =========================================
write completes in cycle w                    register holds the value from w + 1
LOAD_EPOCH, ARM, CANCEL, LOAD_PHASE in w      output pulse in cycle w + 1
WIENER_DATA in w                              ``o_coef_we`` in w + 1, address then incremented
event pulse at a port in cycle e              sticky bit set from e + 2
counter changes at a port in cycle k          sticky bit set from k + 2
sticky or enable bit set in cycle s           ``o_irq`` high from s + 1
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

The read multiplexer works on the registered address, and its result is
registered before PRDATA. The wide sums of the metrics add 32 bits per cycle
and carry into their upper part one cycle later, and the 64-bit and 48-bit
sums of the arrival time and the CFO take a low and a high step. No input
port feeds an adder: the discriminator terms are registered before the sums,
and the drop and gap counts are stored at the close and subtracted in the
last step of the set. Synthesis of ``cup_regs`` alone at the ASAP7 slow
corner (``make synth`` with ``SYN_TOP=cup_regs`` and
``SYN_SDC=syn/cup_unit.sdc``, 750 ps of input and output delay) meets the
2.5 ns clock with 10 ps to spare by the layout estimate, with 48,568 cells,
10,273 of them flops. The event FIFO holds about half of the flops.

Switch commands and apply
-------------------------

``SW_CMD`` passes every bit written 1 to ``o_sw_cmd`` as a one-cycle pulse,
with CANCEL_INDEX beside it. The register file does not rank bits written
together, because the switch controller defines what a combined command
does. A write of ``SW_CMD`` while the datapath reset is in effect completes
with PSLVERR and gives no pulse, because the switch table is held in reset
then and would lose the command.

On ``i_sw_apply.apply`` with ``new_epoch`` the TX-epoch working copy takes
``tx_epoch``. While the chain is disabled the working copy follows
``TX_EPOCH`` and an apply leaves no trace in it. With ``new_root`` the
ZC_ROOT field of the ``FRAME_CFG0`` shadow takes ``zc_root``, whatever the
state of the chain, and it reaches the frame table with the next commit. A
host write of ``FRAME_CFG0`` completing in the apply cycle lands in the
other fields, and ZC_ROOT takes the switch's root.

Event FIFO
----------

The event FIFO is a 32-entry circular buffer of flops (32 x 104 bits, below
the 4,096-bit limit for macros). A RAM does not serve, because a burst
writes up to 17 entries in one cycle. Three stages lead to the write:

* the raise bits, data words and T of the cycle are registered,
* each raised code gets its rank, the number of raised codes below it, and
  slot k of a compacted burst takes the code of rank k,
* entry ``(wr_ptr + k) mod 32`` takes slot k for every k below
  ``min(total, 32 - count)``, the rest are counted as dropped, and the
  pointers and the count move in the same cycle, with the pop of that cycle.

Every written entry of a burst shares the burst's T stamp. The head
registers are a 32-way select on the read pointer, gated to zero while the
FIFO is empty.

Assertions check that the count never passes 32, equals the pointer
difference, moves by the writes minus the pops, that nothing is written
beyond the room or into a full FIFO, that nothing is popped from an empty
FIFO, and that every event of a burst is written or counted as dropped.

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
bank changes only on a ``MET_FRAME`` read.



Reset values
------------

The time-base defaults (``TB_KP`` and ``TB_KI`` 0xABCC, ``TB_PPS_WINDOW`` 64
cycles, ``TB_GOOD_EDGES`` 3) are the register file's and are the ones that
the time base works with. ``EVQ_LEVEL`` resets to zero, which turns the
EVQ_LEVEL interrupt off. The frame table entries reset to the shadow's
value, and ``cup_reg_pkg`` gives them reset constants of their own so that
the C header carries them. The header has a reset value for every register,
zero where the package has no constant.

Tests
-----

The testbench drives the register file through an APB driver that checks the
wait-state count of every transfer. Its register model is built from the
register tables of the interface specification by ``dv/regs/regmodel.py``,
so the expected offsets, access types, reset values and field masks never
come from the RTL. Every test starts from a random state of ``cup_regs``.

=======================  ==========================================================================
test                     checks
=======================  ==========================================================================
``regs_map``             reset value of every register; PSLVERR and zero data on every unmapped
                         word below 0x1000 and 64 above; ignored PADDR[1:0]; every RW register
                         written with random data and byte strobes three times and read back
                         against the model; RO writes refused without change; WO reads zero;
                         PSTRB zero; CTRL outputs
``regs_commit_cycle``    table follows the shadow while disabled, one cycle behind; commits into
                         either entry while running; a shadow write completing exactly in the
                         commit cycle lands after the copy and applies at the next commit;
                         the datapath reset makes both entries follow; commits ignored then
``regs_sticky``          every implemented ERR and EVT bit from its source, set timing of a counter
                         change, no set on a counter cleared to zero, W1C with byte strobes, a
                         counter set in the clearing cycle wins, ``o_irq`` on and off
``regs_snapshot``        TB_T read in halves across a carry of the low half, RS_PREAMBLE_T
                         snapshot, discriminator read bank across a new symbol
``regs_commands``        time-base defaults, epoch load value held from the command, ephemeris
                         staging to ``o_eph_seg``, ARM, ARM with CANCEL, LOAD_PHASE, TX epoch
                         follow and hold, Wiener writes with auto-increment and wrap, partial
                         strobe refused, status inputs
``regs_resets``          ``i_rst_n`` in the wait state of a read and in a write access cycle
                         (PREADY stays low, the write is lost), an access in the first cycle after
                         the reset, chain commands refused with PSLVERR during the datapath reset,
                         register contents kept through it, a Wiener write as the first access
                         after it ends
``regs_chain``           acquisition, profile, loop and switch configuration at the unit ports
                         after reset and after random writes with random strobes, the four
                         per-loop detector words included; every status register from its input,
                         ``TL_OFFSET`` with both signs; STATUS lock flags; ``FL_CORR`` and ``TL_CORR`` read in halves
                         with the input changing between them, and a high read without a low
                         read; SW_CMD pulses for each bit and strobe, refused with PSLVERR in the
                         datapath reset and taken in the first access after it; switch epoch and
                         root, the root committed with the next frame, a FRAME_CFG0 write in the
                         apply cycle, an apply while disabled
``regs_evq_burst``       FIFO latency at the interrupt; a burst of all 17 codes; four consecutive
                         bursts; two full bursts back to back (15 of the second written, 2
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
                         header, and the header compiled as C. A reset value without a
                         package constant must be zero, and ``ctrl_regmap_header`` reads it
                         back
=======================  ==========================================================================

The event FIFO model in the testbench samples the raise bits, T and every
pop at each rising edge, writes a burst two edges later with the room of
that cycle, and pops after the write. The metric model computes each frame's
set from the stimulus with the formulas of the interface specification,
with its own decision levels taken from ``sqrt``. The read-bank test
(``regs_metrics``, section "read bank") reads ``MET_FRAME`` and four metric
registers, lets the next frame end and latch, reads the other nine and
expects the first frame's values, then reads ``MET_FRAME`` again and expects
the new set.

The LLR output testbench checks ``o_drop_tag`` at every step of the drop
count against the symbols that the sink never received, including a step
of two where a refused first bin aborts the symbol before it
(``llr_out_malformed``).

All tests pass with ``make test-regs``. The header is regenerated with
``python3 dv/regs/gen_header.py rtl/regs/cup_reg_pkg.sv sw/cup_rx_regs.h``.
