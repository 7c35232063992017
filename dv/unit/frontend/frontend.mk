# Front-end unit tests (input conditioning and resampler), run with Verilator in $(BUILD)/frontend

FRONTEND_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
FRONTEND_ROOT := $(abspath $(FRONTEND_DIR)/../../..)
BUILD ?= $(FRONTEND_ROOT)/build
FRONTEND_BUILD := $(abspath $(BUILD))/frontend
FRONTEND_SEED ?= 1
PYTHON ?= python3
VERILATOR ?= verilator

# Registers start from random values; testbench warnings do not stop the build, lint-frontend
# holds the RTL to -Wall
FRONTEND_VERILATOR := cd $(FRONTEND_ROOT) && $(VERILATOR) --binary --assert --timing -j 2 \
  --timescale 1ns/1ps --x-assign unique --x-initial unique -Wno-fatal
FRONTEND_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(FRONTEND_SEED)
FRONTEND_TESTS_PY := $(FRONTEND_DIR)/frontend_tests.py
FRONTEND_TWO_PY := $(FRONTEND_DIR)/frontend_two_tests.py

FRONTEND_COMMON := -f rtl/common/msh_common.f -f rtl/common/chk/msh_common_chk.f
FRONTEND_COND_FILES := $(FRONTEND_COMMON) -f rtl/input_cond/msh_input_cond.f \
  -f rtl/input_cond/chk/msh_input_cond_chk.f $(FRONTEND_DIR)/tb_msh_input_cond.sv
FRONTEND_RSMP_FILES := $(FRONTEND_COMMON) -f rtl/resampler/msh_resampler.f \
  -f rtl/resampler/chk/msh_resampler_chk.f $(FRONTEND_DIR)/tb_msh_resampler.sv

