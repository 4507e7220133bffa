Sign-off
========

We lay out Cupola-OFDMRX one unit at a time on ASAP7, because the whole block
is far larger than a layout or an equivalence proof can take in one run. The
block has two receive chains. Each chain holds ingest, ephem, derot,
resamp, fft, chest, acq, loops, profile and the receiver-mode machine
(switch_mode), and the chains share regs, timebase, switch, select, eq and
llr_out. Both chains instantiate the same chain modules with the same
parameters, so one layout of a chain unit stands for both of its copies.
Every unit is taken whole and at full size, also the five past 40,000 cells
(chest, regs, profile, fft and acq). Each unit is synthesized alone against
the unit constraints, placed and routed by the stock OpenROAD flow at the
slow (WC) and fast (BC) corners, and its routed netlist is proved equal to
its RTL. The tool of each step is listed in ``tools/README.rst``.

The logic of the chain and of the top level outside the units has no layout
of its own. It is small (the architecture note, section Synthesis, gives its
cells), and full-size synthesis and the gate-level tests cover it.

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
- a core at 45 % utilization, the SRAM macros with a 2 um halo, and a hold
  repair margin of 25 ps.

The register file is the one unit with a fixed die, 210 um by 210 um. With a
window for each chain it has 7,977 ports, and the edge of a die at 45 %
utilization has only 7,004 pin positions, so pin placement stopped there.
The fixed die offers 8,688 positions and leaves the core at 29 %
utilization.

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
``make pnr-same PNR_BASE=a PNR_REV=b`` writes the references of both
commits and compares them, without a layout folder. Run with
``PNR_BASE=210d856 PNR_REV=40d20a7``, it found the same reference for the
ten units whose layouts below were made on commit 210d856 (switch_mode,
ingest, select, llr_out, loops, derot, switch, eq, profile and regs), and
with ``PNR_BASE=40d20a7 PNR_REV=dab8cc9`` it found the same reference for
those ten and for timebase, laid out on commit 9869a4a, whose reference
``make pnr-current PNR_REV=40d20a7`` had found unchanged. Those layouts and
proofs therefore hold for commit dab8cc9. ``make pnr-current
PNR_REV=dab8cc9`` found the references of the other five units (acq,
chest, ephem, fft and resamp) unchanged since the commits of their runs.

Results
-------

The table gives the figures of ``make pnr-unit`` for the six units whose
RTL changed after commit 210d856 (acq, chest, ephem, fft, resamp and
timebase), each run on the commit named in its row with ``PNR_CORES=2`` or
3, and of ``make -j3 pnr PNR_REV=210d856 PNR_CORES=2`` for the other ten. Cells are
standard cells without fill, first in the synthesized netlist and then in
the routed layout, which adds taps, clock buffers and repair buffers. Area
is the standard-cell area of the layout. Slack is the worst and total
negative slack in ps. Time is the whole run of one unit, from synthesis to
the proof, with up to three runs at once.

===========  =============  ============  ======  ==========  ========  =======  ========  =======  ===  =====  =======  =======
unit         netlist cells  layout cells  macros  area (um2)  WC setup  WC hold  BC setup  BC hold  DRC  equal  minutes  RTL
===========  =============  ============  ======  ==========  ========  =======  ========  =======  ===  =====  =======  =======
switch_mode  161            240           0       23          872/0     31/0     1309/0    32/0     0    yes    0        210d856
ingest       787            1,362         0       142         841/0     35/0     1287/0    31/0     0    yes    1        210d856
select       4,978          8,265         0       991         427/0     54/0     1466/0    25/0     0    yes    1        210d856
timebase     7,532          9,410         0       1,260       172/0     60/0     968/0     24/0     0    yes    1        9869a4a
llr_out      8,153          18,544        6       1,564       137/0     72/0     807/0     27/0     0    yes    1        210d856
loops        11,124         15,839        0       2,043       361/0     53/0     835/0     22/0     0    yes    1        210d856
derot        18,739         29,025        0       3,856       707/0     59/0     1425/0    24/0     0    yes    1        210d856
ephem        26,971         42,390        0       5,639       248/0     62/0     999/0     23/0     0    yes    1        d7221fd
switch       34,055         51,246        0       7,238       85/0      62/0     573/0     24/0     0    yes    2        210d856
resamp       35,884         44,506        0       6,379       139/0     57/0     950/0     22/0     0    yes    3        d7221fd
eq           39,352         46,989        0       6,486       409/0     60/0     1326/0    21/0     0    yes    3        210d856
acq          40,976         53,681        17      7,013       332/0     49/0     1055/0    18/0     0    yes    2        d7221fd
fft          52,866         69,289        20      8,796       188/0     52/0     1002/0    14/0     0    yes    2        f78928d
profile      58,178         72,790        30      9,531       487/0     60/0     1161/0    23/0     0    yes    2        210d856
regs         84,904         156,439       0       18,441      64/0      44/0     630/0     12/0     0    yes    12       210d856
chest        169,378        212,205       5       29,383      363/0     48/0     674/0     10/0     0    yes    5        d7221fd
===========  =============  ============  ======  ==========  ========  =======  ========  =======  ===  =====  =======  =======

