# Coverage of the RTL over the runs of make test, read from their data files

COV_OUT = $(abspath $(BUILD))/coverage
COV_EXCLUDE := dv/coverage/exclusions.tsv
COV_POINTS := dv/coverage/cover_points.tsv
COV_KNOWN := dv/coverage/known_missed.tsv
COV_FLISTS = $(RTL_DIR)/rvr_router_r4.f $(RTL_DIR)/rvr_router_r16.f

# The instrumented runs: every unit test at RADIX 4 and 16 and every top-level run of CI
COV_TARGETS = test-inport test-outport test-reconf test-switch test-ctrl-r4 test-route-r16 \
  test-wrappers $(addprefix top-run-,$(TOP_CI_RUNS))

cov_words = $(subst :, ,$(1))
COV_DATA = $(foreach run,$(INPORT_RUNS),$(INPORT_BUILD)/$(subst :,.,$(run)).dat) \
  $(foreach r,$(OUTPORT_RADICES),$(foreach t,$(OUTPORT_TESTS),$(BUILD)/outport/r$(r)/$(firstword \
    $(call cov_words,$(t)))-$(or $(word 2,$(call cov_words,$(t))),1).dat)) \
  $(BUILD)/reconf/run.dat \
  $(foreach run,$(SWITCH_RUNS),$(SWITCH_BUILD)/$(patsubst %/,%,$(dir $(firstword \
    $(call cov_words,$(run))))).$(lastword $(call cov_words,$(run))).dat) \
  $(BUILD)/ctrl/r4/run.dat $(BUILD)/route/r16/run.dat $(BUILD)/route/adapt-r16/run.dat \
  $(BUILD)/wrappers/flop/run.dat $(BUILD)/wrappers/asap7/run.dat \
  $(foreach run,$(TOP_CI_RUNS),$(TOP_BUILD)/$(run).dat)
