# =============================================================================
# zcomp.sdc : unit-alone constraints of thb_zcomp
# =============================================================================

# 480 MHz, in picoseconds
create_clock -name clk -period 2083 [get_ports clk]

# Ports are taken as registered on the far side, with a fifth of the cycle
# left for the wire outside the unit
set_input_delay 400 -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay 400 -clock clk [all_outputs]
set_load 2 [all_outputs]
