# =============================================================================
# floorplan.tcl
# Core utilization lowered to give the ports room
# =============================================================================

# Sourced by the flow before the floorplan is made (PRE_FLOORPLAN_TCL). A die
# sized by CORE_UTILIZATION alone cannot hold the ports of a unit with a wide
# interface and little logic (the admission unit has 1,757 ports and 3,759
# cells), so the pin placer stops. The die side is therefore made at least
# long enough for every port on the pin layers, two tracks apart as the pin
# placer places them by default, with a fifth more for the corners.

set block      [ord::get_db_block]
set tech       [ord::get_db_tech]
set dbu        [expr {double([$block getDbUnitsPerMicron])}]
set pin_margin 1.2

# Design area in square micrometres
set design_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set design_area [expr {$design_area + [$master getWidth] * double([$master getHeight]) / $dbu / $dbu}]
}

# Pin positions per micrometre of die side, over the pin layers
set per_micron 0.0
foreach layer_name $::env(THB_PIN_LAYERS) {
  set layer [$tech findLayer $layer_name]
  set pitch [expr {[$layer getPitch] / $dbu}]
  set per_micron [expr {$per_micron + 1.0 / $pitch}]
}

set pins      [llength [$block getBTerms]]
set die_side  [expr {$pin_margin * $pins / $per_micron}]
set core_side [expr {$die_side - 2.0 * [lindex $::env(CORE_MARGIN) 0]}]

if {$core_side > 0} {
  set utilization [expr {100.0 * $design_area / ($core_side * $core_side)}]
  if {$utilization < $::env(CORE_UTILIZATION)} {
    puts [format "THB_FLOORPLAN %d ports need a %.1f um die side, core utilization %.2f%% in place of %s%%" \
      $pins $die_side $utilization $::env(CORE_UTILIZATION)]
    set ::env(CORE_UTILIZATION) [format "%.2f" $utilization]
  }
}
