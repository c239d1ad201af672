# Imst-DSM clock and port constraints

# ASAP7 libraries are in picoseconds. The flow hands ABC the value of the first line that sets
# clk_period, so the name must stay.
set clk_period 1875.0
# A unit drives its outputs within 20% of the period and may use its inputs from 30%, so a
# crossing between two units leaves a tenth of the period for the wires and skew between them
set input_max [expr {0.3 * $clk_period}]
set input_min 40.0
set output_max [expr {0.8 * $clk_period}]
set output_min 0.0

# Clock
create_clock -name clk -period $clk_period [get_ports clk]

# Reference every port delay to the clock pin of a register of this unit. In the chip the
# register on the other side of a port is clocked from the same tree, so after clock-tree
# synthesis both ends of a port path see its insertion delay, while a delay against the ideal
# edge failed hold at every input register by that delay. With an ideal clock the pin sits on
# the edge, so timing before the tree is built does not change.
set io_reference [lindex [all_registers -edge_triggered -clock_pins] 0]

# Port delays
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -reference_pin $io_reference -max $input_max $data_inputs
set_input_delay -clock clk -reference_pin $io_reference -min $input_min $data_inputs
set_output_delay -clock clk -reference_pin $io_reference -max $output_max [all_outputs]
set_output_delay -clock clk -reference_pin $io_reference -min $output_min [all_outputs]
