# MACRO PLACEMENT OF THE COVARIANCE ESTIMATOR
# The RAM macros have every pin on one long edge. Twelve of them stand in two
# columns along the west and east die edges with that edge facing the die edge,
# so their read data reaches the output pins across a channel of their own and
# no two pin edges face each other. The core between the columns stays free of
# macros for the register clock tree. RAM 0 faces the MAC block's data pins
# across a wide channel at the south edge.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_lx [expr { double([$core xMin]) / $dbu }]
set core_ly [expr { double([$core yMin]) / $dbu }]
set core_ux [expr { double([$core xMax]) / $dbu }]
set core_uy [expr { double([$core yMax]) / $dbu }]

set ram_master [[ord::get_db] findMaster fakeram7_64x256]
set ram_width [expr { double([$ram_master getWidth]) / $dbu }]
set ram_height [expr { double([$ram_master getHeight]) / $dbu }]

set edge_channel 15.0   ;# die edge to RAM pin edge
set end_gap 4.8         ;# core edge to the first and last RAM of a column
set mac_channel 30.0    ;# MAC data pins to RAM 0 pin edge

# Macro origins are snapped so that the RAM pins sit on M4 tracks and the
# blocks' own tracks match the parent's.
proc snap { value pitch } {
  return [expr { round($value / $pitch) * $pitch }]
}

proc place_ram { index x y orientation } {
  place_macro -macro_name "g_ram\\\[$index\\\].u_ram/g_fakeram_64x256.u_macro" \
    -location [list [format %.3f $x] [format %.3f $y]] -orientation $orientation
}

# RAM COLUMNS
set west_x [snap [expr { $core_lx + $edge_channel }] 0.054]
set east_x [snap [expr { $core_ux - $edge_channel - $ram_width }] 0.054]
set first_y [snap [expr { $core_ly + $end_gap }] 0.048]
set last_y [expr { $core_uy - $end_gap - $ram_height }]
set pitch_y [expr { floor(($last_y - $first_y) / 5 / 0.048) * 0.048 }]

for { set row 0 } { $row < 6 } { incr row } {
  set y [expr { $first_y + $row * $pitch_y }]
  place_ram [expr { 1 + $row }] $west_x $y R0
  place_ram [expr { 7 + $row }] $east_x $y MY
}

# MAC BLOCK AND RAM 0
set mac_master [[ord::get_db] findMaster ayb_cov_mac]
set mac_width [expr { double([$mac_master getWidth]) / $dbu }]
set mac_height [expr { double([$mac_master getHeight]) / $dbu }]
set group_width [expr { $mac_width + $mac_channel + $ram_width }]
set mac_x [snap [expr { ($core_lx + $core_ux - $group_width) / 2.0 }] 2.16]
set mac_y [snap [expr { $core_ly + 10.0 }] 2.16]
place_macro -macro_name {g_mac\[0\].u_mac} \
  -location [list [format %.3f $mac_x] [format %.3f $mac_y]] -orientation R0

set ram0_x [snap [expr { $mac_x + $mac_width + $mac_channel }] 0.054]
set ram0_y [snap [expr { $mac_y + ($mac_height - $ram_height) / 2.0 }] 0.048]
place_ram 0 $ram0_x $ram0_y R0

# WINDOW CONTROL BLOCK
set win_master [[ord::get_db] findMaster ayb_cov_win]
set win_size [expr { double([$win_master getWidth]) / $dbu }]
set win_x [snap [expr { ($core_lx + $core_ux - $win_size) / 2.0 }] 2.16]
set win_y [snap [expr { $core_uy - 20.0 - $win_size }] 2.16]
place_macro -macro_name u_win \
  -location [list [format %.3f $win_x] [format %.3f $win_y]] -orientation R0
