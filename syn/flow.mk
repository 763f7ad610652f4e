# OpenROAD flow runs, outside CI. The whole radix-64 router is too large for one
# synthesis run, so make synth takes each unit of SYNTH_UNITS alone at the product
# sizes (radix 64, 512-flit buffers) and then the top level with those units as black
# boxes, timed against the Liberty models that the unit runs write. make synth-parts
# runs the sub-blocks of SYNTH_PARTS alone. make pnr lays out every unit at radix 16
# with 128-flit buffers, whole or as parts and glue. All read syn/config.mk and
# syn/constraint.sdc, and results go to $(BUILD)/syn/<variant>.

SYN_WORK = $(abspath $(BUILD))/syn
# The per-output route counts sit at the top level, but they are a unit here, because
# synthesized flat with the glue they made up nearly all of it and held it above 7 GB.
SYNTH_UNITS ?= $(R64_UNITS) rvr_reconf rvr_reconf_count rvr_route_bcast
SYNTH_TOP := rvr_router
SYNTH_PARTS ?= rvr_tile_alloc rvr_pool rvr_route rvr_inport_buf rvr_inport_lists \
  rvr_inport_ingress rvr_inport_credit rvr_ctrl_counters rvr_outport_vcalloc
SYNTH_ALL := $(SYNTH_UNITS) $(SYNTH_PARTS)

# parameters of every synthesized block, as name=value pairs
$(foreach u,$(R64_UNITS),$(eval SYN_PARAMS_$(u) := $(R64_PARAMS_$(u))))
SYN_PARAMS_rvr_reconf := RADIX=64
SYN_PARAMS_rvr_reconf_count := RADIX=64
SYN_PARAMS_rvr_route_bcast := RADIX=64
SYN_PARAMS_rvr_router := RADIX=64 BUF_FLITS=512
SYN_PARAMS_rvr_tile_alloc := TILE_DIM=8 TILE_BITS=3
SYN_PARAMS_rvr_pool := DEPTH=64 QUEUES=12 DATA_BITS=512 SIDE_BITS=11 BYPASS=0
SYN_PARAMS_rvr_route := RADIX=64 PORT_ID=63
SYN_PARAMS_rvr_ctrl_counters := RADIX=64
SYN_PARAMS_rvr_outport_vcalloc := TILE_DIM=8
$(foreach b,buf lists ingress credit,$(eval SYN_PARAMS_rvr_inport_$(b) := RADIX=64 BUF_FLITS=512))

# Units that repeat a sub-block many times keep their hierarchy through synthesis,
# so that ABC maps each distinct module once. Flat runs of the tile, input port and
# departure network had not finished mapping after 90 minutes.
SYN_HIER := SYNTH_HIERARCHICAL=1
SYN_FLOW_rvr_tile := $(SYN_HIER)
SYN_FLOW_rvr_inport := $(SYN_HIER)
SYN_FLOW_rvr_outport := $(SYN_HIER)
SYN_FLOW_rvr_depart := $(SYN_HIER)
SYN_FLOW_rvr_ctrl := $(SYN_HIER)

# The top level keeps every unit as a black box, so only its own wiring and glue are
# synthesized, and the paths between units are timed with OpenSTA through the units'
# models (syn/top_timing.tcl).
SYN_FLOW_rvr_router := SYNTH_BLACKBOXES="$(SYNTH_UNITS)"
SYN_MODELS = $(foreach u,$(SYNTH_UNITS),$(SYN_WORK)/results/asap7/$(u)/r64/$(u)_$(1).lib)


# make pnr lays out the units of at most 40,000 cells whole (PNR_WHOLE), and each larger
# unit (PNR_SPLIT_UNITS) as its parts, each laid out as a macro, and its glue, which is
# the rest of the unit laid out with those macros placed in it. Smallest first, as the
# layouts run one at a time.
PNR_WHOLE ?= rvr_route_bcast rvr_reconf
PNR_SPLIT_UNITS ?= rvr_depart rvr_ctrl rvr_tile rvr_outport rvr_inport
PNR_PARAMS_rvr_router = RADIX 16 BUF_FLITS 128
PNR_PARAMS_rvr_inport = RADIX 16 BUF_FLITS 128
PNR_PARAMS_rvr_ctrl = RADIX 16 BUF_FLITS 128
$(foreach u,rvr_tile rvr_outport rvr_depart rvr_route_bcast rvr_reconf,\
  $(eval PNR_PARAMS_$(u) = RADIX 16))

