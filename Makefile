# Mahasimha-OFDM: lint, test, elaboration and synthesis of the receiver

BUILD ?= build
PYTHON ?= python3
JOBS ?= $(shell nproc)

BUILDS := msh_ofdm_rx msh_ofdm_rx_2k msh_ofdm_rx_4k msh_ofdm_rx_8k_wide msh_ofdm_rx_8k_narrow msh_ofdm_rx_two
TOP := msh_ofdm_rx
SRAM_MODELS := dv/models/msh_sram_models.f
LINT_WAIVERS := rtl/lint/msh_lint.vlt

VERILATOR ?= verilator
SLANG ?= slang

# Every Verilator build compiles the same runtime files again; where ccache is installed, they
# are compiled once and taken from its cache after that
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

.PHONY: all lint format format-check test elab synth formal mutants coverage clean

all: lint test elab

include tools/flow.mk
include dv/unit/common/common.mk
include dv/unit/regfile/regfile.mk
include dv/unit/fft/fft.mk
include dv/unit/frontend/frontend.mk
include dv/unit/acq/acq.mk
include dv/unit/track/track.mk
include dv/unit/chan_est/chan_est.mk
include dv/unit/tps/tps.mk
include dv/unit/fine_timing/fine_timing.mk
include dv/unit/power_ctrl/power_ctrl.mk
include dv/top/top.mk
include dv/coverage/coverage.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk

# Runs every target of a check into its own log under one job server, each one even when another
# fails, and closes with their count: $(1) the check, $(2) its targets
CHECKS_DIR = $(abspath $(BUILD))/checks

define counted_targets
	@mkdir -p $(CHECKS_DIR)/$(1) && rm -f $(CHECKS_DIR)/$(1)/*.rc
	@$(MAKE) --no-print-directory -k $(addprefix $(CHECKS_DIR)/$(1)/,$(addsuffix .rc,$(2))) || true
	@pass=0; fail=0; for target in $(2); do \
	  rc=$$(cat $(CHECKS_DIR)/$(1)/$$target.rc 2>/dev/null || echo missing); \
	  if [ "$$rc" = 0 ]; then pass=$$((pass + 1)); echo "== $$target passed"; \
	  else fail=$$((fail + 1)); echo "== FAILED: $$target (exit $$rc)"; \
	    tail -n 40 $(CHECKS_DIR)/$(1)/$$target.log 2>/dev/null; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
endef

$(CHECKS_DIR)/%.rc: FORCE
	@$(MAKE) --no-print-directory $(notdir $*) > $(CHECKS_DIR)/$*.log 2>&1; echo $$? > $@

# Lint every shipped build with both open front ends, after the format check of every
# SystemVerilog file
LINT_TARGETS := format-check $(addprefix lint-,$(BUILDS))

lint:
	$(call counted_targets,lint,$(LINT_TARGETS))

VERIBLE_FORMAT ?= verible-verilog-format
FORMAT_FLAGS := rtl/lint/verible_format.flags
SV_FILES = $(sort $(shell find rtl dv -name '*.sv'))

format-check:
	@status=0; for file in $(SV_FILES); do \
		$(VERIBLE_FORMAT) --flagfile=$(FORMAT_FLAGS) --verify $$file >/dev/null 2>&1 \
			|| { echo "not in Verible format: $$file"; status=1; }; \
	done; exit $$status

format:
	$(VERIBLE_FORMAT) --flagfile=$(FORMAT_FLAGS) --inplace $(SV_FILES)

lint-%:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) -f rtl/$*.f -f $(SRAM_MODELS)
	$(SLANG) --top $(TOP) --error-limit 20 -Werror -f rtl/$*.f -f $(SRAM_MODELS) -q

# Synthesis reads every build and refuses latches, loops and undriven or multiply driven nets
elab:
	$(call counted_targets,elab,$(addprefix elab-,$(BUILDS)))

TEST_TARGETS := test-common test-regfile test-fft test-frontend test-acq test-acq-rural test-acq-echo \
	test-track test-chan-est test-tps test-fine-timing test-power-ctrl test-top

# The suites run side by side, each into its own log; every suite runs even when one fails, and the
# closing line counts them. They share one pool of TEST_JOBS jobs through make's job server: the
# targets inside a suite, the compiler jobs of its Verilator builds and the top-level runs all
# take their slots from it, so nothing runs beyond the machine's CPUs. With COVERAGE=1 they build
# with coverage counters in their own folder and every run writes its counts for coverage-report.
TEST_JOBS ?= $(JOBS)
# The suites with the longest chains of steps start first, so that none is left to run alone at
# the end: the top-level lists (a whole-design build, then the runs) and the channel estimator's
# serial cases ahead of the suites made of many short targets
TEST_LONGEST := test-top% test-chan-est test-track test-frontend test-acq test-regfile test-fft
TEST_ORDER = $(foreach suite,$(TEST_LONGEST),$(filter $(suite),$(TEST_TARGETS))) \
	$(filter-out $(TEST_LONGEST),$(TEST_TARGETS))
SUITES_DIR = $(abspath $(BUILD))/suites$(if $(COVERAGE),-coverage)

test:
	@mkdir -p $(SUITES_DIR) && rm -f $(SUITES_DIR)/*.rc
	@echo "suites on $(TEST_JOBS) jobs: $(strip $(TEST_ORDER))"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(TEST_JOBS) \
	  $(addprefix $(SUITES_DIR)/,$(addsuffix .rc,$(TEST_ORDER))) || true; \
	echo "suites took $$(( $$(date +%s) - start )) s"
	@pass=0; fail=0; \
	for suite in $(TEST_TARGETS); do \
	  log=$(SUITES_DIR)/$$suite.log; rc=$$(cat $(SUITES_DIR)/$$suite.rc 2>/dev/null || echo missing); \
	  if [ "$$rc" = 0 ]; then pass=$$((pass + 1)); echo "== $$suite passed"; tail -n 3 $$log; \
	  else fail=$$((fail + 1)); echo "== FAILED: $$suite (exit $$rc)"; tail -n 60 $$log; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

$(SUITES_DIR)/%.rc: FORCE
	@echo "start $* $$(date +%T)"
	@start=$$(date +%s); \
	$(if $(COVERAGE),$(call coverage_env,$*)) $(MAKE) --no-print-directory $* \
	  $(if $(COVERAGE),$(call coverage_args,$*)) > $(SUITES_DIR)/$*.log 2>&1; echo $$? > $@; \
	echo "end $* $$(date +%T) exit $$(cat $@), $$(( $$(date +%s) - start )) s"

.PHONY: FORCE
FORCE:

# Unbounded proofs at small sizes, side by side under make -j, the longest first. Every proof
# runs even when another fails, and one counts as passed only with its pass file written.
FORMAL_TARGETS := formal-power-ctrl formal-fft formal-chan-est formal-equalizer formal-regfile

formal:
	@rm -f $(FORMAL_PASSES)
	@$(MAKE) --no-print-directory -k $(FORMAL_TARGETS) || true
	@pass=0; fail=0; for proof in $(FORMAL_PASSES); do \
	  if [ -s $$proof ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "== FAILED: $$proof missing"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# Deliberate one-line faults, each applied to a copy of the project and run against its own test
# until its first failure, several rows at once; dv/mutants/README.rst gives the rules
MUTANT_JOBS ?= $(JOBS)
MUTANT_LIMIT ?= 900

mutants:
	$(PYTHON) dv/mutants/run.py --build $(abspath $(BUILD))/mutants --jobs $(MUTANT_JOBS) \
	  --limit $(MUTANT_LIMIT)

clean:
	rm -rf $(BUILD)
