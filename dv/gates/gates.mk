# Gate-level checks of the radix-4 router netlist from the OpenROAD flow, outside CI

GATES_OUT = $(abspath $(BUILD))/gates
GATES_NETLIST = $(abspath $(BUILD))/syn/results/asap7/rvr_router/r4/1_2_yosys.v
GATES_PARAMS = RADIX 4 BUF_FLITS 128
GATES_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATES_MACROS = $(wildcard $(RTL_DIR)/common/asap7/*.v)
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: gates gates-synth gates-top gates-reset

gates: gates-top gates-reset
	@echo "gates: the radix-4 netlist passed the basic top-level test and left reset with every control output known"

# The hierarchy is kept, as for the large units of make synth: a flat run of the
# radix-4 router held 4.4 GB and had not finished mapping after 30 minutes. The
# units are black boxes in the router's make synth run, and not here.
gates-synth: $(GATES_NETLIST)

$(GATES_NETLIST): $(wildcard $(RTL_DIR)/*/*.v $(RTL_DIR)/*/*.vh) syn/config.mk syn/constraint.sdc | flow-home
	$(call orfs,r4,rvr_router,$(GATES_PARAMS)) synth SYNTH_HIERARCHICAL=1 SYNTH_BLACKBOXES=

# The standard cells are simulated from the functions of their Liberty views, which
# Yosys turns into Verilog modules. Only the slow-corner views are read, as the
# functions are the same at every corner. Yosys drops a cell whose function it cannot
# read (the clock gates), so the netlist must not use one (models.ok).
$(GATES_OUT)/cells.v: dv/gates/reset_pins.awk | flow-home
	@mkdir -p $(GATES_OUT)/lib
	@test -n "$(wildcard $(GATES_LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)" || \
	  { echo "gates: no ASAP7 Liberty files in $(GATES_LIB_DIR)"; exit 1; }
	for lib in $(wildcard $(GATES_LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*); do \
	  case $$lib in *.gz) zcat $$lib;; *) cat $$lib;; esac \
	    > $(GATES_OUT)/lib/$$(basename $$lib .gz); done
	TMPDIR=/tmp yosys -q -l $(GATES_OUT)/cells.log -p "$(foreach l,$(notdir \
	  $(patsubst %.gz,%,$(wildcard $(GATES_LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*))),\
	  read_liberty -ignore_miss_func $(GATES_OUT)/lib/$(l);) write_verilog -noattr $(GATES_OUT)/liberty.v"
	awk -f dv/gates/reset_pins.awk $(GATES_OUT)/liberty.v > $@

# The netlist module is renamed, and dv/gates/rvr_router.v wraps it with the ports
# and parameters of the RTL top level.
$(GATES_OUT)/netlist.v: $(GATES_NETLIST)
	@mkdir -p $(GATES_OUT)
	sed 's/^module rvr_router(/module rvr_router_gates(/' $< > $@
	@grep -q '^module rvr_router_gates(' $@ || { echo "gates: no rvr_router module in $<"; exit 1; }

# Every cell type of the netlist must have a model with a body.
$(GATES_OUT)/models.ok: dv/gates/cell_check.awk $(GATES_OUT)/netlist.v $(GATES_OUT)/cells.v $(GATES_MACROS)
	awk -v netlist=$(GATES_OUT)/netlist.v -f $< $(filter-out $<,$^) | tee $(GATES_OUT)/models.log
	@touch $@

# The unit checkers bind to RTL modules and signals that the netlist does not have, so
# only the router checker and the scoreboard run on it.
GATES_TB_SRC = $(filter-out $(TOP_UNIT_CHK) dv/checkers/rvr_tile_chk.sv,$(TOP_TB_SRC))

# The netlist is split at the units, the modules of the netlist that its top module
# instantiates (dv/gates/split_units.awk). Both checks read the split, so a change of
# hierarchy reaches them with no list to update.
GATES_UNITS = $(GATES_OUT)/units
$(GATES_UNITS)/units.txt: dv/gates/split_units.awk $(GATES_OUT)/netlist.v
	rm -rf $(GATES_UNITS)
	awk -v top=rvr_router_gates -v out=$(GATES_UNITS) -f $< $(GATES_OUT)/netlist.v \
	  $(GATES_OUT)/netlist.v || { rm -rf $(GATES_UNITS); exit 1; }

# Peak memory and wall time of the builds and runs, where GNU time is installed
gates_time = $(if $(wildcard /usr/bin/time),/usr/bin/time -v -o $(1))

# basic traffic with the scoreboard, on the netlist in Verilator
# Flat, the radix-4 netlist held Verilator at 13.6 GB for 20 minutes with no C++
# written, and a --hierarchical build was killed at 9.3 GB in its first run, which
# still reads every unit. Each unit is therefore verilated alone into a library of its
# own (--lib-create), and the top-level build reads only the units' wrappers. These
# are the libraries that a hierarchical build makes for its blocks.
GATES_LIB_VFLAGS = --cc --build --build-jobs $(VL_JOBS) -x-assign unique -x-initial unique \
  -MAKEFLAGS OPT_FAST=-O1 $(VL_OPT) -Wno-fatal -Wno-lint -Wno-style
GATES_TOP_VFLAGS = $(TOP_VFLAGS) $(TOP_SPLIT_OPT) -Wno-fatal -Wno-lint -Wno-style

$(GATES_OUT)/top/units.ok: $(GATES_OUT)/models.ok $(GATES_UNITS)/units.txt $(GATES_OUT)/cells.v \
  $(GATES_MACROS)
	@rm -rf $(GATES_OUT)/top
	@mkdir -p $(GATES_OUT)/top
	for source in $(GATES_UNITS)/vunit*.v; do \
	  unit=$$(basename $$source .v); unit=$${unit#vunit}; \
	  mkdir -p $(GATES_OUT)/top/u$$unit; \
	  $(top_serial) $(call gates_time,$(GATES_OUT)/top/u$$unit.time) $(VERILATOR) $(GATES_LIB_VFLAGS) \
	    --lib-create rvr_gates_unit_$$unit --top-module rvr_gates_unit_$$unit \
	    -Mdir $(GATES_OUT)/top/u$$unit $$source $(GATES_OUT)/cells.v $(GATES_MACROS) \
	    > $(GATES_OUT)/top/u$$unit.log 2>&1 || { tail -20 $(GATES_OUT)/top/u$$unit.log; exit 1; }; \
	done
	@touch $@

$(GATES_OUT)/top/Vrvr_tb_top: $(GATES_OUT)/top/units.ok $(TOP_TB_DEP) dv/gates/rvr_router.v
	$(top_serial) $(call gates_time,$(GATES_OUT)/top/build.time) $(VERILATOR) $(GATES_TOP_VFLAGS) \
	  -Mdir $(GATES_OUT)/top --top-module rvr_tb_top -GRADIX=4 -GBUF_FLITS=128 \
	  dv/gates/rvr_router.v $(GATES_UNITS)/vtop.v $(GATES_OUT)/cells.v $(GATES_MACROS) \
	  $(GATES_OUT)/top/u*/rvr_gates_unit_*.sv $(GATES_TB_SRC) \
	  $(GATES_OUT)/top/u*/librvr_gates_unit_*.a > $(GATES_OUT)/top/build.log 2>&1 || \
	  { tail -40 $(GATES_OUT)/top/build.log; exit 1; }

gates-top: $(GATES_OUT)/top/Vrvr_tb_top
	$(call gates_time,$(GATES_OUT)/top-basic.time) $< $(TOP_RUN_FLAGS) +TEST=basic \
	  > $(GATES_OUT)/top-basic.log 2>&1 || \
	  { grep -m 12 -E 'ERROR|Error|FAIL|Fatal' $(GATES_OUT)/top-basic.log; exit 1; }
	@grep -q '^PASS' $(GATES_OUT)/top-basic.log || \
	  { grep -m 12 -E 'ERROR|Error|FAIL|Fatal' $(GATES_OUT)/top-basic.log; exit 1; }
	@grep -E '^(latency|basic):' $(GATES_OUT)/top-basic.log || true
	@cat $(GATES_OUT)/top/u*.time $(GATES_OUT)/top/build.time $(GATES_OUT)/top-basic.time 2>/dev/null | \
	  awk -F': ' '/Command being timed/ {n++} /Elapsed/ {split($$2, t, ":"); \
	  s = t[1] * 60 + t[2]; if (t[3] != "") s = s * 60 + t[3]; wall[n] = s} \
	  /Maximum resident/ {rss[n] = $$2} END {if (n == 0) exit; \
	  for (i = 1; i < n - 1; i++) {w += wall[i]; if (rss[i] > m) m = rss[i]} \
	  printf "gates-top: unit libraries %d s, largest %.1f GB; top-level build %d s, %.1f GB; run %d s, %.1f GB\n", \
	  w, m / 1048576, wall[n - 1], rss[n - 1] / 1048576, wall[n], rss[n] / 1048576}'  || true
	@echo "gates-top: basic PASS on the radix-4 netlist"

# reset from X, in Icarus, unit by unit
# The whole netlist does not fit in Icarus here (16.7 GB and still compiling). The top
# module runs with every unit on a stub that replays the unit's recorded outputs, and
# each unit runs alone on the inputs that the top level recorded, until the traces stop
# changing (dv/gates/reset_units.sh). The reset pins of the flops are checked as well.
GATES_ROUNDS ?= 12
# The unit runs of a round go GATES_JOBS at a time. An input port takes the most
# memory (doc/timing.rst, Gate level), so set it from free memory.
GATES_JOBS ?= 1
GATES_IVFLAGS = -g2012 -DRVR_GATES_RESET_PINS -I$(RTL_DIR)/include

$(GATES_OUT)/cells_unit.v: dv/gates/reset_pins.awk $(GATES_OUT)/cells.v
	awk -v top=rvr_gates_unit_tb -f $< $(GATES_OUT)/liberty.v > $@

$(GATES_UNITS)/top.vvp: dv/gates/rvr_gates_reset_tb.v dv/gates/rvr_router.v dv/gates/rvr_gates_trace.v \
  $(GATES_OUT)/models.ok $(GATES_UNITS)/units.txt $(GATES_OUT)/cells.v $(GATES_MACROS)
	$(IVERILOG) $(GATES_IVFLAGS) -s rvr_gates_reset_tb -o $@ dv/gates/rvr_gates_reset_tb.v \
	  dv/gates/rvr_router.v $(GATES_UNITS)/top.v $(GATES_UNITS)/stubs.v dv/gates/rvr_gates_trace.v \
	  $(GATES_OUT)/cells.v $(GATES_MACROS) > $(GATES_UNITS)/top-build.log 2>&1 || \
	  { tail -20 $(GATES_UNITS)/top-build.log; exit 1; }

# One build per distinct unit, each of its instances then runs on its own trace. The
# units are known only after the split, so a make of its own builds them, and make -j
# builds that many at once.
$(GATES_UNITS)/unit%.vvp: $(GATES_UNITS)/unit%.f dv/gates/rvr_gates_unit_tb.v \
  dv/gates/rvr_gates_trace.v $(GATES_OUT)/cells_unit.v $(GATES_MACROS)
	$(call gates_time,$(GATES_UNITS)/unit$*.time) $(IVERILOG) $(GATES_IVFLAGS) \
	  -s rvr_gates_unit_tb -o $@ dv/gates/rvr_gates_unit_tb.v $(GATES_UNITS)/unit$*.v \
	  $$(cat $<) dv/gates/rvr_gates_trace.v $(GATES_OUT)/cells_unit.v $(GATES_MACROS) \
	  > $(GATES_UNITS)/unit$*-build.log 2>&1 || { tail -20 $(GATES_UNITS)/unit$*-build.log; exit 1; }

$(GATES_UNITS)/units.ok: $(GATES_UNITS)/units.txt dv/gates/rvr_gates_unit_tb.v dv/gates/rvr_gates_trace.v \
  $(GATES_OUT)/cells_unit.v $(GATES_MACROS)
	$(MAKE) --no-print-directory $$(awk '{print "$(GATES_UNITS)/unit" $$2 ".vvp"}' $< | sort -u)
	@touch $@

gates-reset: $(GATES_UNITS)/top.vvp $(GATES_UNITS)/units.ok
	VVP=$(VVP) dv/gates/reset_units.sh $(GATES_UNITS) $(GATES_ROUNDS) $(GATES_JOBS) | \
	  tee $(GATES_UNITS)/reset.log
