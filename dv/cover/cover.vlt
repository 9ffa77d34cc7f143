// =============================================================================
// cover.vlt : testbench and macro models left out of coverage
// =============================================================================

`verilator_config

coverage_off -file "dv/tb/*"
coverage_off -file "dv/chk/*"
coverage_off -file "dv/models/*"
