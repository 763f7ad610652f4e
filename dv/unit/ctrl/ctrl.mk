# Control plane unit test at radix 4 and 64
TEST_TARGETS += test-ctrl

CTRL_DIR := dv/unit/ctrl
CTRL_CONFIGS := r4 r64
CTRL_RADIX_r4 := 4
CTRL_BUF_r4 := 128
CTRL_SEED_r4 := 7
CTRL_RADIX_r64 := 64
CTRL_BUF_r64 := 512
CTRL_SEED_r64 := 64
CTRL_RTL = $(RTL_DIR)/ctrl/rvr_ctrl_skid.v $(RTL_DIR)/ctrl/rvr_ctrl_axil.v \
  $(RTL_DIR)/ctrl/rvr_ctrl_regs.v $(RTL_DIR)/ctrl/rvr_ctrl_ports.v \
  $(RTL_DIR)/ctrl/rvr_ctrl_tables.v $(RTL_DIR)/ctrl/rvr_ctrl_link.v \
  $(RTL_DIR)/ctrl/rvr_ctrl_stats.v $(RTL_DIR)/ctrl/rvr_ctrl_cnt_bank.v \
  $(RTL_DIR)/ctrl/rvr_ctrl_counters.v $(RTL_DIR)/common/rvr_rf_1r1w.v $(RTL_DIR)/ctrl/rvr_ctrl.v
CTRL_TB = dv/bfm/rvr_axil_master.sv dv/checkers/rvr_ctrl_chk.sv dv/checkers/rvr_ctrl_cnt_chk.sv \
  $(CTRL_DIR)/tb_ctrl.sv
CTRL_FLAGS = --binary --timing --assert -Wall -Wno-DECLFILENAME -Wno-UNUSEDPARAM -j $(VL_JOBS) $(VL_OPT) \
  --x-assign unique --x-initial unique -I$(RTL_DIR)/include -I$(CTRL_DIR) --top-module tb_ctrl \
  $(RTL_DIR)/lint_waivers.vlt $(CTRL_DIR)/tb_ctrl.vlt

.PHONY: test-ctrl test-ctrl-build
test-ctrl-build: $(BUILD)/ctrl/r4/Vtb_ctrl

$(BUILD)/ctrl/%/Vtb_ctrl: $(CTRL_RTL) $(CTRL_TB) $(CTRL_DIR)/tb_ctrl_counters.svh $(CTRL_DIR)/tb_ctrl.vlt
	@mkdir -p $(@D)
	$(VERILATOR) $(CTRL_FLAGS) $(if $(filter r64,$*),$(UNIT_R64_OPT),$(COV_FLAGS)) -GRADIX=$(CTRL_RADIX_$*) \
	  -GBUF_FLITS=$(CTRL_BUF_$*) --Mdir $(@D) \
	  $(CTRL_RTL) $(CTRL_TB) >$(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }

# One target per configuration, so that both run side by side and a mutant row builds
# only the one that catches it. Random initial state in every flop, on a fixed seed.
# CI runs radix 4. The radix 64 build and run take about five minutes of processor
# time, so test-ctrl-r64 runs outside CI, and CI lints and elaborates the control
# plane at radix 64.
test-ctrl: test-ctrl-r4

$(CTRL_CONFIGS:%=test-ctrl-%-build): test-ctrl-%-build: $(BUILD)/ctrl/%/Vtb_ctrl

$(CTRL_CONFIGS:%=test-ctrl-%): test-ctrl-%: test-ctrl-%-build
	$(BUILD)/ctrl/$*/Vtb_ctrl +seed=$(CTRL_SEED_$*) +verilator+seed+$(CTRL_SEED_$*) \
	  +verilator+rand+reset+2 $(call cov_file,$(BUILD)/ctrl/$*/run.dat)
