# Top-level tests of rvr_router with link models, upper tester and scoreboard

TOP_BUILD := $(BUILD)/top
TOP_SEED ?= 1

# Unit checkers that carry their own bind into the router's units, so that their
# assertions also run under router traffic
TOP_UNIT_CHK := dv/checkers/rvr_ctrl_chk.sv dv/checkers/rvr_ctrl_cnt_chk.sv \
  dv/checkers/rvr_route_adapt_chk.sv dv/checkers/rvr_route_valiant_chk.sv \
  dv/checkers/rvr_reconf_chk.sv dv/checkers/rvr_reconf_count_chk.sv \
  dv/checkers/rvr_inport_session_chk.sv dv/checkers/rvr_inport_lane_chk.sv \
  dv/checkers/rvr_inport_segment_chk.sv
TOP_TB_SRC := dv/top/rvr_tb_pkg.sv dv/bfm/rvr_axil_master.sv dv/bfm/rvr_link_bfm.sv \
  dv/bfm/rvr_upper_tester.sv dv/checkers/rvr_router_chk.sv dv/checkers/rvr_tile_chk.sv \
  $(TOP_UNIT_CHK) \
  dv/checkers/rvr_link_order_chk.sv dv/top/rvr_tb_binds.sv dv/top/rvr_tb_top.sv
TOP_TB_DEP := $(TOP_TB_SRC) dv/top/rvr_tb_tests.svh dv/top/rvr_tb_tests_route.svh dv/top/rvr_tb_tests_ctrl.svh \
  dv/top/rvr_tb_tests_edge.svh dv/top/rvr_tb_tests_role.svh dv/top/rvr_tb_tests_reset.svh \
  dv/top/rvr_tb_tests_switch.svh dv/top/rvr_tb_tests_iface.svh dv/top/rvr_tb_tests_events.svh \
  dv/top/rvr_tb_tests_order.svh
TOP_LOOP_SRC := dv/top/rvr_tb_pkg.sv dv/bfm/rvr_link_bfm.sv dv/checkers/rvr_link_order_chk.sv \
  dv/top/rvr_tb_binds.sv dv/top/rvr_bfm_loop_tb.sv

# RADIX 4 and 16 run the regression, RADIX 64 a smoke test and the figures
TOP_RADIX_r4 := 4
TOP_BUF_r4 := 128
TOP_RADIX_r16 := 16
TOP_BUF_r16 := 128
TOP_RADIX_r64 := 64
TOP_BUF_r64 := 512
# RADIX 4 with the product buffer, for the single-VC reach at the 100 m round trip
TOP_RADIX_r4b512 := 4
TOP_BUF_r4b512 := 512
TOP_FLIST_r4b512 := r4

TOP_VFLAGS := --binary --timing --assert -x-assign unique -x-initial unique \
  --timescale 1ns/1ps -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC --build-jobs $(TOP_JOBS) \
  -MAKEFLAGS OPT_FAST=-O1 $(VL_OPT) -I$(RTL_DIR)/include -Idv/top
TOP_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED)

# RADIX 64 is verilated hierarchically. Every port and tile takes its number on
# tie-off inputs, so each block listed in rvr_hier.vlt is compiled once for all its
# instances. TOP_OPT_r64 is the C++ optimisation of this build alone.
# Verilator 5.052 skips the libraries of parameterized blocks in the final top-level
# run, and then verilates every block again inside the top-level model, unless that
# run is given a parameter file. We pass an empty one. The block wrappers treat every
# output as combinational, so the registered outputs make false loops (UNOPTFLAT).
# Verilator joins its C++ files into one per build job unless told otherwise, which
# gives compilers of several GB here, so the files are kept in groups of a few MB.
# The blocks are verilated and compiled TOP_JOBS_r64 at a time, but the model must
# run them on one thread, because the generated main starts only one.
TOP_OPT_r64 ?= -O1
TOP_EXTRA_r64 = --hierarchical --hierarchical-threads 1 --build-jobs $(TOP_JOBS_r64) \
  --output-groups 40 dv/top/rvr_hier.vlt --hierarchical-params-file $(TOP_BUILD)/r64/hier_params.v \
  -Wno-UNOPTFLAT -CFLAGS $(TOP_OPT_r64)

