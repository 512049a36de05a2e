# =============================================================================
# zcomp_sta.tcl : OpenSTA timing of the thb_zcomp netlist
# =============================================================================

set out $::env(ZCOMP_OUT)
foreach lib [glob $out/lib/*.lib] { read_liberty $lib }
read_verilog $out/thb_zcomp_netlist.v
link_design thb_zcomp

read_sdc syn/codec/zcomp.sdc

report_checks -path_delay max -group_path_count 3 -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
