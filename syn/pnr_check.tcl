# =============================================================================
# pnr_check.tcl
# Routing, port constraints and corner slack of one layout
# =============================================================================

define_corners WC BC
foreach lib $::env(THB_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(THB_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $::env(THB_ODB)

# The project's constraints are read afresh, so nothing the flow added or
# dropped on the way counts, and reset is timed like any other input
read_sdc $::env(THB_SDC)
set_propagated_clock [all_clocks]

# =============================================================================
# Counts
# =============================================================================

# Fill, tap and other physical-only cells are left out
set block      [ord::get_db_block]
set dbu        [expr {double([$block getDbUnitsPerMicron])}]
set cells      0
set macros     0
set area       0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type   [$master getType]
  if {[$master isBlock]} {
    incr macros
  } elseif {$type eq "CORE" || [string match CORE_TIE* $type]} {
    incr cells
  } else {
    continue
  }
  set area [expr {$area + [$master getWidth] * double([$master getHeight]) / $dbu / $dbu}]
}
set die [$block getDieArea]
puts "THB_CELLS $cells"
puts "THB_MACROS $macros"
puts [format "THB_AREA %.0f" $area]
puts [format "THB_DIE %.1fx%.1f" [expr {[$die dx] / $dbu}] [expr {[$die dy] / $dbu}]]

# =============================================================================
# Routing
# =============================================================================

# A signal net with two or more connections must have wires
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terms > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts "THB_UNROUTED_NET [$net getName]"
    }
  }
}
puts "THB_UNROUTED $unrouted"

# The database's own test, which the flow's router step also applies
puts "THB_ROUTED [expr {[$block designIsRouted 1] ? 1 : 0}]"

# =============================================================================
# Port constraints
# =============================================================================

# Every data port needs its own minimum and maximum delay, read back from
# the timer's constraints
set sdc_file $::env(THB_REPORTS)/thb_pnr_check.sdc
write_sdc -no_timestamp $sdc_file
array set delays {}
set channel [open $sdc_file]
while {[gets $channel line] >= 0} {
  if {[regexp {^set_(input|output)_delay .* -(min|max) .*\[get_ports \{(.*)\}\]} $line -> kind bound ports]} {
    foreach port $ports {
      set delays($kind,$bound,$port) 1
    }
  }
}
close $channel

set clock_ports [get_property [get_property [all_clocks] sources] full_name]
set port_misses 0
foreach bterm [$block getBTerms] {
  if {[$bterm getSigType] in {POWER GROUND}} {
    continue
  }
  set port [$bterm getName]
  if {$port in $clock_ports} {
    continue
  }
  set kind [expr {[$bterm getIoType] eq "INPUT" ? "input" : "output"}]
  foreach bound {min max} {
    if {![info exists delays($kind,$bound,$port)]} {
      incr port_misses
      if {$port_misses <= 20} {
        puts "THB_PORT_MISS $kind $bound $port"
      }
    }
  }
}
puts "THB_PORT_MISSES $port_misses"

with_output_to_variable setup_report {
  check_setup -verbose -unconstrained_endpoints -no_clock -loops
}
set unconstrained [regexp -all -line {^Warning} $setup_report]
if {$unconstrained > 0} {
  puts $setup_report
}
puts "THB_SETUP_WARNINGS $unconstrained"

# =============================================================================
# Slack
# =============================================================================

# Parasitics come from OpenRCX on the routed wires, as in the flow's final
# report
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(THB_RCX_RULES)
write_spef $::env(THB_REPORTS)/thb_pnr_check.spef
read_spef $::env(THB_REPORTS)/thb_pnr_check.spef

foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  foreach {check bound} {SETUP max HOLD min} {
    set slack [expr {[sta::worst_slack_scene $scene $bound] * 1e12}]

    # Rounded down, so that any negative slack stays negative, and left out
    # where no path was timed
    if {abs($slack) < 1e9} {
      puts [format "THB_%s_%s %d" $corner $check [expr {int(floor($slack))}]]
    }
  }
}

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 0 > $::env(THB_REPORTS)/thb_pnr_setup.txt
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 0 > $::env(THB_REPORTS)/thb_pnr_hold.txt
