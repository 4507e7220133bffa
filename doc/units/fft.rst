FFT (cup_fft)
=============

The FFT takes the resampler's TX-grid stream, keeps the FFT window of every
symbol, and transforms it with a 4,096-point radix-2^2 single-delay-feedback
(SDF) pipeline at one sample per cycle. A second input takes natural-order
blocks from the channel estimator for an inverse transform. Output bins leave
in bit-reversed order with their natural index and one exponent per block.

Structure
---------

::

   txs --+--> window --> ring (2,048 x 64) --> 12 butterflies, 5 twiddle --> round, --> o_bin
   finv -+    select     L1 sum, exponent       multipliers (SDF)           clip

* ``cup_fft_window`` selects the window samples and the inverse blocks, checks
  that every block arrives whole and in order, and counts what it drops.
* ``cup_fft_ring`` stores one block in a one-port RAM of 2,048 words of two
  samples. Reads take the even cycles and writes the odd ones. A block enters
  the pipeline only when it is complete, so the pipeline never sees an
  unfinished block, and bubbles never reach it. The reader streams the block in 4,096
  consecutive cycles.
* ``cup_fft_core`` holds the twelve butterfly stages (``cup_fft_bf``) and the
  five twiddle multipliers (``cup_fft_twiddle``). Stage delays are 2,048 down
  to 1. Delays of 128 and more are one-port RAMs of two samples a word
  (``cup_fft_delay``), read on even pushes and written on odd ones. Shorter
  delays are flops.
* ``cup_fft`` aligns the output, rounds it to 16 bits, saturates and counts.

The pipeline advances only on a push. Every push carries a sample of a block
or a flush zero, and pushes always come in runs of 4,096. The stage delays add
up to 4,095 pushes, and one more push of delay at the output puts all bins of
block k inside run k + 1. The bins of a block therefore leave in 4,096
consecutive cycles, 48 cycles behind the pushes of the next run.

A block is pushed out by the next one. When the input goes quiet the ring
runs a flush (4,096 zeros, no output) to drain the last block:

* at once after an inverse block, and
* after 4,608 idle cycles after a forward block.

A flush starts only while no block is being collected, and a head start
(below) needs the same room during a flush as behind a block, so a block
that starts during a flush always completes after it and nothing waits.

Window selection
----------------

The window of a symbol is symbol samples ``[512 - B, 4608 - B)``, with B the
backoff of ``i_frame_cfg[tag.frame_gen]``. Window index ``w = sample - 512 + B``.
A window is collected from the sample with ``w = 0`` and is complete with
``w = 4095``. Each sample must carry the window's tag and the next index.
Bubbles (``valid = 0``) are allowed anywhere.

A window is dropped whole, and ``o_discard_count`` counts it once, when:

* a sample has ``disc = 1`` while it is collected (the disc sample may itself
  start a new window),
* a window sample is skipped or repeated, or the tag changes,
* a sample outside the window arrives before ``w = 4095``,
* the window is first seen at ``w > 0`` (one count per tag) and no head
  start (below) takes it,
* an inverse block starts while it is collected.

An inverse block starts with ``first = 1`` and takes 4,096 valid samples. A new
``first`` inside a block, or ``last`` before the 4,096th sample, drops the
block (one count). The inverse block always wins against a window being
collected.

Output ``disc`` is set for every bin of the first forward block completed
after a sample with ``disc = 1``, that is the first block after a re-anchor.
Inverse blocks never carry it. A dropped window marks nothing, so it costs
only its own symbol.

``o_anchor`` pulses one cycle after a sample with ``disc = 1`` arrives while
no marked block is pending. Several such samples before the next forward
block completes give one pulse and one marked block, so pulses and marked
blocks pair one to one in stream order, and every block that leaves before
the marked one was completed before the re-anchor. The channel estimator
drops those blocks with this count.

Head start after a re-anchor
----------------------------

After a re-anchor the resampler may name a frame whose preamble window began
before its first sample. The first forward block after a re-anchor may
therefore start at any index k of a preamble window (``tag.symbol = 0``).
We call it a head start. The window samples 0 .. k-1 count as zeros. They
are never written, and the ring reads them as zeros. Every bin of such a
block has ``partial = 1`` (and ``disc = 1``). Every other block, inverse
blocks included, has ``partial = 0``.

A sample at index k > 0 of a preamble window starts a block when all of
these hold:

* a re-anchor is pending, from the sample with ``disc = 1`` (that sample
  included) until a forward block completes,
* the sample carries ``disc = 1``, or its window has not been given up
  since the re-anchor (dropped, or refused at an earlier sample),
