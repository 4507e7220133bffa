Switch table
============

The switch table (``cup_switch``) holds the scheduled switches of every
receive chain: four entries per chain, so four in the single-chain build and
eight in the two-chain build, in one shared table. A switch is armed by the
host some time ahead. Each entry names its chain and has a kind:

- BEAM: the chain's new TX epoch and ZC root,
- SATELLITE: as BEAM, with the chain's ephemeris polynomials,
- HANDOVER: the named chain becomes the serving chain of the output selector.

On its commanded sample a BEAM or SATELLITE entry flags the slot at its
chain's ingest and raises that chain's apply strobe, which loads the
ephemeris, hands the TX epoch and ZC root to the register file, resets the
loops, aborts acquisition and moves the chain's mode to ACQUIRE. A HANDOVER
entry raises ``o_handover`` on its sample and touches no chain. The table is
reset by ``i_rst_n`` alone. A chain's datapath reset reaches it as
``i_chain_clear``.

The receiver-mode machine ``cup_switch_mode`` lives in this folder but is no
longer part of the table. Each receive chain instantiates one, with its
apply strobe from the table (section "Receiver modes").

The unit is split into four modules:

- ``cup_switch`` holds the entries, cancels, clears and rejects them, and
  keeps the events, the status and the counts
- ``cup_switch_arm`` judges each ARM in two stages
- ``cup_switch_due`` (one per entry) tracks the distance from T to the
  entry's time in a two-stage pipeline
- ``cup_switch_lane`` (one per chain) holds the chain's next entry, forms its
  mark and registers its apply strobe

Ports
-----

N is ``RX_CHAINS`` (1 or 2). Per-chain ports are packed arrays with chain c
in element c.

========================  ====  =============  ==========================================================
port                      dir   type           meaning
========================  ====  =============  ==========================================================
``i_clk``                 in    logic          clock
``i_rst_n``               in    logic          block reset
``i_chain_clear``         in    logic[N]       chain c's datapath reset is in effect (``DP_RESET_ACTIVE``)
``i_t``                   in    tstamp_t       time base T, the value ingest stamps in the same cycle
``i_load_ahead``          in    logic          high in the three cycles before T takes ``i_load_t``
``i_load_t``              in    tstamp_t       T of the first cycle after an epoch load
``i_cfg``                 in    sw_cfg_t       switch staging registers, with kind and chain
``i_eph_seg``             in    eph_seg_t      ephemeris staging of the chain that ``i_cfg.chain`` names
                                               (start is not used)
``i_cmd``                 in    sw_cmd_t       one-cycle pulses of SW_CMD
``o_mark``                out   logic[N]       BEAM or SATELLITE entry of chain c applies on this
                                               cycle's ``i_t``
``o_mark_index``          out   index[N]       entry of the mark, valid with it
``o_sw_load``             out   logic[N]       chain c's last applied switch was a satellite switch,
                                               registered
``o_sw_seg``              out   eph_seg_t[N]   its polynomials with start equal to its switch time,
                                               registered
``o_apply``               out   sw_apply_t[N]  apply strobe with the entry's epoch and root fields,
                                               registered
``o_handover``            out   handover_t     HANDOVER applies on this cycle's ``i_t``, with its chain
                                               and ``SW_TIME``
``o_ev_applied``          out   logic[N]       SW_APPLIED of chain c: an entry naming chain c applies,
                                               HANDOVER entries included
``o_ev_applied_index``    out   index[N]       its entry
``o_status``              out   sw_status_t    SW_STATUS, SW_APPLIED_COUNT, SW_REJECTED_COUNT
``o_ev``                  out   sw_ev_t        SW_REJECTED, SW_CANCELLED and SEG_DISCARDED, registered
========================  ====  =============  ==========================================================

``o_mark``, ``o_ev_applied`` and ``o_handover.apply`` are the only outputs
that are not registers. They are formed from ``i_t`` through one 32-bit
subtract in the same cycle, so the top level stamps SW_APPLIED with the T of
the applied sample. The index outputs and the chain and time of
``o_handover`` come from the lane registers. Masks and the ARMED field are
``SW_ENTRIES`` wide. Entries above the build's four read zero.

Arming
------

