`verilator_config

// Only the RTL is measured, so the testbench is built without coverage points
coverage_off -file "*dv/*"
