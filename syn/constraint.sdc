# =============================================================================
# constraint.sdc
# Clock and port constraints of nr_top and its units
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clock_port      clk
set clock_period    2500
set clock_insertion 200
set clock_to_output 50

create_clock -name core_clock -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks core_clock]

# Every unit's clock tree is assumed to reach its flops 200 ps after the
# ideal edge. The latency below holds only while the clock is ideal, so that
# the port budgets read the same before and after clock tree synthesis.
set_clock_latency $clock_insertion [get_clocks core_clock]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# Port delays are times after the ideal edge and include the neighbour's
# clock insertion delay. Each neighbour is assumed to use 20% of the period
# on its side of the port.
set input_delay_max  500
set output_delay_max 500

# The minimum delays meet at one point, the earliest time at which data
# launched by a flop of the neighbour can reach the port. The driving unit
# must not change a port before that time and the receiving unit holds its
# flops from that time on, so a path between two units is checked for hold
# in full by the two units' own runs.
set input_delay_min  [expr {$clock_insertion + $clock_to_output}]
set output_delay_min [expr {-$input_delay_min}]

set data_inputs [lsearch -all -inline -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set reset_input [get_ports rst_n]
set port_inputs [concat $data_inputs $reset_input]

set_input_delay  -clock core_clock -network_latency_included -max $input_delay_max  $port_inputs
set_input_delay  -clock core_clock -network_latency_included -min $input_delay_min  $port_inputs
set_output_delay -clock core_clock -network_latency_included -max $output_delay_max [all_outputs]
set_output_delay -clock core_clock -network_latency_included -min $output_delay_min [all_outputs]

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------

# A port is taken to lie within 100 um of a repeater of the route between
# units. The load is that wire (0.173 fF per um, the signal wire of the
# platform RC table) and the repeater's 0.51 fF input, rounded up.
set repeater_cell BUFx4_ASAP7_75t_R
set repeater_slew 60
set port_load     18

# The repeater's input slew is its own output slew into the same load at
# the slow corner (57 ps), so every stage of the route looks alike.
set_driving_cell -lib_cell $repeater_cell -pin Y \
  -input_transition_rise $repeater_slew -input_transition_fall $repeater_slew $data_inputs
set_load $port_load $data_inputs
set_load $port_load [all_outputs]

# Clock and reset reach a unit from top-level buffer trees, taken to switch
# like one repeater stage. No driving cell is set on them, so before
# placement their nets are ideal and only the layout flow buffers them.
set_input_transition $repeater_slew [get_ports $clock_port]
set_input_transition $repeater_slew $reset_input

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# On nr_top the rst_n port is asynchronous and feeds only the reset
# synchronizer, whose output tree is timed for recovery and removal from
# that synchronizer. On a unit the port stands for the synchronized reset,
# which is launched on core_clock and timed like a data input.
if {[current_design] eq "nr_top"} {
  set_false_path -from $reset_input
}
