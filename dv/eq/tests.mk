EQ_TESTS := eq_tables eq_random eq_saturation eq_extremes eq_modchange eq_reset eq_back2back eq_chains
TESTS += $(EQ_TESTS)

# $(1) case, $(2) seed
eq_case = $(PYTHON) dv/eq/eq_model.py gen --case $(1) --seed $(2) --dir $(BUILD)/eq/$(1) && $(call sim_run,dv/eq/tb_eq.f,tb_eq,$(2),$(call sim_random_start,$(2),cup_eq) +dir=$(BUILD)/eq/$(1)) && $(PYTHON) dv/eq/eq_model.py check --case $(1) --seed $(2) --dir $(BUILD)/eq/$(1)

.PHONY: test-eq
test-eq:
	@$(MAKE) --no-print-directory -k $(EQ_TESTS)

eq_random:
	$(call run_test,eq_random,$(call eq_case,random,21))

eq_saturation:
	$(call run_test,eq_saturation,$(call eq_case,saturation,22))

eq_extremes:
	$(call run_test,eq_extremes,$(call eq_case,extremes,23))

eq_modchange:
	$(call run_test,eq_modchange,$(call eq_case,modchange,24))

eq_reset:
	$(call run_test,eq_reset,$(call eq_case,reset,25))

eq_back2back:
	$(call run_test,eq_back2back,$(call eq_case,back2back,26))

# the committed tables must be what their generator writes
eq_tables:
	$(call run_test,eq_tables,mkdir -p $(BUILD)/eq/tables && $(PYTHON) rtl/eq/gen/gen_tables.py --out $(BUILD)/eq/tables && diff rtl/eq/cup_eq_recip_seed.sv $(BUILD)/eq/tables/cup_eq_recip_seed.sv && diff rtl/eq/cup_eq_llr_table.sv $(BUILD)/eq/tables/cup_eq_llr_table.sv)

eq_chains:
	$(call run_test,eq_chains,$(call eq_case,chains,27))
