# Switch unit tests: pool and arbiter, tiles at radix 16 and 4, departure network

SWITCH_DIR := dv/unit/switch
SWITCH_BUILD = $(BUILD)/switch
# CI runs the parts, three seeds of the radix 4 tiles and the departure network at
# radix 16. Module inlining and loop unrolling are turned down because the radix 16
# tile model is otherwise too large to compile. Even so its build takes about 14
# minutes of processor time and its run three, so the radix 16 tiles run outside CI
# (test-switch-r16), as does the radix 64 departure network, whose build takes about
# nine minutes (test-depart-r64). CI lints and elaborates both at radix 64.
SWITCH_RUNS := parts/Vtb_parts:1 parts/Vtb_parts:2 r4/Vtb_switch:1 r4/Vtb_switch:2 \
	r4/Vtb_switch:3 dep16/Vtb_depart:1
SWITCH_FLAGS = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(VL_JOBS) $(VL_OPT) \
	--output-split 20000 -fno-inline --unroll-count 4 -I$(RTL_DIR)/include
SWITCH_RTL = $(RTL_DIR)/common/rvr_rf_1r1w.v $(RTL_DIR)/common/rvr_arb.v \
	$(RTL_DIR)/common/rvr_pool.v $(RTL_DIR)/switch/rvr_tile_alloc.v \
	$(RTL_DIR)/switch/rvr_tile_alloc_pool.v $(RTL_DIR)/switch/rvr_tile_alloc_columns.v \
	$(RTL_DIR)/switch/rvr_tile.v
SWITCH_CHK := dv/checkers/rvr_arb_chk.sv dv/checkers/rvr_arb_age_chk.sv \
	dv/checkers/rvr_pool_chk.sv dv/checkers/rvr_tile_chk.sv
SWITCH_RUN := +verilator+rand+reset+2
SWITCH_BINS = $(SWITCH_BUILD)/parts/Vtb_parts $(SWITCH_BUILD)/r4/Vtb_switch \
	$(SWITCH_BUILD)/dep16/Vtb_depart

TEST_TARGETS += test-switch

.PHONY: test-switch test-switch-build
test-switch-build: $(SWITCH_BINS)

