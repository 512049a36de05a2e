# =============================================================================
# zdecomp_sta.tcl : OpenSTA timing of the thb_zdecomp netlist
# =============================================================================

foreach lib [glob build/zdecomp/lib/*.lib] {
  read_liberty $lib
}
read_verilog build/zdecomp/thb_zdecomp_netlist.v
link_design thb_zdecomp

# 480 MHz in picoseconds. Every port is taken as registered on the far side,
# with a fifth of the cycle left for the wire outside the unit.
create_clock -name clk -period 2083 [get_ports clk]
set_input_delay 400 -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay 400 -clock clk [all_outputs]
set_load 2 [all_outputs]

report_checks -path_delay max -group_path_count 5 -digits 1
report_wns -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
