REGS_BUILD = $(BUILD)/regs
REGS_MODEL = $(PYTHON) dv/regs/regmodel.py doc/interface.rst $(REGS_BUILD)/regmodel.svh
REGS_SIM = mkdir -p $(REGS_BUILD) && $(REGS_MODEL) && $(call sim_run,dv/regs/tb_regs.f,tb_regs,$(1),+incdir+$(REGS_BUILD) +case=$(2) $(call sim_random_start,$(1),cup_regs))
# Two-chain build, $(3) the chain whose window and ports the case drives
REGS_DUAL_SIM = mkdir -p $(REGS_BUILD) && $(REGS_MODEL) && $(call sim_run,dv/regs/tb_regs_dual.f,tb_regs_dual,$(1),+incdir+$(REGS_BUILD) +case=$(2) +chain=$(3) $(call sim_random_start,$(1),cup_regs))

REGS_TESTS := regs_map regs_commit_cycle regs_sticky regs_snapshot regs_commands regs_resets regs_header \
  regs_chain regs_evq_burst regs_evq_full regs_evq_random regs_evq_reset regs_metrics regs_irq
REGS_DUAL_TESTS := regs_dual_map regs_dual_evq regs_dual_irq regs_dual_select regs_dual_commit \
  regs_dual_snapshot regs_dual_commands regs_dual_resets regs_dual_chain regs_dual_metrics
TESTS += $(REGS_TESTS) $(REGS_DUAL_TESTS)

regs_map:
	$(call run_test,regs_map,$(call REGS_SIM,1,map))

regs_commit_cycle:
	$(call run_test,regs_commit_cycle,$(call REGS_SIM,2,commit))

regs_sticky:
	$(call run_test,regs_sticky,$(call REGS_SIM,3,sticky))

regs_snapshot:
	$(call run_test,regs_snapshot,$(call REGS_SIM,4,snapshot))

regs_commands:
	$(call run_test,regs_commands,$(call REGS_SIM,5,commands))

regs_resets:
	$(call run_test,regs_resets,$(call REGS_SIM,6,resets))

regs_chain:
	$(call run_test,regs_chain,$(call REGS_SIM,7,chain))

regs_evq_burst:
	$(call run_test,regs_evq_burst,$(call REGS_SIM,8,evq_burst))

regs_evq_full:
	$(call run_test,regs_evq_full,$(call REGS_SIM,9,evq_full))

regs_evq_random:
	$(call run_test,regs_evq_random,$(call REGS_SIM,10,evq_random))

regs_evq_reset:
	$(call run_test,regs_evq_reset,$(call REGS_SIM,11,evq_reset))

regs_metrics:
	$(call run_test,regs_metrics,$(call REGS_SIM,12,metrics))

regs_irq:
	$(call run_test,regs_irq,$(call REGS_SIM,13,irq))

regs_header:
	$(call run_test,regs_header,mkdir -p $(REGS_BUILD) && $(PYTHON) dv/regs/header_check.py sw/cup_rx_regs.h rtl/regs/cup_reg_pkg.sv $(REGS_BUILD)/header_values.svh && $(call sim_run,dv/regs/tb_header.f,tb_header,1,+incdir+$(REGS_BUILD)))

regs_dual_map:
	$(call run_test,regs_dual_map,$(call REGS_DUAL_SIM,21,dual_map,0))

regs_dual_evq:
	$(call run_test,regs_dual_evq,$(call REGS_DUAL_SIM,22,dual_evq,0))

regs_dual_irq:
	$(call run_test,regs_dual_irq,$(call REGS_DUAL_SIM,23,dual_irq,1))

regs_dual_select:
	$(call run_test,regs_dual_select,$(call REGS_DUAL_SIM,24,dual_select,0))

regs_dual_commit:
	$(call run_test,regs_dual_commit,$(call REGS_DUAL_SIM,25,commit,1))

regs_dual_snapshot:
	$(call run_test,regs_dual_snapshot,$(call REGS_DUAL_SIM,26,snapshot,1))

regs_dual_commands:
	$(call run_test,regs_dual_commands,$(call REGS_DUAL_SIM,27,commands,1))

regs_dual_resets:
	$(call run_test,regs_dual_resets,$(call REGS_DUAL_SIM,28,resets,1))

regs_dual_chain:
	$(call run_test,regs_dual_chain,$(call REGS_DUAL_SIM,29,chain,1))

regs_dual_metrics:
	$(call run_test,regs_dual_metrics,$(call REGS_DUAL_SIM,30,metrics,1))

.PHONY: test-regs
test-regs:
	@$(MAKE) --no-print-directory -k $(REGS_TESTS) $(REGS_DUAL_TESTS)
