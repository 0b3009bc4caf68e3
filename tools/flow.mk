# Tool bindings for the Makefile. Every command line of the simulator,
# synthesis and equivalence tools is kept here.

SIM              ?= poppy sim
SIM_SEED_OPT     ?= --seed
SIM_RANDINIT_OPT ?= --two-state=random:@SEED@ --two-state-module @DUT@
ELAB_CMD         ?= gatesyn lint --rules chip --no-latches
SYNTH_CMD        ?= gatesyn
EQ_CMD           ?= eqcheck

export SIM SIM_SEED_OPT SIM_RANDINIT_OPT

# synthesis at the slow corner, RVT cells, macros last
SYNTH_PLATFORM   ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS       ?= $(addprefix $(SYNTH_PLATFORM)/, \
                      asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                      asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                      asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                      asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                      asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS ?= $(addprefix $(SYNTH_PLATFORM)/, \
                      fakeram7_256x32.lib \
                      fakeram7_2048x39.lib \
                      fakeram_256x128.lib \
                      fakeram_512x8.lib \
                      fakeregfile_64x64.lib \
                      fakeregfile_128x64.lib)
SYNTH_DONT_USE   ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_DEFINES    ?= IPR_MACROS
SYNTH_BLACKBOX   ?=
SYNTH_THREADS    ?= 2
SYNTH_EFFORT     ?= medium
SYNTH_FILELIST   ?= $(RTL_F)
SYNTH_SDC        ?= syn/ipr_top.sdc
SYNTH_UNITS      ?= $(shell sed -e 's/\#.*//' syn/units.list)
SYNTH_TOP_RUN    ?= tools/synth_run.sh $(BUILD_DIR)/synth $(TOP)
SYNTH_UNITS_RUN  ?= tools/synth_run.sh $(BUILD_DIR)/synth/units $(SYNTH_UNITS)

export SYNTH_CMD SYNTH_LIBS SYNTH_MACRO_LIBS SYNTH_DONT_USE SYNTH_DEFINES SYNTH_BLACKBOX
export SYNTH_THREADS SYNTH_EFFORT SYNTH_FILELIST SYNTH_SDC
