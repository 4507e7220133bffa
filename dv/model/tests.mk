# REFERENCE MODEL SELF-TESTS
MODEL_TESTS := model_waveform model_receiver model_checker model_sync model_targets model_profile model_wiener \
  model_select model_checker_chains
TESTS += $(MODEL_TESTS)

.PHONY: test-model $(MODEL_TESTS)

model_waveform:
	$(call run_test,model_waveform,$(PYTHON) dv/model/tests/test_waveform.py)

model_receiver:
	$(call run_test,model_receiver,$(PYTHON) dv/model/tests/test_receiver.py)

model_sync:
	$(call run_test,model_sync,$(PYTHON) dv/model/tests/test_sync.py)

model_profile:
	$(call run_test,model_profile,$(PYTHON) dv/model/tests/test_profile.py)

model_wiener:
	$(call run_test,model_wiener,$(PYTHON) dv/model/tests/test_wiener.py)

model_select:
	$(call run_test,model_select,$(PYTHON) dv/model/tests/test_select.py)

model_targets:
	$(call run_test,model_targets,$(PYTHON) dv/model/tests/test_targets.py)

model_checker:
	$(call run_test,model_checker,$(PYTHON) dv/model/tests/test_checker.py $(BUILD)/model/checker)

model_checker_chains:
	$(call run_test,model_checker_chains,$(PYTHON) dv/model/tests/test_checker_chains.py $(BUILD)/model/checker_chains)

test-model:
	@$(MAKE) --no-print-directory -k -j 5 $(MODEL_TESTS)
