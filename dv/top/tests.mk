# TOP-LEVEL TESTS
TOP_TESTS :=
TOP_LONG_TESTS :=

TOP_TESTS += top_models
top_models:
	$(call run_test,top_models,$(call sim_run,dv/top/tb_top_models.f,tb_top_models,1,))

TESTS += $(TOP_TESTS)
LONG_TESTS += $(TOP_LONG_TESTS)

.PHONY: test-top test-top-long $(TOP_TESTS) $(TOP_LONG_TESTS)
test-top:
	@$(MAKE) --no-print-directory -k $(TOP_TESTS)

test-top-long:
	@$(MAKE) --no-print-directory -k $(TOP_LONG_TESTS)
