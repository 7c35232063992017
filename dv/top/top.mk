# Top-level tests: model self-checks, a harness build of the default design and one of the
# two-branch design where a test of the list needs it, then every test

TOP_BUILD ?= $(BUILD)/top
# A folder for the coverage counts of every run (make test COVERAGE=1 sets it)
TOP_COVERAGE ?=
TOP_CHECKERS = dv/top/msh_ofdm_rx_chk.f
TOP_RUN = $(PYTHON) dv/top/run_top.py --build-dir $(TOP_BUILD) --verilate "$(VERILATOR)" \
	--filelist rtl/msh_ofdm_rx.f --filelist $(SRAM_MODELS) --filelist $(TOP_CHECKERS) \
	--two-filelist rtl/msh_ofdm_rx_two.f --two-filelist $(SRAM_MODELS) \
	--two-filelist $(TOP_CHECKERS) \
	--jobs $(JOBS) $(if $(TOP_COVERAGE),--coverage $(TOP_COVERAGE))

# Runs at once at most; under make -j (make test) they also take their slots from make's job
# server, shared with the other suites
TOP_PARALLEL ?= $(JOBS)

.PHONY: test-top test-top-long test-top-all test-top-builds

# One run for each mode and guard pair, event, error path and reset case, and one for each
# target (doc/coverage.rst)
test-top:
	$(TOP_RUN) --list quick --parallel $(TOP_PARALLEL)

# Long runs: the target sweeps, 8K on both profiles and guards, and second runs of the quick
# list's paths
test-top-long:
	$(TOP_RUN) --list long --parallel $(TOP_PARALLEL)

# Both lists on one harness build (make coverage)
test-top-all:
	$(TOP_RUN) --list all --parallel $(TOP_PARALLEL)

# A few runs in the smallest build (2K, ADC 8, CE 10) and the 4K build (ADC 10, CE 14), then
# the 8K builds at both ends of the widths (ADC 12 and CE 14, ADC 8 and CE 10) with lists of their own
TOP_BUILDS_BASE = $(PYTHON) dv/top/run_top.py --verilate "$(VERILATOR)" --jobs $(JOBS) \
	--parallel $(TOP_PARALLEL) --no-self-check --filelist $(SRAM_MODELS)
TOP_BUILDS_RUN = $(TOP_BUILDS_BASE) --list builds

# every build runs even when an earlier one has failures
test-top-builds:
	status=0; \
	$(TOP_BUILDS_RUN) --build-dir $(TOP_BUILD)_2k --filelist rtl/msh_ofdm_rx_2k.f \
		--filelist $(TOP_CHECKERS) --adc-w 8 --max-fft-log2 11 || status=1; \
	$(TOP_BUILDS_RUN) --build-dir $(TOP_BUILD)_4k --filelist rtl/msh_ofdm_rx_4k.f \
		--filelist $(TOP_CHECKERS) --adc-w 10 --max-fft-log2 12 || status=1; \
	$(TOP_BUILDS_BASE) --list builds_8k_wide --build-dir $(TOP_BUILD)_8k_wide \
		--filelist rtl/msh_ofdm_rx_8k_wide.f --filelist $(TOP_CHECKERS) --adc-w 12 \
		--max-fft-log2 13 || status=1; \
	$(TOP_BUILDS_BASE) --list builds_8k_narrow --build-dir $(TOP_BUILD)_8k_narrow \
		--filelist rtl/msh_ofdm_rx_8k_narrow.f --filelist $(TOP_CHECKERS) --adc-w 8 \
		--max-fft-log2 13 || status=1; \
	exit $$status