* no inverse block is collected or starts in the same cycle,
* the ring has room for the head (below).

A window that fails these at its first sample is dropped and counted once,
as a window first seen at ``w > 0``, and its later samples never start a
block. Only a new sample with ``disc = 1`` takes it up again. A head-start
block is therefore never counted as a lost window, while a window it breaks
off (the one being collected when the ``disc`` sample arrives) still is.
A re-anchor into any data-symbol window loses that window as before, and
the next window is collected from ``w = 0`` and marked.

A head-start block writes word k / 2 of the ring first, while the block
before it may still be read from word 0 up. The ring therefore takes a head
start at k only when nothing waits to be read and either the reader is idle
or k lies below the sample that the reader (or a flush) has reached. The
reader reads one sample a cycle, so the head block never overtakes it and
completes after the run ends. A head start D cycles after the last sample of
a forward block is always taken for k <= D - 8 and never for k >= D - 4. The
exact limit depends on the read-slot phase. When the previous block
completed too recently the head window is lost and counted. After a switch
the first sample of the new line comes at least the anchor lead (64 samples)
after the last sample of the old line, so heads up to 56 always have room.

Block floating point
--------------------

The exponent of a block is fixed before the block enters the pipeline. While
the block is written, the ring sums the bound ``max(|I|, |Q|) + ceil(min(|I|,
|Q|) / 2)``, which is never below ``|x|``. The sum restarts at the first
write of a block, so for a head start it covers the written samples only.
With that sum S, the exponent is the smallest e in 0..12 with
``S < 2^(15 + e)``. Because ``|X[n]| <= S``, the
output fits 16 bits for every e below 12. At e = 12 only a non-circular
full-scale pattern can exceed it. The output then saturates and
``o_sat_count`` counts the bins.

The first e butterfly stages halve their outputs with rounding (add one, shift
right). Every value inside the pipeline is then bounded by
``sqrt(2) * 32768`` in input LSB units, so no stage can wrap on any input.

=================  ==================================================
item               format
=================  ==================================================
pipeline data      20.4 signed per component (21 bits), 17 integer bits
twiddles           16-bit signed, 1.0 = 2^14, cos(2 pi k / 4096) table
                   of 1,025 entries, quadrants by symmetry
twiddle product    16x16 high part (two 16x8 halves) plus 5x16 low
                   part, rounded to 4 fraction bits
output             ``data * 2^exponent`` = DFT sum in input LSB units,
                   rounded, saturated to 16 bits
inverse            I and Q exchanged at the input and at the output,
                   so the sum uses ``exp(+j 2 pi n k / 4096)``
=================  ==================================================

The twiddle table is generated by ``rtl/fft/gen/gen_twiddle.py`` into
``rtl/fft/cup_fft_twiddle_pkg.sv``.

The twiddle multiplier takes seven cycles. No stage holds more than one
16x8 product or one add. The two halves of the high part and the low part
are joined by one three-input add over the bits above the low part. The complex sum is
then split at the rounding point: the 14 bits below the result are added
together with the rounding half, and their carry joins the sum of the upper
bits in the last stage. The imaginary part uses a negated sine, so both sums
are additions. The result is bit-exact with a full-width sum and rounding.

The trivial rotation by ``-j`` ahead of a second butterfly swaps the real and
imaginary parts and exchanges the add and the subtraction of the new real
part, instead of negating it ahead of the add.

For OFDM at -12 dBFS RMS with 3,200 active bins the exponent is 10 and the
measured SQNR is about 60 dB (aim above 50 dB). The 16-bit output dominates
this figure. Tones at every power of two from 2 LSB to full scale reach at
least 54 dB down to 2^-11 of full scale. For weaker tones the error stays
below 1 output LSB RMS.

Ports
-----

====================  ===  ======================================================
port                  dir  use
====================  ===  ======================================================
``i_txs``             in   resampler stream, windows taken by tag and sample
``i_finv``            in   inverse block, natural order, ``first`` .. ``last``
``i_frame_cfg``       in   backoff per frame generation
``o_bin``             out  bins in bit-reversed order, no backpressure,
                           ``disc`` and ``partial`` as above
``o_sat_count``       out  output bins with a saturated component
``o_discard_count``   out  windows and inverse blocks dropped
``o_anchor``          out  first sample after a re-anchor, no marked block pending
====================  ===  ======================================================

For an inverse block ``o_bin.tag`` repeats the tag of the last forward window.
Both counters wrap. A reset clears both counters and drops every block in
flight, including one that is leaving. It clears every valid bit, flag, tag,
index and exponent of the pipeline, and leaves only sample data unreset. Inputs are ignored during reset, and a
window whose first sample arrives in the first cycle after reset is taken.

