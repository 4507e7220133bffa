Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each of them worked concrete cases through it and
reported faults they could show. A second review of the plan added the
cases S1 to S5. The table keeps the failing case, its severity, the fix, and
the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A satellite switch is rejected as late, but its segment was armed on
       its own start time, so the ephemeris still swaps Doppler and delay on
       that sample while epoch, root, loops and mode stay with the old
       satellite.
     - serious
     - Switch-carried segments live in their switch-table entry and reach the
       active bank only on the switch's apply strobe (see S4). The pending
       bank serves time-started segments only.
     - ``switch_cancel``, ``switch_conflict``, ``switch_arm_lead``, ``switch_reset``, ``ephem_segments``, the switch proof, ``top_switch_late``, ``top_switch_cancel``, ``ctrl_events``
   * - R2
     - Frame f is QPSK and f+1 is 256-QAM. The shadow commits at f+1's first
       resampler sample while symbols 126 and 127 of f are still in the FFT
       and the symbol buffer, so they are demapped as 256-QAM.
     - serious
     - Per-frame fields commit at the resampler into a two-entry table and
       every later unit selects its entry by the tag's frame-generation bit.
     - ``eq_modchange``, ``regs_commit_cycle``, ``top_mod_change``, ``resamp_window_error_frame`` (a frame whose first sample is lost to a window error still commits)
   * - R3
     - With a FIFO of one symbol plus a few beats, a 1,000-cycle sink stall
       leaves 180 beats queued when the next 2,934-beat symbol arrives, and
       the symbol is dropped although the queue would drain in 180 cycles.
     - serious
     - FIFO of 2 x 2,934 beats with admission by reservation.
     - ``llr_out_backlog``
   * - R4
     - After a switch, acquisition succeeds in symbol 4 and the mode goes
       straight to TRACK while the comb still holds the old satellite's
       channel, so about 120 symbols of wrong LLRs leave as valid.
     - serious
     - SYNC mode after acquisition with no LLRs and the comb invalid until
       the next preamble. Every re-anchor, switch and datapath reset
       invalidates the comb.
     - ``switch_modes``, ``switch_bypass_modes``, ``chest_disc``, ``chest_mode``, ``top_switch_beam``, ``top_switch_sat``, ``top_switch_acq``, ``top_switch_two_sat``, ``top_acq_16qam``
   * - R5
     - The autocorrelation metric at n covers n-4,095..n but the window was
       placed on the predicted preamble start, so a late preamble's plateau
       falls outside it and a preamble-like data symbol's falls inside.
     - serious
     - The metric is gated on candidate arrivals n-4,095 within W of the
       prediction, and the best plateau in the gate is kept.
     - ``acq_delay``, ``acq_window``, ``acq_decoy``, ``acq_pattern``, ``top_acq_decoy``, ``top_acq_decoy_far``
   * - R6
     - A pass schedule of 5,120 cycles per symbol as a latency overruns the
       4,608-cycle symbol period by more every symbol until the pass reads a
       bank that the FFT is overwriting.
     - serious
     - Throughput budget of 4,608 cycles per symbol for all estimator work,
       with sums accumulated as pilots arrive and the comb update inside the
       pass.
     - ``chest_long`` (bank assertions over a long 256-QAM run) (the pass starts 330 cycles after the FFT write)
   * - R7
     - A 20 kHz correction held in the frequency loop through a blockage is
       discarded when reacquisition loads the measured residual as the loop
       state.
     - serious
     - Acquisition results are added to the current loop states.
     - ``loops_blockage``, ``loops_collide``, ``loops_dp_reset``, ``acq_cfo``, ``acq_delay``, ``top_blockage_reacq``, ``top_acq_16qam``, ``top_blockage_100ms`` (``make test-long``)
   * - R8
     - Measured against the comb, the timing discriminator sees only the
       change over four symbols, and a constant offset is never removed.
     - serious
     - Absolute pilot delay from the phase slope over 12 bins with the
       backoff removed, zero at the power centroid B samples into the window.
     - ``chest_timing``, ``loops_track_pos``, ``loops_track_neg``, ``loops_analysis``, ``top_timing_drift23``, ``top_timing_echo``; the loop's zero lies before the centroid on echoes (known issue)
   * - R9
     - T in Q48.16 with a 16-bit fraction rate word steers only in 15 ppm
       steps.
     - serious
     - 40 fraction bits in the time-base accumulator, the rate word and the
       ephemeris ramp slopes. The PPS loop averages over at least 20 edges.
     - ``timebase_lock_fast``, ``timebase_lock_slow``, ``timebase_lock_random``, ``ephem_segments``, ``top_pps``, ``top_pps_outlier``
   * - R10
     - A 4-tap Lagrange cubic Farrow loses 6.3 dB at bin 1,600, far above
       the EVM floor that the 0.5 dB margin allows.
     - serious
     - Cubic Farrow with four 8-tap branches designed flat to 0.39 fs.
     - ``resamp_values``, ``resamp_sign_change``
   * - R11
     - The target measurements need about 62 M cycles of top-level
       simulation, beyond the ten-minute CI aim at an assumed speed.
     - minor
     - Jobs of at most four frames in parallel, long runs in a separate
       target, speed measured on the first full-chain build.
     - ``make test`` and ``make test-long`` layout; about 30 s for a 2 M-cycle job
   * - R12
     - The waveform table counted DC plus 896 guard bins as null.
     - minor
     - 896 null bins in all, 895 of them guard bins.
     - Waveform and receiver algorithm specification, Symbols and bins
   * - S1
     - A 256-QAM symbol is being delivered with TREADY low when the
       datapath reset is set. TVALID falls without a handshake, TLAST never
       comes, and the next symbol's beats join the partial packet at the
       decoder. A switch that moves the mode to ACQUIRE can cut a symbol in
       the same way.
     - serious
     - A symbol is released to the port only when it is complete in the
       FIFO. A datapath reset discards every symbol not yet started, and a
       packet already started finishes through TLAST. Mode changes act at the
       start of a symbol's pass, never inside a symbol.
     - ``llr_out_dp_reset``, ``top_reset_dp``, ``top_switch_stall``
   * - S2
     - After a preamble, the first data symbol's CPE and noise sums read comb
       entries that the preamble's pass has not rewritten yet, so the symbol
       is rotated by a wrong CPE and the frequency loop sees a false step.
     - serious
     - The symbol's pilots are kept in a pilot buffer and the sums run after
       the previous symbol's pass has finished with the entries they read.
     - ``chest_first``
   * - S3
     - With a -6 dB echo 40 samples after the main path, acquisition anchors
       on the peak while the timing loop settles on the power centroid 8
       samples later. The pull-in turns the phase at the band edge by about
       1 rad per symbol while LLRs already flow.
     - serious
     - Acquisition evaluates the timing discriminator on the preamble
       estimate, resolved by the CIR peak, and re-anchors on the centroid.
     - ``acq_multipath``, ``acq_chain``, ``top_timing_echo``, ``top_acq_16qam``
   * - S4
     - One pending ephemeris bank cannot hold both a time-started segment and
       an armed satellite switch's segment, and two satellite switches cannot
       be armed together.
     - serious
     - Each satellite-switch table entry carries its own polynomials, loaded
       into the active bank on apply, which also discards a pending segment.
     - ``ephem_segments``, ``switch_table_full``, ``switch_cancel``, ``top_switch_sat``, ``top_switch_two_sat``
   * - S5
     - The host reads one half of the 64-bit arrival time of frame N and,
       after the frame-end latch, the other half and the CFO and SNR of
       frame N+1.
     - serious
     - Reading the metric frame number copies the latched set into a read
       bank held until the frame number is read again.
     - ``regs_metrics`` (read bank), ``ctrl_metrics`` (split read across a frame end)

Design work on the switch application added one case of the same kind.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - The register file loads a satellite switch's TX epoch about 40 cycles
       before the flagged sample reaches the resampler, so the samples still
       in flight ahead of it would be mapped with the new epoch and the old
       delay, giving wrong tags and a spurious re-anchor before the switch.
     - serious
     - The resampler keeps its own copy of the epoch, taken on reset, on
       invalid slots and on the switch sample, and ignores loop updates and
       epoch loads between the apply strobe and the flagged sample.
     - ``resamp_switch``, ``resamp_anchor_step``, ``top_switch_sat``
