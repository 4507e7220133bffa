PROFILE_CASES := frac dc edge late empty invalid reset corr random strong close jump queue queue_start line fallback span split
PROFILE_TESTS := $(addprefix profile_,$(PROFILE_CASES))
TESTS += $(PROFILE_TESTS)

.PHONY: test-profile profile-taper $(PROFILE_TESTS)

$(PROFILE_TESTS): profile_%:
	$(call run_test,profile_$*,$(PYTHON) dv/profile/gen.py --case $* --seed 7 --out $(BUILD)/profile/$* && $(call sim_run,dv/profile/tb_profile.f,tb_profile,7,$(call sim_random_start,7,cup_profile) +dir=$(BUILD)/profile/$*) && $(PYTHON) dv/profile/check.py $(BUILD)/profile/$*)

test-profile:
	@$(MAKE) --no-print-directory -k $(PROFILE_TESTS)

profile-taper:
	$(PYTHON) rtl/profile/gen/gen_taper.py
	verible-verilog-format --inplace rtl/profile/cup_profile_taper_pkg.sv
