FORMAL_JOBS := hazard ingest output
FORMAL_RUNS := $(foreach job,$(FORMAL_JOBS),$(job)_prove $(job)_cover)
FORMAL_DIR := $(BUILD)/formal

.PHONY: formal

formal: $(FORMAL_RUNS:%=$(FORMAL_DIR)/%.pass)
	@for run in $(FORMAL_RUNS); do echo "$$run: $$(cat $(FORMAL_DIR)/$$run/status)"; done

# the solver's exit status is nonzero for a failed, undecided or timed-out proof
$(FORMAL_DIR)/%.pass: $(wildcard formal/*.sby formal/*.sv) $(RTL_SOURCES)
	@mkdir -p $(FORMAL_DIR)
	rm -f $@
	sby -f formal/$(firstword $(subst _, ,$*)).sby -d $(FORMAL_DIR)/$* \
	  $(lastword $(subst _, ,$*)) > $(FORMAL_DIR)/$*.log 2>&1 || \
	  { grep -E "summary|DONE|ERROR" $(FORMAL_DIR)/$*.log; exit 1; }
	grep -q '^PASS' $(FORMAL_DIR)/$*/status
	touch $@
