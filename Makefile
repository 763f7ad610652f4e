# Rovuma-RTR build, test and implementation targets

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := ci

# Outputs go under BUILD. Tests read the RTL from RTL_DIR, so every test fragment
# must take its sources from $(RTL_DIR) and write only under $(BUILD). The mutant
# runner points both at a changed copy of the RTL.
BUILD ?= build
RTL_DIR ?= rtl
TOP := rvr_router

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
export TMPDIR ?= /tmp

# Job counts follow the machine. Each Verilator build compiles its C++ with VL_JOBS
# processes, and only one on a machine of two cores, where make -j2 already runs a
# job per core. The RADIX 64 testbench build runs alone and takes TOP_JOBS_r64, up to
# four and one per 3 GB of the memory available when make starts.
#
# The RADIX 4 and 16 top-level builds take one job (TOP_JOBS). In a hierarchical build
# Verilator 5.052 lets the top-level model's make build a block library that the
# hierarchy's own make is still archiving, and two ar runs on one file leave a
# malformed archive and a failed link. The makes that Verilator starts inherit the
# job server of make -j, so these builds also run them without MAKEFLAGS
# (TOP_SERIAL_<build> in dv/top/top.mk). The RADIX 64 build has the same race, which
# a rerun after deleting the broken library clears.
NPROC := $(shell nproc)
MEM_AVAIL_GB := $(shell awk '/^MemAvailable:/ {print int($$2 / 1048576)}' /proc/meminfo)
mem_jobs = $(shell n=$(1); m=$$(( $(or $(MEM_AVAIL_GB),0) / $(2) )); \
  [ $$m -lt $$n ] && n=$$m; [ $$n -lt 1 ] && n=1; echo $$n)
VL_JOBS ?= $(if $(filter 1 2,$(NPROC)),1,2)
TOP_JOBS ?= 1
ifeq ($(origin TOP_JOBS_r64),undefined)
TOP_JOBS_r64 := $(call mem_jobs,$(if $(filter 1 2 3,$(NPROC)),$(NPROC),4),3)
endif

# Verilator's C++ compile goes through ccache when it is installed, with its store
# under build/ so that CI needs nothing outside the clone. A mutant copy of the RTL
# then recompiles only the model files that its changed line reaches, and every build
# after the first takes the Verilator runtime from the store.
export OBJCACHE := $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(CURDIR)/build/ccache

# The model's initialisation code runs once, so it is compiled without optimisation.
# It is given as a make variable because Verilator puts its own -O flags on the g++
# line ahead of the -CFLAGS ones. A mutant copy (MUTANT_COPY=1) runs one short test,
# so all of its code is compiled without optimisation. Its C++ files are also compiled
# one by one, because Verilator otherwise concatenates them into one file per build
# job, and ccache could then reuse nothing of another copy.
VL_OPT := -MAKEFLAGS OPT_SLOW=-O0 \
  $(if $(filter 1,$(MUTANT_COPY)),-MAKEFLAGS OPT_FAST=-O0 --output-groups 0)

# The unit testbenches at RADIX 64 are not instrumented and run for a second or two,
# so their build is nearly all of their cost. They compile every file at -O0, which
# took the route lookup pair from 216 s to 137 s of processor time, while its two runs
# went from 0.5 s to 2.8 s.
UNIT_R64_OPT := -MAKEFLAGS OPT_FAST=-O0

# Coverage. The CI builds of the unit and the RADIX 4 and 16 top-level testbenches
# are instrumented, so that one build per configuration serves both make test and make
# coverage. Every run writes its data file beside its log, and the testbench code
# itself is left uninstrumented. COVERAGE=0 builds without it, as the mutant copies do.
# The end-of-run hooks of rvr_cov_exit.cpp replace the runtime's vl_fatal and
# vl_finish, and the data file then also holds the run's simulated time.
COVERAGE ?= 1
COV_SRC = $(wildcard $(CURDIR)/dv/checkers/rvr_cover_*.sv) $(CURDIR)/dv/coverage/rvr_cover_bind.sv
COV_FLAGS = $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user -I$(RTL_DIR)/include \
  -CFLAGS -DVL_USER_FATAL -CFLAGS -DVL_USER_FINISH $(CURDIR)/dv/coverage/rvr_cov_dv.vlt \
  $(CURDIR)/dv/coverage/rvr_cov_exit.cpp $(COV_SRC))
cov_file = +verilator+coverage+file+$(1)

# shipped builds
RADIX_r4 := 4
BUF_FLITS_r4 := 128
RADIX_r16 := 16
BUF_FLITS_r16 := 128
RADIX_r64 := 64
BUF_FLITS_r64 := 512