# RADIX 4 and 16 are verilated hierarchically as well, with the same blocks. The
# instrumented RADIX 16 build then keeps its largest process near 1 GB, where the flat
# build needed several, and the blocks compile side by side. Slow code stays at -O0.
top_hier = --hierarchical --hierarchical-threads 1 --output-groups 40 dv/top/rvr_hier.vlt \
  --hierarchical-params-file $(TOP_BUILD)/$(1)/hier_params.v -Wno-UNOPTFLAT
TOP_EXTRA_r4 = $(call top_hier,r4)
TOP_EXTRA_r16 = $(call top_hier,r16)

# The makes that Verilator starts for a hierarchical build inherit the job server of
# the make above, whatever --build-jobs says, so under make -j the block libraries
# were still built twice at once (see TOP_JOBS in the Makefile). Every build but the
# RADIX 64 one therefore runs them without MAKEFLAGS, one step at a time.
top_serial = env -u MAKEFLAGS -u MFLAGS
$(foreach b,r4 r16 r4b512 sweep,$(eval TOP_SERIAL_$(b) = $(top_serial)))

# In these two builds the blocks hold the router and the top-level model holds the
# testbench, whose C++ compiles three times faster at -O0. Its runs take about twice as
# long there, which costs less than the compile saves.
# Verilator hands one OPT_FAST to every make of the build, so it is passed unexpanded
# and each make picks -O0 or -O1 from its own VM_PREFIX. The single quotes keep the
# shell that Verilator starts make with from expanding it. Mutant copies stay at -O0.
TOP_SPLIT_OPT := -MAKEFLAGS "'OPT_FAST=\$$(if \$$(filter Vrvr_tb_top,\$$(VM_PREFIX)),-O0,-O1)'"
TOP_TB_OPT_r4 = $(if $(filter 1,$(MUTANT_COPY)),,$(TOP_SPLIT_OPT))
TOP_TB_OPT_r16 = $(TOP_TB_OPT_r4)

# The CI builds are instrumented for coverage, so that make coverage reads the runs of
# make test. Each run writes its data file beside its log.
# Every block of rvr_hier.vlt deletes its model, and the coverage counters in it, in
# its final block, and the main that --binary generates writes the data after the
# final blocks, from freed memory. The instrumented builds therefore take their main
# from dv/coverage/rvr_cov_main.cpp, which writes the data before the final blocks
# run (--cc --no-main after --binary keeps the build and the timing of --binary).
TOP_COV_MAIN = $(if $(COV_FLAGS),--cc --no-main $(CURDIR)/dv/coverage/rvr_cov_main.cpp)
TOP_COV_r4 = $(COV_FLAGS) $(TOP_COV_MAIN)
TOP_COV_r16 = $(COV_FLAGS) $(TOP_COV_MAIN)

# tests of rvr_tb_tests_ctrl.svh
TOP_CTRL_TESTS := regmap stats_drops stats_atomic crd_excess crd_linkdown epoch_mid \
  linkdrop_half remap_buffered reset_regs remap_chain remap_reuse remap_abort remap_drain \
  map_write_link_down role_change_c0 disable_only_route epoch_seen fence_input \
  role_disabled_input version_wrap epoch_late peer_rsv reroute_rate mode_reroute \
  role_change_load epoch_present c0_session peer_check fence_wrap session_flap role_commit \
  linkdown_pick peer_reset drop_disabled crc_cut remap_first_hold version_wrap4 \
  linkdrop_window
