# TPS decoder unit test, run with Verilator in $(BUILD)/tps, in the one-branch build and with a
# short case list of its own in the two-branch build

TPS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
TPS_ROOT := $(abspath $(TPS_DIR)/../../..)
BUILD ?= $(TPS_ROOT)/build
TPS_BUILD := $(abspath $(BUILD))/tps
TPS_SEED ?= 1
PYTHON ?= python3
VERILATOR ?= verilator

# Registers start from random values; testbench warnings do not stop the build, lint holds the
# RTL to -Wall
TPS_SIM_FLAGS := --binary --assert --timing -j 2 --timescale 1ns/1ps --x-assign unique \
	--x-initial unique -Wno-fatal -Wno-lint -Wno-style
TPS_RUN_FLAGS := +verilator+seed+$(TPS_SEED) +verilator+rand+reset+2
TPS_SOURCES := $(wildcard $(TPS_ROOT)/rtl/common/*.sv $(TPS_ROOT)/rtl/common/chk/*.sv \
	$(TPS_ROOT)/rtl/tps/*.sv $(TPS_ROOT)/rtl/tps/chk/*.sv $(TPS_DIR)/tb_tps.sv)

.PHONY: test-tps test-tps-one test-tps-two lint-tps

test-tps: test-tps-one test-tps-two

test-tps-one: $(TPS_BUILD)/obj/tb_tps $(TPS_BUILD)/cases.txt
	cd $(TPS_BUILD) && ./obj/tb_tps +cases=$(TPS_BUILD)/cases.txt $(TPS_RUN_FLAGS) \
		> tb_tps.log 2>&1 || (tail -40 tb_tps.log; exit 1)
	grep -q "^PASS tb_tps" $(TPS_BUILD)/tb_tps.log || (tail -40 $(TPS_BUILD)/tb_tps.log; exit 1)
	grep -E "^(TPS decoder|sweep:|lock:|false:|latency:|cell_id|wake|PASS)" $(TPS_BUILD)/tb_tps.log

test-tps-two: $(TPS_BUILD)/two/obj/tb_tps $(TPS_BUILD)/two/cases.txt
	cd $(TPS_BUILD)/two && ./obj/tb_tps +cases=$(TPS_BUILD)/two/cases.txt $(TPS_RUN_FLAGS) \
		> tb_tps.log 2>&1 || (tail -40 tb_tps.log; exit 1)
	grep -q "^PASS tb_tps" $(TPS_BUILD)/two/tb_tps.log || (tail -40 $(TPS_BUILD)/two/tb_tps.log; exit 1)
	grep -E "^(TPS decoder|two_|lock: worst .* seeded|latency:|PASS)" $(TPS_BUILD)/two/tb_tps.log

$(TPS_BUILD)/two/cases.txt: $(TPS_DIR)/gen_tps_cases.py $(TPS_DIR)/tps_model.py
	mkdir -p $(@D)
	cd $(TPS_DIR) && $(PYTHON) gen_tps_cases.py --seed $(TPS_SEED) --branches 2 --out $@

$(TPS_BUILD)/two/obj/tb_tps: $(TPS_SOURCES) $(TPS_DIR)/tb_tps.f
	mkdir -p $(TPS_BUILD)/two
	cd $(TPS_ROOT) && $(VERILATOR) $(TPS_SIM_FLAGS) -DMSH_ANTENNAS=2 -f $(TPS_DIR)/tb_tps.f \
		--top-module tb_tps --Mdir $(TPS_BUILD)/two/obj -o tb_tps > $(TPS_BUILD)/two/build.log 2>&1 \
		|| (cat $(TPS_BUILD)/two/build.log; exit 1)

$(TPS_BUILD)/cases.txt: $(TPS_DIR)/gen_tps_cases.py $(TPS_DIR)/tps_model.py
	mkdir -p $(@D)
	cd $(TPS_DIR) && $(PYTHON) gen_tps_cases.py --seed $(TPS_SEED) --out $@

$(TPS_BUILD)/obj/tb_tps: $(TPS_SOURCES) $(TPS_DIR)/tb_tps.f
	mkdir -p $(TPS_BUILD)
	cd $(TPS_ROOT) && $(VERILATOR) $(TPS_SIM_FLAGS) -f $(TPS_DIR)/tb_tps.f --top-module tb_tps \
		--Mdir $(TPS_BUILD)/obj -o tb_tps > $(TPS_BUILD)/build.log 2>&1 \
		|| (cat $(TPS_BUILD)/build.log; exit 1)

lint-tps:
	cd $(TPS_ROOT) && $(VERILATOR) --lint-only -Wall rtl/lint/msh_lint.vlt \
		-f rtl/common/msh_common.f -f dv/models/msh_sram_models.f -f rtl/tps/msh_tps.f \
		--top-module msh_tps
