# LAYOUT AND EQUIVALENCE PER UNIT

PNR_EXE ?= /usr/local/bin/laypnr
EQ_EXE ?= eqcheck
PNR_CORES ?= 3
PNR_EQ_WALL_S ?= 3600
PNR_DIR = $(BUILD)/pnr
# Layout reads the RTL of this commit, never the working tree
PNR_REV ?= HEAD

# Units laid out by `make pnr`, longest first; `make -j2 pnr` runs two at a time
PNR_UNITS ?= chest profile regs eq resamp acq ephem fft switch llr_out derot timebase loops ingest select switch_mode

PNR_SS_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
PNR_MACRO_LIBS = \
  $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib \
  $(ASAP7_LIB_DIR)/fakeram7_256x32.lib

.PHONY: pnr pnr-unit pnr-current

# The commit is fixed once, so every unit of one call reads the same RTL
pnr:
	@rev=$$(git rev-parse --verify $(PNR_REV)^{commit}) && \
	  $(MAKE) --no-print-directory -k PNR_REV=$$rev $(addprefix pnr-unit-,$(PNR_UNITS)); \
	  $(PYTHON) syn/check_layout.py --summary $(addprefix $(PNR_DIR)/,$(PNR_UNITS))

pnr-unit-%:
	@$(MAKE) --no-print-directory pnr-unit UNIT=$*

# One unit, cup_$(UNIT), from synthesis to the layout check. Synthesis and the
# reference both read one snapshot of the RTL, because other work commits to
# the tree while a layout runs and a netlist and reference of two different
# states of the RTL can never be proved equal. The stock flow runs with its
# own make flags, because it makes some files as side effects of other
# targets and fails under -k or -j.
PNR_UNIT_DIR = $(abspath $(PNR_DIR)/$(UNIT))
PNR_LIB_ARGS = $(addprefix --lib ,$(PNR_SS_LIBS) $(PNR_MACRO_LIBS))

pnr-unit:
	@test -n "$(UNIT)" || { echo "UNIT is not set"; exit 1; }
	@rm -rf $(PNR_UNIT_DIR); mkdir -p $(PNR_UNIT_DIR)/flow $(PNR_UNIT_DIR)/eq/in $(PNR_UNIT_DIR)/src
	@date +%s > $(PNR_UNIT_DIR)/start_time
	@git rev-parse --verify $(PNR_REV)^{commit} > $(PNR_UNIT_DIR)/rtl_commit
	@git archive $$(cat $(PNR_UNIT_DIR)/rtl_commit) rtl | tar -x -C $(PNR_UNIT_DIR)/src
	cd $(PNR_UNIT_DIR)/src && $(SYN_EXE) --top cup_$(UNIT) $(PNR_LIB_ARGS) \
	  --threads $(PNR_CORES) --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
	  --dont-use 'SDF*' --dont-use 'ICG*' --same-polarity \
	  --sdc $(CURDIR)/syn/cup_unit.sdc --stages $(PNR_UNIT_DIR)/eq/in/stages \
	  -o $(PNR_UNIT_DIR)/cup_$(UNIT).v -f $(RTL_F) \
	  > $(PNR_UNIT_DIR)/synth.log 2>&1 || { tail -20 $(PNR_UNIT_DIR)/synth.log; exit 1; }
	cd $(PNR_UNIT_DIR)/src && $(SYN_EXE) ref --top cup_$(UNIT) $(PNR_LIB_ARGS) \
	  -o $(PNR_UNIT_DIR)/eq/in/ref.v --findings $(PNR_UNIT_DIR)/eq/in/ref.found -f $(RTL_F) \
	  > $(PNR_UNIT_DIR)/eq/ref.log 2>&1 || { tail -20 $(PNR_UNIT_DIR)/eq/ref.log; exit 1; }
	cd $(PNR_UNIT_DIR)/flow && MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(UNIT) \
	  PNR_NETLIST=$(PNR_UNIT_DIR)/cup_$(UNIT).v PNR_SYN_DIR=$(CURDIR)/syn \
	  WORK_HOME=$(PNR_UNIT_DIR)/flow OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	  > ../flow.log 2>&1 || { tail -20 ../flow.log; exit 1; }
	@date +%s > $(PNR_UNIT_DIR)/layout_time
	cp $(PNR_UNIT_DIR)/flow/results/asap7/$(UNIT)/base/6_final.v $(PNR_UNIT_DIR)/eq/in/net.v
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
	  echo "report_json: eq_report.json"; } > $(PNR_UNIT_DIR)/eq/job.yaml
	@cd $(PNR_UNIT_DIR)/eq && { $(EQ_EXE) --config job.yaml > eq.log 2>&1; echo $$? > eq.rc; }; \
	  grep -h "Verdict" eq.log | tail -1
	@date +%s > $(PNR_UNIT_DIR)/end_time
	$(PYTHON) syn/check_layout.py $(PNR_DIR)/$(UNIT)