# Parts of the units too large to lay out whole, at their radix-16 sizes and smallest
# first. A part is a module of the unit, named by its module unless PNR_DESIGN_<part>
# gives the module. The tile's row pools and the output port's column pools are both
# rvr_pool, with the sideband of each unit and no bypass in either.
PNR_PARTS ?= rvr_inport_list_c123 rvr_inport_list_c0 rvr_inport_fence rvr_depart_port \
  rvr_inport_order_vc rvr_inport_credit rvr_outport_credit rvr_outport_vcstate rvr_ctrl_cnt_bank \
  rvr_tile_alloc_columns rvr_tile_alloc_pool rvr_inport_ingress rvr_ctrl_ports \
  rvr_pool_row rvr_inport_buf rvr_ctrl_stats rvr_pool_column rvr_outport_vcalloc rvr_route
PNR_DESIGN_rvr_pool_row = rvr_pool
PNR_DESIGN_rvr_pool_column = rvr_pool
PNR_PARAMS_rvr_pool_row = DEPTH 64 QUEUES 12 DATA_BITS 512 SIDE_BITS 10 BYPASS 0 POP_STAGE 1
PNR_PARAMS_rvr_pool_column = DEPTH 64 QUEUES 12 DATA_BITS 512 SIDE_BITS 16 BYPASS 0
# The pools' macros sat 2 um from the die edge, where the row pool's second attempt
# stopped with 251 global-route overflows at its output pins, and the column pool's
# third attempt passed 82 on to the detailed router, after which the incremental
# global routing of the repair ran for over 30 minutes. Both pools keep 6 um channels
# around their macros, as a glue does, on a die with room for them. The row pool's
# third attempt, still with the 2 um gap, left 4,970 violations after the first pass
# of detailed routing.
PNR_FLOW_rvr_pool_column = MACRO_PLACE_HALO="6 6" CORE_UTILIZATION=35
PNR_FLOW_rvr_pool_row = $(PNR_FLOW_rvr_pool_column)
PNR_PARAMS_rvr_tile_alloc = TILE_DIM 4 TILE_BITS 2 QUEUES 12 QUEUE_BITS 4 QL_BITS 4 \
  POOL_FLITS 64 POOL_RSV 5
# The row allocator is laid out as its column module and one pool module, which is
# the same module in every pool of the tile.
PNR_PARAMS_rvr_tile_alloc_columns = $(PNR_PARAMS_rvr_tile_alloc)
PNR_PARAMS_rvr_tile_alloc_pool = TILE_DIM 4 TILE_BITS 2 QUEUES 12 QUEUE_BITS 4 QL_BITS 4
PNR_PARAMS_rvr_outport_vcalloc = TILE_DIM 4
# As a macro, routed up to M5, the allocator met the 20 ps margin after the clock tree
# and lost 27 ps to the routes, ending at -7 ps, so its repair aims further past zero.
PNR_FLOW_rvr_outport_vcalloc = SETUP_SLACK_MARGIN=60
PNR_PARAMS_rvr_ctrl_cnt_bank = BANK_PORTS 4 SLOTS 19 SLOT_BITS 5 PRE_BITS 9 INC_BITS 3
$(foreach p,rvr_depart_port rvr_ctrl_counters rvr_ctrl_stats rvr_ctrl_ports rvr_inport_order_vc \
  rvr_route,$(eval PNR_PARAMS_$(p) = RADIX 16))
$(foreach p,rvr_inport_buf rvr_inport_ingress rvr_inport_credit rvr_inport_lists \
  rvr_inport_fence,$(eval PNR_PARAMS_$(p) = RADIX 16 BUF_FLITS 128))

# The list manager's lists are parts of their own, one run for the 12 ordered lists of
# class 0 and one for the 48 lists of classes 1 to 3, and so are its 12 remap fences.
# The two kinds are one module, but each is a macro with its own LEF master and models,
# so each run reads a stub of its kind's name with one list of that kind
# (syn/rvr_inport_list_<kind>.v), and the list takes the stub's name (syn/kind.tcl).
$(foreach k,c0 c123,\
  $(eval PNR_PARAMS_rvr_inport_list_$(k) = RADIX 16 BUF_FLITS 128)\
  $(eval PNR_FLOW_rvr_inport_list_$(k) = RVR_STUB=$(abspath syn/rvr_inport_list_$(k).v)))

