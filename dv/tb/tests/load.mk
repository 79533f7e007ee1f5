# Tests under load, run by test-top and vtest-top
DIRECTED_TESTS += load_trigger load_stats load_sfd_ring_full load_exact_boundaries load_first_switch

# Longer bursts, outside CI
LOAD_LONG_REPEATS ?= 16
.PHONY: load-long

load-long: $(TB_BUILD)/top.f $(REGMAP)
	$(TB_DIR)/run_tests.sh $(TB_BUILD)/logs/load "$(TOP_RUN) +LOAD_REPEATS=$(LOAD_LONG_REPEATS) +LOAD_STREAM_STEP=1 +MAX_CYCLES=20000000" \
	  load_trigger:$(TB_SEED) load_stats:$(TB_SEED) load_sfd_ring_full:$(TB_SEED) load_exact_boundaries:$(TB_SEED)
