VARIANT ?= gf32
SEED ?= 11
BUILD ?= build
TB_JOBS ?= $(shell nproc)

TB_DIR := $(BUILD)/tb/$(VARIANT)
TB_OBJ := $(TB_DIR)/obj
TB_BIN := $(TB_OBJ)/Vfk_tb
TB_CASES := dv/tests/cases
TB_CODES := $(TB_CASES)/$(VARIANT)
TB_LIST := $(TB_CASES)/tests_$(VARIANT).txt
TB_RTL_LISTS := rtl/fk_$(VARIANT).f rtl/fk_check.f
TB_SV := dv/tb/fk_tb.vlt dv/tb/fk_tb_pkg.sv dv/tb/fk_tb.sv
TB_DEPS := $(TB_SV) dv/tb/fk_tb_tests.svh dv/tb/fk_tb_dpi.cpp $(TB_RTL_LISTS) \
  $(shell cat $(TB_RTL_LISTS) 2>/dev/null)
TB_MODEL_SRC := model/fk_core.c model/fk_model.c model/fk_chan.c
TB_MODEL_LIB := $(TB_DIR)/libfkmodel.a
TB_LOGS := $(TB_DIR)/logs

# run arguments for a seed and a log folder
tb_run_args = +verilator+seed+$1 +verilator+rand+reset+2 +SEED=$1 +CODES=$(TB_CODES) +OUTDIR=$2
TB_RUN_ARGS = $(call tb_run_args,$(SEED),$(TB_LOGS))

# decisions of the dr4 test's converged frames, checked against H after the run
TB_DR4_FILE := $(TB_LOGS)/dr4_decisions.txt
TB_DR4_WANTED = $(if $(TESTS),$(filter dr4 dr4:%,$(TESTS)),$(shell grep -s '^dr4' $(TB_LIST)))

# names of the tests to run, from the list unless given
TESTS ?=

# line and branch points of the design and the checkers' cover properties; each run
# writes its data beside its log
TB_COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt
TB_COVERAGE_SRC := dv/coverage/fk_cov_file.sv dv/coverage/fk_cov_file.cpp

# The testbench's test program is a single coroutine of some 100,000 lines of
# C++, on which -O1 builds in about 40 % less time than -O2. The tests run
# about a tenth slower.
TB_OPT_FAST ?= -O1

TB_VERILATOR_FLAGS := --binary --timing --timescale 1ps/1ps --assert -Wall -Wno-fatal \
  --top-module fk_tb \
  --x-assign unique --x-initial unique --output-split 20000 --output-split-cfuncs 2000 -j $(TB_JOBS) \
  -Idv/tb -CFLAGS "-I$(abspath model)" -LDFLAGS "$(abspath $(TB_MODEL_LIB)) -lm" \
  --MAKEFLAGS "OPT_FAST=$(TB_OPT_FAST) OPT_SLOW=-O0 OPT_GLOBAL=-O2" $(TB_COVERAGE_FLAGS)

.PHONY: test test-top test-seeds rtlfer tb-build tb-codes

test: test-top

test-top: $(TB_BIN)
	@mkdir -p $(TB_LOGS)
	rm -f $(TB_DR4_FILE)
	status=0; \
	bash dv/tb/run_tests.sh $(TB_BIN) $(TB_LIST) $(TB_LOGS) "$(TB_RUN_ARGS)" $(TB_JOBS) $(TESTS) \
	  || status=1; \
	if [ -f $(TB_DR4_FILE) ]; then \
	  $(PYTHON) model/syndrome.py $(TB_CODES)/small.json $(TB_DR4_FILE) | tail -n 1 || status=1; \
	elif [ -n "$(TB_DR4_WANTED)" ]; then \
	  echo "syndrome: dr4 wrote no decision file"; status=1; \
	fi; \
	exit $$status

# The short tests again on a few more seeds, each with its own random start state. They
# write to a folder of their own, so the coverage data of the main run stays as it is.
TB_EXTRA_SEEDS ?= 3 6 23
TB_SEED_TESTS ?= smoke reset resetwait

test-seeds: $(TB_BIN)
	status=0; \
	for seed in $(TB_EXTRA_SEEDS); do \
	  echo "seed $$seed"; \
	  bash dv/tb/run_tests.sh $(TB_BIN) $(TB_LIST) $(TB_DIR)/seeds/$$seed \
	    "$(call tb_run_args,$$seed,$(TB_DIR)/seeds/$$seed)" \
	    $(TB_JOBS) $(TB_SEED_TESTS) || status=1; \
	done; \
	exit $$status

