TESTS += ingest_random

.PHONY: test-ingest

ingest_random:
	$(call run_test,ingest_random,$(call sim_run,dv/ingest/tb_ingest.f,tb_ingest,1,$(call sim_random_start,11,cup_ingest)))

test-ingest:
	$(MAKE) --no-print-directory -k ingest_random
