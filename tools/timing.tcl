# ==============================================================================
# timing.tcl : gatesyn timing of assembled part netlists
# ==============================================================================

set out $env(SYNTH_OUT)
file mkdir $out

# ------------------------------------------------------------------------------
# Libraries and netlists, timed as written
# ------------------------------------------------------------------------------
foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
set_thread_count $env(SYNTH_THREADS)

read_verilog {*}$env(SYNTH_NETLISTS)
link_design -as_written $env(SYNTH_TOP)

foreach sdc $env(SYNTH_SDC) {
  read_sdc $sdc
}

# ------------------------------------------------------------------------------
# Reports
# ------------------------------------------------------------------------------
report_results > $out/results.rpt
report_checks -path_count 1 > $out/worst_path.rpt
report_checks -group_count $env(SYNTH_ENDPOINTS) -format end > $out/endpoints.rpt

# The vector port's context and tone through the ingress slot table into the
# registers that block the slot after a two-slot vector
report_checks -path_count 1 -from [get_ports {vec_tuser[*]}] \
  -to [get_pins {u_vin.slot_busy_q*/D u_vin.open_q*/D u_vin.s1_two_slot_q*/D}] > $out/slot_path.rpt
