# check-node unit testbench against the reference model

CN_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
CN_ROOT := $(abspath $(CN_DIR)/../../..)
CN_BUILD ?= $(CN_ROOT)/build/cn

# both variants unless VARIANT is given on the command line or in the environment
CN_VARIANTS := $(if $(filter command line environment,$(origin VARIANT)),$(VARIANT),gf32 gf64)
CN_SEED ?= 7

CN_CC ?= gcc
CN_CFLAGS ?= -std=c11 -O2 -Wall -Wextra
CN_VERILATOR ?= verilator
CN_SLANG ?= slang
CN_JOBS ?= $(or $(TB_JOBS),0)

# the run writes coverage.dat in its own folder
CN_COVERAGE_FLAGS := --coverage-line --coverage-user $(CN_ROOT)/dv/coverage/coverage.vlt

CN_RTL := $(addprefix $(CN_ROOT)/rtl/,fk_pkg.sv fk_cn_two_min.sv fk_cn_lmin.sv \
	fk_cn_compress.sv fk_cn_unit.sv)
CN_CHECK := $(CN_ROOT)/rtl/check/fk_cn_unit_check.sv $(CN_ROOT)/rtl/check/fk_cn_unit_cover.sv
CN_STORE := $(addprefix $(CN_ROOT)/rtl/,fk_pkg.sv wrap/fk_ram_1r1w.sv fk_cn_store.sv)
CN_TB := $(abspath $(CN_DIR))/fk_cn_unit_tb.sv
CN_MODEL_SRC := $(addprefix $(CN_ROOT)/model/,fk_core.c fk_model.c)
CN_MODEL_OBJ := $(patsubst $(CN_ROOT)/model/%.c,$(CN_BUILD)/model/%.o,$(CN_MODEL_SRC))

cn_cfg = $(CN_ROOT)/rtl/cfg/fk_cfg_$(1)_pkg.sv

.PHONY: test-cn lint-cn cn-build
.PRECIOUS: $(CN_BUILD)/%/obj/Vfk_cn_unit_tb $(CN_BUILD)/model/%.o

test-cn: $(CN_VARIANTS:%=test-cn-%)

cn-build: $(CN_VARIANTS:%=$(CN_BUILD)/%/obj/Vfk_cn_unit_tb)

lint-cn: $(CN_VARIANTS:%=lint-cn-%)

$(CN_BUILD)/model/%.o: $(CN_ROOT)/model/%.c $(wildcard $(CN_ROOT)/model/*.h)
	@mkdir -p $(@D)
	$(CN_CC) $(CN_CFLAGS) -c $< -o $@

# The unrolled check-node logic compiles about four times faster without C++
# optimization, and the test still runs in seconds.
$(CN_BUILD)/%/obj/Vfk_cn_unit_tb: $(CN_RTL) $(CN_CHECK) $(CN_TB) $(CN_MODEL_OBJ) \
		$(CN_ROOT)/rtl/cfg/fk_cfg_%_pkg.sv $(CN_ROOT)/dv/coverage/coverage.vlt
	@mkdir -p $(@D)
	$(CN_VERILATOR) --binary --timing --timescale 1ns/1ps --assert -Wall -j $(CN_JOBS) --x-assign unique --x-initial unique \
		-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" --top-module fk_cn_unit_tb -Mdir $(@D) \
		-o Vfk_cn_unit_tb $(CN_COVERAGE_FLAGS) $(CN_ROOT)/lint/verilator.vlt \
		$(call cn_cfg,$*) $(CN_RTL) $(CN_CHECK) $(CN_TB) $(CN_MODEL_OBJ)

test-cn-%: $(CN_BUILD)/%/obj/Vfk_cn_unit_tb
	cd $(CN_BUILD)/$* && { ./obj/Vfk_cn_unit_tb +seed=$(CN_SEED) +verilator+rand+reset+2 \
		+verilator+seed+$(CN_SEED) +verilator+quiet > test.log 2>&1; status=$$?; cat test.log; exit $$status; }

lint-cn-%:
	@mkdir -p $(CN_BUILD)/lint
	cd $(CN_BUILD)/lint && $(CN_VERILATOR) --lint-only -Wall --assert --top-module fk_cn_unit \
		$(CN_ROOT)/lint/verilator.vlt $(call cn_cfg,$*) $(CN_RTL) $(CN_CHECK)
	cd $(CN_BUILD)/lint && $(CN_VERILATOR) --lint-only -Wall --top-module fk_cn_store \
		$(CN_ROOT)/lint/verilator.vlt $(call cn_cfg,$*) $(CN_STORE)
	$(CN_SLANG) --top fk_cn_unit -f $(CN_ROOT)/lint/slang.f $(call cn_cfg,$*) $(CN_RTL) $(CN_CHECK)
	$(CN_SLANG) --top fk_cn_store -f $(CN_ROOT)/lint/slang.f $(call cn_cfg,$*) $(CN_STORE)
