# Input port unit testbench
TEST_TARGETS += test-inport

INPORT_DIR := dv/unit/inport
INPORT_BUILD = $(BUILD)/inport
INPORT_TB = $(INPORT_DIR)/inport_tb_pkg.sv $(INPORT_DIR)/tb_inport.sv dv/checkers/rvr_inport_chk.sv dv/checkers/rvr_inport_lane_chk.sv \
  dv/checkers/rvr_inport_session_chk.sv dv/checkers/rvr_inport_segment_chk.sv \
  dv/checkers/rvr_fv_arb_chk.sv dv/checkers/rvr_fv_inport_credit_chk.sv dv/checkers/rvr_fv_inport_lane_chk.sv \
  dv/checkers/rvr_fv_inport_order_chk.sv
INPORT_RTL = $(wildcard $(RTL_DIR)/inport/*.v) $(wildcard $(RTL_DIR)/route/*.v) \
  $(RTL_DIR)/common/rvr_arb.v $(RTL_DIR)/common/rvr_sram_sp.v $(RTL_DIR)/common/rvr_rf_1r1w.v
# The testbench's test process becomes one coroutine of about 300,000 lines, which
# g++ took 761 s of processor time to compile at -Os and 57 s at -O0. The runs take
# about three seconds in all, so the whole model is compiled at -O0.
INPORT_FLAGS = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(VL_JOBS) $(VL_OPT) \
  -MAKEFLAGS OPT_FAST=-O0 \
  -x-assign unique -x-initial unique --timescale 1ns/1ps --top-module tb_inport \
  -I$(RTL_DIR)/include -I$(RTL_DIR)/inport -I$(INPORT_DIR)

# test name and seed
INPORT_RUNS := smoke:1 random:1 random:2 random:3 bank:1 forced:1 forced:2 early_hdr:1 crc:1 crc:2 overflow:1 \
  fill:1 link_flap:1 advert:1 localhop:1 reroute:1 reroute:2 reset:1 reset_up:1 rate:1 version_wrap:1 remap_fence:1 reroute_rate:1 session:1 \
  session_full:1 fence_wrap:1 vc_mix:1 c0_bank_step:1 c0_bank_free:1

.PHONY: test-inport test-inport-build
test-inport-build: $(INPORT_BUILD)/Vtb_inport

$(INPORT_BUILD)/Vtb_inport: $(INPORT_TB) $(INPORT_RTL) $(INPORT_DIR)/inport_tests.svh
	@mkdir -p $(@D)
	$(VERILATOR) $(INPORT_FLAGS) $(COV_FLAGS) --Mdir $(@D) $(INPORT_RTL) $(INPORT_TB) >$(@D)/build.log 2>&1 || \
	  { cat $(@D)/build.log; exit 1; }

test-inport: test-inport-build
	@for run in $(INPORT_RUNS); do \
	  name=$${run%%:*}; seed=$${run##*:}; \
	  $(INPORT_BUILD)/Vtb_inport +TEST=$$name +verilator+seed+$$seed +verilator+rand+reset+2 \
	    $(call cov_file,$(INPORT_BUILD)/$$name.$$seed.dat) \
	    >$(INPORT_BUILD)/$$name.$$seed.log 2>&1 || { tail -30 $(INPORT_BUILD)/$$name.$$seed.log; \
	    echo "test-inport: $$name seed $$seed failed"; exit 1; }; \
	  grep -h "^PASS\|bank conflict\|forced bank\|zero-load\|CRC outcome\|single flow\|version wrap\|remap fence\|session fence\|session queue full\|re-route rate\|lane gate\|class 0 step\|bank-free" $(INPORT_BUILD)/$$name.$$seed.log; \
	done
