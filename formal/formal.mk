FORMAL_JOBS := hazard ingest ingest_metric output dm_out dm_ctrl
FORMAL_RUNS := $(foreach job,$(FORMAL_JOBS),$(job)_prove $(job)_cover)
FORMAL_DIR := $(BUILD)/formal
FORMAL_DM_PKG := $(FORMAL_DIR)/fk_dm_pkg.sv

.PHONY: formal

formal: $(FORMAL_RUNS:%=$(FORMAL_DIR)/%.pass)
	@for run in $(FORMAL_RUNS); do echo "$$run: $$(cat $(FORMAL_DIR)/$$run/status)"; done

# demodulator package at the formal size: 16 rows, 4 buffer slots of 4 words, 4 chips a
# symbol, bursts of up to 6 symbols, a repetition slack of 1 and short repetition defaults
FORMAL_DM_SIZES := ROWS=16 SLOT_WORDS=4 BUFFER_BEATS=4 CHIPS=4 BURST_SYMS_MAX=6 BURST_SYMS_W=3 \
  REPS_SLACK=1 PRE_REPS_DEFAULT=5 DET_REPS_DEFAULT=1 PULL_REPS_DEFAULT=1 AMP_REPS_DEFAULT=1

$(FORMAL_DM_PKG): rtl/fk_dm_pkg.sv formal/formal.mk
	@mkdir -p $(@D)
	sed $(foreach size,$(FORMAL_DM_SIZES),-e 's/\(localparam int unsigned $(word 1,$(subst =, ,$(size)))\) = [0-9]*;/\1 = $(word 2,$(subst =, ,$(size)));/') $< > $@.tmp
	@for size in $(FORMAL_DM_SIZES); do \
	  grep -q "localparam int unsigned $${size%%=*} = $${size#*=};" $@.tmp || \
	    { echo "FAIL formal package: $$size not set"; exit 1; }; \
	done
	mv $@.tmp $@

# the solver's exit status is nonzero for a failed, undecided or timed-out proof
$(FORMAL_DIR)/%.pass: $(wildcard formal/*.sby formal/*.sv) $(RTL_SOURCES) $(FORMAL_DM_PKG)
	@mkdir -p $(FORMAL_DIR)
	rm -f $@
	FORMAL_DM_PKG=$(abspath $(FORMAL_DM_PKG)) \
	  sby -f formal/$(patsubst %_$(lastword $(subst _, ,$*)),%,$*).sby -d $(FORMAL_DIR)/$* \
	  $(lastword $(subst _, ,$*)) > $(FORMAL_DIR)/$*.log 2>&1 || \
	  { grep -E "summary|DONE|ERROR" $(FORMAL_DIR)/$*.log; exit 1; }
	grep -q '^PASS' $(FORMAL_DIR)/$*/status
	touch $@
