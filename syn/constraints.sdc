# One 533 MHz clock for asu_top and for every layout piece, times in ps

# The flow hands abc the period it finds on a line "set clk_period", so keep that name
set clk_period 1876

create_clock -name clk -period $clk_period [get_ports clk_i]

set data_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The SDC reader runs each complete command as soon as it has read it, so a
# lone "} else {" would start a new command. We test the design twice instead.
set design [current_design]

# asu_top
#
# Other blocks of the cluster get a fifth of the period at each port, and
# their outputs change no earlier than 50 ps after the edge.
if { $design eq "asu_top" } {
  set io_max_delay [expr {0.2 * $clk_period}]
  set io_min_delay 50
  set_input_delay  -clock clk -max $io_max_delay $data_inputs
  set_input_delay  -clock clk -min $io_min_delay $data_inputs
  set_output_delay -clock clk -max $io_max_delay [all_outputs]
  set_output_delay -clock clk -min $io_min_delay [all_outputs]
}

# Layout pieces
#
# A piece is one unit of asu_top. Every signal that crosses a unit boundary
# has a boundary time t in syn/budgets.tcl. The driving unit must deliver it
# by t (output delay T - t) and every receiving unit may assume it arrives at
# t (input delay t), so a path through any chain of units fits the period
# once each unit meets its own piece. t splits the slack that make synth
# reports for the full instance in half, or gives all of it to the unit where
# the other end is a port of asu_top, whose budget is fixed above. For hold,
# a unit assumes its inputs may change right at the clock edge and promises
# nothing more of its outputs.
#
# The port delays count from the clock at the piece's first register rather
# than from the clock port. In the assembled block the unit at the other end
# sits on the same clock tree, so its flops launch and capture with about the
# latency that this piece's own tree has at each corner. Timed from the clock
# port, every input would instead need the whole tree latency in hold buffers.
if { $design ne "asu_top" } {
  if { ![info exists ::env(ASU_BUDGETS)] || ![file readable $::env(ASU_BUDGETS)] } {
    error "no port budgets for $design: ASU_BUDGETS is not set or not readable"
  }
  source $::env(ASU_BUDGETS)
  if { ![dict exists $asu_budgets $design] } {
    error "syn/budgets.tcl has no budgets for $design"
  }

  set reference [lindex [all_registers -clock_pins -edge_triggered] 0]
  if { $reference eq "" } {
    error "$design has no register whose clock pin can time its ports"
  }

  set budgeted {}
  foreach {port time} [dict get $asu_budgets $design] {
    set pins [get_ports -quiet $port]
    if { [llength $pins] == 0 } {
      error "budget for $port names no port of $design"
    }
    foreach pin $pins {
      lappend budgeted [get_full_name $pin]
      if { [get_property $pin direction] eq "input" } {
        set_input_delay -clock clk -reference_pin $reference -max $time $pin
        set_input_delay -clock clk -reference_pin $reference -min 0 $pin
      } else {
        set_output_delay -clock clk -reference_pin $reference -max [expr {$clk_period - $time}] $pin
        set_output_delay -clock clk -reference_pin $reference -min 0 $pin
      }
    }
  }

  # Every data port needs a budget
  foreach pin [concat $data_inputs [all_outputs]] {
    if { [lsearch -exact $budgeted [get_full_name $pin]] < 0 } {
      error "port [get_full_name $pin] of $design has no budget in syn/budgets.tcl"
    }
  }
}
