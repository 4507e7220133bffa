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

# Units of the per-unit split: the modules that the top level instantiates
SYN_UNITS ?= $(sort $(shell grep -oE '^\s+cup_[a-z_]+\s+[u\#]' rtl/cup_rx_top.sv | awk '{print $$1}'))

# Units whose worst endpoint the flat build of the top level reports
SYN_REPORT_UNITS ?= $(if $(filter $(TOP),$(SYN_TOP)),$(SYN_UNITS))

# $(1) run name, $(2) kept units or -
synth_cmd = mkdir -p $(SYN_DIR) && $(SYN_EXE) tools/synth.tcl $(SYN_TOP) $(SYN_F) $(SYN_SDC) \
  $(SYN_DIR)/$(1).v $(JOBS) $(2) $(SYN_BUILD_UNCERTAINTY) "$(SYN_REPORT_UNITS)" $(SLOW_LIBS) \
  > $(SYN_DIR)/$(1).log 2>&1 || \
  { tail -30 $(SYN_DIR)/$(1).log; exit 1; }

# Flat build: layout estimate, ideal-clock endpoints before repair, worst paths
synth:
	@$(call synth_cmd,$(SYN_TOP),-)
	@grep -E "FLOW-04[0-9]|^worst slack|^total negative slack" $(SYN_DIR)/$(SYN_TOP).log
	@sed -n '/^=== IDEAL CLOCK ENDPOINTS/,/^=== IDEAL CLOCK WORST ENDPOINTS/p' $(SYN_DIR)/$(SYN_TOP).log | head -40
	@sed -n '/^=== IDEAL CLOCK WORST ENDPOINT BY UNIT/,/^=== IDEAL CLOCK WORST PATH/p' $(SYN_DIR)/$(SYN_TOP).log
	@grep -q '^=== IDEAL CLOCK WORST ENDPOINTS' $(SYN_DIR)/$(SYN_TOP).log || { echo "no ideal-clock report"; exit 1; }
	@! sed -n '/^=== IDEAL CLOCK ENDPOINTS/,/^=== IDEAL CLOCK WORST ENDPOINTS/p' $(SYN_DIR)/$(SYN_TOP).log | \
	  grep -q '^Endpoint' || { echo "negative slack at ideal clocks"; exit 1; }

# Build with the unit boundaries kept, for cells and area by unit
synth-units:
	@$(call synth_cmd,$(SYN_TOP)_units,"$(SYN_UNITS)")
	@sed -n '/^=== CELLS BY MODULE/,$$p' $(SYN_DIR)/$(SYN_TOP)_units.log | head -60
