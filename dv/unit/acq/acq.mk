# Acquisition and symbol window unit tests, run from the repository root
#   make test-acq          default set: 8K and 2K builds of both units, the two-branch 8K
#                          build of the acquisition, and the crossing-pair tracker
#   make test-acq-pair     crossing-pair tracker against its reference model
#   make test-acq-sweep    every mode and guard with three channels each, 8K build
#   make test-acq-limits   echoes as strong as the main path at half and 90% of the guard
#   make test-acq-rural-all  rural channels with fractional path delays, 8K build and the 2K
#                          cases on the 2K build as well, ACQ_JOBS cases at a time
#   make test-acq-rural    the share of that set which make test runs: the first stream of every
#                          condition, every fourth of the first 32 seeds of the 2K GI 1/32 static
#                          channel at each SNR and the listed extra seeds
#   make test-acq-echo-all two-path channels with an echo of 0.8 to 1.0 times the main path at
#                          80 to 95% of the guard, 8K build and the 2K cases on the 2K build
#   make test-acq-echo     the share of that set which make test runs

ACQ_DIR := dv/unit/acq
ACQ_BUILD ?= $(BUILD)/acq
ACQ_SEED ?= 1
ACQ_PYTHON ?= $(PYTHON)
ACQ_JOBS ?= 3

# Registers start from random values; testbench warnings do not stop the build, lint holds the
# RTL to -Wall
ACQ_VERILATOR := $(VERILATOR) --binary --assert --timing -j 2 --timescale 1ns/1ps \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style
ACQ_RUN_FLAGS := +verilator+seed+$(ACQ_SEED) +verilator+rand+reset+2

ACQ_COMMON := -f rtl/common/msh_common.f -f rtl/common/chk/msh_common_chk.f \
  -f dv/models/msh_sram_models.f
ACQ_FILES := $(ACQ_COMMON) -f rtl/acquisition/msh_acquisition.f \
  -f rtl/acquisition/chk/msh_acquisition_chk.f $(ACQ_DIR)/tb_acq.sv
ACQ_PAIR_FILES := $(ACQ_COMMON) rtl/acquisition/msh_acq_pair.sv \
  rtl/acquisition/chk/msh_acq_pair_chk.sv $(ACQ_DIR)/tb_acq_pair.sv
ACQ_WINDOW_FILES := $(ACQ_COMMON) -f rtl/window/msh_window.f -f rtl/window/chk/msh_window_chk.f \
  $(ACQ_DIR)/tb_window.sv
