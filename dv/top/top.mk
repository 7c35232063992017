# Top-level tests: model self-checks, one harness build of the default design, then every test

TOP_BUILD ?= $(BUILD)/top
# A folder for the coverage counts of every run (make test COVERAGE=1 sets it)
TOP_COVERAGE ?=
TOP_CHECKERS = dv/top/msh_ofdm_rx_chk.f
TOP_RUN = $(PYTHON) dv/top/run_top.py --build-dir $(TOP_BUILD) --verilate "$(VERILATOR)" \
	--filelist rtl/msh_ofdm_rx.f --filelist $(SRAM_MODELS) --filelist $(TOP_CHECKERS) \
	--jobs $(JOBS) $(if $(TOP_COVERAGE),--coverage $(TOP_COVERAGE))

TOP_PARALLEL ?= $(JOBS)

.PHONY: test-top test-top-long test-top-all test-top-builds

# Short runs: 2K, and 8K at a few symbols
test-top:
	$(TOP_RUN) --list quick --parallel $(TOP_PARALLEL)

# Long runs: 8K on both profiles and guards, TPS lock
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