# The file lists name their files from the directory above rtl/, so the tools run
# there. That keeps a copy of the tree (RTL_DIR=<copy>/rtl) reading its own files. A
# test fragment that reads a file list does the same, for example
#   cd $(RTL_ROOT) && $(VERILATOR) ... -f $(call flist,r16) $(abspath <its own files>)
RTL_ROOT = $(abspath $(RTL_DIR)/..)
RTL_NAME = $(notdir $(abspath $(RTL_DIR)))
flist = $(RTL_NAME)/$(TOP)_$(1).f
vparams = -GRADIX=$(RADIX_$(1)) -GBUF_FLITS=$(BUF_FLITS_$(1))
sparams = -G RADIX=$(RADIX_$(1)) -G BUF_FLITS=$(BUF_FLITS_$(1))

.PHONY: ci lint lint-format lint-r64-full elab test coverage model mutants mutants-ci synth pnr clean help

help:
	@echo "CI:      ci lint elab test coverage formal mutants-ci"
	@echo "others:  model mutants lint-r64-full synth pnr clean"

# CI runs every check in one make with one job per core, so that the long builds
# overlap. Each mutant row of CI is a job of that make on its own copy of the RTL.
CI_JOBS ?= $(NPROC)
ci:
	$(MAKE) -k -j$(CI_JOBS) test coverage formal lint elab mutants-ci

# The radix-64 build is too large for Verilator and Yosys to read whole within the CI
# time (Verilator lint alone takes about 11 minutes). These checks therefore read its
# top level once (slang whole, Yosys with the units as black boxes) and each unit alone
# at the product sizes. lint-r64-full runs Verilator on the whole build, outside CI.
R64_UNITS := rvr_inport rvr_tile rvr_outport rvr_depart rvr_ctrl
R64_PARAMS_rvr_inport := RADIX=64 BUF_FLITS=512
R64_PARAMS_rvr_tile := RADIX=64
R64_PARAMS_rvr_outport := RADIX=64
R64_PARAMS_rvr_depart := RADIX=64
R64_PARAMS_rvr_ctrl := RADIX=64 BUF_FLITS=512
unit_vparams = $(addprefix -G,$(R64_PARAMS_$(1)))
unit_sparams = $(foreach p,$(R64_PARAMS_$(1)),-G $(p))

# lint: Verilator -Wall and slang on each shipped build, any warning fails
VERILATOR_LINT = $(VERILATOR) --lint-only --quiet -Wall $(RTL_NAME)/lint_waivers.vlt
SLANG_LINT = $(SLANG) -q -Wextra -Werror

lint: lint-r4 lint-r16 lint-r64 lint-format

# Every RTL file must equal the output of verible-verilog-format with its default
# style. The check prints the first differences of each file that does not.
VERIBLE_FORMAT ?= verible-verilog-format
lint-format:
	@command -v $(VERIBLE_FORMAT) >/dev/null || { echo "lint-format: $(VERIBLE_FORMAT) not found"; exit 1; }
	@bad=0; for f in $$(find $(RTL_DIR) -name '*.v' -o -name '*.vh' | sort); do \
	  $(VERIBLE_FORMAT) $$f > $(TMPDIR)/rvr_format.$$$$ || { echo "lint-format: $$f does not parse"; bad=1; continue; }; \
	  if ! diff -q $$f $(TMPDIR)/rvr_format.$$$$ >/dev/null; then \
	    echo "lint-format: $$f differs from $(VERIBLE_FORMAT)"; diff $$f $(TMPDIR)/rvr_format.$$$$ | head -10; bad=1; fi; \
	done; rm -f $(TMPDIR)/rvr_format.$$$$; \
	[ $$bad -eq 0 ] && echo "lint-format: every RTL file is formatted"

lint-r4 lint-r16: lint-%:
	cd $(RTL_ROOT) && $(VERILATOR_LINT) --top-module $(TOP) $(call vparams,$*) \
	  -f $(call flist,$*)
	cd $(RTL_ROOT) && $(SLANG_LINT) --top $(TOP) $(call sparams,$*) -f $(call flist,$*)
	@echo "lint $*: no warnings"

lint-r64: $(R64_UNITS:%=lint-r64-%)
	cd $(RTL_ROOT) && $(SLANG_LINT) --top $(TOP) $(call sparams,r64) -f $(call flist,r64)
	@echo "lint r64: no warnings (slang on the whole build, Verilator unit by unit)"

$(R64_UNITS:%=lint-r64-%): lint-r64-%:
	cd $(RTL_ROOT) && $(VERILATOR_LINT) --top-module $* $(call unit_vparams,$*) \
	  -f $(call flist,r64)

lint-r64-full:
	cd $(RTL_ROOT) && $(VERILATOR_LINT) --top-module $(TOP) $(call vparams,r64) \
	  -f $(call flist,r64)
	@echo "lint r64, whole build: no warnings"

# elab: Yosys reads each build and fails on a latch, a combinational loop, an
# undriven or multiply driven net, or an array over 4,096 bits outside the RAM wrappers.
# The unroll limit is raised because rvr_depart loops over every input and VC at once.
ELAB_OUT = $(abspath $(BUILD))/elab
ELAB_UNROLL := --unroll-limit 1000000

