Switch controller
=================

The switch controller (``cup_switch``) holds a table of four scheduled beam
and satellite switches and owns the receiver mode. A switch is armed by the
host some time ahead, and on its commanded sample it flags the slot at
ingest, loads the ephemeris, hands the new TX epoch and ZC root to the
register file, resets the loops, aborts acquisition and moves the mode to
ACQUIRE. Its ``i_rst_n`` is the datapath reset.

The unit is split into three modules:

- ``cup_switch_table`` holds the entries, judges ARM, CANCEL and CLEAR_ALL,
  and raises the mark and the apply strobe
- ``cup_switch_due`` (one per entry) tracks the distance from T to the
  entry's time in a two-stage pipeline
- ``cup_switch_mode`` is the receiver-mode machine with its SYNC and
  holdover frame counts

Ports
-----

=========================  ====  ============  ==========================================================
port                       dir   type          meaning
=========================  ====  ============  ==========================================================
``i_clk``                  in    logic         clock
``i_rst_n``                in    logic         datapath reset
``i_enable``               in    logic         CTRL.ENABLE
``i_acq_bypass``           in    logic         CTRL.ACQ_BYPASS
``i_comb_init``            in    logic         pulse, a preamble initialized the comb
``i_t``                    in    tstamp_t      time base T, the value ingest stamps in the same cycle
``i_load_ahead``           in    logic         high in the three cycles before T takes ``i_load_t``
``i_load_t``               in    tstamp_t      T of the first cycle after an epoch load
``i_cfg``                  in    sw_cfg_t      switch staging registers
``i_eph_seg``              in    eph_seg_t     ephemeris staging registers (start is not used)
``i_cmd``                  in    sw_cmd_t      one-cycle pulses of SW_CMD
``i_acq``                  in    acq_result_t  not used, the loops report a taken result on ``i_acq_applied``
``i_acq_applied``          in    logic         pulse, an acquisition result was added to the loops
``i_lol``                  in    logic         pulse, loss of lock
``i_frame_start``          in    logic         resampler commit pulse, one per frame
``i_holdover_timeout``     in    logic[15:0]   HOLDOVER_TIMEOUT in frames, 0 turns the event off
``o_mode``                 out   mode_e        receiver mode, registered
``o_anchor``               out   logic         re-anchor pulse to the resampler, registered
``o_ev_mode``              out   logic         pulse in the first cycle of every new mode, registered
``o_mark``                 out   logic         to ingest, high in the cycle whose ``i_t`` is the commanded sample
``o_mark_index``           out   logic[1:0]    entry of the mark, valid with ``o_mark``
``o_sw_load``              out   logic         the last applied switch was a satellite switch, registered
``o_sw_seg``               out   eph_seg_t     its polynomials with start equal to its switch time, registered
``o_apply``                out   sw_apply_t    apply strobe with the entry's epoch and root fields, registered
``o_status``               out   sw_status_t   SW_STATUS, SW_APPLIED_COUNT, SW_REJECTED_COUNT
``o_ev``                   out   sw_ev_t       event pulses, registered
=========================  ====  ============  ==========================================================

``o_mark`` is the only output that is not a register. It is formed from
``i_t`` through one 32-bit subtract in the same cycle. ``o_mark_index`` is
the next-switch register. The top level raises SW_APPLIED from these two,
so the event is stamped with the T of the applied sample, one cycle ahead
of ``o_ev.applied``.

Arming
------

An ARM copies ``i_cfg`` and the Doppler and delay coefficients of
``i_eph_seg`` into a pipeline register in its command cycle ``k``. Later
writes of the staging registers do not reach the entry. In cycle ``k + 1``
the command is judged against the entries armed in that cycle, and an
accepted switch takes the lowest free entry. The entry is armed from cycle
``k + 2``, where the SW_REJECTED event, the LAST fields and the counts also
appear. A command is rejected whole for any of three reasons, which are all
reported together:

======  ==========  ==============================================================
bit     reason      condition, with ``T_w`` the value of ``i_t`` in cycle ``k - 1``
======  ==========  ==============================================================
0       late        ``SW_TIME - T_w < MIN_LEAD * 65536`` (signed 64-bit)
1       conflict    ``|SW_TIME - SW_TIME_e| < 589824 * 65536`` for an armed entry e
2       full        all four entries armed in cycle ``k + 1``
======  ==========  ==============================================================

Cycle ``k - 1`` is the cycle of the ``SW_CMD`` write, because the register
file registers the command pulse, so the lead is measured from the same T as
the ephemeris measures its own. A switch exactly ``MIN_LEAD`` samples ahead
is accepted, and one that is one
T unit short (for example the deadline of the previous cycle) is late. Two
armed times are therefore at least one frame apart.

