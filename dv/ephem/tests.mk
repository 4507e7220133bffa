TESTS += ephem_segments ephem_reset ephem_epoch ephem_step

.PHONY: test-ephem

ephem_segments:
	$(call run_test,ephem_segments,$(PYTHON) dv/ephem/gen.py --out $(BUILD)/ephem/segments && $(call sim_run,dv/ephem/tb_ephem.f,tb_ephem,1,$(call sim_random_start,31,cup_ephem) +dir=$(BUILD)/ephem/segments) && $(PYTHON) dv/ephem/check.py $(BUILD)/ephem/segments)

ephem_epoch:
	$(call run_test,ephem_epoch,$(PYTHON) dv/ephem/gen.py --out $(BUILD)/ephem/epoch && $(call sim_run,dv/ephem/tb_ephem.f,tb_ephem,3,$(call sim_random_start,41,cup_ephem) +dir=$(BUILD)/ephem/epoch +epoch) && $(PYTHON) dv/ephem/check.py $(BUILD)/ephem/epoch)

ephem_step:
	$(call run_test,ephem_step,$(PYTHON) dv/ephem/gen.py --out $(BUILD)/ephem/step && $(call sim_run,dv/ephem/tb_ephem.f,tb_ephem,4,$(call sim_random_start,43,cup_ephem) +dir=$(BUILD)/ephem/step +step) && $(PYTHON) dv/ephem/check.py $(BUILD)/ephem/step)

ephem_reset:
	$(call run_test,ephem_reset,$(call sim_run,dv/ephem/tb_ephem_reset.f,tb_ephem_reset,2,$(call sim_random_start,37,cup_ephem)))

test-ephem:
	$(MAKE) --no-print-directory -k ephem_segments ephem_reset ephem_epoch ephem_step
