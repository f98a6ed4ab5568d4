# =============================================================================
# config.mk : OpenROAD flow settings for synthesis on ASAP7
# =============================================================================

export PLATFORM            = asap7
export DESIGN_NAME        ?= hwd_dcoh
export DESIGN_NICKNAME     = $(DESIGN_NAME)

export VERILOG_FILES       = $(HWD_SYN_FILES)
export VERILOG_INCLUDE_DIRS = $(HWD_ROOT)/rtl/common
export SDC_FILE            = $(HWD_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL  = 1

# The victim buffer keeps its 16 lines (8,192 bits) in flops, because the
# bank pipelines read them combinationally. Every other array above 4,096
# bits sits behind a RAM wrapper.
export SYNTH_MEMORY_MAX_BITS = 8192
export SYNTH_CANONICALIZE_TCL = $(HWD_ROOT)/syn/canonicalize.tcl
export ADDER_MAP_FILE      =

export CORNER              = WC
export CORNERS             = WC BC

export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                             $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                             $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2

# Layout (make pnr). The product sizes come to about two million cells and
# even the small size configuration to well over 100,000, past what routes on
# one machine in hours, so make pnr lays out one copy of each unit at the small
# size, which keeps every line, port and message width.
export CORE_UTILIZATION    = 30
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.55
export SKIP_LAST_GASP      = 1

# Hold is repaired before routing, so a margin keeps the routed fast corner
# clear of the few picoseconds that routing parasitics add.
export HOLD_SLACK_MARGIN   = 20

# The snoop engine is repaired to 10 ps, the margin of its layouts so far.
# With the hold uncertainty of the setup check it had about 3,000 hold
# endpoints, and at 20 ps the repair stopped at its buffer limit.
ifeq ($(DESIGN_NAME),hwd_snoop_eng)
export HOLD_SLACK_MARGIN   = 10
endif
