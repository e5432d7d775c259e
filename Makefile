VARIANT ?= gf32
SEED ?= 11
BUILD ?= build

SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DELETE_ON_ERROR:

TOP := fk_nbldpc
VARIANTS := gf32 gf64
RTL_SOURCES := $(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv)

# Python packages live in a virtual environment under build/, made on first use
PYTHON_BASE ?= python3
PYTHON_ENV ?= $(CURDIR)/build/venv
PYTHON_REQUIREMENTS ?= requirements.txt
PYTHON := $(PYTHON_ENV)/bin/python
PYTHON_READY := $(PYTHON_ENV)/requirements.txt

include tools/tools.mk
include formal/formal.mk
include dv/dv.mk
include model/model.mk
include model/dm.mk
include dv/unit/cn/cn.mk
include dv/mutants/mutants.mk
include dv/unit/dm/dm_unit.mk
include dv/tb/demod.mk
include dv/tb/chain.mk

.PHONY: python-env

python-env: $(PYTHON_READY)

# The copy of the requirements is written last, so a failed install is tried again.
$(PYTHON_READY): $(PYTHON_REQUIREMENTS)
	test -x $(PYTHON) || $(PYTHON_BASE) -m venv $(PYTHON_ENV)
	$(PYTHON) -m pip install --quiet --disable-pip-version-check -r $<
	cp $< $@

model-test codes $(CODE_TABLES) test-top tb-codes coverage mutants mutants-ci: | $(PYTHON_READY)

.PHONY: lint elab test test-demod

# demodulator: its model's self-test, the unit testbenches and the top-level smoke run
test-demod: dm-model-test test-dm-front test-dm-units test-dm-ctrl test-demod-top

# the demodulator driving the gf64 decoder, against the two models in a chain
.PHONY: test-chain
test-chain: chain-tests

# each build alone and with the bound checkers
LINT_RUNS := $(VARIANTS) $(VARIANTS:%=%-check)
lint_lists = -f rtl/fk_$(subst -check,,$1).f $(if $(findstring -check,$1),-f rtl/fk_check.f)

lint: $(LINT_RUNS:%=$(BUILD)/lint/%.verilator.log) \
      $(LINT_RUNS:%=$(BUILD)/lint/%.slang.log) \
      $(VARIANTS:%=$(BUILD)/lint/regs-%.log) lint-dm-front lint-dm-units \
      lint-dm-ctrl lint-demod

$(BUILD)/lint/%.verilator.log: $(RTL_SOURCES) lint/verilator.vlt
	@mkdir -p $(@D)
	verilator --lint-only -Wall --top-module $(TOP) lint/verilator.vlt $(call lint_lists,$*) 2>&1 | tee $@

$(BUILD)/lint/%.slang.log: $(RTL_SOURCES) lint/slang.f
	@mkdir -p $(@D)
	slang --top $(TOP) -f lint/slang.f $(call lint_lists,$*) 2>&1 | tee $@

# register header, every macro expanded once
REGS_USE := \#include "fk_nbldpc_regs.h"\nunsigned regs_use[] = {FK_NBLDPC_ID_RESET, \
  FK_NBLDPC_PARAM_RESET, FK_NBLDPC_TAU_VALUE_MASK, FK_NBLDPC_GEOM_RESET, \
  FK_NBLDPC_CTRL_ADDR(1), FK_NBLDPC_GEOM_ADDR(1), FK_NBLDPC_SHIFT_ADDR(1, 3, 29), \
  FK_NBLDPC_MULT_ADDR(1, FK_NBLDPC_N_MAX - 1), FK_NBLDPC_SHIFT_VALUE_MASK, \
  FK_NBLDPC_MULT_VALUE_MASK, FK_NBLDPC_RECOVER_ADDR(1), FK_NBLDPC_RECOVER_OFFSET_SHIFT, \
  FK_NBLDPC_RECOVER_OFFSET_MASK, FK_NBLDPC_RECOVER_RESET};\n

$(BUILD)/lint/regs-%.log: sw/fk_nbldpc_regs.h
	@mkdir -p $(@D)
	printf '$(REGS_USE)' | $(CC) -std=c99 -Wall -Wextra -Werror -pedantic -Isw \
	  $(if $(filter gf64,$*),-DFK_NBLDPC_GF64) -fsyntax-only -x c - 2>&1 | tee $@

# synthesis lint: latches, loops and drivers
elab: $(VARIANTS:%=$(BUILD)/elab/%/lint.txt) $(BUILD)/elab/demod/lint.txt

