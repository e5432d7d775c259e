MODEL_DIR := model
MODEL_BUILD := build/model
MODEL_CC ?= gcc
MODEL_CFLAGS ?= -std=c11 -O2 -fPIC -Wall -Wextra -Werror
MODEL_PYTHON = $(PYTHON)

MODEL_LIB_SRC := $(addprefix $(MODEL_DIR)/,fk_core.c fk_model.c fk_float.c fk_chan.c)
MODEL_LIB_OBJ := $(patsubst $(MODEL_DIR)/%.c,$(MODEL_BUILD)/%.o,$(MODEL_LIB_SRC))
MODEL_HDR := $(wildcard $(MODEL_DIR)/*.h)
MODEL_LIB := $(MODEL_BUILD)/libfk_model.a
MODEL_SO := $(MODEL_BUILD)/libfk_model.so
MODEL_FER := $(MODEL_BUILD)/fer
# points and code loading of the two error-rate programs
MODEL_FER_OBJ := $(MODEL_BUILD)/fk_fer.o
MODEL_TEST := $(MODEL_BUILD)/model_test
MODEL_DUMP := $(MODEL_BUILD)/model_dump

# error-rate run
VARIANT ?= gf32
EBN0 ?= 3.0:0.25:4.5
FRAMES ?= 1000
FER_IMAX ?= 8
FER_TAU ?= 0
FER_SEED ?= 1
FER_THREADS ?= 0
FER_FIXED_CN ?= short
FER_FLOAT_CN ?= exact
FER_FLOAT_TAU ?= 0
FER_RECOVER ?= table
FER_FLOAT ?= 1
FER_RUNAWAY ?= 0
FER_CODE_gf32 := codes/r087.json
FER_CODE_gf64 := codes/r075.json
FER_CODE ?= $(FER_CODE_$(VARIANT))

# committed code tables
MKCODE := $(MODEL_PYTHON) $(MODEL_DIR)/mkcode.py
CODE_TABLES := codes/r087.json codes/r090.json codes/r075.json codes/r087q64.json \
	codes/small32.json codes/small64.json dv/tests/cases/hazard32.json

.PHONY: model fer codes model-test

model: $(MODEL_LIB) $(MODEL_SO)

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.c $(MODEL_HDR)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_LIB_OBJ)
	rm -f $@
	ar rcs $@ $^

$(MODEL_SO): $(MODEL_LIB_OBJ)
	$(MODEL_CC) -shared $^ -lm -o $@

$(MODEL_FER): $(MODEL_DIR)/fer.c $(MODEL_FER_OBJ) $(MODEL_LIB) $(MODEL_HDR)
	$(MODEL_CC) $(MODEL_CFLAGS) $< $(MODEL_FER_OBJ) $(MODEL_LIB) -lm -lpthread -o $@

$(MODEL_TEST): $(MODEL_DIR)/model_test.c $(MODEL_LIB) $(MODEL_HDR)
	$(MODEL_CC) $(MODEL_CFLAGS) $< $(MODEL_LIB) -lm -o $@

fer: $(MODEL_FER)
	@test -f "$(FER_CODE)" || { echo "fer: no code table for VARIANT=$(VARIANT)"; exit 1; }
	$(MODEL_FER) --code $(FER_CODE) --ebn0 "$(strip $(EBN0))" --frames $(FRAMES) \
		--imax $(FER_IMAX) --tau $(FER_TAU) --seed $(FER_SEED) --threads $(FER_THREADS) \
		--fixed-cn $(FER_FIXED_CN) --float-cn $(FER_FLOAT_CN) --float-tau $(FER_FLOAT_TAU) \
		--recover $(FER_RECOVER) --float $(FER_FLOAT) --runaway $(FER_RUNAWAY)

$(MODEL_DUMP): $(MODEL_DIR)/model_dump.c $(MODEL_LIB) $(MODEL_HDR)
	$(MODEL_CC) $(MODEL_CFLAGS) $< $(MODEL_LIB) -lm -o $@

model-test: $(MODEL_TEST) $(MODEL_DUMP)
	$(MODEL_PYTHON) $(MODEL_DIR)/run_tests.py --bin $(MODEL_TEST) --dump $(MODEL_DUMP) \
		--work $(MODEL_BUILD)

codes: $(CODE_TABLES)

codes/r087.json: $(MODEL_DIR)/mkcode.py
	$(MKCODE) --q 32 --cols 30 --rows 4 --seed 1 --recover-offset 2 -o $@

codes/r090.json: $(MODEL_DIR)/mkcode.py
	$(MKCODE) --q 32 --cols 30 --rows 3 --seed 2 --recover-offset 3 -o $@

codes/small32.json: $(MODEL_DIR)/mkcode.py
	$(MKCODE) --q 32 --cols 4 --rows 3 --seed 3 -o $@

codes/r075.json: $(MODEL_DIR)/mkcode.py
	$(MKCODE) --q 64 --cols 16 --rows 4 --seed 4 --recover-offset 1 -o $@

codes/r087q64.json: $(MODEL_DIR)/mkcode.py
	$(MKCODE) --q 64 --cols 16 --rows 2 --seed 5 -o $@

codes/small64.json: $(MODEL_DIR)/mkcode.py
	$(MKCODE) --q 64 --cols 4 --rows 2 --seed 6 --recover-offset 3 -o $@

dv/tests/cases/hazard32.json: dv/tests/cases/hazard32.shift $(MODEL_DIR)/mkcode.py
	$(MKCODE) --q 32 --shift-file $< --mult-offsets 0,7,14,21 -o $@
