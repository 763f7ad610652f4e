# Route lookup unit test at radix 16 and 64
TEST_TARGETS += test-route

ROUTE_DIR := dv/unit/route
ROUTE_CONFIGS := r16 r64
ROUTE_RADIX_r16 := 16
ROUTE_PORT_r16 := 5
ROUTE_SEED_r16 := 11
ROUTE_RADIX_r64 := 64
ROUTE_PORT_r64 := 63
ROUTE_SEED_r64 := 64
ROUTE_RTL = $(RTL_DIR)/common/rvr_sram_sp.v $(RTL_DIR)/route/rvr_route_select.v \
  $(RTL_DIR)/route/rvr_route_tables.v $(RTL_DIR)/route/rvr_route.v
ROUTE_TB = dv/checkers/rvr_sram_sp_chk.sv dv/checkers/rvr_route_chk.sv $(ROUTE_DIR)/tb_route.sv
ROUTE_FLAGS = --binary --timing --assert -Wall -Wno-DECLFILENAME -j 2 \
  --x-assign unique --x-initial unique -I$(RTL_DIR)/include --top-module tb_route \
  $(RTL_DIR)/lint_waivers.vlt $(ROUTE_DIR)/tb_route.vlt

.PHONY: test-route test-route-build
test-route-build: $(ROUTE_CONFIGS:%=$(BUILD)/route/%/Vtb_route)

$(BUILD)/route/%/Vtb_route: $(ROUTE_RTL) $(ROUTE_TB) $(ROUTE_DIR)/tb_route.vlt
	@mkdir -p $(@D)
	$(VERILATOR) $(ROUTE_FLAGS) -GRADIX=$(ROUTE_RADIX_$*) -GPORT_ID=$(ROUTE_PORT_$*) --Mdir $(@D) \
	  $(ROUTE_RTL) $(ROUTE_TB) >$(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }

# random initial state in every flop and RAM word, on a fixed seed
test-route: test-route-build
	$(foreach c,$(ROUTE_CONFIGS),$(BUILD)/route/$(c)/Vtb_route +seed=$(ROUTE_SEED_$(c)) \
	  +verilator+seed+$(ROUTE_SEED_$(c)) +verilator+rand+reset+2 ;)