An ARM copies ``i_cfg`` and the Doppler and delay coefficients of
``i_eph_seg`` into a pipeline register in its command cycle ``k``. Later
writes of the staging registers do not reach the entry. In cycle ``k + 1``
the command is judged against the entries armed in that cycle, and an
accepted switch takes the lowest free entry. The entry is armed from cycle
``k + 2``, where the SW_REJECTED event, the LAST fields and the counts also
appear. All reasons are reported together:

======  ==========  ==============================================================
bit     reason      condition, with ``T_w`` the value of ``i_t`` in cycle ``k - 1``
======  ==========  ==============================================================
0       late        ``SW_TIME - T_w < MIN_LEAD * 65536`` (signed 64-bit)
1       conflict    ``|SW_TIME - SW_TIME_e| < 589824 * 65536`` for an armed entry e
                    that names the same chain, or when both are HANDOVER entries
2       full        every entry of the build armed in cycle ``k + 1``
3       absent      CHAIN names a chain that the build does not have
======  ==========  ==============================================================

Cycle ``k - 1`` is the cycle of the ``SW_CMD`` write, because the register
file registers the command pulse. A switch exactly ``MIN_LEAD`` samples
ahead is accepted, and one that is one T unit short is late. Entries of
different chains may share a time. Entries that name one chain, a HANDOVER
entry counted with the chain that it names, are always at least one frame
apart, and so are HANDOVER entries among themselves.

We split every 64-bit difference into halves. The low half and both
candidates of the high half (with and without the borrow) are computed in
the command cycle by parallel 32-bit subtracts, each as two 16-bit parts
because they start at input ports, and cycle ``k + 1`` selects the high half
and compares it with the constant bounds. Whether an entry is a peer of the
command (same chain, or both HANDOVER) is registered in the same stage. An
entry written by the ARM of the cycle before was compared with its old time,
so for that entry the difference to the previous command is used instead.
The first free entry is a one-hot AND of the armed bits, which keeps an
encoder off the due pipeline's time select.

An ARM whose command cycle ``k`` lies in the three cycles before the load
cycle ``L`` or in ``L`` itself (write in ``L - 4`` to ``L - 1``) is also
judged against the loaded T, with the same ``MIN_LEAD`` (see Epoch load).

Rejected commands never enter the table, and their polynomials are dropped
with them. A satellite entry's polynomials leave the table through its own
application, a cancel, a rejection at an epoch load, a chain clear or the
block reset, and only the application loads them.

CANCEL and CLEAR_ALL
--------------------

CANCEL frees entry ``CANCEL_INDEX`` and CLEAR_ALL frees every entry, in the
command cycle, whatever their chains. SW_CANCELLED carries the mask of the
entries freed, and SEG_DISCARDED the satellite entries among them, one cycle
later. A cancel of a free entry, or of an index that the build does not
have, does nothing and raises no event.

The ARM of command cycle ``k`` fills its entry at the end of cycle
``k + 1``. A CANCEL pulse in ``k + 1`` would need a ``SW_CMD`` write that
completes one cycle after the ARM's write, and APB writes complete at least
two cycles apart, so a CANCEL always finds an entry either free or filled.
``a_cancel_not_on_fill`` checks it. A write with ARM and CANCEL (or
CLEAR_ALL) acts as a replacement: the cancel takes effect first and stands
even if the ARM is rejected.

Application
-----------

Entry e is due on the first slot with ``T >= SW_TIME_e``. With ``c`` the
cycle whose ``i_t`` is that T and n the chain that the entry names:

==========  ==============================================================
cycle       outputs
==========  ==============================================================
``c``       BEAM or SATELLITE: ``o_mark[n]`` high, ingest sets ``slot.sw``
            of the slot stamped with this T. HANDOVER: ``o_handover`` with
            chain n and the entry's ``SW_TIME``. Either kind:
            ``o_ev_applied[n]`` with the index, and the top level raises
            SW_APPLIED with chain n
``c + 1``   BEAM or SATELLITE: ``o_apply[n]`` with the entry's fields,
            ``o_sw_load[n]`` and ``o_sw_seg[n]`` take their new values.
            Either kind: SW_APPLIED_COUNT + 1, the entry is free
``c + 2``   chain n's mode is ACQUIRE (DISABLED if its ENABLE was low in
            ``c + 1``), after a BEAM or SATELLITE entry only
==========  ==============================================================

Entries of different chains due on one sample apply together, one on each
chain, and the count grows by their number. A HANDOVER and a BEAM or
SATELLITE entry of the other chain on one sample do the same. ``o_sw_load``
is the satellite flag of the chain's last applied switch and holds until the
chain's next switch. ``o_sw_seg`` changes only on a satellite switch.

