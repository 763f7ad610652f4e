# OpenROAD flow configuration for Rovuma-RTR on ASAP7, shared by every block
#
# Set by syn/flow.mk: DESIGN_NAME, RVR_RTL (the RTL tree), RVR_FLIST (the file list of
# the build) and RVR_PARAMS (top-level parameters as name value pairs).
RVR_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)
RVR_RTL ?= $(RVR_ROOT)/rtl
RVR_FLIST ?= $(RVR_RTL)/rvr_router_r16.f

export PLATFORM = asap7
export DESIGN_NAME ?= rvr_router

# The sources are those of the file list, named from the directory above rtl/. The
# macro simulation models are read too, and the flow blackboxes them by their Liberty
# cells.
RVR_SOURCES := $(shell sed -n 's/^[[:space:]]*\([^-+[:space:]][^[:space:]]*\.s\{0,1\}v\)[[:space:]]*$$/\1/p' \
                 $(RVR_FLIST))
export VERILOG_FILES = $(addprefix $(abspath $(RVR_RTL)/..)/,$(RVR_SOURCES)) \
                       $(sort $(wildcard $(RVR_RTL)/common/asap7/*.v))
RVR_INCLUDES := $(shell sed -n 's/^[[:space:]]*\(-I\|+incdir+\)[[:space:]]*\([^[:space:]]*\)[[:space:]]*$$/\2/p' \
                  $(RVR_FLIST))
export VERILOG_INCLUDE_DIRS = $(addprefix $(abspath $(RVR_RTL)/..)/,$(RVR_INCLUDES))
export VERILOG_DEFINES = -D RVR_ASAP7
export VERILOG_TOP_PARAMS = $(RVR_PARAMS)
export SDC_FILE = $(RVR_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# SAT-based resource sharing alone took ten minutes on a radix-64 tile, so it is off.
export SYNTH_ARGS = -noabc -noshare
# The speed script maps five times over, and on the radix-64 control plane it had not
# finished after 25 minutes, so the units are mapped once with the area script. It
# still maps against the clock period.
export ABC_AREA = 1
# rvr_depart loops over every input and VC at once, past slang's default unroll limit
export SYNTH_SLANG_ARGS = --unroll-limit 1000000
# Black-box cells lose their parameters, which OpenSTA cannot read in a netlist. A kind
# of a module is elaborated from its stub (RVR_STUB) and renamed.
RVR_STUB ?=
export VERILOG_FILES += $(RVR_STUB)
export SYNTH_CANONICALIZE_TCL = $(RVR_ROOT)/syn/$(if $(RVR_STUB),kind,blackbox).tcl

# macros used by rvr_sram_sp and rvr_rf_1r1w
RVR_MACROS = fakeram_32x46 fakeram7_128x64 fakeram_256x64 \
             fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(RVR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RVR_MACROS),$(LIB_DIR)/$(m).lib)

# Abstracts of the parts of a hierarchical glue run, as paths without the extension,
# each with a LEF, a timing model per corner and the part's GDS beside it (syn/flow.mk)
RVR_ABSTRACTS ?=
export ADDITIONAL_LEFS += $(RVR_ABSTRACTS:%=%.lef)
export ADDITIONAL_GDS += $(foreach a,$(RVR_ABSTRACTS),$(dir $(a))6_final.gds)

# The macro libraries have one corner only, so both corners read the same views.
# Synthesis reads neither abstract model, as the glue names its parts as black boxes.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(RVR_ABSTRACTS:%=%_WC.lib)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(RVR_ABSTRACTS:%=%_BC.lib)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE =

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# A part laid out as a macro for its glue (RVR_LAYOUT=macro) routes up to M5 and takes
# the platform's block grid, whose M5 straps are its power pins, with the M4 power pins
# of the part's own macros joined to those straps (syn/macro_pdn.tcl). The glue takes the
# platform's grid for blocks with sparser M1 to M2 vias (syn/glue_pdn.tcl), which runs
# M6 straps over the macros and joins them there, and its own signals cross the macros
# on M6 and M7. That grid's core ring
# reaches 1.7 um past the core, hence the wider margin. A part has pins on all four
# sides and the macros block M1 to M5, so the glue keeps 12 um channels between them,
# where a 4 um channel left global routing with 288 overflows.
RVR_LAYOUT ?=
ifeq ($(RVR_LAYOUT),macro)
export MAX_ROUTING_LAYER = M5
export PDN_TCL = $(RVR_ROOT)/syn/macro_pdn.tcl
endif
ifneq ($(RVR_ABSTRACTS),)
export PDN_TCL = $(RVR_ROOT)/syn/glue_pdn.tcl
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 6 6
endif

# The top level takes rst_n asynchronously, and a block takes it from the synchronizer.
export RVR_ASYNC_RESET = $(if $(filter rvr_router,$(DESIGN_NAME)),1,0)

# layout (make pnr)
# Repair aims past zero, because slack after detailed routing and extraction comes out
# a few picoseconds below the global-route estimate that repair works from.
export SETUP_SLACK_MARGIN ?= 20
export HOLD_SLACK_MARGIN ?= 20
export POST_FINAL_REPORT_TCL = $(RVR_ROOT)/syn/layout.tcl
# Global routing hands a few overflowing gcells on to the detailed router instead of
# stopping. The row pool stopped with 251 overflows in 1.44 million tracks at its
# output pins, and a layout still fails on any DRC violation or unrouted net.
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose \
  -allow_congestion
