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

# gate-level run of one top-level test on the synthesized netlist, from X
GLS_SIZE ?= full
GLS_TEST ?= $(if $(filter full,$(GLS_SIZE)),smoke,dr8)
GLS_DIR = $(BUILD)/gls/$(GLS_SIZE)/$(VARIANT)
GLS_LIBS = $(PDK_ROOT)/ihp-sg13g2/libs.ref
GLS_CELLS = $(GLS_LIBS)/sg13g2_stdcell/verilog
GLS_SRAMS = $(GLS_LIBS)/sg13g2_sram/verilog
GLS_SYNTH_DIR = $(if $(filter full,$(GLS_SIZE)),$(BUILD)/synth/$(VARIANT),$(BUILD)/synth/reduced/$(VARIANT))
GLS_CFG_PKG = $(if $(filter full,$(GLS_SIZE)),rtl/cfg/fk_cfg_$(VARIANT)_pkg.sv,$(BUILD)/reduced/$(VARIANT)/fk_cfg_pkg.sv)
GLS_SOURCES = $(GLS_CFG_PKG) rtl/fk_pkg.sv $(GLS_SYNTH_DIR)/$(TOP).v rtl/check/fk_stream_check.sv \
  rtl/check/fk_nbldpc_check.sv \
  -v $(GLS_CELLS)/sg13g2_udp.v -v $(GLS_CELLS)/sg13g2_stdcell.v \
  -v $(GLS_SRAMS)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  -v $(GLS_SRAMS)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v -y $(GLS_SRAMS) +libext+.v \
  dv/tb/fk_tb_pkg.sv dv/tb/fk_tb.sv dv/tb/fk_tb_dpi.cpp $(TB_MODEL_SRC)
GLS_FLAGS = --timescale 1ps/1ps --top fk_tb --build-threads 2 -nospecify +define+FUNCTIONAL \
  +define+FK_TB_NETLIST -Idv/tb -Imodel -I$(GLS_DIR)/include
GLS_RUN_FLAGS = --seed $(SEED) --threads 1 --status $(GLS_DIR)/status.txt --status-ended
GLS_ARGS = +TEST=$(GLS_TEST) +SEED=$(SEED) +CODES=$(TB_CODES) +OUTDIR=$(GLS_DIR)
GLS_PERIOD_PS = 10416

# compile and run figures of a gate-level run from its time and status files (folder, clock
# period in ps, target name); a run that ends in a fatal error still has an end time and a run time,
# and the time file's last line holds the figures
gls_figures = read elab_s elab_kb < $1/elab.time; \
	read sim_s sim_kb <<< "$$(tail -n 1 $1/sim.time 2>/dev/null)"; \
	finish=$$(awk '$$1 == "finish" || $$1 == "fatal" { print $$2 }' $1/status.txt 2>/dev/null); \
	if [ -n "$$finish" ] && [ -n "$$sim_s" ]; then \
	  awk -v e=$$elab_s -v ek=$$elab_kb -v s=$$sim_s -v sk=$$sim_kb -v f=$$finish -v p=$2 \
	    'BEGIN { c = int(f / p); r = (s > e) ? c / (s - e) : 0; \
	      printf "compile %.0f s in %.1f GB, run with compile %.0f s in %.1f GB, %d cycles, %.0f cycles/s\n", \
	        e, ek / 1048576, s, sk / 1048576, c, r }'; \
	else \
	  echo "FAIL $3: no end time or run time recorded"; status=1; \
	fi

.PHONY: gls

$(BUILD)/synth/reduced/%/summary.txt: $(BUILD)/reduced/%/rtl.f $(RTL_SOURCES) syn/fk_nbldpc.sdc \
  syn/fk_nbldpc_synth.sdc tools/synth.sh tools/synth.tcl tools/synth_setup.tcl
	$(SYNTH_RUN) $(TOP) $< syn/fk_nbldpc_synth.sdc $(@D)

