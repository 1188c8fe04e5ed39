# ============================================================================
# ps_config.mk : OpenROAD flow configuration of the pattern sequencer
# ============================================================================

export PLATFORM             = asap7
export DESIGN_NAME          = tmu_ps_top
export DESIGN_NICKNAME      = ps

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
# TMU_SRC points at a snapshot of the tree when the RTL is copied before a run.
TMU_ROOT                   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
TMU_SRC                    ?= $(TMU_ROOT)

export VERILOG_FILES        = $(addprefix $(TMU_SRC)/,$(shell grep -v '^+' $(TMU_SRC)/rtl/ps.f))
export VERILOG_INCLUDE_DIRS = $(TMU_SRC)/rtl/pkg
export VERILOG_DEFINES      = -DTMU_USE_MACROS
export SDC_FILE             = $(TMU_ROOT)/syn/ps.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE      :=

# ----------------------------------------------------------------------------
# Macros, four pattern memory banks and two capture memory halves
# ----------------------------------------------------------------------------
export ADDITIONAL_LEFS      = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                              $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS      = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                              $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY      = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and layout
# ----------------------------------------------------------------------------
export CORE_UTILIZATION     = 40
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY        = 0.55
export MACRO_PLACE_HALO     = 2 2

export NUM_CORES           ?= $(shell nproc)
export TNS_END_PERCENT      = 100
export SETUP_SLACK_MARGIN   = 20
export HOLD_SLACK_MARGIN    = 30

# Reports of both corners after extraction
export POST_FINAL_REPORT_TCL = $(TMU_ROOT)/syn/pnr_corners.tcl
