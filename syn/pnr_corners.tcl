# ============================================================================
# pnr_corners.tcl : worst slacks per corner after extraction
# ============================================================================

# Run by the flow at the end of its final report, with the routed design and
# its parasitics loaded. Writes 6_corners.rpt next to the flow's own reports.
# The flow sources this file inside a procedure, so every write opens the
# report again instead of keeping a channel in a variable.
set corners_path $::env(REPORTS_DIR)/6_corners.rpt
close [open $corners_path w]

proc corner_line {text} {
  set channel [open $::env(REPORTS_DIR)/6_corners.rpt a]
  puts $channel $text
  close $channel
}

proc corner_title {text} {
  corner_line "==== $text"
}

proc worst_slack {corner delay} {
  set ends [find_timing_paths -scenes $corner -path_delay $delay -group_path_count 1 \
              -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    return "none"
  }
  return [sta::format_time [[lindex $ends 0] slack] 1]
}

proc violators {corner delay} {
  set ends [find_timing_paths -scenes $corner -path_delay $delay -slack_max 0 \
              -group_path_count 1000000 -endpoint_path_count 1]
  return [llength $ends]
}

# ----------------------------------------------------------------------------
# Constraint coverage
# ----------------------------------------------------------------------------
corner_title "check_setup"
check_setup -verbose -no_input_delay -no_output_delay -no_clock -loops -multiple_clock \
  -generated_clocks >> $corners_path

# check_setup lists the level synchronizers as unconstrained endpoints,
# although their path delay bounds time them, so each listed pin is kept only
# if no timed path reaches it.
set listed_path $::env(REPORTS_DIR)/6_unconstrained.txt
check_setup -verbose -unconstrained_endpoints > $listed_path
set listed_file [open $listed_path r]
set listed [split [read $listed_file] "\n"]
close $listed_file

corner_title "unconstrained endpoints"
foreach line $listed {
  set name [string trim $line]
  if {$name eq "" || [string match "Warning*" $name]} {
    continue
  }
  set pin [get_pins -quiet $name]
  if {$pin eq ""} {
    set pin [get_ports -quiet $name]
  }
  if {$pin eq "" || [llength [find_timing_paths -to $pin -path_delay max]] == 0} {
    corner_line $name
  }
}

# ----------------------------------------------------------------------------
# Worst slack and failing endpoints
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  corner_title "corner $corner"
  corner_line "setup_ws   [worst_slack $corner max]"
  corner_line "hold_ws    [worst_slack $corner min]"
  corner_line "setup_fail [violators $corner max]"
  corner_line "hold_fail  [violators $corner min]"
}

# ----------------------------------------------------------------------------
# Signal nets with two or more terminals and no wire
# ----------------------------------------------------------------------------
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
corner_title "routing"
corner_line "unrouted_nets $unrouted"

# ----------------------------------------------------------------------------
# Phase-shifted reset synchronizer of the main reset
# ----------------------------------------------------------------------------
# Present only in the coarse unit: the crossing from main_running_q into the
# first stage, and the step from the first stage to the second.
set flops       "ref_name =~ DFF*"
set sync_first  [get_cells -quiet -filter $flops {u_coarse_ps.u_sync_main_reset.stage_q?0?*}]
set sync_second [get_cells -quiet -filter $flops {u_coarse_ps.u_sync_main_reset.stage_q?1?*}]
set running     [get_cells -quiet -filter $flops {main_running_q*}]
set watched [list \
  "main_running_q to synchronizer" $running     $sync_first \
  "synchronizer first to second"   $sync_first  $sync_second]

foreach {title from to} $watched {
  if {[llength $from] != 1 || [llength $to] != 1} {
    continue
  }
  foreach corner $::env(CORNERS) {
    foreach delay {max min} {
      corner_title "path $title, $corner $delay"
      report_checks -scenes $corner -path_delay $delay -from $from -to $to -digits 1 \
        -no_line_splits >> $corners_path
    }
  }
}

# ----------------------------------------------------------------------------
# Phase-shifted sampler skew
# ----------------------------------------------------------------------------
# Present where the design has the level ports of the SDC. The two flop endpoints of each
# level port are the first synchronizer stages on clk and on clk_ps. The
# phase of a sampler is the clock arrival at its flop less the data arrival
# at its D pin, which is the instant it samples the port, and the skew of a
# line is the phase-shifted phase less the main one, at the same delay kind.
# An error is written into the section, so that the report check fails on it.
set level_pattern [dict create tmu_top {line_level_i[*]} tmu_coarse {level_i[*]}]
set design        [[ord::get_db_block] getName]
set level_ports   {}
if {[dict exists $level_pattern $design]} {
  set level_ports [get_ports [dict get $level_pattern $design]]
}
corner_title "sampler skew"
if {[catch {
  foreach port $level_ports {
    set name [get_full_name $port]
    foreach corner $::env(CORNERS) {
      foreach delay {max min} {
        set phase [dict create]
        set ends [find_timing_paths -scenes $corner -path_delay $delay -from $port \
                    -group_path_count 4 -endpoint_path_count 1]
        foreach end $ends {
          set clock [get_name [$end target_clk]]
          dict set phase $clock [expr {[$end target_clk_delay] - [$end data_arrival_time]}]
        }
        if {[dict size $phase] != 2 || ![dict exists $phase clk] || ![dict exists $phase clk_ps]} {
          error "$name $corner $delay: endpoints on [dict keys $phase]"
        }
        set skew [expr {[dict get $phase clk_ps] - [dict get $phase clk]}]
        corner_line "$name $corner $delay [sta::format_time $skew 1]"
      }
    }
  }
} message]} {
  corner_line "error $message"
}

corner_title "end"
