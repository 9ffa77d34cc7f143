# ==============================================================================
# signoff.tcl : routed slack per corner, router faults and open nets
# ==============================================================================

source [file join [file dirname [file normalize [info script]]] route_drc.tcl]
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set failures 0
set report [open $::env(REPORTS_DIR)/signoff.rpt w]

# ------------------------------------------------------------------------------
# Setup and hold slack at every corner
# ------------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set slack [worst_slack $side -corner $corner]
    puts $report [format "%-6s %-3s %10.2f" $check $corner $slack]
    if {$slack < 0} {
      incr failures
    }
  }
}

# ------------------------------------------------------------------------------
# Faults left by the detailed router
# ------------------------------------------------------------------------------
# A report that is missing, cut or in a format not read here leaves no faults
# line but the reason, so the summary fails the unit.
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
set route_log  $::env(LOG_DIR)/5_2_route.log
if {[catch {route_drc_faults $drc_report $route_log} faults]} {
  puts $report "unread_drc $faults"
  incr failures
} else {
  puts $report [format "%-10s %10d" faults $faults]
  if {$faults > 0} {
    incr failures
  }
}

# ------------------------------------------------------------------------------
# Signal nets with two or more pins and no wire
# ------------------------------------------------------------------------------
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] == "NULL"} {
    incr open_nets
    puts $report "open [$net getName]"
  }
}
puts $report [format "%-10s %10d" open_nets $open_nets]
if {$open_nets > 0} {
  incr failures
}

# ------------------------------------------------------------------------------
# Cells and area, without fill and tap cells
# ------------------------------------------------------------------------------
set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($microns * $microns)}]
}
puts $report [format "%-10s %10d" cells $cells]
puts $report [format "%-10s %10.1f" area_um2 $area]

puts $report [expr {$failures == 0 ? "result pass" : "result fail"}]
close $report
