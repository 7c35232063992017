# Commands of the team's tools: gatesyn for elaboration checks and synthesis.
# The rest of the Makefile names none of them.

GATESYN ?= gatesyn
PDK_ROOT ?= /opt/pdk
IHP_REF := $(PDK_ROOT)/ihp-sg13g2/libs.ref
STDCELL_VERILOG := $(IHP_REF)/sg13g2_stdcell/verilog/sg13g2_stdcell.v
STDCELL_PRIMITIVES := $(IHP_REF)/sg13g2_stdcell/verilog/sg13g2_udp.v
STDCELL_SLOW_LIB := $(IHP_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
TECH_LEF := $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef
STDCELL_LEF := $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef
SRAM_SLOW_LIBS = $(wildcard $(IHP_REF)/sg13g2_sram/lib/RM_IHPSG13_1P_*_slow_1p08V_125C.lib)
SRAM_LEFS = $(wildcard $(IHP_REF)/sg13g2_sram/lef/RM_IHPSG13_1P_*.lef)
SRAM_MODEL_FILES = $(shell grep -v '^//' $(SRAM_MODELS))

GATESYN_TRUSTED = --ours $(STDCELL_PRIMITIVES) --ours $(STDCELL_VERILOG) \
  $(addprefix --ours ,$(SRAM_MODEL_FILES))

# Latches, loops, undriven and multiply driven nets are refused; the clock gate cell is the one
# latch we mean, so it stays a black box.
elab-%:
	@mkdir -p $(BUILD)/elab
	$(GATESYN) --run-record $(BUILD)/elab/$*.record lint --top $(TOP) --rules chip --no-latches \
	  --blackbox sg13g2_lgcp_1 -D MSH_SYNTHESIS $(GATESYN_TRUSTED) -f rtl/$*.f

# Synthesis of one build (the default unless SYNTH_BUILD names another) at the slow corner:
# netlist, reports and summary.txt.
# Standard cells come first among the Liberty files, since the first sets the units.
SYNTH_BUILD ?= $(TOP)
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_SCRIPT := tools/msh_synth.tcl
SYNTH_SUMMARY := tools/msh_synth_summary.py

synth: $(SYNTH_DIR)/summary.txt

$(SYNTH_DIR)/$(TOP).v: $(shell find rtl -name '*.sv' -o -name '*.f') syn/$(TOP).sdc $(SYNTH_SCRIPT)
	@mkdir -p $(SYNTH_DIR)
	rm -f $(SYNTH_DIR)/synth.record $(SYNTH_DIR)/*.rpt
	MSH_LIBS="$(STDCELL_SLOW_LIB) $(SRAM_SLOW_LIBS)" \
	MSH_LEFS="$(TECH_LEF) $(STDCELL_LEF) $(SRAM_LEFS)" \
	$(GATESYN) --run-record $(SYNTH_DIR)/synth.record $(SYNTH_SCRIPT) \
	  $(SYNTH_DIR) $(TOP) rtl/$(SYNTH_BUILD).f syn/$(TOP).sdc $(JOBS) > $(SYNTH_DIR)/synth.log 2>&1 \
	  || (tail -40 $(SYNTH_DIR)/synth.log; exit 1)

$(SYNTH_DIR)/summary.txt: $(SYNTH_DIR)/$(TOP).v $(SYNTH_SUMMARY)
	$(PYTHON) $(SYNTH_SUMMARY) $(SYNTH_DIR)

# Layout of the 2K build under the stock flow for IHP SG13G2, with laypnr in OpenROAD's place and
# the netlist of gatesyn. Everything lands in $(BUILD)/pnr, with summary.txt beside the flow folder.
FLOW_HOME ?= /opt/orfs/flow
LAYPNR ?= $(shell command -v laypnr)
PNR_BUILD ?= $(TOP)_2k
PNR_DIR = $(BUILD)/pnr
PNR_TARGET ?= finish

.PHONY: pnr
pnr:
	@test -n "$(LAYPNR)" || (echo "pnr: laypnr is not on PATH"; exit 1)
	$(MAKE) --no-print-directory synth SYNTH_BUILD=$(PNR_BUILD) SYNTH_DIR=$(abspath $(PNR_DIR))/synth
	@mkdir -p $(PNR_DIR)/flow
	cd $(PNR_DIR)/flow && MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR))/synth/$(TOP).v \
	  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(JOBS) $(PNR_TARGET) > $(abspath $(PNR_DIR))/flow.log 2>&1 \
	  || (tail -40 $(abspath $(PNR_DIR))/flow.log; exit 1)
ifeq ($(PNR_TARGET),finish)
	$(PYTHON) tools/msh_pnr_summary.py $(PNR_DIR)/flow $(PNR_BUILD) $(PNR_DIR)/summary.txt
else
	@echo "pnr: the flow stopped at $(PNR_TARGET), so no summary is written"
endif

# The team's tools that CI needs on the machine
.PHONY: check-tools
check-tools:
	@command -v $(GATESYN) >/dev/null || { echo "missing tool: $(GATESYN)"; exit 1; }
