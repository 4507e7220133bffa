COMMON_RTL_TESTS := common_rtl_random common_rtl_mul_split common_rtl_tables
TESTS += $(COMMON_RTL_TESTS)

.PHONY: test-common-rtl
test-common-rtl:
	@$(MAKE) --no-print-directory -k $(COMMON_RTL_TESTS)

common_rtl_random:
	$(call run_test,common_rtl_random,$(call sim_run,dv/common_rtl/tb_common.f,tb_common,51,))

common_rtl_mul_split:
	$(call run_test,common_rtl_mul_split,$(call sim_run,dv/common_rtl/tb_mul_split.f,tb_mul_split,52,))

# The committed CORDIC table is what its script writes
common_rtl_tables:
	$(call run_test,common_rtl_tables,mkdir -p $(BUILD)/common_rtl && $(PYTHON) rtl/common/gen/cordic_table.py --out $(BUILD)/common_rtl/cup_cordic_pkg.sv && diff rtl/common/cup_cordic_pkg.sv $(BUILD)/common_rtl/cup_cordic_pkg.sv)
