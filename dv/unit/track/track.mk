# Carrier sequencer and tracking unit tests, run from the repository root
#   make test-track    sequencer drain and tracking cold path against the Python model, and the
#                      tracking warm path, at the default carrier width and at both ends of its
#                      range (CE_W 10 and 14), and the loops' multiplier against the simulator's
#                      own product; in the two-branch build the sequencer at CE_W 12, the tracking
#                      cold path with the two-branch search cases, and the branch weights, noise
#                      sums and branch control against the model

TRACK_DIR := dv/unit/track
TRACK_BUILD ?= $(BUILD)/track
TRACK_SEED ?= 1
TRACK_PYTHON ?= $(PYTHON)
TRACK_WIDTHS := 12 10 14

# Registers start from random values; testbench warnings do not stop the build, lint holds the
# RTL to -Wall
TRACK_VERILATOR := $(VERILATOR) --binary --assert --timing -j 2 --timescale 1ns/1ps \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style
TRACK_RUN_FLAGS := +verilator+seed+$(TRACK_SEED) +verilator+rand+reset+2

TRACK_COMMON := -f rtl/common/msh_common.f -f rtl/common/chk/msh_common_chk.f \
  -f dv/models/msh_sram_models.f
TRACK_SEQ_FILES := $(TRACK_COMMON) -f rtl/carrier_seq/msh_carrier_seq.f \
  -f rtl/carrier_seq/chk/msh_carrier_seq_chk.f $(TRACK_DIR)/tb_carrier_seq.sv
TRACK_SYNC_FILES := $(TRACK_COMMON) -f rtl/sync_track/msh_sync_track.f \
  -f rtl/sync_track/chk/msh_sync_track_chk.f $(TRACK_DIR)/tb_sync_track.sv
