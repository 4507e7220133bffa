Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each of them worked concrete cases through it and
reported faults they could show. A second review of the plan added the
cases S1 to S5. The second receive chain and the make-before-break handover
were reviewed the same way, which added H1 to H5. The table keeps the
failing case, its severity, the fix, and the test or run that covers it.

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
     - ``switch_modes``, ``switch_bypass_modes``, ``chest_disc``, ``chest_anchor``, ``fft_anchor``, ``chest_mode``, ``top_switch_beam``, ``top_switch_sat``, ``top_switch_acq``, ``top_switch_two_sat``, ``top_acq_16qam``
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
       backoff removed. The review of the arrival measurement (T4) replaced
       the centroid as the loop's zero: the loop subtracts a per-frame offset
       b, so it holds the first path B samples into the window.
     - ``chest_timing``, ``loops_track_pos``, ``loops_track_neg``, ``loops_analysis``, ``top_timing_drift23``, ``top_timing_echo``, ``top_arrival_echo200``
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
     - Superseded by T2 and T4: acquisition re-anchors on the first path
       of the CIR and loads the loop's offset b from the preamble's 12-bin
       slope, so the loop starts on the first path with no pull-in.
     - ``acq_multipath``, ``acq_first_path``, ``acq_chain``, ``top_timing_echo``, ``top_acq_16qam``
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

