PNR_DIR        ?= $(BUILD_DIR)/pnr
PNR_CONFIG     ?= $(CURDIR)/syn/pnr/config.mk
PNR_UNITS      ?= $(shell sed -e 's/\#.*//' syn/pnr/units.list)
PNR_JOBS       ?= 2
PNR_CORES      ?= 4
PNR_EXE        ?= /usr/local/bin/laypnr
PNR_FLOW_MAKE  ?= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile
PNR_SYNTH_RUN  ?= tools/synth_run.sh
PNR_REF_CMD    ?= gatesyn ref
PNR_GLS_TOP    ?= ipr_top
PNR_GLS_TEST   ?= top_main_path
PNR_RUN        ?= tools/pnr_run.sh $(PNR_DIR) $(PNR_UNITS)
PNR_BUDGETS    ?= tools/pnr_budgets.sh $(PNR_DIR)/budgets
PNR_GLS_CMD    ?= tools/pnr_gls.sh $(PNR_DIR)/gls $(PNR_GLS_TOP)
PNR_GLS_RUN    ?= 1
PNR_MEM_GB     ?= 9
PNR_GLS_FAULT  ?= 'u_report_writer.u_issue.gen_hdr0_reg[16]$$_DFFE_PP_' D 0
PNR_GLS_FAULT_RUN ?= tools/pnr_gls_fault.sh $(PNR_DIR)/gls_fault $(PNR_GLS_TOP) $(PNR_GLS_FAULT)

export PNR_CONFIG PNR_JOBS PNR_CORES PNR_EXE PNR_FLOW_MAKE PNR_SYNTH_RUN
export PNR_REF_CMD PNR_GLS_CMD PNR_GLS_RUN PNR_GLS_TEST PNR_MEM_GB EQ_CMD

.PHONY: pnr pnr-budgets pnr-gls pnr-gls-fault

# the port budgets must add up between the units before any unit is laid out
pnr: pnr-budgets

pnr-budgets:
	$(PNR_BUDGETS)

pnr-gls:
	$(PNR_GLS_CMD)

pnr-gls-fault:
	$(PNR_GLS_FAULT_RUN)
