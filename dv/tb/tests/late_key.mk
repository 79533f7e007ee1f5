# Late stream key tests, run by test-top and vtest-top
DIRECTED_TESTS += late_key_sweep_1g late_key_sweep_10g late_key_sweep_10g_all late_key_sweep_l2_1g late_key_streams \
	late_key_busy late_key_load late_key_removals late_key_stream_busy_1g late_key_stream_busy_10g late_key_runts_1g \
	late_key_runts_10g late_key_order late_key_provisional

# The one-port tests also run in the reduced build
LKEY_REDUCED_RUNS := late_key_sweep_1g.1 late_key_streams.1 late_key_removals.1
test-top-reduced: $(addprefix top-reduced.,$(LKEY_REDUCED_RUNS))
vtest-top-reduced: $(addprefix vtop-reduced.,$(LKEY_REDUCED_RUNS))

# The load test over the 200 us of target 2, outside CI
LKEY_LOAD_LONG_REPEATS ?= 187
.PHONY: late-key-load-long

late-key-load-long: $(TB_BUILD)/top.f $(REGMAP)
	$(TB_DIR)/run_tests.sh $(TB_BUILD)/logs/late_key \
	  "$(TOP_RUN) +LKEY_LOAD_REPEATS=$(LKEY_LOAD_LONG_REPEATS) +MAX_CYCLES=20000000" late_key_load:$(TB_SEED)
