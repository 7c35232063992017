# Line, branch and cover-point coverage of the RTL over the unit tests, in $(BUILD)/coverage
#   make coverage    every suite rebuilt with coverage counters, merged report in summary.txt

COVERAGE_BUILD := $(abspath $(BUILD))/coverage
COVERAGE_DATA := $(COVERAGE_BUILD)/data
COVERAGE_TARGET := 90
COVERAGE_JOBS ?= 4
COVERAGE_REPORT := dv/coverage/coverage_report.py
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
VERILATOR_COVERAGE ?= verilator_coverage

# The top-level harness writes no coverage counts, so test-top is left out
COVERAGE_SUITES ?= $(filter-out test-top,$(TEST_TARGETS))
COVERAGE_DESIGN_BUILDS ?= $(BUILDS)

# A run that ended with $finish writes its counts to a fresh file in $MSH_COVERAGE_DIR
COVERAGE_FLAGS := --coverage-line --coverage-user -CFLAGS -DVL_USER_FINISH \
  $(abspath dv/coverage/msh_coverage_finish.cpp)

.PHONY: coverage coverage-suite-% coverage-design-%

# Every suite runs even when one fails; the report then fails too
coverage:
	rm -rf $(COVERAGE_BUILD)
	mkdir -p $(COVERAGE_DATA)
	touch $(COVERAGE_BUILD)/start
	-$(MAKE) --no-print-directory -k -j $(COVERAGE_JOBS) \
	  $(addprefix coverage-design-,$(COVERAGE_DESIGN_BUILDS)) \
	  $(addprefix coverage-suite-,$(COVERAGE_SUITES))
	@stray=$$(find . $(COVERAGE_BUILD) -name coverage.dat -newer $(COVERAGE_BUILD)/start); \
	if [ -n "$$stray" ]; then echo "runs that ended without \$$finish wrote: $$stray"; exit 1; fi
	failed=""; for suite in $(COVERAGE_SUITES); do \
	  [ -e $(COVERAGE_BUILD)/$$suite.passed ] || failed="$$failed $$suite"; \
	done; \
	$(PYTHON) $(COVERAGE_REPORT) --root . --data $(COVERAGE_DATA) \
	  $(addprefix --suite ,$(COVERAGE_SUITES)) \
	  $(addprefix --design design-,$(COVERAGE_DESIGN_BUILDS)) --failed $$failed \
	  --exclusions $(COVERAGE_EXCLUSIONS) --target $(COVERAGE_TARGET) --out $(COVERAGE_BUILD) \
	  --verilator-coverage $(VERILATOR_COVERAGE)

# One suite with coverage counters; a suite that passes leaves a marker. Verilator creates only the
# last folder of -Mdir, so the suite's build folder is made here.
coverage-suite-%:
	mkdir -p $(COVERAGE_DATA)/$* $(COVERAGE_BUILD)/$(subst -,_,$(patsubst test-%,%,$*))
	MSH_COVERAGE_DIR=$(COVERAGE_DATA)/$* $(MAKE) --no-print-directory $* BUILD=$(COVERAGE_BUILD) \
	  VERILATOR="$(VERILATOR) $(COVERAGE_FLAGS)" > $(COVERAGE_BUILD)/$*.log 2>&1 \
	  || (tail -30 $(COVERAGE_BUILD)/$*.log; echo "FAILED: $*"; false)
	touch $(COVERAGE_BUILD)/$*.passed

# Points of a shipped build, from a run that stops at time zero; the report counts none as hit
coverage-design-%:
	mkdir -p $(COVERAGE_BUILD)/design-$* $(COVERAGE_DATA)/design-$*
	$(VERILATOR) --binary -j 2 --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style \
	  --top-module $(TOP) -f rtl/$*.f -f $(SRAM_MODELS) -Mdir $(COVERAGE_BUILD)/design-$* \
	  -o Vdesign > $(COVERAGE_BUILD)/design-$*.build.log 2>&1 \
	  || (tail -20 $(COVERAGE_BUILD)/design-$*.build.log; false)
	$(COVERAGE_BUILD)/design-$*/Vdesign \
	  +verilator+coverage+file+$(COVERAGE_DATA)/design-$*/$*.dat \
	  > $(COVERAGE_BUILD)/design-$*.log 2>&1 || (tail -20 $(COVERAGE_BUILD)/design-$*.log; false)
