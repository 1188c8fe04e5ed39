# ============================================================================
# tg_place_corners.tcl : whole-block slacks from placement parasitics
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 3_place.odb 3_place.sdc

# Clocks stay ideal, as the clock tree is not built yet
estimate_parasitics -placement

set ::env(TG_CORNERS_REPORT) 3_place_corners.rpt
source $::env(TG_SYN_DIR)/tg_grt_corners.tcl
