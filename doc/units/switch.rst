Switch controller
=================

``cup_switch`` owns the receiver mode. Today it is the mode machine alone.
The switch table, late rejection and the apply strobe come later, and their
registers are already in the interface specification. Its ``i_rst_n`` is
the datapath reset, so a datapath reset returns the mode to DISABLED.

Ports
-----

================  ====  ========  ==================================================
port              dir   type      meaning
================  ====  ========  ==================================================
``i_clk``         in    logic     clock
``i_rst_n``       in    logic     datapath reset
``i_enable``      in    logic     CTRL.ENABLE
``i_acq_bypass``  in    logic     CTRL.ACQ_BYPASS
``i_comb_init``   in    logic     pulse, a preamble initialized the comb
``o_mode``        out   mode_e    receiver mode, registered
``o_anchor``      out   logic     re-anchor pulse to the resampler, registered
``o_ev_mode``     out   logic     one-cycle pulse with every mode change, registered
================  ====  ========  ==================================================

Behaviour
---------

The transition table is the one of the interface specification, Receiver
modes. The mode changes at the clock edge that samples its condition, so
``o_mode`` shows the new mode one cycle after the condition is present.
``o_anchor`` and ``o_ev_mode`` are high in the first cycle of the new mode.

* Disable wins over every other condition in the same cycle.
* ACQ_BYPASS is sampled only in DISABLED. Setting it in ACQUIRE does not
  leave ACQUIRE.
* ``i_comb_init`` is used only in SYNC.
* The reset gives no ``o_ev_mode`` pulse. When the datapath reset ends with
  ENABLE high, the first cycle out of reset takes the DISABLED exit, so the
  resampler is re-anchored then.
* HOLDOVER has no entry yet. Its exit is disable, as for every mode.

Concurrent assertions check that the mode is legal, that ``o_ev_mode``
pulses exactly on changes, that ``o_anchor`` comes only on the entry to SYNC
from DISABLED, and that disable reaches DISABLED in one cycle.

Tests
-----

========================  ==========================================================================
test                      checks
========================  ==========================================================================
``switch_bypass_modes``   enable with bypass to SYNC with exactly one anchor, comb init to TRACK,
                          bypass changes in TRACK and ACQUIRE ignored, disable from TRACK, enable
                          without bypass to ACQUIRE, datapath reset from ACQUIRE and from TRACK,
                          SYNC in the first cycle after the reset with ENABLE high
``switch_random``         20,000 cycles of random enable, bypass, comb-init and reset, with every
                          output compared each cycle to a model of the transition table
========================  ==========================================================================

Both start from a random state of ``cup_switch`` and pass with
``make test-switch``.