TRACK_SEQ_SOURCES := $(wildcard rtl/common/*.sv rtl/common/chk/*.sv rtl/carrier_seq/*.sv \
  rtl/carrier_seq/chk/*.sv $(TRACK_DIR)/tb_carrier_seq.sv)
TRACK_SYNC_SOURCES := $(wildcard rtl/common/*.sv rtl/common/chk/*.sv rtl/sync_track/*.sv \
  rtl/sync_track/chk/*.sv $(TRACK_DIR)/tb_sync_track.sv)
TRACK_MODEL := $(TRACK_DIR)/track_model.py

# Runs a testbench and passes only on its closing PASSED line
#   $(1) binary, $(2) script, $(3) log
define track_run
	@$(1) +cases=$(2) $(TRACK_RUN_FLAGS) > $(3) 2>&1; status=$$?; \
	grep -E "^(search|loop|acquisition|carrier sequencer|tracking|drain)" $(3); \
	if [ $$status -eq 0 ] && grep -q "test PASSED" $(3); then true; \
	else echo "FAIL: see $(3)"; tail -5 $(3); false; fi
endef

# Script, testbench build and run of one unit at one carrier width
#   $(1) unit (seq or sync), $(2) width, $(3) generator, $(4) top, $(5) files, $(6) sources
define track_unit
$(TRACK_BUILD)/$(1)_cases_$(2).txt: $(TRACK_DIR)/$(3) $(TRACK_MODEL)
	@mkdir -p $$(@D)
	$(TRACK_PYTHON) $(TRACK_DIR)/$(3) --seed $(TRACK_SEED) --ce-w $(2) --out $$@

$(TRACK_BUILD)/$(1)_$(2)/V$(4): $(6)
	@mkdir -p $(TRACK_BUILD)
	$(TRACK_VERILATOR) -DMSH_CE_W=$(2) $(5) --top-module $(4) -Mdir $$(@D) -o V$(4) \
	  > $(TRACK_BUILD)/$(1)_$(2).build.log 2>&1 \
	  || (tail -20 $(TRACK_BUILD)/$(1)_$(2).build.log; false)

.PHONY: test-track-$(1)-$(2)
test-track-$(1)-$(2): $(TRACK_BUILD)/$(1)_$(2)/V$(4) $(TRACK_BUILD)/$(1)_cases_$(2).txt
	@echo "== $(4), CE_W $(2)"
	$$(call track_run,$$<,$(TRACK_BUILD)/$(1)_cases_$(2).txt,$(TRACK_BUILD)/$(1)_$(2).log)
endef

$(foreach w,$(TRACK_WIDTHS),$(eval $(call track_unit,seq,$(w),gen_seq_cases.py,tb_carrier_seq,$(TRACK_SEQ_FILES),$(TRACK_SEQ_SOURCES))))
$(foreach w,$(TRACK_WIDTHS),$(eval $(call track_unit,sync,$(w),gen_track_cases.py,tb_sync_track,$(TRACK_SYNC_FILES),$(TRACK_SYNC_SOURCES))))

# Two-branch sequencer: two lanes with their own data and exponents, capture flags and weights
TRACK_SEQ_TWO_BUILD := $(TRACK_BUILD)/seq_two_12

$(TRACK_BUILD)/seq_two_cases_12.txt: $(TRACK_DIR)/gen_seq_cases.py $(TRACK_MODEL)
	@mkdir -p $(@D)
	$(TRACK_PYTHON) $(TRACK_DIR)/gen_seq_cases.py --seed $(TRACK_SEED) --ce-w 12 --branches 2 \
	  --out $@

$(TRACK_SEQ_TWO_BUILD)/Vtb_carrier_seq: $(TRACK_SEQ_SOURCES)
	@mkdir -p $(TRACK_BUILD)
	$(TRACK_VERILATOR) -DMSH_CE_W=12 -DMSH_ANTENNAS=2 $(TRACK_SEQ_FILES) \
	  --top-module tb_carrier_seq -Mdir $(@D) -o Vtb_carrier_seq \
	  > $(TRACK_BUILD)/seq_two_12.build.log 2>&1 \
	  || (tail -20 $(TRACK_BUILD)/seq_two_12.build.log; false)

.PHONY: test-track-seq-two
test-track-seq-two: $(TRACK_SEQ_TWO_BUILD)/Vtb_carrier_seq $(TRACK_BUILD)/seq_two_cases_12.txt
	@echo "== tb_carrier_seq, two branches, CE_W 12"
	$(call track_run,$<,$(TRACK_BUILD)/seq_two_cases_12.txt,$(TRACK_BUILD)/seq_two_12.log)

# Warm path: expected values computed in the testbench
TRACK_WARM_FILES := $(TRACK_COMMON) -f rtl/sync_track/msh_sync_track.f \
  -f rtl/sync_track/chk/msh_sync_track_chk.f $(TRACK_DIR)/tb_sync_track_warm.sv
TRACK_WARM_SOURCES := $(wildcard rtl/common/*.sv rtl/common/chk/*.sv rtl/sync_track/*.sv \
  rtl/sync_track/chk/*.sv $(TRACK_DIR)/tb_sync_track_warm.sv)

define track_warm
$(TRACK_BUILD)/warm_$(1)/Vtb_sync_track_warm: $(TRACK_WARM_SOURCES)
	@mkdir -p $(TRACK_BUILD)
	$(TRACK_VERILATOR) -DMSH_CE_W=$(1) $(TRACK_WARM_FILES) --top-module tb_sync_track_warm \
	  -Mdir $$(@D) -o Vtb_sync_track_warm > $(TRACK_BUILD)/warm_$(1).build.log 2>&1 \
	  || (tail -20 $(TRACK_BUILD)/warm_$(1).build.log; false)

.PHONY: test-track-warm-$(1)
test-track-warm-$(1): $(TRACK_BUILD)/warm_$(1)/Vtb_sync_track_warm
	@echo "== tb_sync_track_warm, CE_W $(1)"
	@$$< $(TRACK_RUN_FLAGS) > $(TRACK_BUILD)/warm_$(1).log 2>&1; status=$$$$?; \
	grep -E "^(convert|check|warm|stale|ambiguous|seed|reset|after|verify)" $(TRACK_BUILD)/warm_$(1).log; \
	if [ $$$$status -eq 0 ] && grep -q "test PASSED" $(TRACK_BUILD)/warm_$(1).log; then true; \
	else echo "FAIL: see $(TRACK_BUILD)/warm_$(1).log"; tail -5 $(TRACK_BUILD)/warm_$(1).log; false; fi
endef

$(foreach w,$(TRACK_WIDTHS),$(eval $(call track_warm,$(w))))

# Loop multiplier
TRACK_MULT_SOURCES := rtl/sync_track/msh_sync_track_mult.sv $(TRACK_DIR)/tb_sync_track_mult.sv

$(TRACK_BUILD)/mult/Vtb_sync_track_mult: $(TRACK_MULT_SOURCES)
	@mkdir -p $(TRACK_BUILD)
	$(TRACK_VERILATOR) $(TRACK_MULT_SOURCES) --top-module tb_sync_track_mult -Mdir $(@D) \
	  -o Vtb_sync_track_mult > $(TRACK_BUILD)/mult.build.log 2>&1 \
	  || (tail -20 $(TRACK_BUILD)/mult.build.log; false)

.PHONY: test-track-mult
test-track-mult: $(TRACK_BUILD)/mult/Vtb_sync_track_mult
	@echo "== tb_sync_track_mult"
	@$< $(TRACK_RUN_FLAGS) > $(TRACK_BUILD)/mult.log 2>&1; status=$$?; \
	grep -E "^multiplier" $(TRACK_BUILD)/mult.log; \
	if [ $$status -eq 0 ] && grep -q "test PASSED" $(TRACK_BUILD)/mult.log; then true; \
	else echo "FAIL: see $(TRACK_BUILD)/mult.log"; tail -5 $(TRACK_BUILD)/mult.log; false; fi

# Two-branch build: the cold path script with the two-branch cases appended, and the branch units
TRACK_TWO := -DMSH_ANTENNAS=2
TRACK_BRANCH_SOURCES := $(wildcard rtl/common/*.sv rtl/sync_track/*.sv rtl/sync_track/chk/*.sv \
  $(TRACK_DIR)/tb_sync_track_branch.sv)

$(TRACK_BUILD)/sync_two_cases.txt: $(TRACK_DIR)/gen_track_cases.py $(TRACK_MODEL)
	@mkdir -p $(@D)
	$(TRACK_PYTHON) $(TRACK_DIR)/gen_track_cases.py --seed $(TRACK_SEED) --antennas 2 --out $@

$(TRACK_BUILD)/sync_two/Vtb_sync_track: $(TRACK_SYNC_SOURCES)
	@mkdir -p $(TRACK_BUILD)
	$(TRACK_VERILATOR) $(TRACK_TWO) $(TRACK_SYNC_FILES) --top-module tb_sync_track -Mdir $(@D) \
	  -o Vtb_sync_track > $(TRACK_BUILD)/sync_two.build.log 2>&1 \
	  || (tail -20 $(TRACK_BUILD)/sync_two.build.log; false)

.PHONY: test-track-sync-two
test-track-sync-two: $(TRACK_BUILD)/sync_two/Vtb_sync_track $(TRACK_BUILD)/sync_two_cases.txt
	@echo "== tb_sync_track, two branches"
	$(call track_run,$<,$(TRACK_BUILD)/sync_two_cases.txt,$(TRACK_BUILD)/sync_two.log)
	@grep -E "^branches" $(TRACK_BUILD)/sync_two.log

$(TRACK_BUILD)/branch_cases.txt: $(TRACK_DIR)/gen_branch_cases.py $(TRACK_MODEL)
	@mkdir -p $(@D)
	$(TRACK_PYTHON) $(TRACK_DIR)/gen_branch_cases.py --seed $(TRACK_SEED) --out $@

$(TRACK_BUILD)/branch/Vtb_sync_track_branch: $(TRACK_BRANCH_SOURCES)
	@mkdir -p $(TRACK_BUILD)
	$(TRACK_VERILATOR) $(TRACK_TWO) $(TRACK_COMMON) -f rtl/sync_track/msh_sync_track.f \
	  rtl/sync_track/chk/msh_sync_track_branch_chk.sv $(TRACK_DIR)/tb_sync_track_branch.sv --top-module tb_sync_track_branch -Mdir $(@D) \
	  -o Vtb_sync_track_branch > $(TRACK_BUILD)/branch.build.log 2>&1 \
	  || (tail -20 $(TRACK_BUILD)/branch.build.log; false)

.PHONY: test-track-branch
test-track-branch: $(TRACK_BUILD)/branch/Vtb_sync_track_branch $(TRACK_BUILD)/branch_cases.txt
	@echo "== tb_sync_track_branch, two branches"
	@$< +cases=$(TRACK_BUILD)/branch_cases.txt $(TRACK_RUN_FLAGS) > $(TRACK_BUILD)/branch.log 2>&1; \
	status=$$?; grep -E "^(weights|noise sums|branches|branch test)" $(TRACK_BUILD)/branch.log; \
	if [ $$status -eq 0 ] && grep -q "branch test PASSED" $(TRACK_BUILD)/branch.log; then true; \
	else echo "FAIL: see $(TRACK_BUILD)/branch.log"; tail -5 $(TRACK_BUILD)/branch.log; false; fi

.PHONY: test-track
test-track: $(foreach w,$(TRACK_WIDTHS),test-track-seq-$(w) test-track-sync-$(w) test-track-warm-$(w)) \
  test-track-seq-two test-track-mult test-track-sync-two test-track-branch
