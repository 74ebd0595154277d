# PIN REGIONS OF THE COVARIANCE ESTIMATOR
# The read data of each RAM column leaves on the die edge that its pin edges
# face, and that of RAM 0 on the south edge below it. Every other port is kept
# on the north edge between the columns, so that the flops loaded from the
# ports are never placed in a channel behind a RAM column, where the clock
# tree reaches them only around the macros.
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set die_ux [expr { double([$die xMax]) / $dbu }]
set column_margin 40.0

set west_pins {}
set east_pins {}
set south_pins {}
set north_pins {}
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if { [$bterm getSigType] in {POWER GROUND} || $name == "clk" } {
    continue
  }
  if { [regexp {^cov_rd_data\[([0-9]+)\]$} $name -> bit] } {
    set ram [expr { $bit / 256 }]
    if { $ram == 0 } {
      lappend south_pins $name
    } elseif { $ram <= 6 } {
      lappend west_pins $name
    } else {
      lappend east_pins $name
    }
  } else {
    lappend north_pins $name
  }
}

set_io_pin_constraint -pin_names $west_pins -region left:*
set_io_pin_constraint -pin_names $east_pins -region right:*
set_io_pin_constraint -pin_names $south_pins -region bottom:*
set_io_pin_constraint -pin_names $north_pins \
  -region top:[format %.3f $column_margin]-[format %.3f [expr { $die_ux - $column_margin }]]
puts "Pin regions: [llength $west_pins] west, [llength $east_pins] east,\
  [llength $south_pins] south, [llength $north_pins] north"