# Each run must print its PASS line; a crash, an assertion or a missing line fails.
test-switch: test-switch-build
	@for run in $(SWITCH_RUNS); do \
	  b=$${run%%:*}; s=$${run##*:}; log=$(SWITCH_BUILD)/$$(dirname $$b).$$s.log; \
	  $(SWITCH_BUILD)/$$b $(SWITCH_RUN) +verilator+seed+$$s +seed=$$s \
	    $(call cov_file,$(SWITCH_BUILD)/$$(dirname $$b).$$s.dat) >$$log 2>&1 || true; \
	  grep -v "^- \|^\[" $$log; \
	  grep -q "^PASS" $$log || { tail -20 $$log; exit 1; }; \
	done

$(SWITCH_BUILD)/parts/Vtb_parts: $(SWITCH_DIR)/tb_parts.sv $(SWITCH_RTL) $(SWITCH_CHK)
	@mkdir -p $(@D)
	$(VERILATOR) $(SWITCH_FLAGS) $(COV_FLAGS) --top-module tb_parts --Mdir $(@D) \
	  $(SWITCH_DIR)/tb_parts.sv $(SWITCH_RTL) $(SWITCH_CHK) >$(@D)/build.log 2>&1 || \
	  { cat $(@D)/build.log; exit 1; }

$(SWITCH_BUILD)/r%/Vtb_switch: $(SWITCH_DIR)/tb_switch.sv $(SWITCH_RTL) $(SWITCH_CHK)
	@mkdir -p $(@D)
	$(VERILATOR) $(SWITCH_FLAGS) $(COV_FLAGS) -GRADIX=$* --top-module tb_switch --Mdir $(@D) \
	  $(SWITCH_DIR)/tb_switch.sv $(SWITCH_RTL) $(SWITCH_CHK) >$(@D)/build.log 2>&1 || \
	  { cat $(@D)/build.log; exit 1; }

DEPART_RTL = $(RTL_DIR)/switch/rvr_depart.v $(RTL_DIR)/switch/rvr_depart_port.v

$(SWITCH_BUILD)/dep%/Vtb_depart: $(SWITCH_DIR)/tb_depart.sv $(DEPART_RTL)
	@mkdir -p $(@D)
	$(VERILATOR) $(SWITCH_FLAGS) $(if $(filter 64,$*),,$(COV_FLAGS)) -GRADIX=$* --top-module tb_depart --Mdir $(@D) \
	  $(SWITCH_DIR)/tb_depart.sv $(DEPART_RTL) >$(@D)/build.log 2>&1 || \
	  { cat $(@D)/build.log; exit 1; }

.PHONY: test-switch-r16
test-switch-r16: $(SWITCH_BUILD)/r16/Vtb_switch
	@log=$(SWITCH_BUILD)/r16.1.log; \
	$< $(SWITCH_RUN) +verilator+seed+1 +seed=1 $(call cov_file,$(SWITCH_BUILD)/r16.1.dat) >$$log 2>&1 || true; \
	grep -v "^- \|^\[" $$log; \
	grep -q "^PASS" $$log || { tail -20 $$log; exit 1; }

.PHONY: test-depart-r64
test-depart-r64: $(SWITCH_BUILD)/dep64/Vtb_depart
	@log=$(SWITCH_BUILD)/dep64.1.log; \
	$< $(SWITCH_RUN) +verilator+seed+1 +seed=1 >$$log 2>&1 || true; \
	grep -v "^- \|^\[" $$log; \
	grep -q "^PASS" $$log || { tail -20 $$log; exit 1; }

# Quicker subset for the mutant rows of the tile and its allocator: the parts test
# and the radix 4 tiles on one seed.
SWITCH_QUICK_RUNS := parts/Vtb_parts:1 r4/Vtb_switch:1

.PHONY: test-switch-quick test-switch-quick-build
test-switch-quick-build: $(SWITCH_BUILD)/parts/Vtb_parts $(SWITCH_BUILD)/r4/Vtb_switch

test-switch-quick: test-switch-quick-build
	@for run in $(SWITCH_QUICK_RUNS); do \
	  b=$${run%%:*}; s=$${run##*:}; log=$(SWITCH_BUILD)/$$(dirname $$b).$$s.log; \
	  $(SWITCH_BUILD)/$$b $(SWITCH_RUN) +verilator+seed+$$s +seed=$$s \
	    $(call cov_file,$(SWITCH_BUILD)/$$(dirname $$b).$$s.dat) >$$log 2>&1 || true; \
	  grep -v "^- \|^\[" $$log; \
	  grep -q "^PASS" $$log || { tail -20 $$log; exit 1; }; \
	done

# Proofs of the tile allocator at radix 4, outside TEST_TARGETS like the other proofs:
# exclusivity, lanes and credits, then the lane turns and their covers at TILE_DIM 2
# with two queues (formal-tile, in make formal). The row-pool head bound of the same
# wrapper takes abc pdr about half an hour of one core, so it has its own target
# outside CI (formal-long). formal-switch runs both. sby exits non-zero on a failed or
# undecided proof or an unreached cover.
FV_TURN_TASKS := turns cover

.PHONY: formal-switch formal-tile formal-long
formal-switch: formal-tile formal-long
	@echo "formal-switch: tile allocator, lane turns and row-pool head bound proved, turn covers reached"

formal-tile:
	@mkdir -p $(SWITCH_BUILD)
	TMPDIR=/tmp $(SBY) -f -d $(SWITCH_BUILD)/fv_tile_alloc $(SWITCH_DIR)/fv_tile_alloc.sby \
	  >$(SWITCH_BUILD)/fv_tile_alloc.log 2>&1 || \
	  { tail -20 $(SWITCH_BUILD)/fv_tile_alloc.log; echo "formal-tile: FAIL or undecided"; exit 1; }
	@grep -q '^PASS' $(SWITCH_BUILD)/fv_tile_alloc/status || { cat $(SWITCH_BUILD)/fv_tile_alloc/status; exit 1; }
	@for t in $(FV_TURN_TASKS); do \
	  TMPDIR=/tmp $(SBY) -f -d $(SWITCH_BUILD)/fv_tile_alloc_bound_$$t $(SWITCH_DIR)/fv_tile_alloc_bound.sby $$t \
	    >$(SWITCH_BUILD)/fv_tile_alloc_bound_$$t.log 2>&1 || \
	    { tail -20 $(SWITCH_BUILD)/fv_tile_alloc_bound_$$t.log; echo "formal-tile: $$t FAIL or undecided"; exit 1; }; \
	  grep -q '^PASS' $(SWITCH_BUILD)/fv_tile_alloc_bound_$$t/status || { cat $(SWITCH_BUILD)/fv_tile_alloc_bound_$$t/status; exit 1; }; \
	done
	@echo "formal-tile: tile allocator and lane turns proved, turn covers reached"

formal-long:
	@mkdir -p $(SWITCH_BUILD)
	TMPDIR=/tmp $(SBY) -f -d $(SWITCH_BUILD)/fv_tile_alloc_bound_bound $(SWITCH_DIR)/fv_tile_alloc_bound.sby bound \
	  >$(SWITCH_BUILD)/fv_tile_alloc_bound_bound.log 2>&1 || \
	  { tail -20 $(SWITCH_BUILD)/fv_tile_alloc_bound_bound.log; echo "formal-long: FAIL or undecided"; exit 1; }
	@grep -q '^PASS' $(SWITCH_BUILD)/fv_tile_alloc_bound_bound/status || \
	  { cat $(SWITCH_BUILD)/fv_tile_alloc_bound_bound/status; exit 1; }
	@echo "formal-long: row-pool head bound proved, $$(sed -n 's/.*Elapsed clock time \[H:MM:SS (secs)\]: //p' \
	  $(SWITCH_BUILD)/fv_tile_alloc_bound_bound.log | tail -1)"

# Age classes of the column arbiters (fv_column_age.sby): the service-order bound,
# proved by k-induction on rvr_arb alone at N = 2, 4 and 8 and on the row allocator at
# TILE_DIM 2, covers of the longest wait it allows on the arbiter at N = 4 and on the
# allocator at TILE_DIM 2, and a class 1 column request on the allocator at TILE_DIM 4.
# It runs in make formal.
FV_COLUMN_AGE_PROOFS := arb2 arb4 arb8 tile2
FV_COLUMN_AGE_COVERS := arbcover4 cover2 cover4

.PHONY: formal-column-age
formal-column-age:
	@mkdir -p $(SWITCH_BUILD)
	@for t in $(FV_COLUMN_AGE_PROOFS) $(FV_COLUMN_AGE_COVERS); do \
	  log=$(SWITCH_BUILD)/fv_column_age_$$t.log; \
	  TMPDIR=/tmp $(SBY) -f -d $(SWITCH_BUILD)/fv_column_age_$$t $(SWITCH_DIR)/fv_column_age.sby $$t \
	    >$$log 2>&1 || { tail -20 $$log; echo "formal-column-age: $$t FAIL or undecided"; exit 1; }; \
	  grep -q '^PASS' $(SWITCH_BUILD)/fv_column_age_$$t/status || { cat $(SWITCH_BUILD)/fv_column_age_$$t/status; exit 1; }; \
	  case " $(FV_COLUMN_AGE_PROOFS) " in *" $$t "*) \
	    grep -q 'successful proof by k-induction' $$log || { echo "formal-column-age: $$t not proved"; exit 1; };; esac; \
	  echo "formal-column-age $$t: pass, $$(sed -n 's/.*Elapsed clock time \[H:MM:SS (secs)\]: //p' $$log | tail -1)"; \
	done
