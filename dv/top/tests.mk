# TOP-LEVEL TESTS
# Each chain test generates the TX stream, runs the testbench on it and checks
# the run folder against the reference receiver. Jobs hold at most 4 frames.
TOP_CHAIN_TESTS := top_bypass_qpsk top_bypass_16qam top_bypass_64qam top_bypass_256qam \
  top_evm_snr00 top_evm_snr05 top_evm_snr10 top_evm_snr15 top_evm_snr20 top_evm_snr25 \
  top_drift23 top_mod_change top_sink_short top_sink_long top_reset_dp top_reset_block \
  top_doppler_zero top_eph_error
TOP_LONG_CHAIN_TESTS := top_blockage
TOP_PPS_TESTS := top_pps top_pps_outlier top_pps_reload
# Acquisition, tracking loops and switches, checked against the closed-loop
# reference; each case file lists its checks.
TOP_LOOP_TESTS := top_acq_16qam top_acq_doppler_zero top_acq_retry top_acq_decoy top_acq_decoy_far \
  top_acq_noise top_cfo_rate top_cfo_norate top_timing_drift23 top_timing_echo \
  top_evm_loops_snr10 top_evm_loops_snr25 top_reset_acq top_blockage_reacq top_skip_boundary_loop \
  top_switch_beam top_switch_sat top_switch_beam_g200 top_switch_beam_g500 top_switch_sat_g200 \
  top_switch_sat_g500 top_switch_late_path top_switch_early_path top_switch_cut_preamble \
  top_switch_lead top_switch_late \
  top_switch_cancel top_switch_table top_switch_acq top_switch_stall top_switch_two_sat top_timing_pullin \
  top_timing_snr10 top_switch_pps \
  top_arrival_echo40_snr10 top_arrival_echo200 top_arrival_echo450 top_arrival_rate_error \
  top_arrival_offset_step top_arrival_switch top_arrival_reset_dp top_arrival_no_tap top_arrival_fl_lol \
  top_arrival_outside top_arrival_backoff300 top_timing_backoff300 top_switch_absent \
  top_switch_beam_b288 top_switch_beam_x900 top_switch_sat_b102 top_switch_sat_b389
TOP_SWITCH_BITS_TESTS := top_switch_beam_b288 top_switch_beam_x900 top_switch_sat_b102 top_switch_sat_b389
# Two receive chains, built with RX_CHAINS = 2: handovers, the selector's
# frame decisions and chain 1 on its own. The reference receiver checks both
# chains of the run folder.
TOP_TWO_TESTS := top_ho_no_loss top_ho_overlap top_ho_overlap_rev top_ho_sat top_ho_cut \
  top_ho_lock_lost top_ho_stall top_ho_not_ready top_chain1_targets top_chain1_reset_ref \
  top_chain1_reset
# Epoch loads in TRACK, commanded a few cycles or 2,000 cycles before the load
# edge. The LLRs are also checked bit by bit against the transmitted frames.
TOP_LOAD_TRACK_TESTS := top_load_track_lead5 top_load_track_lead24 top_load_track_early \
  top_load_track_early_neg top_load_track_break_early top_load_track_break
# Enables, disables, epoch loads and switches onto a new TX epoch. The
# testbench judges them alone, because the reference receiver follows one TX
# epoch and one time line per block reset.
TOP_ENABLE_TESTS := top_acq_epoch_load top_acq_reenable top_acq_short_reset top_enable_stale_symbol \
  top_enable_restart top_load_enable top_load_lead5 top_load_lead2 top_load_follow \
  top_switch_epoch_up top_switch_epoch_close top_window_step $(TOP_LOAD_TRACK_TESTS)
# Delay steps inside the window of the symbol after a profile symbol. The
# reference receiver follows the step through the ephemeris, so it checks the
# LLRs after the lost window too.
TOP_STEP_TESTS := top_window_step_s21 top_window_step_s25 top_window_step_small
# Arrival statistics: jobs of 4 frames, pooled to at least 12 frames in TRACK
TOP_ARRIVAL_SNR10_JOBS := $(foreach n,1 2 3 4 5,top_arrival_snr10_$(n))
TOP_ARRIVAL_ECHO40_JOBS := $(foreach n,1 2 3 4 5,top_arrival_echo40_$(n))
TOP_ARRIVAL_POOLS := top_arrival_pool_snr10 top_arrival_pool_echo40
# The 100 ms blockage writes no input record; the testbench checks it alone
TOP_LONG_BENCH_TESTS := top_blockage_100ms
TOP_TESTS := top_models $(TOP_CHAIN_TESTS) top_skip_boundary top_omit_boundary $(TOP_PPS_TESTS) \
  $(TOP_LOOP_TESTS) $(TOP_TWO_TESTS) $(TOP_ENABLE_TESTS) $(TOP_STEP_TESTS)
TOP_LONG_TESTS := $(TOP_LONG_CHAIN_TESTS) $(TOP_LONG_BENCH_TESTS) $(TOP_ARRIVAL_SNR10_JOBS) \
  $(TOP_ARRIVAL_ECHO40_JOBS) $(TOP_ARRIVAL_POOLS)
TOP_SIM_SEED ?= 1

# Chain tests whose PPS loop steers T, or whose edges make a follow-on load,
# build the testbench on the shortened second
TOP_STEER_TESTS := top_switch_pps top_load_follow

# $(1) test name; run folder $(BUILD)/top/$(1)
top_gen = $(PYTHON) dv/model/gen_tx.py dv/tests/cases/$(1).cfg $(BUILD)/top/$(1)
top_list = dv/top/$(if $(filter $(TOP_STEER_TESTS),$(1)),tb_top_steer.f,$(if $(filter \
  $(TOP_TWO_TESTS),$(1)),tb_top2.f,tb_top.f))