# The SRAM models are taken in their functional form, because the timed form
# reads its inputs through delayed copies that only the specify blocks drive.
# The design is elaborated once alone to time the compile, since the run
# compiles it again and reports no split.
gls: $(GLS_SYNTH_DIR)/summary.txt
	@test -n "$(PDK_ROOT)" || { echo "FAIL gls: PDK_ROOT is not set"; exit 1; }
	@env time -f '' true 2>/dev/null || { echo "FAIL gls: GNU time is not on PATH"; exit 1; }
	@mkdir -p $(GLS_DIR)/include
	@touch $(GLS_DIR)/include/Vfk_tb__Dpi.h
	@rm -f $(GLS_DIR)/status.txt $(GLS_DIR)/elab.time $(GLS_DIR)/sim.time
	@log=$(GLS_DIR)/$(GLS_TEST).log; status=0; \
	env time -f '%e %M' -o $(GLS_DIR)/elab.time poppy elab $(GLS_FLAGS) $(GLS_SOURCES) \
	  > $(GLS_DIR)/elab.log 2>&1 || { echo "FAIL gls: elaboration (log $(GLS_DIR)/elab.log)"; exit 1; }; \
	env time -f '%e %M' -o $(GLS_DIR)/sim.time poppy sim $(GLS_FLAGS) $(GLS_RUN_FLAGS) \
	  $(GLS_SOURCES) $(GLS_ARGS) > $$log 2>&1; \
	rc=$$?; \
	$(call gls_figures,$(GLS_DIR),$(GLS_PERIOD_PS),gls); \
	known=$$(sed -n 's/^RESULT $(GLS_TEST) control_known_in_reset=\([0-9]*\) control_known_after_release=\([0-9]*\)$$/\1 \2/p' $$log); \
	if [ $$rc -ne 0 ] || ! grep -q "^TEST $(GLS_TEST) PASSED" $$log || grep -q "^ERROR" $$log; then \
	  echo "FAIL $(GLS_TEST) on the $(GLS_SIZE) $(VARIANT) netlist (exit $$rc, log $$log)"; \
	  grep -m 10 "^ERROR" -A 1 $$log; status=1; \
	else \
	  echo "PASS $(GLS_TEST) on the $(GLS_SIZE) $(VARIANT) netlist"; \
	fi; \
	set -- $$known; \
	if [ $$# -eq 2 ] && [ $$1 -gt 0 ] && [ $$2 -gt 0 ]; then \
	  echo "PASS reset from X: control outputs known at $$1 edges in reset and $$2 after release"; \
	else \
	  echo "FAIL reset from X: no control-output count in $$log"; status=1; \
	fi; \
	exit $$status

# event-driven runs of the demodulator's output and control unit testbenches with their
# bound checkers
SIM_EVENT_DM_UNITS ?= out ctrl
SIM_EVENT_DM_SEED ?= 11
SIM_EVENT_DM_DIR = $(BUILD)/sim-event/dm
SIM_EVENT_DM_SOURCES_out = rtl/fk_dm_pkg.sv rtl/wrap/fk_ram_1r1w.sv rtl/fk_dm_out.sv \
  rtl/check/fk_dm_out_check.sv dv/unit/dm/fk_dm_out_tb.sv dv/unit/dm/fk_dm_out_dpi.c
SIM_EVENT_DM_SOURCES_ctrl = rtl/fk_dm_pkg.sv rtl/fk_event_counter.sv rtl/fk_dm_regs.sv \
  rtl/fk_dm_ctrl.sv rtl/check/fk_dm_ctrl_check.sv dv/unit/dm/fk_dm_ctrl_tb.sv
SIM_EVENT_DM_PASSED_out = ^[0-9]* passed, 0 failed$$
SIM_EVENT_DM_PASSED_ctrl = ^fk_dm_ctrl_tb: PASSED$$
SIM_EVENT_DM_FLAGS = --timescale 1ns/1ps --seed $(SIM_EVENT_DM_SEED) --threads 1 --build-threads 1 \
  -Imodel

.PHONY: sim-event-dm

sim-event-dm:
	@mkdir -p $(SIM_EVENT_DM_DIR)
	@status=0; passed=0; failed=0; \
	for unit in $(SIM_EVENT_DM_UNITS); do \
	  log=$(SIM_EVENT_DM_DIR)/$$unit.log; \
	  case $$unit in \
	    out) sources="$(SIM_EVENT_DM_SOURCES_out)"; pattern='$(SIM_EVENT_DM_PASSED_out)';; \
	    ctrl) sources="$(SIM_EVENT_DM_SOURCES_ctrl)"; pattern='$(SIM_EVENT_DM_PASSED_ctrl)';; \
	    *) echo "FAIL $$unit: no sources listed"; failed=$$((failed + 1)); status=1; continue;; \
	  esac; \
	  poppy sim $(SIM_EVENT_DM_FLAGS) --top fk_dm_$${unit}_tb \
	    --cache $(SIM_EVENT_DM_DIR)/cache-$$unit $$sources +seed=$(SIM_EVENT_DM_SEED) \
	    > $$log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "$$pattern" $$log && ! grep -q "^ERROR" $$log; then \
	    echo "PASS fk_dm_$$unit"; passed=$$((passed + 1)); \
	  else \
	    echo "FAIL fk_dm_$$unit (exit $$rc, log $$log)"; grep -m 10 "^ERROR" -A 1 $$log; \
	    failed=$$((failed + 1)); status=1; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	exit $$status

# gate-level run of one demodulator test on its synthesized netlist, from X
GLS_DM_TEST ?= random
GLS_DM_SEED ?= 7
GLS_DM_DIR = $(BUILD)/gls/demod
GLS_DM_NETLIST = $(BUILD)/synth/demod/fk_demod.v
GLS_DM_SOURCES = rtl/fk_dm_pkg.sv $(GLS_DM_NETLIST) rtl/check/fk_stream_check.sv \
  rtl/check/fk_demod_check.sv \
  -v $(GLS_CELLS)/sg13g2_udp.v -v $(GLS_CELLS)/sg13g2_stdcell.v \
  -v $(GLS_SRAMS)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v -y $(GLS_SRAMS) +libext+.v \
  dv/tb/fk_demod_tb.sv dv/tb/fk_demod_dpi.c
