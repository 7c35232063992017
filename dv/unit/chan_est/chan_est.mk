# Unit tests of the channel estimator and the equalizer; run from the repository root

CHAN_EST_DIR ?= dv/unit/chan_est
CHAN_EST_BUILD ?= $(or $(BUILD),build)/chan_est
CHAN_EST_VERILATOR ?= $(or $(VERILATOR),verilator)
CHAN_EST_PYTHON ?= $(or $(PYTHON),python3)
CHAN_EST_VFLAGS := --binary --assert --timing -j 2 -Wno-fatal -Wno-lint -Wno-style \
	rtl/lint/msh_lint.vlt
CHAN_EST_CASES := static_moves two_path three_path null rural urban urban_8k wake_static \
	wake_rural wake_urban_8k wake_phase_ramp wake_own_step wake_slope_ramp cold_warm gaps wiener_rural wiener_urban wiener_sets wiener_long wiener_urban_8k target_window \
	window_positions window_positions_fixed refill_window load_cancel
# Failing cases listed in doc/known_issues.rst: each runs and prints its result and its known-issue
# line, and fails the suite only when it cannot run
CHAN_EST_KNOWN_CASES :=
CHAN_EST_EQ_CASES := flow backpressure soft_reset hard_reset flush null cut flush_tail soft_release \
	busy_hold random
