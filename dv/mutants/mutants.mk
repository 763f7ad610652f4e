# Single runs of the unit testbenches, so that a mutant row runs only the shortest test
# that kills it. Each target's -build target builds only the binary it runs.

.PHONY: mt-route16 mt-route16-build mt-adapt16 mt-adapt16-build

# mt-inport-NAME.SEED: one test of tb_inport
mt-inport-%-build: $(BUILD)/inport/Vtb_inport ;

mt-inport-%: $(BUILD)/inport/Vtb_inport
	$< +TEST=$(basename $*) +verilator+seed+$(patsubst .%,%,$(suffix $*)) +verilator+rand+reset+2 \
	  >$(BUILD)/inport/mt-$*.log 2>&1 || { tail -20 $(BUILD)/inport/mt-$*.log; exit 1; }

# mt-outport4-NAME.SEED: one test of tb_outport at RADIX 4
mt-outport4-%-build: $(BUILD)/outport/r4/Vtb_outport ;

mt-outport4-%: $(BUILD)/outport/r4/Vtb_outport
	$< +test=$(basename $*) +seed=$(patsubst .%,%,$(suffix $*)) \
	  +verilator+seed+$(patsubst .%,%,$(suffix $*)) +verilator+rand+reset+2 \
	  >$(BUILD)/outport/r4/mt-$*.log 2>&1 || { tail -20 $(BUILD)/outport/r4/mt-$*.log; exit 1; }
	grep -q "^PASS $(basename $*)" $(BUILD)/outport/r4/mt-$*.log

# mt-switch-BINARY.SEED: one seed of tb_parts (parts) or of the RADIX 4 tiles (r4)
mt-switch-parts.%-build: $(BUILD)/switch/parts/Vtb_parts ;
mt-switch-r4.%-build: $(BUILD)/switch/r4/Vtb_switch ;

mt-switch-parts.%: $(BUILD)/switch/parts/Vtb_parts
	$< $(SWITCH_RUN) +verilator+seed+$* +seed=$* >$(BUILD)/switch/mt-parts.$*.log 2>&1 || true
	grep -q "^PASS" $(BUILD)/switch/mt-parts.$*.log || { tail -20 $(BUILD)/switch/mt-parts.$*.log; exit 1; }

mt-switch-r4.%: $(BUILD)/switch/r4/Vtb_switch
	$< $(SWITCH_RUN) +verilator+seed+$* +seed=$* >$(BUILD)/switch/mt-r4.$*.log 2>&1 || true
	grep -q "^PASS" $(BUILD)/switch/mt-r4.$*.log || { tail -20 $(BUILD)/switch/mt-r4.$*.log; exit 1; }

# the route lookup and the adaptive selection tests at RADIX 16, each alone
mt-route16-build: $(BUILD)/route/r16/Vtb_route
mt-adapt16-build: $(BUILD)/route/adapt-r16/Vtb_adapt

mt-route16: mt-route16-build
	$(BUILD)/route/r16/Vtb_route +seed=$(ROUTE_SEED_r16) +verilator+seed+$(ROUTE_SEED_r16) \
	  +verilator+rand+reset+2

mt-adapt16: mt-adapt16-build
	$(BUILD)/route/adapt-r16/Vtb_adapt +seed=$(ADAPT_SEED_r16) +verilator+seed+$(ADAPT_SEED_r16) \
	  +verilator+rand+reset+2

# mt-top4-NAME: one top-level test on the RADIX 4 testbench
mt-top4-%-build: $(BUILD)/top/r4/Vrvr_tb_top ;

mt-top4-%: $(BUILD)/top/r4/Vrvr_tb_top
	$< $(TOP_RUN_FLAGS) +TEST=$* >$(BUILD)/top/mt-r4-$*.log 2>&1 \
	  || { grep -m 12 -E 'ERROR|FAIL|Fatal' $(BUILD)/top/mt-r4-$*.log; exit 1; }
	@grep -q '^PASS' $(BUILD)/top/mt-r4-$*.log
