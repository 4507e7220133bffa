# LINE AND BRANCH COVERAGE
# Runs the unit tests and a subset of the top-level tests in Verilator, with
# the same generators, seeds, plusargs and checkers as make test, by replacing
# the simulator macros for one sub-make. Nothing here is added to TESTS.
COV_BUILD := $(BUILD)/coverage
COV_RUN := $(COV_BUILD)/run

# Top-level tests: every modulation, a mode change, a long sink stall and both resets
COV_TOP_TESTS := top_models top_bypass_qpsk top_bypass_16qam top_bypass_64qam top_bypass_256qam \
  top_mod_change top_sink_long top_reset_dp top_reset_block
COV_UNIT_TESTS = $(filter-out model_% formal_% top_%,$(TESTS))
COV_TESTS = $(COV_TOP_TESTS) $(COV_UNIT_TESTS)

COV_SIM = dv/coverage/sim.sh $(COV_BUILD) $$@ $$(1) $$(2) $$(3) $$(4)

# Tests start from random state, except where a RAM enable is not gated by
# reset (the LLR FIFO, and the channel estimator behind the top's registered
# datapath reset). There a random start can enable the RAM at an address out of
# range on the first clock edge, which the RAM wrapper's assertion refuses.
COV_ZERO_START := cup_rx_top cup_llr_out
COV_START = $$(if $$(filter $(COV_ZERO_START),$$(2)),+verilator+rand+reset+0,+verilator+rand+reset+2)

.PHONY: coverage coverage-report

coverage:
	@rm -rf $(COV_RUN) $(COV_BUILD)/dat $(COV_BUILD)/obj; mkdir -p $(COV_RUN)/test
	@COV_VFLAGS=+incdir+$(COV_RUN)/regs $(MAKE) --no-print-directory -k -j $(JOBS) \
	  BUILD=$(COV_RUN) 'sim_run=$(COV_SIM)' 'sim_random_start=$(COV_START)' \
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
