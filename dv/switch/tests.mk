SWITCH_SIM = $(call sim_run,dv/switch/tb_switch.f,tb_switch,$(1),+case=$(2) $(call sim_random_start,$(1),cup_switch))

TESTS += switch_bypass_modes switch_random

switch_bypass_modes:
	$(call run_test,switch_bypass_modes,$(call SWITCH_SIM,1,bypass))

switch_random:
	$(call run_test,switch_random,$(call SWITCH_SIM,3,random))

.PHONY: test-switch
test-switch:
	@$(MAKE) --no-print-directory -k switch_bypass_modes switch_random
