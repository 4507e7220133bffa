# Cupola-OFDMRX build and test entry points.

SHELL := /bin/bash
PYTHON ?= python3
BUILD ?= build
TOP := cup_rx_top
RTL_F := rtl/cup_rx_top.f
SIM_F := rtl/sim.f
JOBS ?= $(shell nproc)

include tools/flow.mk
include tools/synth.mk
include tools/pnr.mk

TESTS :=
LONG_TESTS :=
include $(sort $(wildcard dv/*/tests.mk))

# A sub-make joins the pool of the make that called it, and takes -j only
# when it is the first make
SUB_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(JOBS))

# Tests in order of their CPU time in the last measured run, longest first
TEST_TIMES := dv/common/test_times.txt
by_time = $(shell $(PYTHON) dv/common/order.py $(TEST_TIMES) $(1))

# $(1) test name, $(2) command; the log, an .ok or .fail marker and the wall,
# user and system seconds of the run go to build/test
define run_test
	@mkdir -p $(BUILD)/test/$(1); rm -f $(BUILD)/test/$(1).ok $(BUILD)/test/$(1).fail
	@TIMEFORMAT='%R %U %S'; \
	if { time { ( cd $(CURDIR) && $(2) ) > $(BUILD)/test/$(1).log 2>&1; }; } 2> $(BUILD)/test/$(1).time; then \
	  touch $(BUILD)/test/$(1).ok; echo "PASS $(1)"; \
	else \
	  touch $(BUILD)/test/$(1).fail; echo "FAIL $(1) (log: $(BUILD)/test/$(1).log)"; \
	fi
endef

.PHONY: ci test-times mutants synth tools-check all lint test test-long elab format clean $(TESTS) $(LONG_TESTS)

all: lint test elab

# LINT
lint:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt -f $(SIM_F)
	slang --top $(TOP) -f $(SIM_F) -Wextra --error-limit 50

# TESTS
test:
	@rm -rf $(BUILD)/test; mkdir -p $(BUILD)/test
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) $(call by_time,$(TESTS))
	@$(PYTHON) dv/common/summary.py $(BUILD)/test dv/xfail.txt $(TESTS)

# The order of later runs, from the CPU seconds of the last make test
test-times:
	cut -d' ' -f1,2 $(BUILD)/test/times.txt > $(TEST_TIMES)

test-long:
	@mkdir -p $(BUILD)/test
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) $(call by_time,$(LONG_TESTS))
	@$(PYTHON) dv/common/summary.py $(BUILD)/test dv/xfail.txt $(LONG_TESTS)

# ELABORATION CHECK
elab:
	$(call elab_cmd,$(TOP),$(RTL_F))

format:
	verible-verilog-format --inplace $$(find rtl dv -name '*.sv')

clean:
	rm -rf $(BUILD)

# MUTANTS
# Units whose share of the mutant table runs in every CI pass
MUTANT_UNITS ?= timebase ingest ephem derot resamp fft regs switch chest eq llr_out acq loops profile

# The runner takes its jobs from the calling make's pool when there is one
mutants:
	+$(PYTHON) dv/mutants/run.py --units "$(MUTANT_UNITS)" --jobs $(JOBS) --work $(BUILD)/mutants

# CONTINUOUS INTEGRATION
# The six checks share one job pool, so coverage, formal and mutants run
# beside the tests. The longest streams are named first.
CI_TARGETS := mutants coverage test formal lint elab

ci:
	@$(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=recurse $(CI_TARGETS)
