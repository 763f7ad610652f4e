# RAM wrappers and reset synchronizer, flop build and ASAP7 macro build
TEST_TARGETS += test-wrappers

WRAPPERS_DIR := dv/unit/wrappers
WRAPPERS_TB = $(WRAPPERS_DIR)/sram_lane.sv $(WRAPPERS_DIR)/rf_lane.sv \
  $(WRAPPERS_DIR)/tb_wrappers.sv dv/checkers/rvr_sram_sp_chk.sv dv/checkers/rvr_rf_1r1w_chk.sv
WRAPPERS_RTL = $(RTL_DIR)/common/rvr_sram_sp.v $(RTL_DIR)/common/rvr_rf_1r1w.v \
  $(RTL_DIR)/common/rvr_reset_sync.v
WRAPPERS_MACROS = $(wildcard $(RTL_DIR)/common/asap7/*.v)
WRAPPERS_FLAGS = --binary --timing --assert -Wall -Wno-DECLFILENAME -j $(VL_JOBS) $(VL_OPT) \
  --x-assign unique --x-initial unique \
  --top-module tb_wrappers $(RTL_DIR)/lint_waivers.vlt

.PHONY: test-wrappers test-wrappers-build
test-wrappers-build: $(BUILD)/wrappers/flop/Vtb_wrappers $(BUILD)/wrappers/asap7/Vtb_wrappers

$(BUILD)/wrappers/flop/Vtb_wrappers: $(WRAPPERS_TB) $(WRAPPERS_RTL)
	@mkdir -p $(@D)
	$(VERILATOR) $(WRAPPERS_FLAGS) $(COV_FLAGS) --Mdir $(@D) $(WRAPPERS_RTL) $(WRAPPERS_TB) >$(@D)/build.log 2>&1 || \
	  { cat $(@D)/build.log; exit 1; }

$(BUILD)/wrappers/asap7/Vtb_wrappers: $(WRAPPERS_TB) $(WRAPPERS_RTL) $(WRAPPERS_MACROS)
	@mkdir -p $(@D)
	$(VERILATOR) $(WRAPPERS_FLAGS) $(COV_FLAGS) +define+RVR_ASAP7 --Mdir $(@D) $(WRAPPERS_RTL) \
	  $(WRAPPERS_MACROS) $(WRAPPERS_TB) >$(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }

test-wrappers: test-wrappers-build
	$(BUILD)/wrappers/flop/Vtb_wrappers +verilator+seed+1 $(call cov_file,$(BUILD)/wrappers/flop/run.dat)
	$(BUILD)/wrappers/asap7/Vtb_wrappers +verilator+seed+1 $(call cov_file,$(BUILD)/wrappers/asap7/run.dat)