# tests of rvr_tb_tests_role.svh
TOP_ROLE_TESTS := role_again role_bound crd_round peer_walk peer_map_up peer_cmd_map
# tests of rvr_tb_tests_switch.svh
TOP_SWITCH_TESTS := vc_class_mix column_held
# tests of rvr_tb_tests_iface.svh
TOP_IFACE_TESTS := link_fall_credit link_fall_flit excess_irq excess_exact remap_walk
# tests of rvr_tb_tests_events.svh
TOP_EVENT_TESTS := bank_reuse bank_reuse_early framing_stream framing_cut framing_idle \
  bank_epoch_order epoch_rate epoch_mix
# tests of rvr_tb_tests_order.svh
TOP_ORDER_TESTS := bank_rewrite_order restamp_order own_id_order epoch_moved epoch_candidates \
  epoch_pair_rate
TOP_TESTS := regs basic random backpressure errors linkdrop reset contain reconfig \
  order_disable order_held single_flow single_vc row_shared_held adaptive valiant_off hint_values \
  misroute_dest reset_link_up $(TOP_CTRL_TESTS) $(TOP_ROLE_TESTS) $(TOP_SWITCH_TESTS) \
  $(TOP_IFACE_TESTS) $(TOP_EVENT_TESTS) $(TOP_ORDER_TESTS)

# Known failing tests, each listed in doc/known_issues.rst. They still run to a verdict
# and print their figures. Their failure is reported and does not stop the suite, but a
# crash or a time-out still fails it.
TOP_XFAIL :=
# CI runs every test of TOP_TESTS once at RADIX 4, where a run takes seconds, and the
# throughput figure over the same 20,000-cycle window. The RADIX 16 build takes about
# 14 minutes of processor time and its runs 15 more, which a two-core CI cannot give,
# so the tests of TOP_R16_TESTS run at RADIX 16 outside CI (test-top-r16): the figure
# runs, the random traffic and the tests whose outcome depends on the number of ports
# or tiles. The class 0 order tests are among them, because their ports lie in two
# switch rows at RADIX 4 and in one at RADIX 16. A test that cannot run at RADIX 4
# goes in TOP_R16_ONLY too. The RADIX 64 testbench takes far longer to compile, so its
# smoke test and the throughput figure run outside CI as well (top-r64, throughput).
TOP_R16_TESTS := adaptive reconfig random backpressure single_flow valiant_off contain \
  linkdrop role_change_load hint_values role_again role_bound crd_round peer_walk peer_map_up \
  remap_walk bank_epoch_order epoch_rate epoch_mix $(TOP_ORDER_TESTS)
TOP_R16_ONLY :=
TOP_R4_TESTS = $(filter-out $(TOP_R16_ONLY),$(TOP_TESTS))
$(if $(filter-out $(TOP_TESTS),$(TOP_R16_TESTS) $(TOP_R16_ONLY)), \
  $(error dv/top/top.mk: $(filter-out $(TOP_TESTS),$(TOP_R16_TESTS) $(TOP_R16_ONLY)) not in TOP_TESTS))
$(if $(TOP_R16_ONLY),$(error dv/top/top.mk: CI runs no RADIX 16 test, so TOP_R16_ONLY must stay empty))

# The longest runs lead, so that they start as soon as the build is done.
TOP_LONG := adaptive reconfig random
TOP_R16_RUNS = $(filter $(TOP_LONG),$(TOP_R16_TESTS)) \
  $(filter-out $(TOP_LONG),$(sort $(TOP_R16_TESTS) $(TOP_R16_ONLY)))
TOP_CI_RUNS = r4-throughput $(addprefix r4-,$(filter $(TOP_LONG),$(TOP_R4_TESTS)) \
  $(filter-out $(TOP_LONG),$(TOP_R4_TESTS)))

.PHONY: test-top test-top-r16 test-top-build test-top-loop latency throughput

TEST_TARGETS += test-top

top_bin = $(TOP_BUILD)/$(1)/Vrvr_tb_top

# The file lists name sources from the directory above RTL_DIR, so the list is
# rewritten with absolute paths for a build that runs from here.
TOP_RTL_ROOT = $(abspath $(RTL_DIR)/..)

