ACQ_TESTS := acq_cfo acq_delay acq_window acq_multipath acq_pattern acq_decoy acq_noise acq_abort \
  acq_reset acq_chain acq_first_path acq_bypass acq_alias acq_shift_taps acq_stale_prediction \
  acq_late_prediction
TESTS += $(ACQ_TESTS)

# $(1) case, $(2) seed, $(3) testbench
acq_case = $(PYTHON) dv/acq/gen.py --case dv/tests/cases/$(1).json --seed $(2) --out $(BUILD)/acq/$(1) && \
  $(call sim_run,dv/acq/$(3).f,$(3),$(2),$(call sim_random_start,$(2),cup_acq) +dir=$(BUILD)/acq/$(1) \
  $$(cat $(BUILD)/acq/$(1)/plusargs.txt)) && \
  $(PYTHON) dv/acq/check.py $(BUILD)/acq/$(1)

# The same from unknown state, so an assertion that reads a never-written register fails
acq_case_x = $(PYTHON) dv/acq/gen.py --case dv/tests/cases/$(1).json --seed $(2) --out $(BUILD)/acq/$(1) && \
  $(call sim_run,dv/acq/$(3).f,$(3),$(2),+dir=$(BUILD)/acq/$(1) $$(cat $(BUILD)/acq/$(1)/plusargs.txt)) && \
  $(PYTHON) dv/acq/check.py $(BUILD)/acq/$(1)

.PHONY: test-acq
test-acq:
	@$(MAKE) --no-print-directory -k $(ACQ_TESTS)

acq_cfo:
	$(call run_test,acq_cfo,$(call acq_case,acq_cfo,31,tb_acq))

acq_delay:
	$(call run_test,acq_delay,$(call acq_case,acq_delay,32,tb_acq))

acq_window:
	$(call run_test,acq_window,$(call acq_case,acq_window,40,tb_acq))

acq_multipath:
	$(call run_test,acq_multipath,$(call acq_case,acq_multipath,33,tb_acq))

acq_pattern:
	$(call run_test,acq_pattern,$(call acq_case,acq_pattern,34,tb_acq))

acq_decoy:
	$(call run_test,acq_decoy,$(call acq_case,acq_decoy,38,tb_acq))

acq_noise:
	$(call run_test,acq_noise,$(call acq_case,acq_noise,35,tb_acq))

acq_abort:
	$(call run_test,acq_abort,$(call acq_case,acq_abort,36,tb_acq))

acq_reset:
	$(call run_test,acq_reset,$(call acq_case,acq_reset,37,tb_acq))

# The FFT and the channel estimator in the loop instead of their stream models
acq_chain:
	$(call run_test,acq_chain,$(call acq_case,acq_chain,39,tb_acq_chain))

# The alias case of large fractional CFO, 0.35 to 0.97 subcarrier, with the
# real channel estimator's bin shift in the loop
acq_alias:
	$(call run_test,acq_alias,$(call acq_case,acq_alias,46,tb_acq_chain))

# The bin-shift taps are generated and must match their generator
acq_shift_taps:
	$(call run_test,acq_shift_taps,mkdir -p $(BUILD)/acq && $(PYTHON) rtl/chest/gen/gen_shift.py --out $(BUILD)/acq/cup_chest_shift_pkg.sv && diff rtl/chest/cup_chest_shift_pkg.sv $(BUILD)/acq/cup_chest_shift_pkg.sv)

acq_first_path:
	$(call run_test,acq_first_path,$(call acq_case,acq_first_path,41,tb_acq))

# Samples flow in TRACK and SYNC before the first attempt, as with acquisition bypassed
acq_bypass:
	$(call run_test,acq_bypass,$(call acq_case_x,acq_bypass,45,tb_acq))

# Predictions not yet marked valid after a short reset, a re-enable and a switch
acq_stale_prediction:
	$(call run_test,acq_stale_prediction,$(call acq_case,acq_stale_prediction,46,tb_acq))

# First valid predictions 300 samples ahead, 150 and 2,950 behind, with the
# gate still ahead, and 3,300 behind, where the gate has begun
acq_late_prediction:
	$(call run_test,acq_late_prediction,$(call acq_case,acq_late_prediction,47,tb_acq))
