# OpenROAD-flow-scripts design configuration for Amphora-CDE on ASAP7.
# Set by syn/Makefile: DESIGN_NAME (top module), AMP_CONFIG (0 server, 1 bring-up),
# AMP_FILES (the RTL file list, expanded), AMP_MACROS (ASAP7 RAM macros that the RAM wrappers use).
export PLATFORM            = asap7
export DESIGN_NICKNAME     = $(DESIGN_NAME)_c$(AMP_CONFIG)
export VERILOG_FILES       = $(AMP_FILES)
export VERILOG_TOP_PARAMS  = Config $(AMP_CONFIG)
export VERILOG_DEFINES     = -DAMP_ASAP7_MACROS -DAMP_ASAP7_CELLS
export SDC_FILE            = $(AMP_SYN_DIR)/$(AMP_SDC)
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      =
export ABC_AREA            = 0

# Two corners: slow (WC) for setup, fast (BC) for hold.
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind amp_ram_1p / amp_ram_2p.
export ADDITIONAL_LEFS     = $(foreach m,$(AMP_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(AMP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO    = 2 2

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55
export SKIP_LAST_GASP      = 1
