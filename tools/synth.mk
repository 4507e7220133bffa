# Full-size synthesis at the ASAP7 slow corner, included by the Makefile.

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib \
  $(ASAP7_LIB_DIR)/fakeram7_256x32.lib

SYN_DIR = $(BUILD)/synth
SYN_TOP ?= $(TOP)
SYN_F ?= $(RTL_F)
SYN_SDC ?= syn/$(SYN_TOP).sdc

# Setup uncertainty in ps that the build aims at, or "-" for the constraints'
# own figure. The reports always time against the constraints as written.
# Built at the constraints' 50 ps, area recovery slows every path until the
# layout estimate just meets, and the ideal-clock report, which leaves high
# fan-out nets unbuffered, then misses by up to about 200 ps. A 300 ps build
# keeps that report clean. The routed units meet at 50 ps at both corners.
SYN_BUILD_UNCERTAINTY ?= 300

# Instances of the per-unit split as module:instance, read from one RTL file.
# The bracket goes through a variable, because make counts it in $(shell).
syn_open := (
syn_instances = $(shell awk '/^ +cup_[a-z_]+ +(\#|u_)/ {module = $$1} \
  module != "" && match($$0, /u_[a-z_]+ *[$(syn_open)]/) {match($$0, /u_[a-z_]+/); \
  print module ":" substr($$0, RSTART, RLENGTH); module = ""}' $(1))
SYN_TOP_INSTANCES := $(call syn_instances,rtl/cup_rx_top.sv)
SYN_CHAIN_INSTANCES := $(call syn_instances,rtl/cup_rx_chain.sv)
SYN_CHAIN_MODULE = cup_rx_chain
SYN_CHAIN_BLOCK = g_chain

# Chains of the build: the file list's own parameter, else the RTL default
SYN_CHAINS ?= $(firstword $(shell sed -n 's/^-GRX_CHAINS=//p' $(SYN_F)) \
  $(shell sed -nE 's/^ *parameter int unsigned RX_CHAINS *= *([0-9]+).*/\1/p' rtl/cup_rx_top.sv))

# Units of the per-unit split: the modules of the top level and of each chain
SYN_UNITS ?= $(sort $(foreach pair,$(SYN_TOP_INSTANCES) $(SYN_CHAIN_INSTANCES),$(firstword $(subst :, ,$(pair)))))

# Instances whose worst endpoint the flat build of the top level reports: every
# unit of the top level, and every unit of each chain
syn_chain_path = $(SYN_CHAIN_BLOCK)[$(1)].$(lastword $(subst :, ,$(filter $(SYN_CHAIN_MODULE):%,$(SYN_TOP_INSTANCES))))
SYN_REPORT_INSTANCES ?= $(if $(filter $(TOP),$(SYN_TOP)), \
  $(foreach pair,$(filter-out $(SYN_CHAIN_MODULE):%,$(SYN_TOP_INSTANCES)),$(lastword $(subst :, ,$(pair)))) \
  $(foreach chain,$(shell seq 0 $$(($(SYN_CHAINS) - 1))), \
    $(foreach pair,$(SYN_CHAIN_INSTANCES),$(call syn_chain_path,$(chain)).$(lastword $(subst :, ,$(pair))))))

# $(1) run name, $(2) kept units or -
synth_cmd = mkdir -p $(SYN_DIR) && $(SYN_EXE) tools/synth.tcl $(SYN_TOP) $(SYN_F) $(SYN_SDC) \
  $(SYN_DIR)/$(1).v $(JOBS) $(2) $(SYN_BUILD_UNCERTAINTY) "$(strip $(SYN_REPORT_INSTANCES))" $(SLOW_LIBS) \
  > $(SYN_DIR)/$(1).log 2>&1 || \
  { tail -30 $(SYN_DIR)/$(1).log; exit 1; }

# Flat build: layout estimate, ideal-clock endpoints before repair, worst paths
synth:
	@$(call synth_cmd,$(SYN_TOP),-)
	@grep -E "FLOW-04[0-9]|^worst slack|^total negative slack" $(SYN_DIR)/$(SYN_TOP).log
	@sed -n '/^=== IDEAL CLOCK ENDPOINTS/,/^=== IDEAL CLOCK WORST ENDPOINTS/p' $(SYN_DIR)/$(SYN_TOP).log | head -40
	@sed -n '/^=== IDEAL CLOCK WORST ENDPOINT BY UNIT/,/^=== IDEAL CLOCK WORST PATH/p' $(SYN_DIR)/$(SYN_TOP).log
	@grep -q '^=== IDEAL CLOCK WORST ENDPOINTS' $(SYN_DIR)/$(SYN_TOP).log || { echo "no ideal-clock report"; exit 1; }
	@sed -n '/^=== IDEAL CLOCK WORST ENDPOINT BY UNIT/,/^=== IDEAL CLOCK WORST PATH/p' $(SYN_DIR)/$(SYN_TOP).log | \
	  awk '/^Unit / {units++; open = 1; next} open && /^Endpoint / {found++; open = 0} \
	  END {exit !(units == $(words $(SYN_REPORT_INSTANCES)) && found == units)}' || \
	  { echo "a unit without its worst endpoint"; exit 1; }
	@! sed -n '/^=== IDEAL CLOCK ENDPOINTS/,/^=== IDEAL CLOCK WORST ENDPOINTS/p' $(SYN_DIR)/$(SYN_TOP).log | \
	  grep -q '^Endpoint' || { echo "negative slack at ideal clocks"; exit 1; }

# Build with the unit boundaries kept, for cells, registers and SRAM by unit and
# chain. The rows have to add up to the totals of the whole build.
synth-units:
	@$(call synth_cmd,$(SYN_TOP)_units,"$(SYN_UNITS)")
	@sed -n '/^=== CELLS BY UNIT/,$$p' $(SYN_DIR)/$(SYN_TOP)_units.log
	@awk '/^=== RESULTS/ {results = 1} results && $$1 == "cells" {cells = $$2} \
	  results && $$1 == "registers" {registers = $$2} /^=== CELLS BY UNIT/ {table = 1} \
	  table && $$1 == "total" {total = 1; ok = ($$2 == cells && $$3 == registers)} \
	  END {exit !(total && ok && cells > 0)}' $(SYN_DIR)/$(SYN_TOP)_units.log || \
	  { echo "unit rows do not add up to the build"; exit 1; }
