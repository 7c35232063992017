# Line, branch and cover-point coverage of the RTL, in $(BUILD)/coverage
#   make test COVERAGE=1 && make coverage-report    the suites and the quick top-level list
#   make coverage                                   the same with the long top-level list as well,
#                                                   for a release

COVERAGE_BUILD = $(abspath $(BUILD))/coverage
COVERAGE_DATA = $(COVERAGE_BUILD)/data
COVERAGE_TARGET := 90
COVERAGE_JOBS ?= 2
COVERAGE_REPORT := dv/coverage/coverage_report.py
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
VERILATOR_COVERAGE ?= verilator_coverage

# Suites whose counts the report needs; make coverage adds the long top-level list
COVERAGE_SUITES ?= $(TEST_TARGETS)

# The quick list compiles the default build, the others only add their points at a count of zero.
# The two-branch build's own points are not part of the target yet (doc/known_issues.rst).
COVERAGE_DESIGN_BUILDS ?= $(filter-out $(TOP) $(TOP)_two,$(BUILDS))

# A testbench that ended with $finish writes its counts to a fresh file in $MSH_COVERAGE_DIR
COVERAGE_FLAGS := --coverage-line --coverage-user -CFLAGS -DVL_USER_FINISH \
  $(abspath dv/coverage/msh_coverage_finish.cpp)

# Per suite: a fresh data folder, and its build in the coverage folder. Verilator creates only the
# last folder of -Mdir, so the unit's build folder is made here. Top-level lists build their
# harness through run_top.py, each in a folder of its own so that two lists can run at once.
coverage_env = rm -rf $(COVERAGE_DATA)/$(1) && mkdir -p $(COVERAGE_DATA)/$(1) \
  $(COVERAGE_BUILD)/$(subst -,_,$(patsubst test-%,%,$(1))) && MSH_COVERAGE_DIR=$(COVERAGE_DATA)/$(1)
coverage_args = BUILD=$(COVERAGE_BUILD) $(if $(filter test-top%,$(1)), \
  TOP_COVERAGE=$(COVERAGE_DATA)/$(1) TOP_BUILD=$(COVERAGE_BUILD)/$(1), \
  VERILATOR="$(VERILATOR) $(COVERAGE_FLAGS)")

.PHONY: coverage coverage-report coverage-designs

# The suites with both top-level lists on one harness build. Every suite runs even when one fails;
# the report then fails too. The list is expanded late, because the Makefile sets TEST_TARGETS
# after it includes this file (an immediate list here held test-top-all alone).
COVERAGE_ALL = $(filter-out test-top,$(TEST_TARGETS)) test-top-all

coverage:
	-$(MAKE) --no-print-directory test COVERAGE=1 TEST_TARGETS="$(COVERAGE_ALL)"
	$(MAKE) --no-print-directory coverage-report COVERAGE_SUITES="$(COVERAGE_ALL)"

COVERAGE_DESIGN_FILES := $(foreach build,$(COVERAGE_DESIGN_BUILDS),\
  $(COVERAGE_DATA)/design-$(build)/points.dat)

coverage-designs: $(COVERAGE_DESIGN_FILES)

# Merge the counts of the last make test COVERAGE=1; a suite without a passing exit fails it
coverage-report: $(COVERAGE_DESIGN_FILES)
	@stray=$$(find $(COVERAGE_BUILD) -name coverage.dat); \
	if [ -n "$$stray" ]; then echo "runs that ended without \$$finish wrote: $$stray"; exit 1; fi
	failed=""; for suite in $(COVERAGE_SUITES); do \
	  [ "$$(cat $(abspath $(BUILD))/suites-coverage/$$suite.rc 2>/dev/null)" = 0 ] \
	    || failed="$$failed $$suite"; \
	done; \
	$(PYTHON) $(COVERAGE_REPORT) --root . --data $(COVERAGE_DATA) \
	  $(addprefix --suite ,$(COVERAGE_SUITES)) \
	  $(addprefix --design design-,$(COVERAGE_DESIGN_BUILDS)) --failed $$failed \
	  --exclusions $(COVERAGE_EXCLUSIONS) --target $(COVERAGE_TARGET) --out $(COVERAGE_BUILD) \
	  --verilator-coverage $(VERILATOR_COVERAGE)

# Points of a shipped build, from a run that stops at time zero; the report counts none as hit.
# Only the points matter, so the model is compiled without optimization.
$(COVERAGE_DATA)/design-%/points.dat: $(shell find rtl dv/models -name '*.sv' -o -name '*.f')
	rm -rf $(@D)
	mkdir -p $(COVERAGE_BUILD)/design-$* $(@D)
	$(VERILATOR) --binary -j $(COVERAGE_JOBS) --coverage-line --coverage-user -Wno-fatal -Wno-lint \
	  -Wno-style -O0 -MAKEFLAGS OPT_FAST=-O0 --top-module $(TOP) -f rtl/$*.f -f $(SRAM_MODELS) \
	  -Mdir $(COVERAGE_BUILD)/design-$* -o Vdesign > $(COVERAGE_BUILD)/design-$*.build.log 2>&1 \
	  || (tail -20 $(COVERAGE_BUILD)/design-$*.build.log; false)
	$(COVERAGE_BUILD)/design-$*/Vdesign +verilator+coverage+file+$@ \
	  > $(COVERAGE_BUILD)/design-$*.log 2>&1 || (tail -20 $(COVERAGE_BUILD)/design-$*.log; false)
