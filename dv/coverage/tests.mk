# LINE AND BRANCH COVERAGE
# Runs the unit tests and a subset of the top-level tests in Verilator, with
# the same generators, seeds, plusargs and checkers as make test, by replacing
# the simulator macros for one sub-make. Nothing here is added to TESTS.
COV_BUILD := $(BUILD)/coverage
COV_RUN := $(COV_BUILD)/run

# Top-level tests. A chain test costs minutes of CPU in Verilator, so the run
# takes one chain test for each feature of the top level, from the chain and
# steering testbenches. Set COV_TOP_TESTS to $(filter top_%,$(TESTS)) to take
# them all.
# The PPS testbench runs in the simulator only. Its 25 million cycles took
# 25 CPU minutes in Verilator, three times the next job of make ci, and every
# line and branch that top_pps_outlier reaches is also reached by the unit
# tests, ctrl_holdover_load and top_switch_pps.
COV_TOP_CHOSEN := top_models top_mod_change top_sink_long top_reset_dp top_reset_block \
  top_skip_boundary top_acq_decoy top_blockage_reacq top_switch_sat \
  top_switch_late top_switch_pps top_arrival_outside
COV_TOP_TESTS ?= $(filter $(COV_TOP_CHOSEN),$(TESTS))
COV_UNIT_TESTS = $(filter-out model_% formal_% top_%,$(TESTS))
# Directed cases that the unit tests do not reach, run with make coverage only
COV_OWN_TESTS := coverage_fft_inverse_abort
# Tests named in keep.txt always run, top-level tests among them included
COV_KEEP := $(shell awk '!/^#/ && NF { print $$1 }' dv/coverage/keep.txt)
COV_BASE_TESTS = $(COV_UNIT_TESTS) $(COV_OWN_TESTS) $(COV_TOP_TESTS)
COV_FULL_TESTS = $(COV_BASE_TESTS) $(filter-out $(COV_BASE_TESTS),$(COV_KEEP))

# CHOSEN TESTS
# make coverage and make ci leave out the tests in chosen.mk, which reach
# nothing that the others miss in the last full run. A test that run did not
# have always runs. COV_SET=full runs them all, and make coverage-select then
# writes chosen.mk again from its data.
COV_SET ?= chosen
include dv/coverage/chosen.mk
COV_TESTS = $(if $(filter full,$(COV_SET)),$(COV_FULL_TESTS), \
  $(filter-out $(filter-out $(COV_KEEP),$(COV_DROPPED)),$(COV_FULL_TESTS)))

# The first test of each testbench goes first, the whole-block testbenches
# ahead of the units, so that the models build side by side and the largest
# start earliest
cov_group = $(firstword $(subst _, ,$(1)))
COV_FIRST = $(foreach list,TOP_CHAIN_TESTS TOP_PPS_TESTS TOP_STEER_TESTS CTRL_TESTS, \
  $(firstword $(filter $($(list)),$(COV_TESTS)))) \
  $(foreach group,$(sort $(foreach test,$(COV_TESTS),$(call cov_group,$(test)))), \
  $(firstword $(filter $(group)_%,$(COV_TESTS))))
COV_ORDER = $(COV_FIRST) $(filter-out $(COV_FIRST),$(call by_time,$(COV_TESTS)))

COV_SIM = dv/coverage/sim.sh $(COV_BUILD) $$@ $$(1) $$(2) $$(3) $$(4)

# Every test starts from random register state
COV_START = +verilator+rand+reset+2

# Settings of a make that runs test targets in Verilator
COV_ENV = COV_VFLAGS="+incdir+$(COV_RUN)/regs +incdir+$(COV_RUN)/ctrl"
COV_ARGS = --no-print-directory BUILD=$(COV_RUN) COV_BUILD=$(COV_BUILD) 'sim_run=$(COV_SIM)' \
  'sim_random_start=$(COV_START)' TEST_PREFIX=cov-

# Coverage tests under the names that make ci queues beside the other tests
COV_JOBS = $(addprefix cov-,$(COV_TESTS))

.PHONY: coverage coverage-prep coverage-summary coverage-report coverage-select $(COV_OWN_TESTS)

coverage: coverage-prep
	@$(COV_ENV) $(MAKE) $(COV_ARGS) -k $(SUB_JOBS) $(COV_ORDER) || true
	@$(MAKE) --no-print-directory coverage-summary

coverage-prep:
	@rm -rf $(COV_RUN) $(COV_BUILD)/dat $(COV_BUILD)/obj $(COV_BUILD)/models.txt; mkdir -p $(COV_RUN)/test

# One coverage test in a make of its own, which runs on the slot of its caller.
# A pattern rule, because TESTS is complete only after every tests.mk is read.
cov-%:
	@$(COV_ENV) $(MAKE) $(COV_ARGS) $*

coverage-summary:
	@cat dv/xfail.txt dv/coverage/xfail.txt > $(COV_BUILD)/xfail.txt
	@status=0; \
	$(PYTHON) dv/common/summary.py $(COV_RUN)/test $(COV_BUILD)/xfail.txt $(COV_TESTS) || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

coverage-report:
	verilator_coverage --write-info $(COV_BUILD)/coverage.info $(COV_BUILD)/dat/*.dat
	$(PYTHON) dv/coverage/report.py $(COV_BUILD)/coverage.info --dat $(COV_BUILD)/dat/*.dat \
	  --out $(COV_BUILD)/report.rst --require $(RTL_F)

# Writes chosen.mk from the data of a full run (make coverage COV_SET=full)
coverage-select:
	$(PYTHON) dv/coverage/choose.py $(COV_BUILD) --keep dv/coverage/keep.txt \
	  --out dv/coverage/chosen.mk $(COV_FULL_TESTS)

# DIRECTED TESTS

coverage_fft_inverse_abort:
	$(call run_test,$@,$(PYTHON) dv/coverage/fft_cases.py --case inverse_abort --seed 29 --out $(BUILD)/coverage_fft/inverse_abort && $(call sim_run,dv/fft/tb_fft.f,tb_fft,29,+dir=$(BUILD)/coverage_fft/inverse_abort $(call sim_random_start,29,cup_fft)) && $(PYTHON) dv/fft/check.py $(BUILD)/coverage_fft/inverse_abort)
