COMMON_RTL_TESTS := common_rtl_random
TESTS += $(COMMON_RTL_TESTS)

.PHONY: test-common-rtl
test-common-rtl:
	@$(MAKE) --no-print-directory -k $(COMMON_RTL_TESTS)

common_rtl_random:
	$(call run_test,common_rtl_random,$(call sim_run,dv/common_rtl/tb_common.f,tb_common,51,))