T advances by about 65,536 per cycle, steered by the PPS loop, so the mark
compares rather than predicts. Each ``cup_switch_due`` computes
``T - SW_TIME`` of two cycles ago and reports whether it was at least
``-2^28`` (soon), in ``[-2^21, 0)`` (window) or not negative (late). The
free entry that an ARM in judgement would take feeds that ARM's time into
its pipeline in the judging cycle, and the flags are kept only while the
entry stays armed, so an entry filled at the end of cycle ``f`` has flags
from ``f + 2``. Each lane takes the soon entries that name its chain. At
most one of them can be soon, so its fields are copied into the lane's
next-switch register ahead of the mark, and at most one HANDOVER is soon in
the whole table. In cycle ``c`` the window places T within a few samples of
the switch time, and the low 32 bits of ``T - SW_TIME`` decide the crossing.
Each lane has its own subtract, so two chains cost two 32-bit subtracts in
the mark cycle and no longer path.

The mark is exact while every T step is positive and below 2^19 units
(8 samples). The window spans four such steps because the mark in the
cycle before an epoch load uses flags that are three cycles old. A larger
step comes only from an epoch load.

The counts add the marks of the cycle (at most one per chain) and the
rejections (at most the entries plus the ARM) as a step of at most 15 to
their low four bits. The upper bits take a precomputed increment on the
carry, so only a 4-bit add follows the marks and the rejections.

Chain clear
-----------

``i_chain_clear[c]`` is high while chain c's datapath reset is in effect. In
every such cycle the table frees the armed BEAM and SATELLITE entries that
name chain c. In the first cycle this takes the entries that were armed, and
later cycles keep the chain's BEAM and SATELLITE entries clear. An entry
filled by an ARM judged just before the reset is therefore filled and then
cleared in the first reset cycle. SEG_DISCARDED reports the satellite
entries among the cleared ones one cycle later, so the release-1.0 event
comes as the reset begins.

- A HANDOVER entry is never cleared, whichever chain it names. It applies on
  its sample also while the named or the other chain is in reset.
- An entry of chain c that is due in a clear cycle is cleared and not
  applied: no mark, no apply strobe, no SW_APPLIED.
- A CANCEL in a clear cycle takes its entry first, which then shows in
  SW_CANCELLED. In the load cycle of an epoch load, the clear takes its
  entries before the load's rejection, so they are not counted as rejected.
- The other chain's entries, the LAST fields, the counts and the ARM in
  judgement are untouched. The register file refuses a ``SW_CMD`` write
  naming a chain in reset, while one naming the other chain is judged as
  usual.

The block reset ``i_rst_n`` clears the whole table, the LAST fields, the
counts, ``o_sw_load`` and ``o_sw_seg``, and raises no event. The table does
not take the datapath reset otherwise, so its load preview and its ARM
pipeline run through a chain's reset, and the first ``SW_CMD`` write after
the reset is judged as any other.

Epoch load
----------

An epoch load moves T in one step, forwards or backwards. The time base
knows the new value early, so it offers it on ``i_load_t`` with
``i_load_ahead`` high in the three cycles before T takes it. With ``L`` the
first cycle in which ``i_t`` is the new value:

==============  ==============================================================
cycle           table
==============  ==============================================================
``L - 3``       the due pipelines take ``i_load_t`` instead of ``i_t``, for
                three cycles
``L - 1``       flags describe the new T, so the lanes choose their next
                entries among those at or ahead of it. Marks still use the
                flags of one cycle before, which describe the old T
``L``           every armed entry with ``SW_TIME < T``, and every fresh entry
                (below), is rejected and freed, whatever its kind and chain,
                and an entry with ``SW_TIME = T`` applies
``L + 1``       SW_REJECTED with late set and the mask of the rejected
                entries in ``reject_mask``, SEG_DISCARDED for the satellite
                entries among them, SW_REJECTED_COUNT grown by their number
==============  ==============================================================

The flags of ``L`` and ``L + 1`` are formed from the new T while ``i_t``
has already moved by one or two samples, which is the staleness of every
other cycle. An entry ahead of the new T is therefore applied on its own
sample as usual. The LAST fields do not change. A CANCEL or a chain clear in
cycle ``L`` takes its entry, which is then not rejected, and an ARM rejected
in cycle ``L`` shares the SW_REJECTED event, with its reasons ORed into bits
3:0.

