// Lint waivers for the shipped RTL, each with its reason
`verilator_config

// Package constants serve every unit, the testbenches and the reduced build, so no one build uses them all
lint_off -rule UNUSEDPARAM -file "*rtl/asu_pkg.sv"

// The synchronizer chain carries the reset as data into its own flops before it drives every async reset
lint_off -rule SYNCASYNCNET -file "*rtl/asu_rst_sync.sv" -match "*'asu_top.u_rst_sync.sync_q'*"

// The simulation model of the ASAP7 macro is read only to resolve the RAM wrapper and is not shipped
lint_off -file "*dv/models/fakeram_256x128.sv"

// The object engine, waiter pool and monitor unit are not in the top yet, so their response readies stay open
lint_off -rule PINCONNECTEMPTY -file "*rtl/asu_top.sv" -match "*'sobj_ready_o'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/asu_top.sv" -match "*'wake_ready_o'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/asu_top.sv" -match "*'mon_ready_o'"

// Home and internal notices have no consumer until the monitor unit is in the top
lint_off -rule UNUSEDSIGNAL -file "*rtl/asu_top.sv" -match "*'home_notice_valid_i'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/asu_top.sv" -match "*'home_notice_i'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/asu_top.sv" -match "*'int_notice_valid'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/asu_top.sv" -match "*'int_notice_line'"

// The doorbell port is tied off until the DMA unit is in the top
lint_off -rule UNUSEDSIGNAL -file "*rtl/asu_top.sv" -match "*'axi_*'"
