Sign-off
========

We lay out Cupola-OFDMRX one unit at a time on ASAP7, because the whole block
is far larger than a layout or an equivalence proof can take in one run.
Every unit is taken whole and at full size, also the five past 40,000 cells
(chest, fft, regs, profile and acq). Each unit is synthesized alone against
the unit constraints, placed and routed by the stock OpenROAD flow at the slow
(WC) and fast (BC) corners, and its routed netlist is proved equal to its
RTL. The tool of each step is listed in ``tools/README.rst``.

Flow
----

``make -j2 pnr`` runs every unit in ``PNR_UNITS``, two at a time, and
``make pnr-unit UNIT=name`` runs one. A unit passes when:

- every signal net is routed and the router reports no DRC violation,
- setup and hold slack are zero or more at both corners at 400 MHz,
- the routed netlist is proved equal to the unit RTL.

``syn/check_layout.py`` reads the route, corner and equivalence results of a
unit and fails it on any unmet item, and on any missing report or line. An
undecided proof fails like an unequal one.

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

Every run reads the RTL of one commit (``PNR_REV``, the head by default),
never the working tree. Synthesis and the reference are written from the same
snapshot of that commit, which is kept in the unit folder. Other work commits
RTL while a layout runs, and a reference written after such a commit describes
other logic than the netlist, so its proof cannot pass. This is what kept
the earlier proofs of resamp and regs undecided. Their netlists had been
synthesized a minute or two before a commit to the Farrow filter and to the
metrics, and the references were written after it. The checker then found no
relation between the registers, and the reset made no difference.

``make pnr-current`` writes the reference of ``PNR_REV`` for each unit and
compares it with the one that its routed netlist was proved against. A unit
whose reference is unchanged holds for that commit without a new layout.

Results
-------

The table gives the figures of ``make -j2 pnr`` on the commits in its last
column. Cells are standard cells without fill, first in the synthesized
netlist and then in the routed layout, which adds taps, clock buffers and
repair buffers. Area is the standard-cell area of the layout. Slack is the
worst and total negative slack in ps. Time is the whole run of one unit on a
shared machine, from synthesis to the proof, on 3 cores, with two units
running at once.

========  =============  ============  ======  ==========  ========  =======  ========  =======  ===  =====  =======  =======
unit      netlist cells  layout cells  macros  area (um2)  WC setup  WC hold  BC setup  BC hold  DRC  equal  minutes  RTL
========  =============  ============  ======  ==========  ========  =======  ========  =======  ===  =====  =======  =======
ingest    787            1,362         0       142         841/0     35/0     1287/0    31/0     0    yes    1        c1c1fc9
llr_out   7,144          17,713        6       1,456       330/0     67/0     755/0     25/0     0    yes    1        c1c1fc9
timebase  7,523          9,372         0       1,262       176/0     67/0     969/0     25/0     0    yes    2        ead60f4
loops     11,161         15,768        0       2,038       312/0     50/0     844/0     22/0     0    yes    3        aad7582
switch    15,859         27,921        0       3,828       43/0      61/0     620/0     23/0     0    yes    2        683f053
derot     18,731         28,912        0       3,852       736/0     54/0     1416/0    20/0     0    yes    1        ead60f4
ephem     25,140         39,876        0       5,186       171/0     55/0     1289/0    21/0     0    yes    2        ead60f4
resamp    34,987         43,288        0       6,211       191/0     61/0     974/0     23/0     0    yes    6        ead60f4
eq        38,655         46,414        0       6,400       424/0     61/0     1378/0    22/0     0    yes    3        ead60f4
acq       47,995         62,343        17      8,155       326/0     57/0     1045/0    18/0     0    yes    3        ead60f4
profile   57,703         77,743        30      9,793       509/0     60/0     1185/0    19/0     0    yes    6        aad7582
regs      47,986         72,944        0       9,226       287/0     60/0     762/0     22/0     0    yes    4        7ca3fda
fft       51,737         67,789        20      8,600       462/0     52/0     1137/0    20/0     0    yes    5        ead60f4
chest     150,911        194,310       5       26,561      351/0     54/0     1097/0    20/0     0    yes    9        ead60f4
========  =============  ============  ======  ==========  ========  =======  ========  =======  ===  =====  =======  =======

Every unit routes with no DRC violation, meets setup and hold at both
corners, and its routed netlist is proved equal to its RTL (exit code 0).
The switch table has the least setup slack at the WC corner (43 ps).

The layout found two paths that the synthesis estimate had passed, both
from an input port, where 750 ps of input delay and the hold buffers that
the port's 50 ps minimum delay needs leave about 1.6 ns for logic. The
register file missed by 42 ps where the event FIFO ranked the raised
events ahead of its capture register, so the ranking went back behind it.
The switch table missed by 2 to 5 ps in the ripple subtractors of its ARM
stage, so it now takes the lead against T and against the previewed T and
picks one after the register, and forms each 32-bit difference as two
16-bit parts.

``make pnr-current`` finds the reference of every unit unchanged at commit
c1c1fc9, so all fourteen layouts hold for that RTL.

Gate-level simulation
---------------------

``make gate`` synthesizes the whole block from a snapshot of one commit, with
the unit boundaries kept, and runs two tests on that netlist in the
simulator, with the kit's cell models and no timing:

- ``gate_top_bypass_qpsk`` runs the chain test ``top_bypass_qpsk`` through
  the same generator, testbench and checker as ``make test``. The testbench
  reads its probes at the unit ports.
- ``gate_reset`` starts every register unknown, holds reset for 64 cycles,
  reads ``ID`` and checks for 2,000 cycles that ``o_llr_tvalid``,
  ``o_apb_pready``, ``o_irq`` and ``o_obs_valid`` are known, with
  ``o_llr_tlast`` and ``o_apb_pslverr`` known while their valid is high.

Both tests start from unknown state. Neither is part of the per-landing CI.

On the final RTL (commit 683f053) ``gate_reset`` passes. Its chain test
was still running, on a machine shared with the CI run, when this note was
written, so the last full result of ``make gate`` is that of commit
5663aa8. Both tests pass there (``make gate``), in 39 minutes. The chain test runs all 1.32 M cycles of the case with every
output known, delivers 258 symbols whose LLRs agree with the model, and gives
an equalized EVM of -18.36 dB, as the model does. Two faults showed only
from the unknown start and were fixed in the RTL: the loops read record
registers that a held loop never wrote, and the pilot engine read comb
entries before the first preamble had written them. Under
the random two-state start of ``make test`` the simulator runs the netlist
at a few cycles per second, too slow for the 1.3 M cycles of the case.
