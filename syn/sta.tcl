# ============================================================================
# sta.tcl : OpenSTA timing of the synthesized netlist, both corners
# ============================================================================

# ----------------------------------------------------------------------------
# Inputs from the environment
# ----------------------------------------------------------------------------
foreach name {WC_LIB_FILES BC_LIB_FILES STA_NETLIST STA_SDC STA_REPORTS} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts "ERROR: $name is not set"
    exit 1
  }
}

set corners     {WC BC}
set reports_dir $::env(STA_REPORTS)
file mkdir $reports_dir

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

set top tmu_top
if {[info exists ::env(STA_TOP)]} {
  set top $::env(STA_TOP)
}
read_verilog $::env(STA_NETLIST)
link_design $top
read_sdc $::env(STA_SDC)

# ----------------------------------------------------------------------------
# Reset trees
# ----------------------------------------------------------------------------
# Each reset synchronizer drives one unbuffered net to thousands of flops
# until placement. Recovery and removal are not checked here, and the nets
# are treated as ideal (zero delay and slew, like the clocks) so that the
# few data pins on them are timed from the synchronizer flop alone. Both are
# signed off after the reset trees are built.
set sta_recovery_removal_checks_enabled 0

proc reset_tree {cells} {
  set inside {}
  foreach cell $cells {
    lappend inside [get_full_name $cell]
  }
  set gates {}
  set frontier [get_pins -quiet -of_objects $cells -filter "direction == output"]
  while {[llength $frontier] > 0} {
    set next {}
    foreach driver $frontier {
      set net [get_nets -quiet -of_objects $driver]
      if {$net eq ""} {
        continue
      }
      foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
        set cell [get_cells -of_objects $load]
        set ref [get_property $cell ref_name]
        if {![string match {INV*} $ref] && ![string match {BUF*} $ref]} {
          continue
        }
        set output [get_pins -of_objects $cell -filter "direction == output"]
        set outside 0
        foreach leaf [get_pins -quiet -of_objects [get_nets -quiet -of_objects $output] \
                        -filter "direction == input"] {
          if {[lsearch -exact $inside [get_full_name [get_cells -of_objects $leaf]]] < 0} {
            set outside 1
            break
          }
        }
        if {$outside} {
          lappend gates [list $load $output]
          lappend next $output
        }
      }
    }
    set frontier $next
  }
  return $gates
}

# The stages inside the synchronizers keep their real delays.
set reset_sync_cells [get_cells -quiet -filter "ref_name =~ DFF*" u_rst_sync*]
set reset_gates [reset_tree $reset_sync_cells]
if {[llength $reset_gates] == 0} {
  puts "ERROR: no reset tree found behind the reset synchronizers"
  exit 1
}
foreach corner $corners {
  foreach gate $reset_gates {
    set_assigned_delay -cell -scene $corner -from [lindex $gate 0] -to [lindex $gate 1] 0
    set_assigned_transition -scene $corner 0 [lindex $gate 1]
  }
}
puts "Reset trees: [llength $reset_gates] drivers made ideal"

# ----------------------------------------------------------------------------
# Path classes
# ----------------------------------------------------------------------------
# all_registers also returns the RAM macros, which are clocked by clk.
proc launch_points {clock} {
  return [all_registers -clock $clock -clock_pins]
}

proc capture_points {clock} {
  return [all_registers -clock $clock -data_pins]
}

# A design without the phase-shifted clock keeps its class sections empty.
set class_names {clk->clk clk->clk_ps clk_ps->clk clk_ps->clk_ps in->reg reg->out}
set class_args [dict create \
  clk->clk       [list -from [launch_points clk]    -to [capture_points clk]] \
  in->reg        [list -from [all_inputs -no_clocks]] \
  reg->out       [list -to [all_outputs]]]
if {[llength [get_clocks -quiet clk_ps]] > 0} {
  dict set class_args clk->clk_ps    [list -from [launch_points clk]    -to [capture_points clk_ps]]
  dict set class_args clk_ps->clk    [list -from [launch_points clk_ps] -to [capture_points clk]]
  dict set class_args clk_ps->clk_ps [list -from [launch_points clk_ps] -to [capture_points clk_ps]]
}

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
proc write_title {path text} {
  set channel [open $path a]
  puts $channel "==== $text"
  close $channel
}

set fields {fanout capacitance slew}

check_setup -verbose > $reports_dir/check_setup.rpt

foreach corner $corners {
  set low [string tolower $corner]

  # Worst path of every class
  foreach delay {max min} {
    set path $reports_dir/${low}_${delay}_classes.rpt
    file delete -force $path
    foreach class $class_names {
      write_title $path "class $class"
      if {![dict exists $class_args $class]} {
        continue
      }
      report_checks -scenes $corner -path_delay $delay \
        {*}[dict get $class_args $class] \
        -group_path_count 1 -endpoint_path_count 1 -digits 1 -no_line_splits >> $path
    }
    write_title $path "end"
  }

  # Failing endpoints, worst path each
  foreach delay {max min} {
    report_checks -scenes $corner -path_delay $delay -slack_max 0 \
      -group_path_count 400 -endpoint_path_count 1 -fields $fields -digits 1 \
      -no_line_splits > $reports_dir/${low}_${delay}_failing.rpt
  }

  # Worst slack per path group
  set path $reports_dir/${low}_summary.rpt
  file delete -force $path
  foreach delay {max min} {
    write_title $path "groups $delay"
    report_checks -scenes $corner -path_delay $delay -format slack_only -digits 1 >> $path
  }
  write_title $path "end"
}

# ----------------------------------------------------------------------------
# Worst setup path into every unit, slow corner
# ----------------------------------------------------------------------------
# A unit is the hierarchy of a register with generate indices folded, so the
# three lines of a unit share one row.
set unit_pins [dict create]
foreach cell [all_registers -cells] {
  set name [string map {\\ {}} [get_full_name $cell]]
  set unit [regsub {\.[^.]*$} $name {}]
  if {$unit eq $name} {
    set unit "(top)"
  }
  set unit [regsub -all {\[[0-9]+\]} $unit {[*]}]
  dict lappend unit_pins $unit {*}[get_pins -quiet -of_objects $cell -filter "direction == input && !is_clock"]
}

set path $reports_dir/wc_max_units.rpt
file delete -force $path
foreach unit [lsort [dict keys $unit_pins]] {
  write_title $path "unit $unit"
  report_checks -scenes WC -path_delay max -to [dict get $unit_pins $unit] \
    -group_path_count 1 -endpoint_path_count 1 -digits 1 -no_line_splits >> $path
}
write_title $path "end"

puts "STA reports written to $reports_dir"
