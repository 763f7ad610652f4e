# SymbiYosys proofs at radix 4 and the same properties as bound checkers in Verilator.
# Not part of TEST_TARGETS; run with make formal. The row-pool head bound of the tile
# allocator (formal-long in dv/unit/switch/switch.mk) and the runs of FORMAL_SLOW take
# minutes each and run outside CI.

FORMAL_DIR := dv/formal
FORMAL_OUT = $(abspath $(BUILD))/formal
SBY ?= sby

# sby file and task of every run: proofs, bounded checks and reachability covers
FORMAL_PROOFS := arb-n4 arb-n8 arb-cover outport-alloc outport-cover outport_link-prove \
  outport_link-cover inport_credit-prove inport_credit-cover reconf-prove reconf-cover \
  quiesce-prove quiesce-cover pool-prove pool-cover pool-prove_pop pool-cover_pop \
  inport_lane-prove inport_lane-cover inport_order-prove inport_order-cover

# A whole turn of the route version is 259 steps deep, so its cover takes seven to ten
# minutes of one core.
FORMAL_SLOW := inport_order-cover_turn

.PHONY: formal formal-proofs formal-sva $(FORMAL_PROOFS:%=formal-%) $(FORMAL_SLOW:%=formal-%)

formal: formal-proofs formal-sva formal-tile formal-column-age
	@echo "formal: $(words $(FORMAL_PROOFS)) sby runs, the tile allocator proofs and the column arbiter age classes passed, bound checkers passed in simulation; the row-pool head bound and $(FORMAL_SLOW) are not run here (make formal-long $(FORMAL_SLOW:%=formal-%))"

formal-proofs: $(FORMAL_PROOFS:%=formal-%)

# sby exits non-zero on a failed or undecided proof; the status file must also say PASS.
$(FORMAL_PROOFS:%=formal-%) $(FORMAL_SLOW:%=formal-%): formal-%:
	@mkdir -p $(FORMAL_OUT)
	@TMPDIR=/tmp $(SBY) -f -d $(FORMAL_OUT)/$* $(FORMAL_DIR)/$(firstword $(subst -, ,$*)).sby \
	  $(lastword $(subst -, ,$*)) >$(FORMAL_OUT)/$*.log 2>&1 || \
	  { tail -20 $(FORMAL_OUT)/$*.log; echo "formal $*: FAIL or undecided"; exit 1; }
	@grep -q '^PASS' $(FORMAL_OUT)/$*/status || { cat $(FORMAL_OUT)/$*/status; exit 1; }
	@cfg=$(FORMAL_OUT)/$*/config.sby; mode=$$(awk '$$1 == "mode" {print $$2}' $$cfg); \
	depth=$$(awk '$$1 == "depth" {print $$2}' $$cfg); \
	case $$mode in \
	  prove) grep -q 'successful proof by k-induction\|returned pass' $(FORMAL_OUT)/$*.log || exit 1; \
	    result="proved, unbounded";; \
	  bmc) result="no failure in $$depth cycles (bounded)";; \
	  cover) result="every cover reached within $$depth cycles";; \
	  *) echo "formal $*: unknown mode $$mode"; exit 1;; \
	esac; \
	echo "formal $*: $$result, $$(sed -n 's/.*Elapsed clock time \[H:MM:SS (secs)\]: //p' \
	  $(FORMAL_OUT)/$*.log | tail -1)"

# The proved properties run again as concurrent SVA in Verilator. Their bound checkers
# are compiled into the unit testbenches of the output and input ports, so every run of
# test-outport and test-inport checks them, and one build serves both targets.
.PHONY: formal-sva-outport formal-sva-inport formal-sva-reconf formal-sva-pool
formal-sva: formal-sva-outport formal-sva-inport formal-sva-reconf formal-sva-pool

# The quiesce bound runs as a_quiesce_bound in the reconfiguration unit test, which
# binds rvr_reconf_chk.
formal-sva-reconf: test-reconf
	@echo "formal-sva reconf: a_quiesce_bound held in the unit test"

formal-sva-outport: test-outport
	@echo "formal-sva outport: bound checkers passed in every test-outport run"

formal-sva-inport: test-inport
	@echo "formal-sva inport: bound checkers passed in every test-inport run"

# The pool properties run in rvr_pool_chk, bound to every pool of the output port and
# tile testbenches.
formal-sva-pool: test-outport test-switch
	@echo "formal-sva pool: rvr_pool_chk held in every test-outport and test-switch run"
