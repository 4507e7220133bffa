SWITCH_SIM = $(call sim_run,dv/switch/tb_switch.f,tb_switch,$(1),+case=$(2) $(call sim_random_start,$(1),tb_switch_unit))
SWITCH_DUAL_SIM = $(call sim_run,dv/switch/tb_switch_dual.f,tb_switch_dual,$(1),+case=$(2) $(call sim_random_start,$(1),tb_switch_unit))

# Single-chain build
SWITCH_TESTS := switch_bypass_modes switch_arm_lead switch_table_full switch_conflict \
	switch_cancel switch_steer switch_jump switch_epoch_load switch_load_fill switch_load_arm switch_load_window switch_load_reset \
	switch_load_reset_first switch_modes switch_mode_order \
	switch_reset switch_random switch_random_load switch_absent

# Two-chain build
SWITCH_TESTS += switch_kinds switch_same_time switch_handover_sat switch_chain_clear \
	switch_conflict_chains switch_table_full_chains switch_random_chains

TESTS += $(SWITCH_TESTS)

switch_bypass_modes:
	$(call run_test,switch_bypass_modes,$(call SWITCH_SIM,1,bypass))

switch_arm_lead:
	$(call run_test,switch_arm_lead,$(call SWITCH_SIM,5,lead))

switch_table_full:
	$(call run_test,switch_table_full,$(call SWITCH_SIM,7,full))

switch_conflict:
	$(call run_test,switch_conflict,$(call SWITCH_SIM,9,conflict))

switch_cancel:
	$(call run_test,switch_cancel,$(call SWITCH_SIM,11,cancel))

switch_steer:
	$(call run_test,switch_steer,$(call SWITCH_SIM,13,steer))

switch_jump:
	$(call run_test,switch_jump,$(call SWITCH_SIM,15,jump))

switch_epoch_load:
	$(call run_test,switch_epoch_load,$(call SWITCH_SIM,23,epoch_load))

switch_load_fill:
	$(call run_test,switch_load_fill,$(call SWITCH_SIM,27,load_fill))

switch_load_arm:
	$(call run_test,switch_load_arm,$(call SWITCH_SIM,31,load_arm))

switch_load_window:
	$(call run_test,switch_load_window,$(call SWITCH_SIM,33,load_window))

switch_load_reset:
	$(call run_test,switch_load_reset,$(call SWITCH_SIM,37,load_reset))

switch_load_reset_first:
	$(call run_test,switch_load_reset_first,$(call SWITCH_SIM,39,load_reset_first))

switch_modes:
	$(call run_test,switch_modes,$(call SWITCH_SIM,17,modes))

switch_mode_order:
	$(call run_test,switch_mode_order,$(call SWITCH_SIM,35,mode_order))

switch_reset:
	$(call run_test,switch_reset,$(call SWITCH_SIM,19,reset))

switch_random:
	$(call run_test,switch_random,$(call SWITCH_SIM,3,random))

switch_random_load:
	$(call run_test,switch_random_load,$(call SWITCH_SIM,29,random_load))

switch_absent:
	$(call run_test,switch_absent,$(call SWITCH_SIM,41,absent))

switch_kinds:
	$(call run_test,switch_kinds,$(call SWITCH_DUAL_SIM,43,kinds))

switch_same_time:
	$(call run_test,switch_same_time,$(call SWITCH_DUAL_SIM,45,same_time))

switch_handover_sat:
	$(call run_test,switch_handover_sat,$(call SWITCH_DUAL_SIM,47,handover_sat))

switch_chain_clear:
	$(call run_test,switch_chain_clear,$(call SWITCH_DUAL_SIM,49,chain_clear))

switch_conflict_chains:
	$(call run_test,switch_conflict_chains,$(call SWITCH_DUAL_SIM,51,conflict_chains))

switch_table_full_chains:
	$(call run_test,switch_table_full_chains,$(call SWITCH_DUAL_SIM,53,full_chains))

switch_random_chains:
	$(call run_test,switch_random_chains,$(call SWITCH_DUAL_SIM,55,random_chains))

.PHONY: test-switch
test-switch:
	@$(MAKE) --no-print-directory -k $(SWITCH_TESTS)