We split every 64-bit difference into halves. The low half and both
candidates of the high half (with and without the borrow) are computed in
the command cycle by parallel 32-bit subtracts, and cycle ``k + 1`` selects
the high half and compares it with the constant bounds, whose low halves
are zero. An entry written by the ARM of the cycle before was compared with
its old time, so for that entry the difference to the previous command is
used instead. ARMs written by APB are two cycles apart in any case.

An ARM whose command cycle ``k`` lies in the three cycles before the load
cycle ``L`` or in ``L`` itself (write in ``L - 4`` to ``L - 1``) is also
judged against the loaded T, with the same ``MIN_LEAD`` (see Epoch load).
Stage A forms that difference in parallel from the value the due pipelines
take, which is ``i_load_t`` while ``i_load_ahead`` is high and ``i_t`` in
the load cycle.

Rejected commands never enter the table, and their polynomials are dropped
with them. A satellite entry's polynomials leave the table through its own
application, a cancel, a rejection at an epoch load or the datapath reset,
and only the application loads them.

CANCEL and CLEAR_ALL
--------------------

CANCEL frees entry ``CANCEL_INDEX`` and CLEAR_ALL frees every entry, in the
command cycle. SW_CANCELLED carries the mask of the entries freed, and
SEG_DISCARDED the satellite entries among them, one cycle later. A cancel of
a free entry does nothing and raises no event.

The ARM of command cycle ``k`` fills its entry at the end of cycle
``k + 1``. A CANCEL pulse in ``k + 1`` would need a ``SW_CMD`` write that
completes one cycle after the ARM's write, and APB writes complete at least
two cycles apart, so a CANCEL always finds an entry either free or filled.
``a_cancel_not_on_fill`` checks it. A unit testbench that drives ``i_cmd``
directly must keep its pulses two cycles apart as well.

A write with ARM and CANCEL (or CLEAR_ALL) acts as a replacement. The cancel
takes effect first and the ARM is judged without the freed entries, so a
switch can be moved by less than a frame in one write. The cancel stands
even if the ARM is rejected.

Application
-----------

Entry e is due on the first slot with ``T >= SW_TIME_e``. With ``c`` the
cycle whose ``i_t`` is that T:

==========  ==============================================================
cycle       outputs
==========  ==============================================================
``c``       ``o_mark`` high, ingest sets ``slot.sw`` of the slot stamped with this T,
            the top level raises SW_APPLIED
``c + 1``   ``o_apply`` with the entry's fields, SW_APPLIED with the index,
            ``o_sw_load`` and ``o_sw_seg`` take their new values,
            SW_APPLIED_COUNT + 1, the entry is free
``c + 2``   ``o_mode`` is ACQUIRE (DISABLED if ENABLE was low in ``c + 1``)
==========  ==============================================================

``o_sw_load`` is the satellite flag of the last applied switch and holds
until the next switch. ``o_sw_seg`` changes only on a satellite switch,
with start equal to its switch time, and is stable while the flagged slot
passes the ephemeris input in ``c + 1``.

T advances by about 65,536 per cycle, steered by the PPS loop, so the mark
compares rather than predicts. Each ``cup_switch_due`` computes
``T - SW_TIME`` of two cycles ago and reports whether it was at least
``-2^28`` (soon), in ``[-2^21, 0)`` (window) or not negative (late). The
free entry that an ARM in judgement would take feeds that ARM's time into
its pipeline in the judging cycle, and the flags are kept only while the
entry stays armed, so an entry filled at the end of cycle ``f`` has flags
from ``f + 2``. At most one entry can be soon, so its fields are copied into a next-switch register
ahead of the mark. In cycle ``c`` the window places T within a few samples
of the switch time, and the low 32 bits of ``T - SW_TIME`` decide the
crossing.

The mark is exact while every T step is positive and below 2^19 units
(8 samples). The window spans four such steps because the mark in the
cycle before an epoch load uses flags that are three cycles old (below). A
larger step comes only from an epoch load.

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
``L - 1``       flags describe the new T, so the next-switch register is
                chosen among the entries at or ahead of it. Marks still
                use the flags of one cycle before, which describe the old T
``L``           every armed entry with ``SW_TIME < T``, and every fresh entry
                (below), is rejected and freed, and an entry with
                ``SW_TIME = T`` is marked
``L + 1``       SW_REJECTED with late set and the mask of the rejected
                entries in ``reject_mask``, SEG_DISCARDED for the satellite
                entries among them, SW_REJECTED_COUNT grown by their number
==============  ==============================================================

The flags of ``L`` and ``L + 1`` are formed from the new T while ``i_t``
has already moved by one or two samples, which is the staleness of every
other cycle. An entry ahead of the new T is therefore marked on its own
sample as usual, also one or two samples after the load. The LAST fields do
not change.

