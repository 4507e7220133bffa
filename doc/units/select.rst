Output selector (cup_select)
============================

The selector sits between the channel estimators of the receive chains and
the one equalizer. It keeps each chain's frames in flight, decides per frame
whether its data symbols go to the equalizer, and passes the bins of passed
symbols on with their chain index. The rules it implements are those of the
interface specification, section "Receive chains and output selection".
This note gives what the specification leaves to the unit: the order of
events inside one cycle, the size of the frame store, and a few corner
cases.

Structure
---------

Every input is registered first. The decisions are taken in the next cycle
from those registers, and the bin that goes out is registered again, so a
bin reaches ``o_eq`` two cycles after it was on ``i_eq``. The events, the
counts and the status change in the same cycle as the output.

Each chain has two frame slots, the older frame (the one whose symbols are
arriving) and the newer one (committed, first symbol not yet seen). A slot
holds the frame number, the commit time C, a decision (open, passed or
refused) and one bit that says whether ``C - T_h >= 0`` against the last
HANDOVER. That bit is formed when the frame commits and formed again for
every slot when a HANDOVER moves the serving chain. The 64-bit signed
comparison is taken as two 32-bit compares and the sign bits, so no 64-bit
carry chain sits in front of the decision logic.

With the bit stored, a frame belongs to the serving chain when the bit is
set and its chain serves, or when it is clear and its chain served before
the last HANDOVER. Two frames of different chains that both belong have
different bits, and the one with the bit clear has the earlier C, so the
decision needs no comparison of two C values.

Ports
-----

==================  ====  ===================================================
port                dir   meaning
==================  ====  ===================================================
``i_eq``            in    channel-estimator output of each chain
``i_frame``         in    commit pulse, re-anchor flag, frame number, C and
                          cut (switch applied or datapath reset) per chain
``i_mode``          in    receiver mode of each chain
``i_handover``      in    applied HANDOVER: pulse, new chain, T_h
``o_eq``            out   passed bin, its chain, and the cut of the open symbol
``o_status``        out   serving chain, passing and its chain, T_h, count
``o_ev``            out   FRAME_CUT, FRAME_REFUSED and HANDOVER_NOT_READY pulses
                          per chain, with the frame number or the mode
``o_*_count``       out   cut, refused and passed frames per chain, saturating
==================  ====  ===================================================

The unit has the parameter ``RX_CHAINS`` (1 or 2) and is reset by
``i_rst_n`` only. After the reset chain 0 serves, T_h is zero and no frame
is in flight.

Steps in one cycle
------------------

The selector handles the registered inputs of one cycle in this order:

1. The HANDOVER. If it names another chain, that chain serves, the old one
   is kept as the chain from before, T_h is taken and every slot's bit is
   formed again. HANDOVER_NOT_READY is raised if the new chain is not in
   TRACK. Every HANDOVER adds one to the count.
2. The cut of each chain. A chain is cut when ``i_frame.cut`` is set, on a
   re-anchor commit, while its mode is DISABLED, and when its mode leaves
   TRACK (TRACK in the cycle before, another mode now). All its frames end.
   A passed one is counted and reported with FRAME_CUT.
3. The commit of each chain, unless the chain is DISABLED or
   ``i_frame.cut`` is set. The frame takes the free slot. A chain that
   already holds two frames drops the older one, which is not counted.
4. The symbol of each chain. A first bin whose frame number matches the
   older frame belongs to it. One that matches the newer frame ends the
   older frame and belongs to the newer one, which becomes the older. A
   frame committed in this same cycle is not matched, and a symbol of a
   frame that is not in flight changes nothing and goes nowhere.
5. The decisions, for a matched open frame whose symbol number is 1 to 127.
6. The bins. A passed frame's symbols with ``demap`` set go out. The last
   bin of symbol 127 ends the frame.

A re-anchor commit therefore cuts the chain's frames and then starts a new
one. Because it comes in SYNC, that frame is refused at its first data
symbol and is not counted.

Decision
--------

A frame is passed when its chain is in TRACK, it belongs, and no frame of
the other chain blocks it. A frame of the other chain blocks when it is

- passed and still in flight, or
- open, belonging, and committed before T_h.

The first case adds to the specification's belongs-and-earlier-C rule only
after a second HANDOVER inside one frame, where a passed frame of the old
chain no longer belongs. Without it, two chains could then reach the
equalizer at once, which the unit must never allow. A frame refused for a block while qualified otherwise is
counted and reported with FRAME_REFUSED.

