# Unit tests of the shared RTL blocks, run with Verilator in $(BUILD)/common

COMMON_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
COMMON_ROOT := $(abspath $(COMMON_DIR)/../../..)
BUILD ?= $(COMMON_ROOT)/build
COMMON_BUILD := $(abspath $(BUILD))/common
COMMON_SEED ?= 1
PYTHON ?= python3
VERILATOR ?= verilator

COMMON_TESTS := msh_cmul_tb msh_sincos_tb msh_cordic_vec_tb msh_rotator_tb msh_ram_sp_tb \
	msh_clock_gate_tb msh_reset_sync_tb
COMMON_MODULES := msh_ram_sp msh_clock_gate msh_reset_sync msh_cmul msh_sincos msh_cordic_vec \
	msh_rotator

# Registers start from random values; testbench warnings do not stop the build, lint-common
# holds the RTL to -Wall
COMMON_SIM_FLAGS := --binary --assert --timing -Wno-fatal --x-assign unique --x-initial unique
COMMON_RUN_FLAGS := +verilator+seed+$(COMMON_SEED) +verilator+rand+reset+2

.PHONY: test-common lint-common

test-common: $(addprefix test-common-,$(COMMON_TESTS))

lint-common: $(addprefix lint-common-,$(COMMON_MODULES))

$(COMMON_BUILD)/vectors/done: $(COMMON_DIR)/msh_common_vectors.py
	mkdir -p $(@D)
	$(PYTHON) $< $(@D) $(COMMON_SEED)
	touch $@

test-common-%: $(COMMON_BUILD)/vectors/done
	cd $(COMMON_ROOT) && $(VERILATOR) $(COMMON_SIM_FLAGS) -f dv/unit/common/$*.f \
		--top-module $* --Mdir $(COMMON_BUILD)/obj_$* -o $* > $(COMMON_BUILD)/$*.build.log 2>&1 \
		|| (cat $(COMMON_BUILD)/$*.build.log; exit 1)
	cd $(COMMON_BUILD) && ./obj_$*/$* +vectors=$(COMMON_BUILD)/vectors $(COMMON_RUN_FLAGS) \
		> $*.log 2>&1 || (cat $*.log; exit 1)
	grep -q "^PASS $*" $(COMMON_BUILD)/$*.log || (cat $(COMMON_BUILD)/$*.log; exit 1)
	grep -E "checked|PASS" $(COMMON_BUILD)/$*.log

lint-common-%:
	cd $(COMMON_ROOT) && $(VERILATOR) --lint-only -Wall rtl/lint/msh_lint.vlt \
		-f rtl/common/msh_common.f -f dv/models/msh_sram_models.f --top-module $*