$(TOP_BUILD)/%/Vrvr_tb_top: $(TOP_TB_DEP) dv/top/rvr_hier.vlt \
  $(wildcard $(RTL_DIR)/*/*.v $(RTL_DIR)/*/*.vh $(RTL_DIR)/*.f)
	@mkdir -p $(TOP_BUILD)/$*
	@: > $(TOP_BUILD)/$*/hier_params.v
	awk -v root=$(TOP_RTL_ROOT) '/^-I/ {print "-I" root "/" substr($$0, 3); next} \
	  NF {print root "/" $$0}' $(RTL_DIR)/rvr_router_$(or $(TOP_FLIST_$*),$*).f > $(TOP_BUILD)/$*/rtl.f
	$(TOP_SERIAL_$*) $(VERILATOR) $(TOP_VFLAGS) $(TOP_TB_OPT_$*) $(TOP_EXTRA_$*) $(TOP_COV_$*) -Mdir $(TOP_BUILD)/$* --top-module rvr_tb_top \
	  -GRADIX=$(TOP_RADIX_$*) -GBUF_FLITS=$(TOP_BUF_$*) $(RTL_DIR)/lint_waivers.vlt \
	  -f $(TOP_BUILD)/$*/rtl.f $(TOP_TB_SRC) > $(TOP_BUILD)/$*/build.log 2>&1 \
	  || { tail -40 $(TOP_BUILD)/$*/build.log; exit 1; }

$(TOP_BUILD)/loop/Vrvr_bfm_loop_tb: $(TOP_LOOP_SRC)
	@mkdir -p $(TOP_BUILD)/loop
	$(VERILATOR) $(TOP_VFLAGS) -Mdir $(TOP_BUILD)/loop --top-module rvr_bfm_loop_tb \
	  $(TOP_LOOP_SRC) > $(TOP_BUILD)/loop/build.log 2>&1 \
	  || { tail -40 $(TOP_BUILD)/loop/build.log; exit 1; }

test-top-build: $(call top_bin,r4) $(TOP_BUILD)/loop/Vrvr_bfm_loop_tb

.PHONY: top-r64 throughput-r16 reconfig-r64
top-r64: top-run-r64-basic

# the 20-operation reconfiguration script at RADIX 64, outside CI
reconfig-r64: top-run-r64-reconfig

# link model self-test, back to back
test-top-loop: $(TOP_BUILD)/loop/Vrvr_bfm_loop_tb
	$< $(TOP_RUN_FLAGS) > $(TOP_BUILD)/loop/run.log 2>&1 || { tail -20 $(TOP_BUILD)/loop/run.log; exit 1; }
	@grep -q '^PASS' $(TOP_BUILD)/loop/run.log
	@echo "top loop: PASS"

# one run per build and test: top-run-r16-random runs +TEST=random on the RADIX 16 binary
define top_run_rule
top-run-$(1)-%: $(call top_bin,$(1))
	@rc=0; $$< $$(TOP_RUN_FLAGS) +TEST=$$* +SCRIPT=dv/tests/cases/reconfig_$$(or $$(TOP_FLIST_$(1)),$(1)).txt \
	  $$(call cov_file,$$(TOP_BUILD)/$(1)-$$*.dat) \
	  > $$(TOP_BUILD)/$(1)-$$*.log 2>&1 || rc=$$$$?; \
	if [ $$$$rc -ne 0 ] || ! grep -q '^PASS' $$(TOP_BUILD)/$(1)-$$*.log; then \
	  grep -m 12 -E 'ERROR|Error|FAIL|Fatal' $$(TOP_BUILD)/$(1)-$$*.log; \
	  grep -E '^$$*:' $$(TOP_BUILD)/$(1)-$$*.log || true; \
	  if echo " $$(TOP_XFAIL) " | grep -q " $$* " && \
	    grep -q -E '^($$*:|FAIL: |ERROR: [0-9]+ errors, stopping)' $$(TOP_BUILD)/$(1)-$$*.log; then \
	    echo "top $(1) $$*: FAIL, known issue (log $$(TOP_BUILD)/$(1)-$$*.log)"; exit 0; fi; \
	  echo "top $(1) $$*: FAIL (log $$(TOP_BUILD)/$(1)-$$*.log)"; exit 1; fi; \
	grep -E '^(latency|throughput|reconfig|$$*):' $$(TOP_BUILD)/$(1)-$$*.log || true; \
	if echo " $$(TOP_XFAIL) " | grep -q " $$* "; then \
	  echo "top $(1) $$*: PASS, but listed as a known failure (TOP_XFAIL)"; else \
	  echo "top $(1) $$*: PASS"; fi
endef
$(foreach b,r4 r16 r64 r4b512 sweep,$(eval $(call top_run_rule,$(b))))

test-top: test-top-loop $(addprefix top-run-,$(TOP_CI_RUNS))
	@echo "test-top: $(words $(TOP_CI_RUNS)) runs and the link model self-test passed"

# the RADIX 16 set, outside CI
test-top-r16: top-run-r16-throughput $(addprefix top-run-r16-,$(TOP_R16_RUNS))
	@echo "test-top-r16: $(words $(TOP_R16_RUNS) throughput) runs passed"

# measured figures: latency on the RADIX 16 build, throughput on RADIX 64
latency: $(call top_bin,r16)
	$< $(TOP_RUN_FLAGS) +TEST=basic > $(TOP_BUILD)/latency.log 2>&1 || true
	@grep -E '^latency:' $(TOP_BUILD)/latency.log || { echo "latency: no figure"; exit 1; }
	@grep -q '^PASS' $(TOP_BUILD)/latency.log || { grep -m 5 ERROR $(TOP_BUILD)/latency.log; exit 1; }

# the same on the RADIX 64 build, outside CI
.PHONY: latency-r64
latency-r64: $(call top_bin,r64)
	$< $(TOP_RUN_FLAGS) +TEST=basic > $(TOP_BUILD)/latency-r64.log 2>&1 || true
	@grep -E '^latency:' $(TOP_BUILD)/latency-r64.log || { echo "latency: no figure"; exit 1; }
	@grep -q '^PASS' $(TOP_BUILD)/latency-r64.log || { grep -m 5 ERROR $(TOP_BUILD)/latency-r64.log; exit 1; }

throughput: $(call top_bin,r64)
	$< $(TOP_RUN_FLAGS) +TEST=throughput > $(TOP_BUILD)/throughput.log 2>&1 || true
	@grep -E '^throughput:' $(TOP_BUILD)/throughput.log || { echo "throughput: no figure"; exit 1; }
	@grep -q '^PASS' $(TOP_BUILD)/throughput.log || { grep -m 5 ERROR $(TOP_BUILD)/throughput.log; exit 1; }

# the same measurement on the RADIX 16 build, which CI runs
throughput-r16: $(call top_bin,r16)
	$< $(TOP_RUN_FLAGS) +TEST=throughput > $(TOP_BUILD)/throughput-r16.log 2>&1 || true
	@grep -E '^throughput:' $(TOP_BUILD)/throughput-r16.log || { echo "throughput: no figure"; exit 1; }
	@grep -q '^PASS' $(TOP_BUILD)/throughput-r16.log || { grep -m 5 ERROR $(TOP_BUILD)/throughput-r16.log; exit 1; }

# single-VC rate at the 100 m credit round trip with the product's 512-flit buffer,
# with every VC reserved at the next router and with only the measured one
.PHONY: single-vc single-vc-rsv1
single-vc: top-run-r4b512-single_vc
single-vc-rsv1: top-run-r4b512-single_vc_rsv1

# adaptive-routing figure: RADIX 16 (also part of test-top) and RADIX 64 outside CI
.PHONY: adaptive adaptive-r64
adaptive: top-run-r16-adaptive
adaptive-r64: top-run-r64-adaptive

# Seed sweep, outside CI. Every test of SWEEP_TESTS runs once on every seed of
# SWEEP_SEEDS, two at a time with make -j2, on a RADIX 4 build that is not
# instrumented for coverage and has every checker bound as in CI. A run passes when it
# prints PASS, exits with status 0 and logs no assertion message or error. A run is
# made again only when the binary is newer than its verdict file, so a stopped sweep
# goes on where it left off. One run again: make TOP_SEED=17 top-run-sweep-random.
TOP_RADIX_sweep := 4
TOP_BUF_sweep := 128
TOP_FLIST_sweep := r4
TOP_EXTRA_sweep = $(call top_hier,sweep)
TOP_TB_OPT_sweep = $(TOP_TB_OPT_r4)

# The default tests draw their traffic from the seed. Many directed tests
# (c0_session, session_flap and fence_wrap among them) run the same stimulus on every
# seed, so there the seed varies only the random initial state.
SWEEP_TESTS ?= random backpressure linkdrop reconfig role_change_load drop_disabled
SWEEP_SEEDS ?= $(shell seq 2 101)
SWEEP_OUT = $(TOP_BUILD)/sweep-runs
SWEEP_RUNS = $(foreach s,$(SWEEP_SEEDS),$(foreach t,$(SWEEP_TESTS),$(t).$(s)))

.PHONY: sweep-top
$(SWEEP_OUT)/%.res: $(call top_bin,sweep)
	@mkdir -p $(SWEEP_OUT)
	@test=$(basename $*); seed=$(patsubst .%,%,$(suffix $*)); log=$(SWEEP_OUT)/$*.log; rc=0; \
	$< +verilator+rand+reset+2 +verilator+seed+$$seed +TEST=$$test \
	  +SCRIPT=dv/tests/cases/reconfig_r4.txt > $$log 2>&1 || rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q '^PASS' $$log && ! grep -q -E '%Error|%Warning|ERROR' $$log; then \
	  verdict=PASS; else verdict=FAIL; fi; \
	echo "$$test $$seed $$verdict rc $$rc $$(grep -o -E '[0-9]+ cycles$$' $$log | tail -1)" > $@.tmp; \
	mv $@.tmp $@; \
	echo "sweep $$test seed $$seed: $$verdict"

# Seeds that once failed, kept as directed runs. Both reconfig seeds caught the
# model costing decisions with the old VC map during a remap walk. The linkdrop
# seeds caught the link model expecting a counted drop for a one-flit packet that
# the router sent whole in the cycle after its link fell.
SWEEP_KEEP_RECONFIG := 38 50
SWEEP_KEEP_LINKDROP := 82 99 131 141 174 183
.PHONY: sweep-keep
sweep-keep:
	$(MAKE) sweep-top SWEEP_TESTS=reconfig SWEEP_SEEDS="$(SWEEP_KEEP_RECONFIG)"
	$(MAKE) sweep-top SWEEP_TESTS=linkdrop SWEEP_SEEDS="$(SWEEP_KEEP_LINKDROP)"

# Any failed run fails the sweep.
sweep-top: $(SWEEP_RUNS:%=$(SWEEP_OUT)/%.res)
	@cat $^ > $(SWEEP_OUT)/summary.txt
	@for t in $(SWEEP_TESTS); do \
	  echo "sweep $$t: $$(grep -c "^$$t .* PASS " $(SWEEP_OUT)/summary.txt || true) of" \
	    "$$(grep -c "^$$t " $(SWEEP_OUT)/summary.txt) runs pass"; done
	@if grep -q ' FAIL ' $(SWEEP_OUT)/summary.txt; then \
	  grep ' FAIL ' $(SWEEP_OUT)/summary.txt | while read test seed rest; do \
	    echo "sweep FAIL $$test seed $$seed: $$(grep -m 1 -E '%Error|ERROR|FAIL' \
	      $(SWEEP_OUT)/$$test.$$seed.log) (log $(SWEEP_OUT)/$$test.$$seed.log)"; done; \
	  exit 1; fi
	@echo "sweep-top: $(words $(SWEEP_RUNS)) runs passed"
