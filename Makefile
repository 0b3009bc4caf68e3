include tools/flow.mk

TOP        := ipr_top
RTL_F      := rtl/ipr.f
BUILD_DIR  ?= $(CURDIR)/build
VERILATOR  ?= verilator
SLANG      ?= slang
export BUILD_DIR

.PHONY: all lint lint-verilator lint-slang test unit elab mutants clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -Irtl -f $(RTL_F) rtl/lint_waivers.vlt --top-module $(TOP)

lint-slang:
	$(SLANG) -q -Irtl -f $(RTL_F) --top $(TOP)

test: | $(BUILD_DIR)
	cat dv/lists/*.list > $(BUILD_DIR)/tests.list 2>/dev/null; scripts/run_tests.sh $(BUILD_DIR)/tests.list

unit: | $(BUILD_DIR)
	cat dv/lists/*.list > $(BUILD_DIR)/tests.list 2>/dev/null; scripts/run_tests.sh $(BUILD_DIR)/tests.list $(T)

elab:
	mkdir -p $(BUILD_DIR)/elab
	$(ELAB_CMD) --top $(TOP) -f $(RTL_F) > $(BUILD_DIR)/elab/elab.log 2>&1; rc=$$?; cat $(BUILD_DIR)/elab/elab.log; exit $$rc

mutants:
	scripts/run_mutants.sh

clean:
	rm -rf $(BUILD_DIR)

$(BUILD_DIR):
	mkdir -p $(BUILD_DIR)
