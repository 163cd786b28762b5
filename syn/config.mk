# =============================================================================
# config.mk : ASAP7 flow configuration, synthesis and layout
# =============================================================================

export DESIGN_NAME        = mhj_top
export DESIGN_NICKNAME    = mhj_top
export PLATFORM           = asap7

export VERILOG_FILES      = $(MHJ_VERILOG_FILES)
export SDC_FILE           = $(MHJ_SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=
export SYNTH_HIERARCHICAL = 1
# Units synthesized in their own runs (make synth) are black boxes here
export SYNTH_BLACKBOXES   = $(MHJ_BLACKBOXES)

# RAM wrappers map every array over 4,096 bits to these macros
MHJ_MACROS                = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 fakeram7_256x32
export ADDITIONAL_LEFS    = $(foreach m,$(MHJ_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(MHJ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*
export CORE_UTILIZATION   = 40
