# demodulator control unit testbench

DM_CTRL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
DM_CTRL_ROOT := $(abspath $(DM_CTRL_DIR)/../../..)
DM_CTRL_BUILD ?= $(DM_CTRL_ROOT)/build/dm_ctrl
DM_CTRL_SEED ?= 5

DM_CTRL_VERILATOR ?= verilator
DM_CTRL_SLANG ?= slang
DM_CTRL_JOBS ?= 2

DM_CTRL_RTL := $(addprefix $(DM_CTRL_ROOT)/rtl/,fk_dm_pkg.sv fk_event_counter.sv fk_dm_regs.sv fk_dm_ctrl.sv)
DM_CTRL_CHECK := $(DM_CTRL_ROOT)/rtl/check/fk_dm_ctrl_check.sv
DM_CTRL_TB := $(DM_CTRL_ROOT)/dv/unit/dm/fk_dm_ctrl_tb.sv
DM_CTRL_VLT := $(DM_CTRL_ROOT)/lint/verilator.vlt

.PHONY: test-dm-ctrl lint-dm-ctrl

$(DM_CTRL_BUILD)/obj/Vfk_dm_ctrl_tb: $(DM_CTRL_RTL) $(DM_CTRL_CHECK) $(DM_CTRL_TB) $(DM_CTRL_VLT)
	@mkdir -p $(@D)
	$(DM_CTRL_VERILATOR) --binary --timing --timescale 1ns/1ps --assert -Wall -Wno-fatal \
		-j $(DM_CTRL_JOBS) --x-assign unique --x-initial unique --top-module fk_dm_ctrl_tb \
		-Mdir $(@D) -o Vfk_dm_ctrl_tb $(DM_CTRL_VLT) $(DM_CTRL_RTL) $(DM_CTRL_CHECK) $(DM_CTRL_TB)

test-dm-ctrl: lint-dm-ctrl $(DM_CTRL_BUILD)/obj/Vfk_dm_ctrl_tb
	$(DM_CTRL_BUILD)/obj/Vfk_dm_ctrl_tb +verilator+seed+$(DM_CTRL_SEED) +verilator+rand+reset+2 \
		| tee $(DM_CTRL_BUILD)/test.log
	grep -q "fk_dm_ctrl_tb: PASSED" $(DM_CTRL_BUILD)/test.log

lint-dm-ctrl:
	$(DM_CTRL_VERILATOR) --lint-only -Wall --top-module fk_dm_ctrl $(DM_CTRL_VLT) $(DM_CTRL_RTL) \
		$(DM_CTRL_CHECK)
	$(DM_CTRL_SLANG) --quiet --top fk_dm_ctrl $(DM_CTRL_RTL) $(DM_CTRL_CHECK)
