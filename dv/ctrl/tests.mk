# CONTROL-PLANE TESTS
# The register table comes from the interface specification; parallel tests
# share it, so it is replaced in one step.
CTRL_BUILD = $(BUILD)/ctrl
CTRL_TABLE = mkdir -p $(CTRL_BUILD) && $(PYTHON) dv/ctrl/regmap.py doc/interface.rst $(CTRL_BUILD)/regtable.svh \
  --header sw/cup_rx_regs.h
CTRL_SIM = $(call sim_run,dv/ctrl/tb_ctrl.f,tb_ctrl,$(1),+incdir+$(CTRL_BUILD) +case=$(2) +seed=$(1) $(3) \
  $(call sim_random_start,$(1),cup_rx_top))
# The two-chain build, from its own file list
CTRL2_SIM = $(call sim_run,dv/ctrl/tb_ctrl2.f,tb_ctrl,$(1),+incdir+$(CTRL_BUILD) +case=$(2) +seed=$(1) $(3) \
  $(call sim_random_start,$(1),cup_rx_top))

CTRL_TESTS := ctrl_regmap ctrl_modes ctrl_events ctrl_evq_full ctrl_resets ctrl_irq ctrl_switch \
  ctrl_switch_load ctrl_switch_arm_cancel ctrl_switch_stamp ctrl_pps_drop ctrl_acq_noise ctrl_metrics \
  ctrl_regmap_header ctrl_pps_burst ctrl_holdover_load ctrl_switch_load_reset ctrl_mode_order \
  ctrl_eph_fire ctrl_switch_apply ctrl_evq_collide ctrl_frame_commit ctrl_eph_copy ctrl_reset_access \
  ctrl_disc_bank ctrl_load_in_flight ctrl_switch_absent
CTRL2_TESTS := ctrl2_regmap ctrl2_switch ctrl2_handover ctrl2_reset_clear ctrl2_collide ctrl2_order \
  ctrl2_irq ctrl2_resets
TESTS += $(CTRL_TESTS) $(CTRL2_TESTS)

ctrl_regmap:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,31,regmap))

ctrl_modes:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,32,modes))

ctrl_events:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,33,events))

ctrl_evq_full:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,34,evq_full))

ctrl_resets:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,35,resets))

ctrl_irq:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,36,irq))

ctrl_switch:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,37,switch))

ctrl_switch_load:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,40,switch_load))

ctrl_switch_arm_cancel:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,41,switch_arm_cancel))

ctrl_switch_stamp:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,42,switch_stamp))

ctrl_pps_drop:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,43,pps_drop))

ctrl_acq_noise:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,38,acq_noise))

ctrl_regmap_header:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,44,regmap_header))

ctrl_pps_burst:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,45,pps_burst))

# The time base on a shortened second, so that it locks and holds over in the
# run; the define sits in its own file list, so that every simulator builds it
ctrl_holdover_load:
	$(call run_test,$@,$(CTRL_TABLE) && $(call sim_run,dv/ctrl/tb_ctrl_short.f,tb_ctrl,46, \
	  +incdir+$(CTRL_BUILD) +case=holdover_load +seed=46 $(call sim_random_start,46,cup_rx_top)))

ctrl_switch_load_reset:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,47,switch_load_reset))

ctrl_mode_order:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,48,mode_order))

ctrl_eph_fire:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,49,eph_fire))

ctrl_switch_apply:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,50,switch_apply))

ctrl_evq_collide:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,51,evq_collide))

ctrl_eph_copy:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,53,eph_copy))

ctrl_reset_access:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,54,reset_access))

# Chain enabled on an idle input, so that the resampler commits every frame
ctrl_frame_commit:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,52,frame_commit))

# Chain on a generated QPSK stream with acquisition bypassed
ctrl_metrics:
	$(call run_test,$@,$(CTRL_TABLE) && \
	  $(PYTHON) dv/model/gen_tx.py dv/tests/cases/ctrl_metrics.cfg $(CTRL_BUILD)/ctrl_metrics && \
	  $(call CTRL_SIM,39,metrics,+dir=$(CTRL_BUILD)/ctrl_metrics))

# The metric test's stream, generated into a folder of its own
ctrl_disc_bank:
	$(call run_test,$@,$(CTRL_TABLE) && \
	  $(PYTHON) dv/model/gen_tx.py dv/tests/cases/ctrl_metrics.cfg $(CTRL_BUILD)/ctrl_disc_bank && \
	  $(call CTRL_SIM,55,disc_bank,+dir=$(CTRL_BUILD)/ctrl_disc_bank))

ctrl_load_in_flight:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,56,load_in_flight))

ctrl_switch_absent:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL_SIM,57,switch_absent))

# TWO-CHAIN BUILD
ctrl2_regmap:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL2_SIM,60,regmap))

ctrl2_switch:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL2_SIM,61,switch2))

# Chain 1 on a generated QPSK stream with acquisition bypassed
ctrl2_handover:
	$(call run_test,$@,$(CTRL_TABLE) && \
	  $(PYTHON) dv/model/gen_tx.py dv/tests/cases/ctrl2_handover.cfg $(CTRL_BUILD)/ctrl2_handover && \
	  $(call CTRL2_SIM,62,handover,+dir=$(CTRL_BUILD)/ctrl2_handover))

ctrl2_reset_clear:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL2_SIM,63,reset_clear))

ctrl2_collide:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL2_SIM,64,collide2))

ctrl2_order:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL2_SIM,65,order2))

ctrl2_irq:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL2_SIM,66,irq2))

# Both chains acquire on noise through the resets
ctrl2_resets:
	$(call run_test,$@,$(CTRL_TABLE) && $(call CTRL2_SIM,67,resets2))

.PHONY: test-ctrl $(CTRL_TESTS) $(CTRL2_TESTS)
test-ctrl:
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(CTRL_TESTS) $(CTRL2_TESTS)
	@$(PYTHON) dv/common/summary.py $(BUILD)/test dv/xfail.txt $(CTRL_TESTS) $(CTRL2_TESTS)