# The output port's VC state and credit unit are parts of their own. The credit unit
# has no parameter.
PNR_PARAMS_rvr_outport_vcstate = TILE_DIM 4
PNR_PARAMS_rvr_outport_credit =

# The glue of a unit is the unit with its parts as black boxes, so that the parts and
# the glue together are the unit. It is synthesized flat, because the flow cannot weigh
# a black box when it decides which hierarchy to keep. A layout of it needs an abstract
# of every part, so only a glue that names its part runs in PNR_MACROS_<glue> has one.
PNR_GLUE ?= rvr_depart_glue rvr_ctrl_glue rvr_outport_glue rvr_tile_glue rvr_inport_glue
PNR_BOXES_rvr_depart = rvr_depart_port
PNR_BOXES_rvr_ctrl = rvr_ctrl_cnt_bank rvr_ctrl_stats rvr_ctrl_ports
PNR_BOXES_rvr_outport = rvr_pool rvr_outport_vcalloc rvr_outport_vcstate rvr_outport_credit
PNR_BOXES_rvr_tile = rvr_pool rvr_tile_alloc_pool rvr_tile_alloc_columns
PNR_BOXES_rvr_inport = rvr_inport_buf rvr_inport_ingress rvr_inport_credit rvr_inport_order_vc \
  rvr_route rvr_inport_fence
$(foreach u,rvr_depart rvr_ctrl rvr_outport rvr_tile rvr_inport,\
  $(eval PNR_DESIGN_$(u)_glue = $(u))\
  $(eval PNR_PARAMS_$(u)_glue = $(PNR_PARAMS_$(u)))\
  $(eval PNR_FLOW_$(u)_glue = SYNTH_HIERARCHICAL=0 SYNTH_BLACKBOXES="$(PNR_BOXES_$(u))"))
# The input port's glue takes in the list manager's own logic, as a glue within a glue
# would need more than the two layers over the macros. Its lists are boxed by their
# ORDERED parameter, each as the part run of its kind (syn/blackbox.tcl).
PNR_FLOW_rvr_inport_glue += RVR_BOX_KINDS="rvr_inport_list ORDERED 1 rvr_inport_list_c0 \
  0 rvr_inport_list_c123"
pnr_design = $(or $(PNR_DESIGN_$(1)),$(1))
# The control plane's glue, with 12 um channels between its macros at 40%, ended global
# routing with 1,464 overflows, most on M6 and M7 over the macros. The glues whose parts
# carry wide buses to the die edge therefore take 20 um channels and a 30% core.
$(foreach g,rvr_ctrl_glue rvr_tile_glue rvr_outport_glue rvr_inport_glue,\
  $(eval PNR_FLOW_$(g) += MACRO_PLACE_HALO="10 10" CORE_UTILIZATION=30))
# Its second attempt, with 20 um channels and a 30% core, still had 58 overflows at
# the corner where the per-port registers meet the die edge, beside 1,900 of its 2,648
# pins, so the control plane's pins are spread further along the edges.
PNR_FLOW_rvr_ctrl_glue += PLACE_PINS_ARGS="-min_distance 0.4"

# Hierarchical layout. A part that a glue names in PNR_MACROS_<glue> is laid out once,
# with the block settings of RVR_LAYOUT=macro in syn/config.mk, and that run is both its
# clean layout and its macro: the flow then writes its abstract, a LEF and a timing
# model per corner. The glue run reads the abstracts and places the part instances as
# macros. The flow's BLOCKS mode is not used, because it wants a config file per block,
# expects one typical Liberty where CORNERS gives one per corner, and would pass the
# glue's command-line settings (SYNTH_BLACKBOXES among them) on to the block's run.
PNR_MACROS_rvr_depart_glue = rvr_depart_port
PNR_MACROS_rvr_ctrl_glue = rvr_ctrl_cnt_bank rvr_ctrl_stats rvr_ctrl_ports
PNR_MACROS_rvr_tile_glue = rvr_pool_row rvr_tile_alloc_pool rvr_tile_alloc_columns
PNR_MACROS_rvr_outport_glue = rvr_pool_column rvr_outport_vcalloc rvr_outport_vcstate \
  rvr_outport_credit
