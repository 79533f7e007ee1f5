# Stream table tests, run by test-top and vtest-top
DIRECTED_TESTS += stream_window stream_wrap stream_two_taps stream_churn stream_commands stream_full stream_fill

# Self-test of the stream and cross-tap models, run with model-test
STREAM_MODEL_SOURCES := $(addprefix $(MODEL_DIR)/,ets_model.c ets_model_stream.c ets_model_xtap.c ets_model_stream_selftest.c)

$(TB_BUILD)/ets_model_stream_selftest: $(STREAM_MODEL_SOURCES) $(wildcard $(MODEL_DIR)/*.h)
	mkdir -p $(TB_BUILD)
	gcc -O2 -Wall -Wextra -std=c11 -o $@ $(STREAM_MODEL_SOURCES)

.PHONY: model-test-stream
model-test-stream: $(TB_BUILD)/ets_model_stream_selftest
	$(TB_BUILD)/ets_model_stream_selftest

model-test: model-test-stream

# Regenerate the stream and cross-tap traffic with the rest
.PHONY: traffic-match
traffic-match:
	cd $(CASES_DIR) && $(PYTHON) gen_match.py --out $(CASES_DIR)

traffic: traffic-match
