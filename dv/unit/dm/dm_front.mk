# demodulator front unit testbenches against the C model

DM_FRONT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
DM_FRONT_ROOT := $(abspath $(DM_FRONT_DIR)/../../..)
DM_FRONT_BUILD ?= $(DM_FRONT_ROOT)/build/dm_front
DM_FRONT_SEED ?= 3

DM_FRONT_CC ?= gcc
DM_FRONT_CFLAGS ?= -std=c11 -O2 -fPIC -Wall -Wextra -I$(DM_FRONT_ROOT)/model
DM_FRONT_VERILATOR ?= verilator
DM_FRONT_SLANG ?= slang
DM_FRONT_JOBS ?= 2

DM_FRONT_UNITS := front detect timing carrier

# the shims of all but the front end include the model's source, so it links without the model object
DM_FRONT_MODEL_front := fk_dm_model.o fk_dm_wave.o
DM_FRONT_MODEL_detect := fk_dm_wave.o
DM_FRONT_MODEL_timing := fk_dm_wave.o
DM_FRONT_MODEL_carrier := fk_dm_wave.o
DM_FRONT_UPSTREAM_front :=
DM_FRONT_UPSTREAM_detect := front
DM_FRONT_UPSTREAM_timing := front
DM_FRONT_UPSTREAM_carrier :=

DM_FRONT_PKG := $(DM_FRONT_ROOT)/rtl/fk_dm_pkg.sv
DM_FRONT_WRAP := $(DM_FRONT_ROOT)/rtl/wrap/fk_reset_sync.sv $(DM_FRONT_ROOT)/rtl/wrap/fk_ram_1r1w.sv

# design files and extra testbench files of each unit
dm_front_rtl = $(DM_FRONT_ROOT)/rtl/fk_dm_$(1).sv
dm_front_check = $(DM_FRONT_ROOT)/rtl/check/fk_dm_$(1)_check.sv
dm_front_tb = $(DM_FRONT_ROOT)/dv/unit/dm/fk_dm_$(1)_tb.sv
dm_front_dpi = $(DM_FRONT_ROOT)/dv/unit/dm/fk_dm_$(1)_dpi.c
dm_front_objs = $(DM_FRONT_BUILD)/$(1)/dpi.o $(DM_FRONT_BUILD)/wave_dpi.o \
	$(addprefix $(DM_FRONT_BUILD)/model/,$(DM_FRONT_MODEL_$(1)))
dm_front_upstream = $(foreach unit,$(DM_FRONT_UPSTREAM_$(1)),$(call dm_front_rtl,$(unit)) \
	$(call dm_front_check,$(unit)))

.PHONY: test-dm-front lint-dm-front
.PRECIOUS: $(DM_FRONT_BUILD)/model/%.o

test-dm-front: $(DM_FRONT_UNITS:%=dm-front-test-%)

lint-dm-front: $(DM_FRONT_UNITS:%=dm-front-lint-%)

$(DM_FRONT_BUILD)/model/%.o: $(DM_FRONT_ROOT)/model/%.c $(wildcard $(DM_FRONT_ROOT)/model/fk_dm_*.h) \
		$(DM_FRONT_ROOT)/model/fk_mix.h
	@mkdir -p $(@D)
	$(DM_FRONT_CC) $(DM_FRONT_CFLAGS) -c $< -o $@

$(DM_FRONT_BUILD)/wave_dpi.o: $(DM_FRONT_ROOT)/dv/unit/dm/fk_dm_wave_dpi.c $(DM_FRONT_ROOT)/model/fk_dm_wave.h
	@mkdir -p $(@D)
	$(DM_FRONT_CC) $(DM_FRONT_CFLAGS) -c $< -o $@

# build, run and lint of one unit
define dm_front_unit
$(DM_FRONT_BUILD)/$(1)/dpi.o: $(call dm_front_dpi,$(1)) $(wildcard $(DM_FRONT_ROOT)/model/fk_dm_*) \
		$(DM_FRONT_ROOT)/model/fk_mix.h
	@mkdir -p $$(@D)
	$(DM_FRONT_CC) $(DM_FRONT_CFLAGS) -c $$< -o $$@

$(DM_FRONT_BUILD)/$(1)/obj/Vtb: $(DM_FRONT_PKG) $(DM_FRONT_WRAP) $(call dm_front_upstream,$(1)) \
		$(call dm_front_rtl,$(1)) $(call dm_front_check,$(1)) $(call dm_front_tb,$(1)) \
		$(call dm_front_objs,$(1)) $(DM_FRONT_ROOT)/lint/verilator.vlt
	@mkdir -p $$(@D)
	$(DM_FRONT_VERILATOR) --binary --timing --timescale 1ns/1ps --assert -Wall -j $(DM_FRONT_JOBS) \
		--x-assign unique --x-initial unique --top-module fk_dm_$(1)_tb -Mdir $$(@D) -o Vtb \
		-LDFLAGS -lm $(DM_FRONT_ROOT)/lint/verilator.vlt $(DM_FRONT_PKG) $(DM_FRONT_WRAP) \
		$(call dm_front_upstream,$(1)) $(call dm_front_rtl,$(1)) $(call dm_front_check,$(1)) \
		$(call dm_front_tb,$(1)) $(call dm_front_objs,$(1))

.PHONY: dm-front-test-$(1) dm-front-lint-$(1)
dm-front-test-$(1): $(DM_FRONT_BUILD)/$(1)/obj/Vtb
	cd $(DM_FRONT_BUILD)/$(1) && { ./obj/Vtb +seed=$(DM_FRONT_SEED) +verilator+rand+reset+2 \
		+verilator+seed+$(DM_FRONT_SEED) +verilator+quiet > test.log 2>&1; status=$$$$?; cat test.log; exit $$$$status; }

dm-front-lint-$(1):
	@mkdir -p $(DM_FRONT_BUILD)/lint
	cd $(DM_FRONT_BUILD)/lint && $(DM_FRONT_VERILATOR) --lint-only -Wall --assert --top-module fk_dm_$(1) \
		$(DM_FRONT_ROOT)/lint/verilator.vlt $(DM_FRONT_PKG) $(DM_FRONT_WRAP) \
		$(call dm_front_rtl,$(1)) $(call dm_front_check,$(1))
	$(DM_FRONT_SLANG) -f $(DM_FRONT_ROOT)/lint/slang.f --top fk_dm_$(1) $(DM_FRONT_PKG) $(DM_FRONT_WRAP) \
		$(call dm_front_rtl,$(1)) $(call dm_front_check,$(1))
endef

$(foreach unit,$(DM_FRONT_UNITS),$(eval $(call dm_front_unit,$(unit))))
