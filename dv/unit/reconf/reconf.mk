# Reconfiguration controller unit test at radix 4, with its bound checker. The RTL is
# linted whole by make lint, so the testbench build leaves out the lint and style warnings.
TEST_TARGETS += test-reconf

RECONF_DIR := dv/unit/reconf
RECONF_RTL = $(RTL_DIR)/reconf/rvr_reconf.v
RECONF_TB = dv/checkers/rvr_reconf_chk.sv $(RECONF_DIR)/tb_reconf.sv
COUNT_RTL = $(RTL_DIR)/reconf/rvr_reconf_count.v
COUNT_TB = dv/checkers/rvr_reconf_count_chk.sv $(RECONF_DIR)/tb_reconf_count.sv
RECONF_FLAGS = --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style -j $(VL_JOBS) $(VL_OPT) \
  --x-assign unique --x-initial unique -I$(RTL_DIR)/include --top-module tb_reconf \
  $(RTL_DIR)/lint_waivers.vlt

.PHONY: test-reconf test-reconf-build
test-reconf-build: $(BUILD)/reconf/Vtb_reconf $(BUILD)/reconf_count/Vtb_reconf_count

$(BUILD)/reconf/Vtb_reconf: $(RECONF_RTL) $(RECONF_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(RECONF_FLAGS) $(COV_FLAGS) --Mdir $(@D) $(RECONF_RTL) $(RECONF_TB) \
	  >$(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }

$(BUILD)/reconf_count/Vtb_reconf_count: $(COUNT_RTL) $(COUNT_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(subst tb_reconf,tb_reconf_count,$(RECONF_FLAGS)) --Mdir $(@D) $(COUNT_RTL) $(COUNT_TB) \
	  >$(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }

# random initial state in every flop, on a fixed seed
test-reconf: test-reconf-build
	@$(BUILD)/reconf/Vtb_reconf +verilator+seed+3 +verilator+rand+reset+2 \
	  $(call cov_file,$(BUILD)/reconf/run.dat) \
	  >$(BUILD)/reconf/run.log 2>&1 || { tail -30 $(BUILD)/reconf/run.log; exit 1; }
	@grep -q '^PASS reconf' $(BUILD)/reconf/run.log || { grep -m 20 -E 'ERROR|FAIL|Assert' \
	  $(BUILD)/reconf/run.log; exit 1; }
	@echo "reconf: PASS"
	@$(BUILD)/reconf_count/Vtb_reconf_count +verilator+seed+5 +verilator+rand+reset+2 \
	  >$(BUILD)/reconf_count/run.log 2>&1 || { tail -30 $(BUILD)/reconf_count/run.log; exit 1; }
	@grep -q '^PASS reconf_count' $(BUILD)/reconf_count/run.log || { grep -m 20 -E \
	  'ERROR|FAIL|Assert' $(BUILD)/reconf_count/run.log; exit 1; }
	@echo "reconf_count: PASS"
