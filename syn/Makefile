# Synthesis and layout on ASAP7 through the stock OpenROAD-flow-scripts ($(FLOW_HOME)).
#   make synth DESIGN=<module> CONFIG=<0|1>   synthesis and pre-placement timing
#   make pnr   DESIGN=<module> CONFIG=1       the whole flow to a routed design (one unit)
# A unit synthesized alone uses unit.sdc (one clock); the top and the register block, which
# has the register clock too, use constraint.sdc.
FLOW_HOME ?= /opt/orfs/flow
DESIGN    ?= amp_cde_top
CONFIG    ?= 1
ROOT      := $(abspath ..)
BUILD     ?= $(ROOT)/build/synth
WORK      := $(BUILD)/$(DESIGN)_c$(CONFIG)
NPROC     := $(shell nproc)
SDC       := $(if $(filter amp_cde_top amp_regs_flat,$(DESIGN)),constraint.sdc,unit.sdc)
FILES     := $(shell sed -e 's|^|$(ROOT)/|' $(ROOT)/rtl/amp_cde.f | grep -v '^$(ROOT)/-f')
# ASAP7 RAM macros given to the flow: by default every macro that the RAM wrappers can
# instantiate, read from their instances; an unused macro costs nothing.
MACROS    ?= $(sort $(shell grep -ohE '(fakeram7|fakeregfile)_[0-9]+x[0-9]+ u_macro' \
               $(ROOT)/rtl/common/amp_ram_1p.sv $(ROOT)/rtl/common/amp_ram_2p.sv | \
               sed 's/ u_macro//'))
FLOW      := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath config.mk) \
             DESIGN_NAME=$(DESIGN) AMP_CONFIG=$(CONFIG) AMP_SDC=$(SDC) \
             AMP_SYN_DIR=$(abspath .) AMP_FILES="$(FILES)" AMP_MACROS="$(MACROS)" \
             NUM_CORES=$(NPROC) WORK_HOME=$(WORK) TMPDIR=/tmp

.PHONY: synth pnr

synth:
	@test -n "$(MACROS)" || { echo "synth: no RAM macros found in the RAM wrappers"; exit 1; }
	mkdir -p $(WORK)
	$(FLOW) synth
	$(FLOW) run RUN_SCRIPT=$(abspath sta.tcl) RUN_LOG_NAME_STEM=sta_synth | tee $(WORK)/sta_synth.txt
	@grep -E "^worst slack|^tns" $(WORK)/sta_synth.txt

# A run from scratch: the unit's earlier logs, reports, results and objects are removed first,
# and pnr_check.py reads only metric files written after the start stamp.
pnr:
	rm -rf $(WORK)/logs $(WORK)/reports $(WORK)/results $(WORK)/objects
	mkdir -p $(WORK)
	touch $(WORK)/pnr_start
	$(FLOW) finish
