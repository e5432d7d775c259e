# demodulator unit testbenches against the C model

DM_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
DM_UNIT_ROOT := $(abspath $(DM_UNIT_DIR)/../../..)
DM_UNIT_BUILD ?= $(DM_UNIT_ROOT)/build/dm_unit
DM_UNIT_SEED ?= 11
DM_UNIT_UNITS := corr decide out

DM_UNIT_CC ?= gcc
DM_UNIT_CFLAGS ?= -std=c11 -O2 -fPIC -Wall -Wextra -Werror
DM_UNIT_VERILATOR ?= verilator
DM_UNIT_SLANG ?= slang
DM_UNIT_JOBS ?= 2

DM_UNIT_PKG := $(DM_UNIT_ROOT)/rtl/fk_dm_pkg.sv
DM_UNIT_WRAP := $(DM_UNIT_ROOT)/rtl/wrap/fk_ram_1r1w.sv
DM_UNIT_MODEL := $(addprefix $(DM_UNIT_ROOT)/model/,fk_dm_model.c fk_dm_model.h fk_dm_wave.c \
	fk_dm_wave.h fk_mix.h)

# sources of each unit, its checker and testbench
DM_UNIT_PARTS_decide := fk_dm_cordic.sv fk_dm_divider.sv
dm_unit_rtl = $(DM_UNIT_PKG) $(DM_UNIT_WRAP) $(addprefix $(DM_UNIT_ROOT)/rtl/,$(DM_UNIT_PARTS_$(1)) \
	fk_dm_$(1).sv)
dm_unit_check = $(DM_UNIT_ROOT)/rtl/check/fk_dm_$(1)_check.sv
dm_unit_tb = $(DM_UNIT_ROOT)/dv/unit/dm/fk_dm_$(1)_tb.sv

.PHONY: test-dm-units lint-dm-units
.PRECIOUS: $(DM_UNIT_BUILD)/%/obj/Vfk_dm_tb $(DM_UNIT_BUILD)/%/dpi.o

test-dm-units: $(DM_UNIT_UNITS:%=test-dm-%) test-dm-backend

lint-dm-units: $(DM_UNIT_UNITS:%=lint-dm-%)

# the shim includes the model's source, so the model is not linked again
$(DM_UNIT_BUILD)/%/dpi.o: $(DM_UNIT_ROOT)/dv/unit/dm/fk_dm_%_dpi.c $(DM_UNIT_MODEL)
	@mkdir -p $(@D)
	$(DM_UNIT_CC) $(DM_UNIT_CFLAGS) -I$(DM_UNIT_ROOT)/model -c $< -o $@

define DM_UNIT_BUILD_RULE
$(DM_UNIT_BUILD)/$(1)/obj/Vfk_dm_tb: $(call dm_unit_rtl,$(1)) $(call dm_unit_check,$(1)) \
		$(call dm_unit_tb,$(1)) $(DM_UNIT_BUILD)/$(1)/dpi.o $(DM_UNIT_ROOT)/lint/verilator.vlt
	@mkdir -p $$(@D)
	$(DM_UNIT_VERILATOR) --binary --timing --timescale 1ns/1ps --assert -Wall \
		-j $(DM_UNIT_JOBS) --x-assign unique --x-initial unique --top-module fk_dm_$(1)_tb \
		-Mdir $$(@D) -o Vfk_dm_tb -LDFLAGS -lm $(DM_UNIT_ROOT)/lint/verilator.vlt \
		$(call dm_unit_rtl,$(1)) $(call dm_unit_check,$(1)) $(call dm_unit_tb,$(1)) \
		$(DM_UNIT_BUILD)/$(1)/dpi.o
endef

$(foreach unit,$(DM_UNIT_UNITS),$(eval $(call DM_UNIT_BUILD_RULE,$(unit))))

# the three units in a chain on the model's chips, with the decision unit's shim
DM_UNIT_CHAIN_RTL := $(DM_UNIT_PKG) $(DM_UNIT_WRAP) $(addprefix $(DM_UNIT_ROOT)/rtl/, \
	$(DM_UNIT_PARTS_decide) $(DM_UNIT_UNITS:%=fk_dm_%.sv))
DM_UNIT_CHAIN_CHECK := $(foreach unit,$(DM_UNIT_UNITS),$(call dm_unit_check,$(unit)))

$(DM_UNIT_BUILD)/backend/dpi.o: $(DM_UNIT_BUILD)/decide/dpi.o
	@mkdir -p $(@D)
	cp $< $@

$(DM_UNIT_BUILD)/backend/obj/Vfk_dm_tb: $(DM_UNIT_CHAIN_RTL) $(DM_UNIT_CHAIN_CHECK) \
		$(call dm_unit_tb,backend) $(DM_UNIT_BUILD)/backend/dpi.o $(DM_UNIT_ROOT)/lint/verilator.vlt
	@mkdir -p $(@D)
	$(DM_UNIT_VERILATOR) --binary --timing --timescale 1ns/1ps --assert -Wall \
		-j $(DM_UNIT_JOBS) --x-assign unique --x-initial unique --top-module fk_dm_backend_tb \
		-Mdir $(@D) -o Vfk_dm_tb -LDFLAGS -lm $(DM_UNIT_ROOT)/lint/verilator.vlt \
		$(DM_UNIT_CHAIN_RTL) $(DM_UNIT_CHAIN_CHECK) $(call dm_unit_tb,backend) \
		$(DM_UNIT_BUILD)/backend/dpi.o

test-dm-%: $(DM_UNIT_BUILD)/%/obj/Vfk_dm_tb
	cd $(DM_UNIT_BUILD)/$* && { ./obj/Vfk_dm_tb +seed=$(DM_UNIT_SEED) \
		+verilator+rand+reset+2 +verilator+seed+$(DM_UNIT_SEED) > test.log 2>&1; \
		status=$$?; cat test.log; \
		grep -q '^0 failed\|, 0 failed$$' test.log || status=1; exit $$status; }

lint-dm-%:
	@mkdir -p $(DM_UNIT_BUILD)/lint
	cd $(DM_UNIT_BUILD)/lint && $(DM_UNIT_VERILATOR) --lint-only -Wall --assert \
		--top-module fk_dm_$* $(DM_UNIT_ROOT)/lint/verilator.vlt $(call dm_unit_rtl,$*) \
		$(call dm_unit_check,$*)
	$(DM_UNIT_SLANG) --top fk_dm_$* -f $(DM_UNIT_ROOT)/lint/slang.f $(call dm_unit_rtl,$*) \
		$(call dm_unit_check,$*)
