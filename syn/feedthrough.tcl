# Combinational paths from an input to an output of each layout piece
#
# Such a path takes a share of two port budgets, and layout adds a port buffer
# at each end, so a short one can miss where synthesis showed ample slack.
# Delays run from the driver of the input net to the driver of the output net.

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design asu_top
read_sdc $::env(SDC_FILE)

set units {ingress tracker own alu resp csr sobj dma mon link}

# Properties of pins read only after a full timing update
report_wns

# Leaf driver of a net, or a port of asu_top, or nothing for a constant
proc net_driver { net } {
  set iterator [$net connected_pin_iterator]
  while { [$iterator has_next] } {
    set pin [$iterator next]
    if { [$pin is_top_level_port] } {
      if { [get_property $pin direction] eq "input" } {
        return $pin
      }
    } elseif { ![get_property $pin is_hierarchical] && [get_property $pin direction] eq "output" } {
      return $pin
    }
  }
  return {}
}

proc port_base { name } {
  regexp {^([^\[]+)} $name -> base
  return $base
}

# Delay inside the piece on the worst path through a pair of ports, from the
# driver of the input net to the driver of the output net. A path counts only
# where it enters the piece at a load of an input bit and stays inside up to
# an output bit's driver, and the result is empty when no path does.
proc inside_delay { inputs outputs prefix } {
  set loads [dict create]
  foreach input $inputs {
    set iterator [[get_nets -of_objects $input] connected_pin_iterator]
    while { [$iterator has_next] } {
      dict set loads [get_full_name [$iterator next]] 1
    }
  }
  set drivers [dict create]
  foreach output $outputs {
    dict set drivers [get_full_name [net_driver [get_nets -of_objects $output]]] 1
  }
  set worst {}
  foreach path [find_timing_paths -through $inputs -through $outputs -path_delay max \
                  -unconstrained -group_path_count 100000 -endpoint_path_count 1] {
    set before {}
    set entry {}
    foreach point [get_property $path points] {
      set name [get_full_name [get_property $point pin]]
      set arrival [get_property $point arrival]
      if { ![string equal -length [string length $prefix] $prefix $name] } {
        set before $arrival
        set entry {}
        continue
      }
      if { $entry eq "" } {
        set entry $name
      }
      if { [dict exists $drivers $name] } {
        if { $before ne "" && [dict exists $loads $entry] } {
          set delay [expr {$arrival - $before}]
          if { $worst eq "" || $delay > $worst } {
            set worst $delay
          }
        }
        break
      }
    }
  }
  return $worst
}

set rows {}
set pieces 0
set pairs_total 0

foreach unit $units {
  set instance u_$unit
  set prefix $instance/
  set inputs {}
  set drivers [dict create]
  set wires {}

  foreach pin [get_pins $instance/*] {
    set name [string range [get_full_name $pin] [string length $prefix] end]
    if { $name in {clk_i rst_ni} } {
      continue
    }
    if { [get_property $pin direction] eq "input" } {
      lappend inputs $pin
      continue
    }

    # An output driven from outside the piece is a wire from one of its inputs
    set driver [net_driver [get_nets -of_objects $pin]]
    if { $driver eq "" } {
      continue
    }
    set driver_name [get_full_name $driver]
    if { [string equal -length [string length $prefix] $prefix $driver_name] } {
      dict lappend drivers $driver_name $pin
    } else {
      lappend wires $pin
    }
  }

  # Bit pairs, grouped by port
  set groups [dict create]
  foreach input $inputs {
    set input_name [string range [get_full_name $input] [string length $prefix] end]
    foreach pin [get_fanout -from $input -flat] {
      set name [get_full_name $pin]
      if { [dict exists $drivers $name] } {
        foreach output [dict get $drivers $name] {
          set output_name [string range [get_full_name $output] [string length $prefix] end]
          dict lappend groups [list [port_base $input_name] [port_base $output_name]] \
            [list $input $output]
        }
      }
    }
  }
  foreach output $wires {
    set net [get_nets -of_objects $output]
    set output_name [string range [get_full_name $output] [string length $prefix] end]
    foreach input $inputs {
      if { [get_nets -of_objects $input] eq $net } {
        set input_name [string range [get_full_name $input] [string length $prefix] end]
        dict lappend groups [list [port_base $input_name] [port_base $output_name] wire] \
          [list $input $output]
      }
    }
  }

  puts "$instance: [llength $inputs] inputs, [dict size $groups] port pairs"

  # Worst delay of each port pair
  dict for {key pairs} $groups {
    lassign $key input_port output_port wire
    if { $wire ne "" } {
      set delay 0.0
    } else {
      set delay [inside_delay [lsort -unique [lmap pair $pairs {lindex $pair 0}]] \
                   [lsort -unique [lmap pair $pairs {lindex $pair 1}]] $prefix]
    }
    if { $delay eq "" } {
      set delay -1
    }
    lappend rows [list asu_$unit $input_port $output_port [llength $pairs] $delay]
    incr pairs_total [llength $pairs]
  }
  incr pieces
}

# Table, longest delay first. A pair whose paths all leave the piece between
# its ports shows no delay.
set out [open $::env(FEEDTHROUGH) w]
puts $out [format "%-12s %-24s %-24s %5s %9s" piece input output bits delay_ps]
foreach row [lsort -index 4 -real -decreasing $rows] {
  lassign $row piece input output count delay
  set shown [expr {$delay < 0 ? "-" : [format "%.1f" $delay]}]
  puts $out [format "%-12s %-24s %-24s %5d %9s" $piece $input $output $count $shown]
}
puts $out "$pieces pieces, [llength $rows] port pairs, $pairs_total bit pairs"
close $out
