# ==============================================================================
# synth.tcl : gatesyn synthesis of one part with timing reports
# ==============================================================================

set out $env(SYNTH_OUT)
file mkdir $out

proc env_or {name fallback} {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  return $fallback
}

# ------------------------------------------------------------------------------
# Libraries, macros last since the first sets the time unit
# ------------------------------------------------------------------------------
foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use -quiet $env(SYNTH_DONT_USE)
set_thread_count $env(SYNTH_THREADS)

# ------------------------------------------------------------------------------
# Sources
# ------------------------------------------------------------------------------
set list_file [open $env(SYNTH_FILE_LIST)]
set files [regexp -all -inline {\S+} [read $list_file]]
close $list_file

set rtl_options [list -top $env(SYNTH_TOP)]
foreach define $env(SYNTH_DEFINES) {
  lappend rtl_options -define $define
}
foreach parameter [env_or SYNTH_PARAMETERS ""] {
  lappend rtl_options -parameter $parameter
}
foreach box [env_or SYNTH_BLACKBOXES ""] {
  lappend rtl_options -blackbox $box
}

# A box with parameters is named by them (box__hash), as the reference of the
# equivalence check names it
if {[env_or SYNTH_BOXES_BY_PARAMETERS ""] ne ""} {
  lappend rtl_options -boxes_by_parameters
}

# The word-level reference pairs registers by name, so they keep the names of
# the source and undefined values are fixed in both
set words [env_or SYNTH_WORDS ""]
if {$words ne ""} {
  lappend rtl_options -undefined fixed
}
read_rtl {*}$rtl_options {*}$files
if {$words ne ""} {
  set_register_policy keep
}

# Registers keep the polarity of the source for the equivalence check
set_design_rules -same_polarity

# Repeated modules are built once each, to bound memory on the full-size build
if {[env_or SYNTH_KEEP ""] ne ""} {
  set_keep_hierarchy -ports {*}$env(SYNTH_KEEP)
}

# The constraints read port_budget: "unit" times every port between units
# against a registered driver or receiver in a neighbouring unit
set port_budget [env_or SYNTH_PORT_BUDGET top]
foreach sdc $env(SYNTH_SDC) {
  read_sdc $sdc
}

# ------------------------------------------------------------------------------
# Build and write
# ------------------------------------------------------------------------------
# The sizing aims below the period because gatesyn's own layout estimate is
# kinder than its timing report on long adders and weak buffer trees. Reports
# still time against the full period of the constraints. A register output
# read by 16 or more data pins gets its buffer tree here, not in layout, so
# the netlist timed as written agrees with the synthesis report.
set_layout_estimate -figures [list aim [env_or SYNTH_AIM 0.8] pin_trees 16 hand_over 0]

if {$words ne ""} {
  synthesize -stages $out/stages -words $words
} else {
  synthesize -stages $out/stages
}
write_netlist $out/$env(SYNTH_TOP).v

report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt

# ------------------------------------------------------------------------------
# Worst setup slack per path group
# ------------------------------------------------------------------------------
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set launch [all_registers -clock_pins]
set capture [all_registers -data_pins]
set macros [get_cells -quiet -hierarchical -filter "ref_name =~ fakeregfile*"]
if {[llength $macros] > 0} {
  set launch [concat $launch [get_pins -of_objects $macros -filter "name == rclk"]]
}

set groups [list \
  in2reg  $inputs $capture \
  reg2reg $launch $capture \
  reg2out $launch $outputs \
  in2out  $inputs $outputs]

set report $out/groups.rpt
set channel [open $report w]
close $channel
foreach {group from to} $groups {
  set channel [open $report a]
  puts $channel "== $group"
  close $channel
  report_checks -from $from -to $to -path_count 1 -format end >> $report
}

# Failing paths by start and end point
report_checks -slack_max 0 -group_count 200 -format end > $out/violations.rpt
