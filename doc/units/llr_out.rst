LLR output (cup_llr_out)
========================

The LLR output packs the demapped bins of each symbol into 48-bit beats of
eight 6-bit LLRs, stores whole symbols in a FIFO and sends each symbol as one
AXI4-Stream packet. A symbol is admitted at its first bin only if the FIFO has
room for all of its beats, and it is released to the port only when it is
complete in the FIFO, so a packet never stalls on missing data and no partial
symbol ever leaves. The port format (TDATA, TUSER, TLAST) is given in the
interface specification, section "LLR output".

The receive chains share the unit. Every symbol keeps its chain from the
packer to the port, TUSER bit 29 carries it, and the drop and symbol counts
are kept per chain. A chain's datapath reset, disable or mode change comes
in as a flush of that chain (``i_flush``), which discards only that chain's
symbols. The parameter ``RX_CHAINS`` (1 or 2) sets the number of chains.

Structure
---------

::

   i_llr --> cup_llr_out_pack --> write queue --> RAM 2,934 x 96 --> read queue --> port
             admission, packing   (4 words)       (one port)         (4 words)      TVALID/TREADY
                                       |                                  ^
                                       +--> descriptor queue (8) ---------+

* ``cup_llr_out_pack`` decides admission, packs LLRs into words of two beats
  (16 LLRs) and pushes them, the last word of a symbol with its descriptor.
  A malformed symbol is replaced by an abort marker (see below).
* The write queue (``cup_fifo``, 4 words) feeds the RAM. The packer makes at
  most one word every other cycle, except at a symbol end, where the
  remainder is flushed in the next cycle. The first bin of the next symbol
  never completes a word, so the two cannot meet.
* The RAM is ``cup_ram_sp`` of 2,934 words of 96 bits (two beats), tiled on
  six 2,048 x 39 macros. It is one-port: in every cycle it is written if the
  write queue holds a word and either the reader does not want it or the
  cycle is odd, and read otherwise. Writes therefore get at least every other
  cycle, which is the packer's peak rate, and reads the rest.
* A descriptor (symbol, frame, modulation, chain, drop flags, beats, LLRs in
  the last beat) enters the descriptor queue when the symbol's last word is
  written, with a mark if its chain was flushed meanwhile.
* The output side takes the head descriptor when it is idle, reads that
  packet's words into the read queue (``cup_fifo``, 4 words), and presents
  the beats. Only the current packet's words are read. A head descriptor of
  a flushed symbol is skipped instead: the read pointer moves over its words
  and their reservation is released, in one cycle.

Packing and sizes
-----------------

LLRs are packed in bin order and, within a bin, ``b0`` first. Only the
``q = 2, 4, 6, 8`` LLRs of the modulation are taken from each bin. A symbol
starts at a word boundary. Its last beat may be partial (unused slots zero),
and a symbol with an odd beat count leaves the upper half of its last word
unused.

==========  =========  ==============  ============  ==============
modulation  data bins  beats           words         last beat LLRs
==========  =========  ==============  ============  ==============
QPSK        2933/2934  734/734         367/367       2/4
16-QAM      2933/2934  1467/1467       734/734       4/8
64-QAM      2933/2934  2200/2201       1100/1101     6/4
256-QAM     2933/2934  2933/2934       1467/1467     8/8
==========  =========  ==============  ============  ==============

Data bins are 2,934 for pilot phase 3 (symbols 4, 8, ..) and 2,933 otherwise.
Beats are ``ceil(bins * q / 8)``, words ``ceil(beats / 2)``.

Admission and drops
-------------------

At a symbol's first bin the packer computes its words from the modulation and
the symbol number. The symbol is admitted if the free space, 2,934 words minus
the words reserved, covers all its words. An admitted symbol reserves its
words at once. Every waiting symbol holds at least 367 words, so at most seven
descriptors wait and the descriptor queue has eight entries. A word's reservation is
released when the word is read from the RAM. A symbol that is not admitted is
dropped whole: its bins are ignored up to the next first bin, its chain's
``o_drop_count`` counts it, and the next admitted symbol, of either chain,
carries the drop flag (TUSER bit 25) on every beat.

