# burst demodulator model, included after model.mk
DM_SRC := $(addprefix $(MODEL_DIR)/,fk_dm_model.c fk_dm_wave.c)
DM_OBJ := $(patsubst $(MODEL_DIR)/%.c,$(MODEL_BUILD)/%.o,$(DM_SRC))
DM_LIB := $(MODEL_BUILD)/libfk_dm.a
DM_SO := $(MODEL_BUILD)/libfk_dm.so
DM_TEST := $(MODEL_BUILD)/dm_model_test
DM_FER := $(MODEL_BUILD)/dmfer

# chain error-rate run; EBN0 and FRAMES from the command line take precedence
DMFER_EBN0 ?= 1.4:0.2:2.0
DMFER_FRAMES ?= 200
DMFER_SEED ?= 1
DMFER_CODE ?= codes/r075.json
DMFER_IMAX ?= 8
DMFER_ARGS ?=
dmfer_ebn0 = $(if $(filter command line,$(origin EBN0)),$(EBN0),$(DMFER_EBN0))
dmfer_frames = $(if $(filter command line,$(origin FRAMES)),$(FRAMES),$(DMFER_FRAMES))

.PHONY: dm-model dm-model-test dmfer

dm-model: $(DM_LIB) $(DM_SO)

$(DM_LIB): $(DM_OBJ)
	rm -f $@
	ar rcs $@ $^

$(DM_SO): $(DM_OBJ)
	$(MODEL_CC) -shared $^ -lm -o $@

$(DM_TEST): $(MODEL_DIR)/fk_dm_test.c $(DM_LIB) $(MODEL_LIB) $(MODEL_HDR)
	$(MODEL_CC) $(MODEL_CFLAGS) $< $(DM_LIB) $(MODEL_LIB) -lm -o $@

$(DM_FER): $(MODEL_DIR)/fk_dm_fer.c $(MODEL_FER_OBJ) $(DM_LIB) $(MODEL_LIB) $(MODEL_HDR)
	$(MODEL_CC) $(MODEL_CFLAGS) $< $(MODEL_FER_OBJ) $(DM_LIB) $(MODEL_LIB) -lm -o $@

dm-model-test: $(DM_TEST)
	$(DM_TEST) --code $(DMFER_CODE)

dmfer: $(DM_FER)
	@test -f "$(DMFER_CODE)" || { echo "dmfer: no code table $(DMFER_CODE)"; exit 1; }
	$(DM_FER) --code $(DMFER_CODE) --ebn0 "$(strip $(dmfer_ebn0))" --frames $(dmfer_frames) \
		--imax $(DMFER_IMAX) --seed $(DMFER_SEED) $(DMFER_ARGS)

# every model program that the tests run, built once before test runs share the folder
.PHONY: model-build
model-build: $(MODEL_TEST) $(MODEL_DUMP) $(DM_TEST) $(DM_LIB)