# $(call run_elab,build,top,parameters,black boxes,name)
define run_elab
@mkdir -p $(ELAB_OUT)
cd $(RTL_ROOT) && ELAB_TOP=$(2) ELAB_PARAMS="$(3) $(ELAB_UNROLL)" ELAB_BLACKBOX="$(4)" \
  ELAB_FLIST=$(call flist,$(1)) ELAB_STAT=$(ELAB_OUT)/$(5).stat \
  $(YOSYS) -q -l $(ELAB_OUT)/$(5).log -c $(CURDIR)/syn/elab.tcl
@awk -v name="$(5) ($(2))" '/ cells$$/ {c = $$1} \
  END {if (c == "") {print "elab " name ": no cell count in the statistics"; exit 1} \
  print "elab " name ": " c " cells, no latch, loop, undriven or multiply driven net, " \
  "no large array outside the RAM wrappers"}' $(ELAB_OUT)/$(5).stat
endef

elab: elab-r4 elab-r16 elab-r64

elab-r4 elab-r16: elab-%:
	$(call run_elab,$*,$(TOP),$(call sparams,$*),,$*)

elab-r64: elab-r64-top $(R64_UNITS:%=elab-r64-%)
	@echo "elab r64: top level with units as black boxes and $(words $(R64_UNITS)) units passed"

elab-r64-top:
	$(call run_elab,r64,$(TOP),$(call sparams,r64),$(R64_UNITS),r64-top)

$(R64_UNITS:%=elab-r64-%): elab-r64-%:
	$(call run_elab,r64,$*,$(call unit_sparams,$*),,r64-$*)

# Test fragments add their targets to TEST_TARGETS. For every target test-foo a
# fragment also defines test-foo-build, which only compiles, so that the mutant
# runner can tell a build error from a failing test.
TEST_TARGETS :=
-include $(wildcard dv/*/*.mk dv/unit/*/*.mk)

test: $(TEST_TARGETS)
	@echo "test: $(words $(TEST_TARGETS)) targets passed"

# coverage: lines, branches and cover points over the data files of the test runs
# (dv/coverage/coverage.mk), with the exclusions of dv/coverage/exclusions.tsv
coverage: $(COV_TARGETS)
	python3 dv/coverage/report.py --out $(COV_OUT) --exclude $(COV_EXCLUDE) \
	  --points $(COV_POINTS) --known $(COV_KNOWN) --root $(RTL_ROOT) $(addprefix --flist ,$(COV_FLISTS)) $(COV_DATA)

# The Murphi models bring their own fragment, dv/model/model.mk.
ifeq ($(wildcard dv/model/model.mk),)
model:
	@echo "model: dv/model/model.mk is missing"; exit 1
endif

# mutants: deliberate one-line faults applied to copies of the RTL
MUTANT_JOBS ?= 4
mutants:
	MUTANT_BUILD=$(abspath $(BUILD))/mutants dv/mutants/run.sh --jobs $(MUTANT_JOBS)

# CI runs every row of the table. A row in CI runs its test and a row proved
# equivalent runs its proof, each as a make job of its own, and the summary then
# counts every row, waived and removed ones included. The rows run in a make of their
# own and succeed once they have a result, so that a failed row neither stops the
# later rows of its unit nor the summary, and the summary decides.
MUTANT_OUT = $(abspath $(BUILD))/mutants
MUTANT_TESTED := $(shell awk -F'\t' '$$9 == "ci" {print $$1}' dv/mutants/mutants.tsv)
MUTANT_PROVED := $(shell awk -F'\t' '$$9 ~ /^equivalent, proved by / {print $$1}' dv/mutants/mutants.tsv)

mutants-ci:
	$(MAKE) --no-print-directory -k $(MUTANT_PROVED:%=mutant-%) $(MUTANT_TESTED:%=mutant-%) \
	  MUTANT_ROW_FLAGS=--keep-going || true
	MUTANT_BUILD=$(MUTANT_OUT) dv/mutants/run.sh --summary

# Mutant copies are built without coverage and at -O0, so they share no object with
# the instrumented builds of make test. The first CI row of each unit builds every
# model file, and the other rows of that unit start after it, so that ccache already
# holds every file that their changed line leaves alone.
MUTANT_CHAIN := $(shell awk -F'\t' 'NR > 1 && $$9 == "ci" { if ($$2 in first) print $$1 ":" \
  first[$$2]; else first[$$2] = $$1 }' dv/mutants/mutants.tsv)
$(foreach pair,$(MUTANT_CHAIN),$(eval mutant-$(firstword $(subst :, ,$(pair))): \
  | mutant-$(lastword $(subst :, ,$(pair)))))

# one row, whatever its status; it fails unless the row is killed or proved
MUTANT_ROW_FLAGS ?=
mutant-M%:
	MUTANT_BUILD=$(MUTANT_OUT) dv/mutants/run.sh --row M$* $(MUTANT_ROW_FLAGS)

# synthesis and layout with the OpenROAD flow, outside CI
include syn/flow.mk

clean:
	rm -rf $(BUILD)
