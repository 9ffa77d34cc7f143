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
# These are the worst late and early checks of every kind, so they include the
# recovery and removal checks reported on their own below.
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set slack [worst_slack $side -corner $corner]
    puts $report [format "%-8s %-3s %10.2f" $check $corner $slack]
    if {$slack < 0} {
      incr failures
    }
  }
}

# ------------------------------------------------------------------------------
# Recovery and removal at the asynchronous clears
# ------------------------------------------------------------------------------
# Set and clear pins tied to a constant have no check. Every other one must be
# timed, because a clear with an infinite slack means a cut reset. A unit with
# no clear at all (a delay line in flops) reports none in place of a slack.
set clears {}
set tied 0
foreach pin [all_registers -async_pins] {
  if {[sta::pin_sim_logic_value $pin] in {0 1}} {
    incr tied
  } else {
    lappend clears $pin
  }
}

set untimed 0
foreach pin $clears {
  foreach property {slack_max slack_min} {
    set slack [get_property $pin $property]
    if {![string is double -strict $slack] || !(abs($slack) < 1e20)} {
      incr untimed
      break
    }
  }
}
puts $report [format "%-14s %10d" clears [llength $clears]]
puts $report [format "%-14s %10d" tied_clears $tied]
puts $report [format "%-14s %10d" untimed_clears $untimed]
if {$untimed > 0} {
  incr failures
}

# Worst path of each check
set reset_paths $::env(REPORTS_DIR)/signoff_reset.rpt
close [open $reset_paths w]
foreach corner $::env(CORNERS) {
  foreach {check side} {recovery max removal min} {
    if {[llength $clears] == 0} {
      puts $report [format "%-8s %-3s %10s" $check $corner none]
      continue
    }
    set worst ""
    foreach path [find_timing_paths -to $clears -path_delay $side -corner $corner -group_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      puts $report [format "%-8s %-3s %10s" $check $corner unfound]
      incr failures
      continue
    }
    puts $report [format "%-8s %-3s %10.2f" $check $corner $worst]
    if {$worst < 0} {
      incr failures
    }
    report_checks -to $clears -path_delay $side -corner $corner -group_path_count 1 >> $reset_paths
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
