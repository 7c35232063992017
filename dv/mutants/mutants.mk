# Proofs that mutants of the table are equivalent to the RTL, named in the table's proof column.
# Each proves the row's fault at one build of every maximum transform size and then checks that a
# control fault on the same line is not proved, so the proof is seen to be able to fail.

MUTANT_PROOF_BUILDS := msh_ofdm_rx_2k msh_ofdm_rx_4k msh_ofdm_rx
MUTANT_PROOF_WORK = $(abspath $(BUILD))/mutant_proofs

.PHONY: mutant-proofs mutant-proof-52

mutant-proofs: mutant-proof-52

# Row 52: the band edge's N/64 term cast to BIN_W - 1 bits instead of BIN_W + 1; the control
# casts it to BIN_W - 6 bits, too few for N/64 of the smallest transform
mutant-proof-52:
	$(PYTHON) dv/mutants/prove.py 52 --top msh_ce_pilot_path --builds $(MUTANT_PROOF_BUILDS) \
	  --control "- (BIN_W - 6)'((1 << fft_log2_q) >> 6);" --work $(MUTANT_PROOF_WORK)

# Row 83 is waived, not proved: its evidence is this run of the CORDIC on sums and their conjugates
.PHONY: mutant-evidence-83

mutant-evidence-83:
	@mkdir -p $(MUTANT_PROOF_WORK)/row83
	$(VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style rtl/common/msh_pkg.sv \
	  rtl/common/msh_common_pkg.sv rtl/common/msh_trig_table_pkg.sv rtl/common/msh_cordic_vec.sv \
	  dv/mutants/row83_conjugate_tb.sv --top-module row83_conjugate_tb \
	  -Mdir $(MUTANT_PROOF_WORK)/row83/obj -o row83_conjugate_tb > $(MUTANT_PROOF_WORK)/row83/build.log
	$(MUTANT_PROOF_WORK)/row83/obj/row83_conjugate_tb > $(MUTANT_PROOF_WORK)/row83/run.log 2>&1 \
	  || (tail -5 $(MUTANT_PROOF_WORK)/row83/run.log; exit 1)
	grep -E "^(row 83|PASS)" $(MUTANT_PROOF_WORK)/row83/run.log