PNR_MACROS_rvr_inport_glue = rvr_inport_buf rvr_inport_ingress rvr_inport_credit \
  rvr_inport_order_vc rvr_route rvr_inport_list_c0 rvr_inport_list_c123 rvr_inport_fence
PNR_HIER := $(foreach g,$(PNR_GLUE),$(if $(PNR_MACROS_$(g)),$(g)))
PNR_MACRO_RUNS := $(sort $(foreach g,$(PNR_HIER),$(PNR_MACROS_$(g))))
$(foreach m,$(PNR_MACRO_RUNS),$(eval PNR_FLOW_$(m) += RVR_LAYOUT=macro))
pnr_results = $(SYN_WORK)/results/asap7/$(1)/r16
pnr_abstract = $(call pnr_results,$(1))/$(call pnr_design,$(1))
$(foreach g,$(PNR_HIER),\
  $(eval PNR_FLOW_$(g) += RVR_ABSTRACTS="$(foreach p,$(PNR_MACROS_$(g)),$(call pnr_abstract,$(p)))")\
  $(eval pnr-$(g): $(PNR_MACROS_$(g):%=pnr-%)))

# The flow rewrites an abstract whenever it is asked for one, and the glue's stages
# depend on the LEF, so the abstract is written only when the macro's layout is newer.
pnr_abstract_run = test $(call pnr_abstract,$(1)).lef -nt $(call pnr_results,$(1))/6_final.odb || \
  $(call orfs,r16,$(call pnr_design,$(1)),$(PNR_PARAMS_$(1))) DESIGN_NICKNAME=$(1) $(PNR_FLOW_$(1)) \
  generate_abstract

# pnr-synth-<glue> ends with the Yosys netlist and its statistics, because the flow's
# next step links the netlist in OpenROAD, which wants a LEF master for every black box.
pnr_synth_goal = $(if $(filter $(1),$(PNR_GLUE)),$(SYN_WORK)/results/asap7/$(1)/r16/1_2_yosys.v,synth)


# Layouts run with PNR_THREADS threads. The detailed router holds a worker per thread,
# and at the flow's default of one per core it reached 14.1 GB on the route lookup and
# 21.6 GB on the departure network's glue, while the shared machine gave it about
# three cores.
PNR_THREADS ?= 4

# $(call orfs,variant,design,parameters)
orfs = $(MAKE) -C $(FLOW_HOME) --no-print-directory \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) FLOW_VARIANT=$(1) \
  DESIGN_NAME=$(2) RVR_PARAMS="$(3)" RVR_RTL=$(abspath $(RTL_DIR)) \
  RVR_FLIST=$(abspath $(RTL_DIR))/$(TOP)_$(1).f $(SYN_FLOW_$(2))

.PHONY: flow-home synth-parts pnr-parts pnr-synth-parts $(SYNTH_ALL:%=synth-%) $(SYNTH_ALL:%=timing-%) synth-$(SYNTH_TOP)
flow-home:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME does not point at the OpenROAD flow"; exit 1; }

synth: $(SYNTH_UNITS:%=synth-%)
	$(MAKE) --no-print-directory synth-$(SYNTH_TOP)
	syn/report.sh --top $(SYNTH_TOP) $(SYN_WORK) r64 $(SYNTH_UNITS) $(SYNTH_TOP)

synth-parts: $(SYNTH_PARTS:%=synth-%)
	syn/report.sh $(SYN_WORK) r64 $(SYNTH_PARTS)

# Blocks run one flow each and can run in parallel (make -j). timing-<block> times a
# netlist that is already there and writes its model.
$(SYNTH_ALL:%=synth-%): synth-%: flow-home
	@test -n "$(SYN_PARAMS_$*)" || { echo "synth: no SYN_PARAMS_$* in syn/flow.mk"; exit 1; }
	$(call orfs,r64,$*,$(subst =, ,$(SYN_PARAMS_$*))) synth
	$(MAKE) --no-print-directory timing-$*

$(SYNTH_ALL:%=timing-%): timing-%: flow-home
	$(call orfs,r64,$*,$(subst =, ,$(SYN_PARAMS_$*))) run \
	  RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=1_3_timing

