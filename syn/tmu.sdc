# ============================================================================
# tmu.sdc : timing constraints of tmu_top, ASAP7 units (ps)
# ============================================================================

current_design tmu_top

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
set clk_period  2777.78
set quarter     [expr {$clk_period / 4.0}]

create_clock -name clk -period $clk_period [get_ports clk_i]

# Same PLL, same frequency, a quarter period later. No clock groups are set,
# so every crossing is timed: a quarter period from clk to clk_ps and three
# quarters from clk_ps to clk. The crossings are flop to flop by design.
create_clock -name clk_ps -period $clk_period \
  -waveform [list $quarter [expr {$quarter + $clk_period / 2.0}]] [get_ports clk_ps_i]

set_clock_uncertainty 25 [all_clocks]

# ----------------------------------------------------------------------------
# Synchronous inputs and outputs, main clock
# ----------------------------------------------------------------------------
set io_max      [expr {0.30 * $clk_period}]
set io_min      20

set sync_inputs [get_ports {psel_i penable_i pwrite_i paddr_i[*] pwdata_i[*] pstrb_i[*] \
                            pprot_i[*] tready_i trigger_i line_word_i[*]}]

set_input_delay  -max $io_max -clock clk $sync_inputs
set_input_delay  -min $io_min -clock clk $sync_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# ----------------------------------------------------------------------------
# Resets
# ----------------------------------------------------------------------------
# Both resets assert asynchronously and are released through the block's own
# reset synchronizers, so only the recovery into the first stage is timed.
set_input_delay  -max $io_max -clock clk    [get_ports rst_ni]
set_input_delay  -min $io_min -clock clk    [get_ports rst_ni]
set_input_delay  -max $io_max -clock clk_ps [get_ports rst_ps_ni]
set_input_delay  -min $io_min -clock clk_ps [get_ports rst_ps_ni]

# ----------------------------------------------------------------------------
# Selected levels from the timing macro
# ----------------------------------------------------------------------------
# The levels are asynchronous to both clocks. The coarse arbiter is exact only
# while the offset between the level path and the sampling of tap 0, plus the
# synchronizer capture window, stays below T/8 (347 ps). The macro matches its
# tap-0 path to the middle of this window, so the path from the port to the
# first synchronizer stage of either domain is held between these bounds.
set level_ports [get_ports {line_level_i[*]}]

set_input_delay  0 $level_ports
set_max_delay    200 -from $level_ports
set_min_delay    60  -from $level_ports
