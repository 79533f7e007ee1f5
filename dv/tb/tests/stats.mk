# Statistics tests, run by test-top and vtest-top
DIRECTED_TESTS += stats_mixed stats_snapshot_rules stats_streams stats_losses stats_ring_stop

# Statistics model self-test, part of model-test
$(TB_BUILD)/ets_model_stats_selftest: $(MODEL_DIR)/ets_model_stats.c $(MODEL_DIR)/ets_model_stats_selftest.c \
  $(MODEL_DIR)/ets_model_stats.h $(MODEL_DIR)/ets_model.h
	mkdir -p $(TB_BUILD)
	gcc -O2 -Wall -Wextra -std=c11 -o $@ $(MODEL_DIR)/ets_model_stats.c $(MODEL_DIR)/ets_model_stats_selftest.c

.PHONY: model-test-stats
model-test-stats: $(TB_BUILD)/ets_model_stats_selftest
	$(TB_BUILD)/ets_model_stats_selftest

model-test: model-test-stats