$(BUILD)/elab/demod/lint.txt: $(RTL_SOURCES) $(ELAB_LINT)
	$(ELAB_LINT) fk_demod rtl/fk_demod.f $(@D)

$(BUILD)/elab/%/lint.txt: $(RTL_SOURCES) $(ELAB_LINT)
	$(ELAB_LINT) $(TOP) rtl/fk_$*.f $(@D)

# synthesis at 96 MHz on the slow corner, with the RAMs as macros
.PHONY: synth
# a build passes when it meets the clock with the layout margin left over
synth: $(VARIANTS:%=$(BUILD)/synth/%/summary.txt) $(BUILD)/synth/demod/summary.txt
	@status=0; \
	for summary in $^; do \
	  grep -q '^setup: met$$' $$summary || { echo "$$summary: setup missed"; status=1; }; \
	  grep -Eq '^layout margin: .*, met$$' $$summary || \
	    { echo "$$summary: $$(grep -m 1 '^layout margin: ' $$summary || echo 'no layout margin line')"; status=1; }; \
	done; \
	exit $$status

$(BUILD)/synth/demod/summary.txt: $(RTL_SOURCES) syn/fk_nbldpc.sdc syn/fk_nbldpc_synth.sdc tools/synth.sh tools/synth.tcl tools/synth_setup.tcl
	$(SYNTH_RUN) fk_demod rtl/fk_demod.f syn/fk_nbldpc_synth.sdc $(@D)

# The synthesis list is made in the output folder from the simulation list.
$(BUILD)/synth/%/summary.txt: $(RTL_SOURCES) syn/fk_nbldpc.sdc syn/fk_nbldpc_synth.sdc tools/synth.sh tools/synth.tcl tools/synth_setup.tcl
	$(SYNTH_RUN) $(TOP) rtl/fk_$*.f syn/fk_nbldpc_synth.sdc $(@D)

# Layout of reduced builds at 96 MHz, slow and fast corners. A run is named
# variant/top, and a unit of the design can be laid out alone by its module
# name. The router reads syn/config.mk and syn/fk_nbldpc.sdc. The reduced
# gf64 top is too large for the flow, so each of its units is laid out alone,
# the VN lane once for its NB_MAX copies. The demodulator has no reduced build
# and is laid out whole, as the variant demod.
GF64_UNITS := fk_reset_sync fk_seq fk_desc_pipe fk_ingest fk_cn_store fk_vn_lane fk_cn_unit \
  fk_llr_update fk_term_out
