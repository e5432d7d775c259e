# demodulator into the gf64 decoder, against the demodulator and decoder models

CHAIN_DIR := $(BUILD)/chain
CHAIN_OBJ := $(CHAIN_DIR)/obj
CHAIN_BIN := $(CHAIN_OBJ)/Vfk_chain_tb
CHAIN_LOGS := $(CHAIN_DIR)/logs
CHAIN_LIST := dv/tests/cases/tests_chain.txt
CHAIN_SEED ?= 11
CHAIN_JOBS ?= 2

# both blocks with their bound checkers; the lists share the reset synchronizer, the
# RAM wrapper and the event counter, which are read once
CHAIN_RTL_LISTS := rtl/fk_gf64.f rtl/fk_check.f rtl/fk_demod.f rtl/fk_demod_check.f
CHAIN_RTL := $(shell cat $(CHAIN_RTL_LISTS) 2>/dev/null | awk '!seen[$$0]++')
CHAIN_VLT := lint/verilator.vlt dv/tb/fk_tb.vlt
CHAIN_SV := dv/tb/fk_tb_pkg.sv dv/tb/fk_chain_tb.sv
CHAIN_MODEL_SRC := model/fk_core.c model/fk_model.c model/fk_chan.c model/fk_dm_model.c \
  model/fk_dm_wave.c dv/tb/fk_chain_dpi.c
CHAIN_MODEL_LIB := $(CHAIN_DIR)/libchain.a
CHAIN_INCLUDE := $(CHAIN_DIR)/include

# run arguments for a log folder
chain_run_args = +verilator+seed+$(CHAIN_SEED) +verilator+rand+reset+2 +SEED=$(CHAIN_SEED) +OUTDIR=$1
CHAIN_RUN_ARGS = $(call chain_run_args,$(CHAIN_LOGS))

CHAIN_VERILATOR_FLAGS := --binary --timing --timescale 1ps/1ps --assert -Wall -Wno-fatal \
  --top-module fk_chain_tb --x-assign unique --x-initial unique \
  --output-split 20000 --output-split-cfuncs 2000 -j $(CHAIN_JOBS) -Idv/tb \
  -CFLAGS "-I$(abspath model) -I$(abspath $(CHAIN_INCLUDE))" \
  -LDFLAGS "$(abspath $(CHAIN_MODEL_LIB)) -lm" \
  --MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2"

.PHONY: chain-build chain-tests dmrtlfer

chain-build: $(CHAIN_BIN)

$(CHAIN_MODEL_LIB): $(CHAIN_MODEL_SRC) $(wildcard model/*.h)
	@mkdir -p $(CHAIN_DIR)/model
	for f in $(CHAIN_MODEL_SRC); do \
	  gcc -std=c11 -O2 -Wall -Wextra -Werror -Imodel -c $$f -o $(CHAIN_DIR)/model/$$(basename $$f .c).o \
	    || exit 1; \
	done
	rm -f $@
	ar rcs $@ $(addprefix $(CHAIN_DIR)/model/,$(notdir $(CHAIN_MODEL_SRC:.c=.o)))

# The decoder testbench's DPI source includes the header that the simulator writes for
# its own top, so that name is made to point at this top's header.
$(CHAIN_INCLUDE)/Vfk_tb__Dpi.h:
	@mkdir -p $(@D)
	printf '#include "Vfk_chain_tb__Dpi.h"\n' >$@

# The build takes several minutes and a few GB, so the binary is kept and only rebuilt
# when a source changes.
$(CHAIN_BIN): $(CHAIN_VLT) $(CHAIN_SV) $(CHAIN_RTL_LISTS) $(CHAIN_RTL) dv/tb/fk_tb_dpi.cpp \
    $(CHAIN_MODEL_LIB) $(CHAIN_INCLUDE)/Vfk_tb__Dpi.h
	@mkdir -p $(CHAIN_OBJ)
	verilator $(CHAIN_VERILATOR_FLAGS) -Mdir $(CHAIN_OBJ) $(CHAIN_VLT) $(CHAIN_RTL) $(CHAIN_SV) \
	  dv/tb/fk_tb_dpi.cpp 2>&1 | tee $(CHAIN_DIR)/build.log

# A list line marked known is run and reported, and its failure does not fail the target.
# Every test writes the decisions of its frames, one file a code slot, and the converged
# ones must satisfy H (checked with galois).
chain-tests: $(CHAIN_BIN) | $(PYTHON_READY)
	rm -rf $(CHAIN_LOGS)
	@mkdir -p $(CHAIN_LOGS)
	status=0; \
	bash dv/tb/run_tests.sh $(CHAIN_BIN) $(CHAIN_LIST) $(CHAIN_LOGS) "$(CHAIN_RUN_ARGS)" \
	  $(CHAIN_JOBS) $(TESTS) || status=1; \
	known=" $$(sed -n 's/^\([a-z0-9_]*\) .*known:.*/\1/p' $(CHAIN_LIST) | tr '\n' ' ')"; \
	for log in $(CHAIN_LOGS)/*.log; do \
	  test=$$(sed -n 's/^RESULT \([a-z0-9_]*\) seed=.*/\1/p' $$log | head -n 1); \
	  files=$$(grep -c '^DECISIONS ' $$log); \
	  if [ -z "$$test" ]; then \
	    echo "syndrome: $$log names no test"; status=1; continue; \
	  fi; \
	  if [ "$$files" = 0 ]; then \
	    echo "syndrome: $$test wrote no decision file"; \
	    case "$$known" in *" $$test "*) ;; *) status=1 ;; esac; \
	    continue; \
	  fi; \
	  while read -r tag file code; do \
	    echo "syndrome $$test $$(basename $$file): $$($(PYTHON) model/syndrome.py $$code $$file | tail -n 1)"; \
	    if ! $(PYTHON) model/syndrome.py $$code $$file >/dev/null; then \
	      case "$$known" in *" $$test "*) echo "  known issue, not counted" ;; *) status=1 ;; esac; \
	    fi; \
	  done < <(grep '^DECISIONS ' $$log); \
	done; \
	exit $$status

# Error rate of the chain on noisy bursts of the full code, one run per Eb/N0 and up to
# CHAIN_JOBS at once. Defaults: 1.4, 1.6 and 1.8 dB, around the chain model's FER 1e-2
# point, and 6 bursts a point. EBN0 takes a list separated by commas or spaces.
comma := ,
dmrtlfer: CHAIN_FER_EBN0 = $(if $(call given,EBN0),$(subst $(comma), ,$(EBN0)),1.4 1.6 1.8)
dmrtlfer: CHAIN_FER_FRAMES = $(if $(call given,FRAMES),$(FRAMES),6)
dmrtlfer: $(CHAIN_BIN)
	@mkdir -p $(CHAIN_DIR)/fer
	bash dv/tb/run_tests.sh $(CHAIN_BIN) - $(CHAIN_DIR)/fer \
	  "$(call chain_run_args,$(CHAIN_DIR)/fer) +FRAMES=$(CHAIN_FER_FRAMES)" \
	  $(CHAIN_JOBS) $(foreach e,$(CHAIN_FER_EBN0),fer:+EBN0=$(e))