``o_drop_tag`` and ``o_drop_chain`` show the tag and chain of the last symbol
counted as dropped and change with the count, which raises the LLR_DROP
event. When a refused first bin also aborts the symbol before it, they are
the refused one's.

The flag is owed per chain. A drop of chain c owes it for c, the next
admitted symbol takes every owed flag, and a flush of chain c forgives what
is owed for c and has not been taken. A symbol that took flags and is then
discarded passes them on: a symbol cut or flushed in the packer owes them
again, and a flushed symbol skipped at the output hands them to the next
packet that goes out. A flushed symbol drops the flag of its own chain,
which its flush forgave. In the single-chain build this is the release-1.0
rule, under which a datapath reset clears the flag.

The release rule keeps a symbol in the FIFO from its first bin until it has
been sent. At 256-QAM with one symbol every 4,608 cycles, a symbol completes
about 3,200 cycles after its first bin, and about 1,400 cycles remain before
the next one is admitted. With the sink always ready, about 1,530 beats of
the previous symbol are still queued at that point. The FIFO holds the
symbol being admitted plus one full symbol of backlog, so a sink stall of up
to about 1,400 cycles per symbol period drops nothing. A longer stall drops
whole symbols.

Timing
------

* The first beat is presented 5 to 6 cycles after the symbol's last bin.
* Between packets of a backlog the port is idle for 3 cycles (descriptor
  load, RAM read, queue).
* The port sends one beat per cycle while TREADY is high.
* TVALID, TDATA, TUSER and TLAST are stable while TVALID is high and TREADY
  low. TVALID depends only on registers and ``i_rst_n``.

Resets and flushes
------------------

``i_rst_n`` (block reset) clears everything in one cycle: queues, pointers,
reservations, the packet at the port and the counters. TVALID is low while
it is asserted. It is the only reset of the unit, which the chains share.

``i_flush[c]`` discards chain c's symbols that have not started at the port.
A packet has started once TVALID has been high for it. In every cycle with
the flush:

* chain c's bins are ignored, nothing of it is admitted or counted as
  dropped, and a symbol of chain c in the packer ends without being counted,
* a started packet, of either chain, is read out of the RAM and sent through
  TLAST, with TREADY honoured,
* a loaded packet of chain c that has not started is dropped, and the read
  pointer moves to its end,
* chain c's symbols in the write and descriptor queues are marked dead, and
  the output skips them when they reach the head,
* the other chain's symbols are untouched.

The dead symbols are found by count. At the flush, the number of chain c's
last words in the write queue and of its entries in the descriptor queue is
taken, and that many of chain c's next entries at each head are dead. Both
queues keep their order, so the count is exact.

A dead symbol keeps its words until the output skips it. When nothing of
another chain waits (in the packer, the queues or an unstarted packet), the
flush instead clears the unit as a whole: the queues and the packer are
emptied, and the pointers and reservations return to zero or to the end of
the started packet, whose unread words stay reserved. Symbols admitted
after that queue behind the started packet, and the freed space is usable
at once. In the single-chain build every flush is of this kind, which is
the release-1.0 datapath reset.

A symbol whose first bin arrives in the first cycle after the block reset
or after a flush is admitted normally. The counters are cleared only by
``i_rst_n`` and saturate at 2^32 - 1. ``o_symbol_count`` counts packets of
its chain whose TLAST was transferred.

Cut symbols
-----------

``i_llr.cut`` comes from the output selector when a frame ends inside a
symbol. It ends the symbol open in the packer ahead of the bin of the same
cycle, which may be the first bin of the next symbol. The symbol is
discarded like an aborted one, through an abort marker, but it is not
counted and sets no drop flag. A flag it had taken is owed again. A cut with
no symbol open does nothing, and a cut symbol that had been refused for
room stays counted as that drop.

Malformed symbols
-----------------

The packer counts the data bins of an admitted symbol against the count of
its pilot phase, and the symbol ends with its last due bin. A symbol that
ends early, by a last flag before its due count, by a new first bin or by a
bin of another chain, is aborted: an abort marker goes through the write
queue, rewinds the write pointer to the end of the last complete symbol and
releases the symbol's reservation. It is counted in ``o_drop_count`` and
flagged like a dropped symbol. Bins beyond the due count are ignored, so a
long symbol is delivered with its due bins. A partial symbol therefore never
reaches the port and no reservation is lost.

