TIMEBASE_TESTS := timebase_lock_fast timebase_lock_slow timebase_lock_random timebase_holdover \
	timebase_reset timebase_busy_edges timebase_holdover_load timebase_acq_load \
	timebase_holdover_good timebase_lock_pullin timebase_acq_load_far timebase_load_in_flight \
	timebase_pps_at_reset timebase_follow_close timebase_follow_held

TESTS += $(TIMEBASE_TESTS)

TB_TIMEBASE = $(call sim_run,dv/timebase/tb_timebase.f,tb_timebase,1,$(call sim_random_start,$(1),cup_timebase) $(2))

.PHONY: test-timebase

timebase_lock_fast:
	$(call run_test,timebase_lock_fast,$(call TB_TIMEBASE,21,+scenario=lock +ppm_milli=49800 +seed=3))

timebase_lock_slow:
	$(call run_test,timebase_lock_slow,$(call TB_TIMEBASE,22,+scenario=lock +ppm_milli=-49900 +seed=4))

timebase_lock_random:
	$(call run_test,timebase_lock_random,$(call TB_TIMEBASE,23,+scenario=lock +seed=5))

timebase_holdover:
	$(call run_test,timebase_holdover,$(call TB_TIMEBASE,24,+scenario=holdover +ppm_milli=-31250 +seed=6))

timebase_reset:
	$(call run_test,timebase_reset,$(call TB_TIMEBASE,25,+scenario=reset +ppm_milli=12500 +seed=7))

timebase_busy_edges:
	$(call run_test,timebase_busy_edges,$(call TB_TIMEBASE,26,+scenario=busy +ppm_milli=17300 +seed=8))

timebase_holdover_load:
	$(call run_test,timebase_holdover_load,$(call TB_TIMEBASE,27,+scenario=holdover_load +ppm_milli=-22700 +seed=9))

timebase_acq_load:
	$(call run_test,timebase_acq_load,$(call TB_TIMEBASE,28,+scenario=acq_load +ppm_milli=8600 +seed=10))

timebase_holdover_good:
	$(call run_test,timebase_holdover_good,$(call TB_TIMEBASE,29,+scenario=holdover_good +ppm_milli=-14200 +seed=11))

timebase_lock_pullin:
	$(call run_test,timebase_lock_pullin,$(call TB_TIMEBASE,30,+scenario=lock +ppm_milli=-14200 +seed=11 \
	  +first_jitter_milli=1200 +second_jitter_milli=-1200))

timebase_acq_load_far: ; $(call run_test,timebase_acq_load_far,$(call TB_TIMEBASE,31,+scenario=acq_load +ppm_milli=40000 +seed=10))

timebase_load_in_flight:
	$(call run_test,timebase_load_in_flight,$(call TB_TIMEBASE,32,+scenario=load_in_flight +ppm_milli=-37500 +seed=12))

timebase_pps_at_reset:
	$(call run_test,timebase_pps_at_reset,$(call TB_TIMEBASE,33,+scenario=pps_at_reset +ppm_milli=21300 +seed=13))

timebase_follow_close:
	$(call run_test,timebase_follow_close,$(call TB_TIMEBASE,34,+scenario=follow_close +ppm_milli=8600 +seed=14))

timebase_follow_held:
	$(call run_test,timebase_follow_held,$(call TB_TIMEBASE,35,+scenario=follow_held +ppm_milli=8600 +seed=15))

test-timebase:
	$(MAKE) --no-print-directory -k $(TIMEBASE_TESTS)
