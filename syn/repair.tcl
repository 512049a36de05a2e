# =============================================================================
# repair.tcl
# Buffer allowance of the flow's timing repair
# =============================================================================

# Sourced before clock tree synthesis and global routing, and active when a
# unit sets THB_MAX_BUFFER_PERCENT. The timing repair stops at 20% of the
# instances by default (RSZ-0060), which a unit whose inputs reach many
# flops through little logic can reach before its hold is met.
if {$::env(THB_MAX_BUFFER_PERCENT) eq "" || [info procs thb_stock_repair_timing_helper] ne ""} {
  return
}
rename repair_timing_helper thb_stock_repair_timing_helper
proc repair_timing_helper {args} {
  thb_stock_repair_timing_helper {*}$args -max_buffer_percent $::env(THB_MAX_BUFFER_PERCENT)
}
