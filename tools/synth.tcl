# ==============================================================================
# synth.tcl : gatesyn synthesis with per-group timing reports
# ==============================================================================

set out $env(SYNTH_OUT)
file mkdir $out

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
read_rtl {*}$rtl_options {*}$files

# Registers keep the polarity of the source for the equivalence check
set_design_rules -same_polarity

# Repeated modules are built once each, to bound memory on the full-size build
if {$env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -ports {*}$env(SYNTH_KEEP)
}

foreach sdc $env(SYNTH_SDC) {
  read_sdc $sdc
}

# ------------------------------------------------------------------------------
# Build and write
# ------------------------------------------------------------------------------
synthesize -stages $out/stages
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
