# Commands of the team's tools: gatesyn for elaboration checks and synthesis.
# The rest of the Makefile names none of them.

GATESYN ?= gatesyn
PDK_ROOT ?= /opt/pdk
IHP_REF := $(PDK_ROOT)/ihp-sg13g2/libs.ref
STDCELL_VERILOG := $(IHP_REF)/sg13g2_stdcell/verilog/sg13g2_stdcell.v
STDCELL_SLOW_LIB := $(IHP_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
TECH_LEF := $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef
STDCELL_LEF := $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef
SRAM_SLOW_LIBS = $(wildcard $(IHP_REF)/sg13g2_sram/lib/RM_IHPSG13_1P_*_slow_1p08V_125C.lib)
SRAM_MODEL_FILES = $(shell grep -v '^//' $(SRAM_MODELS))

GATESYN_TRUSTED = --ours $(STDCELL_VERILOG) $(addprefix --ours ,$(SRAM_MODEL_FILES))

# Latches, loops, undriven and multiply driven nets are refused; the clock gate cell is the one
# latch we mean, so it stays a black box.
elab-%:
	@mkdir -p $(BUILD)/elab
	$(GATESYN) --run-record $(BUILD)/elab/$*.record lint --top $(TOP) --rules chip --no-latches \
	  --blackbox sg13g2_lgcp_1 -D MSH_SYNTHESIS $(GATESYN_TRUSTED) -f rtl/$*.f

# Synthesis of the default build at the slow corner
synth: $(BUILD)/synth/$(TOP).v

$(BUILD)/synth/$(TOP).v: $(shell find rtl -name '*.sv' -o -name '*.f') syn/$(TOP).sdc
	@mkdir -p $(BUILD)/synth
	$(GATESYN) --top $(TOP) --lib $(STDCELL_SLOW_LIB) $(addprefix --lib ,$(SRAM_SLOW_LIBS)) \
	  --lef $(TECH_LEF) --lef $(STDCELL_LEF) --sdc syn/$(TOP).sdc --same-polarity \
	  --threads $(JOBS) -D MSH_SYNTHESIS -o $@ -f rtl/$(TOP).f > $(BUILD)/synth/synth.log 2>&1 \
	  || (tail -40 $(BUILD)/synth/synth.log; exit 1)
	tail -40 $(BUILD)/synth/synth.log