top_sim = $(call sim_run,$(call top_list,$(1)),tb_top,$(TOP_SIM_SEED),+dir=$(BUILD)/top/$(1) \
  $(call sim_random_start,$(TOP_SIM_SEED),cup_rx_top))
# The EVM sweep measures against the ideal floating-point receiver; the other
# chain tests compare LLRs against a model with the specified Farrow interpolator.
top_check = $(PYTHON) dv/model/check_top.py $(BUILD)/top/$(1) $(if $(filter top_evm_%,$(1)),,--interp farrow)

top_loop_check = $(PYTHON) dv/model/check_top.py $(BUILD)/top/$(1) --sync loops \
  $(if $(filter top_evm_%,$(1)),,--interp farrow)

top_two_check = $(PYTHON) dv/model/check_top.py $(BUILD)/top/$(1) --sync loops --interp farrow

top_models:
	$(call run_test,top_models,$(call sim_run,dv/top/tb_top_models.f,tb_top_models,1,))

$(TOP_CHAIN_TESTS) $(TOP_LONG_CHAIN_TESTS): top_%:
	$(call run_test,$@,$(call top_gen,$@) && $(call top_sim,$@) && $(call top_check,$@)$(if $(filter top_eph_error,$@), && $(call top_check,$@) --sync truth))

$(filter-out $(TOP_SWITCH_BITS_TESTS),$(TOP_LOOP_TESTS)) $(TOP_ARRIVAL_SNR10_JOBS) $(TOP_ARRIVAL_ECHO40_JOBS):
	$(call run_test,$@,$(call top_gen,$@) && $(call top_sim,$@) && $(call top_loop_check,$@))

# Switches onto a frame predicted before the switch: the reference receiver
# judges the LLRs, and the delivered bits must match the transmitted ones to
# a bit error ratio of 1e-3 at their 22 dB
$(TOP_SWITCH_BITS_TESTS):
	$(call run_test,$@,$(call top_gen,$@) && $(call top_sim,$@) && $(call top_loop_check,$@) && \
	  $(PYTHON) dv/top/llr_bits.py $(BUILD)/top/$@ --max-ber 1e-3)

top_arrival_pool_snr10: $(TOP_ARRIVAL_SNR10_JOBS)
top_arrival_pool_echo40: $(TOP_ARRIVAL_ECHO40_JOBS)
$(TOP_ARRIVAL_POOLS):
	$(call run_test,$@,$(PYTHON) dv/top/pool_arrival.py $(addprefix $(BUILD)/top/,$^))

$(filter-out top_chain1_reset,$(TOP_TWO_TESTS)):
	$(call run_test,$@,$(call top_gen,$@) && $(call top_sim,$@) && $(call top_two_check,$@))

# Chain 1's datapath reset leaves chain 0's LLR packets as in the run without it
top_chain1_reset: top_chain1_reset_ref
	$(call run_test,$@,$(call top_gen,$@) && $(call top_sim,$@) && $(call top_two_check,$@) && \
	  $(PYTHON) dv/top/compare_llr.py $(BUILD)/top/top_chain1_reset_ref $(BUILD)/top/$@ --chain 0)

$(TOP_LONG_BENCH_TESTS) $(filter-out $(TOP_LOAD_TRACK_TESTS),$(TOP_ENABLE_TESTS)):
	$(call run_test,$@,$(call top_gen,$@) && $(call top_sim,$@))

$(filter-out top_load_track_break,$(TOP_LOAD_TRACK_TESTS)):
	$(call run_test,$@,$(call top_gen,$@) && $(call top_sim,$@) && \
	  $(PYTHON) dv/top/llr_bits.py $(BUILD)/top/$@)

# A step that breaks the slot stream costs the one re-anchor of the break,
# however late the load was commanded
top_load_track_break: top_load_track_break_early
	$(call run_test,$@,$(call top_gen,$@) && $(call top_sim,$@) && \
	  $(PYTHON) dv/top/llr_bits.py $(BUILD)/top/$@ && \
	  $(PYTHON) dv/top/compare_outcome.py $(BUILD)/top/top_load_track_break_early $(BUILD)/top/$@)

$(TOP_STEP_TESTS):
	$(call run_test,$@,$(call top_gen,$@) && $(call top_sim,$@) && $(call top_check,$@))

# The skip or omission must fall on a symbol boundary, placed from the run's own ephemeris
top_skip_boundary top_omit_boundary: top_%_boundary:
	$(call run_test,$@,$(call top_gen,$@) && $(call top_sim,$@) && $(call top_check,$@) && \
	  $(PYTHON) dv/top/resamp_skips.py $(BUILD)/top/$@ --frames 2 --kind $*)

# Time base on a shortened second, chain disabled; no TX stream is needed
$(TOP_PPS_TESTS):
	$(call run_test,$@,mkdir -p $(BUILD)/top/$@ && cp dv/tests/cases/$@.cfg $(BUILD)/top/$@/case.cfg && \
	  $(call sim_run,dv/top/tb_top_pps.f,tb_top_pps,$(TOP_SIM_SEED),+dir=$(BUILD)/top/$@ \
	  $(call sim_random_start,$(TOP_SIM_SEED),cup_rx_top)))

TESTS += $(TOP_TESTS)
LONG_TESTS += $(TOP_LONG_TESTS)

.PHONY: test-top test-top-long $(TOP_TESTS) $(TOP_LONG_TESTS)
test-top:
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(TOP_TESTS)

test-top-long:
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(TOP_LONG_TESTS)