# One run per Eb/N0, decisions against the codeword sent. EBN0 and FRAMES from the
# command line or environment win; the model's error-rate target keeps its own defaults.
given = $(filter command line environment,$(origin $1))
rtlfer: TB_FER_EBN0 = $(if $(call given,EBN0),$(EBN0),$(if $(filter gf64,$(VARIANT)),1.0 1.5 2.0,3.5 4.0 4.5))
rtlfer: TB_FER_FRAMES = $(if $(call given,FRAMES),$(FRAMES),200)
rtlfer: $(TB_BIN)
	bash dv/tb/run_tests.sh $(TB_BIN) - $(TB_DIR)/fer "$(TB_RUN_ARGS) +FRAMES=$(TB_FER_FRAMES)" \
	  $(TB_JOBS) $(foreach e,$(TB_FER_EBN0),fer:+EBN0=$(e))

tb-build: $(TB_BIN)

$(TB_MODEL_LIB): $(TB_MODEL_SRC) $(wildcard model/*.h)
	@mkdir -p $(TB_DIR)/model
	for f in $(TB_MODEL_SRC); do \
	  gcc -O2 -Wall -Imodel -c $$f -o $(TB_DIR)/model/$$(basename $$f .c).o; \
	done
	ar rcs $@ $(TB_MODEL_SRC:model/%.c=$(TB_DIR)/model/%.o)

$(TB_BIN): $(TB_DEPS) $(TB_MODEL_LIB) $(TB_COVERAGE_SRC) dv/coverage/coverage.vlt
	@mkdir -p $(TB_DIR)
	verilator $(TB_VERILATOR_FLAGS) -Mdir $(TB_OBJ) $(addprefix -f ,$(TB_RTL_LISTS)) \
	  $(TB_SV) dv/tb/fk_tb_dpi.cpp $(TB_COVERAGE_SRC) 2>&1 | tee $(TB_DIR)/build.log

# code tables, committed with the commands that made them
tb-codes:
	$(PYTHON) model/mkcode.py --q 32 --cols 30 --rows 4 --seed 1 --recover-offset 2 \
	  -o $(TB_CASES)/gf32/full.json
	$(PYTHON) model/mkcode.py --q 32 --cols 4 --rows 3 --seed 2 -o $(TB_CASES)/gf32/small.json
	$(PYTHON) model/mkcode.py --q 32 --shift-file $(TB_CASES)/gf32/stall.shift --seed 1 \
	  --recover-offset 2 -o $(TB_CASES)/gf32/stall.json
	$(PYTHON) model/mkcode.py --q 32 --shift-file $(TB_CASES)/gf32/last.shift --seed 3 \
	  -o $(TB_CASES)/gf32/last.json
	$(PYTHON) model/mkcode.py --q 32 --cols 17 --rows 3 --seed 4 --recover-offset 4 \
	  -o $(TB_CASES)/gf32/mid.json
	$(PYTHON) model/mkcode.py --q 32 --cols 11 --rows 4 --seed 5 --recover-offset 3 \
	  -o $(TB_CASES)/gf32/mid2.json
	$(PYTHON) model/mkcode.py --q 64 --cols 16 --rows 4 --seed 1 --recover-offset 1 \
	  -o $(TB_CASES)/gf64/full.json
	$(PYTHON) model/mkcode.py --q 64 --cols 4 --rows 2 --seed 2 --recover-offset 3 \
	  -o $(TB_CASES)/gf64/small.json
	$(PYTHON) model/mkcode.py --q 64 --shift-file $(TB_CASES)/gf64/stall.shift --seed 1 \
	  --recover-offset 1 -o $(TB_CASES)/gf64/stall.json
	$(PYTHON) model/mkcode.py --q 64 --shift-file $(TB_CASES)/gf64/last.shift --seed 3 \
	  --recover-offset 3 -o $(TB_CASES)/gf64/last.json
	$(PYTHON) model/mkcode.py --q 64 --cols 9 --rows 4 --seed 4 --recover-offset 1 \
	  -o $(TB_CASES)/gf64/mid.json
	$(PYTHON) model/mkcode.py --q 64 --cols 9 --rows 3 --seed 5 -o $(TB_CASES)/gf64/mid2.json

# coverage of both decoder builds and of the demodulator from the data of their last
# test runs, which must be newer than the binaries; the demodulator's come from
# test-demod-top and test-demod-sweep
COV_DIR := $(BUILD)/coverage
COV_VARIANTS := gf32 gf64
cov_build = $(1):$(BUILD)/tb/$(1):$(CN_BUILD)/$(1):$(TB_CASES)/tests_$(1).txt
COV_DEMOD = demod:$(DEMOD_TB_BUILD):$(DEMOD_TB_LIST)

.PHONY: coverage

coverage:
	@mkdir -p $(COV_DIR)
	$(PYTHON) dv/coverage/coverage.py --out $(COV_DIR) --exclusions dv/coverage/exclusions.txt \
	  --points dv/coverage/cover_points.txt \
	  $(foreach v,$(COV_VARIANTS),--build $(call cov_build,$(v))) \
	  --demod $(COV_DEMOD) --sweep-seeds "$(DEMOD_SWEEP_SEEDS)" \
	  2>&1 | tee $(COV_DIR)/report.txt