An entry filled in the last cycles before ``L`` has no flags for the new T
in time. Its ARM was judged against the old T, so the ARMs of command cycles
``L - 3`` to ``L`` are judged against the loaded T as well and must lead it
by ``MIN_LEAD``:

==============  ==============================================================
command cycle   outcome when the switch leads the loaded T by less
==============  ==============================================================
``L - 3``,      judged before the load and accepted as usual. The entry is
``L - 2``       marked fresh, and in cycle ``L`` it is rejected with the
                entries behind the new T, in the same mask, count and
                SEG_DISCARDED. The LAST fields keep the accepted ARM
``L - 1``,      judged in ``L`` or ``L + 1`` and rejected by itself as late
``L``           (LAST_LATE). Judged in ``L``, it shares the load's event
==============  ==============================================================

Fresh entries are left out of the next-entry choice in the cycles around
the load and the fresh marks clear in ``L``. A fresh entry whose time is
exactly the loaded T is therefore rejected in ``L`` and never applied: the
minimum lead wins over the rule for an entry on the new T. An ARM of command
cycle ``L - 4`` fills its entry in ``L - 3``, whose flags describe the new T
from ``L - 1``, so it is applied or rejected in ``L`` like any older entry.

Receiver modes
--------------

``cup_switch_mode`` keeps its release-1.0 ports and behaviour, and each
chain has its own. Its ``i_apply`` is the chain's ``o_apply[c].apply`` and
its reset is the block reset or the chain's datapath reset in effect, one
cycle ahead of the rest of the chain, so ENABLE written together with
DP_RESET never moves the mode. A HANDOVER never moves a mode.

==========  =====================================  ==========  ======
from        condition                              to          anchor
==========  =====================================  ==========  ======
DISABLED    ENABLE and ACQ_BYPASS                  SYNC        yes
DISABLED    ENABLE and not ACQ_BYPASS              ACQUIRE     no
ACQUIRE     ``i_acq_applied``                      SYNC        yes
HOLDOVER    ``i_acq_applied``                      SYNC        yes
SYNC        ``i_comb_init``                        TRACK       no
SYNC        third ``i_frame_start`` in SYNC        ACQUIRE     no
TRACK       ``i_lol``                              HOLDOVER    no
any         apply strobe, ENABLE high              ACQUIRE     no
any         ENABLE low                             DISABLED    no
any         reset                                  DISABLED    no
==========  =====================================  ==========  ======

Disable has the highest priority, then the apply strobe, then the rows of
the current mode. The mode changes one cycle after its condition, and
``o_ev_mode`` and ``o_anchor`` are high in the first cycle of the new mode.
A failed acquisition leaves ACQUIRE as it is. SYNC gives the preamble after
the re-anchor two full frames and returns to ACQUIRE at the third frame
start without a comb initialization (a comb initialization in that cycle
wins). HOLDOVER counts frame starts from its entry and raises
``o_ev_holdover_timeout`` once per episode when the count reaches
HOLDOVER_TIMEOUT. TRACK to HOLDOVER raises ``o_ev_lock_lost``.

Status
------

========================  ===============================================================
field                     meaning
========================  ===============================================================
ARMED                     one bit per armed entry
LAST_INDEX                entry taken by the last ARM, or for a rejected one the lowest
                          conflicting entry (0 without a conflict)
LAST_REJECTED             the last ARM was rejected
LAST_LATE                 the last ARM was late
LAST_CONFLICT             the last ARM conflicted with an armed entry
LAST_ABSENT               the last ARM named a chain that the build does not have
SW_APPLIED_COUNT          applied entries of every kind, saturating
SW_REJECTED_COUNT         rejected ARMs and entries rejected at a load, saturating
========================  ===============================================================

A full table shows as LAST_REJECTED with none of the other reasons. Only
ARM updates the LAST fields.

Collisions
----------

============================================  ==========================================================
case                                          outcome
============================================  ==========================================================
ARM command in the mark cycle or later        the applying entry is free and no conflict
ARM command in the cycle before the mark      the applying entry still counts (conflict or full)
CANCEL of an entry in its mark cycle          the switch is applied, the cancel does nothing
CANCEL in the cycle an ARM fills the entry    cannot happen through APB, asserted
                                              (``a_cancel_not_on_fill``)
