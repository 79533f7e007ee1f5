# Cross-tap matching tests, run by test-top and vtest-top
DIRECTED_TESTS += xtap_forward xtap_inject xtap_sr5 xtap_long_frame xtap_alarm_10g xtap_alarm_1g xtap_untracked

# Cross-tap occupancy model self-test, part of model-test
XTAP_SELFTEST_C := $(filter-out %_selftest.c,$(sort $(wildcard $(MODEL_DIR)/ets_model*.c))) \
  $(MODEL_DIR)/ets_model_xtap_selftest.c

$(TB_BUILD)/ets_model_xtap_selftest: $(XTAP_SELFTEST_C) $(wildcard $(MODEL_DIR)/*.h)
	mkdir -p $(TB_BUILD)
	gcc -O2 -Wall -Wextra -std=c11 -o $@ $(XTAP_SELFTEST_C)

.PHONY: model-test-xtap
model-test-xtap: $(TB_BUILD)/ets_model_xtap_selftest
	$(TB_BUILD)/ets_model_xtap_selftest

model-test: model-test-xtap