# Failing equalizer cases, run the same way as CHAN_EST_KNOWN_CASES
CHAN_EST_EQ_KNOWN_CASES :=
CHAN_EST_SEED ?= 7
# Power-up states of unreset flops: zeros, ones, random
CHAN_EST_POWER_UP := 0 1 2
# What each testbench reads, so that a change to one unit rebuilds only the testbenches that read it
CHAN_EST_COMMON_SOURCES := $(wildcard rtl/common/*.sv rtl/common/*.f rtl/common/chk/*.sv \
	rtl/common/chk/*.f dv/models/*.sv dv/models/*.f)
CHAN_EST_CE_SOURCES := $(CHAN_EST_COMMON_SOURCES) $(wildcard rtl/chan_est/*.sv rtl/chan_est/*.f \
	rtl/chan_est/chk/*.sv rtl/chan_est/chk/*.f)
CHAN_EST_EQ_SOURCES := $(CHAN_EST_COMMON_SOURCES) $(wildcard rtl/equalizer/*.sv rtl/equalizer/*.f \
	rtl/equalizer/chk/*.sv rtl/equalizer/chk/*.f)

.PHONY: test-chan-est

# Testbench runs of every part of the case in $$name
define chan_est_parts
for part in $$($(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/run_ce.py runs $$name); do \
	$(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/run_ce.py gen $$part $(CHAN_EST_BUILD); \
	$(CHAN_EST_BUILD)/obj_ce/tb_chan_est +stimulus=$(CHAN_EST_BUILD)/$$part.stim \
		+log=$(CHAN_EST_BUILD)/$$part.log +spacing=3 +seed=7 \
		$$($(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/run_ce.py args $$part $(CHAN_EST_BUILD)); \
done
endef

$(CHAN_EST_BUILD)/obj_ce/tb_chan_est: $(CHAN_EST_CE_SOURCES) $(addprefix $(CHAN_EST_DIR)/,tb_chan_est.sv tb_chan_est.f)
	@mkdir -p $(@D)
	$(CHAN_EST_VERILATOR) $(CHAN_EST_VFLAGS) -f $(CHAN_EST_DIR)/tb_chan_est.f \
		--top-module tb_chan_est -Mdir $(CHAN_EST_BUILD)/obj_ce -o tb_chan_est

$(CHAN_EST_BUILD)/obj_eq/tb_equalizer: $(CHAN_EST_EQ_SOURCES) $(addprefix $(CHAN_EST_DIR)/,tb_equalizer.sv tb_equalizer.f)
	@mkdir -p $(@D)
	$(CHAN_EST_VERILATOR) $(CHAN_EST_VFLAGS) -f $(CHAN_EST_DIR)/tb_equalizer.f \
		--top-module tb_equalizer -Mdir $(CHAN_EST_BUILD)/obj_eq -o tb_equalizer

$(CHAN_EST_BUILD)/obj_recip/tb_eq_recip: $(CHAN_EST_EQ_SOURCES) $(addprefix $(CHAN_EST_DIR)/,tb_eq_recip.sv tb_eq_recip.f)
	@mkdir -p $(@D)
	$(CHAN_EST_VERILATOR) $(CHAN_EST_VFLAGS) -f dv/models/msh_sram_models.f \
		-f $(CHAN_EST_DIR)/tb_eq_recip.f --top-module tb_eq_recip \
		-Mdir $(CHAN_EST_BUILD)/obj_recip -o tb_eq_recip

$(CHAN_EST_BUILD)/obj_boost/tb_ce_boost_recip: $(CHAN_EST_CE_SOURCES) $(addprefix $(CHAN_EST_DIR)/,tb_ce_boost_recip.sv tb_ce_boost_recip.f)
	@mkdir -p $(@D)
	$(CHAN_EST_VERILATOR) $(CHAN_EST_VFLAGS) --x-assign unique --x-initial unique \
		-f dv/models/msh_sram_models.f -f $(CHAN_EST_DIR)/tb_ce_boost_recip.f \
		--top-module tb_ce_boost_recip \
		-Mdir $(CHAN_EST_BUILD)/obj_boost -o tb_ce_boost_recip

# The suite's parts run one after another, each after the one before it (the estimator's and the
# equalizer's cases share file names in the build folder), the short ones first, while make -j
# builds the testbenches side by side. Under make -j1 each testbench is built just before its
# part, so the first failing part ends the suite before the next testbench is built.
.PHONY: test-chan-est-recip test-chan-est-boost test-chan-est-cases test-chan-est-eq

test-chan-est: test-chan-est-recip test-chan-est-boost test-chan-est-eq test-chan-est-eq-two \
	test-chan-est-cases test-chan-est-cases-two

test-chan-est-recip: $(CHAN_EST_BUILD)/obj_recip/tb_eq_recip
	$(CHAN_EST_BUILD)/obj_recip/tb_eq_recip

test-chan-est-boost: $(CHAN_EST_BUILD)/obj_boost/tb_ce_boost_recip | test-chan-est-recip
	set -e; for state in $(CHAN_EST_POWER_UP); do \
		$(CHAN_EST_BUILD)/obj_boost/tb_ce_boost_recip +verilator+rand+reset+$$state \
			+verilator+seed+$(CHAN_EST_SEED); \
	done

test-chan-est-cases: $(CHAN_EST_BUILD)/obj_ce/tb_chan_est | test-chan-est-eq-two
	set -e; for name in $(CHAN_EST_CASES); do \
		$(chan_est_parts); \
		$(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/run_ce.py check $$name $(CHAN_EST_BUILD); \
	done
	set -e; for name in $(CHAN_EST_KNOWN_CASES); do \
		$(chan_est_parts); \
		status=0; \
		$(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/run_ce.py check $$name $(CHAN_EST_BUILD) || status=$$?; \
		if [ $$status -eq 1 ]; then \
			$(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/run_ce.py known $$name; \
		elif [ $$status -ne 0 ]; then \
			exit $$status; \
		fi; \
	done

# One case of the estimator alone (the mutant table names those that catch its faults)
test-chan-est-case-%: $(CHAN_EST_BUILD)/obj_ce/tb_chan_est
	set -e; name=$*; \
	$(chan_est_parts); \
	$(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/run_ce.py check $$name $(CHAN_EST_BUILD)

test-chan-est-eq: $(CHAN_EST_BUILD)/obj_eq/tb_equalizer | test-chan-est-boost
	set -e; for name in $(CHAN_EST_EQ_CASES); do \
		$(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/eq_model.py gen $$name $(CHAN_EST_BUILD); \
		$(CHAN_EST_BUILD)/obj_eq/tb_equalizer +stimulus=$(CHAN_EST_BUILD)/$$name.stim \
			+log=$(CHAN_EST_BUILD)/$$name.log; \
		$(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/eq_model.py check $$name $(CHAN_EST_BUILD); \
	done
	set -e; for name in $(CHAN_EST_EQ_KNOWN_CASES); do \
		$(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/eq_model.py gen $$name $(CHAN_EST_BUILD); \
		$(CHAN_EST_BUILD)/obj_eq/tb_equalizer +stimulus=$(CHAN_EST_BUILD)/$$name.stim \
			+log=$(CHAN_EST_BUILD)/$$name.log; \
		status=0; \
		$(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/eq_model.py check $$name $(CHAN_EST_BUILD) || status=$$?; \
		if [ $$status -eq 1 ]; then \
			$(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/eq_model.py known $$name; \
		elif [ $$status -ne 0 ]; then \
			exit $$status; \
		fi; \
	done

# Two-branch build (MSH_ANTENNAS=2), in a folder of its own. The equalizer runs the combiner case
# against the model, and every equalizer case with either branch alone at a weight of one, whose
# stream and latency must equal the one-branch build's under the same tready pattern. The
# estimator runs branch 1's instance with weights below one and of one.
CHAN_EST_TWO_BUILD = $(CHAN_EST_BUILD)/two
CHAN_EST_TWO_EQ_CASES := combine
CHAN_EST_TWO_CASES := branch_weight branch_unit_weight branch_drop branch_walks
.PHONY: test-chan-est-eq-two test-chan-est-cases-two

$(CHAN_EST_TWO_BUILD)/obj_eq/tb_equalizer: $(CHAN_EST_EQ_SOURCES) $(addprefix $(CHAN_EST_DIR)/,tb_equalizer.sv tb_equalizer.f)
	@mkdir -p $(@D)
	$(CHAN_EST_VERILATOR) $(CHAN_EST_VFLAGS) +define+MSH_ANTENNAS=2 \
		-f $(CHAN_EST_DIR)/tb_equalizer.f --top-module tb_equalizer -Mdir $(@D) -o tb_equalizer

$(CHAN_EST_TWO_BUILD)/obj_ce/tb_chan_est: $(CHAN_EST_CE_SOURCES) $(addprefix $(CHAN_EST_DIR)/,tb_chan_est.sv tb_chan_est.f)
	@mkdir -p $(@D)
	$(CHAN_EST_VERILATOR) $(CHAN_EST_VFLAGS) +define+MSH_ANTENNAS=2 \
		-f $(CHAN_EST_DIR)/tb_chan_est.f --top-module tb_chan_est -Mdir $(@D) -o tb_chan_est

test-chan-est-eq-two: $(CHAN_EST_TWO_BUILD)/obj_eq/tb_equalizer \
		$(CHAN_EST_BUILD)/obj_eq/tb_equalizer | test-chan-est-eq
	set -e; out=$(CHAN_EST_TWO_BUILD); for name in $(CHAN_EST_TWO_EQ_CASES); do \
		$(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/eq_model.py gen $$name $$out; \
		$$out/obj_eq/tb_equalizer +stimulus=$$out/$$name.stim +log=$$out/$$name.log; \
		$(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/eq_model.py check $$name $$out; \
	done
	set -e; out=$(CHAN_EST_TWO_BUILD); for name in $(CHAN_EST_EQ_CASES); do \
		$(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/eq_model.py gen $$name $$out; \
		$(CHAN_EST_BUILD)/obj_eq/tb_equalizer +stimulus=$$out/$$name.stim \
			+log=$$out/$$name.one.log > /dev/null; \
		for mask in 1 2; do \
			$$out/obj_eq/tb_equalizer +stimulus=$$out/$$name.stim +log=$$out/$$name.two$$mask.log \
				+mask=$$mask > /dev/null; \
			$(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/eq_model.py same $$out/$$name.one.log \
				$$out/$$name.two$$mask.log; \
		done; \
	done

test-chan-est-cases-two: $(CHAN_EST_TWO_BUILD)/obj_ce/tb_chan_est | test-chan-est-cases
	set -e; out=$(CHAN_EST_TWO_BUILD); for name in $(CHAN_EST_TWO_CASES); do \
		$(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/run_ce.py gen $$name $$out; \
		$$out/obj_ce/tb_chan_est +stimulus=$$out/$$name.stim +log=$$out/$$name.log +spacing=3 \
			+seed=7 $$($(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/run_ce.py args $$name $$out); \
		$(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/run_ce.py check $$name $$out; \
	done

# The same cases at the narrowest and widest channel-estimate widths of the build range
.PHONY: test-chan-est-widths

CHAN_EST_WIDTHS := 10 14

test-chan-est-widths:
	set -e; for width in $(CHAN_EST_WIDTHS); do \
		out=$(CHAN_EST_BUILD)/width$$width; mkdir -p $$out; \
		$(CHAN_EST_VERILATOR) $(CHAN_EST_VFLAGS) +define+MSH_CE_W=$$width \
			-f $(CHAN_EST_DIR)/tb_chan_est.f --top-module tb_chan_est -Mdir $$out/obj_ce -o tb; \
		$(CHAN_EST_VERILATOR) $(CHAN_EST_VFLAGS) +define+MSH_CE_W=$$width \
			-f $(CHAN_EST_DIR)/tb_equalizer.f --top-module tb_equalizer -Mdir $$out/obj_eq -o tb; \
		for name in static_moves null urban wiener_urban wiener_sets; do \
			MSH_CE_W=$$width $(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/run_ce.py gen $$name $$out; \
			$$out/obj_ce/tb +stimulus=$$out/$$name.stim +log=$$out/$$name.log +spacing=3 \
				$$($(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/run_ce.py args $$name $$out); \
			MSH_CE_W=$$width $(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/run_ce.py check $$name $$out; \
		done; \
		for name in $(CHAN_EST_EQ_CASES); do \
			MSH_CE_W=$$width $(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/eq_model.py gen $$name $$out; \
			$$out/obj_eq/tb +stimulus=$$out/$$name.stim +log=$$out/$$name.log; \
			MSH_CE_W=$$width $(CHAN_EST_PYTHON) $(CHAN_EST_DIR)/eq_model.py check $$name $$out; \
		done; \
	done
