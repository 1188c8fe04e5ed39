# ============================================================================
# tg_grt_corners.tcl : slacks of the whole timing generator
# ============================================================================

# Run by the flow at the end of global route, with global-route parasitics
# estimated, or by tg_place_corners.tcl after placement. Writes
# 5_grt_corners.rpt (or the name in TG_CORNERS_REPORT) next to the flow's own
# reports.
if {![info exists ::env(TG_CORNERS_REPORT)]} {
  set ::env(TG_CORNERS_REPORT) 5_grt_corners.rpt
}
set grt_path $::env(REPORTS_DIR)/$::env(TG_CORNERS_REPORT)
close [open $grt_path w]

proc grt_line {text} {
  set channel [open $::env(REPORTS_DIR)/$::env(TG_CORNERS_REPORT) a]
  puts $channel $text
  close $channel
}

proc grt_worst {corner delay} {
  set ends [find_timing_paths -scenes $corner -path_delay $delay -group_path_count 1 \
              -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    return "none"
  }
  return [sta::format_time [[lindex $ends 0] slack] 1]
}

proc grt_violators {corner delay} {
  set ends [find_timing_paths -scenes $corner -path_delay $delay -slack_max 0 \
              -group_path_count 1000000 -endpoint_path_count 1]
  return [llength $ends]
}

# ----------------------------------------------------------------------------
# Worst slack and failing endpoints
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  grt_line "==== corner $corner"
  grt_line "setup_ws   [grt_worst $corner max]"
  grt_line "hold_ws    [grt_worst $corner min]"
  grt_line "setup_fail [grt_violators $corner max]"
  grt_line "hold_fail  [grt_violators $corner min]"
}

# ----------------------------------------------------------------------------
# Run abort
# ----------------------------------------------------------------------------
# Synthesis merges the abort into the clear and enable logic of every unit,
# so no single net keeps its loads. Its paths are those from the valid flops
# of the registered error reports that the abort ORs, of which the ABORT
# command's and the reorder buffer's are named here.
set abort_sources {}
foreach cell [get_cells -hierarchical *] {
  set name [get_full_name $cell]
  if {[string match {*abort_err_o\[46\]*} $name] || [string match {*rob_err_o\[46\]*} $name]} {
    lappend abort_sources $cell
  }
}

grt_line "==== abort sources"
grt_line "count [llength $abort_sources]"
if {[llength $abort_sources] > 0} {
  foreach corner $::env(CORNERS) {
    foreach delay {max min} {
      grt_line "==== path abort, $corner $delay"
      report_checks -scenes $corner -path_delay $delay -from $abort_sources -digits 1 \
        -fields {fanout cap slew} -no_line_splits >> $grt_path
    }
  }
}

grt_line "==== end"
