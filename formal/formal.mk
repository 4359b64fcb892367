# =============================================================================
# formal/formal.mk : SymbiYosys proofs
# =============================================================================

SBY ?= sby

.PHONY: formal

# Every formal/*.sby is one proof, named after its file
FORMAL_PROOFS  := $(sort $(basename $(notdir $(wildcard formal/*.sby))))
FORMAL_RESULTS := $(foreach proof,$(FORMAL_PROOFS),$(BUILD)/formal/$(proof).result)
# Wall-clock limit of one proof. In make ci the proofs share the cores with
# the simulation builds, and on a loaded machine fv_lrsc_block (about 600 CPU
# seconds) took 2,179 s of wall time.
FORMAL_LIMIT   ?= 3600

formal:
	@test -n "$(FORMAL_PROOFS)" || { echo "formal: no proofs in formal/"; exit 1; }
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(FORMAL_RESULTS) || true
	@$(formal_report)

# One line per proof (name, status, engine, bound, wall and CPU seconds), and
# a failure unless every proof says PASS. A proof named in
# dv/known_failures.txt may instead say FAIL, which needs a counterexample,
# so an error or a time-out still fails.
define formal_report
failed=0; known=0; \
for proof in $(FORMAL_PROOFS); do \
  line=$$(cat $(BUILD)/formal/$$proof.result 2>/dev/null || echo "$$proof ERROR - - - -"); \
  echo "formal: $$line"; \
  set -- $$line; \
  if [ "$$2" = PASS ]; then :; \
  elif [ "$$2" = FAIL ] && grep -qx "$$proof" dv/known_failures.txt; then \
    known=$$((known + 1)); echo "formal: known failure: $$proof"; \
  else failed=$$((failed + 1)); fi; \
done; \
if [ -z "$(FORMAL_PROOFS)" ]; then echo "formal: no proofs in formal/"; exit 1; \
elif [ $$failed -eq 0 ] && [ $$known -eq 0 ]; then echo "formal: every proof passed"; \
elif [ $$failed -eq 0 ]; then echo "formal: every other proof passed, $$known known failures"; \
else echo "formal: $$failed failed"; exit 1; fi
endef

# Result line: name, status, engine, bound, wall and CPU seconds. A missing
# DONE line (crash, time-out) counts as ERROR, and so does any status but
# PASS. Proofs run from formal/, so the file lists of the .sby files are
# relative to it. The CPU time includes the solvers that sby starts.
$(BUILD)/formal/%.result: formal/%.sby $(wildcard formal/*.sv) $(RTL_FILES)
	@mkdir -p $(@D)
	@rm -f $@ $(BUILD)/formal/$*.time
	@( cd formal && /usr/bin/time -f '%e %U %S' -o $(abspath $(BUILD))/formal/$*.time \
	  timeout -k 10 $(FORMAL_LIMIT) $(SBY) -f -d $(abspath $(BUILD))/formal/$* $*.sby ) \
	  > $(BUILD)/formal/$*.log 2>&1; \
	status=$$(sed -n 's/.*DONE (\([A-Z]*\),.*/\1/p' $(BUILD)/formal/$*.log | tail -n 1); \
	engine=$$(awk '/^\[engines\]/ {getline; print; exit}' $<); \
	mode=$$(awk '$$1 == "mode" {print $$2; exit}' $<); \
	depth=$$(awk '$$1 == "depth" {print $$2; exit}' $<); \
	case "$$mode:$$engine" in \
	  prove:abc*pdr*) bound=unbounded ;; \
	  prove:*)        bound="unbounded(k=$${depth:-20})" ;; \
	  *)              bound="depth=$${depth:-20}" ;; \
	esac; \
	times=$$(awk '/^[0-9.]+ [0-9.]+ [0-9.]+$$/ {printf "%.0fs %.0fs", $$1, $$2 + $$3}' $(BUILD)/formal/$*.time 2>/dev/null); \
	echo "$* $${status:-ERROR} $$(echo $$engine | tr ' ' '_') $$bound $${times:-- -}" > $@

# =============================================================================
# Proofs outside make ci
# =============================================================================
# Every formal/long/*.sby, run one at a time because each can take hours.
# The report has the same form as that of make formal.
FORMAL_LONG        := $(sort $(basename $(notdir $(wildcard formal/long/*.sby))))
FORMAL_LONG_LIMIT  ?= 7200

.PHONY: formal-long

formal-long:
	@rm -f $(foreach proof,$(FORMAL_LONG),$(BUILD)/formal_long/$(proof).result)
	@for proof in $(FORMAL_LONG); do \
	  $(MAKE) --no-print-directory $(BUILD)/formal_long/$$proof.result || true; \
	done
	@failed=0; \
	for proof in $(FORMAL_LONG); do \
	  line=$$(cat $(BUILD)/formal_long/$$proof.result 2>/dev/null || echo "$$proof ERROR - - - -"); \
	  echo "formal-long: $$line"; \
	  set -- $$line; \
	  [ "$$2" = PASS ] || failed=$$((failed + 1)); \
	done; \
	if [ $$failed -eq 0 ]; then echo "formal-long: every proof passed"; \
	else echo "formal-long: $$failed failed"; exit 1; fi

$(BUILD)/formal_long/%.result: formal/long/%.sby $(wildcard formal/*.sv) $(RTL_FILES)
	@mkdir -p $(@D)
	@rm -f $@ $(BUILD)/formal_long/$*.time
	@( cd formal/long && /usr/bin/time -f '%e %U %S' -o $(abspath $(BUILD))/formal_long/$*.time \
	  timeout -k 10 $(FORMAL_LONG_LIMIT) $(SBY) -f -d $(abspath $(BUILD))/formal_long/$* $*.sby ) \
	  > $(BUILD)/formal_long/$*.log 2>&1; \
	status=$$(sed -n 's/.*DONE (\([A-Z]*\),.*/\1/p' $(BUILD)/formal_long/$*.log | tail -n 1); \
	engine=$$(awk '/^\[engines\]/ {getline; print; exit}' $<); \
	mode=$$(awk '$$1 == "mode" {print $$2; exit}' $<); \
	depth=$$(awk '$$1 == "depth" {print $$2; exit}' $<); \
	case "$$mode:$$engine" in \
	  prove:abc*pdr*) bound=unbounded ;; \
	  prove:*)        bound="unbounded(k=$${depth:-20})" ;; \
	  *)              bound="depth=$${depth:-20}" ;; \
	esac; \
	times=$$(awk '/^[0-9.]+ [0-9.]+ [0-9.]+$$/ {printf "%.0fs %.0fs", $$1, $$2 + $$3}' $(BUILD)/formal_long/$*.time 2>/dev/null); \
	echo "$* $${status:-ERROR} $$(echo $$engine | tr ' ' '_') $$bound $${times:-- -}" > $@
