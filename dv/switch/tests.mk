SWITCH_SIM = $(call sim_run,dv/switch/tb_switch.f,tb_switch,$(1),+case=$(2) $(call sim_random_start,$(1),cup_switch))

SWITCH_TESTS := switch_bypass_modes switch_arm_lead switch_table_full switch_conflict \
	switch_cancel switch_steer switch_jump switch_epoch_load switch_load_fill switch_load_arm switch_load_window switch_load_reset \
	switch_load_reset_first switch_modes switch_mode_order \
	switch_reset switch_random switch_random_load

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

.PHONY: test-switch
test-switch:
	@$(MAKE) --no-print-directory -k $(SWITCH_TESTS)
