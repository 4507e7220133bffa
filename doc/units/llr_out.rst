LLR output (cup_llr_out)
========================

The LLR output packs the demapped bins of each symbol into 48-bit beats of
eight 6-bit LLRs, stores whole symbols in a FIFO and sends each symbol as one
AXI4-Stream packet. A symbol is admitted at its first bin only if the FIFO has
room for all of its beats, and it is released to the port only when it is
complete in the FIFO, so a packet never stalls on missing data and no partial
symbol ever leaves. The port format (TDATA, TUSER, TLAST) is given in the
interface specification, section "LLR output".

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
* A descriptor (symbol, frame, modulation, drop flag, beats, LLRs in the last
  beat) enters the descriptor queue when the symbol's last word is written.
* The output side takes the head descriptor when it is idle, reads that
  packet's words into the read queue (``cup_fifo``, 4 words), and presents
  the beats. Only the current packet's words are read.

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
dropped whole: its bins are ignored up to the next first bin,
``o_drop_count`` counts it, and the next admitted symbol carries the drop
flag (TUSER bit 25) on every beat.

``o_drop_tag`` shows the tag of the last symbol counted as dropped and
changes with ``o_drop_count``, which raises the LLR_DROP event with it. When
a refused first bin also aborts the symbol before it, the tag is the refused
one's.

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

Resets
------

``i_rst_n`` (block reset) clears everything in one cycle: queues, pointers,
reservations, the packet at the port and both counters. TVALID is low while
it is asserted.

``i_dp_rst_n`` (datapath reset) clears the input side and every symbol that
has not started at the port. A packet has started once TVALID has been high
for it. While the datapath reset is in effect:

* no bin is accepted and nothing is admitted or counted as dropped,
* the descriptor queue and the packer are cleared, and the pending drop flag
  with them,
* a started packet is read out of the RAM and sent through TLAST, with TREADY
  honoured. Its unread words stay reserved and the write pointer is set to its
  end, so symbols admitted after the reset ends queue behind it,
* once no packet is started, TVALID stays low, and pointers and reservations
  return to zero.

A symbol whose first bin arrives in the first cycle after either reset is
admitted normally. The counters are cleared only by ``i_rst_n`` and saturate
at 2^32 - 1. ``o_symbol_count`` counts packets whose TLAST was transferred.

Malformed symbols
-----------------

The packer counts the data bins of an admitted symbol against the count of
its pilot phase, and the symbol ends with its last due bin. A symbol that
ends early, by a last flag before its due count or by a new first bin, is
aborted: an abort marker goes through the write queue, rewinds the write
pointer to the end of the last complete symbol and releases the symbol's
reservation. It is counted in ``o_drop_count`` and flagged like a dropped
symbol. Bins beyond the due count are ignored, so a long symbol is delivered
with its due bins. A partial symbol therefore never reaches the port and no
reservation is lost.

Assertions
----------

* AXI4-Stream stability while TVALID is high and TREADY low.
* TLAST exactly on the symbol's last beat, counted independently from the
  modulation and symbol number.
* Reservations never exceed the capacity, nothing is admitted in reset, and
  the descriptor queue never fills.
* No overflow of the write, read and descriptor queues.
* Every symbol's pushed words equal its reservation (fewer for an aborted
  one), and a flush or abort marker never meets a full word.
* TVALID is low during the block reset.

Synthesis
---------

The unit alone was synthesized at the ASAP7 slow corner with a 2,500 ps
clock: about 6,980 cells, 1,660 of them registers, plus the six RAM macros,
and the clock met by the layout estimate. The longest path runs from the
reservation count through the admission compare into the write queue.

Tests
-----

The testbench (``dv/llr_out/tb_llr_out.sv``) drives symbols bin by bin with
pilot gaps and random LLRs (random values also in the unused slots), packs
each symbol with its own reference packer written from the port format, and
checks every beat (TDATA, TUSER fields, TLAST position), packet order, the
drop flag against the symbols skipped since the last delivered one, stability
under stall, and the counters. Every test starts from a random register state.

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
====================  =====================================================  ======

``make test-llr_out`` runs them. The same testbench also runs in Verilator,
where the seven tests together covered every line of the unit (measured once,
not part of the test target).