# $(1) unit, $(2) folder, $(3) commit: the unit's reference of that commit's
# RTL, written to $(2)/ref.v from a snapshot in $(2)/src
pnr_write_ref = { rm -rf $(2); mkdir -p $(2)/src; git archive $(3) rtl | tar -x -C $(2)/src; \
  ( cd $(2)/src && $(SYN_EXE) ref --top cup_$(1) $(PNR_LIB_ARGS) -o ../ref.v -f $(RTL_F) > ../ref.log 2>&1 ); }
# $(1), $(2) references: equal but for the line that names the generator
pnr_same_ref = cmp -s <(grep -v generated-by $(1)) <(grep -v generated-by $(2))

# Whether each routed unit still holds for the RTL of PNR_REV: the reference of
# that RTL has to match, line for line, the one that the unit was proved against
pnr-current:
	@status=0; for unit in $(PNR_UNITS); do \
	  dir=$(abspath $(PNR_DIR))/$$unit; \
	  if [ ! -f $$dir/eq/in/ref.v ] || [ ! -f $$dir/rtl_commit ]; then echo "$$unit: no layout run"; status=1; continue; fi; \
	  if ! $(call pnr_write_ref,$$unit,$$dir/head,$(PNR_REV)); then \
	    echo "$$unit: no reference of $(PNR_REV)"; status=1; \
	  elif $(call pnr_same_ref,$$dir/eq/in/ref.v,$$dir/head/ref.v); then \
	    echo "$$unit: current, run on $$(cut -c1-7 $$dir/rtl_commit)"; rm -rf $$dir/head; \
	  else \
	    echo "$$unit: RTL changed since $$(cut -c1-7 $$dir/rtl_commit)"; status=1; \
	  fi; \
	done; exit $$status

# Whether the RTL of PNR_REV still gives each unit the reference of an earlier
# commit, PNR_BASE, at which the unit was laid out and proved: an unchanged
# reference carries that layout and its proof over to PNR_REV
PNR_BASE ?=
REF_DIR = $(BUILD)/refcmp

.PHONY: pnr-same
pnr-same:
	@test -n "$(PNR_BASE)" || { echo "PNR_BASE is not set"; exit 1; }
	@status=0; for unit in $(PNR_UNITS); do \
	  dir=$(abspath $(REF_DIR))/$$unit; \
	  if ! $(call pnr_write_ref,$$unit,$$dir/base,$(PNR_BASE)); then \
	    echo "$$unit: no reference of $(PNR_BASE)"; status=1; \
	  elif ! $(call pnr_write_ref,$$unit,$$dir/head,$(PNR_REV)); then \
	    echo "$$unit: no reference of $(PNR_REV)"; status=1; \
	  elif $(call pnr_same_ref,$$dir/base/ref.v,$$dir/head/ref.v); then \
	    echo "$$unit: same reference at $(PNR_BASE) and $(PNR_REV)"; \
	  else \
	    echo "$$unit: reference differs between $(PNR_BASE) and $(PNR_REV)"; status=1; \
	  fi; \
	done; exit $$status

# GATE-LEVEL NETLIST
# The unit boundaries are kept so that the chain testbench finds its probes at
# the unit ports. The netlist is built from the RTL of PNR_REV, and the commit
# file changes only with the commit, so an unchanged commit keeps the netlist.
GATE_DIR = $(BUILD)/gate
GATE_SRC = $(GATE_DIR)/src
GATE_REV = $(shell git rev-parse --verify $(PNR_REV)^{commit})
GATE_KEEP_UNITS = rx_chain regs switch select timebase ingest ephem derot resamp fft chest acq loops eq llr_out

.PHONY: gate-force
$(GATE_DIR)/rtl_commit: gate-force
	@mkdir -p $(GATE_DIR)
	@test -n "$(GATE_REV)" || { echo "no commit $(PNR_REV)"; exit 1; }
	@echo $(GATE_REV) | cmp -s - $@ || echo $(GATE_REV) > $@

$(GATE_DIR)/$(TOP)_netlist.v: $(GATE_DIR)/rtl_commit
	@rm -rf $(GATE_SRC); mkdir -p $(GATE_SRC)
	@git archive $$(cat $<) rtl | tar -x -C $(GATE_SRC)
	cd $(GATE_SRC) && $(SYN_EXE) --top $(TOP) $(PNR_LIB_ARGS) \
	  --threads $(PNR_CORES) --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
	  --dont-use 'SDF*' --dont-use 'ICG*' --same-polarity \
	  $(addprefix --keep cup_,$(GATE_KEEP_UNITS)) --keep-ports \
	  --sdc $(CURDIR)/syn/$(TOP).sdc -o $(abspath $(GATE_DIR))/$(TOP).v -f $(RTL_F) \
	  > $(abspath $(GATE_DIR))/synth.log 2>&1 || { tail -20 $(GATE_DIR)/synth.log; exit 1; }
	sed 's/^module $(TOP)(/module $(TOP)_netlist(/' $(GATE_DIR)/$(TOP).v > $@

# $(1) files, $(2) top, $(3) seed, $(4) plusargs; cells run from X with their timing off
gate_sim_run = $(SIM_EXE) sim --top $(2) --seed $(3) -nospecify $(1) $(4)
