# =============================================================================
# thb.sdc
# Clock and port constraints for every unit
# =============================================================================

# =============================================================================
# Clock
# =============================================================================

set clock_period     2083
set io_max_fraction  0.2
set io_min_fraction  0.05

create_clock -name clk -period $clock_period [get_ports clk]

# =============================================================================
# Ports
# =============================================================================

# The port delays assume that the wire and logic beyond each port take at
# most a fifth of the cycle, which leaves 60% of it for a path from an input
# through the unit to an output. A path that chains such arcs through several
# units in one cycle, as in the L2 slice, breaks that assumption and is timed
# only in the run of the level that holds the units.
#
# The minimum delays stand for the neighbour's clock insertion and
# clock-to-output time at the fast corner. An input may change that long
# after the edge, and an output must hold as long, so the two ends of every
# connection between units agree.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports clk]]

set_input_delay  -max [expr {$clock_period * $io_max_fraction}] -clock clk $data_inputs
set_input_delay  -min [expr {$clock_period * $io_min_fraction}] -clock clk $data_inputs
set_output_delay -max [expr {$clock_period * $io_max_fraction}] -clock clk [all_outputs]
set_output_delay -min [expr {-$clock_period * $io_min_fraction}] -clock clk [all_outputs]
