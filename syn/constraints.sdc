# 333 MHz controller clock; ASAP7 works in picoseconds
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# Ports other than the clock and the asynchronous resets
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n por_n}]]
set_input_delay  -max [expr {0.30 * $clk_period}] -clock clk $data_inputs
set_input_delay  -min [expr {0.05 * $clk_period}] -clock clk $data_inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min [expr {0.00 * $clk_period}] -clock clk [all_outputs]

# The resets are asynchronous into synchronizers, so they are not timed
set_false_path -from [get_ports {rst_n por_n}]

# Before placement the synchronized reset drives every flop through an unbuffered
# net, so syn/sta.tcl times data pins only (no recovery or removal checks)
