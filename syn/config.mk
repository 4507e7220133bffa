# DESIGN
# The make call names UNIT, its netlist PNR_NETLIST and this folder PNR_SYN_DIR
export PLATFORM = asap7
export DESIGN_NAME = cup_$(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SYN_DIR)/cup_unit.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SRAM MACROS
export ADDITIONAL_LEFS = \
  $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
# The register file carries a window for each chain, close to 8,000 ports, and
# a die sized by utilization has too few pin positions on its edge. Its die is
# therefore given outright, about a tenth above what its pins need.
ifeq ($(UNIT),regs)
export DIE_AREA = 0 0 210 210
export CORE_AREA = 2 2 208 208
else
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif
export PLACE_DENSITY ?= 0.60

# Hold is repaired on estimated wires, and the fast corner lost up to 9 ps
# against the extracted layout, so repair aims 25 ps above zero
export HOLD_SLACK_MARGIN ?= 25

# Reset paths join timing once placement has buffered the reset nets
export POST_FLOORPLAN_TCL = $(PNR_SYN_DIR)/time_resets.tcl

# Slack per corner for the layout check
export POST_FINAL_REPORT_TCL = $(PNR_SYN_DIR)/report_corners.tcl