Assertions
----------

* AXI4-Stream stability while TVALID is high and TREADY low.
* TLAST exactly on the symbol's last beat, counted independently from the
  modulation and symbol number.
* A packet never mixes chains, and a symbol in the packer takes bins of one
  chain only.
* Nothing of a chain is admitted during its flush, and a symbol is skipped
  only when no packet is being read.
* Reservations never exceed the capacity, nothing is admitted in reset, and
  the descriptor queue never fills.
* No overflow of the write, read and descriptor queues.
* Every symbol's pushed words equal its reservation (fewer for an aborted
  one), and a flush or abort marker never meets a full word.
* TVALID is low during the block reset.

Synthesis
---------

The two-chain unit alone was synthesized at the ASAP7 slow corner with a
2,500 ps clock: about 8,240 cells, 1,840 of them registers, plus the six RAM
macros, and the clock met by the layout estimate. The longest path runs
from the chain of the input bin through its flush and the admission compare
into the write queue.

Tests
-----

The testbench (``dv/llr_out/tb_llr_out.sv``) drives symbols bin by bin with
pilot gaps and random LLRs (random values also in the unused slots), packs
each symbol with its own reference packer written from the port format, and
checks every beat (TDATA, TUSER fields with the chain, TLAST position),
packet order, the drop flag against the symbols skipped since the last
delivered one (or against the flag that a flush or cut case sets by hand),
stability under stall, the counters and the drop tag and chain. At every
flush of a chain it marks that chain's symbols that have not started at the
port, and fails if one of them is delivered. The unit is built with two
chains, and the tests of the release-1.0 unit send chain 0 and flush it as
their datapath reset. Every test starts from a random register state.

====================  =====================================================  ======
test                  content                                                result
====================  =====================================================  ======
llr_out_short_stalls  24 symbols of all modulations, TREADY random 75 %,     pass
                      nothing may be lost
llr_out_qpsk          QPSK symbols of all pilot phases (partial last beats   pass
                      of 2 and 4 LLRs), then 64-QAM
llr_out_backlog       256-QAM every 4,608 cycles, a stall of 200 to 1,340    pass
                      cycles in every period, nothing may be lost
llr_out_long_stall    stalls of three to four symbol periods, whole          pass
                      symbols dropped, flag on the next, drop count
llr_out_dp_reset      datapath reset with a shown packet and TREADY low      pass
                      (completes through TLAST, nothing after it until the
                      reset ends), one-cycle resets that end before the
                      packet does, a reset in the cycle a packet is first
                      shown, resets swept over the cycles from a symbol's
                      last bin to its first beat, a reset while a symbol
                      arrives, bins offered during the reset, first bin in
                      the first cycle after
llr_out_block_reset   block reset in mid-packet, bins offered during it,     pass
                      counters cleared, first bin in the first cycle after
llr_out_malformed     short symbols (early last flag, new first bin) are     pass
                      dropped with the flag on the next, a long symbol
                      keeps its due bins, 256-QAM symbols after them all
                      arrive, an early last flag in a full FIFO frees room
                      for the next symbol at once
llr_out_flush         chain 1 changes mode and is reset while chain 0        pass
                      serves with two symbols queued behind a stall, and
                      nothing of chain 0 is lost; a flush of chain 1 with
                      its symbol queued behind chain 0's, and of chain 0
                      with its symbol between its started packet and one
                      of chain 1; a room drop of chain 0 flagged on chain
                      1's next symbol, with the drop tag and chain; a flag
                      that a flushed symbol of chain 1 had taken, delivered
                      on chain 0's next one; a drop of chain 1 forgiven by
                      its flush; a 256-QAM symbol admitted right after a
                      flush beside a stalled packet; flushes of chain 1 in
                      each of the ten cycles from its symbol's last bin
llr_out_cut           symbols cut in an idle cycle and on the next first     pass
                      bin are discarded, uncounted and unflagged; a cut
                      with no symbol open; a flag that a cut symbol had
                      taken goes to the next one
====================  =====================================================  ======

``make test-llr_out`` runs them. The same testbench also runs in Verilator,
where the seven tests together covered every line of the unit (measured once,
not part of the test target).
