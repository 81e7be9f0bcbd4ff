# Sign-off figures of one routed layout piece, run inside the flow's environment

source $::env(SCRIPTS_DIR)/load.tcl

# Time the routed piece against the SDC and port budgets of this tree, not
# the flow's copy, so that a piece laid out with an earlier budget file is
# checked against the current one
file copy -force $::env(SDC_FILE) $::env(RESULTS_DIR)/signoff.sdc
load_design 6_final.odb signoff.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no extracted parasitics in $spef"
}
foreach corner $::env(CORNERS) {
  read_spef -corner $corner $spef
}
set_propagated_clock [all_clocks]

# Cells and area, without fill, tap and other physical-only cells
set block [ord::get_db_block]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master isEndCap] } {
    continue
  }
  if { [$master isBlock] } {
    puts "signoff macro [$master getName]"
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
puts [format "signoff cells %d" $cells]
puts [format "signoff area_um2 %.1f" $area]
report_design_area

# Routed nets: every signal net with two or more pins has wires
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}
puts "signoff nets routed $routed unrouted $unrouted"

# Worst slack and total negative slack per corner
proc corner_slack { corner delay } {
  set paths [find_timing_paths -scenes $corner -path_delay $delay -sort_by_slack \
    -group_path_count 1000000 -endpoint_path_count 1]
  if { [llength $paths] == 0 } {
    error "no $delay paths at corner $corner"
  }
  set worst [get_property [lindex $paths 0] slack]
  set total 0.0
  foreach path $paths {
    set slack [get_property $path slack]
    if { $slack < 0 } {
      set total [expr {$total + $slack}]
    }
  }
  return [list $worst $total [llength $paths]]
}

foreach corner $::env(CORNERS) {
  lassign [corner_slack $corner max] setup_worst setup_total setup_paths
  lassign [corner_slack $corner min] hold_worst hold_total hold_paths
  puts [format "signoff corner %s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f endpoints %d" \
    $corner $setup_worst $setup_total $hold_worst $hold_total $setup_paths]
}
# Hold at the ports of the piece that are ports of asu_top, where the outputs
# keep the boundary rule's 50 ps
source $::env(ASU_BUDGETS)
set design $::env(DESIGN_NAME)
if { ![info exists asu_top_ports] || ![dict exists $asu_top_ports $design] } {
  error "$::env(ASU_BUDGETS) does not list which ports of $design are ports of asu_top"
}
set top_inputs {}
set top_outputs {}
foreach port [dict get $asu_top_ports $design] {
  foreach pin [get_ports $port] {
    if { [get_property $pin direction] eq "input" } {
      lappend top_inputs $pin
    } else {
      lappend top_outputs $pin
    }
  }
}

# Ports, ports with a hold path and the worst hold slack of those paths
proc port_hold { corner direction ports } {
  set timed 0
  set worst none
  foreach port $ports {
    set path [lindex [find_timing_paths -scenes $corner -path_delay min -$direction $port -sort_by_slack] 0]
    if { $path eq "" } {
      continue
    }
    incr timed
    set slack [get_property $path slack]
    if { $worst eq "none" || $slack < $worst } {
      set worst $slack
    }
  }
  if { $worst ne "none" } {
    set worst [format %.1f $worst]
  }
  return [list [llength $ports] $timed $worst]
}

foreach corner $::env(CORNERS) {
  lassign [port_hold $corner to $top_outputs] outputs outputs_timed outputs_ws
  lassign [port_hold $corner from $top_inputs] inputs inputs_timed inputs_ws
  puts [format "signoff top_ports %s outputs %d timed %d hold_ws %s inputs %d timed %d hold_ws %s" \
    $corner $outputs $outputs_timed $outputs_ws $inputs $inputs_timed $inputs_ws]
}
puts "signoff done"
