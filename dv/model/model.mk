# Murphi models of the link credit protocol and class 0 ordering, outside CI

MODEL_DIR := dv/model
MODEL_BUILD = $(abspath $(BUILD))/model
MODEL_RUN = bash $(MODEL_DIR)/run.sh

# ordering runs: input 1 idle, one packet of space per VC at the next router
ORDER_BASE := IN1_TRAFFIC=0 R_LIST=1
REMAP_BASE := $(ORDER_BASE) REMAPS=2 ALLOW_ENABLE=0 ALLOW_EPOCH=0

MODEL_RUNS := model-credit model-order model-order-buf3 model-order-columns \
	model-order-columns-retag model-order-columns-hang model-remap-drain \
	model-remap-drain-flap model-remap-first model-remap-first-snapshot \
	model-remap-first-snapshot-flap model-remap-until model-remap-until-snapshot \
	model-remap-until-snapshot-flap model-order-remap model-order-epoch-version \
	model-order-epoch model-order-rewrite-bank model-order-rewrite model-order-bank-free \
	model-order-bank-free-last model-order-bank-free-rewrite

.PHONY: model $(MODEL_RUNS)

# The runs are independent, so they go in parallel, one per core. Each verifier runs
# one thread, and most of a run is the translation and the C compile.
MODEL_JOBS ?= $(shell nproc)

model:
	@$(MAKE) --no-print-directory -k -j$(MODEL_JOBS) $(MODEL_RUNS) || \
	  { echo "model: some runs failed"; exit 1; }
	@echo "model: $(words $(MODEL_RUNS)) runs gave their expected result"

model-credit:
	@$(MODEL_RUN) $(MODEL_DIR)/credit_link.m $(MODEL_BUILD) credit pass

model-order:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) order pass \
	  $(ORDER_BASE) REMAPS=0

model-order-buf3:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) order_buf3 pass \
	  $(ORDER_BASE) REMAPS=0 BUF=3

model-order-columns:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) order_columns \
	  "class 0 order broken at the router" \
	  $(ORDER_BASE) REMAPS=0 LIST_DESIGN=1 RETAG=0

model-order-columns-retag:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) order_columns_retag \
	  "class 0 order broken at the router" \
	  $(ORDER_BASE) REMAPS=0 LIST_DESIGN=1 RETAG=1

# Link changes are left out here, because the hang needs only a mask change and a
# commit, and with them the run took more than five minutes.
model-order-columns-hang:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) order_columns_hang \
	  "the routers do not drain" \
	  $(ORDER_BASE) REMAPS=0 LIST_DESIGN=1 RETAG=0 CHECK_ORDER=0 ALLOW_LINK=0

model-remap-drain:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) remap_drain pass \
	  $(REMAP_BASE) CHANGES=0 REMAP_MODE=0

model-remap-drain-flap:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) remap_drain_flap pass \
	  $(REMAP_BASE) CHANGES=2 REMAP_MODE=0

model-remap-first:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) remap_first \
	  "the routers do not drain" \
	  $(REMAP_BASE) CHANGES=0 REMAP_MODE=1 FENCE_MARK=0 SNAPSHOT=0

model-remap-first-snapshot:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) remap_first_snapshot pass \
	  $(REMAP_BASE) CHANGES=0 REMAP_MODE=1 FENCE_MARK=0 SNAPSHOT=1

model-remap-first-snapshot-flap:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) remap_first_snapshot_flap \
	  "class 0 order broken at the next router" \
	  $(REMAP_BASE) CHANGES=2 REMAP_MODE=1 FENCE_MARK=0 SNAPSHOT=1

model-remap-until:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) remap_until \
	  "the routers do not drain" \
	  $(REMAP_BASE) CHANGES=0 REMAP_MODE=1 FENCE_MARK=1 SNAPSHOT=0

model-remap-until-snapshot:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) remap_until_snapshot pass \
	  $(REMAP_BASE) CHANGES=0 REMAP_MODE=1 FENCE_MARK=1 SNAPSHOT=1

model-remap-until-snapshot-flap:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) remap_until_snapshot_flap pass \
	  $(REMAP_BASE) CHANGES=2 REMAP_MODE=1 FENCE_MARK=1 SNAPSHOT=1

model-order-remap:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) order_remap pass \
	  $(ORDER_BASE) REMAPS=1 CHANGES=2 REMAP_MODE=1 FENCE_MARK=1 SNAPSHOT=1

# Input 0 faces another router, and every header brings its own epoch. With the
# segment stepped on a version change alone, two headers of one version and two banks
# share a tag.
model-order-epoch-version:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) order_epoch_version \
	  "class 0 order broken at the router" \
	  $(ORDER_BASE) REMAPS=0 ALLOW_HDR_EPOCH=1 SEGMENT_RULE=0

model-order-epoch:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) order_epoch pass \
	  $(ORDER_BASE) REMAPS=0 ALLOW_HDR_EPOCH=1 SEGMENT_RULE=3

# The standby bank is also opened and closed, and may be rewritten while open. Link
# changes are left out, because with them model-order-rewrite took more than five
# minutes.
REWRITE_BASE := $(ORDER_BASE) REMAPS=0 ALLOW_HDR_EPOCH=1 ALLOW_BANK_CMD=1 ALLOW_LINK=0

model-order-rewrite-bank:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) order_rewrite_bank \
	  "class 0 order broken at the router" \
	  $(REWRITE_BASE) SEGMENT_RULE=1

model-order-rewrite:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) order_rewrite pass \
	  $(REWRITE_BASE) SEGMENT_RULE=3

# A second destination, which both banks send to Y, puts bank-free decisions between
# those of destination 0. Link changes are left out and a run allows one change. With
# two changes model-order-bank-free passed, but its verifier took 229 s, too close to
# the five-minute limit on a loaded machine.
FREE_BASE := $(ORDER_BASE) REMAPS=0 ALLOW_HDR_EPOCH=1 ALLOW_LINK=0 DESTS=2

model-order-bank-free:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) order_bank_free pass \
	  $(FREE_BASE) CHANGES=1 SEGMENT_RULE=3

# A bank-free decision that moves the bank the next decision is judged against lets a
# packet of the other bank take the tag of an older packet that is still waiting.
model-order-bank-free-last:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) order_bank_free_last \
	  "class 0 order broken at the router" \
	  $(FREE_BASE) CHANGES=1 SEGMENT_RULE=4

# Bank commands use both changes, and mask changes and commits are left out, because
# with them the run took more than five minutes.
model-order-bank-free-rewrite:
	@$(MODEL_RUN) $(MODEL_DIR)/ordering.m $(MODEL_BUILD) order_bank_free_rewrite pass \
	  $(FREE_BASE) ALLOW_BANK_CMD=1 ALLOW_ENABLE=0 ALLOW_EPOCH=0 SEGMENT_RULE=3
