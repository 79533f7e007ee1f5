# Port defect tests, run by test-top and vtest-top
DIRECTED_TESTS += defect_clock_restart defect_clock_restart_up defect_cfg_reset_enable defect_cfg_reset_disable \
	defect_switch_closed defect_switch_window

# Tests of the reduced build. Each runs in a make of its own with
# ETS_SIZE=reduced, which builds into a folder of its own below BUILD
REDUCED_TESTS := defect_reduced_ids:1 defect_reduced_events:1
REDUCED_BUILD = $(BUILD)/reduced
REDUCED_MAKE = $(MAKE) --no-print-directory ETS_SIZE=reduced BUILD=$(REDUCED_BUILD)

.PHONY: test-top-reduced vtest-top-reduced reduced-top-files reduced-vtop-build

# Make the shared inputs once, so that parallel runs do not write them side by side
reduced-top-files:
	@$(REDUCED_MAKE) $(REDUCED_BUILD)/verif/top.f $(REDUCED_BUILD)/verif/regmap.txt

reduced-vtop-build:
	@$(REDUCED_MAKE) $(REDUCED_BUILD)/verif/vtop/tb_top $(REDUCED_BUILD)/verif/regmap.txt

top-reduced.%: reduced-top-files
	@$(REDUCED_MAKE) TOP_NICE="$(TOP_NICE)" top.$*

vtop-reduced.%: reduced-vtop-build
	@$(REDUCED_MAKE) vtop.$*

test-top-reduced: $(foreach run,$(REDUCED_TESTS),top-reduced.$(subst :,.,$(run)))

vtest-top-reduced: $(foreach run,$(REDUCED_TESTS),vtop-reduced.$(subst :,.,$(run)))

test-top: test-top-reduced

vtest-top-ci: vtest-top-reduced
