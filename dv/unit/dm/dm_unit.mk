# demodulator unit testbenches, all but the control unit's against the C model

DM_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
DM_UNIT_ROOT := $(abspath $(DM_UNIT_DIR)/../../..)

DM_UNIT_CC ?= gcc
DM_UNIT_CFLAGS ?= -std=c11 -O2 -fPIC -Wall -Wextra -Werror
DM_UNIT_VERILATOR ?= verilator
DM_UNIT_SLANG ?= slang
DM_UNIT_JOBS ?= 2

# testbench groups: front end, back end (UNIT) and control, each with its own folder, seed
# and binary name, which the mutant runs use
DM_FRONT_TBS := front detect timing carrier
DM_UNIT_TBS := corr decide out backend
DM_CTRL_TBS := ctrl
DM_FRONT_BUILD ?= $(DM_UNIT_ROOT)/build/dm_front
DM_UNIT_BUILD ?= $(DM_UNIT_ROOT)/build/dm_unit
DM_CTRL_BUILD ?= $(DM_UNIT_ROOT)/build/dm_ctrl
DM_FRONT_SEED ?= 3
DM_UNIT_SEED ?= 11
DM_CTRL_SEED ?= 5
DM_FRONT_JOBS ?= $(DM_UNIT_JOBS)
DM_CTRL_JOBS ?= $(DM_UNIT_JOBS)
DM_FRONT_VERILATOR ?= $(DM_UNIT_VERILATOR)
DM_CTRL_VERILATOR ?= $(DM_UNIT_VERILATOR)
DM_FRONT_BIN := Vtb
DM_UNIT_BIN := Vfk_dm_tb
DM_CTRL_BIN := Vfk_dm_ctrl_tb
DM_FRONT_WRAP := $(addprefix $(DM_UNIT_ROOT)/rtl/wrap/,fk_reset_sync.sv fk_ram_1r1w.sv)
DM_UNIT_WRAP := $(DM_UNIT_ROOT)/rtl/wrap/fk_ram_1r1w.sv
DM_CTRL_WRAP :=

# Warnings do not stop the control unit's build. The mutant runs rely on this, as they
# give its build no flag of their own.
DM_CTRL_VERILATOR_FLAGS := -Wno-fatal

# units under test, their parts, the units feeding them and the model objects they link
DM_UNITS_backend := corr decide out
DM_PARTS_decide := fk_dm_cordic.sv fk_dm_divider.sv
DM_PARTS_ctrl := fk_event_counter.sv fk_dm_regs.sv
DM_UPSTREAM_detect := front
DM_UPSTREAM_timing := front
DM_SHIM_backend := decide
DM_LINK_front := wave_dpi.o model/fk_dm_model.o model/fk_dm_wave.o
DM_LINK_detect := wave_dpi.o model/fk_dm_wave.o
DM_LINK_timing := wave_dpi.o model/fk_dm_wave.o
DM_LINK_carrier := wave_dpi.o model/fk_dm_wave.o
DM_NO_SHIM := ctrl

