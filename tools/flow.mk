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
SYNTH_STAGES ?=
SYNTH_SCRIPT := tools/msh_synth.tcl
SYNTH_SUMMARY := tools/msh_synth_summary.py

synth: $(SYNTH_DIR)/summary.txt

$(SYNTH_DIR)/$(TOP).v: $(shell find rtl -name '*.sv' -o -name '*.f') syn/$(TOP).sdc $(SYNTH_SCRIPT)
	@mkdir -p $(SYNTH_DIR)
	rm -f $(SYNTH_DIR)/synth.record $(SYNTH_DIR)/*.rpt
	MSH_LIBS="$(STDCELL_SLOW_LIB) $(SRAM_SLOW_LIBS)" \
	MSH_LEFS="$(TECH_LEF) $(STDCELL_LEF) $(SRAM_LEFS)" \
	$(GATESYN) --run-record $(SYNTH_DIR)/synth.record $(SYNTH_SCRIPT) \
	  $(SYNTH_DIR) $(TOP) rtl/$(SYNTH_BUILD).f syn/$(TOP).sdc $(JOBS) $(SYNTH_STAGES) \
	  > $(SYNTH_DIR)/synth.log 2>&1 \
	  || (tail -40 $(SYNTH_DIR)/synth.log; exit 1)

$(SYNTH_DIR)/summary.txt: $(SYNTH_DIR)/$(TOP).v $(SYNTH_SUMMARY)
	$(PYTHON) $(SYNTH_SUMMARY) $(SYNTH_DIR)

# Layout of the 2K build under the stock flow for IHP SG13G2, with laypnr in OpenROAD's place and
# the netlist of gatesyn. Everything lands in $(BUILD)/pnr, with summary.txt beside the flow folder.
# The units stay whole modules with the ports of the text, through synthesis (MSH_KEEP_MODULES) and
# layout (msh_pnr_keep_modules.tcl before the floorplan, beside OPENROAD_HIERARCHICAL in
# syn/pnr/config.mk), so that the routed netlist can be proven unit by unit. Unit inputs that
# nothing inside reads go back onto their drivers' nets before the netlist is written
# (msh_pnr_restore_inputs.tcl), since laypnr leaves them on a net without a driver.
FLOW_HOME ?= /opt/orfs/flow
LAYPNR ?= $(shell command -v laypnr)
PNR_BUILD ?= $(TOP)_2k
PNR_DIR = $(BUILD)/pnr
PNR_TARGET ?= finish
PNR_UNITS = msh_regfile msh_power_ctrl msh_input_cond msh_resampler msh_acquisition msh_window \
  msh_fft msh_carrier_seq msh_sync_track msh_chan_est msh_equalizer msh_tps msh_fine_timing

.PHONY: pnr
pnr:
	@test -n "$(LAYPNR)" || (echo "pnr: laypnr is not on PATH"; exit 1)
	MSH_KEEP_MODULES="$(PNR_UNITS)" $(MAKE) --no-print-directory synth SYNTH_BUILD=$(PNR_BUILD) \
	  SYNTH_DIR=$(abspath $(PNR_DIR))/synth SYNTH_STAGES=$(abspath $(PNR_DIR))/synth/stages
	@mkdir -p $(PNR_DIR)/flow
	cd $(PNR_DIR)/flow && MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk PRE_FLOORPLAN_TCL=$(CURDIR)/tools/msh_pnr_keep_modules.tcl \
	  PRE_FINAL_REPORT_TCL=$(CURDIR)/tools/msh_pnr_restore_inputs.tcl \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR))/synth/$(TOP).v \
	  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(JOBS) $(PNR_TARGET) > $(abspath $(PNR_DIR))/flow.log 2>&1 \
	  || (tail -40 $(abspath $(PNR_DIR))/flow.log; exit 1)
ifeq ($(PNR_TARGET),finish)
	$(PYTHON) tools/msh_pnr_summary.py $(PNR_DIR)/flow $(PNR_BUILD) $(PNR_DIR)/summary.txt
else
	@echo "pnr: the flow stopped at $(PNR_TARGET), so no summary is written"
endif

# Equivalence of the routed netlist of make pnr with the RTL, in two steps that each must end in
# exit 0. The synthesis job proves the netlist of pnr's synthesis equal to the RTL as a whole,
# guided by the inner stages that this synthesis wrote. The layout jobs then prove the routed
# netlist equal to that netlist, one job for each unit and one for the top, whose units are black
# boxes compared at their pins. Macros are compared at their pins throughout. Inputs are copied
# one folder below each job's working folder, since eqcheck refuses inputs there and paths
# through links. The reference may hold x where an array is read by an index wider than the array
# (SV-276), so an x of the reference may take any value (golden_x: dont_care). Both designs start
# from a reset of four clocks. Every job runs, and eqcheck.txt lists each job's exit, time and
# verdict.
EQCHECK ?= eqcheck
EQCHECK_DIR = $(abspath $(PNR_DIR))/eqcheck
EQCHECK_WALL ?= 2700
EQCHECK_JOBS ?= synthesis $(PNR_UNITS) $(TOP)
PNR_SYNTH = $(abspath $(PNR_DIR))/synth
PNR_RESULTS = $(abspath $(PNR_DIR))/flow/results/ihp-sg13g2/$(PNR_BUILD)/base
STDCELL_TYP_LIB := $(IHP_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
SRAM_TYP_LIBS = $(wildcard $(IHP_REF)/sg13g2_sram/lib/RM_IHPSG13_1P_*_typ_1p20V_25C.lib)
comma := ,

.PHONY: eqcheck
eqcheck:
	@test -f $(PNR_RESULTS)/6_final.v || (echo "eqcheck: no routed netlist, run make pnr"; exit 1)
	@test -d $(PNR_SYNTH)/stages || (echo "eqcheck: no inner stages, run make pnr"; exit 1)
	@mkdir -p $(EQCHECK_DIR) && rm -f $(EQCHECK_DIR)/eqcheck.txt
	@failed=0; for job in $(EQCHECK_JOBS); do \
	  $(MAKE) --no-print-directory eqcheck-job EQCHECK_TOP=$$job || failed=1; \
	done; cat $(EQCHECK_DIR)/eqcheck.txt; \
	if [ $$failed = 0 ]; then echo "eqcheck: every job passed"; else echo "eqcheck: FAILED"; fi; \
	exit $$failed

EQCHECK_JOB_DIR = $(EQCHECK_DIR)/$(EQCHECK_TOP)
EQCHECK_IS_SYNTH = $(filter synthesis,$(EQCHECK_TOP))
EQCHECK_IS_TOP = $(filter $(TOP),$(EQCHECK_TOP))
EQCHECK_MODULE = $(if $(EQCHECK_IS_SYNTH),$(TOP),$(EQCHECK_TOP))

EQCHECK_SETTINGS = $(if $(EQCHECK_IS_SYNTH),"coarse_cells: true" "hints: ['in/stages']")

.PHONY: eqcheck-job
eqcheck-job:
	rm -rf $(EQCHECK_JOB_DIR) && mkdir -p $(EQCHECK_JOB_DIR)/in
ifneq ($(EQCHECK_IS_SYNTH),)
	cp $(PNR_SYNTH)/ref.v $(PNR_SYNTH)/ref.v.boxes $(EQCHECK_JOB_DIR)/in/
	cp $(PNR_SYNTH)/$(TOP).v $(EQCHECK_JOB_DIR)/in/net.v
	cp -r $(PNR_SYNTH)/stages $(EQCHECK_JOB_DIR)/in/stages
else ifneq ($(EQCHECK_IS_TOP),)
	$(GATESYN) ref --top $(TOP) -D MSH_SYNTHESIS $(addprefix --blackbox ,$(PNR_UNITS)) \
	  $(addprefix --lib ,$(STDCELL_TYP_LIB) $(SRAM_TYP_LIBS)) -o $(EQCHECK_JOB_DIR)/boxes.v \
	  -f rtl/$(PNR_BUILD).f > $(EQCHECK_JOB_DIR)/boxes.log 2>&1
	cp $(EQCHECK_JOB_DIR)/boxes.v.boxes $(EQCHECK_JOB_DIR)/in/ref.v.boxes
else
	echo '// no black boxes' > $(EQCHECK_JOB_DIR)/in/ref.v.boxes
endif
ifeq ($(EQCHECK_IS_SYNTH),)
	$(PYTHON) tools/msh_netlist_part.py $(PNR_SYNTH)/$(TOP).v $(EQCHECK_TOP) \
	  $(EQCHECK_JOB_DIR)/in/ref.v $(if $(EQCHECK_IS_TOP),--alone)
	$(PYTHON) tools/msh_netlist_part.py $(PNR_RESULTS)/6_final.v $(EQCHECK_TOP) \
	  $(EQCHECK_JOB_DIR)/in/net.v $(if $(EQCHECK_IS_TOP),--alone)
endif
	printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(EQCHECK_MODULE)'" \
	  "verilog_design2_top: '$(EQCHECK_MODULE)'" \
	  "liberty_files: [$(subst $(eval) ,$(comma) ,$(strip $(STDCELL_TYP_LIB) $(SRAM_TYP_LIBS)))]" \
	  "mode: replace" \
	  "golden_x: dont_care" \
	  "clock: ['clk']" \
	  "reset: {rst_n: 0}" \
	  "reset_cycles: 4" \
	  "report_json: report.json" \
	  "log_file: eqcheck.log" \
	  "threads: $(JOBS)" \
	  "budget_wall_s: $(EQCHECK_WALL)" $(EQCHECK_SETTINGS) > $(EQCHECK_JOB_DIR)/job.yaml
	cd $(EQCHECK_JOB_DIR) && start=$$(date +%s); $(EQCHECK) --config job.yaml > run.log 2>&1; \
	  code=$$?; verdict=$$(grep -o 'Verdict: .*' run.log | tail -1); \
	  printf '%-18s exit %s  %5s s  %s\n' $(EQCHECK_TOP) $$code $$(($$(date +%s) - start)) \
	  "$$verdict" >> $(EQCHECK_DIR)/eqcheck.txt; exit $$code

# The 2K netlist of make pnr's synthesis in Poppy, from unknown state with the kit's cell models and
# no timing: every control output must be known from the reset release on.
POPPY ?= poppy
STDCELL_PRIMITIVES_DIR := $(IHP_REF)/sg13g2_stdcell/verilog
GATE_RESET_DIR = $(abspath $(BUILD))/gate

.PHONY: gate-reset
gate-reset:
	@test -f $(PNR_DIR)/synth/$(TOP).v || (echo "gate-reset: no netlist, run make pnr"; exit 1)
	@mkdir -p $(GATE_RESET_DIR)
	$(POPPY) sim $(shell grep '^+define+' rtl/$(PNR_BUILD).f) -nospecify --timescale 1ns/1ps \
	  rtl/common/msh_pkg.sv $(STDCELL_PRIMITIVES) $(STDCELL_VERILOG) $(SRAM_MODEL_FILES) \
	  $(PNR_DIR)/synth/$(TOP).v dv/gate/tb_msh_netlist_reset.sv --top tb_msh_netlist_reset \
	  > $(GATE_RESET_DIR)/sim.log 2>&1 || (tail -20 $(GATE_RESET_DIR)/sim.log; exit 1)
	@grep '^PASS' $(GATE_RESET_DIR)/sim.log || (echo "gate-reset: no pass line"; exit 1)

# A top-level test on the netlist of make synth (the default build unless SYNTH_BUILD names
# another) in Poppy, from unknown state, with the kit's cell models, the SRAM simulation models and
# no timing. The C++ harness of the RTL runs drives the ports through DPI-C, built with the build's
# ADC width, and run_gate.py checks the output with the RTL runs' model checks. Each test also runs
# on the build's RTL with the top's checkers in the verilated harness of the top-level tests, built
# in $(GLS_DIR)/rtl, and the netlist run's beats, status lines and harness notes must match that
# run's exactly.
GLS_DIR = $(abspath $(BUILD))/gls
GLS_NETLIST = $(abspath $(SYNTH_DIR))/$(TOP).v
GLS_TESTS ?= t2k_g4_ra t8k_g32_ra_short
GLS_TIMEOUT ?= 14400
GLS_DEFINES = $(shell grep '^+define+' rtl/$(SYNTH_BUILD).f)
GLS_ADC_W = $(or $(patsubst +define+MSH_ADC_W=%,%,$(filter +define+MSH_ADC_W=%,$(GLS_DEFINES))),12)
GLS_SIM = $(POPPY) sim $(GLS_DEFINES) -nospecify --timescale 1ns/1ps --threads $(JOBS) \
  -sv_lib $(GLS_DIR)/msh_gate_dpi $(CURDIR)/rtl/common/msh_pkg.sv $(STDCELL_PRIMITIVES) \
  $(STDCELL_VERILOG) $(abspath $(SRAM_MODEL_FILES)) $(GLS_NETLIST) \
  $(CURDIR)/dv/gate/tb_msh_gate_top.sv --top tb_msh_gate_top

.PHONY: gls
gls: $(SYNTH_DIR)/$(TOP).v
	@mkdir -p $(GLS_DIR)
	$(CXX) -O2 -std=c++17 -fPIC -shared -DMSH_ADC_W=$(GLS_ADC_W) -Idv/gate/shim -Idv/harness \
	  -Iinclude dv/gate/msh_gate_dpi.cpp -o $(GLS_DIR)/msh_gate_dpi.so
	$(PYTHON) dv/gate/run_gate.py --build-dir $(GLS_DIR) --filelist rtl/$(SYNTH_BUILD).f \
	  --tests $(GLS_TESTS) --timeout $(GLS_TIMEOUT) --simulate "$(GLS_SIM)" \
	  --rtl-filelist rtl/$(SYNTH_BUILD).f --rtl-filelist $(SRAM_MODELS) \
	  --rtl-filelist $(TOP_CHECKERS) \
	  --verilate "$(VERILATOR)" --jobs $(JOBS)

# The team's tools that CI needs on the machine
.PHONY: check-tools
check-tools:
	@command -v $(GATESYN) >/dev/null || { echo "missing tool: $(GATESYN)"; exit 1; }
