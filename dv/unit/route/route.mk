# Route lookup unit test at radix 16 and 64, and the adaptive selection test at radix 16 and 64
TEST_TARGETS += test-route

ROUTE_DIR := dv/unit/route
ROUTE_CONFIGS := r16 r64
ROUTE_RADIX_r16 := 16
ROUTE_PORT_r16 := 5
ROUTE_SEED_r16 := 11
ROUTE_RADIX_r64 := 64
ROUTE_PORT_r64 := 63
ROUTE_SEED_r64 := 64
ADAPT_CONFIGS := r16 r64
ADAPT_RADIX_r16 := 16
ADAPT_SEED_r16 := 3
ADAPT_RADIX_r64 := 64
ADAPT_SEED_r64 := 7
ROUTE_RTL = $(RTL_DIR)/common/rvr_sram_sp.v $(RTL_DIR)/route/rvr_route_least.v \
  $(RTL_DIR)/route/rvr_route_adapt.v $(RTL_DIR)/route/rvr_route_valiant.v \
  $(RTL_DIR)/route/rvr_route_tables.v $(RTL_DIR)/route/rvr_route.v
ROUTE_CHK = dv/checkers/rvr_sram_sp_chk.sv dv/checkers/rvr_route_chk.sv \
  dv/checkers/rvr_route_adapt_chk.sv dv/checkers/rvr_route_valiant_chk.sv
ROUTE_TB = $(ROUTE_CHK) $(ROUTE_DIR)/tb_route.sv
ADAPT_RTL = $(ROUTE_RTL) $(RTL_DIR)/route/rvr_route_bcast.v $(RTL_DIR)/inport/rvr_inport_hint.v \
  $(RTL_DIR)/outport/rvr_outport_occ.v
ADAPT_TB = $(ROUTE_CHK) dv/checkers/rvr_inport_hint_chk.sv $(ROUTE_DIR)/tb_adapt.sv
ROUTE_FLAGS = --binary --timing --assert -Wall -Wno-DECLFILENAME -j $(VL_JOBS) $(VL_OPT) \
  --x-assign unique --x-initial unique -I$(RTL_DIR)/include $(RTL_DIR)/lint_waivers.vlt \
  $(ROUTE_DIR)/tb_route.vlt

.PHONY: test-route test-route-build
test-route-build: $(ROUTE_CONFIGS:%=$(BUILD)/route/%/Vtb_route) \
  $(ADAPT_CONFIGS:%=$(BUILD)/route/adapt-%/Vtb_adapt)

$(BUILD)/route/%/Vtb_route: $(ROUTE_RTL) $(ROUTE_TB) $(ROUTE_DIR)/tb_route.vlt
	@mkdir -p $(@D)
	$(VERILATOR) $(ROUTE_FLAGS) $(if $(filter r64,$*),$(UNIT_R64_OPT),$(COV_FLAGS)) --top-module tb_route \
	  -GRADIX=$(ROUTE_RADIX_$*) \
	  -GPORT_ID=$(ROUTE_PORT_$*) --Mdir $(@D) \
	  $(ROUTE_RTL) $(ROUTE_TB) >$(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }

$(BUILD)/route/adapt-%/Vtb_adapt: $(ADAPT_RTL) $(ADAPT_TB) $(ROUTE_DIR)/tb_route.vlt
	@mkdir -p $(@D)
	$(VERILATOR) $(ROUTE_FLAGS) $(if $(filter r64,$*),$(UNIT_R64_OPT),$(COV_FLAGS)) --top-module tb_adapt \
	  -GRADIX=$(ADAPT_RADIX_$*) --Mdir $(@D) \
	  $(ADAPT_RTL) $(ADAPT_TB) >$(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }

# One target per radix, each running the route lookup and the adaptive selection test,
# so that both radices run side by side and a mutant row builds only the one that
# catches it. Random initial state in every flop and RAM word, on a fixed seed.
test-route: $(ROUTE_CONFIGS:%=test-route-%)

$(ROUTE_CONFIGS:%=test-route-%-build): test-route-%-build: $(BUILD)/route/%/Vtb_route \
  $(BUILD)/route/adapt-%/Vtb_adapt

$(ROUTE_CONFIGS:%=test-route-%): test-route-%: test-route-%-build
	$(BUILD)/route/$*/Vtb_route +seed=$(ROUTE_SEED_$*) +verilator+seed+$(ROUTE_SEED_$*) \
	  +verilator+rand+reset+2 $(call cov_file,$(BUILD)/route/$*/run.dat)
	$(BUILD)/route/adapt-$*/Vtb_adapt +seed=$(ADAPT_SEED_$*) +verilator+seed+$(ADAPT_SEED_$*) \
	  +verilator+rand+reset+2 $(call cov_file,$(BUILD)/route/adapt-$*/run.dat)