- A CANCEL in cycle ``L`` takes its entry, which is then not rejected.
- An ARM rejected in cycle ``L`` shares the SW_REJECTED event. Its reasons
  are ORed into bits 2:0 and the count grows by both.

An entry filled in the last cycles before ``L`` has no flags for the new T
in time, or none early enough to be marked on a sample just after ``L``.
Its ARM was judged against the old T, so the ARMs of command cycles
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

Fresh entries are left out of the next-switch choice in the cycles around
the load and the fresh marks clear in ``L``. A fresh entry whose time is
exactly the loaded T is therefore rejected in ``L`` and never marked: the
minimum lead wins over the rule for an entry on the new T. An ARM of command cycle
``L - 4`` fills its entry in ``L - 3``, whose flags describe the new T from
``L - 1``, so it is marked or rejected in ``L`` like any older entry.

Receiver modes
--------------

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
any         datapath reset                         DISABLED    no
==========  =====================================  ==========  ======

Disable has the highest priority, then the apply strobe, then the rows of
the current mode, so a switch wins over an acquisition result in the same
cycle. The mode changes one cycle after its condition. ``o_ev_mode`` and
``o_anchor`` are high in the first cycle of the new mode, and every change
except one by reset gives ``o_ev_mode``.

- A failed acquisition leaves ACQUIRE as it is, because acquisition retries
  on the next frame by itself.
- SYNC gives the preamble after the re-anchor two full frames. If no comb
  initialization has come by the third frame start seen in SYNC, the mode
  returns to ACQUIRE, which we prefer to a SYNC that never ends.
- HOLDOVER counts frame starts from its entry. When the count reaches
  HOLDOVER_TIMEOUT, ``o_ev.holdover_timeout`` pulses once per holdover
  episode and the mode stays in HOLDOVER, where acquisition goes on. A
  timeout lowered below the count fires at the next frame start.
- TRACK to HOLDOVER raises ``o_ev.lock_lost`` with the mode event.
- A switch that falls while ENABLE is low is applied to the table, the
  ephemeris and the register file as usual, and the mode stays DISABLED.
  The chain leaves DISABLED on the new satellite's epoch and polynomials.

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
SW_APPLIED_COUNT          applied switches, saturating
SW_REJECTED_COUNT         rejected ARMs, saturating
========================  ===============================================================

A full table shows as LAST_REJECTED without LAST_LATE or LAST_CONFLICT. Only
ARM updates the LAST fields.

Datapath reset
--------------

The datapath reset frees every entry, returns the mode to DISABLED without a
mode event, and clears the LAST fields, the counts, ``o_sw_load`` and
``o_sw_seg``. ``o_mark`` is low while ``i_rst_n`` is low, so no slot is
flagged in reset. In the cycle after the first reset cycle the registered
``o_ev`` reports the satellite entries that the reset clears as
SEG_DISCARDED with their mask, because no state is left to report them
later. The event FIFO survives the datapath
reset and keeps the event. After the reset the first cycle already takes
commands.

The time base does not take the datapath reset, so the first stage of the
load preview keeps following ``i_load_ahead`` through it, while the reset
clears the later stages. An ARM in the first cycle after the reset needs
only the first stage and the live ``i_load_ahead``:

- it is judged against the loaded T when ``i_load_ahead`` or the first
  stage is high in its command cycle,
- the load has happened by its judgement when ``i_load_ahead`` is low
  again in the judging cycle, which is then ``L`` or ``L + 1``,
- the load cycle ``L`` is the first cycle with ``i_load_ahead`` low after
  a high one.

The later stages only choose and time marks, and no entry is armed before
the third cycle after the reset, by which they hold the preview again. An ARM
in the first cycle after a reset is therefore judged as anywhere else
(``switch_load_reset_first``).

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
ENABLE low in the apply cycle                 the switch applies, the mode goes to DISABLED
apply and ``i_acq_applied`` in one cycle      ACQUIRE, no anchor
datapath reset in the mark cycle              no mark, the entry is cleared (SEG_DISCARDED if
                                              satellite)
datapath reset in the apply cycle             the switch stands (slot flagged, ``o_apply`` high in
                                              that cycle), the reset then clears the mode
============================================  ==========================================================

Assertions
----------

Concurrent assertions at the end of each module check:

- at most one armed entry is soon, and at most one has reached its time
  (``a_one_soon``, ``a_one_reached``)
- a mark falls on the first T at or after the entry's time, and every such
  crossing is marked, while T steps stay below 2^19
  (``a_mark_exact``, ``a_crossing_marked``)
