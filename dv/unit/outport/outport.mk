# Output port unit test, built at RADIX 4 and 16
TEST_TARGETS += test-outport

OUTPORT_DIR := dv/unit/outport
OUTPORT_RADICES := 4 16
OUTPORT_TESTS := latency crdfall shared tie linkdown stream contend reset crdstep crdmeet followlast holdrise followfair turns lastrace sharedrace grantfall mapmove random:1 random:2 random:3 random:6 flaps:4 flaps:5 flaps:7
OUTPORT_RTL = $(RTL_DIR)/common/rvr_arb.v $(RTL_DIR)/common/rvr_pool.v $(RTL_DIR)/common/rvr_rf_1r1w.v \
  $(wildcard $(RTL_DIR)/outport/*.v)
OUTPORT_TB = $(OUTPORT_DIR)/tb_outport.sv dv/checkers/rvr_outport_chk.sv \
  $(wildcard dv/checkers/rvr_arb_chk.sv dv/checkers/rvr_pool_chk.sv) \
  dv/checkers/rvr_fv_arb_chk.sv dv/checkers/rvr_fv_outport_chk.sv
OUTPORT_FLAGS = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(VL_JOBS) $(VL_OPT) \
  -x-assign unique -x-initial unique -I$(RTL_DIR)/include --top-module tb_outport

.PHONY: test-outport test-outport-build
test-outport-build: $(OUTPORT_RADICES:%=$(BUILD)/outport/r%/Vtb_outport)

$(BUILD)/outport/r%/Vtb_outport: $(OUTPORT_RTL) $(OUTPORT_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(OUTPORT_FLAGS) $(COV_FLAGS) -GRADIX=$* --Mdir $(@D) $(OUTPORT_RTL) $(OUTPORT_TB) \
	  >$(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }

# One target per radix, so that the two run side by side and a mutant row builds only
# the radix that catches it. Every run must end with PASS; an assertion, a check or
# the watchdog stops it first.
test-outport: $(OUTPORT_RADICES:%=test-outport-r%)

$(OUTPORT_RADICES:%=test-outport-r%-build): test-outport-r%-build: $(BUILD)/outport/r%/Vtb_outport

$(OUTPORT_RADICES:%=test-outport-r%): test-outport-r%: test-outport-r%-build
	@for t in $(OUTPORT_TESTS); do \
	  name=$${t%%:*}; seed=$${t#*:}; [ "$$seed" = "$$t" ] && seed=1; \
	  log=$(BUILD)/outport/r$*/$$name-$$seed.log; \
	  $(BUILD)/outport/r$*/Vtb_outport +test=$$name +seed=$$seed +verilator+seed+$$seed \
	    +verilator+rand+reset+2 $(call cov_file,$(BUILD)/outport/r$*/$$name-$$seed.dat) \
	    >$$log 2>&1 || { cat $$log; exit 1; }; \
	  grep -q "^PASS $$name" $$log || { cat $$log; exit 1; }; \
	  echo "outport r$* $$name seed $$seed: $$(grep -E '^PASS' $$log)"; \
	done
