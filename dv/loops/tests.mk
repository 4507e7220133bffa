LOOPS_TESTS := loops_track_pos loops_track_neg loops_spacing loops_gears loops_blockage \
	loops_sw_reset loops_dp_reset loops_collide loops_snr_edge loops_outside loops_pullin loops_bypass loops_detectors loops_held loops_held_seed \
	loops_backoff loops_backoff_wrap loops_backoff_max loops_timing_wrap \
	loops_analysis loops_analysis_detects
TESTS += $(LOOPS_TESTS)

# $(1) seed, $(2) plusargs
LOOPS_SIM = $(call sim_run,dv/loops/tb_loops.f,tb_loops,$(1),$(2) $(call sim_random_start,$(1),cup_loops))

.PHONY: test-loops
test-loops:
	@$(MAKE) --no-print-directory -k $(LOOPS_TESTS)

loops_track_pos:
	$(call run_test,loops_track_pos,$(call LOOPS_SIM,31,+case=track +frames=26 +sign=1 +bias=49.0))

loops_track_neg:
	$(call run_test,loops_track_neg,$(call LOOPS_SIM,32,+case=track +frames=26 +sign=-1 +bias=-0.35))

loops_spacing:
	$(call run_test,loops_spacing,$(call LOOPS_SIM,33,+case=spacing +frames=3 +slot=4608))

loops_gears:
	$(call run_test,loops_gears,$(call LOOPS_SIM,34,+case=gears))

loops_blockage:
	$(call run_test,loops_blockage,$(call LOOPS_SIM,35,+case=blockage +sign=-1))

loops_sw_reset:
	$(call run_test,loops_sw_reset,$(call LOOPS_SIM,36,+case=sw_reset))

loops_dp_reset:
	$(call run_test,loops_dp_reset,$(call LOOPS_SIM,37,+case=dp_reset +sign=-1))

loops_collide:
	$(call run_test,loops_collide,$(call LOOPS_SIM,38,+case=collide))

loops_analysis:
	$(call run_test,loops_analysis,$(PYTHON) dv/loops/loop_analysis.py)

# The analysis must reject a gear set that the delay makes unstable
loops_analysis_detects:
	$(call run_test,loops_analysis_detects,! $(PYTHON) dv/loops/loop_analysis.py --fl-gear 3 1 1 5 --quiet)

loops_snr_edge:
	$(call run_test,loops_snr_edge,$(call LOOPS_SIM,39,+case=snr_edge))

loops_outside:
	$(call run_test,loops_outside,$(call LOOPS_SIM,40,+case=outside +snr=20 +bias=3.0))

loops_pullin:
	$(call run_test,loops_pullin,$(call LOOPS_SIM,41,+case=pullin +snr=20 +ppm=0 +step=2.7))

loops_bypass:
	$(call run_test,loops_bypass,$(call LOOPS_SIM,45,+case=bypass +snr=20 +ppm=0 +bias=9.0))

loops_detectors:
	$(call run_test,loops_detectors,$(call LOOPS_SIM,42,+case=detectors +snr=20))

# Records never taken by a held loop leave its detector at its reset state
loops_held:
	$(call run_test,loops_held,$(call LOOPS_SIM,43,+case=held +snr=20))

loops_held_seed:
	$(call run_test,loops_held_seed,$(call LOOPS_SIM,44,+case=held +snr=20))

# Backoffs past 170.67 samples, and a slope delay pushed past it by the bias,
# where the saturated timing no longer tells the delay
loops_backoff:
	$(call run_test,loops_backoff,$(call LOOPS_SIM,46,+case=bypass +snr=20 +ppm=0 +bias=9.0 +backoff=300))

loops_backoff_wrap:
	$(call run_test,loops_backoff_wrap,$(call LOOPS_SIM,47,+case=bypass +snr=20 +ppm=0 +bias=12.0 +backoff=161))

loops_backoff_max:
	$(call run_test,loops_backoff_max,$(call LOOPS_SIM,48,+case=bypass +snr=20 +ppm=0 +bias=9.0 +backoff=511))

loops_timing_wrap:
	$(call run_test,loops_timing_wrap,$(call sim_run,dv/loops/tb_timing_wrap.f,tb_timing_wrap,49,))
