# ============================================================================
# tmu.sdc : timing constraints of the block or a unit, ASAP7 units (ps)
# ============================================================================

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
set clk_period  2777.78
set quarter     [expr {$clk_period / 4.0}]

create_clock -name clk -period $clk_period [get_ports clk_i]

# Same PLL, same frequency, a quarter period later. No clock groups are set,
# so every crossing is timed: a quarter period from clk to clk_ps and three
# quarters from clk_ps to clk. The crossings are flop to flop by design.
set ps_clock_ports [get_ports -quiet clk_ps_i]
if {[llength $ps_clock_ports] > 0} {
  create_clock -name clk_ps -period $clk_period \
    -waveform [list $quarter [expr {$quarter + $clk_period / 2.0}]] $ps_clock_ports
}

set_clock_uncertainty 25 [all_clocks]

# ----------------------------------------------------------------------------
# Port classes
# ----------------------------------------------------------------------------
# The selected levels from the timing macro enter the block as line_level_i
# and the coarse unit as level_i. Elsewhere level_i is a synchronized level.
set level_pattern [dict create tmu_top {line_level_i[*]} tmu_coarse {level_i[*]}]
set design        [current_design]
set level_ports   {}
if {[dict exists $level_pattern $design]} {
  set level_ports [get_ports [dict get $level_pattern $design]]
}

set ps_ports      [get_ports -quiet rst_ps_ni]
set special_names {}
foreach port [concat $level_ports $ps_ports] {
  lappend special_names [get_full_name $port]
}

set main_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[lsearch -exact $special_names [get_full_name $port]] < 0} {
    lappend main_inputs $port
  }
}

# ----------------------------------------------------------------------------
# Inputs and outputs
# ----------------------------------------------------------------------------
# Every other port, the main reset included, is launched or captured by a
# flop on clk in a neighbouring unit. The phase-shifted reset comes from a
# flop on clk_ps. Port delays count from the clock at one flop of this
# design, so that after clock tree synthesis the far flop is taken to sit at
# the same insertion delay as this design's own sinks. Before that the
# clocks are ideal and the reference adds nothing.
proc reference_pin {clock} {
  foreach pin [all_registers -clock $clock -clock_pins] {
    if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
      return $pin
    }
  }
  error "no flop on clock $clock to time the ports from"
}

set io_max      [expr {0.30 * $clk_period}]
set io_min      20
set main_pin    [reference_pin clk]

set_input_delay  -max $io_max -clock clk -reference_pin $main_pin $main_inputs
set_input_delay  -min $io_min -clock clk -reference_pin $main_pin $main_inputs
set_output_delay -max $io_max -clock clk -reference_pin $main_pin [all_outputs]
set_output_delay -min $io_min -clock clk -reference_pin $main_pin [all_outputs]

if {[llength $ps_ports] > 0} {
  set ps_pin [reference_pin clk_ps]
  set_input_delay  -max $io_max -clock clk_ps -reference_pin $ps_pin $ps_ports
  set_input_delay  -min $io_min -clock clk_ps -reference_pin $ps_pin $ps_ports
}

# ----------------------------------------------------------------------------
# Selected levels from the timing macro
# ----------------------------------------------------------------------------
# The levels are asynchronous to both clocks. The bounds below hold the path
# alone, from the port to the first synchronizer stage of either domain, and
# the macro matches its tap-0 path to the middle of this window. The clock's
# insertion delay at the main synchronizers is the integrator's, because the
# macro's tap-0 flops hang on the same clk tree. The phase-shifted
# synchronizers hang on the clk_ps tree, so their skew against the main
# synchronizer of the same line, clock arrival and path together, is
# measured after layout by syn/pnr_corners.tcl and held to T/32 by
# scripts/pnr_report.py. The paths get a group of their own, named without a
# space for the reports.
#
# The input delay of the levels is unclocked, so check_setup lists the first
# stage of each level synchronizer as an unconstrained endpoint (six in
# tmu_coarse and in tmu_top). Those paths are timed by the two bounds below.
if {[llength $level_ports] > 0} {
  set_input_delay  0 $level_ports
  set_max_delay    200 -ignore_clock_latency -from $level_ports
  set_min_delay    60  -ignore_clock_latency -from $level_ports
  group_path       -name level_window -from $level_ports
}

# ----------------------------------------------------------------------------
# Port drive and load
# ----------------------------------------------------------------------------
# Every input but the clocks is driven by a BUFx2 in a neighbouring unit or in
# the timing macro, so its paths carry a real edge. Every output carries the
# load of the flow's mapping step, about eight gate inputs with their wire.
set port_driver   BUFx2_ASAP7_75t_R
set port_load_ff  3.898

set_driving_cell -lib_cell $port_driver -pin Y [all_inputs -no_clocks]
set_load         $port_load_ff [all_outputs]