GLS_DM_FLAGS = --timescale 1ns/1ps --top fk_demod_tb --build-threads 1 -nospecify +define+FUNCTIONAL \
  +define+FK_DEMOD_TB_NETLIST -Idv/tb -Imodel
GLS_DM_RUN_FLAGS = --seed $(GLS_DM_SEED) --threads 1 --status $(GLS_DM_DIR)/status.txt --status-ended
GLS_DM_PERIOD_PS = 10000

.PHONY: gls-dm

# The netlist keeps the port names, so the port checker binds to it as to the RTL.
gls-dm: $(BUILD)/synth/demod/summary.txt
	@test -n "$(PDK_ROOT)" || { echo "FAIL gls-dm: PDK_ROOT is not set"; exit 1; }
	@env time -f '' true 2>/dev/null || { echo "FAIL gls-dm: GNU time is not on PATH"; exit 1; }
	@mkdir -p $(GLS_DM_DIR)
	@rm -f $(GLS_DM_DIR)/status.txt $(GLS_DM_DIR)/elab.time $(GLS_DM_DIR)/sim.time
	@log=$(GLS_DM_DIR)/$(GLS_DM_TEST).log; status=0; \
	env time -f '%e %M' -o $(GLS_DM_DIR)/elab.time poppy elab $(GLS_DM_FLAGS) $(GLS_DM_SOURCES) \
	  > $(GLS_DM_DIR)/elab.log 2>&1 || { echo "FAIL gls-dm: elaboration (log $(GLS_DM_DIR)/elab.log)"; exit 1; }; \
	env time -f '%e %M' -o $(GLS_DM_DIR)/sim.time poppy sim $(GLS_DM_FLAGS) $(GLS_DM_RUN_FLAGS) \
	  $(GLS_DM_SOURCES) +TEST=$(GLS_DM_TEST) > $$log 2>&1; \
	rc=$$?; \
	$(call gls_figures,$(GLS_DM_DIR),$(GLS_DM_PERIOD_PS),gls-dm); \
	compared=$$(sed -n 's/^NETLIST //p' $$log); \
	if [ -n "$$compared" ]; then echo "$$compared"; \
	else echo "FAIL gls-dm: the testbench did not say what it compared"; status=1; fi; \
	known=$$(sed -n 's/^RESULT $(GLS_DM_TEST) control_known_in_reset=\([0-9]*\) control_known_after_release=\([0-9]*\)$$/\1 \2/p' $$log); \
	if [ $$rc -ne 0 ] || ! grep -q "^TEST $(GLS_DM_TEST) PASSED" $$log || grep -q "^ERROR" $$log; then \
	  echo "FAIL $(GLS_DM_TEST) on the demodulator netlist (exit $$rc, log $$log)"; \
	  grep -m 10 -E "^(ERROR|FATAL)" $$log; status=1; \
	else \
	  echo "PASS $(GLS_DM_TEST) on the demodulator netlist"; \
	fi; \
	set -- $$known; \
	if [ $$# -ne 2 ]; then \
	  echo "FAIL reset from X: no control-output count in $$log"; status=1; \
	elif [ $$1 -gt 0 ] && [ $$2 -gt 0 ] && ! grep -q "^ERROR.* control output unknown " $$log; then \
	  echo "PASS reset from X: control outputs known at $$1 edges in reset and $$2 after release"; \
	else \
	  echo "FAIL reset from X: control outputs unknown at some edges, known at $$1 in reset and $$2 after release"; \
	  status=1; \
	fi; \
	exit $$status

# gate-level race of a fall of rst_n with a code slot table write, on the sequencer registers
# alone, with SDF delays of the slow corner and timing checks
GLS_RACE_DIR = $(BUILD)/gls-race
GLS_RACE_FIRST_PS ?= -12000
GLS_RACE_LAST_PS ?= 1000
GLS_RACE_STEP_PS ?= 20
GLS_RACE_SEED ?= 11

.PHONY: gls-race

gls-race:
	@test -n "$(PDK_ROOT)" || { echo "FAIL gls-race: PDK_ROOT is not set"; exit 1; }
	@RACE_FIRST_PS=$(GLS_RACE_FIRST_PS) RACE_LAST_PS=$(GLS_RACE_LAST_PS) \
	  RACE_STEP_PS=$(GLS_RACE_STEP_PS) RACE_SEED=$(GLS_RACE_SEED) SYNTH_THREADS=3 \
	  tools/gls_race.sh fk_seq_regs_unit dv/unit/seq/fk_seq_regs_unit.f syn/fk_nbldpc_synth.sdc \
	  dv/unit/seq/fk_seq_regs_unit.sdc dv/unit/seq/fk_seq_race_tb.sv $(GLS_RACE_DIR)
