# OpenROAD flow runs, outside CI. The whole radix-64 router is too large for one
# synthesis run, so make synth takes each unit of R64_UNITS alone at the product sizes
# (radix 64, 512-flit buffers, parameters from the Makefile). make pnr lays out each
# block of PNR_UNITS at radix 16 with 128-flit buffers. Both read syn/config.mk and
# syn/constraint.sdc, and results go to $(BUILD)/syn/<variant>.

SYN_WORK = $(abspath $(BUILD))/syn
SYNTH_UNITS ?= $(R64_UNITS)

PNR_UNITS ?= rvr_inport rvr_tile rvr_outport
PNR_PARAMS_rvr_router = RADIX 16 BUF_FLITS 128
PNR_PARAMS_rvr_inport = RADIX 16 BUF_FLITS 128
PNR_PARAMS_rvr_tile = RADIX 16
PNR_PARAMS_rvr_outport = RADIX 16

# $(call orfs,variant,design,parameters)
orfs = $(MAKE) -C $(FLOW_HOME) --no-print-directory \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) FLOW_VARIANT=$(1) \
  DESIGN_NAME=$(2) RVR_PARAMS="$(3)" RVR_RTL=$(abspath $(RTL_DIR)) \
  RVR_FLIST=$(abspath $(RTL_DIR))/$(TOP)_$(1).f

.PHONY: flow-home $(R64_UNITS:%=synth-%)
flow-home:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME does not point at the OpenROAD flow"; exit 1; }

synth: $(SYNTH_UNITS:%=synth-%)
	syn/report.sh $(SYN_WORK) r64 $(SYNTH_UNITS)

# Units run one flow each and can run in parallel (make -j).
$(R64_UNITS:%=synth-%): synth-%: flow-home
	$(call orfs,r64,$*,$(subst =, ,$(R64_PARAMS_$*))) synth
	$(call orfs,r64,$*,$(subst =, ,$(R64_PARAMS_$*))) run \
	  RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=1_3_timing

pnr: $(PNR_UNITS:%=pnr-%)

pnr-%: flow-home
	@test -n "$(PNR_PARAMS_$*)" || { echo "pnr: no PNR_PARAMS_$* in syn/flow.mk"; exit 1; }
	$(call orfs,r16,$*,$(PNR_PARAMS_$*)) finish
	syn/report.sh $(SYN_WORK) r16 $*
