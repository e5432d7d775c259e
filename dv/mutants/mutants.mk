# mutant runs, every row planted in one copy of the repository

MUT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MUT_BUILD ?= $(abspath $(or $(BUILD),build))/mut
MUT_JOBS ?= 6

.PHONY: mutants mutants-ci

mutants:
	PYTHON_ENV=$(PYTHON_ENV) MUT_BUILD=$(MUT_BUILD) MUT_JOBS=$(MUT_JOBS) TB_JOBS=$(TB_JOBS) bash $(MUT_DIR)/run.sh

# the check-node unit's rows alone, on its own testbench
mutants-ci:
	PYTHON_ENV=$(PYTHON_ENV) MUT_BUILD=$(MUT_BUILD)-cn MUT_BUILDS="cn-gf32 cn-gf64" MUT_JOBS=$(MUT_JOBS) TB_JOBS=$(TB_JOBS) \
	  bash $(MUT_DIR)/run.sh