SRAM
----

===========================  =========  =========
array                        words      bits
===========================  =========  =========
input ring                   2,048      64
delay 2,048                  1,024      84
delay 1,024                  512        84
delay 512                    256        84
delay 256                    128        84
delay 128                    64         84
===========================  =========  =========

The ring adds 128 kbit to the delay lines' 167 kbit. It is kept because it
lets a window be dropped at any point without losing the block before it.

The bins of block k leave during the pushes of run k + 1. If windows went
straight into the pipeline, a window dropped after p pushes would leave the
last 4,096 - p bins of the previous, complete block in the delay lines. Only
another 4,096 - p pushes bring them out, and in that time neither the next
window nor an inverse block could enter, because the input has no
backpressure. Marking the dropped block invalid at the output would therefore
also cost the symbol before it, or the window that follows the drop (after a
re-anchor the sample with ``disc = 1`` can start the new window). The ring
also keeps the resampler's bubbles out of the pipeline, so every block leaves
in 4,096 consecutive cycles.

The cost is the ring's two 2,048 x 39 macros (160 kbit of macro capacity) and
one block of latency between the last window sample and the first bin.

Tests
-----

``make test-fft`` runs every case through the simulator from a random start
state. ``dv/fft/gen.py`` writes the cycle-by-cycle stimulus and the expected
blocks, and ``dv/fft/check.py`` compares each output block with NumPy's FFT
(``N * ifft`` for inverse blocks). For a head start the expected block is the
window with its head set to zero. The checker requires every expected block in
order, the bins in bit-reversed order, the exponent of the rule above, the
``disc`` and ``partial`` flags, the discard count, the number of ``o_anchor`` pulses (each
ahead of its marked block), and an SQNR of at least 50 dB (or, for blocks
too weak for that, an error below 1 LSB RMS). The testbench also checks the
framing of every block.

==================  ===============================================  ==========
test                stimulus                                         worst SQNR
==================  ===============================================  ==========
fft_random          uniform random full-range blocks, bubbles        59.9 dB
fft_ofdm            OFDM at -12 dBFS, 3,200 active bins, bubbles     61.6 dB
fft_tones           tones 2 LSB to full scale, impulses, zero block  60.5 dB
fft_inverse         forward and inverse blocks back to back,         59.8 dB
                    inverse block starting inside a window,
                    windows right behind an inverse block
fft_abort           disc, skipped, repeated sample, tag change,      62.6 dB
                    cut window, bubbles
fft_reset           reset inside a window and a leaving block,       61.1 dB
                    window starting in the first cycle after reset
fft_exponent_edge   two -54 dBFS blocks whose magnitude bound sits   held to the
                    exactly on 2^18 and one below it, so the         LSB bound
                    exponent turns on the rounding of min/2
fft_flush_edge      a block starting on each of ten cycles around    58.3 dB
                    the flush start, after an inverse and after a
                    forward block, two inverse blocks behind it
fft_anchor          windows dropped by a skipped and a repeated      61.4 dB
                    sample mark nothing, two disc samples before
                    the next block give one pulse and one marked
                    block behind an inverse block, a disc sample
                    that starts a window marks that window
fft_head            head starts at k = 1, 300, 1,000, 1,001,         59.9 dB
                    2,100, 3,000 and 4,095 (one sample) with
                    partial = 1, the next blocks and inverse blocks
                    with partial = 0, a re-anchor into a data
                    symbol or inside a head block, a skip inside a
                    head block, a full-range block whose exponent
                    counts only its 1,096 written samples, a
                    preamble window first seen at w = 1 with no
                    re-anchor
fft_head_room       head starts refused right behind a block, in a   60.7 dB
                    flush and during an inverse block, taken with
                    room, taken at k = D - 8 and refused at D - 4
                    behind a block (D = 600, 601) on both read-slot
                    phases
==================  ===============================================  ==========

In fft_tones the SQNR limit applies to tones down to 2^-6 of full scale and to
the full-scale impulses. Weaker tones measured between 48.8 dB (2 LSB) and
64.8 dB and are held to the error bound, as is the unit impulse.

RTL assertions check the ring's read-before-write order, the run queue, whole
blocks at the output, and a stable exponent, tag, direction, ``disc`` and
``partial`` through every block. For head starts they check that
a head only starts a forward preamble block with ``disc`` set, that no write
falls below the head, that a head lies behind the reader, and that
``partial`` comes only with ``disc`` on a forward block.