epoch load past armed entries                 rejected as late in the load cycle, see Epoch load
ARM in the four cycles before an epoch load   also judged against the loaded T, see Epoch load
ARM with CANCEL or CLEAR_ALL                  cancel first, then the ARM is judged
entries of both chains on one sample          both apply, each on its own chain
HANDOVER and a BEAM or SATELLITE entry of     both apply on the sample
the other chain on one sample
chain c's reset in its entry's mark cycle     no mark, the entry is cleared (SEG_DISCARDED if
                                              satellite)
chain c's reset in the apply cycle            the switch stands (slot flagged, ``o_apply[c]`` high in
                                              that cycle), the reset then clears the mode
HANDOVER on a sample while either chain is    the HANDOVER applies
in reset
CANCEL and chain clear of one entry           the cancel takes the entry (SW_CANCELLED)
chain clear in the load cycle                 the clear takes the chain's entries, the load rejects
                                              the others behind the new T
ENABLE low in the apply cycle                 the switch applies, the mode goes to DISABLED
apply and ``i_acq_applied`` in one cycle      ACQUIRE, no anchor
============================================  ==========================================================

Assertions
----------

Concurrent assertions at the end of each module check:

- one chain has at most one soon entry and at most one entry that has
  reached its time, and at most one HANDOVER is soon in the table
  (``a_one_soon``, ``a_one_reached``, ``a_one_handover_soon``)
- one apply per chain and sample, always of an entry that names the chain
  (``a_one_apply``), and a HANDOVER raises SW_APPLIED in its chain without a
  mark (``a_handover_event``)
- a mark falls on the first T at or after the entry's time, and every such
  crossing is applied or cleared, while T steps stay below 2^19
  (``a_mark_exact``, ``a_crossing_marked``)
- the late and conflict decisions equal the 64-bit rule with the peers of
  the command, and no entry naming an absent chain is written
  (``a_late_exact``, ``a_conflict_exact``, ``a_absent_never_written``)
- a chain clear never takes a HANDOVER entry, which stays armed until it
  applies, is cancelled or is rejected at a load (``a_handover_not_cleared``,
  ``a_handover_kept``), and it keeps the chain's BEAM and SATELLITE entries
  clear while it lasts (``a_clear_keeps_clear``, ``a_clear_no_switch``)
- in the load cycle exactly the entries behind the new T and the fresh
  entries are rejected, less those cancelled or cleared, and an entry at it
  is applied (``a_load_rejects_behind``, ``a_load_marks_at_t``)
- no switch applies late (``a_never_late``)
- the mark and the apply strobe of a chain move together: ``o_apply``,
  ``o_sw_load`` and ``o_sw_seg`` change only at the edge after the chain's
  mark, the count only with marks, and the applied entry is freed
  (``a_apply_after_mark``, ``a_switch_state_together``,
  ``a_count_with_marks``, ``a_applied_entry_freed``)
- the due flags match the exact distance (``cup_switch_due``)
- the mode is legal, mode events come exactly with changes, anchors only on
  entry to SYNC, lock loss only from TRACK and the timeout only in HOLDOVER
  (``cup_switch_mode``)

Results
-------

Synthesis of the two-chain ``cup_switch`` alone at the ASAP7 slow corner
(``make synth`` with ``SYN_TOP=cup_switch``, a file list of the package
and the unit, and ``SYN_SDC=syn/cup_unit.sdc``, 750 ps of input and output
delay) meets the 2,500 ps clock with 54 ps to spare by the layout estimate,
and with 25 ps at ideal clocks. It has 34,617 cells, 10,606 of them flops,
most of them in the eight entries' polynomials and the two lanes' copies of
the next entry. The latest path runs from ``i_t`` through a lane's 32-bit
subtract to ``o_handover``. Before the due pipelines took their
differences in 16-bit parts, the latest path ran from ``i_load_ahead`` into
a due pipeline's first subtract, with 9 ps to spare, because T now feeds
eight of them. The single-chain build was not synthesized, and no layout
was run on this version.

Tests
-----

``make test-switch`` runs ``tb_switch`` on the single-chain build and
``tb_switch_dual`` (the same testbench with ``RX_CHAINS = 2``). All tests
pass. The
testbench drives the table and one mode machine per chain through the test
wrapper ``tb_switch_unit``, which wires them as a chain does, and compares
every output in every cycle with a cycle model of the table and the mode
machines written from this note, from a random start of the wrapper. The
switch proof and its simulation twin (``formal_sim_switch``) check the same
rules on the two-chain table with their own model.

