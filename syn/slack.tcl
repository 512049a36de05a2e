# -----------------------------------------------------------------------------
# slack.tcl
# Worst setup slack of one netlist at the slow corner
# -----------------------------------------------------------------------------

foreach lib $::env(THB_LIBS) {
  read_liberty $lib
}
read_db $::env(THB_ODB)
read_sdc $::env(THB_SDC)

# Reset is one unbuffered net before placement, so only data paths are timed
set_false_path -from [get_ports rst_n]

set worst [sta::worst_slack -max]
puts [format "THB_SLACK %.0f" $worst]

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout} -digits 0 > $::env(THB_PATHS)
