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

# Boundary rule of the cluster
#
# Other blocks of the cluster get a fifth of the period at each port, and
# their outputs change no earlier than 50 ps after the edge. The same holds
# for asu_top, so its outputs must not change before 50 ps either, which is a
# minimum output delay of -50 ps.
set io_max_delay [expr {0.2 * $clk_period}]
set io_min_delay 50

if { $design eq "asu_top" } {
  set_input_delay  -clock clk -max $io_max_delay $data_inputs
  set_input_delay  -clock clk -min $io_min_delay $data_inputs
  set_output_delay -clock clk -max $io_max_delay [all_outputs]
  set_output_delay -clock clk -min [expr {-$io_min_delay}] [all_outputs]
}

# Layout pieces
#
# A piece is one unit of asu_top. Every signal that crosses a unit boundary
# has a boundary time t in syn/budgets.tcl. The driving unit must deliver it
# by t (output delay T - t) and every receiving unit may assume it arrives at
# t (input delay t), so a path through any chain of units fits the period
# once each unit meets its own piece. t cuts the worst path through the
# driver in proportion to its arrival a and the time q still to come after
# it (t = T a / (a + q)), or gives all of the slack to the unit where the
# other end is a port of asu_top, whose budget is fixed above.
#
# For hold, a unit assumes its inputs may change right at the clock edge and
# promises the same of its outputs, except at the ports of asu_top, where it
# keeps the boundary rule's 50 ps. The piece inputs that are inputs of
# asu_top keep the stricter zero. Both count from the piece's clock
# reference below, so the edge of the boundary rule is the edge as the ASU's
# flops see it.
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

  if { ![info exists asu_top_ports] || ![dict exists $asu_top_ports $design] } {
    error "syn/budgets.tcl does not list which ports of $design are ports of asu_top"
  }
  set top_outputs {}
  foreach port [dict get $asu_top_ports $design] {
    set pins [get_ports -quiet $port]
    if { [llength $pins] == 0 } {
      error "asu_top port $port names no port of $design"
    }
    foreach pin $pins {
      if { [get_property $pin direction] eq "output" } {
        lappend top_outputs [get_full_name $pin]
      }
    }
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
        set hold 0
        if { [lsearch -exact $top_outputs [get_full_name $pin]] >= 0 } {
          set hold [expr {-$io_min_delay}]
        }
        set_output_delay -clock clk -reference_pin $reference -min $hold $pin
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
