// Lint waivers for the shipped RTL, each with its reason
`verilator_config

// Package constants serve every unit, the testbenches and the reduced build, so no one build uses them all
lint_off -rule UNUSEDPARAM -file "*rtl/asu_pkg.sv"

// The synchronizer chain carries the reset as data into its own flops before it drives every async reset
lint_off -rule SYNCASYNCNET -file "*rtl/asu_rst_sync.sv" -match "*'asu_top.u_rst_sync.sync_q'*"

// The simulation model of the ASAP7 macro is read only to resolve the RAM wrapper and is not shipped
lint_off -file "*dv/models/fakeram_256x128.sv"