The frame-timing target was missed at 10 dB SNR, so the arrival
measurement was redesigned around a delay profile of the comb, with
arrival meaning the channel's first path. A review of the changed plan
added T1 to T9, and design work on the switch table and the time base
added D2 to D4. Tests of the released design found D5 to D8, each a case
that the plan left open.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - With a 1.5 ppm delay-rate error in the ephemeris, every profile is
       corrected by the loop's whole delay change since the frame start, so
       the tracked drift becomes a 0.45-sample bias on every frame.
     - serious
     - The frame's profiles form an early and a late group. Each group's
       first path plus its mean loop delay change is one point of a line in
       the loop's updates, and the line's value at the frame's first sample
       is the arrival, so neither steady drift nor a rate state in transient
       biases it. A frame with one group found falls back on the loop's
       delay change less its rate state times the updates.
     - ``profile_line``, ``profile_fallback``, ``profile_span``, ``profile_split``, ``top_arrival_rate_error``, ``top_timing_drift23``; ``top_timing_pullin`` and ``top_arrival_offset_step`` fail (known issues)
   * - T2
     - A power centroid's noise grows with each echo's distance from it:
       0.21 samples RMS at 10 dB with a -6 dB echo 200 samples late.
     - serious
     - Arrival is the first path, the local centroid of the earliest tap
       above a programmed fraction of the strongest, over the frame's
       accumulated profile powers.
     - ``top_timing_snr10``, ``top_arrival_echo40_snr10``, ``top_arrival_pool_snr10``, ``top_arrival_pool_echo40``, ``top_arrival_echo200``
   * - T3
     - A -6 dB echo one sample late in antiphase puts the band-limited
       arrival 0.5 samples from the sum over taps, at any SNR.
     - serious
     - The truth is the same definition applied to the noiseless tapered
       profile built from the channel's taps.
     - ``model_profile``, ``profile_frac``, ``profile_random``, the arrival checks of every ``top_arrival_*`` test
   * - T4
     - The 12-bin slope repeats every 341 samples. A -6 dB echo 450 samples
       late puts its zero 13.7 samples after the direct path, and an
       equal echo 400 samples late can take the CIR peak and push the
       window into the next symbol.
     - serious
     - The loop subtracts the per-frame offset b from the slope and holds
       the first path. Acquisition takes the earliest CIR tap above a
       fraction of the peak. A kept tap outside the window's span is a
       timing loss of lock.
     - ``acq_first_path``, ``loops_outside``, ``top_arrival_echo450``, ``top_arrival_outside``
   * - T5
     - A plain mean of per-profile corrections misweights a partly faded
       frame.
     - minor
     - Each profile's correction is weighted by its power over the search
       span.
     - ``profile_corr``, ``profile_random``
   * - T6
     - With B = 128, a -6 dB echo 383.5 samples after the reference is split
       between the kept taps and the floor, a bias of -27.6 samples.
     - minor
     - The floor is taken only from taps 8 samples clear of the search
       span, which is the prefix widened by 8 samples.
     - ``profile_edge``, ``model_profile``
   * - T7
     - With the comb grid on k = 0 (mod 3), DC has no estimate, and the hole
       biases the profile by up to 0.24 samples.
     - minor
     - The DC entry is filled from its neighbours with the backoff's ramp
       taken out.
     - ``profile_dc``, ``model_profile``
   * - T8
     - A frequency loop that loses lock at good SNR leaves the receiver in
       TRACK with bad LLRs.
     - minor
     - Each loop has detectors on its own error, and either loop's loss of
       lock or the pilot-SNR count moves TRACK to HOLDOVER.
     - ``loops_detectors``, ``loops_held``, ``top_arrival_fl_lol``, ``top_arrival_outside``
   * - T9
     - A switch in mid-frame leaves old-satellite profiles in the
       accumulator, a frame with no kept tap divides by zero, and the result
       is ready long after the frame's metric latch.
     - minor
     - The powers clear on every comb invalidation, only combs refreshed in
       TRACK count, the result carries a count and a valid flag, and the
       metric set latches when the arrival is ready.
     - ``profile_invalid``, ``profile_empty``, ``profile_reset``, ``regs_metrics``, ``top_arrival_switch``, ``top_arrival_reset_dp``, ``top_arrival_no_tap``
   * - D2
     - An epoch load jumps T past armed switches, which were then applied
       three cycles late, or armed in the cycles before the load and judged
       only against the old T.
     - serious
     - A switch whose time the load has passed is rejected whole as late,
       with its event and mask. An ARM completing around the load is judged
       against the loaded T as well.
     - ``switch_epoch_load``, ``switch_load_fill``, ``switch_load_arm``, ``switch_random_load``, ``ctrl_switch_load``, the switch proof
   * - D3
     - A CANCEL could meet the fill of the entry that an ARM takes.
     - minor
     - Unreachable: ARM fills its entry one cycle after its write, and two
       APB writes complete at least two cycles apart. An assertion and a
       proof hold it.
     - ``ctrl_switch_arm_cancel``, the switch proof (``p_cancel_frees``)
   * - D4
     - With the backoff moved to 32 for a first-path reference, the default
       Wiener set, designed for paths 96 to 160 samples into the window,
       interpolates a single path with an error of -11 dB.
     - serious
     - Set 0 is designed for paths 16 to 80 samples into the window. Set 1
       still covers the whole prefix.
     - ``model_wiener``, ``chest_ramp``, ``top_evm_loops_snr25``, ``top_evm_snr25``
   * - D5
     - A TRACK entry without acquisition starts with b at zero. With an echo,
       the slope's zero lies several samples from the first path, so the
       loop first pulls the window towards the echo and back once the first
       profile result sets b (1.7 and 4.3 samples of arrival error).
     - serious
     - The timing loop waits for its first profile result, which sets b and
       steps the delay, in parts of at most one sample, at the start of the
       frame after the next.
     - ``loops_bypass``, ``top_arrival_offset_step``, ``top_timing_pullin``
   * - D6
     - The resampler commits the first sample after every re-anchor. A loop
       that moves the window by more than two samples several times in one
       frame closed that frame again while its close was pending.
     - serious
     - In TRACK only a commit into a newer frame closes a frame, stores
       D(0) or releases the first step. Outside TRACK every commit does.
     - ``profile_jump``, ``top_skip_boundary_loop``
   * - D7
     - A load edge in ACQ outside the window was followed by a frequency
       edge that became the reference by its own stamp, so T kept that
       second's drift (up to 50,000 samples) as an offset from the loaded
       time line.
     - serious
     - The frequency edge after such a load takes the loaded time line
       through a follow-on load of the epoch plus one period.
     - ``timebase_acq_load_far``, ``timebase_acq_load``
   * - D8
     - A LOAD_EPOCH that reached the time base while an earlier load was in
       flight to the counter was dropped without a sign.
     - minor
     - The command is deferred and taken at the next edge. A write that
       completes in the cycle before an edge counts as after it. The
       register file holds the commanded epoch until the next command,
       because the deferred take reads it after the flight.
     - ``timebase_load_in_flight``, ``ctrl_load_in_flight``, ``regs_commands``, ``top_pps_reload``
   * - H1
     - A HANDOVER to chain 1 and a SATELLITE switch on chain 0 at the same
       T_h. Chain 0's frame at symbol 65 was to be passed to its end, but
       chain 0 re-anchors and its symbols 66 to 127 never come, so every
       later frame of chain 1 finds it in flight and the LLR stream stops
       for good. A datapath reset, disable or loss of lock of chain 0 does
       the same.
     - serious
     - A frame is cut by the first re-anchor, switch, datapath reset,
       disable or exit from TRACK of its own chain, counted and reported.
       Its delivered symbols stay delivered.
     - ``select_cut_switch``, ``select_cut_dp_reset``, ``select_cut_disable``, ``select_cut_track``, ``switch_handover_sat``, the selector proof, ``model_select``, ``top_ho_sat``, ``top_ho_cut``, ``top_ho_lock_lost``
   * - H2
     - Chain 0 has B = 16 and chain 1 B = 200, and their frames start 100
       samples before and at T_h. The new chain's first data symbol reaches
       the selector 84 cycles before the old one's, finds nothing passing
       and is passed, and then the old frame is passed too, so both chains
       feed the one equalizer.
     - serious
     - A frame is in flight at the selector from its commit at the
       resampler, and a frame of the other chain with an earlier commit
       time blocks the decision, so the arrival order changes nothing.
     - ``select_backoff``, ``select_same_cycle``, the selector proof, ``model_select``, ``top_ho_overlap``, ``top_ho_overlap_rev``
   * - H3
     - Chain 0 serves with two symbols queued behind a stalled sink when
       chain 1 moves from ACQUIRE to SYNC. A discard on any chain's mode
       change loses chain 0's symbols, and a drop flag of chain 0 lands on
       chain 1's first symbol.
     - serious
     - Every LLR FIFO entry keeps its chain, and a chain's reset, disable
       or mode change discards only its own unstarted symbols. The
       equalizer and LLR output are reset by the block reset only, and
       TUSER carries the chain.
     - ``llr_out_flush``, ``llr_out_cut``, the LLR output proof, ``eq_chains``, ``top_ho_stall``
   * - H4
     - Checking TRACK at frame start refuses the second full frame after a
       switch, which starts in SYNC, so LLRs resume only with the third
       and the switch target fails on the two-chain build.
     - serious
     - The pass decision is taken when the frame's first data symbol
       reaches the selector, and "at or after T_h" is the rule everywhere.
     - ``select_gap``, ``top_chain1_targets`` (beam switch of the serving chain), ``top_chain1_reset_ref`` (satellite switch of the serving chain), and every ``top_switch_*`` test on the single-chain build
   * - H5
     - A HANDOVER to chain 1 is armed and the host resets chain 1 a frame
       before T_h: one reading cancels it, the other keeps it. In the
       single-chain build nothing rejects an entry naming chain 1.
     - minor
     - An entry naming a chain that the build does not have is rejected at
       arming. A chain's datapath reset clears only its own BEAM and
       SATELLITE entries, never a HANDOVER.
     - ``switch_absent``, ``switch_chain_clear``, the switch proof, ``top_switch_absent``, ``top_ho_not_ready``