FRONTEND_SOURCES := $(wildcard $(addprefix $(FRONTEND_ROOT)/,rtl/common/*.sv rtl/common/chk/*.sv \
  rtl/input_cond/*.sv rtl/input_cond/chk/*.sv rtl/resampler/*.sv rtl/resampler/chk/*.sv) \
  $(FRONTEND_DIR)/*.sv)
FRONTEND_SCRIPTS := $(wildcard $(FRONTEND_DIR)/*.py)

# Tests per build: ADC_W 12 runs every conditioning test, ADC_W 8 all but the imbalance, steady,
# clipping and restore ones
FRONTEND_COND12_TESTS := nco dc dc_step iq restore drop reset agc_rise agc_fall agc_steady agc_clip agc_manual \
  agc_restore agc_reset agc_limits agc_steep agc_shallow
FRONTEND_COND8_TESTS := nco dc dc_step drop reset agc_rise agc_fall agc_manual agc_reset
FRONTEND_RSMP_TESTS := bw8 bw7 bw6 bw5 alias8 alias7 alias6 alias5 ppm_up ppm_down ppm8 load \
  reset

# Two-branch build (MSH_ANTENNAS 2): each branch against the model on its own input, branch 0
# against the one-branch build on the same stimulus, and one-branch tests played on branch 1 alone
FRONTEND_COND2_TESTS := dual enable alone_restore alone_agc_reset
FRONTEND_RSMP2_TESTS := dual enable alone_load

FRONTEND_RESULTS := \
  $(foreach t,$(FRONTEND_COND12_TESTS),$(FRONTEND_BUILD)/cond12_$(t)/result.txt) \
  $(foreach t,$(FRONTEND_COND8_TESTS),$(FRONTEND_BUILD)/cond8_$(t)/result.txt) \
  $(foreach t,$(FRONTEND_RSMP_TESTS),$(FRONTEND_BUILD)/rsmp_$(t)/result.txt) \
  $(foreach t,$(FRONTEND_COND2_TESTS),$(FRONTEND_BUILD)/cond2_$(t)/result.txt) \
  $(foreach t,$(FRONTEND_RSMP2_TESTS),$(FRONTEND_BUILD)/rsmp2_$(t)/result.txt)

.PHONY: test-frontend lint-frontend test-frontend-cond12 test-frontend-cond8 test-frontend-rsmp \
  test-frontend-two

test-frontend: $(FRONTEND_RESULTS)
	@cat $(FRONTEND_RESULTS)

# Each testbench's tests alone (the mutant table names the resampler's, which catch its faults)
test-frontend-cond12: $(filter $(FRONTEND_BUILD)/cond12_%,$(FRONTEND_RESULTS))
	@cat $^
test-frontend-cond8: $(filter $(FRONTEND_BUILD)/cond8_%,$(FRONTEND_RESULTS))
	@cat $^
test-frontend-rsmp: $(filter $(FRONTEND_BUILD)/rsmp_%,$(FRONTEND_RESULTS))
	@cat $^
test-frontend-two: $(filter $(FRONTEND_BUILD)/cond2_% $(FRONTEND_BUILD)/rsmp2_%,$(FRONTEND_RESULTS))
	@cat $^

lint-frontend:
	cd $(FRONTEND_ROOT) && for top in msh_input_cond msh_resampler; do \
	  for antennas in 1 2; do \
	    $(VERILATOR) --lint-only -Wall -DMSH_ANTENNAS=$$antennas rtl/lint/msh_lint.vlt \
	      -f rtl/common/msh_common.f -f rtl/input_cond/msh_input_cond.f \
	      -f rtl/resampler/msh_resampler.f --top-module $$top || exit 1; \
	  done; \
	done

$(FRONTEND_BUILD)/cond12/Vtb: $(FRONTEND_SOURCES)
	mkdir -p $(@D)
	$(FRONTEND_VERILATOR) -DMSH_ADC_W=12 $(FRONTEND_COND_FILES) --top-module tb_msh_input_cond \
	  --Mdir $(FRONTEND_BUILD)/cond12 -o Vtb

$(FRONTEND_BUILD)/cond8/Vtb: $(FRONTEND_SOURCES)
	mkdir -p $(@D)
	$(FRONTEND_VERILATOR) -DMSH_ADC_W=8 $(FRONTEND_COND_FILES) --top-module tb_msh_input_cond \
	  --Mdir $(FRONTEND_BUILD)/cond8 -o Vtb

$(FRONTEND_BUILD)/rsmp/Vtb: $(FRONTEND_SOURCES)
	mkdir -p $(@D)
	$(FRONTEND_VERILATOR) $(FRONTEND_RSMP_FILES) --top-module tb_msh_resampler \
	  --Mdir $(FRONTEND_BUILD)/rsmp -o Vtb

$(FRONTEND_BUILD)/cond2/Vtb: $(FRONTEND_SOURCES)
	mkdir -p $(@D)
	$(FRONTEND_VERILATOR) -DMSH_ADC_W=12 -DMSH_ANTENNAS=2 $(FRONTEND_COND_FILES) \
	  --top-module tb_msh_input_cond --Mdir $(FRONTEND_BUILD)/cond2 -o Vtb

$(FRONTEND_BUILD)/rsmp2/Vtb: $(FRONTEND_SOURCES)
	mkdir -p $(@D)
	$(FRONTEND_VERILATOR) -DMSH_ANTENNAS=2 $(FRONTEND_RSMP_FILES) --top-module tb_msh_resampler \
	  --Mdir $(FRONTEND_BUILD)/rsmp2 -o Vtb

# Generate, simulate, check; a failed check leaves no result file
$(FRONTEND_BUILD)/cond12_%/result.txt: $(FRONTEND_BUILD)/cond12/Vtb $(FRONTEND_SCRIPTS)
	@rm -f $@ $(@D)/out.txt
	$(PYTHON) $(FRONTEND_TESTS_PY) gen cond_$* $(@D) --adc-w 12 --seed $(FRONTEND_SEED)
	$< +stim=$(@D)/stim.txt +out=$(@D)/out.txt $(FRONTEND_RUN_FLAGS) \
	  > $(@D)/sim.log 2>&1 || (tail -20 $(@D)/sim.log; false)
	$(PYTHON) $(FRONTEND_TESTS_PY) check cond_$* $(@D)

$(FRONTEND_BUILD)/cond8_%/result.txt: $(FRONTEND_BUILD)/cond8/Vtb $(FRONTEND_SCRIPTS)
	@rm -f $@ $(@D)/out.txt
	$(PYTHON) $(FRONTEND_TESTS_PY) gen cond_$* $(@D) --adc-w 8 --seed $(FRONTEND_SEED)
	$< +stim=$(@D)/stim.txt +out=$(@D)/out.txt $(FRONTEND_RUN_FLAGS) \
	  > $(@D)/sim.log 2>&1 || (tail -20 $(@D)/sim.log; false)
	$(PYTHON) $(FRONTEND_TESTS_PY) check cond_$* $(@D)

$(FRONTEND_BUILD)/rsmp_%/result.txt: $(FRONTEND_BUILD)/rsmp/Vtb $(FRONTEND_SCRIPTS)
	@rm -f $@ $(@D)/out.txt
	$(PYTHON) $(FRONTEND_TESTS_PY) gen rsmp_$* $(@D) --seed $(FRONTEND_SEED)
	$< +stim=$(@D)/stim.txt +out=$(@D)/out.txt $(FRONTEND_RUN_FLAGS) \
	  > $(@D)/sim.log 2>&1 || (tail -20 $(@D)/sim.log; false)
	$(PYTHON) $(FRONTEND_TESTS_PY) check rsmp_$* $(@D)

# Two-branch runs also play branch 0's part alone through the one-branch build
$(FRONTEND_BUILD)/cond2_%/result.txt: $(FRONTEND_BUILD)/cond2/Vtb $(FRONTEND_BUILD)/cond12/Vtb \
  $(FRONTEND_SCRIPTS)
	@rm -f $@ $(@D)/out.txt $(@D)/out_one.txt
	$(PYTHON) $(FRONTEND_TWO_PY) gen cond_$* $(@D) --adc-w 12 --seed $(FRONTEND_SEED)
	$< +stim=$(@D)/stim.txt +out=$(@D)/out.txt $(FRONTEND_RUN_FLAGS) \
	  > $(@D)/sim.log 2>&1 || (tail -20 $(@D)/sim.log; false)
	$(FRONTEND_BUILD)/cond12/Vtb +stim=$(@D)/stim_one.txt +out=$(@D)/out_one.txt \
	  $(FRONTEND_RUN_FLAGS) > $(@D)/sim_one.log 2>&1 || (tail -20 $(@D)/sim_one.log; false)
	$(PYTHON) $(FRONTEND_TWO_PY) check cond_$* $(@D)

$(FRONTEND_BUILD)/rsmp2_%/result.txt: $(FRONTEND_BUILD)/rsmp2/Vtb $(FRONTEND_BUILD)/rsmp/Vtb \
  $(FRONTEND_SCRIPTS)
	@rm -f $@ $(@D)/out.txt $(@D)/out_one.txt
	$(PYTHON) $(FRONTEND_TWO_PY) gen rsmp_$* $(@D) --seed $(FRONTEND_SEED)
	$< +stim=$(@D)/stim.txt +out=$(@D)/out.txt $(FRONTEND_RUN_FLAGS) \
	  > $(@D)/sim.log 2>&1 || (tail -20 $(@D)/sim.log; false)
	$(FRONTEND_BUILD)/rsmp/Vtb +stim=$(@D)/stim_one.txt +out=$(@D)/out_one.txt \
	  $(FRONTEND_RUN_FLAGS) > $(@D)/sim_one.log 2>&1 || (tail -20 $(@D)/sim_one.log; false)
	$(PYTHON) $(FRONTEND_TWO_PY) check rsmp_$* $(@D)