- the late and conflict decisions equal the 64-bit rule
  (``a_late_exact``, ``a_conflict_exact``)
- in the load cycle exactly the entries behind the new T and the fresh
  entries are rejected and an entry at it is marked
  (``a_load_rejects_behind``, ``a_load_marks_at_t``), and a fresh mark never
  outlives its load (``a_fresh_at_load``)
- no switch applies late: an armed entry that T has reached is marked,
  rejected or cancelled in that cycle, while every T step is below 2^19 or
  is an announced load (``a_never_late``)
- a CANCEL never meets the fill of an ARM (``a_cancel_not_on_fill``)
- a switch changes all of its state on one sample or none: the apply
  strobe, SW_APPLIED, the count, ``o_sw_load``, ``o_sw_seg`` and the freed
  entry change only at the edge after ``o_mark``, and the mode is ACQUIRE
  one cycle later (``a_switch_state_together``, ``a_switch_atomic``)
- the due flags match the exact distance (``cup_switch_due``)
- the mode is legal, mode events come exactly with changes, anchors only on
  entry to SYNC, lock loss only from TRACK and the timeout only in HOLDOVER

Results
-------

Synthesis of ``cup_switch`` alone at the ASAP7 slow corner (``make synth``
with ``SYN_TOP=cup_switch`` and ``SYN_SDC=syn/cup_unit.sdc``, 750 ps of
input and output delay) meets the 2,500 ps clock with 22 ps to spare by the
layout estimate. It has 15,945 cells, 5,794 of them flops, most of them in
the four entries' polynomials. The latest paths run from the staging inputs
and from ``i_load_ahead`` into the first subtract stage.

Tests
-----

``make test-switch`` runs ``tb_switch``, which compares every output in
every cycle with a cycle model of the table and the mode machine written
from this note, from a random start of ``cup_switch``. All tests pass. The
switch proof and its simulation twin (``formal_sim_switch``) check the same
rules with their own model, epoch loads and ARMs around them included, also
in the first cycle after a datapath reset.

=======================  ===================================================================
test                     covers
=======================  ===================================================================
switch_bypass_modes      enable with bypass, comb init, bypass changes ignored, SYNC in the
                         first cycle after a reset with ENABLE high
switch_arm_lead          ARM exactly MIN_LEAD ahead accepted, one unit short and one cycle
                         late rejected, at nominal rate and at +23 and -23 ppm
switch_table_full        four entries, full, full with conflict, all three reasons, four
                         applications
switch_conflict          one unit inside a frame on both sides, exactly a frame on both
                         sides, ARMs one and two cycles apart, ARM one cycle before the mark,
                         in the mark cycle and in the apply cycle
switch_cancel            cancel of satellite and beam entries, of a free entry, clear-all,
                         ARM with CANCEL and with CLEAR_ALL, no load from cancelled entries,
                         cancel in the mark cycle
switch_steer             30 switches at nominal rate, +23 ppm, -23 ppm, +-1,000 units of
                         random steering and random steps up to 2^19
switch_jump              forward jump of T past an armed time, backward jump and second pass
switch_epoch_load        loads past armed entries (mask, SEG_DISCARDED, count, LAST fields
                         kept), a load onto an entry's time and one unit past it, CANCEL in
                         the load cycle, ARMs judged in the load cycle
switch_load_fill         entries filled by ARMs in command cycles ``L - 4`` to ``L - 2`` with
                         a time behind the loaded T, rejected at the load and never applied
switch_load_arm          ARMs in command cycles ``L - 4`` to ``L``, behind the loaded T or
                         short of it by less than the lead, rejected at the load or by
                         themselves
switch_modes             every transition of the mode table, failed acquisition, holdover
                         timeout once, SYNC timeout, switches in ACQUIRE, SYNC, TRACK,
                         HOLDOVER and DISABLED, switch and acquisition result together
switch_reset             datapath reset with armed satellite and beam entries, ARM in the
                         first cycle after it, reset in the mark and in the apply cycle
switch_random            20 M cycles of random commands, mode inputs, enables, resets and
                         steering against the model
switch_random_load       5 M cycles as in switch_random, with epoch loads forwards and
                         backwards, and cancels and clear-alls in the load cycle
switch_load_window       ARMs one cycle before, in and after the load cycle, short of the
                         lead and exactly at it, forwards and backwards, entries on the
                         loaded T from ARMs 1 to 5 cycles before the load
switch_load_reset        the first ARM after a datapath reset around a load, at the
                         register file's spacing
switch_load_reset_first  the same ARM in the very first cycle after the reset
switch_mode_order        comb initialization with the third SYNC frame start, and a frame
                         start in the cycle that leaves HOLDOVER
=======================  ===================================================================
