# GATE-LEVEL TESTS
# The synthesized netlist of the whole block runs one chain test and a reset,
# both from unknown state. They are not part of TESTS, so CI does not run them.
GATE_TESTS := gate_reset gate_top_bypass_qpsk
GATE_CHAIN_CASE := top_bypass_qpsk
GATE_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/*_RVT_*.v) $(GATE_CELL_DIR)/empty.v
GATE_NETLIST = $(GATE_DIR)/$(TOP)_netlist.v
GATE_MACROS = $(GATE_SRC)/rtl/macros/fakeram7_2048x39.sv $(GATE_SRC)/rtl/macros/fakeram7_256x32.sv
GATE_FILES = $(GATE_SRC)/rtl/pkg/cup_pkg.sv $(GATE_CELLS) $(GATE_MACROS) $(GATE_NETLIST)
GATE_TB_TOP = dv/gate/tb_gate_loop_probe.sv dv/gate/tb_gate_chain_probe.sv dv/gate/tb_gate_top.sv \
  dv/top/tb_top_if.sv dv/top/tb_top_pkg.sv dv/top/tb_top_host.sv dv/top/tb_top.sv

.PHONY: gate gate-netlist $(GATE_TESTS)

gate: $(GATE_NETLIST)
	@rm -f $(addprefix $(BUILD)/test/,$(addsuffix .ok,$(GATE_TESTS)) $(addsuffix .fail,$(GATE_TESTS)))
	@$(MAKE) --no-print-directory -k $(GATE_TESTS)
	@$(PYTHON) dv/common/summary.py $(BUILD)/test dv/xfail.txt $(GATE_TESTS)

gate-netlist: $(GATE_NETLIST)

gate_reset:
	$(call run_test,$@,$(call gate_sim_run,$(GATE_FILES) dv/gate/tb_gate_loop_probe.sv dv/gate/tb_gate_chain_probe.sv dv/gate/tb_gate_top.sv dv/gate/tb_gate_reset.sv,tb_gate_reset,1,))

gate_top_bypass_qpsk:
	$(call run_test,$@,$(PYTHON) dv/model/gen_tx.py dv/tests/cases/$(GATE_CHAIN_CASE).cfg $(GATE_DIR)/$(GATE_CHAIN_CASE) && \
	  $(call gate_sim_run,$(GATE_FILES) $(GATE_TB_TOP),tb_top,1,+dir=$(GATE_DIR)/$(GATE_CHAIN_CASE)) && \
	  $(PYTHON) dv/model/check_top.py $(GATE_DIR)/$(GATE_CHAIN_CASE) --interp farrow)
