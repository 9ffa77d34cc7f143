# ==============================================================================
# route_drc.tcl : router DRC report checked against the route log
# ==============================================================================

# The router leaves an empty report after a clean route, so an empty file alone
# cannot tell a clean route from a report that was cut or never written. The
# report is therefore read line by line, and its count must equal the last
# violation count of a route that the log shows complete.

# ------------------------------------------------------------------------------
# Violations listed in the report
# ------------------------------------------------------------------------------
proc route_drc_listed {path} {
  if {![file isfile $path]} {
    error "no router DRC report $path"
  }
  set channel [open $path]
  set text [read $channel]
  close $channel
  if {$text eq ""} {
    return 0
  }
  if {[string index $text end] ne "\n"} {
    error "$path ends inside a line"
  }

  set number    {-?[0-9]+(\.[0-9]+)?}
  set point     "\\(\\s*$number\\s*,\\s*$number\\s*\\)"
  set bbox_line "^\\s+bbox = $point - $point on Layer \\S+\$"
  set listed 0
  set expect type
  set line_number 0
  foreach line [split [string range $text 0 end-1] "\n"] {
    incr line_number
    if {$expect eq "type" && [regexp {^violation type: \S} $line]} {
      set expect srcs
    } elseif {$expect eq "srcs" && [regexp {^\s+srcs:} $line]} {
      set expect bbox
    } elseif {$expect eq "bbox" && [regexp $bbox_line $line]} {
      incr listed
      set expect type
    } else {
      error "$path line $line_number is not the $expect line of a violation: $line"
    }
  }
  if {$expect ne "type"} {
    error "$path ends inside a violation"
  }
  return $listed
}

# ------------------------------------------------------------------------------
# Last violation count of a completed route in the log
# ------------------------------------------------------------------------------
proc route_drc_logged {path} {
  if {![file isfile $path]} {
    error "no route log $path"
  }
  set channel [open $path]
  set text [read $channel]
  close $channel

  # A count only stands once the route that printed it has completed
  set count ""
  set complete 0
  foreach line [split $text "\n"] {
    if {[regexp {\[INFO DRT-0194\] Start detail routing} $line]} {
      set count ""
      set complete 0
    } elseif {[regexp {\[INFO DRT-0199\]\s+Number of violations = ([0-9]+)\.} $line -> found]} {
      set count $found
      set complete 0
    } elseif {[regexp {\[INFO DRT-0198\] Complete detail routing} $line]} {
      set complete 1
    }
  }
  if {$count eq "" || !$complete} {
    error "$path has no violation count of a completed route"
  }
  return $count
}

# ------------------------------------------------------------------------------
# Faults of the route, or an error naming what could not be read
# ------------------------------------------------------------------------------
proc route_drc_faults {report_path log_path} {
  set listed [route_drc_listed $report_path]
  set logged [route_drc_logged $log_path]
  if {$listed != $logged} {
    error "$report_path lists $listed violations, the route log $logged"
  }
  return $listed
}

# ------------------------------------------------------------------------------
# Alone: tclsh route_drc.tcl REPORT LOG
# ------------------------------------------------------------------------------
# Prints the line that the sign-off report would hold, and exits 0 when clean,
# 1 with faults and 2 when the report or the log could not be read.
if {[info exists ::argv0] && [file tail $::argv0] eq "route_drc.tcl"} {
  if {[llength $::argv] != 2} {
    puts stderr "usage: tclsh route_drc.tcl REPORT LOG"
    exit 2
  }
  if {[catch {route_drc_faults {*}$::argv} faults]} {
    puts "unread_drc $faults"
    exit 2
  }
  puts [format "%-10s %10d" faults $faults]
  exit [expr {$faults > 0}]
}
