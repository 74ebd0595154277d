# 360 MHz, ASAP7 units are picoseconds
set clk_period 2778
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets: a third of the period outside the block, and a hold floor
set reset_ports [get_ports -quiet rst_n]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
if { [llength $reset_ports] > 0 } {
  set data_inputs [delete_from_list $data_inputs $reset_ports]
}
set_input_delay -clock clk -max [expr {$clk_period * 0.33}] $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max [expr {$clk_period * 0.33}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# rst_n goes straight to the synchronizer's asynchronous pins
if { [llength $reset_ports] > 0 } {
  set_false_path -from $reset_ports
}
