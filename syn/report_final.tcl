# Checks of the routed block

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Write setup and hold of every corner, one labelled line each
set slack_file [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -$delay -corner $corner]
    puts $slack_file [format "%s %s: %.2f" $corner $check $slack]
    puts [format "report_final: worst %s slack %s %.2f" $check $corner $slack]
  }
}
close $slack_file

# Find the macros and their boxes grown by the placement halo
lassign $::env(SGI_MACRO_HALO) halo_x halo_y
set halo_boxes {}
set cells {}
foreach inst [$block getInsts] {
  set box [$inst getBBox]
  if {[[$inst getMaster] isBlock]} {
    lappend halo_boxes [list \
      [expr {[$box xMin] - round($halo_x * $dbu)}] [expr {[$box yMin] - round($halo_y * $dbu)}] \
      [expr {[$box xMax] + round($halo_x * $dbu)}] [expr {[$box yMax] + round($halo_y * $dbu)}]]
  } else {
    lappend cells [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
  }
}

# Count the cells that reach into a halo
set intruders 0
foreach halo $halo_boxes {
  lassign $halo halo_xl halo_yl halo_xh halo_yh
  foreach cell $cells {
    lassign $cell cell_xl cell_yl cell_xh cell_yh
    if {$cell_xl < $halo_xh && $cell_xh > $halo_xl && $cell_yl < $halo_yh && $cell_yh > $halo_yl} {
      incr intruders
    }
  }
}
set halo_file [open $::env(REPORTS_DIR)/6_macro_halo.rpt w]
puts $halo_file "macros: [llength $halo_boxes]"
puts $halo_file "halo: $halo_x $halo_y"
puts $halo_file "cells in halos: $intruders"
close $halo_file
puts "report_final: [llength $halo_boxes] macros, $intruders cells inside their halos"
