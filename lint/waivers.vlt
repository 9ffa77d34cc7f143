// =============================================================================
// waivers.vlt : Verilator lint waivers
// =============================================================================

`verilator_config

// The package serves every unit and testbench, and a build reads only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/dmd_pkg.sv"
