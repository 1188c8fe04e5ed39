# ============================================================================
# tg.sdc : timing constraints of the timing generator, ASAP7 units (ps)
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period  2777.78

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 25 [all_clocks]

# ----------------------------------------------------------------------------
# Inputs and outputs
# ----------------------------------------------------------------------------
# Every port, the reset included, is launched or captured by a flop on clk in
# a neighbouring block or in the timing macro. Port delays count from the
# clock at one flop of this design, so that after clock tree synthesis the
# far flop is taken to sit at the same insertion delay as this design's own
# sinks. Before that the clocks are ideal and the reference adds nothing.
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

set_input_delay  -max $io_max -clock clk -reference_pin $main_pin [all_inputs -no_clocks]
set_input_delay  -min $io_min -clock clk -reference_pin $main_pin [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk -reference_pin $main_pin [all_outputs]
set_output_delay -min $io_min -clock clk -reference_pin $main_pin [all_outputs]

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
