include tools/flow.mk
include tools/pnr.mk

TOP        := ipr_top
RTL_F      := rtl/ipr.f
BUILD_DIR  ?= $(CURDIR)/build
VERILATOR  ?= verilator
SLANG      ?= slang
export BUILD_DIR

include dv/model/model.mk

.PHONY: all lint lint-verilator lint-slang test unit elab synth synth-units mutants formal pnr clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -Irtl -f $(RTL_F) rtl/lint_waivers.vlt --top-module $(TOP)

lint-slang:
	$(SLANG) -q -Irtl -f $(RTL_F) --top $(TOP)

test: | $(BUILD_DIR)
	l=$(BUILD_DIR)/tests.$$$$.list; cat dv/lists/*.list > $$l; scripts/run_tests.sh $$l; rc=$$?; rm -f $$l; exit $$rc

unit: | $(BUILD_DIR)
	l=$(BUILD_DIR)/tests.$$$$.list; cat dv/lists/*.list > $$l; scripts/run_tests.sh $$l $(T); rc=$$?; rm -f $$l; exit $$rc

elab:
	mkdir -p $(BUILD_DIR)/elab
	$(ELAB_CMD) --top $(TOP) -f $(RTL_F) > $(BUILD_DIR)/elab/elab.log 2>&1; rc=$$?; cat $(BUILD_DIR)/elab/elab.log; exit $$rc

synth:
	$(SYNTH_TOP_RUN)

synth-units:
	$(SYNTH_UNITS_RUN)

pnr:
	$(PNR_RUN)

mutants:
	scripts/run_mutants.sh

formal: | $(BUILD_DIR)
	scripts/run_formal.sh

.PHONY: coverage
coverage: | $(BUILD_DIR)
	scripts/run_coverage.sh

clean:
	rm -rf $(BUILD_DIR)

$(BUILD_DIR):
	mkdir -p $(BUILD_DIR)
