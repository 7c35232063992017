# Layout of the receiver on IHP SG13G2: the 2K build, timed at the slow and the fast corner.
# The netlist comes from synthesis (SYNTH_NETLIST_FILES, given by the make target).

export DESIGN_NAME = msh_ofdm_rx
export DESIGN_NICKNAME = msh_ofdm_rx_2k
export PLATFORM = ihp-sg13g2

CONFIG_DIR := $(dir $(DESIGN_CONFIG))
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(CONFIG_DIR)../msh_ofdm_rx.sdc

# The units arrive as modules of their own and stay so in the written netlist
export SYNTH_HIERARCHICAL = 1
export OPENROAD_HIERARCHICAL = 1

# Corners
export CORNERS = slow fast
# Hold is repaired to 0.25 ns of margin, because 0.2 ns left one path 2 ps short at the slow
# corner after routing
export HOLD_SLACK_MARGIN = 0.25

# Memory macros
SRAM_NAMES = $(notdir $(basename $(wildcard $(SRAM_DIR)/lef/RM_IHPSG13_1P_*.lef)))
export ADDITIONAL_LEFS = $(foreach name,$(SRAM_NAMES),$(SRAM_DIR)/lef/$(name).lef)
export ADDITIONAL_GDS = $(foreach name,$(SRAM_NAMES),$(SRAM_DIR)/gds/$(name).gds)
export ADDITIONAL_SLOW_LIBS = \
  $(foreach name,$(SRAM_NAMES),$(SRAM_DIR)/lib/$(name)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = \
  $(foreach name,$(SRAM_NAMES),$(SRAM_DIR)/lib/$(name)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = \
  $(foreach name,$(SRAM_NAMES),$(SRAM_DIR)/lib/$(name)_typ_1p20V_25C.lib)

# Floorplan and placement
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(CONFIG_DIR)pdn.tcl

# Placement by wire length alone; the repairs after placement close the timing
export GPL_TIMING_DRIVEN = 0

# Slack per corner, antenna faults, unrouted nets and areas for the summary
export POST_FINAL_REPORT_TCL = $(CONFIG_DIR)final_figures.tcl