PNR_RUNS ?= gf32/fk_nbldpc $(GF64_UNITS:%=gf64/%) demod/fk_demod
PNR_INPUTS := syn/config.mk syn/fk_nbldpc.sdc $(wildcard syn/*.tcl) tools/pnr.sh tools/pnr_check.sh \
  tools/pnr_wiring.tcl
pnr_variant = $(patsubst %/,%,$(dir $1))

# gate-level test of the full netlist of each variant
GLS_VARIANTS ?= gf32 gf64

# Each layout is followed by the equivalence check of its routed netlist, and
# the whole by the gate-level tests.
.PHONY: pnr
pnr: $(PNR_RUNS:%=$(BUILD)/pnr/%/summary.txt) $(PNR_RUNS:%=$(BUILD)/pnr/%/equiv/summary.txt) \
    gls-all
	@for summary in $(PNR_RUNS:%=$(BUILD)/pnr/%/summary.txt); do \
	  grep -q '^verdict: met$$' $$summary || { echo "$$summary: $$(grep '^verdict: ' $$summary)"; exit 1; }; \
	done

# The full gf64 synthesis peaks near 8 GB, so the variants run one after the
# other, even under make -j, and the demodulator after them. A failed run does
# not stop the next.
.PHONY: gls-all
gls-all:
	@status=0; \
	for variant in $(GLS_VARIANTS); do \
	  $(MAKE) --no-print-directory gls VARIANT=$$variant || status=1; \
	done; \
	$(MAKE) --no-print-directory gls-dm || status=1; \
	exit $$status

.PRECIOUS: $(BUILD)/pnr/%/synth/summary.txt $(BUILD)/pnr/demod/%/synth/summary.txt

.SECONDEXPANSION:

# synthesis of the reduced build, with its inner stages kept for the
# equivalence check
$(BUILD)/pnr/%/synth/summary.txt: $$(BUILD)/reduced/$$(call pnr_variant,$$*)/rtl.f \
    $(RTL_SOURCES) syn/fk_nbldpc.sdc syn/fk_nbldpc_synth.sdc tools/synth.sh tools/synth.tcl tools/synth_setup.tcl
	SYNTH_STAGES=$(@D)/stages $(SYNTH_RUN) $(notdir $*) $< syn/fk_nbldpc_synth.sdc $(@D)

# The demodulator is built from its own list, with the units that hold its
# products built in place behind borders that no optimisation crosses. Built
# flat, the products of the gain, the CORDIC magnitude and the noise sum were
# left undecided by the equivalence check of the whole within an hour. Each
# unit synthesized alone proved in under two minutes, and so did the whole
# with both kept in place.
DEMOD_KEEP_MODULES ?= fk_dm_decide fk_dm_out

$(BUILD)/pnr/demod/%/synth/summary.txt: rtl/fk_demod.f $(RTL_SOURCES) syn/fk_nbldpc.sdc \
    syn/fk_nbldpc_synth.sdc tools/synth.sh tools/synth.tcl tools/synth_setup.tcl
	SYNTH_STAGES=$(@D)/stages SYNTH_KEEP_MODULES='$(DEMOD_KEEP_MODULES)' \
	  $(SYNTH_RUN) $* $< syn/fk_nbldpc_synth.sdc $(@D)

$(BUILD)/pnr/%/summary.txt: $(BUILD)/pnr/%/synth/summary.txt $(PNR_INPUTS)
	$(PNR_RUN) $(notdir $*) $(<D)/$(notdir $*).v syn/config.mk $(@D)

# the routed netlist against the RTL of the synthesis list
$(BUILD)/pnr/%/equiv/summary.txt: $(BUILD)/pnr/%/summary.txt tools/equiv.sh
	$(EQUIV_RUN) $(notdir $*) $(BUILD)/pnr/$*/synth/rtl_syn.f \
	  $(BUILD)/pnr/$*/results/ihp-sg13g2/$(notdir $*)/base/6_final.v $(BUILD)/pnr/$*/synth/stages $(@D) clk

# The demodulator's routed netlist is proved in two steps: the synthesized
# netlist against the RTL, with the inner stages as hints, and the routed
# netlist against the synthesized one, gate by gate. In one step through the
# stages the check of the whole ran past 40 minutes without an answer.
$(BUILD)/pnr/demod/%/equiv/summary.txt: $(BUILD)/pnr/demod/%/summary.txt tools/equiv.sh
	$(EQUIV_RUN) $* $(BUILD)/pnr/demod/$*/synth/fk_demod_syn.f $(BUILD)/pnr/demod/$*/synth/$*.v \
	  $(BUILD)/pnr/demod/$*/synth/stages $(@D)/synth clk
	EQUIV_GOLDEN_NETLIST=$(BUILD)/pnr/demod/$*/synth/$*.v $(EQUIV_RUN) $* \
	  $(BUILD)/pnr/demod/$*/synth/fk_demod_syn.f \
	  $(BUILD)/pnr/demod/$*/results/ihp-sg13g2/$*/base/6_final.v \
	  $(BUILD)/pnr/demod/$*/synth/stages $(@D) clk

# Reduced builds for layout and gate-level simulation: the variant's package
# with NB_MAX set to REDUCED_NB_MAX, and the variant's list pointing to it.
# Every other size stays as built, so the reduced build runs the same codes
# of up to REDUCED_NB_MAX column blocks.
REDUCED_NB_MAX ?= 4

.PRECIOUS: $(BUILD)/reduced/%/fk_cfg_pkg.sv

$(BUILD)/reduced/%/fk_cfg_pkg.sv: rtl/cfg/fk_cfg_%_pkg.sv
	@mkdir -p $(@D)
	grep -Eq '^ +localparam int unsigned NB_MAX = [0-9]+;$$' $<
	sed -E 's/^( +localparam int unsigned NB_MAX = )[0-9]+;$$/\1$(REDUCED_NB_MAX);/' $< >$@

$(BUILD)/reduced/%/rtl.f: rtl/fk_%.f $(BUILD)/reduced/%/fk_cfg_pkg.sv
	grep -qx 'rtl/cfg/fk_cfg_$*_pkg.sv' $<
	sed 's#^rtl/cfg/fk_cfg_$*_pkg.sv$$#$(BUILD)/reduced/$*/fk_cfg_pkg.sv#' $< >$@

test: test-cn test-top test-seeds model-test
