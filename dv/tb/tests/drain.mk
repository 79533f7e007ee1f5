# Crossing drain tests, run by test-top and vtest-top
DIRECTED_TESTS += drain_full_tokens drain_sfd_pending drain_split_fifos drain_second_reset drain_core_reset \
	drain_clock_stop drain_end_write drain_idle_flush

# The receive reset's rx cycle comes from the seed, so CI runs the sweep on several seeds
DRAIN_SWEEP_SEEDS := 1 2 3 4
SEEDED_TESTS += $(addprefix drain_phase_sweep:,$(DRAIN_SWEEP_SEEDS))

# Drain model self-test, part of model-test
DRAIN_MODEL_SOURCES := $(addprefix $(MODEL_DIR)/,ets_model_drain.c ets_model_drain_selftest.c)

$(TB_BUILD)/ets_model_drain_selftest: $(DRAIN_MODEL_SOURCES) $(MODEL_DIR)/ets_model_drain.h $(MODEL_DIR)/ets_model.h
	mkdir -p $(TB_BUILD)
	gcc -O2 -Wall -Wextra -std=c11 -o $@ $(DRAIN_MODEL_SOURCES)

.PHONY: model-test-drain
model-test-drain: $(TB_BUILD)/ets_model_drain_selftest
	$(TB_BUILD)/ets_model_drain_selftest

model-test: model-test-drain
