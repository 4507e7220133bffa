Ingest
======

The ingest unit (``cup_ingest``) turns the AXI4-Stream sample input into one
slot per cycle, each tagged with the time-base value T of the cycle in which
its sample was on the input port. There is no TREADY, so every sample that
arrives is either passed on or counted.

Operation
---------

The input word carries I in bits 15:0 and Q in bits 31:16. The outputs are
registered, so the slot of input cycle ``c`` appears on ``o_slot`` in cycle
``c + 1`` and carries ``i_t`` of cycle ``c``. The latency is one cycle.

=======================  =================  =========================================
input cycle              ``o_slot`` next    counter
=======================  =================  =========================================
accept, TVALID           valid, data, T     none
accept, no TVALID        valid, gap, zero   ``o_gap_count`` + 1
no accept, TVALID        not valid          ``o_drop_count`` + 1
no accept, no TVALID     not valid          none
=======================  =================  =========================================

A sample whose I or Q equals -32768 or 32767 adds one to
``o_fullscale_count``, once per sample, whether it is accepted or dropped,
because the count monitors the front end's gain. All three counters saturate
at 2^32 - 1 and are cleared only by ``i_rst_n``.

The switch controller raises ``i_sw_mark`` in the cycle whose ``i_t`` is
the commanded sample of a switch. Ingest copies it into ``slot.sw`` of the
slot stamped with that ``i_t``, whether the slot is accepted or not, so
every later unit finds the switch on exactly that slot. The flag is not
counted and does not change the sample.

``i_accept`` is low while the chain is disabled or in datapath reset. The
unit itself sees only the block reset. While ``i_rst_n`` is low the slot is
not valid, the counters are zero and input samples are neither passed on nor
counted. The first cycle after reset already takes a sample.

Assertions
----------

The module carries concurrent assertions for the invariants:

- an accepted sample appears unchanged in the next slot (``a_sample_kept``)
- a sample offered while not accepting adds one to the drop count, unless
  it is saturated (``a_sample_dropped``)
- a cycle without TVALID while accepting gives a zero gap slot and one more
  gap count (``a_gap_counted``)
- no slot leaves while not accepting (``a_no_slot_when_closed``)
- ``slot.sw`` equals ``i_sw_mark`` of the slot's own cycle
  (``a_sw_mark_kept``, ``a_sw_mark_only``)
- T of slots in successive cycles increases, by signed difference
  (``a_t_increases``)

The last one holds only if T is monotonic. A host epoch load that moves T
backwards must therefore be made while the chain is disabled.

Tests
-----

``make test-ingest`` runs the testbench ``tb_ingest``, which starts from a
random register state and compares every output in every cycle with a model
of the table above.

===============  ==============================================================
test             what it covers
===============  ==============================================================
ingest_random    random TVALID and accept in runs, full-scale values on I and
                 Q, random switch marks, traffic from the first cycle after
                 reset, a reset in mid-traffic, counters preloaded near 2^32
                 to check saturation, and all seven assertions
===============  ==============================================================
