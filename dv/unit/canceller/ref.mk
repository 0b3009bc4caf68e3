BUILD_DIR ?= build
MODEL_DIR := dv/model
REF_CHECK := $(BUILD_DIR)/canceller/canc_ref_check

.PHONY: check

check: $(REF_CHECK)
	$(REF_CHECK)

$(REF_CHECK): dv/unit/canceller/canc_ref_check.c $(wildcard $(MODEL_DIR)/ipr_*.c) $(wildcard $(MODEL_DIR)/*.h)
	mkdir -p $(dir $@)
	cc -O2 -std=c99 -Wall -Wextra -I$(MODEL_DIR) -o $@ $< $(wildcard $(MODEL_DIR)/ipr_*.c) -lm
