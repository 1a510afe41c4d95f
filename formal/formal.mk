# =============================================================================
# formal.mk : property proofs of the sequencer
# =============================================================================

FORMAL_BUILD  := $(BUILD)/formal
FORMAL_PROOFS := raw war commit window stop progress reach

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

# Runs proof $$proof and prints its verdict. Only sby's PASS status passes, so
# a timeout, an unknown answer or a run that did not start fails.
define formal_run
  mkdir -p $(FORMAL_BUILD); rm -rf $(FORMAL_BUILD)/chv_seq_$$proof; \
  if sby -f -d $(FORMAL_BUILD)/chv_seq_$$proof formal/chv_seq.sby $$proof \
       > $(FORMAL_BUILD)/$$proof.log 2>&1 \
     && grep -q "DONE (PASS" $(FORMAL_BUILD)/$$proof.log; then \
    echo "PASS formal-$$proof"; \
  else \
    tail -n 20 $(FORMAL_BUILD)/$$proof.log; echo "FAIL formal-$$proof"; failed=1; \
  fi
endef

formal:
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do $(formal_run); done; \
	exit $$failed

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@failed=0; proof=$*; $(formal_run); exit $$failed
