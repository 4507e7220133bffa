# Formal proofs (not part of TESTS) and simulation runs of the same properties.

FORMAL_DIR := $(BUILD)/formal
# Longest proofs first
FORMAL_JOBS := regs_evq switch llr_out select fifo ingest regs_frame
FORMAL_RTL := rtl/pkg/cup_pkg.sv rtl/common/cup_fifo.sv rtl/ingest/cup_ingest.sv \
  rtl/switch/cup_switch_due.sv rtl/switch/cup_switch_arm.sv rtl/switch/cup_switch_lane.sv \
  rtl/switch/cup_switch_mode.sv rtl/switch/cup_switch.sv rtl/regs/cup_reg_pkg.sv rtl/regs/cup_regs_frame.sv rtl/regs/cup_regs_evq.sv \
  rtl/llr_out/cup_llr_out_pkg.sv rtl/llr_out/cup_llr_out_pack.sv rtl/llr_out/cup_llr_out.sv \
  rtl/common/cup_ram_sp.sv rtl/macros/fakeram7_2048x39.sv rtl/select/cup_select.sv

.PHONY: formal formal-src formal-tasks $(addprefix formal-,$(FORMAL_JOBS))

# The proof reader takes no implication or sequence, so the units' own
# assertion sections are cut from a build copy of each file. The wrappers
# carry the properties instead. Reduced package copies give the LLR output
# 6 words of capacity and 3 or 4 bins a symbol, the switch table a minimum
# lead of 40 samples and two entries a chain, the event FIFO 3 event codes
# and 4 entries, and the selector frames of 4 symbols.
formal-src:
	@rm -rf $(FORMAL_DIR); mkdir -p $(FORMAL_DIR)/src
	@for f in $(FORMAL_RTL); do \
	  sed '/\/\/ ASSERTIONS/,/^endmodule/{/^endmodule/!d}' $$f > $(FORMAL_DIR)/src/$$(basename $$f); \
	done
	@cp dv/formal/fv_*.sv $(FORMAL_DIR)/src/
	@mkdir -p $(FORMAL_DIR)/src/reduced
	@sed -e 's/CAP_WORDS = MAX_SYM_BEATS;/CAP_WORDS = 6;/' \
	  -e 's/DATA_BINS_SHORT = 2933;/DATA_BINS_SHORT = 3;/' \
	  -e "s/BEATS_W'(MAX_DATA_BINS)/BEATS_W'(4)/" \
	  $(FORMAL_DIR)/src/cup_llr_out_pkg.sv > $(FORMAL_DIR)/src/reduced/cup_llr_out_pkg.sv
	@test $$(diff $(FORMAL_DIR)/src/cup_llr_out_pkg.sv $(FORMAL_DIR)/src/reduced/cup_llr_out_pkg.sv | grep -c '^>') -eq 3 \
	  || { echo "FAIL formal llr_out: size constants not found in the LLR output package"; exit 1; }
	@mkdir -p $(FORMAL_DIR)/src/lead
	@sed -e 's/MIN_LEAD = 65536;/MIN_LEAD = 40;/' \
	  -e 's/SW_ENTRIES_PER_CHAIN = 4;/SW_ENTRIES_PER_CHAIN = 2;/' \
	  $(FORMAL_DIR)/src/cup_pkg.sv > $(FORMAL_DIR)/src/lead/cup_pkg.sv
	@test $$(diff $(FORMAL_DIR)/src/cup_pkg.sv $(FORMAL_DIR)/src/lead/cup_pkg.sv | grep -c '^>') -eq 2 \
	  || { echo "FAIL formal switch: MIN_LEAD or SW_ENTRIES_PER_CHAIN not found in the package"; exit 1; }
	@mkdir -p $(FORMAL_DIR)/src/small
	@sed 's/EV_CODES = 20;/EV_CODES = 3;/' $(FORMAL_DIR)/src/cup_pkg.sv > $(FORMAL_DIR)/src/small/cup_pkg.sv
	@sed 's/EVQ_DEPTH = 32;/EVQ_DEPTH = 4;/' $(FORMAL_DIR)/src/cup_reg_pkg.sv > $(FORMAL_DIR)/src/small/cup_reg_pkg.sv
	@test $$(cat $(FORMAL_DIR)/src/cup_pkg.sv $(FORMAL_DIR)/src/cup_reg_pkg.sv | \
	  diff - <(cat $(FORMAL_DIR)/src/small/cup_pkg.sv $(FORMAL_DIR)/src/small/cup_reg_pkg.sv) | grep -c '^>') -eq 2 \
	  || { echo "FAIL formal regs_evq: EV_CODES or EVQ_DEPTH not found in the packages"; exit 1; }
	@mkdir -p $(FORMAL_DIR)/src/select
	@sed 's/SYMS_PER_FRAME = 128;/SYMS_PER_FRAME = 4;/' $(FORMAL_DIR)/src/cup_pkg.sv > $(FORMAL_DIR)/src/select/cup_pkg.sv
	@test $$(diff $(FORMAL_DIR)/src/cup_pkg.sv $(FORMAL_DIR)/src/select/cup_pkg.sv | grep -c '^>') -eq 1 \
	  || { echo "FAIL formal select: SYMS_PER_FRAME not found in the package"; exit 1; }
	@cp dv/formal/*.sby $(FORMAL_DIR)/

$(addprefix formal-,$(FORMAL_JOBS)): formal-%:
	@if ( cd $(FORMAL_DIR) && sby -f $*.sby ) > $(FORMAL_DIR)/$*.log 2>&1; then \
	  echo "PASS formal $*"; \
	else \
	  echo "FAIL formal $* (log: $(FORMAL_DIR)/$*.log)"; exit 1; \
	fi

# Each task of a proof file runs as a job of its own. Run by one sby call,
# the tasks of a file all started at once, and a task that waited for a job
# slot spent its wall-clock limit waiting.
formal-tasks:
	@mkdir -p $(FORMAL_DIR)
	@cd dv/formal && for job in $(FORMAL_JOBS); do \
	  tasks=$$(sby --dumpdefaults $$job.sby) || exit 1; \
	  if [ -z "$$tasks" ]; then echo "formal-task-$$job"; fi; \
	  for task in $$tasks; do echo "formal-task-$$job.$$task"; done; \
	done > $(CURDIR)/$(FORMAL_DIR)/tasks.txt
	@test -s $(FORMAL_DIR)/tasks.txt || { echo "FAIL formal: no proof task found"; exit 1; }

# formal-task-FILE.TASK, or formal-task-FILE for a file without tasks
formal-task-%:
	@job=$(word 1,$(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); name=$${job}$${task:+_$$task}; \
	if ( cd $(FORMAL_DIR) && sby -f $$job.sby $$task ) > $(FORMAL_DIR)/$$name.log 2>&1; then \
	  echo "PASS formal $$name"; \
	else \
	  echo "FAIL formal $$name (log: $(FORMAL_DIR)/$$name.log)"; exit 1; \
	fi

formal:
	@$(MAKE) --no-print-directory formal-src
	@$(MAKE) --no-print-directory formal-tasks
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) $$(cat $(FORMAL_DIR)/tasks.txt)

# SIMULATION TWINS
FORMAL_SIM = $(call sim_run,dv/formal/tb_fv_$(1).f,tb_fv_$(1),$(2),$(call sim_random_start,$(2),$(3)))

TESTS += formal_sim_fifo formal_sim_ingest formal_sim_switch formal_sim_regs_frame \
  formal_sim_regs_evq formal_sim_llr_out formal_sim_select

formal_sim_fifo:
	$(call run_test,formal_sim_fifo,$(call FORMAL_SIM,fifo,11,cup_fifo))

formal_sim_ingest:
	$(call run_test,formal_sim_ingest,$(call FORMAL_SIM,ingest,12,cup_ingest))

formal_sim_switch:
	$(call run_test,formal_sim_switch,$(call FORMAL_SIM,switch,13,cup_switch))

formal_sim_regs_frame:
	$(call run_test,formal_sim_regs_frame,$(call FORMAL_SIM,regs_frame,14,cup_regs_frame))

formal_sim_regs_evq:
	$(call run_test,formal_sim_regs_evq,$(call FORMAL_SIM,regs_evq,16,cup_regs_evq))

formal_sim_llr_out:
	$(call run_test,formal_sim_llr_out,$(call FORMAL_SIM,llr_out,15,cup_llr_out))

formal_sim_select:
	$(call run_test,formal_sim_select,$(call FORMAL_SIM,select,17,cup_select))

.PHONY: test-formal
test-formal:
	@$(MAKE) --no-print-directory -k formal_sim_fifo formal_sim_ingest formal_sim_switch \
	  formal_sim_regs_frame formal_sim_regs_evq formal_sim_llr_out formal_sim_select
