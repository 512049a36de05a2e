# =============================================================================
# zcomp_repair.tcl : rough placement, buffering and timing of thb_zcomp
# =============================================================================

# ABC cannot buffer or size with these libraries, so the netlist is placed
# roughly and its high-fanout nets are buffered the way the layout flow would,
# before timing.
set out $::env(ZCOMP_OUT)
set platform $::env(FLOW_HOME)/platforms/asap7
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib [glob $out/lib/*.lib] { read_liberty $lib }
read_verilog $out/thb_zcomp_netlist.v
link_design thb_zcomp
read_sdc syn/codec/zcomp.sdc
source $platform/setRC.tcl

initialize_floorplan -utilization 40 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
source $platform/openRoad/make_tracks.tcl
place_pins -hor_layers M4 -ver_layers M5
global_placement -skip_nesterov_place -density 0.6
estimate_parasitics -placement

set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
repair_design
estimate_parasitics -placement

report_checks -path_delay max -group_path_count 5 -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
report_design_area
