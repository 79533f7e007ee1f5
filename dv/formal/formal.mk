# Formal proofs

FORMAL_DIR := dv/formal
FORMAL_BUILD := $(BUILD)/formal

# Proofs as sby file and task
FORMAL_PROOFS := merge_pick:ports2 merge_pick:ports3 async_fifo:depth2 async_fifo:depth4 async_fifo:depth8 record_fifo:bmc stats_rmw:tags stats_rmw:bins \
	stats_rmw:tags_rows4 gate_bank:slots3
FORMAL_PROOFS += dma:bmc
FORMAL_PROOFS += xtap_untracked:prove sync_loop:prove

formal_targets = $(foreach proof,$(FORMAL_PROOFS),formal.$(subst :,.,$(proof)))

.PHONY: formal

formal: $(formal_targets)
	@echo "formal: all $(words $(FORMAL_PROOFS)) proofs passed"

formal.%:
	@$(FORMAL_DIR)/run_proof.sh $(FORMAL_DIR)/$(word 1,$(subst ., ,$*)).sby $(word 2,$(subst ., ,$*)) $(FORMAL_BUILD)