========================  ======  ===================================================================
test                      chains  covers
========================  ======  ===================================================================
switch_bypass_modes       1       enable with bypass, comb init, bypass changes ignored, SYNC in the
                                  first cycle after a reset with ENABLE high
switch_arm_lead           1       ARM exactly MIN_LEAD ahead accepted, one unit short and one cycle
                                  late rejected, at nominal rate and at +23 and -23 ppm
switch_table_full         1       four entries, full, full with conflict, all three reasons, four
                                  applications
switch_conflict           1       one unit inside a frame on both sides, exactly a frame on both
                                  sides, ARMs one and two cycles apart, ARM one cycle before the mark,
                                  in the mark cycle and in the apply cycle
switch_cancel             1       cancel of satellite and beam entries, of a free entry, clear-all,
                                  ARM with CANCEL and with CLEAR_ALL, no load from cancelled entries,
                                  cancel in the mark cycle
switch_steer              1       30 switches at nominal rate, +23 ppm, -23 ppm, +-1,000 units of
                                  random steering and random steps up to 2^19
switch_jump               1       forward jump of T past an armed time, backward jump and second pass
switch_epoch_load         1       loads past armed entries (mask, SEG_DISCARDED, count, LAST fields
                                  kept), a load onto an entry's time and one unit past it, CANCEL in
                                  the load cycle, ARMs judged in the load cycle
switch_load_fill          1       entries filled by ARMs in command cycles ``L - 4`` to ``L - 2`` with
                                  a time behind the loaded T, rejected at the load and never applied
switch_load_arm           1       ARMs in command cycles ``L - 4`` to ``L``, behind the loaded T or
                                  short of it by less than the lead
switch_load_window        1       ARMs one cycle before, in and after the load cycle, short of the
                                  lead and exactly at it, forwards and backwards, entries on the
                                  loaded T from ARMs 1 to 5 cycles before the load
switch_load_reset         1       the first ARM after a datapath reset around a load, at the
                                  register file's spacing
switch_load_reset_first   1       the same ARM in the very first cycle after the reset
switch_modes              1       every transition of the mode table, failed acquisition, holdover
                                  timeout once, SYNC timeout, switches in every mode, switch and
                                  acquisition result together
switch_mode_order         1       comb initialization with the third SYNC frame start, and a frame
                                  start in the cycle that leaves HOLDOVER
switch_reset              1       datapath reset with armed satellite and beam entries (counts and
                                  LAST fields kept), ARM in the first cycle after it, reset in the
                                  mark and in the apply cycle, block reset clearing everything
switch_absent             1       BEAM, SATELLITE and HANDOVER naming chain 1 rejected (LAST_ABSENT),
                                  with late, conflict and full, a HANDOVER naming chain 0 applied
switch_random             1       20 M cycles of random commands of every kind, chain 1 among them,
                                  mode inputs, enables, datapath and block resets and steering
switch_random_load        1       5 M cycles as in switch_random, with epoch loads forwards and
                                  backwards, and cancels and clear-alls in the load cycle
switch_kinds              2       BEAM, SATELLITE and HANDOVER of each chain: marks, apply strobes,
                                  loads, modes, ``o_handover`` and SW_APPLIED of the right chain
switch_same_time          2       entries of both chains on one sample, ten times under every steering
switch_handover_sat       2       HANDOVER and a SATELLITE entry of the other chain on one sample, both
                                  ways, and a BEAM entry of the HANDOVER's chain refused
switch_chain_clear        2       chain 1's reset before its HANDOVER, the HANDOVER applied in it, an
                                  ARM of chain 0 meanwhile, a reset in the other chain's applied
                                  sample, fill then clear, cancel and clear together, clear in a load
                                  cycle, a HANDOVER applied in its own chain's long reset, block reset
switch_conflict_chains    2       conflicts of one chain, HANDOVER against HANDOVER of the other
                                  chain, exactly a frame apart, ARMs one cycle apart
switch_table_full_chains  2       eight entries, full, full with conflict, all three reasons, pairs of
                                  applications
switch_random_chains      2       10 M cycles of random traffic on two chains with loads, pairs of
                                  entries on one time, chain and block resets
========================  ======  ===================================================================
