# Register file unit test, run with Verilator in $(BUILD)/regfile for the default, 4K, 2K and
# two-branch builds, and a compile-time check of the C register header

REGFILE_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
REGFILE_ROOT := $(abspath $(REGFILE_DIR)/../../..)
BUILD ?= $(REGFILE_ROOT)/build
REGFILE_BUILD := $(abspath $(BUILD))/regfile
REGFILE_SEED ?= 1
VERILATOR ?= verilator
CC ?= cc

REGFILE_BUILDS := default 4k 2k two
REGFILE_DEFINES_default :=
REGFILE_DEFINES_4k := -DMSH_MAX_FFT_LOG2=12 -DMSH_ADC_W=10 -DMSH_CE_W=12
REGFILE_DEFINES_2k := -DMSH_MAX_FFT_LOG2=11 -DMSH_ADC_W=8 -DMSH_CE_W=10
REGFILE_DEFINES_two := -DMSH_ANTENNAS=2

# Registers start from random values; testbench warnings do not stop the build, and the lint
# target holds the RTL to -Wall
REGFILE_SIM_FLAGS := --binary --assert --timing -Wno-fatal --x-assign unique --x-initial unique \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1"
REGFILE_RUN_FLAGS := +seed=$(REGFILE_SEED) +verilator+seed+$(REGFILE_SEED) +verilator+rand+reset+2

.PHONY: test-regfile test-regfile-header lint-regfile

test-regfile: test-regfile-header $(addprefix test-regfile-,$(REGFILE_BUILDS))

test-regfile-header:
	@mkdir -p $(REGFILE_BUILD)
	$(CC) -std=c11 -Wall -Wextra -Werror -I$(REGFILE_ROOT)/include \
		$(REGFILE_ROOT)/dv/unit/regfile/msh_regs_check.c -o $(REGFILE_BUILD)/msh_regs_check
	$(REGFILE_BUILD)/msh_regs_check

test-regfile-%:
	@mkdir -p $(REGFILE_BUILD)
	cd $(REGFILE_ROOT) && $(VERILATOR) $(REGFILE_SIM_FLAGS) $(REGFILE_DEFINES_$*) \
		rtl/lint/msh_lint.vlt -f dv/unit/regfile/tb_msh_regfile.f --top-module tb_msh_regfile \
		--Mdir $(REGFILE_BUILD)/obj_$* -o tb_msh_regfile > $(REGFILE_BUILD)/$*.build.log 2>&1 \
		|| (cat $(REGFILE_BUILD)/$*.build.log; exit 1)
	cd $(REGFILE_BUILD) && ./obj_$*/tb_msh_regfile $(REGFILE_RUN_FLAGS) > $*.log 2>&1 \
		|| (cat $*.log; exit 1)
	grep -q "^PASS tb_msh_regfile" $(REGFILE_BUILD)/$*.log || (cat $(REGFILE_BUILD)/$*.log; exit 1)
	grep -E "^checks|^PASS" $(REGFILE_BUILD)/$*.log

lint-regfile: $(addprefix lint-regfile-,$(REGFILE_BUILDS))

lint-regfile-%:
	cd $(REGFILE_ROOT) && $(VERILATOR) --lint-only -Wall $(REGFILE_DEFINES_$*) \
		rtl/lint/msh_lint.vlt -f rtl/common/msh_common.f -f rtl/regfile/msh_regfile.f \
		-f dv/models/msh_sram_models.f --top-module msh_regfile
