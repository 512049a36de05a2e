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

# Areas in square micrometres, macros apart from the standard cells
set block       [ord::get_db_block]
set unit_area   [expr {double([$block getDbUnitsPerMicron]) ** 2}]
set cells       0
set macros      0
set cell_area   0.0
set macro_area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area   [expr {[$master getWidth] * double([$master getHeight]) / $unit_area}]
  incr cells
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    set cell_area [expr {$cell_area + $area}]
  }
}
puts "THB_CELLS $cells"
puts "THB_MACROS $macros"
puts [format "THB_CELL_AREA %.0f" $cell_area]
puts [format "THB_MACRO_AREA %.0f" $macro_area]

# =============================================================================
# Slack
# =============================================================================

# Reset is one unbuffered net before placement, so only data paths are timed
set_false_path -from [get_ports rst_n]

set worst [sta::worst_slack -max]
puts [format "THB_SLACK %.0f" $worst]

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout} -digits 0 > $::env(THB_PATHS)

# Every failing endpoint, one line each, grouped by syn/fails.awk
report_checks -path_delay max -slack_max 0 -group_path_count 1000000 \
  -endpoint_path_count 1 -format summary > $::env(THB_PATHS).fail
