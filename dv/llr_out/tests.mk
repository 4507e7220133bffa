LLR_OUT_TESTS := llr_out_short_stalls llr_out_qpsk llr_out_backlog llr_out_long_stall llr_out_dp_reset llr_out_block_reset llr_out_malformed llr_out_flush llr_out_cut
TESTS += $(LLR_OUT_TESTS)

# $(1) case, $(2) seed
llr_out_case = $(call sim_run,dv/llr_out/tb_llr_out.f,tb_llr_out,$(2),$(call sim_random_start,$(2),cup_llr_out) +case=$(1))

.PHONY: test-llr_out
test-llr_out:
	@$(MAKE) --no-print-directory -k $(LLR_OUT_TESTS)

llr_out_short_stalls:
	$(call run_test,llr_out_short_stalls,$(call llr_out_case,short_stalls,31))

llr_out_qpsk:
	$(call run_test,llr_out_qpsk,$(call llr_out_case,qpsk,32))

llr_out_backlog:
	$(call run_test,llr_out_backlog,$(call llr_out_case,backlog,33))

llr_out_long_stall:
	$(call run_test,llr_out_long_stall,$(call llr_out_case,long_stall,34))

llr_out_dp_reset:
	$(call run_test,llr_out_dp_reset,$(call llr_out_case,dp_reset,35))

llr_out_block_reset:
	$(call run_test,llr_out_block_reset,$(call llr_out_case,block_reset,36))

llr_out_malformed:
	$(call run_test,llr_out_malformed,$(call llr_out_case,malformed,37))

llr_out_flush:
	$(call run_test,llr_out_flush,$(call llr_out_case,flush,38))

llr_out_cut:
	$(call run_test,llr_out_cut,$(call llr_out_case,cut,39))
