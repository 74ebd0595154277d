# 360 MHz, ASAP7 units are picoseconds
set clk_period 2778
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORT REFERENCE
# Every port of a unit faces a flop of a neighbouring unit on the same balanced
# clock tree, and the block's own ports face logic on the same clock. Port delays
# are therefore taken from the clock as it reaches the first flop of this
# module (-reference_pin), so that after clock tree synthesis they carry the
# tree's insertion delay instead of starting at the ideal edge. Before the tree
# exists the clock is ideal and the reference adds nothing.
# We keep the reference pin rather than a virtual clock whose latency is the
# measured insertion delay. The flow's write_sdc carries the pin through clock
# tree synthesis, routing and the final report, where it follows each corner's
# own tree, while a virtual clock would need the delay of every run and corner
# entered by hand.
set port_reference {}
foreach clock_pin [all_registers -edge_triggered -clock_pins] {
  if { [string match "*DFF*" [get_property [get_cells -of_objects $clock_pin] ref_name]] } {
    set port_reference $clock_pin
    break
  }
}
if { $port_reference == {} } {
  error "no flop to reference the port delays to"
}

# PORT BUDGETS
# A third of the period outside the block, and a hold floor. Every port but
# the clock has both.
set other_ports [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {$clk_period * 0.33}] \
  -reference_pin $port_reference $other_ports
set_input_delay -clock clk -min 20 -reference_pin $port_reference $other_ports
set_output_delay -clock clk -max [expr {$clk_period * 0.33}] \
  -reference_pin $port_reference [all_outputs]
set_output_delay -clock clk -min 20 -reference_pin $port_reference [all_outputs]

# RESET
# At the top, rst_n goes straight to the reset synchronizer's asynchronous
# pins, so it is not timed. A unit's rst_n is the synchronizer's flop output,
# so it is timed there like any other input.
if { [current_design] == "ayb_top" } {
  set_false_path -from [get_ports rst_n]
}
