# Random top-level tests, run by test-top and vtest-top

# Take a few fixed seeds in CI and more outside it
RANDOM_CI_SEEDS := 11 12
RANDOM_REGRESS_SEEDS := 13 21 22 23 24 25 26 27 28 29 30 31 32 33 34 35 36 37 38 39 40
SEEDED_TESTS += $(addprefix random:,$(RANDOM_CI_SEEDS))

.PHONY: regress-random vregress-random run-top vrun-top

# Every seed is a target of its own, so make -jN runs N seeds side by side
regress-random: $(addprefix top.random.,$(RANDOM_REGRESS_SEEDS))

vregress-random: $(addprefix vtop.random.,$(RANDOM_REGRESS_SEEDS))

# Run a chosen list of top-level tests: make run-top TOP_TESTS="name name:seed"
TOP_TESTS ?= smoke
top_runs = $(foreach test,$(TOP_TESTS),$(if $(findstring :,$(test)),$(test),$(test):$(TB_SEED)))

run-top: $(TB_BUILD)/top.f $(REGMAP)
	$(TB_DIR)/run_tests.sh $(TB_BUILD)/logs/top "$(TOP_RUN)" $(top_runs)

vrun-top: $(TB_BUILD)/vtop/tb_top $(REGMAP)
	$(TB_DIR)/run_tests.sh $(TB_BUILD)/logs/vtop "$(VTOP_RUN)" $(top_runs)
