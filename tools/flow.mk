# Commands of the team's simulator and synthesis tool, included by the Makefile.

SIM_EXE ?= poppy
SYN_EXE ?= gatesyn

# One simulation thread a test, because the tests already fill the job pool.
# Tests of one testbench share its compiled model through the cache.
SIM_THREADS ?= 1
SIM_CACHE ?= $(BUILD)/sim-cache

# $(1) file list, $(2) top, $(3) seed, $(4) plusargs and options
sim_run = $(SIM_EXE) sim -f $(1) --top $(2) --seed $(3) --threads $(SIM_THREADS) --build-threads 1 \
  --cache $(SIM_CACHE) $(4)

# Random two-state start of every register under $(2)
sim_random_start = --two-state=random:$(1) --two-state-module $(2)

# Design check for latches, loops and undriven or multiply driven nets
elab_cmd = $(SYN_EXE) lint --top $(1) --rules chip --no-latches --ours rtl/macros/fakeram7_2048x39.sv --ours rtl/macros/fakeram7_256x32.sv -f $(2)

# Presence of the team's tools, checked before any run
tools-check:
	@command -v $(SIM_EXE) >/dev/null || { echo "missing simulator"; exit 1; }
	@command -v $(SYN_EXE) >/dev/null || { echo "missing synthesis tool"; exit 1; }
