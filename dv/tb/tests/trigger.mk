# Trigger tests, run by test-top and vtest-top
DIRECTED_TESTS += trigger_pre_post trigger_kinds trigger_post_window trigger_port_drops trigger_hold_step \
	trigger_hold_full trigger_step_held trigger_sfd_drops trigger_clear_held

# Read side model self-test, part of model-test
$(TB_BUILD)/ets_model_trigger_selftest: $(MODEL_DIR)/ets_model.c $(MODEL_DIR)/ets_model_trigger.c \
  $(MODEL_DIR)/ets_model_trigger_selftest.c $(MODEL_DIR)/ets_model.h $(MODEL_DIR)/ets_model_trigger.h
	mkdir -p $(TB_BUILD)
	gcc -O2 -Wall -Wextra -std=c11 -o $@ $(MODEL_DIR)/ets_model.c $(MODEL_DIR)/ets_model_trigger.c \
	  $(MODEL_DIR)/ets_model_trigger_selftest.c

.PHONY: model-test-trigger
model-test-trigger: $(TB_BUILD)/ets_model_trigger_selftest
	$(TB_BUILD)/ets_model_trigger_selftest

model-test: model-test-trigger
