# Ordering protocol models, run outside CI

ORDER_DIR := $(ROOT)/model
ORDER_BUILD := $(BUILD)/model
ORDER_RUN := $(ORDER_DIR)/run_model.sh $(ORDER_DIR)/ets_order.m $(ORDER_BUILD)

# Scenarios of the protocol as specified
ORDER_PASS := \
  step:WITH_STEP=true:WITH_RX_RESET=false:WITH_CORE_RESET=false:NUM_FRAMES=2:TIME_MAX=2 \
  rx_reset:WITH_STEP=false:WITH_RX_RESET=true:WITH_CORE_RESET=false \
  core_reset:WITH_STEP=false:WITH_RX_RESET=false:WITH_CORE_RESET=true

# Each rule of the protocol switched off, which must give its counterexample
ORDER_ERROR := \
  no_jam_epoch:WITH_STEP=true:WITH_RX_RESET=false:WITH_CORE_RESET=false:NUM_FRAMES=2:TIME_MAX=2:JAM_TO_MASTER=false \
  activating_silent:WITH_STEP=false:WITH_RX_RESET=true:WITH_CORE_RESET=false:ACTIVATING_OFFERS=false \
  reset_keeps_enable:WITH_STEP=false:WITH_RX_RESET=false:WITH_CORE_RESET=true:RESET_DISABLES_RX=false

.PHONY: model

model:
	@failed=0; \
	for scenario in $(ORDER_PASS); do \
	  $(ORDER_RUN) $$(echo $$scenario | sed 's/:/ pass /; s/:/ /g') || failed=$$((failed + 1)); \
	done; \
	for scenario in $(ORDER_ERROR); do \
	  $(ORDER_RUN) $$(echo $$scenario | sed 's/:/ error /; s/:/ /g') || failed=$$((failed + 1)); \
	done; \
	total=$$(echo $(ORDER_PASS) $(ORDER_ERROR) | wc -w); \
	echo "$$((total - failed)) passed, $$failed failed"; \
	test $$failed -eq 0
