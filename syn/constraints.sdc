# One 533 MHz clock for the whole instance, times in ps

# The flow hands abc the period it finds on a line "set clk_period", so keep that name
set clk_period 1876

create_clock -name clk -period $clk_period [get_ports clk_i]

# Other blocks of the cluster get a fifth of the period at each port, and their
# outputs change no earlier than 50 ps after the edge.
set io_max_delay [expr {0.2 * $clk_period}]
set io_min_delay 50
set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $io_max_delay $data_inputs
set_input_delay  -clock clk -min $io_min_delay $data_inputs
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $io_min_delay [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
