# =============================================================================
# formal.mk : SymbiYosys proofs at the small sizes
# =============================================================================
# One job per proof. Each writes a result line (name, status, engine, bound,
# seconds), and make formal fails unless every line says PASS.

FORMAL_TIMEOUT ?= 900

# -----------------------------------------------------------------------------
# Proofs: load order on a snoop, LR/SC reservation and progress
# -----------------------------------------------------------------------------
FORMAL_PROOFS += fv_ll_snoop fv_ll_snoop_cover fv_lrsc fv_lrsc_cover fv_lrsc_block fv_lrsc_progress \
                 fv_lrsc_lock

FORMAL_RESULTS = $(foreach proof,$(FORMAL_PROOFS),$(BUILD)/formal/$(proof).result)

.PHONY: formal

formal:
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(FORMAL_RESULTS) || true
	@failed=0; for proof in $(FORMAL_PROOFS); do \
	  result=$(BUILD)/formal/$$proof.result; \
	  if [ -s $$result ]; then cat $$result; else echo "$$proof ERROR no result"; fi; \
	  grep -q '^[^ ]* PASS ' $$result 2>/dev/null || failed=$$((failed + 1)); \
	done; \
	if [ $$failed -eq 0 ]; then echo "formal: every proof passed"; \
	else echo "formal: $$failed failed"; false; fi

# The bound is read from the sby file: pdr proves unbounded, bmc and cover state
# their depth. File paths in the sby files are relative to formal/.
$(BUILD)/formal/%.result: formal/%.sby $(RTL_FILES) $(wildcard formal/*.sv)
	@mkdir -p $(@D)
	@rm -f $@
	@echo "formal: $*"
	@start=$$(date +%s); \
	(cd formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(BUILD))/formal/$* $*.sby) \
	  > $(BUILD)/formal/$*.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	status=$$(sed -n 's/.*DONE (\([A-Z]*\),.*/\1/p' $(BUILD)/formal/$*.log | tail -n 1); \
	engine=$$(awk '/^\[engines\]/ {getline; print $$1 "_" $$2; exit}' $<); \
	mode=$$(awk '$$1 == "mode" {print $$2; exit}' $<); \
	depth=$$(awk '$$1 == "depth" {print $$2; exit}' $<); \
	case "$$mode:$$engine" in \
	  prove:abc_pdr) bound=unbounded ;; \
	  prove:*)       bound="k-induction_depth_$${depth:-20}" ;; \
	  *)             bound="depth_$${depth:-20}" ;; \
	esac; \
	echo "$* $${status:-ERROR} $$engine $$bound $${seconds}s" > $@
