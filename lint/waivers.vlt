// =============================================================================
// waivers.vlt : Verilator lint waivers
// =============================================================================

`verilator_config

// The package serves every unit and testbench, and a build reads only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/dmd_pkg.sv"

// The last synchronizer stage is the design's asynchronous reset, and the
// stage before it loads it as data, which is what a reset synchronizer does
lint_off -rule SYNCASYNCNET -file "*rtl/dmd_rst_sync.sv"
