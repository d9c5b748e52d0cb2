# Block constraints, one 425 MHz clock on ASAP7 (units are ps)

# The flow reads the synthesis clock period from the clk_period line.
set clk_period 2353
set clk_port [get_ports clk]

create_clock -name clk -period $clk_period $clk_port

# Neighbouring blocks are registered at their ports. Reset is synchronous, so
# rst_n is timed like any other data input.
set data_inputs [all_inputs -no_clocks]
set input_delay_max [expr {0.30 * $clk_period}]
set input_delay_min [expr {0.05 * $clk_period}]
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min [expr {0.05 * $clk_period}]

# Time the ports from the clock pin of one register of the block, because the
# neighbours' registers are on the same clock tree. Against the clock port an
# input flop behind the tree would miss hold by its whole insertion delay. Before
# clock-tree synthesis the clock is ideal and the reference adds nothing.
set port_reference {}
set register_clocks [all_registers -edge_triggered -clock_pins]
if { [llength $register_clocks] > 0 } {
  set port_reference [list -reference_pin [lindex $register_clocks 0]]
}

set_input_delay -clock clk {*}$port_reference -max $input_delay_max $data_inputs
set_input_delay -clock clk {*}$port_reference -min $input_delay_min $data_inputs
set_output_delay -clock clk {*}$port_reference -max $output_delay_max [all_outputs]
set_output_delay -clock clk {*}$port_reference -min $output_delay_min [all_outputs]
