# event-driven run of the top-level testbench with the bound checkers
SIM_EVENT_TESTS ?= smoke stall errframes
SIM_EVENT_DIR = $(BUILD)/sim-event/$(VARIANT)
SIM_EVENT_SOURCES = -f rtl/fk_$(VARIANT).f -f rtl/fk_check.f dv/tb/fk_tb_pkg.sv dv/tb/fk_tb.sv \
  dv/tb/fk_tb_dpi.cpp $(TB_MODEL_SRC)
SIM_EVENT_FLAGS = --timescale 1ps/1ps --top fk_tb --seed $(SEED) --threads 1 --build-threads 2 \
  --cache $(SIM_EVENT_DIR)/cache -Idv/tb -Imodel -I$(SIM_EVENT_DIR)/include
SIM_EVENT_ARGS = +SEED=$(SEED) +CODES=$(TB_CODES) +OUTDIR=$(SIM_EVENT_DIR)/logs

.PHONY: sim-event

# the DPI source includes the header that Verilator writes for fk_tb, which Poppy does not need
sim-event:
	@mkdir -p $(SIM_EVENT_DIR)/include $(SIM_EVENT_DIR)/logs
	touch $(SIM_EVENT_DIR)/include/Vfk_tb__Dpi.h
	@status=0; passed=0; failed=0; \
	for test in $(SIM_EVENT_TESTS); do \
	  log=$(SIM_EVENT_DIR)/logs/$$test.log; \
	  poppy sim $(SIM_EVENT_FLAGS) $(SIM_EVENT_SOURCES) +TEST=$$test $(SIM_EVENT_ARGS) > $$log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^TEST $$test PASSED" $$log && ! grep -q "^ERROR" $$log; then \
	    echo "PASS $$test"; passed=$$((passed + 1)); \
	  else \
	    echo "FAIL $$test (exit $$rc, log $$log)"; grep -m 10 "^ERROR" -A 1 $$log; \
	    failed=$$((failed + 1)); status=1; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	exit $$status
