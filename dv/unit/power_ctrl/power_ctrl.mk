# Power controller unit tests, run with Verilator in $(BUILD)/power_ctrl

POWER_CTRL_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
POWER_CTRL_ROOT := $(abspath $(POWER_CTRL_DIR)/../../..)
BUILD ?= $(POWER_CTRL_ROOT)/build
POWER_CTRL_BUILD := $(abspath $(BUILD))/power_ctrl
POWER_CTRL_SEED ?= 1
VERILATOR ?= verilator

# Registers start from random values; testbench warnings do not stop the build, lint-power-ctrl
# holds the RTL to -Wall
POWER_CTRL_VERILATOR := cd $(POWER_CTRL_ROOT) && $(VERILATOR) --binary --assert --timing -j 2 \
  --timescale 1ns/1ps --x-assign unique --x-initial unique -Wno-fatal
POWER_CTRL_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(POWER_CTRL_SEED)

POWER_CTRL_SOURCES := $(wildcard $(addprefix $(POWER_CTRL_ROOT)/,rtl/common/*.sv \
  rtl/power_ctrl/*.sv rtl/power_ctrl/chk/*.sv) $(POWER_CTRL_DIR)/*.sv)

POWER_CTRL_TESTS := burst drain_slow drain_timeout cancel wake_after_stop wake_time keeper cold \
  reset warm_off lock_lost short_wake tuner_lead random

# The two-branch build runs the branch tests and a few of the release ones
POWER_CTRL_TESTS_TWO := branches branch_sleep burst drain_timeout wake_after_stop random

POWER_CTRL_RESULTS := $(foreach t,$(POWER_CTRL_TESTS),$(POWER_CTRL_BUILD)/$(t)/result.txt) \
  $(foreach t,$(POWER_CTRL_TESTS_TWO),$(POWER_CTRL_BUILD)/two/$(t)/result.txt)

.PHONY: test-power-ctrl lint-power-ctrl

test-power-ctrl: $(POWER_CTRL_RESULTS)
	@cat $(POWER_CTRL_RESULTS)

lint-power-ctrl:
	cd $(POWER_CTRL_ROOT) && $(VERILATOR) --lint-only -Wall rtl/lint/msh_lint.vlt \
	  -f rtl/common/msh_common.f -f rtl/power_ctrl/msh_power_ctrl.f --top-module msh_power_ctrl
	cd $(POWER_CTRL_ROOT) && $(VERILATOR) --lint-only -Wall -DMSH_ANTENNAS=2 rtl/lint/msh_lint.vlt \
	  -f rtl/common/msh_common.f -f rtl/power_ctrl/msh_power_ctrl.f --top-module msh_power_ctrl

$(POWER_CTRL_BUILD)/Vtb: $(POWER_CTRL_SOURCES)
	mkdir -p $(@D)
	$(POWER_CTRL_VERILATOR) -f dv/unit/power_ctrl/tb_msh_power_ctrl.f \
	  --top-module tb_msh_power_ctrl --Mdir $(POWER_CTRL_BUILD)/obj -o ../Vtb \
	  > $(POWER_CTRL_BUILD)/build.log 2>&1 || (tail -30 $(POWER_CTRL_BUILD)/build.log; false)

$(POWER_CTRL_BUILD)/two/Vtb: $(POWER_CTRL_SOURCES)
	mkdir -p $(@D)
	$(POWER_CTRL_VERILATOR) -DMSH_ANTENNAS=2 -f dv/unit/power_ctrl/tb_msh_power_ctrl.f \
	  --top-module tb_msh_power_ctrl --Mdir $(POWER_CTRL_BUILD)/two/obj -o ../Vtb \
	  > $(POWER_CTRL_BUILD)/two/build.log 2>&1 || (tail -30 $(POWER_CTRL_BUILD)/two/build.log; false)

# Simulate; a missing PASS line leaves no result file
$(POWER_CTRL_BUILD)/%/result.txt: $(POWER_CTRL_BUILD)/Vtb
	@rm -f $@
	@mkdir -p $(@D)
	cd $(@D) && $< +test=$* $(POWER_CTRL_RUN_FLAGS) > sim.log 2>&1 || (tail -20 sim.log; false)
	@grep -q "^PASS tb_msh_power_ctrl $*$$" $(@D)/sim.log || (tail -20 $(@D)/sim.log; false)
	@grep -E "^checks" $(@D)/sim.log | sed 's/^/$* /' > $@

$(POWER_CTRL_BUILD)/two/%/result.txt: $(POWER_CTRL_BUILD)/two/Vtb
	@rm -f $@
	@mkdir -p $(@D)
	cd $(@D) && $< +test=$* $(POWER_CTRL_RUN_FLAGS) > sim.log 2>&1 || (tail -20 sim.log; false)
	@grep -q "^PASS tb_msh_power_ctrl $*$$" $(@D)/sim.log || (tail -20 $(@D)/sim.log; false)
	@grep -E "^checks" $(@D)/sim.log | sed 's/^/two-branch $* /' > $@
