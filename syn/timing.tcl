# Setup timing of the synthesized netlist at the slow corner

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC_FILE)
check_setup -verbose

# The reset tree is not buffered before placement, so we time the clock groups
# (register data pins and outputs) and leave out the recovery checks.
set groups {}
foreach clock [all_clocks] {
  lappend groups [get_name $clock]
}

report_checks -path_delay max -path_group $groups -format full -digits 1 -group_path_count 5
report_checks -path_delay max -path_group $groups -format end -digits 1 -group_path_count 20

set worst [lindex [find_timing_paths -path_delay max -path_group $groups -sort_by_slack] 0]
if { $worst eq "" } {
  puts "error: no constrained setup path found"
  exit 1
}
puts "worst setup slack [format %.1f [get_property $worst slack]] ps"
