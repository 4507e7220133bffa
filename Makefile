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

# $(1) test name, $(2) command; the log and an .ok or .fail marker go to build/test
define run_test
	@mkdir -p $(BUILD)/test/$(1); rm -f $(BUILD)/test/$(1).ok $(BUILD)/test/$(1).fail
	@if ( cd $(CURDIR) && $(2) ) > $(BUILD)/test/$(1).log 2>&1; then \
	  touch $(BUILD)/test/$(1).ok; echo "PASS $(1)"; \
	else \
	  touch $(BUILD)/test/$(1).fail; echo "FAIL $(1) (log: $(BUILD)/test/$(1).log)"; \
	fi
endef

.PHONY: mutants synth tools-check all lint test test-long elab format clean $(TESTS) $(LONG_TESTS)

all: lint test elab

# LINT
lint:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt -f $(SIM_F)
	slang --top $(TOP) -f $(SIM_F) -Wextra --error-limit 50

# TESTS
test:
	@rm -rf $(BUILD)/test; mkdir -p $(BUILD)/test
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(TESTS)
	@$(PYTHON) dv/common/summary.py $(BUILD)/test dv/xfail.txt $(TESTS)

test-long:
	@mkdir -p $(BUILD)/test
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(LONG_TESTS)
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

mutants:
	$(PYTHON) dv/mutants/run.py --units "$(MUTANT_UNITS)" --jobs $(JOBS)
