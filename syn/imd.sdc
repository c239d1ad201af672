# Imst-DSM clock and port constraints

# ASAP7 libraries are in picoseconds
set clock_period 1875.0
set input_max [expr {0.2 * $clock_period}]
set input_min 40.0
set output_max [expr {0.2 * $clock_period}]
set output_min 0.0

# Clock
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
