Derotator
=========

The derotator multiplies every slot by ``exp(-j*2*pi*phase/2^48)``, where the
phase is a 48-bit accumulator advanced by the sum of the ephemeris frequency
word of the slot (``fcw``) and the frequency-loop correction, which the
derotator holds in its own register. Both words are signed cycles per sample
in units of 2^-48, so any frequency in [-fs/2, fs/2) can be removed and the
accumulator wraps without a fault. A positive frequency word removes a positive Doppler shift.

Design
------

The slot flows through a fixed pipeline of 27 registers. We split every
48-bit sum into two 24-bit halves, the upper half one cycle behind the lower
one, so no stage holds more than one 24-bit add.

* Stage 1 registers the inputs next to the held loop correction.
* Stage 2 adds the low halves of ``fcw`` and the loop correction.
* Stages 3 and 4 hold the accumulator halves. The phase of a slot is the
  accumulator value before its own increment is added.
* The upper 24 bits of the phase drive an 18-stage CORDIC. The top two bits
  pick a start vector on an axis, and the CORDIC rotates the remaining
  quarter turn. The start amplitude is pre-divided by the CORDIC gain, so no
  gain correction follows. Cosine and sine are rounded to 16 bits with a
  peak of 32,760.
* A complex multiply forms ``(i + jq) * (cos - j*sin)`` in four 16x16
  products. Seven low bits of each product are dropped before the sums, the
  sums are rounded to 16 bits and saturated.

The CORDIC is the shared ``cup_sincos`` with 18 stages on 21-bit vectors.
Its angle table and start amplitude come from the generated package
``cup_cordic_pkg`` (script ``rtl/common/gen/cordic_table.py``).

Ports
-----

=================  ===  ==========================================================
port               dir  use
=================  ===  ==========================================================
``i_eslot``        in   slot with ephemeris ``fcw`` and ``delay``
``i_loop``         in   loop corrections. ``fcw`` is taken in a cycle with
                        ``update`` high, ``delay`` is not used
``i_phase_load``   in   pulse: the slot presented in the same cycle takes
                        ``i_phase_value`` as its phase
``i_phase_value``  in   phase to load, 2^-48 cycles
``o_eslot``        out  the input slot 27 cycles later with derotated data
``o_sat_count``    out  derotated valid slots with I or Q saturated
=================  ===  ==========================================================

Behaviour
---------

* The slot presented in cycle ``k`` leaves on ``o_eslot`` in cycle ``k + 27``.
  All fields except the data pass unchanged. Invalid slots pass with valid
  low and garbage data.
* The phase of a slot is the phase of the previous slot plus that slot's
  ``fcw + L`` if the previous slot was valid, and unchanged if it was
  invalid. Gap slots are sample periods and advance the phase.
* ``L`` is the held loop correction of the slot. The slot presented in cycle
  ``k`` uses ``i_loop.fcw`` of cycle ``k`` if ``i_loop.update`` is high.
  Otherwise it uses zero if it carries ``slot.sw``, and otherwise the ``L`` of
  the slot presented in cycle ``k - 1``. The flagged slot of a switch is thus
  the first that advances the phase without the old correction, and the
  change of frequency takes effect on a sample boundary with no phase step.
  ``L`` is zero after reset.
* ``slot.sw`` and every other field except the data pass unchanged.
* A load replaces the phase of its own slot. The slot's increment is added
  on top as usual, so the next slot continues from the loaded value.
* The datapath reset clears the accumulator to zero and removes every slot in
  flight, with its valid, gap and switch flags, so no later cycle shows a
  flag that its input slot did not carry. A slot presented in cycle ``k`` leaves only if ``i_rst_n`` is high
  in cycles ``k`` to ``k + 26``. The first slot after the reset has phase zero
  unless a load comes with it, and it is accepted in the first cycle after
  the reset ends. Loads are ignored during the reset.
* ``o_sat_count`` counts valid slots whose I or Q result was clamped to
  -32,768 or 32,767. It lags the slot by one cycle and is cleared by reset.

The assertion ``a_phase_continuous`` checks in simulation that the phase has
no step other than the increment of the previous valid slot or a load.
``a_switch_clears_loop`` and ``a_loop_held`` check that the held correction
changes only on an update or a switch slot.

Accuracy
--------

The gain is 32,760/32,768 (-0.0021 dB), fixed by the CORDIC amplitude, which
keeps headroom for the rounding. The phase is truncated to 24 bits before the
CORDIC, so truncation spurs are near -144 dBc. The residual CORDIC angle is
below 8e-6 rad.

Each output component is within ``0.6 + 1.25 * |x| / 32768`` LSB of the exact
product ``x * exp(-j*phase) * 32760/32768``, where ``x`` is the input sample.
The second term covers the 16-bit cosine and sine.

====================================  ==========  ============
measurement                           limit       measured
====================================  ==========  ============
gain at 611 kHz NCO, -6 dBFS tone     +-0.01 dB   -0.0021 dB
SFDR at 611 kHz NCO                   80 dBc      115.0 dBc
gain at -0.4 fs NCO                   +-0.01 dB   -0.0021 dB
SFDR at -0.4 fs NCO                   80 dBc      109.8 dBc
largest error outside saturation      bound       1.27 LSB
====================================  ==========  ============

The SFDR figures use a 16,384-point FFT without window over a coherent tone,
so the NCO phase sequence repeats exactly and every error collects into
discrete spurs. That is the worst case for spurs.

Tests
-----

The testbench plays a file of one line per cycle into the unit and records
every output cycle. The checker in ``dv/derot/check.py`` runs a
floating-point model of the phase accumulator and mixer and compares every
cycle. It also checks the gap and switch flags of every output cycle, valid
or not. The unit starts from a random register state.

=====================  ============================================================
test                   content
=====================  ============================================================
``derot_tone``         coherent tone, NCO at 611 kHz split between ``fcw`` and the
                       held loop word, gain and SFDR from the FFT, every sample
                       checked
``derot_tone_high``    the same with the NCO at -0.4 fs and a negative loop word
``derot_random``       60,000 cycles of random data with 30 % full-scale corners,
                       frequency steps over the whole 48-bit range, +-700 kHz
                       steps, a 6 kHz/s ramp, loop updates, switch slots (alone,
                       with an update and with a load), 10 % invalid and 5 % gap
                       slots, phase loads. The saturation count is checked
``derot_reset``        the same with datapath resets of 1 to 6 cycles in traffic
                       and a valid slot in the first cycle after each reset
``derot_short_reset``  30,000 cycles as ``derot_reset`` after a reset of two
                       cycles, with switch flags on 5 % of the slots
=====================  ============================================================

Run them with ``make test-derot``.
