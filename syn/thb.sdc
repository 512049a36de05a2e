# =============================================================================
# thb.sdc
# Clock and port constraints for every unit
# =============================================================================

# =============================================================================
# Clock
# =============================================================================

set clock_period 2083
set io_fraction  0.2

create_clock -name clk -period $clock_period [get_ports clk]

# =============================================================================
# Ports
# =============================================================================

# Units talk to each other flop to flop, so a fifth of the cycle is left for
# the wire and logic on the far side of each port.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports clk]]

set_input_delay  [expr {$clock_period * $io_fraction}] -clock clk $data_inputs
set_output_delay [expr {$clock_period * $io_fraction}] -clock clk [all_outputs]
