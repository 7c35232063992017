# FFT unit: bank schedule check and the Verilator testbench in every maximum-size build, run in
# $(BUILD)/fft. test-fft is the CI target, test-fft-long the longer sweep. The two-branch runs use
# the 8K build with MSH_ANTENNAS=2 (obj2_13) and vectors with a second lane.

FFT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
FFT_ROOT := $(abspath $(FFT_DIR)/../../..)
BUILD ?= $(FFT_ROOT)/build
FFT_BUILD := $(abspath $(BUILD))/fft
FFT_SEED ?= 1
FFT_SIZES := 11 12 13
PYTHON ?= python3
VERILATOR ?= verilator

# Registers start from random values; testbench warnings do not stop the build, lint-fft holds
# the RTL to -Wall
FFT_SIM_FLAGS := --binary --assert --timing --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique --top-module msh_fft_tb
FFT_RUN_FLAGS := +verilator+seed+$(FFT_SEED) +verilator+rand+reset+2
FFT_SOURCES := $(addprefix $(FFT_ROOT)/,$(shell cat $(FFT_ROOT)/rtl/fft/msh_fft.f \
	$(FFT_ROOT)/rtl/fft/chk/msh_fft_chk.f)) $(FFT_DIR)/msh_fft_tb.sv $(FFT_DIR)/msh_fft_tb.f

# Symbol rate at GI 1/32: 7 clocks per sample, one group per 8 clocks, one pilot per 6 clocks
FFT_RATE_8K := +test=rate +period=59136 +fill_gap=7 +drain_gap=8 +drain_groups=1705 \
	+load_gap=6 +scan_gap=2
FFT_RATE_2K := +test=rate +period=14784 +fill_gap=7 +drain_gap=8 +drain_groups=427 \
	+load_gap=6 +scan_gap=2

# Run one testbench binary: build name, vector file, log name, plusargs
define fft_run
	cd $(FFT_BUILD) && ./obj$(1)/Vmsh_fft_tb +vectors=$(2) $(FFT_RUN_FLAGS) $(4) > $(3).log 2>&1 \
		|| (cat $(3).log; exit 1)
	grep -q "^PASS" $(FFT_BUILD)/$(3).log || (cat $(FFT_BUILD)/$(3).log; exit 1)
	grep -E "worst|engine|overruns|held|PASS" $(FFT_BUILD)/$(3).log
endef

.PHONY: test-fft test-fft-long lint-fft

# The overrun build turns the overrun assertion into a counted event
$(FFT_BUILD)/obj%/Vmsh_fft_tb: $(FFT_SOURCES)
	mkdir -p $(FFT_BUILD)
	cd $(FFT_ROOT) && $(VERILATOR) $(FFT_SIM_FLAGS) +define+MSH_MAX_FFT_LOG2=$* \
		-f $(FFT_DIR)/msh_fft_tb.f --Mdir $(FFT_BUILD)/obj$* > $(FFT_BUILD)/build$*.log 2>&1 \
		|| (cat $(FFT_BUILD)/build$*.log; exit 1)

$(FFT_BUILD)/obj2_%/Vmsh_fft_tb: $(FFT_SOURCES)
	mkdir -p $(FFT_BUILD)
	cd $(FFT_ROOT) && $(VERILATOR) $(FFT_SIM_FLAGS) +define+MSH_MAX_FFT_LOG2=$* \
		+define+MSH_ANTENNAS=2 -f $(FFT_DIR)/msh_fft_tb.f --Mdir $(FFT_BUILD)/obj2_$* \
		> $(FFT_BUILD)/build2_$*.log 2>&1 || (cat $(FFT_BUILD)/build2_$*.log; exit 1)

$(FFT_BUILD)/objoverrun/Vmsh_fft_tb: $(FFT_SOURCES)
	mkdir -p $(FFT_BUILD)
	cd $(FFT_ROOT) && $(VERILATOR) $(FFT_SIM_FLAGS) +define+MSH_MAX_FFT_LOG2=11 \
		+define+MSH_FFT_EXPECT_OVERRUN -f $(FFT_DIR)/msh_fft_tb.f --Mdir $(FFT_BUILD)/objoverrun \
		> $(FFT_BUILD)/buildoverrun.log 2>&1 || (cat $(FFT_BUILD)/buildoverrun.log; exit 1)

$(FFT_BUILD)/accuracy%.txt: $(FFT_DIR)/fft_vectors.py
	mkdir -p $(FFT_BUILD)
	$(PYTHON) $< --max-log2 $* --set accuracy --seed $(FFT_SEED) --out $@

$(FFT_BUILD)/accuracy2_%.txt: $(FFT_DIR)/fft_vectors.py
	mkdir -p $(FFT_BUILD)
	$(PYTHON) $< --max-log2 $* --set accuracy --lanes 2 --seed $(FFT_SEED) --out $@

$(FFT_BUILD)/rate8k_2.txt: $(FFT_DIR)/fft_vectors.py
	mkdir -p $(FFT_BUILD)
	$(PYTHON) $< --max-log2 13 --set rate8k --lanes 2 --symbols 4 --seed $(FFT_SEED) --out $@

