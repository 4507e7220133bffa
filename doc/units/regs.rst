Register file
=============

``cup_regs`` is the APB4 slave of the block. It holds every host-visible
register of the units that exist today, the per-frame configuration shadow
with its two-entry table, the sticky status bits and the interrupt. The
register map, access rules, resets and collision outcomes are specified in
the interface specification. This note gives what verification and
integration need beyond it.

Structure
---------

We split the register file into four modules, each with its own address
decode:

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

Offsets, field positions and reset values are in ``cup_reg_pkg``, together
with the decode function ``reg_access`` that the front end uses for PSLVERR.
Registers that are not implemented yet are decoded there, so they are mapped
and answer as the specification says. Their banks read zero.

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
``i_preamble_t``              in    tstamp_t          resampler ``o_preamble_t``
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
``i_disc``                    in    disc_t            channel estimator discriminators
``i_comb_valid``              in    logic             channel estimator comb status
``i_ch_overrun_count``        in    count_t           channel estimator counter
``i_llr_drop_count``          in    count_t           LLR output counter
``i_llr_symbol_count``        in    count_t           LLR output counter
``i_mode``                    in    mode_e            ``cup_switch`` mode
``i_ev_mode``                 in    logic             ``cup_switch`` mode-change pulse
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
============================================  =========================================

Every path from a flop to a flop crosses at most one 32-bit compare or a
two-level address decode, which fits the 2.5 ns clock with margin. The read
multiplexer works on the registered address, and its result is registered
before PRDATA.

Reset values
------------

The time-base gain and window defaults (``TB_KP`` 0x0100, ``TB_KI`` 0x0010,
``TB_PPS_WINDOW`` 4096 cycles, ``TB_GOOD_EDGES`` 3) are our choice, made
before the time-base note existed. The time base must accept them. If its
note fixes other values, ``cup_reg_pkg`` and the interface specification
change together.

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
``regs_header``          every ``#define`` of ``sw/cup_rx_regs.h`` against ``cup_reg_pkg`` as
                         compiled by the simulator, every package constant present in the
                         header, and the header compiled as C
=======================  ==========================================================================

All tests pass with ``make test-regs``. The testbenches of both units also
build and pass in Verilator 5.052 (``--binary --timing --assert``), which
the coverage run will use. The header is regenerated with
``python3 dv/regs/gen_header.py rtl/regs/cup_reg_pkg.sv sw/cup_rx_regs.h``.

Not built yet
-------------

The event FIFO, the per-frame metrics, the switch table and the acquisition
and loop registers are mapped but read zero. Their sticky bits (ERR 11 to 15,
EVT 4 to 7) are never set.
