# LINE AND BRANCH COVERAGE
# Runs the unit tests and a subset of the top-level tests in Verilator, with
# the same generators, seeds, plusargs and checkers as make test, by replacing
# the simulator macros for one sub-make. Nothing here is added to TESTS.
COV_BUILD := $(BUILD)/coverage
COV_RUN := $(COV_BUILD)/run

# Top-level tests. Verilator 5.052 stops with an internal fault in its
# delayed-assignment pass on the chain testbench, so only the model self-test
# runs here, and the control-plane testbench covers the top level.
COV_TOP_TESTS := top_models
COV_UNIT_TESTS = $(filter-out model_% formal_% top_%,$(TESTS))
# Directed cases that the unit tests do not reach, run with make coverage only
COV_OWN_TESTS := coverage_fft_inverse_abort
COV_TESTS = $(COV_UNIT_TESTS) $(COV_OWN_TESTS) $(COV_TOP_TESTS)

COV_SIM = dv/coverage/sim.sh $(COV_BUILD) $$@ $$(1) $$(2) $$(3) $$(4)

# Every test starts from random register state
COV_START = +verilator+rand+reset+2

.PHONY: coverage coverage-report $(COV_OWN_TESTS)

coverage:
	@rm -rf $(COV_RUN) $(COV_BUILD)/dat $(COV_BUILD)/obj; mkdir -p $(COV_RUN)/test
	@COV_VFLAGS="+incdir+$(COV_RUN)/regs +incdir+$(COV_RUN)/ctrl" $(MAKE) --no-print-directory -k -j $(JOBS) \
	  BUILD=$(COV_RUN) COV_BUILD=$(COV_BUILD) 'sim_run=$(COV_SIM)' 'sim_random_start=$(COV_START)' \
	  $(COV_TESTS) || true
	@cat dv/xfail.txt dv/coverage/xfail.txt > $(COV_BUILD)/xfail.txt
	@status=0; \
	$(PYTHON) dv/common/summary.py $(COV_RUN)/test $(COV_BUILD)/xfail.txt $(COV_TESTS) || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

coverage-report:
	verilator_coverage --write-info $(COV_BUILD)/coverage.info $(COV_BUILD)/dat/*.dat
	$(PYTHON) dv/coverage/report.py $(COV_BUILD)/coverage.info --dat $(COV_BUILD)/dat/*.dat \
	  --out $(COV_BUILD)/report.rst

# DIRECTED TESTS

coverage_fft_inverse_abort:
	$(call run_test,$@,$(PYTHON) dv/coverage/fft_cases.py --case inverse_abort --seed 29 --out $(BUILD)/coverage_fft/inverse_abort && $(call sim_run,dv/fft/tb_fft.f,tb_fft,29,+dir=$(BUILD)/coverage_fft/inverse_abort $(call sim_random_start,29,cup_fft)) && $(PYTHON) dv/fft/check.py $(BUILD)/coverage_fft/inverse_abort)