$(FFT_BUILD)/basic_2.txt: $(FFT_DIR)/fft_vectors.py
	mkdir -p $(FFT_BUILD)
	$(PYTHON) $< --max-log2 11 --set basic --lanes 2 --symbols 4 --seed $(FFT_SEED) --out $@

$(FFT_BUILD)/rate8k.txt $(FFT_BUILD)/rate2k.txt: $(FFT_BUILD)/rate%.txt: $(FFT_DIR)/fft_vectors.py
	mkdir -p $(FFT_BUILD)
	$(PYTHON) $< --max-log2 13 --set rate$* --symbols 4 --seed $(FFT_SEED) --out $@

$(FFT_BUILD)/basic.txt: $(FFT_DIR)/fft_vectors.py
	mkdir -p $(FFT_BUILD)
	$(PYTHON) $< --max-log2 11 --set basic --symbols 4 --seed $(FFT_SEED) --out $@

test-fft: $(foreach size,$(FFT_SIZES),$(FFT_BUILD)/obj$(size)/Vmsh_fft_tb \
		$(FFT_BUILD)/accuracy$(size).txt) $(FFT_BUILD)/objoverrun/Vmsh_fft_tb \
		$(FFT_BUILD)/rate8k.txt $(FFT_BUILD)/rate2k.txt $(FFT_BUILD)/basic.txt \
		$(FFT_BUILD)/obj2_13/Vmsh_fft_tb $(FFT_BUILD)/accuracy2_13.txt $(FFT_BUILD)/rate8k_2.txt \
		$(FFT_BUILD)/basic_2.txt
	$(PYTHON) $(FFT_DIR)/fft_bank_check.py
	$(call fft_run,11,accuracy11.txt,accuracy11,+test=accuracy +scan_gap=4)
	$(call fft_run,12,accuracy12.txt,accuracy12,+test=accuracy +scan_gap=4)
	$(call fft_run,13,accuracy13.txt,accuracy13,+test=accuracy +scan_gap=4)
	$(call fft_run,13,rate8k.txt,rate8k,$(FFT_RATE_8K) +symbols=6)
	$(call fft_run,13,rate2k.txt,rate2k_in_8k,$(FFT_RATE_2K) +symbols=8)
	$(call fft_run,11,rate2k.txt,rate2k,$(FFT_RATE_2K) +symbols=8)
	$(call fft_run,overrun,basic.txt,overrun,+test=overrun)
	$(call fft_run,11,basic.txt,reset,+test=reset)
	$(call fft_run,11,basic.txt,jobs,+test=jobs)
	$(call fft_run,11,basic.txt,cancel,+test=cancel)
	$(call fft_run,2_13,accuracy2_13.txt,accuracy2_13,+test=accuracy +scan_gap=4)
	$(call fft_run,2_13,rate8k_2.txt,rate8k_2,$(FFT_RATE_8K) +symbols=6)
	$(call fft_run,2_13,basic_2.txt,jobs_2,+test=jobs)
	$(call fft_run,2_13,basic_2.txt,cancel_2,+test=cancel)
	$(call fft_run,2_13,basic_2.txt,lane_off_2_lane0,+test=lane_off +off_lane=0)
	$(call fft_run,2_13,basic_2.txt,lane_off_2_lane1,+test=lane_off +off_lane=1)

# Ten more vector seeds in every build, and 24 symbols at the 8K rate
test-fft-long: $(foreach size,$(FFT_SIZES),$(FFT_BUILD)/obj$(size)/Vmsh_fft_tb)
	for seed in 2 3 4 5 6 7 8 9 10 11; do \
	  for size in $(FFT_SIZES); do \
	    $(PYTHON) $(FFT_DIR)/fft_vectors.py --max-log2 $$size --set accuracy --seed $$seed \
	      --out $(FFT_BUILD)/long.txt || exit 1; \
	    (cd $(FFT_BUILD) && ./obj$$size/Vmsh_fft_tb +vectors=long.txt +test=accuracy +scan_gap=4 \
	      +verilator+seed+$$seed +verilator+rand+reset+2 | grep -E "worst|PASS") || exit 1; \
	  done; \
	done
	$(PYTHON) $(FFT_DIR)/fft_vectors.py --max-log2 13 --set rate8k --symbols 8 --seed 12 \
	  --out $(FFT_BUILD)/long.txt
	$(call fft_run,13,long.txt,rate8k_long,$(FFT_RATE_8K) +symbols=24)

lint-fft:
	cd $(FFT_ROOT) && for size in $(FFT_SIZES); do \
	  $(VERILATOR) --lint-only -Wall +define+MSH_MAX_FFT_LOG2=$$size rtl/lint/msh_lint.vlt \
	    -f rtl/common/msh_common.f -f dv/models/msh_sram_models.f -f rtl/fft/msh_fft.f \
	    --top-module msh_fft || exit 1; \
	done
