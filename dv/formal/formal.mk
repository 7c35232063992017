# Proofs with SymbiYosys, one make target per proof so that make -j runs them side by side. Each
# proof runs into $(BUILD)/formal/UNIT/TASK and passes only if sby exits 0 and its status file
# reads PASS; FAIL, UNKNOWN, ERROR, a timeout or a missing status fails the target.

FORMAL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
FORMAL_BUILD = $(abspath $(BUILD))/formal
SBY ?= sby

# Unbounded proofs, run by make formal. The power controller's entry bound, which PDR proves
# only at about 47 frames, is a task of its own (entry) beside the other ten properties.
FORMAL_PROOFS := fft/msh_fft_ctrl chan_est/msh_ce_data_delay power_ctrl/msh_power_ctrl \
	equalizer/msh_eq_output regfile/msh_regfile

# Pass files of make formal: every unbounded proof, the entry bound, and the power controller's
# and the bank roles' proofs in the two-branch build
FORMAL_PASSES = $(foreach proof,$(FORMAL_PROOFS),$(FORMAL_BUILD)/$(dir $(proof))prove.pass) \
	$(FORMAL_BUILD)/power_ctrl/entry.pass $(FORMAL_BUILD)/power_ctrl/branches.pass \
	$(FORMAL_BUILD)/fft/prove2.pass

# Bounded checks of the same properties, run outside CI
FORMAL_BOUNDED := fft/msh_fft_ctrl chan_est/msh_ce_data_delay power_ctrl/msh_power_ctrl

.PHONY: formal-fft formal-chan-est formal-power-ctrl formal-equalizer formal-regfile formal-bmc

formal-fft: $(FORMAL_BUILD)/fft/prove.pass $(FORMAL_BUILD)/fft/prove2.pass
formal-chan-est: $(FORMAL_BUILD)/chan_est/prove.pass
formal-power-ctrl: $(FORMAL_BUILD)/power_ctrl/entry.pass $(FORMAL_BUILD)/power_ctrl/prove.pass \
	$(FORMAL_BUILD)/power_ctrl/branches.pass
formal-equalizer: $(FORMAL_BUILD)/equalizer/prove.pass
formal-regfile: $(FORMAL_BUILD)/regfile/prove.pass
formal-bmc: $(foreach proof,$(FORMAL_BOUNDED),$(FORMAL_BUILD)/$(dir $(proof))bmc.pass)

# ABC can hang where TMPDIR is long, so the proofs use /tmp
define formal_rule
$(FORMAL_BUILD)/$(dir $(1))$(2).pass: FORCE
	@rm -rf $$@ $(FORMAL_BUILD)/$(dir $(1))$(2) && mkdir -p $(FORMAL_BUILD)/$(dir $(1))
	@echo "formal $(1) $(2) start $$$$(date +%T)"
	@cd $(FORMAL_DIR)/$(dir $(1)) && TMPDIR=/tmp $(SBY) -f -d $(FORMAL_BUILD)/$(dir $(1))$(2) \
	  $(notdir $(1)).sby $(2) > $(FORMAL_BUILD)/$(dir $(1))$(2).log 2>&1; code=$$$$?; \
	  status=$$$$(cut -d' ' -f1 $(FORMAL_BUILD)/$(dir $(1))$(2)/status 2>/dev/null); \
	  echo "formal $(1) $(2) end $$$$(date +%T): $$$${status:-no status} (sby exit $$$$code)"; \
	  if [ "$$$$code" != 0 ] || [ "$$$$status" != PASS ]; then \
	    tail -n 30 $(FORMAL_BUILD)/$(dir $(1))$(2).log; exit 1; fi
	@grep 'summary: Elapsed clock time' $(FORMAL_BUILD)/$(dir $(1))$(2)/logfile.txt > $$@
endef

$(foreach proof,$(FORMAL_PROOFS),$(eval $(call formal_rule,$(proof),prove)))
$(eval $(call formal_rule,power_ctrl/msh_power_ctrl,entry))
$(eval $(call formal_rule,power_ctrl/msh_power_ctrl,branches))
$(eval $(call formal_rule,fft/msh_fft_ctrl,prove2))
$(foreach proof,$(FORMAL_BOUNDED),$(eval $(call formal_rule,$(proof),bmc)))
