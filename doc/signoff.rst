Sign-off
========

We lay out Cupola-OFDMRX one unit at a time on ASAP7, because the whole block
is far larger than a layout or an equivalence proof can take in one run.
Every unit is taken whole and at full size, also the five past 40,000 cells
(chest, fft, regs, profile and acq). Each unit is synthesized alone against
the unit constraints, placed and routed by the stock OpenROAD flow at the slow
(WC) and fast (BC) corners, and its routed netlist is proved equal to its RTL. The tool of each step is listed in
``tools/README.rst``.

Flow
----

``make pnr`` runs every unit in ``PNR_UNITS`` in turn, and
``make pnr-unit UNIT=name`` runs one. A unit passes when:

- every signal net is routed and the router reports no DRC violation,
- setup and hold slack are zero or more at both corners at 400 MHz,
- the routed netlist is proved equal to the unit RTL.

``syn/check_layout.py`` reads the route, corner and equivalence results of a
unit and fails it on any unmet item, and on any missing report or line.

All units share one layout config (``syn/config.mk``) and one constraint
file (``syn/cup_unit.sdc``):

- one 2.5 ns clock on ``i_clk``, with 50 ps of setup uncertainty and 10 ps
  of hold uncertainty,
- a maximum delay of 750 ps and a minimum delay of 50 ps on every input and
  output, because a neighbouring unit launches or captures each port from a
  register,
- the SRAM macros with a 2 um halo, and a hold repair margin of 25 ps.

The constraint file has two exceptions:

- ``i_pps`` is a false path, because it enters through the two-flop
  synchronizer.
- The reset inputs are false paths until the floorplan is done, because each
  reset is one unbuffered net until placement buffers it. The floorplan hook
  (``syn/time_resets.tcl``) removes the exception, so placement, clock tree,
  routing and the final report time the resets as data inputs.

The equivalence proof compares the routed netlist with a reference written
from the RTL, guided by the inner stages of the unit synthesis. The SRAM
macros are compared at their pins.

Results
-------

The table gives the figures of ``make pnr``. Cells are standard cells without
fill, first in the synthesized netlist and then in the routed layout, which
adds taps, clock buffers and repair buffers. Area is the standard-cell area
of the layout. Slack is the worst and total negative slack in ps. Time is the
whole run of one unit on a shared machine, from synthesis to the proof, on
3 cores (2 for acq, fft, chest and profile).

========  =============  ============  ======  ==========  ========  =======  ========  =======  ===  =====  =======
unit      netlist cells  layout cells  macros  area (um2)  WC setup  WC hold  BC setup  BC hold  DRC  equal  minutes
========  =============  ============  ======  ==========  ========  =======  ========  =======  ===  =====  =======
ingest    787            1,362         0       142         841/0     35/0     1287/0    31/0     0    yes    1
llr_out   7,144          17,713        6       1,456       330/0     67/0     755/0     25/0     0    yes    1
timebase  7,350          9,083         0       1,228       168/0     61/0     964/0     24/0     0    yes    1
loops     10,560         15,022        0       1,944       363/0     48/0     899/0     24/0     0    yes    1
switch    14,618         25,906        0       3,642       42/0      50/0     572/0     19/0     0    yes    3
derot     18,101         28,210        0       3,763       576/0     62/0     1413/0    24/0     0    yes    1
ephem     21,753         36,318        0       4,652       238/0     63/0     1256/0    22/0     0    yes    4
resamp    29,998         38,146        0       5,414       127/0     60/0     944/0     22/0     0    no     15
eq        32,294         38,494        0       5,230       206/0     60/0     1362/0    23/0     0    yes    5
acq       45,071         58,723        17      7,689       219/0     62/0     1021/0    19/0     0    yes    9
profile   45,383         54,896        20      7,295       469/0     55/0     1240/0    19/0     0    yes    13
regs      47,750         70,368        0       8,969       0/0       54/0     620/0     22/0     0    no     30
fft       49,213         67,005        20      8,370       238/0     45/0     1036/0    16/0     0    yes    7
chest     145,355        185,822       5       25,158      336/0     47/0     1069/0    22/0     0    yes    22
========  =============  ============  ======  ==========  ========  =======  ========  =======  ===  =====  =======

Every unit routes with no DRC violation and meets setup and hold at both
corners. Twelve of the fourteen routed netlists are proved equal to their RTL.

For resamp and regs the proof ended undecided (exit code 2) after 13 and 20
minutes, so these two units fail sign-off. The checker paired none of their
registers, and some registers of the reference have no partner because
synthesis, which takes the reset to be asserted at the start, made them
constant. We reran both jobs with the reset named (``i_rst_n`` low for one
cycle) and stopped them undecided after 43 minutes (resamp) and 46 minutes
(regs).

Gate-level simulation
---------------------

``make gate`` synthesizes the whole block with the unit boundaries kept and
runs two tests on that netlist in the simulator, with the kit's cell models
and no timing:

- ``gate_top_bypass_qpsk`` runs the chain test ``top_bypass_qpsk`` through
  the same generator, testbench and checker as ``make test``. The testbench
  reads its probes at the unit ports.
- ``gate_reset`` starts every register unknown, holds reset for 64 cycles,
  reads ``ID`` and checks for 2,000 cycles that ``o_llr_tvalid``,
  ``o_apb_pready``, ``o_irq`` and ``o_obs_valid`` are known, with
  ``o_llr_tlast`` and ``o_apb_pslverr`` known while their valid is high.

Both tests start from unknown state. Neither is part of the per-landing CI.

Both pass (``make gate``). The chain test runs all 1.32 M cycles of the
case with every output known, delivers 258 symbols whose LLRs agree with
the model, and gives an equalized EVM of -18.36 dB, as the model does. Two
faults showed only from the unknown start and were fixed in the RTL: the
loops read record registers that a held loop never wrote, and the pilot
engine read comb entries before the first preamble had written them. Under
the random two-state start of ``make test`` the simulator runs the netlist
at a few cycles per second, too slow for the 1.3 M cycles of the case.
