# 360 MHz, ASAP7 units are picoseconds
set clk_period 2778
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets: a third of the period outside the block, and a hold floor
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {$clk_period * 0.33}] [delete_from_list $non_clock_inputs [get_ports rst_n]]
set_input_delay -clock clk -min 20 [delete_from_list $non_clock_inputs [get_ports rst_n]]
set_output_delay -clock clk -max [expr {$clk_period * 0.33}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# rst_n goes straight to the synchronizer's asynchronous pins
set_false_path -from [get_ports rst_n]
