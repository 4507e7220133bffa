RESAMP_TESTS := resamp_values resamp_insert_boundary resamp_skip_boundary resamp_insert_late_window resamp_sign_change resamp_anchor resamp_reset resamp_negative_index resamp_window_error resamp_window_error_frame resamp_switch resamp_anchor_step resamp_acq_small_step resamp_restart \
  resamp_switch_frame_start resamp_switch_frame_start_backoff resamp_stale resamp_stale_run \
  resamp_switch_frame_reach_32 resamp_switch_frame_reach_102 resamp_switch_frame_reach_288 \
  resamp_switch_frame_reach_480
TESTS += $(RESAMP_TESTS)

# $(1) case, $(2) seed
resamp_case = $(PYTHON) dv/resamp/gen.py --case $(1) --seed $(2) --out $(BUILD)/resamp/$(1) && $(call sim_run,dv/resamp/tb_resamp.f,tb_resamp,$(2),$(call sim_random_start,$(2),cup_resamp) +dir=$(BUILD)/resamp/$(1)) && $(PYTHON) dv/resamp/check.py $(BUILD)/resamp/$(1)

.PHONY: test-resamp
test-resamp:
	@$(MAKE) --no-print-directory -k $(RESAMP_TESTS)

resamp_values:
	$(call run_test,resamp_values,$(call resamp_case,values,21))

resamp_insert_boundary:
	$(call run_test,resamp_insert_boundary,$(call resamp_case,insert_boundary,22))

resamp_skip_boundary:
	$(call run_test,resamp_skip_boundary,$(call resamp_case,skip_boundary,23))

resamp_insert_late_window:
	$(call run_test,resamp_insert_late_window,$(call resamp_case,insert_late_window,24))

resamp_sign_change:
	$(call run_test,resamp_sign_change,$(call resamp_case,sign_change,25))

resamp_anchor:
	$(call run_test,resamp_anchor,$(call resamp_case,anchor,26))

resamp_reset:
	$(call run_test,resamp_reset,$(call resamp_case,reset,27))

resamp_negative_index:
	$(call run_test,resamp_negative_index,$(call resamp_case,negative_index,28))

resamp_window_error:
	$(call run_test,resamp_window_error,$(call resamp_case,window_error,29))

resamp_window_error_frame:
	$(call run_test,resamp_window_error_frame,$(call resamp_case,window_error_frame,30))

resamp_switch:
	$(call run_test,resamp_switch,$(call resamp_case,switch,31))

resamp_anchor_step:
	$(call run_test,resamp_anchor_step,$(call resamp_case,anchor_step,32))

resamp_acq_small_step:
	$(call run_test,resamp_acq_small_step,$(call resamp_case,acq_small_step,53))

resamp_restart:
	$(call run_test,resamp_restart,$(call resamp_case,restart,54))

resamp_switch_frame_start:
	$(call run_test,resamp_switch_frame_start,$(call resamp_case,switch_frame_start,55))

resamp_stale:
	$(call run_test,resamp_stale,$(call resamp_case,stale,55))

resamp_switch_frame_start_backoff:
	$(call run_test,resamp_switch_frame_start_backoff,$(call resamp_case,switch_frame_start_backoff,56))

resamp_stale_run:
	$(call run_test,resamp_stale_run,$(call resamp_case,stale_run,57))

resamp_switch_frame_reach_32:
	$(call run_test,resamp_switch_frame_reach_32,$(call resamp_case,switch_frame_reach_32,58))

resamp_switch_frame_reach_102:
	$(call run_test,resamp_switch_frame_reach_102,$(call resamp_case,switch_frame_reach_102,59))

resamp_switch_frame_reach_288:
	$(call run_test,resamp_switch_frame_reach_288,$(call resamp_case,switch_frame_reach_288,60))

resamp_switch_frame_reach_480:
	$(call run_test,resamp_switch_frame_reach_480,$(call resamp_case,switch_frame_reach_480,61))
