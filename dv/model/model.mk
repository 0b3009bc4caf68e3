MODEL_DIR   := dv/model
MODEL_BUILD := $(BUILD_DIR)/model
MODEL_SRC   := $(wildcard $(MODEL_DIR)/ipr_*.c)
MODEL_HDR   := $(wildcard $(MODEL_DIR)/*.h)
MODEL_CC    ?= cc
MODEL_CFLAGS ?= -O2 -std=c99 -Wall -Wextra

.PHONY: model-test model-check model-accuracy model-sic-test model-cancel

$(MODEL_BUILD)/test_model: $(MODEL_DIR)/test_model.c $(MODEL_SRC) $(MODEL_HDR)
	mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_DIR)/test_model.c $(MODEL_SRC) -lm

$(MODEL_BUILD)/accuracy: $(MODEL_DIR)/accuracy.c $(MODEL_SRC) $(MODEL_HDR)
	mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_DIR)/accuracy.c $(MODEL_SRC) -lm

$(MODEL_BUILD)/test_cancel: $(MODEL_DIR)/test_cancel.c $(MODEL_SRC) $(MODEL_HDR)
	mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_DIR)/test_cancel.c $(MODEL_SRC) -lm

$(MODEL_BUILD)/cancel: $(MODEL_DIR)/cancel.c $(MODEL_SRC) $(MODEL_HDR)
	mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_DIR)/cancel.c $(MODEL_SRC) -lm

model-test: $(MODEL_BUILD)/test_model
	$(MODEL_BUILD)/test_model

model-check:
	BUILD_DIR=$(BUILD_DIR) python3 $(MODEL_DIR)/check_model.py

model-accuracy: $(MODEL_BUILD)/accuracy
	$(MODEL_BUILD)/accuracy

model-sic-test: $(MODEL_BUILD)/test_cancel
	$(MODEL_BUILD)/test_cancel

model-cancel: $(MODEL_BUILD)/cancel
	$(MODEL_BUILD)/cancel
