# Keeps I/O pins off the side edges beside a macro

# A macro blocks M1 to M4, so a net that crosses it from west to east has
# only M6. Pins on a left or right edge beside a macro placed near that edge
# all climb to M6 at once, and so we keep them off that stretch of the edge.
set reach_um 15.0
set margin_um 2.0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set die_x0 [expr {[$die xMin] / double($dbu)}]
set die_y0 [expr {[$die yMin] / double($dbu)}]
set die_x1 [expr {[$die xMax] / double($dbu)}]
set die_y1 [expr {[$die yMax] / double($dbu)}]

foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set box [$inst getBBox]
  set x0 [expr {[$box xMin] / double($dbu)}]
  set x1 [expr {[$box xMax] / double($dbu)}]
  set y0 [expr {max([$box yMin] / double($dbu) - $margin_um, $die_y0)}]
  set y1 [expr {min([$box yMax] / double($dbu) + $margin_um, $die_y1)}]
  set span [format "%.3f-%.3f" $y0 $y1]

  if { $x0 - $die_x0 < $reach_um } {
    puts "pin keep-out left:$span beside [$inst getName]"
    exclude_io_pin_region -region left:$span
  }
  if { $die_x1 - $x1 < $reach_um } {
    puts "pin keep-out right:$span beside [$inst getName]"
    exclude_io_pin_region -region right:$span
  }
}
