# Tool bindings for the Makefile. Every command line of the simulator,
# synthesis and equivalence tools is kept here.

SIM              ?= poppy sim
SIM_SEED_OPT     ?= --seed
SIM_RANDINIT_OPT ?= --two-state=random:@SEED@ --two-state-module @DUT@
ELAB_CMD         ?= gatesyn lint --rules chip --no-latches
SYNTH_CMD        ?= gatesyn
EQ_CMD           ?= eqcheck

export SIM SIM_SEED_OPT SIM_RANDINIT_OPT