DM_UNIT_PKG := $(DM_UNIT_ROOT)/rtl/fk_dm_pkg.sv
DM_UNIT_VLT := $(DM_UNIT_ROOT)/lint/verilator.vlt
DM_UNIT_TB_INCLUDE := $(DM_UNIT_ROOT)/dv/unit/dm/fk_dm_unit_tb.svh
DM_UNIT_MODEL := $(addprefix $(DM_UNIT_ROOT)/model/,fk_dm_model.c fk_dm_wave.c) \
	$(wildcard $(DM_UNIT_ROOT)/model/*.h)
DM_UNIT_PASSED := ^([0-9]+ passed, 0 failed|fk_dm_[a-z]+_tb: PASS(ED)?)$$

dm_group = $(if $(filter $(1),$(DM_FRONT_TBS)),FRONT,$(if $(filter $(1),$(DM_CTRL_TBS)),CTRL,UNIT))
dm_get = $(DM_$(call dm_group,$(1))_$(2))
dm_units = $(or $(DM_UNITS_$(1)),$(1))
dm_dir = $(call dm_get,$(1),BUILD)$(if $(filter $(DM_CTRL_TBS),$(1)),,/$(1))
dm_bin = $(call dm_dir,$(1))/obj/$(call dm_get,$(1),BIN)
dm_upstream = $(foreach unit,$(DM_UPSTREAM_$(1)),$(DM_UNIT_ROOT)/rtl/fk_dm_$(unit).sv \
	$(DM_UNIT_ROOT)/rtl/check/fk_dm_$(unit)_check.sv)
# design files with their checkers; the second argument goes between wrappers and units
dm_design = $(DM_UNIT_PKG) $(call dm_get,$(1),WRAP) $(2) \
	$(addprefix $(DM_UNIT_ROOT)/rtl/,$(foreach unit,$(call dm_units,$(1)),$(DM_PARTS_$(unit))) \
	$(patsubst %,fk_dm_%.sv,$(call dm_units,$(1)))) \
	$(patsubst %,$(DM_UNIT_ROOT)/rtl/check/fk_dm_%_check.sv,$(call dm_units,$(1)))
dm_objs = $(if $(filter $(DM_NO_SHIM),$(1)),,$(call dm_dir,$(1))/dpi.o \
	$(addprefix $(call dm_get,$(1),BUILD)/,$(DM_LINK_$(1))))

.PHONY: test-dm-front test-dm-units test-dm-ctrl lint-dm-front lint-dm-units lint-dm-ctrl
.PRECIOUS: $(DM_FRONT_BUILD)/model/%.o $(DM_UNIT_BUILD)/%/obj/Vfk_dm_tb $(DM_UNIT_BUILD)/%/dpi.o

test-dm-front: $(DM_FRONT_TBS:%=dm-test-%)
test-dm-units: $(DM_UNIT_TBS:%=dm-test-%)
test-dm-ctrl: lint-dm-ctrl dm-test-ctrl

lint-dm-front: $(DM_FRONT_TBS:%=dm-lint-%)
lint-dm-units: $(patsubst %,dm-lint-%,$(filter-out backend,$(DM_UNIT_TBS)))
lint-dm-ctrl: dm-lint-ctrl

# model objects of the front end's testbenches, whose shims do not include the model
$(DM_FRONT_BUILD)/model/%.o: $(DM_UNIT_ROOT)/model/%.c $(DM_UNIT_MODEL)
	@mkdir -p $(@D)
	$(DM_UNIT_CC) $(DM_UNIT_CFLAGS) -I$(DM_UNIT_ROOT)/model -c $< -o $@

$(DM_FRONT_BUILD)/wave_dpi.o: $(DM_UNIT_ROOT)/dv/unit/dm/fk_dm_wave_dpi.c $(DM_UNIT_MODEL)
	@mkdir -p $(@D)
	$(DM_UNIT_CC) $(DM_UNIT_CFLAGS) -I$(DM_UNIT_ROOT)/model -c $< -o $@

# shim, build, run and lint of one testbench
define dm_unit_rules
ifeq ($(filter $(DM_NO_SHIM),$(1)),)
$(call dm_dir,$(1))/dpi.o: $(DM_UNIT_ROOT)/dv/unit/dm/fk_dm_$(or $(DM_SHIM_$(1)),$(1))_dpi.c \
		$(DM_UNIT_MODEL)
	@mkdir -p $$(@D)
	$(DM_UNIT_CC) $(DM_UNIT_CFLAGS) -I$(DM_UNIT_ROOT)/model -c $$< -o $$@
endif

$(call dm_bin,$(1)): $(call dm_design,$(1),$(call dm_upstream,$(1))) \
		$(DM_UNIT_ROOT)/dv/unit/dm/fk_dm_$(1)_tb.sv $(DM_UNIT_TB_INCLUDE) $(call dm_objs,$(1)) \
		$(DM_UNIT_VLT)
	@mkdir -p $$(@D)
	$(call dm_get,$(1),VERILATOR) --binary --timing --timescale 1ns/1ps --assert -Wall \
		$(call dm_get,$(1),VERILATOR_FLAGS) -j $(call dm_get,$(1),JOBS) --x-assign unique \
		--x-initial unique --top-module fk_dm_$(1)_tb -Mdir $$(@D) -I$(DM_UNIT_ROOT)/dv/unit/dm \
		-o $(call dm_get,$(1),BIN) $(if $(call dm_objs,$(1)),-LDFLAGS -lm) $(DM_UNIT_VLT) \
		$(call dm_design,$(1),$(call dm_upstream,$(1))) $(DM_UNIT_ROOT)/dv/unit/dm/fk_dm_$(1)_tb.sv \
		$(call dm_objs,$(1))

.PHONY: dm-test-$(1)
dm-test-$(1): $(call dm_bin,$(1))
	cd $(call dm_dir,$(1)) && { ./obj/$(call dm_get,$(1),BIN) \
		+seed=$(call dm_get,$(1),SEED) +verilator+rand+reset+2 \
		+verilator+seed+$(call dm_get,$(1),SEED) +verilator+quiet > test.log 2>&1; \
		status=$$$$?; cat test.log; grep -Eq '$$(DM_UNIT_PASSED)' test.log || status=1; \
		exit $$$$status; }

ifeq ($(DM_UNITS_$(1)),)
.PHONY: dm-lint-$(1)
dm-lint-$(1):
	@mkdir -p $(DM_UNIT_BUILD)/lint
	cd $(DM_UNIT_BUILD)/lint && $(call dm_get,$(1),VERILATOR) --lint-only -Wall --assert \
		--top-module fk_dm_$(1) $(DM_UNIT_VLT) $(call dm_design,$(1))
	$(DM_UNIT_SLANG) -f $(DM_UNIT_ROOT)/lint/slang.f --top fk_dm_$(1) $(call dm_design,$(1))
endif
endef

$(foreach tb,$(DM_FRONT_TBS) $(DM_UNIT_TBS) $(DM_CTRL_TBS),$(eval $(call dm_unit_rules,$(tb))))
