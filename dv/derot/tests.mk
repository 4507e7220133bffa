DEROT_TESTS := derot_tone derot_tone_high derot_random derot_reset derot_short_reset
TESTS += $(DEROT_TESTS)

# $(1) case, $(2) seed
derot_case = $(PYTHON) dv/derot/gen.py --case $(1) --seed $(2) --out $(BUILD)/derot/$(1) && $(call sim_run,dv/derot/tb_derot.f,tb_derot,$(2),$(call sim_random_start,$(2),cup_derot) +dir=$(BUILD)/derot/$(1)) && $(PYTHON) dv/derot/check.py $(BUILD)/derot/$(1)

.PHONY: test-derot
test-derot:
	@$(MAKE) --no-print-directory -k $(DEROT_TESTS)

derot_tone:
	$(call run_test,derot_tone,$(call derot_case,tone,11))

derot_tone_high:
	$(call run_test,derot_tone_high,$(call derot_case,tone_high,12))

derot_random:
	$(call run_test,derot_random,$(call derot_case,random,13))

derot_reset:
	$(call run_test,derot_reset,$(call derot_case,reset,14))

derot_short_reset:
	$(call run_test,derot_short_reset,$(call derot_case,short_reset,15))
