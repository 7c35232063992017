# Top-level tests: model self-checks, one harness build of the default design, then every test

TOP_BUILD ?= $(BUILD)/top
TOP_RUN = $(PYTHON) dv/top/run_top.py --build-dir $(TOP_BUILD) --verilate "$(VERILATOR)" \
	--filelist rtl/msh_ofdm_rx.f --filelist $(SRAM_MODELS) --jobs $(JOBS)

.PHONY: test-top test-top-long

# Short runs: 2K, and 8K at a few symbols
test-top:
	$(TOP_RUN) --list quick

# Long runs: 8K on both profiles and guards, TPS lock
test-top-long:
	$(TOP_RUN) --list long