When both chains decide in the same cycle, each decision takes the other
frame as decided first. A frame with the later C cannot block the one with
the earlier C, so the earlier one is decided alone, and only its outcome
blocks the other: it blocks if it is passed and not if it is refused.

HANDOVER to the serving chain
-----------------------------

A HANDOVER naming the chain that serves is only counted. T_h, the chain
from before and therefore every belongs decision stay as they were, and no
HANDOVER_NOT_READY is raised. ``SEL_HANDOVER_T`` keeps the T_h of the last
HANDOVER that moved the serving chain. A HANDOVER naming a chain that the
build does not have is ignored, and an assertion says it never comes.

Cut symbols
-----------

A frame that ends while one of its symbols is open at the output ends that
symbol without its last bin. The selector marks this with ``o_eq.cut`` in
the cycle of the end. The cut refers to the symbol open before that cycle,
so the same cycle may carry the first bin of a new symbol, of either chain.
The same mark is given when a chain's next first bin arrives while its
symbol is still open. The equalizer passes the mark on, and the LLR output
drops the partial symbol without counting it.

Timing and size
---------------

The unit alone, synthesized at the ASAP7 slow corner against the 2,500 ps
clock, takes 5,100 cells, 1,320 of them registers, and meets the clock by
the layout estimate. The latest path runs from the serving-chain register
through a decision into a count register.

Assertions
----------

- Never two passed frames in flight and never bins of two chains in one
  cycle (``a_one_passing``, ``a_one_forward``).
- A bin that is not a first bin continues the open output symbol, of the
  same chain and without a cut (``a_one_chain_per_symbol``).
- A symbol that starts at the output is finished or cut
  (``a_finished_or_cut``).
- The symbols of one passed frame leave in rising symbol order
  (``a_symbols_in_order``).
- Only data symbols with ``demap`` set leave (``a_data_symbols_only``).
- The slots stay well formed: a newer frame needs an older one and is never
  decided, and an open output symbol needs a passed frame.

Tests
-----

The testbench (``dv/select/tb_select.sv``) plans every input per cycle and
runs a frame-level model of the rules above beside the unit. It compares
each output bin, the cut mark, every event with its frame or mode, the
three counts of both chains and the status in every cycle, two cycles after
the input. Symbols are 10 bins in a 16-cycle slot (8 bins in the random
case, 40 in a 400-cycle slot in the backoff case), which keeps the order of
events of the waveform while frames stay short. Every test starts from a random register state,
and each also checks its lists of passed and refused frames, set by hand.

===================  =======================================================  ======
test                 content                                                  result
===================  =======================================================  ======
select_gap           HANDOVER inside the old chain's last frame, the new      pass
                     chain's first frame after it ends: no frame lost
select_overlap       the new chain's frame at T_h overlaps the old chain's    pass
                     frame: it is refused, the next one passes
select_cut_switch    SATELLITE switch of the old chain on the HANDOVER's      pass
                     sample cuts its passed frame in mid-frame
select_cut_dp_reset  datapath reset of the old chain after T_h in mid-frame   pass
select_cut_disable   disable of the old chain after T_h in mid-frame          pass
select_cut_track     the old chain leaves TRACK after T_h in mid-frame        pass
select_cut_reanchor  re-anchor of the old chain in TRACK after T_h in         pass
                     mid-frame
select_backoff       backoffs 16 and 200, frames 100 samples apart around     pass
                     T_h, both orders of the first data symbols
select_not_ready     HANDOVER to a chain in SYNC, TRACK reached in its        pass
                     second frame after T_h, HANDOVER_NOT_READY
select_self          HANDOVERs naming the serving chain, one with a T_h far   pass
                     in the past, change only the count
select_same_cycle    first data symbols of both chains in one cycle: both     pass
                     belong, the earlier-C frame does not belong, and the
                     old chain in SYNC
select_stale         a passed frame whose symbols stop is pushed out by a     pass
                     third commit, and one by its next frame's symbol, both
                     with a symbol open
select_random        82 frames per chain, HANDOVERs either way, cuts,         pass
                     re-anchors, mode changes, stray symbols, gaps inside
                     symbols, T crossing the sign bit, two resets
===================  =======================================================  ======

``make test-select`` runs them. The testbench also builds and runs in
Verilator. The formal proof of the unit and its simulation twin are
described in the formal README.