# The top level needs the models of every unit, from make synth-<unit> or
# timing-<unit>. The top-level run finds each unit's earliest-delay model beside the
# one it is given (<unit>_<corner>_min.lib).
# The flow's synth target stops at the netlist here, because its next step loads the
# netlist into OpenROAD, whose link wants a LEF master for every black box. For the
# same reason the timing script runs in OpenSTA alone (OPENSTA_EXE of the flow).
SYN_TOP_NETLIST = $(SYN_WORK)/results/asap7/$(SYNTH_TOP)/r64/1_2_yosys.v
synth-$(SYNTH_TOP): flow-home
	@for m in $(foreach c,WC WC_min BC BC_min,$(call SYN_MODELS,$(c))); do \
	  test -f $$m || { echo "synth: no unit model $$m"; exit 1; }; done
	$(call orfs,r64,$(SYNTH_TOP),$(subst =, ,$(SYN_PARAMS_$(SYNTH_TOP)))) $(SYN_TOP_NETLIST)
	$(call orfs,r64,$(SYNTH_TOP),$(subst =, ,$(SYN_PARAMS_$(SYNTH_TOP)))) run \
	  OPENROAD_EXE='$$(OPENSTA_EXE)' RUN_SCRIPT=$(abspath syn/top_timing.tcl) \
	  RUN_LOG_NAME_STEM=1_3_timing RVR_UNITS="$(SYNTH_UNITS)" \
	  RVR_MODELS_WC="$(call SYN_MODELS,WC)" RVR_MODELS_BC="$(call SYN_MODELS,BC)"

# Every layout is attempted, and the report then fails on any that is missing or not
# clean, as does make when a run fails.
PNR_RUNS = $(PNR_WHOLE) $(foreach u,$(PNR_SPLIT_UNITS),$(PNR_MACROS_$(u)_glue) $(u)_glue)
pnr: flow-home
	status=0; $(MAKE) --no-print-directory -k $(PNR_RUNS:%=pnr-%) || status=1; \
	  syn/report.sh --pnr $(SYN_WORK) r16 $(PNR_RUNS) || status=1; exit $$status

pnr-parts: $(PNR_PARTS:%=pnr-%)
	syn/report.sh --pnr $(SYN_WORK) r16 $(PNR_PARTS)

# cells and macros after synthesis of every part and glue
pnr-synth-parts: $(PNR_PARTS:%=pnr-synth-%) $(PNR_GLUE:%=pnr-synth-%)
	syn/report.sh --cells $(SYN_WORK) r16 $(PNR_PARTS) $(PNR_GLUE)

# pnr-synth-<block> stops after synthesis, for the cell count. Results go under the
# block's own name, which for the pools, the glue and the macro runs is not their
# module's. A hierarchical glue depends on the macro runs of its parts, and the flow
# redoes only the stages whose inputs changed, so a part is laid out once.
# Two pattern rules with one recipe, because a grouped pattern rule would give
# pnr-synth-<glue> the macro runs that only the layout of the glue depends on.
define pnr_recipe
@test "$(origin PNR_PARAMS_$*)" != undefined || { echo "pnr: no PNR_PARAMS_$* in syn/flow.mk"; exit 1; }
@test "$@" != "pnr-$*" -o -z "$(filter-out $(PNR_HIER),$(filter $*,$(PNR_GLUE)))" || \
	  { echo "pnr: $* keeps its parts as black boxes, and has no layout until PNR_MACROS_$* names their macro runs"; exit 1; }
$(call orfs,r16,$(call pnr_design,$*),$(PNR_PARAMS_$*)) DESIGN_NICKNAME=$* $(PNR_FLOW_$*) \
	  NUM_CORES=$(PNR_THREADS) $(if $(findstring pnr-synth-,$@),$(call pnr_synth_goal,$*),finish)
$(if $(findstring pnr-synth-,$@),,syn/report.sh --pnr $(SYN_WORK) r16 $*)
$(if $(findstring pnr-synth-,$@),,$(if $(filter $*,$(PNR_MACRO_RUNS)),$(call pnr_abstract_run,$*)))
endef

pnr-synth-%: flow-home
	$(pnr_recipe)

pnr-%: flow-home
	$(pnr_recipe)