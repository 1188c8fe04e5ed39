# ============================================================================
# tg_config.mk : OpenROAD flow configuration of the timing generator
# ============================================================================

# TG_UNIT names the module that is built. The whole block is the default.
TG_UNIT                    ?= tmu_tg_top

export PLATFORM             = asap7
export DESIGN_NAME          = $(TG_UNIT)
export DESIGN_NICKNAME      = tg

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
# TMU_SRC points at a snapshot of the tree when the RTL is copied before a run.
TMU_ROOT                   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
TMU_SRC                    ?= $(TMU_ROOT)

export VERILOG_FILES        = $(addprefix $(TMU_SRC)/,$(shell grep -v '^+' $(TMU_SRC)/rtl/tg.f))
export VERILOG_INCLUDE_DIRS = $(TMU_SRC)/rtl/pkg
export VERILOG_DEFINES      = -DTMU_USE_MACROS
export SDC_FILE             = $(TMU_ROOT)/syn/tg.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE      :=

# ----------------------------------------------------------------------------
# Macros, one timing memory per pin
# ----------------------------------------------------------------------------
export ADDITIONAL_LEFS      = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS      = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export GDS_ALLOW_EMPTY      = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------
# The register file has about 2,550 ports for 4,800 cells, so its die is set
# by the pin perimeter rather than by utilization.
DIE_tmu_tg_regs             = 0 0 70 70
CORE_tmu_tg_regs            = 2 2 68 68

export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY        = 0.55
export MACRO_PLACE_HALO     = 2 2

ifneq ($(DIE_$(TG_UNIT)),)
export DIE_AREA             = $(DIE_$(TG_UNIT))
export CORE_AREA            = $(CORE_$(TG_UNIT))
else
export CORE_UTILIZATION     = 40
endif

# ----------------------------------------------------------------------------
# Layout, unit by unit
# ----------------------------------------------------------------------------
export NUM_CORES           ?= $(shell nproc)
export TNS_END_PERCENT      = 100
export SETUP_SLACK_MARGIN   = 20
# A margin of 10 ps left three fast-corner hold endpoints of the pin slice
# at -4.3 ps after routing, so hold is repaired with more room here.
export HOLD_SLACK_MARGIN    = 30

# Reports of both corners after extraction
export POST_FINAL_REPORT_TCL = $(TMU_ROOT)/syn/pnr_corners.tcl
