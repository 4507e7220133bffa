CHEST_CASES := flat twopath first disc mode acq coef keep long reset timing overrun random ramp echo anchor late partial
CHEST_TESTS := $(addprefix chest_,$(CHEST_CASES))
TESTS += $(CHEST_TESTS)

.PHONY: test-chest chest-tables $(CHEST_TESTS)

$(CHEST_TESTS): chest_%:
	$(call run_test,chest_$*,$(PYTHON) dv/chest/gen.py --case $* --seed 7 --out $(BUILD)/chest/$* && $(call sim_run,dv/chest/tb_chest.f,tb_chest,7,$(call sim_random_start,7,cup_chest) +dir=$(BUILD)/chest/$*) && $(PYTHON) dv/chest/check.py $(BUILD)/chest/$*)

test-chest:
	@$(MAKE) --no-print-directory -k $(CHEST_TESTS) $(CHEST_SEED_TESTS)

chest-tables:
	$(PYTHON) rtl/chest/gen/gen_tables.py
	verible-verilog-format --inplace rtl/chest/cup_chest_tables_pkg.sv

# Random channels on seeds where the noise variance of a high-SNR symbol is
# hardest to hold to the model
CHEST_SEED_TESTS := chest_random_seed111 chest_random_seed113 chest_random_seed119
TESTS += $(CHEST_SEED_TESTS)
.PHONY: $(CHEST_SEED_TESTS)

$(CHEST_SEED_TESTS): chest_random_seed%:
	$(call run_test,chest_random_seed$*,$(PYTHON) dv/chest/gen.py --case random --seed $* --out $(BUILD)/chest/random_seed$* && $(call sim_run,dv/chest/tb_chest.f,tb_chest,$*,$(call sim_random_start,$*,cup_chest) +dir=$(BUILD)/chest/random_seed$*) && $(PYTHON) dv/chest/check.py $(BUILD)/chest/random_seed$*)