Every unit routes with no DRC violation, meets setup and hold at both
corners, and its routed netlist is proved equal to its RTL (exit code 0).
Each changed unit was laid out anew from its RTL, so the tree holds no ECO
or metal-change script.

The register file has the least slack of all units, 64 ps of setup at the
WC corner and 12 ps of hold at the BC corner. Its layout has 71,535 more
cells than its netlist. Repair found 7,856 endpoints with hold violations,
close to its number of ports, and inserted about 47,800 hold buffers.

In release 1.0 the layout found two paths that the synthesis estimate had
passed, both from an input port, where 750 ps of input delay and the hold
buffers that the port's 50 ps minimum delay needs leave about 1.6 ns for
logic. The register file missed by 42 ps where the event FIFO ranked the
raised events ahead of its capture register, so the ranking went back behind
it. The switch table missed by 2 to 5 ps in the ripple subtractors of its
ARM stage, so it now takes the lead against T and against the previewed T
and picks one after the register, and forms each 32-bit difference as two
16-bit parts.

Full-size synthesis
-------------------

``make synth`` synthesizes the whole two-chain block flat, and the
architecture note (section Synthesis) explains why it builds against 300 ps
of setup uncertainty and times against the constraints' 50 ps. Both builds of
commit dab8cc9 give:

==================================  ======================  ======================
item                                built at 300 ps         built at 50 ps
                                    (``make synth``)        (``make synth
                                                            SYN_BUILD_UNCERTAINTY=-``)
==================================  ======================  ======================
cells                               998,178                 994,888
registers                           248,922                 248,922
cell area, macros included          289,075 um^2            288,689 um^2
layout estimate                     met, 29 ps to spare     met, 61 ps to spare
ideal clocks, worst slack           +19.2 ps                -377.2 ps
ideal clocks, negative endpoints    0                       165
ideal clocks, total negative slack  0                       -13.80 ns
==================================  ======================  ======================

The default build is clean. The build at 50 ps misses, as the single-chain
build did, and its negative endpoints are listed by unit in the
architecture note. The worst endpoint of the default build is in the SNR
test of chain 1's loops, whose routed unit meets setup with 361 ps to spare
at the WC corner.

Gate-level simulation
---------------------

``make gate`` synthesizes the whole block from a snapshot of one commit, with
the unit boundaries kept, and runs two tests on that netlist in the
simulator, with the kit's cell models and no timing:

- ``gate_top_bypass_qpsk`` runs the chain test ``top_bypass_qpsk`` through
  the same generator, testbench and checker as ``make test``. The case has
  one chain, so the testbench drives chain 0 of the two-chain netlist and
  the wrapper holds the sample input of chain 1 idle. The testbench reads
  its probes at the unit ports of the chain it drives.
- ``gate_reset`` starts every register unknown, holds reset for 64 cycles,
  reads ``ID`` and checks for 2,000 cycles that ``o_llr_tvalid``,
  ``o_apb_pready``, ``o_irq``, ``o_obs_valid`` and ``o_obs_chain`` are
  known, with ``o_llr_tlast`` and ``o_apb_pslverr`` known while their valid
  is high.

Both tests start from unknown state. Neither is part of the per-landing CI.

Both pass on commit dab8cc9 (``make gate PNR_CORES=3``). The netlist has
1,016,286 cells and 252,106 registers. The chain test runs all 1.32 M cycles
of the case with every output known and delivers 258 symbols with no drop
flag. The 254 symbols of the transmitted frames give LLRs whose signs agree
with the model everywhere (largest difference 1) and an equalized EVM of
-18.364 dB, as the model does. It took 45 minutes on a machine shared with
the CI run (16 minutes alone on commit 210d856), and ``gate_reset`` 10
seconds.

Chain 1 and the handover are not run at gate level.
