# =============================================================================
# top_slack.tcl
# Parent level timed with unit timing models
# =============================================================================

foreach lib $::env(THB_LIBS) {
  read_liberty $lib
}
read_verilog $::env(THB_NETLIST)
link_design $::env(THB_TOP)
read_sdc $::env(THB_SDC)

# =============================================================================
# Counts
# =============================================================================

# Unit instances by their model name, the rest are glue cells and macros
set glue       0
set macros     0
set glue_area  0.0
set macro_area 0.0
array set units {}
foreach inst [get_cells *] {
  set name [get_property $inst ref_name]
  if {[string match thb_* $name]} {
    if {![info exists units($name)]} {
      set units($name) 0
    }
    incr units($name)
    continue
  }
  incr glue
  set area [get_property [get_property $inst liberty_cell] area]
  if {[string match fake* $name]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    set glue_area [expr {$glue_area + $area}]
  }
}
foreach name [lsort [array names units]] {
  puts "THB_INSTANCES $name $units($name)"
}
puts "THB_GLUE $glue"
puts "THB_GLUE_MACROS $macros"
puts [format "THB_GLUE_AREA %.0f" $glue_area]
puts [format "THB_GLUE_MACRO_AREA %.0f" $macro_area]

# =============================================================================
# Slack
# =============================================================================

# Every input of thb_top feeds a unit port, timed against the input delay in
# that unit's own run. OpenSTA had not finished a search from the input
# delays of the top level after four minutes, so there they are removed and
# only the paths between units and to the outputs are timed. The slice's
# inputs also feed its own glue and keep their delays.
if {$::env(THB_TOP) eq "thb_top"} {
  unset_input_delay -clock clk [all_inputs]
}

# Reset is one unbuffered net before placement, so only data paths are timed
set_false_path -from [get_ports rst_n]

set worst [sta::worst_slack -max]
puts [format "THB_SLACK %.0f" $worst]

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout} -digits 0 > $::env(THB_PATHS)

# Every failing endpoint, one line each, grouped by syn/fails.awk
report_checks -path_delay max -slack_max 0 -group_path_count 1000000 \
  -endpoint_path_count 1 -format summary > $::env(THB_PATHS).fail

# =============================================================================
# Timing model of the parent, for the level above
# =============================================================================

if {[info exists ::env(THB_MODEL)]} {
  write_timing_model -library_name $::env(THB_MODEL_NAME) \
    -cell_name $::env(THB_TOP) $::env(THB_MODEL)
}
