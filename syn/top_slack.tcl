# =============================================================================
# top_slack.tcl
# Top level timed with unit timing models
# =============================================================================

foreach lib $::env(THB_LIBS) {
  read_liberty $lib
}
read_verilog $::env(THB_NETLIST)
link_design thb_top
read_sdc $::env(THB_SDC)

# =============================================================================
# Counts
# =============================================================================

# Unit instances by their model name, the rest are glue cells
set glue 0
array set units {}
foreach inst [get_cells *] {
  set name [get_property $inst ref_name]
  if {[string match thb_* $name]} {
    if {![info exists units($name)]} {
      set units($name) 0
    }
    incr units($name)
  } else {
    incr glue
  }
}
foreach name [lsort [array names units]] {
  puts "THB_INSTANCES $name $units($name)"
}
puts "THB_GLUE $glue"

# =============================================================================
# Slack
# =============================================================================

# Every input of thb_top feeds a unit port, timed against the input delay in
# that unit's own run. OpenSTA had not finished a search from the input
# delays of the top level after four minutes, so they are removed here and
# only the paths between units and to the outputs are timed.
unset_input_delay -clock clk [all_inputs]

set worst [sta::worst_slack -max]
puts [format "THB_SLACK %.0f" $worst]

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout} -digits 0 > $::env(THB_PATHS)
