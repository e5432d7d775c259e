# demodulator top-level tests against the C model

DEMOD_TB_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
DEMOD_TB_ROOT := $(abspath $(DEMOD_TB_DIR)/../..)
DEMOD_TB_BUILD ?= $(DEMOD_TB_ROOT)/build/demod_tb
DEMOD_TB_SEED ?= 7
DEMOD_TB_LIST ?= $(DEMOD_TB_ROOT)/dv/tests/cases/tests_demod.txt
DEMOD_TB_TESTS ?=
DEMOD_SWEEP_SEEDS ?= 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 18 19 20

DEMOD_TB_CC ?= gcc
DEMOD_TB_CFLAGS ?= -std=c11 -O2 -fPIC -Wall -Wextra -Werror
DEMOD_TB_VERILATOR ?= verilator
DEMOD_TB_SLANG ?= slang
DEMOD_TB_JOBS ?= 2

DEMOD_TB_FILES := $(shell sed 's#^#$(DEMOD_TB_ROOT)/#' $(DEMOD_TB_ROOT)/rtl/fk_demod.f)
DEMOD_TB_CHECKS := $(shell sed 's#^#$(DEMOD_TB_ROOT)/#' $(DEMOD_TB_ROOT)/rtl/fk_demod_check.f)
DEMOD_TB_MODEL := $(addprefix $(DEMOD_TB_ROOT)/model/,fk_dm_model.c fk_dm_model.h fk_dm_wave.c \
	fk_dm_wave.h fk_mix.h)
DEMOD_TB_SOURCES := $(addprefix $(DEMOD_TB_ROOT)/dv/tb/,fk_demod_tb.sv fk_demod_tests.svh)
DEMOD_TB_VLT := $(DEMOD_TB_ROOT)/lint/verilator.vlt
DEMOD_TB_BIN := $(DEMOD_TB_BUILD)/obj/Vfk_demod_tb
DEMOD_TB_RUN_ARGS = +verilator+seed+$(DEMOD_TB_SEED) +verilator+rand+reset+2

# line, branch and cover property points, as in the decoder's testbench; each run writes
# its data beside its log
DEMOD_TB_COVERAGE_FLAGS := --coverage-line --coverage-user $(DEMOD_TB_ROOT)/dv/coverage/coverage.vlt
DEMOD_TB_COVERAGE_SRC := $(addprefix $(DEMOD_TB_ROOT)/dv/coverage/,fk_demod_cov_file.sv \
	fk_cov_file.cpp)

.PHONY: test-demod-top test-demod-sweep lint-demod

# the shim includes the model's source, so the model is not linked again
$(DEMOD_TB_BUILD)/dpi.o: $(DEMOD_TB_ROOT)/dv/tb/fk_demod_dpi.c $(DEMOD_TB_MODEL)
	@mkdir -p $(@D)
	$(DEMOD_TB_CC) $(DEMOD_TB_CFLAGS) -I$(DEMOD_TB_ROOT)/model -c $< -o $@

$(DEMOD_TB_BIN): $(DEMOD_TB_FILES) $(DEMOD_TB_CHECKS) $(DEMOD_TB_SOURCES) $(DEMOD_TB_BUILD)/dpi.o \
		$(DEMOD_TB_VLT) $(DEMOD_TB_COVERAGE_SRC) $(DEMOD_TB_ROOT)/dv/coverage/coverage.vlt
	@mkdir -p $(@D)
	$(DEMOD_TB_VERILATOR) --binary --timing --timescale 1ns/1ps --assert -Wall -Wno-fatal \
		-j $(DEMOD_TB_JOBS) --x-assign unique --x-initial unique --top-module fk_demod_tb \
		-I$(DEMOD_TB_ROOT)/dv/tb -Mdir $(@D) -o Vfk_demod_tb -LDFLAGS -lm $(DEMOD_TB_VLT) \
		$(DEMOD_TB_COVERAGE_FLAGS) $(DEMOD_TB_FILES) $(DEMOD_TB_CHECKS) \
		$(DEMOD_TB_ROOT)/dv/tb/fk_demod_tb.sv $(DEMOD_TB_COVERAGE_SRC) $(DEMOD_TB_BUILD)/dpi.o

# one simulation a test; a list line marked known: prints its failure without failing the target
test-demod-top: lint-demod $(DEMOD_TB_BIN)
	bash $(DEMOD_TB_ROOT)/dv/tb/run_tests.sh $(DEMOD_TB_BIN) $(DEMOD_TB_LIST) \
		$(DEMOD_TB_BUILD)/logs "$(DEMOD_TB_RUN_ARGS)" $(DEMOD_TB_JOBS) $(DEMOD_TB_TESTS) \
		| tee $(DEMOD_TB_BUILD)/test.log; test $${PIPESTATUS[0]} -eq 0

# every test on every seed, each seed's logs apart, and a count of the results
test-demod-sweep: $(DEMOD_TB_BIN)
	@rm -f $(DEMOD_TB_BUILD)/sweep.log
	@for seed in $(DEMOD_SWEEP_SEEDS); do \
		bash $(DEMOD_TB_ROOT)/dv/tb/run_tests.sh $(DEMOD_TB_BIN) $(DEMOD_TB_LIST) \
			$(DEMOD_TB_BUILD)/sweep/$$seed "+verilator+seed+$$seed +verilator+rand+reset+2" \
			$(DEMOD_TB_JOBS) $(DEMOD_TB_TESTS) | sed "s/^/seed $$seed: /" \
			| tee -a $(DEMOD_TB_BUILD)/sweep.log; \
	done
	@echo "sweep: $$(grep -c ': PASS ' $(DEMOD_TB_BUILD)/sweep.log) passed," \
		"$$(grep -c ': FAIL ' $(DEMOD_TB_BUILD)/sweep.log) failed," \
		"$$(grep -c ': KNOWN ISSUE ' $(DEMOD_TB_BUILD)/sweep.log) known issues" \
		| tee -a $(DEMOD_TB_BUILD)/sweep.log
	@! grep -q ': FAIL ' $(DEMOD_TB_BUILD)/sweep.log

lint-demod:
	$(DEMOD_TB_VERILATOR) --lint-only -Wall --top-module fk_demod $(DEMOD_TB_VLT) \
		$(DEMOD_TB_FILES) $(DEMOD_TB_CHECKS)
	$(DEMOD_TB_SLANG) --quiet --top fk_demod $(DEMOD_TB_FILES) $(DEMOD_TB_CHECKS)
