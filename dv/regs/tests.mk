REGS_BUILD = $(BUILD)/regs
REGS_MODEL = $(PYTHON) dv/regs/regmodel.py doc/interface.rst $(REGS_BUILD)/regmodel.svh

# Test, seed, case and, where it is not chain 0, the chain that the scalar
# ports of the testbench stand for
REGS_CASES := regs_map:1:map regs_commit_cycle:2:commit regs_sticky:3:sticky \
  regs_snapshot:4:snapshot regs_commands:5:commands regs_resets:6:resets regs_chain:7:chain \
  regs_evq_burst:8:evq_burst regs_evq_full:9:evq_full regs_evq_random:10:evq_random \
  regs_evq_reset:11:evq_reset regs_metrics:12:metrics regs_irq:13:irq
REGS_DUAL_CASES := regs_dual_map:21:dual_map regs_dual_evq:22:dual_evq regs_dual_irq:23:dual_irq:1 \
  regs_dual_select:24:dual_select regs_dual_window:25:dual_window

regs_word = $(word $(2),$(subst :, ,$(1)))

REGS_TESTS := $(foreach entry,$(REGS_CASES),$(call regs_word,$(entry),1)) regs_header
REGS_DUAL_TESTS := $(foreach entry,$(REGS_DUAL_CASES),$(call regs_word,$(entry),1))
TESTS += $(REGS_TESTS) $(REGS_DUAL_TESTS)

# $(1) test:seed:case[:chain], $(2) file list, $(3) top
define regs_rule
$(call regs_word,$(1),1):
	$$(call run_test,$$@,mkdir -p $$(REGS_BUILD) && $$(REGS_MODEL) && $$(call sim_run,$(2),$(3),$(call regs_word,$(1),2),+incdir+$$(REGS_BUILD) +case=$(call regs_word,$(1),3) $(addprefix +chain=,$(call regs_word,$(1),4)) $$(call sim_random_start,$(call regs_word,$(1),2),cup_regs)))
endef

$(foreach entry,$(REGS_CASES),$(eval $(call regs_rule,$(entry),dv/regs/tb_regs.f,tb_regs)))
$(foreach entry,$(REGS_DUAL_CASES),$(eval $(call regs_rule,$(entry),dv/regs/tb_regs_dual.f,tb_regs_dual)))

regs_header:
	$(call run_test,$@,mkdir -p $(REGS_BUILD) && $(PYTHON) dv/regs/header_check.py sw/cup_rx_regs.h rtl/regs/cup_reg_pkg.sv $(REGS_BUILD)/header_values.svh && $(call sim_run,dv/regs/tb_header.f,tb_header,1,+incdir+$(REGS_BUILD)))

.PHONY: test-regs
test-regs:
	@$(MAKE) --no-print-directory -k $(REGS_TESTS) $(REGS_DUAL_TESTS)
