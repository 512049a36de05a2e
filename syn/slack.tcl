# =============================================================================
# slack.tcl
# Cells, macros and worst slack of one netlist
# =============================================================================

foreach lib $::env(THB_LIBS) {
  read_liberty $lib
}
read_db $::env(THB_ODB)
read_sdc $::env(THB_SDC)

# =============================================================================
# Counts
# =============================================================================

set cells  0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  incr cells
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}
puts "THB_CELLS $cells"
puts "THB_MACROS $macros"

# =============================================================================
# Slack
# =============================================================================

# Reset is one unbuffered net before placement, so only data paths are timed
set_false_path -from [get_ports rst_n]

set worst [sta::worst_slack -max]
puts [format "THB_SLACK %.0f" $worst]

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout} -digits 0 > $::env(THB_PATHS)
