SELECT_TESTS := select_gap select_overlap select_cut_switch select_cut_dp_reset select_cut_disable \
  select_cut_track select_backoff select_not_ready select_self select_same_cycle select_stale select_random
TESTS += $(SELECT_TESTS)

# $(1) case, $(2) seed
select_case = $(call sim_run,dv/select/tb_select.f,tb_select,$(2),$(call sim_random_start,$(2),cup_select) +case=$(1))

.PHONY: test-select
test-select:
	@$(MAKE) --no-print-directory -k $(SELECT_TESTS)

select_gap:
	$(call run_test,select_gap,$(call select_case,gap,71))

select_overlap:
	$(call run_test,select_overlap,$(call select_case,overlap,72))

select_cut_switch:
	$(call run_test,select_cut_switch,$(call select_case,cut_switch,73))

select_cut_dp_reset:
	$(call run_test,select_cut_dp_reset,$(call select_case,cut_dp_reset,74))

select_cut_disable:
	$(call run_test,select_cut_disable,$(call select_case,cut_disable,75))

select_cut_track:
	$(call run_test,select_cut_track,$(call select_case,cut_track,76))

select_backoff:
	$(call run_test,select_backoff,$(call select_case,backoff,77))

select_not_ready:
	$(call run_test,select_not_ready,$(call select_case,not_ready,78))

select_self:
	$(call run_test,select_self,$(call select_case,self,79))

select_same_cycle:
	$(call run_test,select_same_cycle,$(call select_case,same_cycle,80))

select_random:
	$(call run_test,select_random,$(call select_case,random,81))

select_stale:
	$(call run_test,select_stale,$(call select_case,stale,82))

# The old chain re-anchors inside its passed frame after T_h
SELECT_TESTS += select_cut_reanchor
TESTS += select_cut_reanchor

select_cut_reanchor:
	$(call run_test,select_cut_reanchor,$(call select_case,cut_reanchor,83))
