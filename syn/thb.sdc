# =============================================================================
# thb.sdc
# Clock and port constraints for every unit
# =============================================================================

# =============================================================================
# Clock
# =============================================================================

set clock_period     2083
set io_max_fraction  0.2
set io_min_fraction  0.02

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
# The minimum delays stand for a neighbour's clock-to-output time at the fast
# corner. An input may change that long after the edge and an output must
# hold as long, so the two ends of every connection between units agree.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports clk]]

# The delays count from the clock at one of the unit's own flops, found by
# name, because the clock tree of the level above delivers the edge to the
# flops of neighbouring units with the same insertion delay. Before the
# clock tree is built this is the ideal edge. After it, port paths see the
# tree's latency at each corner, as paths between the unit's own flops do.
set flops {}
foreach cell [get_cells -hierarchical -filter "ref_name =~ DFF*"] {
  lappend flops [get_full_name $cell]
}
set reference {}
if {[llength $flops] > 0} {
  set reference [list -reference_pin [get_pins [lindex [lsort $flops] 0]/CLK]]
}

set io_max [expr {$clock_period * $io_max_fraction}]
set io_min [expr {$clock_period * $io_min_fraction}]

set_input_delay  -max $io_max    -clock clk {*}$reference $data_inputs
set_input_delay  -min $io_min    -clock clk {*}$reference $data_inputs
set_output_delay -max $io_max    -clock clk {*}$reference [all_outputs]
set_output_delay -min [expr {-$io_min}] -clock clk {*}$reference [all_outputs]
