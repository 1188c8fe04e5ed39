# ============================================================================
# config.mk : OpenROAD flow configuration, whole block or one unit
# ============================================================================

# TMU_UNIT names the module that is built. The whole block is the default.
TMU_UNIT                   ?= tmu_top

export PLATFORM             = asap7
export DESIGN_NAME          = $(TMU_UNIT)
export DESIGN_NICKNAME      = tmu

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
# TMU_SRC points at a snapshot of the tree when the RTL is copied before a run.
TMU_ROOT                   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
TMU_SRC                    ?= $(TMU_ROOT)

export VERILOG_FILES        = $(addprefix $(TMU_SRC)/,$(shell grep -v '^+' $(TMU_SRC)/rtl/tmu.f))
export VERILOG_INCLUDE_DIRS = $(TMU_SRC)/rtl/pkg
export VERILOG_DEFINES      = -DTMU_USE_MACROS
export SDC_FILE             = $(TMU_ROOT)/syn/tmu.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE      :=

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
export ADDITIONAL_LEFS      = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                              $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS      = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                              $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY      = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan, per unit where the default does not fit
# ----------------------------------------------------------------------------
# The calibration unit has a fixed die so that its nine macros keep wide
# channels. Rows under 14 um beside a macro get no tap cells.
UTILIZATION_default         = 40
DENSITY_default             = 0.55
DIE_tmu_cal                 = 0 0 130 130
CORE_tmu_cal                = 5 5 125 125

export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY        = $(or $(DENSITY_$(TMU_UNIT)),$(DENSITY_default))
export MACRO_PLACE_HALO     = 2 2

ifneq ($(DIE_$(TMU_UNIT)),)
export DIE_AREA             = $(DIE_$(TMU_UNIT))
export CORE_AREA            = $(CORE_$(TMU_UNIT))
else
export CORE_UTILIZATION     = $(or $(UTILIZATION_$(TMU_UNIT)),$(UTILIZATION_default))
endif

# ----------------------------------------------------------------------------
# Reduced sizes, per unit
# ----------------------------------------------------------------------------
# Pairs of parameter and value for a unit too large to lay out whole.
export VERILOG_TOP_PARAMS   = $(PARAMS_$(TMU_UNIT))

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# The level window of tmu_coarse is narrow against the spread of buffer delay
# between the corners. Its hold repair may use the whole setup slack.
SETUP_MARGIN_default        = 20
SETUP_MARGIN_tmu_coarse     = 0

export NUM_CORES           := $(shell nproc)
export TNS_END_PERCENT      = 100
export SETUP_SLACK_MARGIN   = $(or $(SETUP_MARGIN_$(TMU_UNIT)),$(SETUP_MARGIN_default))
export HOLD_SLACK_MARGIN    = 10

# Reports of both corners after extraction
export POST_FINAL_REPORT_TCL = $(TMU_ROOT)/syn/pnr_corners.tcl