ACQ_SOURCES := $(wildcard rtl/common/*.sv rtl/common/chk/*.sv rtl/acquisition/*.sv \
  rtl/acquisition/chk/*.sv rtl/window/*.sv rtl/window/chk/*.sv $(ACQ_DIR)/*.sv)
ACQ_SCRIPTS := $(wildcard $(ACQ_DIR)/*.py)

# Cases that fail a named check for a listed reason (doc/known_issues.rst): such a failure is
# reported as known and does not fail the run, any other failure of the case still does
ACQ_KNOWN := $(ACQ_DIR)/known_fail.list

# Runs every case of a list, prints the summary and fails at the end if any case or the summary
# check failed
#   $(1) simulator binary, $(2) case folder, $(3) log folder
define acq_run_cases
	@rm -rf $(3)
	@mkdir -p $(3)
	@failed=0; for name in $$(cat $(2)/cases.list); do \
	  $(1) $$(cat $(2)/$$name.args) $(ACQ_RUN_FLAGS) > $(3)/$$name.log 2>&1; \
	  known=$$(awk -v case=$$name '$$1 == case { $$1 = ""; sub(/^ /, ""); print }' $(ACQ_KNOWN)); \
	  if grep -q "^PASS $$name" $(3)/$$name.log; then grep "^RESULT" $(3)/$$name.log; \
	  elif [ -n "$$known" ] && [ $$(grep -c "Assertion failed" $(3)/$$name.log) = 1 ] \
	    && grep -q "Assertion failed.*: $$name: $$known$$" $(3)/$$name.log; then \
	    grep "^RESULT" $(3)/$$name.log; echo "KNOWN FAIL $$name: $$known"; \
	  else echo "FAIL $$name"; tail -5 $(3)/$$name.log; failed=1; fi; \
	done; $(ACQ_PYTHON) $(ACQ_DIR)/acq_summary.py $(3) && test $$failed = 0
endef

.PHONY: acq-set-run test-acq test-acq-sweep test-acq-limits test-acq-rural test-acq-rural-all \
  test-acq-echo test-acq-echo-all \
  test-acq-8k test-acq-2k test-window-8k test-window-2k test-acq-two test-window-2k_two \
  test-acq-pair

test-acq: test-acq-pair test-acq-8k test-acq-2k test-window-8k test-window-2k test-acq-two \
  test-window-2k_two

$(ACQ_BUILD)/acq8k/Vtb_acq: $(ACQ_SOURCES)
	@mkdir -p $(ACQ_BUILD)
	$(ACQ_VERILATOR) $(ACQ_FILES) --top-module tb_acq -Mdir $(@D) -o Vtb_acq \
	  > $(ACQ_BUILD)/acq8k.build.log 2>&1 || (tail -20 $(ACQ_BUILD)/acq8k.build.log; false)

$(ACQ_BUILD)/acq2k/Vtb_acq: $(ACQ_SOURCES)
	@mkdir -p $(ACQ_BUILD)
	$(ACQ_VERILATOR) -DMSH_MAX_FFT_LOG2=11 $(ACQ_FILES) --top-module tb_acq -Mdir $(@D) \
	  -o Vtb_acq > $(ACQ_BUILD)/acq2k.build.log 2>&1 \
	  || (tail -20 $(ACQ_BUILD)/acq2k.build.log; false)

$(ACQ_BUILD)/acq8k_two/Vtb_acq: $(ACQ_SOURCES)
	@mkdir -p $(ACQ_BUILD)
	$(ACQ_VERILATOR) -DMSH_ANTENNAS=2 $(ACQ_FILES) --top-module tb_acq -Mdir $(@D) -o Vtb_acq \
	  > $(ACQ_BUILD)/acq8k_two.build.log 2>&1 || (tail -20 $(ACQ_BUILD)/acq8k_two.build.log; false)

$(ACQ_BUILD)/pair/Vtb_acq_pair: $(ACQ_SOURCES)
	@mkdir -p $(ACQ_BUILD)
	$(ACQ_VERILATOR) $(ACQ_PAIR_FILES) --top-module tb_acq_pair -Mdir $(@D) -o Vtb_acq_pair \
	  > $(ACQ_BUILD)/pair.build.log 2>&1 || (tail -20 $(ACQ_BUILD)/pair.build.log; false)

$(ACQ_BUILD)/window8k/Vtb_window: $(ACQ_SOURCES)
	@mkdir -p $(ACQ_BUILD)
	$(ACQ_VERILATOR) $(ACQ_WINDOW_FILES) --top-module tb_window -Mdir $(@D) -o Vtb_window \
	  > $(ACQ_BUILD)/window8k.build.log 2>&1 || (tail -20 $(ACQ_BUILD)/window8k.build.log; false)

$(ACQ_BUILD)/window2k/Vtb_window: $(ACQ_SOURCES)
	@mkdir -p $(ACQ_BUILD)
	$(ACQ_VERILATOR) -DMSH_MAX_FFT_LOG2=11 $(ACQ_WINDOW_FILES) --top-module tb_window -Mdir $(@D) \
	  -o Vtb_window > $(ACQ_BUILD)/window2k.build.log 2>&1 \
	  || (tail -20 $(ACQ_BUILD)/window2k.build.log; false)

# Window in the two-branch build, each branch on its own FFT lane
$(ACQ_BUILD)/window2k_two/Vtb_window: $(ACQ_SOURCES)
	@mkdir -p $(ACQ_BUILD)
	$(ACQ_VERILATOR) -DMSH_MAX_FFT_LOG2=11 -DMSH_ANTENNAS=2 $(ACQ_WINDOW_FILES) --top-module tb_window \
	  -Mdir $(@D) -o Vtb_window > $(ACQ_BUILD)/window2k_two.build.log 2>&1 \
	  || (tail -20 $(ACQ_BUILD)/window2k_two.build.log; false)

$(ACQ_BUILD)/cases_%/cases.list: $(ACQ_SCRIPTS)
	@mkdir -p $(ACQ_BUILD)
	$(ACQ_PYTHON) $(ACQ_DIR)/gen_acq_cases.py --out $(@D) --set $*

# The two-branch set copies some cases of the default set
$(ACQ_BUILD)/cases_two/cases.list: $(ACQ_SCRIPTS) $(ACQ_BUILD)/cases_default/cases.list
	@mkdir -p $(ACQ_BUILD)
	$(ACQ_PYTHON) $(ACQ_DIR)/gen_acq_cases.py --out $(@D) --set two \
	  --source $(ACQ_BUILD)/cases_default

$(ACQ_BUILD)/cases_rural/cases.list: $(ACQ_SCRIPTS)
	@mkdir -p $(ACQ_BUILD)
	$(ACQ_PYTHON) $(ACQ_DIR)/gen_acq_cases.py --out $(@D) --set rural --jobs $(ACQ_JOBS)

$(ACQ_BUILD)/cases_rural_share/cases.list: $(ACQ_SCRIPTS)
	@mkdir -p $(ACQ_BUILD)
	$(ACQ_PYTHON) $(ACQ_DIR)/gen_acq_cases.py --out $(@D) --set rural --share --jobs $(ACQ_JOBS)

$(ACQ_BUILD)/cases_echo/cases.list: $(ACQ_SCRIPTS)
	@mkdir -p $(ACQ_BUILD)
	$(ACQ_PYTHON) $(ACQ_DIR)/gen_acq_cases.py --out $(@D) --set echo --jobs $(ACQ_JOBS)

$(ACQ_BUILD)/cases_echo_share/cases.list: $(ACQ_SCRIPTS)
	@mkdir -p $(ACQ_BUILD)
	$(ACQ_PYTHON) $(ACQ_DIR)/gen_acq_cases.py --out $(@D) --set echo --share --jobs $(ACQ_JOBS)

$(ACQ_BUILD)/cases_pair/cases.list: $(ACQ_SCRIPTS)
	@mkdir -p $(ACQ_BUILD)
	$(ACQ_PYTHON) $(ACQ_DIR)/gen_pair_cases.py --out $(@D)

$(ACQ_BUILD)/window_case_%/window.args: $(ACQ_SCRIPTS)
	@mkdir -p $(ACQ_BUILD)
	$(ACQ_PYTHON) $(ACQ_DIR)/gen_window_case.py --out $(@D) --max-log2 $*

test-acq-8k: $(ACQ_BUILD)/acq8k/Vtb_acq $(ACQ_BUILD)/cases_default/cases.list
	$(call acq_run_cases,$<,$(ACQ_BUILD)/cases_default,$(ACQ_BUILD)/logs_8k)

test-acq-2k: $(ACQ_BUILD)/acq2k/Vtb_acq $(ACQ_BUILD)/cases_max2k/cases.list
	$(call acq_run_cases,$<,$(ACQ_BUILD)/cases_max2k,$(ACQ_BUILD)/logs_2k)

# Two-branch build: its own cases, then one-branch cases with one branch enabled, whose results
# must equal those of the one-branch build
test-acq-two: $(ACQ_BUILD)/acq8k_two/Vtb_acq $(ACQ_BUILD)/cases_two/cases.list test-acq-8k
	$(call acq_run_cases,$<,$(ACQ_BUILD)/cases_two,$(ACQ_BUILD)/logs_two)
	$(ACQ_PYTHON) $(ACQ_DIR)/acq_same.py $(ACQ_BUILD)/cases_two/same.list $(ACQ_BUILD)/logs_two \
	  $(ACQ_BUILD)/logs_8k

# Every case runs, and the count closes the run
test-acq-pair: $(ACQ_BUILD)/pair/Vtb_acq_pair $(ACQ_BUILD)/cases_pair/cases.list
	@rm -rf $(ACQ_BUILD)/logs_pair && mkdir -p $(ACQ_BUILD)/logs_pair
	@passed=0; failed=0; for name in $$(cat $(ACQ_BUILD)/cases_pair/cases.list); do \
	  $< +name=$$name +case=$(ACQ_BUILD)/cases_pair/$$name.txt $(ACQ_RUN_FLAGS) \
	    > $(ACQ_BUILD)/logs_pair/$$name.log 2>&1; \
	  if grep -q "^PASS $$name" $(ACQ_BUILD)/logs_pair/$$name.log; then passed=$$((passed + 1)); \
	    grep "^RESULT" $(ACQ_BUILD)/logs_pair/$$name.log; \
	  else failed=$$((failed + 1)); echo "FAIL $$name"; \
	    tail -5 $(ACQ_BUILD)/logs_pair/$$name.log; fi; \
	done; echo "pair tracker: $$passed passed, $$failed failed"; test $$failed = 0

test-acq-sweep: $(ACQ_BUILD)/acq8k/Vtb_acq $(ACQ_BUILD)/cases_sweep/cases.list
	$(call acq_run_cases,$<,$(ACQ_BUILD)/cases_sweep,$(ACQ_BUILD)/logs_sweep)

test-acq-limits: $(ACQ_BUILD)/acq8k/Vtb_acq $(ACQ_BUILD)/cases_limits/cases.list
	$(call acq_run_cases,$<,$(ACQ_BUILD)/cases_limits,$(ACQ_BUILD)/logs_limits)

# Each line of the job list names a build and a case. A run that fails does not stop the others,
# and the summary fails the target
# The rural and echo sets build their testbenches in folders of their own, so that each can run
# beside test-acq
test-acq-rural:
	@$(MAKE) --no-print-directory acq-set-run ACQ_BUILD=$(BUILD)/acq_rural ACQ_SET=rural_share

test-acq-rural-all:
	@$(MAKE) --no-print-directory acq-set-run ACQ_BUILD=$(BUILD)/acq_rural ACQ_SET=rural

test-acq-echo:
	@$(MAKE) --no-print-directory acq-set-run ACQ_BUILD=$(BUILD)/acq_echo ACQ_SET=echo_share

test-acq-echo-all:
	@$(MAKE) --no-print-directory acq-set-run ACQ_BUILD=$(BUILD)/acq_echo ACQ_SET=echo

ACQ_SET ?= rural
ACQ_SET_CASES = $(ACQ_BUILD)/cases_$(ACQ_SET)
ACQ_SET_JOBS = $(ACQ_SET_CASES)/jobs.list
ACQ_SET_LOGS = $(ACQ_BUILD)/logs_$(ACQ_SET)

acq-set-run: $(ACQ_BUILD)/acq8k/Vtb_acq $(ACQ_BUILD)/acq2k/Vtb_acq $(ACQ_SET_CASES)/cases.list
	@rm -rf $(ACQ_SET_LOGS)_8k $(ACQ_SET_LOGS)_2k
	@mkdir -p $(ACQ_SET_LOGS)_8k $(ACQ_SET_LOGS)_2k
	@xargs -P $(ACQ_JOBS) -L 1 sh -c '$(ACQ_BUILD)/acq$$0/Vtb_acq \
	  $$(cat $(ACQ_SET_CASES)/$$1.args) $(ACQ_RUN_FLAGS) \
	  > $(ACQ_SET_LOGS)_$$0/$$1.log 2>&1' < $(ACQ_SET_JOBS) || true
	$(ACQ_PYTHON) $(ACQ_DIR)/acq_rural_summary.py $(ACQ_SET_JOBS) $(ACQ_SET_CASES) \
	  $(ACQ_SET_LOGS) $(ACQ_KNOWN) $(firstword $(subst _, ,$(ACQ_SET)))

# Runs the window case of one build: $(1) build name, $(2) MAX_FFT_LOG2
define acq_window_rule
test-window-$(1): $(ACQ_BUILD)/window$(1)/Vtb_window $(ACQ_BUILD)/window_case_$(2)/window.args
	$(ACQ_BUILD)/window$(1)/Vtb_window $$$$(cat $(ACQ_BUILD)/window_case_$(2)/window.args) \
	  $(ACQ_RUN_FLAGS) > $(ACQ_BUILD)/window$(1).log 2>&1 \
	  || (tail -20 $(ACQ_BUILD)/window$(1).log; false)
	@grep -E "^RESULT|^PASS" $(ACQ_BUILD)/window$(1).log
endef

$(eval $(call acq_window_rule,8k,13))
$(eval $(call acq_window_rule,2k,11))
$(eval $(call acq_window_rule,2k_two,11))
