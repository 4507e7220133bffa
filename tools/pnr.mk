# LAYOUT AND EQUIVALENCE PER UNIT

PNR_EXE ?= /usr/local/bin/laypnr
EQ_EXE ?= eqcheck
PNR_CORES ?= 3
PNR_EQ_WALL_S ?= 3600
PNR_DIR = $(BUILD)/pnr

# Units laid out by `make pnr`, smallest first; one layout runs at a time
PNR_UNITS ?= ingest llr_out timebase loops switch derot ephem resamp eq acq profile regs fft chest

PNR_SS_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
PNR_MACRO_LIBS = \
  $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib \
  $(ASAP7_LIB_DIR)/fakeram7_256x32.lib

.PHONY: pnr pnr-unit

pnr:
	@$(foreach unit,$(PNR_UNITS),$(MAKE) --no-print-directory pnr-unit UNIT=$(unit) || status=1;) \
	$(PYTHON) syn/check_layout.py --summary $(addprefix $(PNR_DIR)/,$(PNR_UNITS)); \
	exit $${status:-0}

# One unit, cup_$(UNIT), from synthesis to the layout check
pnr-unit:
	@test -n "$(UNIT)" || { echo "UNIT is not set"; exit 1; }
	@rm -rf $(PNR_DIR)/$(UNIT); mkdir -p $(PNR_DIR)/$(UNIT)/flow $(PNR_DIR)/$(UNIT)/eq/in
	@date +%s > $(PNR_DIR)/$(UNIT)/start_time
	$(SYN_EXE) --top cup_$(UNIT) $(addprefix --lib ,$(PNR_SS_LIBS) $(PNR_MACRO_LIBS)) \
	  --threads $(PNR_CORES) --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
	  --dont-use 'SDF*' --dont-use 'ICG*' --same-polarity \
	  --sdc syn/cup_unit.sdc --stages $(PNR_DIR)/$(UNIT)/eq/in/stages \
	  -o $(PNR_DIR)/$(UNIT)/cup_$(UNIT).v -f $(RTL_F) \
	  > $(PNR_DIR)/$(UNIT)/synth.log 2>&1 || { tail -20 $(PNR_DIR)/$(UNIT)/synth.log; exit 1; }
	cd $(PNR_DIR)/$(UNIT)/flow && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(UNIT) \
	  PNR_NETLIST=$(abspath $(PNR_DIR)/$(UNIT)/cup_$(UNIT).v) PNR_SYN_DIR=$(CURDIR)/syn \
	  WORK_HOME=$(abspath $(PNR_DIR)/$(UNIT)/flow) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	  > ../flow.log 2>&1 || { tail -20 ../flow.log; exit 1; }
	@date +%s > $(PNR_DIR)/$(UNIT)/layout_time
	$(SYN_EXE) ref --top cup_$(UNIT) $(addprefix --lib ,$(PNR_SS_LIBS) $(PNR_MACRO_LIBS)) \
	  -o $(PNR_DIR)/$(UNIT)/eq/in/ref.v --findings $(PNR_DIR)/$(UNIT)/eq/in/ref.found -f $(RTL_F) \
	  > $(PNR_DIR)/$(UNIT)/eq/ref.log 2>&1 || { tail -20 $(PNR_DIR)/$(UNIT)/eq/ref.log; exit 1; }
	cp $(PNR_DIR)/$(UNIT)/flow/results/asap7/$(UNIT)/base/6_final.v $(PNR_DIR)/$(UNIT)/eq/in/net.v
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: cup_$(UNIT)"; \
	  echo "verilog_design2_top: cup_$(UNIT)"; \
	  echo "liberty_files: [$$(printf "'%s', " $(PNR_SS_LIBS) $(PNR_MACRO_LIBS) | sed 's/, $$//')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: [i_clk]"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(PNR_EQ_WALL_S)"; \
	  echo "report_json: eq_report.json"; } > $(PNR_DIR)/$(UNIT)/eq/job.yaml
	@cd $(PNR_DIR)/$(UNIT)/eq && { $(EQ_EXE) --config job.yaml > eq.log 2>&1; echo $$? > eq.rc; }; \
	  grep -h "Verdict" eq.log | tail -1
	@date +%s > $(PNR_DIR)/$(UNIT)/end_time
	$(PYTHON) syn/check_layout.py $(PNR_DIR)/$(UNIT)

# GATE-LEVEL NETLIST
# The unit boundaries are kept so that the chain testbench finds its probes at the unit ports
GATE_DIR = $(BUILD)/gate
GATE_KEEP_UNITS = regs switch timebase ingest ephem derot resamp fft chest acq loops eq llr_out

$(GATE_DIR)/$(TOP)_netlist.v: $(shell cat $(RTL_F) $(wildcard rtl/*/*.f) 2>/dev/null | grep -v '^-f')
	@mkdir -p $(GATE_DIR)
	$(SYN_EXE) --top $(TOP) $(addprefix --lib ,$(PNR_SS_LIBS) $(PNR_MACRO_LIBS)) \
	  --threads $(PNR_CORES) --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
	  --dont-use 'SDF*' --dont-use 'ICG*' --same-polarity \
	  $(addprefix --keep cup_,$(GATE_KEEP_UNITS)) --keep-ports \
	  --sdc syn/$(TOP).sdc -o $(GATE_DIR)/$(TOP).v -f $(RTL_F) \
	  > $(GATE_DIR)/synth.log 2>&1 || { tail -20 $(GATE_DIR)/synth.log; exit 1; }
	sed 's/^module $(TOP)(/module $(TOP)_netlist(/' $(GATE_DIR)/$(TOP).v > $@

# $(1) files, $(2) top, $(3) seed, $(4) plusargs; cells run from X with their timing off
gate_sim_run = $(SIM_EXE) sim --top $(2) --seed $(3) -nospecify $(1) $(4)
