# SymbiYosys proofs at radix 4 and the same properties as bound checkers in Verilator.
# Not part of TEST_TARGETS; run with make formal.

FORMAL_DIR := dv/formal
FORMAL_OUT = $(abspath $(BUILD))/formal
SBY ?= sby

# sby file and task of every run: proofs, bounded checks and reachability covers
FORMAL_PROOFS := arb-n4 arb-n8 arb-cover outport-alloc outport-cover outport_link-prove \
  outport_link-cover inport_credit-prove inport_credit-cover reconf-prove reconf-cover

.PHONY: formal formal-proofs formal-sva $(FORMAL_PROOFS:%=formal-%)

formal: formal-proofs formal-sva
	@echo "formal: $(words $(FORMAL_PROOFS)) sby runs passed, bound checkers passed in simulation"

formal-proofs: $(FORMAL_PROOFS:%=formal-%)

# sby exits non-zero on a failed or undecided proof; the status file must also say PASS.
$(FORMAL_PROOFS:%=formal-%): formal-%:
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

# The proved properties run again as bound checkers in the unit testbenches of the
# output and input ports, with their own test lists. The arbiter checker binds into
# both.
FORMAL_SVA_OUT = $(FORMAL_OUT)/sva
FORMAL_ARB_CHK := dv/checkers/rvr_fv_arb_chk.sv
FORMAL_OUTPORT_CHK := $(FORMAL_ARB_CHK) dv/checkers/rvr_fv_outport_chk.sv
FORMAL_INPORT_CHK := $(FORMAL_ARB_CHK) dv/checkers/rvr_fv_inport_credit_chk.sv

.PHONY: formal-sva-outport formal-sva-inport formal-sva-reconf
formal-sva: formal-sva-outport formal-sva-inport formal-sva-reconf

# The quiesce bound runs as a_quiesce_bound in the reconfiguration unit test, which
# binds rvr_reconf_chk.
formal-sva-reconf: test-reconf
	@echo "formal-sva reconf: a_quiesce_bound held in the unit test"

# The unit fragments are read after this one, so their variables are used in recipes
# only, and every run builds its own testbench.
formal-sva-outport:
	@[ -n "$(OUTPORT_RADICES)" ] && [ -n "$(OUTPORT_TESTS)" ] && [ -n "$(OUTPORT_TB)" ] || \
	  { echo "formal-sva-outport: the output port test fragment is missing"; exit 1; }
	@for r in $(OUTPORT_RADICES); do \
	  dir=$(FORMAL_SVA_OUT)/outport/r$$r; mkdir -p $$dir; \
	  $(VERILATOR) $(OUTPORT_FLAGS) -GRADIX=$$r --Mdir $$dir $(OUTPORT_RTL) $(OUTPORT_TB) \
	    $(FORMAL_OUTPORT_CHK) >$$dir/build.log 2>&1 || { cat $$dir/build.log; exit 1; }; \
	  for t in $(OUTPORT_TESTS); do \
	    name=$${t%%:*}; seed=$${t#*:}; [ "$$seed" = "$$t" ] && seed=1; log=$$dir/$$name-$$seed.log; \
	    $$dir/Vtb_outport +test=$$name +seed=$$seed +verilator+seed+$$seed \
	      +verilator+rand+reset+2 >$$log 2>&1 || { cat $$log; exit 1; }; \
	    grep -q "^PASS $$name" $$log || { cat $$log; exit 1; }; \
	    echo "formal-sva outport r$$r $$name seed $$seed: pass"; \
	  done; \
	done

formal-sva-inport:
	@[ -n "$(INPORT_RUNS)" ] && [ -n "$(INPORT_TB)" ] || \
	  { echo "formal-sva-inport: the input port test fragment is missing"; exit 1; }
	@dir=$(FORMAL_SVA_OUT)/inport; mkdir -p $$dir; \
	$(VERILATOR) $(INPORT_FLAGS) --Mdir $$dir $(INPORT_RTL) $(INPORT_TB) $(FORMAL_INPORT_CHK) \
	  >$$dir/build.log 2>&1 || { cat $$dir/build.log; exit 1; }; \
	for run in $(INPORT_RUNS); do \
	  name=$${run%%:*}; seed=$${run##*:}; log=$$dir/$$name.$$seed.log; \
	  $$dir/Vtb_inport +TEST=$$name +verilator+seed+$$seed +verilator+rand+reset+2 >$$log 2>&1 || \
	    { tail -30 $$log; echo "formal-sva inport: $$name seed $$seed failed"; exit 1; }; \
	  grep -q "^PASS" $$log || { tail -30 $$log; exit 1; }; \
	  echo "formal-sva inport $$name seed $$seed: pass"; \
	done
