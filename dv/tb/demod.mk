# demodulator top-level smoke run against the C model

DEMOD_TB_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
DEMOD_TB_ROOT := $(abspath $(DEMOD_TB_DIR)/../..)
DEMOD_TB_BUILD ?= $(DEMOD_TB_ROOT)/build/demod_tb
DEMOD_TB_SEED ?= 7

DEMOD_TB_CC ?= gcc
DEMOD_TB_CFLAGS ?= -std=c11 -O2 -fPIC -Wall -Wextra -Werror
DEMOD_TB_VERILATOR ?= verilator
DEMOD_TB_SLANG ?= slang
DEMOD_TB_JOBS ?= 2

DEMOD_TB_FILES := $(shell sed 's#^#$(DEMOD_TB_ROOT)/#' $(DEMOD_TB_ROOT)/rtl/fk_demod.f)
DEMOD_TB_CHECKS := $(shell sed 's#^#$(DEMOD_TB_ROOT)/#' $(DEMOD_TB_ROOT)/rtl/fk_demod_check.f)
DEMOD_TB_MODEL := $(addprefix $(DEMOD_TB_ROOT)/model/,fk_dm_model.c fk_dm_model.h fk_dm_wave.c \
	fk_dm_wave.h)
DEMOD_TB_VLT := $(DEMOD_TB_ROOT)/lint/verilator.vlt

.PHONY: test-demod-top lint-demod

# the shim includes the model's source, so the model is not linked again
$(DEMOD_TB_BUILD)/dpi.o: $(DEMOD_TB_ROOT)/dv/tb/fk_demod_dpi.c $(DEMOD_TB_MODEL)
	@mkdir -p $(@D)
	$(DEMOD_TB_CC) $(DEMOD_TB_CFLAGS) -I$(DEMOD_TB_ROOT)/model -c $< -o $@

$(DEMOD_TB_BUILD)/obj/Vfk_demod_tb: $(DEMOD_TB_FILES) $(DEMOD_TB_CHECKS) \
		$(DEMOD_TB_ROOT)/dv/tb/fk_demod_tb.sv $(DEMOD_TB_BUILD)/dpi.o $(DEMOD_TB_VLT)
	@mkdir -p $(@D)
	$(DEMOD_TB_VERILATOR) --binary --timing --timescale 1ns/1ps --assert -Wall -Wno-fatal \
		-j $(DEMOD_TB_JOBS) --x-assign unique --x-initial unique --top-module fk_demod_tb \
		-Mdir $(@D) -o Vfk_demod_tb -LDFLAGS -lm $(DEMOD_TB_VLT) $(DEMOD_TB_FILES) \
		$(DEMOD_TB_CHECKS) $(DEMOD_TB_ROOT)/dv/tb/fk_demod_tb.sv $(DEMOD_TB_BUILD)/dpi.o

test-demod-top: lint-demod $(DEMOD_TB_BUILD)/obj/Vfk_demod_tb
	$(DEMOD_TB_BUILD)/obj/Vfk_demod_tb +verilator+seed+$(DEMOD_TB_SEED) +verilator+rand+reset+2 \
		| tee $(DEMOD_TB_BUILD)/test.log
	grep -q "fk_demod_tb: PASSED" $(DEMOD_TB_BUILD)/test.log

lint-demod:
	$(DEMOD_TB_VERILATOR) --lint-only -Wall --top-module fk_demod $(DEMOD_TB_VLT) \
		$(DEMOD_TB_FILES) $(DEMOD_TB_CHECKS)
	$(DEMOD_TB_SLANG) --quiet --top fk_demod $(DEMOD_TB_FILES) $(DEMOD_TB_CHECKS)
