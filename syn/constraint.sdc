# 360 MHz, ASAP7 units are picoseconds
set clk_period 2778
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORT BUDGETS
# A third of the period outside the block, and a hold floor. Every port but
# the clock has both.
set other_ports [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {$clk_period * 0.33}] $other_ports
set_input_delay -clock clk -min 20 $other_ports
set_output_delay -clock clk -max [expr {$clk_period * 0.33}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# RESET
# At the top, rst_n goes straight to the reset synchronizer's asynchronous
# pins, so it is not timed. A unit's rst_n is the synchronizer's flop output,
# so it is timed there like any other input.
if { [current_design] == "ayb_top" } {
  set_false_path -from [get_ports rst_n]
}
