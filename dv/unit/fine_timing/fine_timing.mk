# Fine timing unit tests, run with Verilator in $(BUILD)/fine_timing

FINE_TIMING_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
FINE_TIMING_ROOT := $(abspath $(FINE_TIMING_DIR)/../../..)
BUILD ?= $(FINE_TIMING_ROOT)/build
FINE_TIMING_BUILD := $(abspath $(BUILD))/fine_timing
FINE_TIMING_SEED ?= 1
PYTHON ?= python3
VERILATOR ?= verilator

# Registers start from random values; testbench warnings do not stop the build, lint-fine-timing
# holds the RTL to -Wall
FINE_TIMING_VERILATOR := cd $(FINE_TIMING_ROOT) && $(VERILATOR) --binary --assert --timing -j 2 \
  --timescale 1ns/1ps --x-assign unique --x-initial unique -Wno-fatal
FINE_TIMING_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(FINE_TIMING_SEED)
FINE_TIMING_TESTS_PY := $(FINE_TIMING_DIR)/ft_tests.py

FINE_TIMING_FILES := rtl/common/msh_pkg.sv -f rtl/fine_timing/msh_fine_timing.f \
  -f rtl/fine_timing/chk/msh_fine_timing_chk.f $(FINE_TIMING_DIR)/tb_fine_timing.sv

FINE_TIMING_SOURCES := $(FINE_TIMING_ROOT)/rtl/common/msh_pkg.sv \
  $(wildcard $(FINE_TIMING_ROOT)/rtl/fine_timing/*.sv $(FINE_TIMING_ROOT)/rtl/fine_timing/chk/*.sv) \
  $(FINE_TIMING_DIR)/tb_fine_timing.sv
FINE_TIMING_SCRIPTS := $(wildcard $(FINE_TIMING_DIR)/*.py)

FINE_TIMING_TESTS := paths2k paths4k paths8k step2k step2k_lag2 step8k echo2k echo8k preecho2k \
  noise2k clamp2k clampguard2k reset2k enable2k fill2k fill8k profile2k profile8k target2k \
  place2k_q_early place2k_q_late place2k_g_early place2k_g_late place8k_q_early place8k_q_late \
  place8k_g_early place8k_g_late place8k_g4_early room2k_roomy room2k_tight room2k_mid warm2k scan \
  drop2k_load drop2k_scan drop2k_decide drop8k_decide drop2k_boundary drop2k_place

# Directed cases of the move decision alone
FINE_TIMING_RACE_TESTS := enable_before enable_mid_decision boundary_in_start_clock \
  clamp_last_request profile_ack_mid
FINE_TIMING_RACE_FILES := rtl/common/msh_pkg.sv rtl/fine_timing/msh_ft_pkg.sv \
  rtl/fine_timing/msh_ft_decide.sv $(FINE_TIMING_DIR)/tb_ft_decide_race.sv

# Two-branch build: two-lane cases, and release cases with a second lane that does not contribute
FINE_TIMING_TWO_TESTS := two2k_weights two2k_weak two2k_masked two8k_weights paths2k echo2k \
  step8k scan

FINE_TIMING_RESULTS := $(foreach t,$(FINE_TIMING_TESTS),$(FINE_TIMING_BUILD)/$(t)/result.txt) \
  $(foreach t,$(FINE_TIMING_RACE_TESTS),$(FINE_TIMING_BUILD)/race_$(t)/result.txt) \
  $(foreach t,$(FINE_TIMING_TWO_TESTS),$(FINE_TIMING_BUILD)/two/$(t)/result.txt)

.PHONY: test-fine-timing lint-fine-timing

test-fine-timing: $(FINE_TIMING_RESULTS)
	@cat $(FINE_TIMING_RESULTS)

lint-fine-timing:
	cd $(FINE_TIMING_ROOT) && $(VERILATOR) --lint-only -Wall rtl/lint/msh_lint.vlt \
	  rtl/common/msh_pkg.sv -f rtl/fine_timing/msh_fine_timing.f --top-module msh_fine_timing

$(FINE_TIMING_BUILD)/tb/Vtb: $(FINE_TIMING_SOURCES)
	mkdir -p $(@D)
	$(FINE_TIMING_VERILATOR) $(FINE_TIMING_FILES) --top-module tb_fine_timing \
	  --Mdir $(FINE_TIMING_BUILD)/tb -o Vtb

$(FINE_TIMING_BUILD)/tb2/Vtb: $(FINE_TIMING_SOURCES)
	mkdir -p $(@D)
	$(FINE_TIMING_VERILATOR) +define+MSH_ANTENNAS=2 $(FINE_TIMING_FILES) \
	  --top-module tb_fine_timing --Mdir $(FINE_TIMING_BUILD)/tb2 -o Vtb

$(FINE_TIMING_BUILD)/two/%/result.txt: $(FINE_TIMING_BUILD)/tb2/Vtb $(FINE_TIMING_SCRIPTS)
	@rm -f $@ $(@D)/out.txt
	$(PYTHON) $(FINE_TIMING_TESTS_PY) gen $* $(@D) --seed $(FINE_TIMING_SEED)
	$< +stim=$(@D)/stim.txt +out=$(@D)/out.txt $(FINE_TIMING_RUN_FLAGS) \
	  > $(@D)/sim.log 2>&1 || (tail -20 $(@D)/sim.log; false)
	$(PYTHON) $(FINE_TIMING_TESTS_PY) check $* $(@D)

# Generate, simulate, check; a failed check leaves no result file
$(FINE_TIMING_BUILD)/%/result.txt: $(FINE_TIMING_BUILD)/tb/Vtb $(FINE_TIMING_SCRIPTS)
	@rm -f $@ $(@D)/out.txt
	$(PYTHON) $(FINE_TIMING_TESTS_PY) gen $* $(@D) --seed $(FINE_TIMING_SEED)
	$< +stim=$(@D)/stim.txt +out=$(@D)/out.txt $(FINE_TIMING_RUN_FLAGS) \
	  > $(@D)/sim.log 2>&1 || (tail -20 $(@D)/sim.log; false)
	$(PYTHON) $(FINE_TIMING_TESTS_PY) check $* $(@D)

$(FINE_TIMING_BUILD)/race/Vtb: $(addprefix $(FINE_TIMING_ROOT)/,$(filter rtl/%,$(FINE_TIMING_RACE_FILES))) \
  $(FINE_TIMING_DIR)/tb_ft_decide_race.sv
	mkdir -p $(@D)
	$(FINE_TIMING_VERILATOR) $(FINE_TIMING_RACE_FILES) --top-module tb_ft_decide_race \
	  --Mdir $(FINE_TIMING_BUILD)/race -o Vtb

$(FINE_TIMING_BUILD)/race_%/result.txt: $(FINE_TIMING_BUILD)/race/Vtb
	@rm -f $@
	@mkdir -p $(@D)
	$< +case=$* $(FINE_TIMING_RUN_FLAGS) > $(@D)/sim.log 2>&1 || (tail -20 $(@D)/sim.log; false)
	@grep "^PASS $*$$" $(@D)/sim.log > $@
