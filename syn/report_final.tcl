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

# Write the libraries that each corner was read with, from the same corner
# settings as the flow's read_liberty
set libs_file [open $::env(REPORTS_DIR)/6_corner_libs.rpt w]
puts $libs_file "corners: $::env(CORNERS)"
foreach corner $::env(CORNERS) {
  set names {}
  foreach lib_file $::env([string toupper $corner]_LIB_FILES) {
    lappend names [file tail $lib_file]
  }
  puts $libs_file "$corner: [join $names]"
}
close $libs_file

# Count the endpoints that no check reaches, other than pins of a constant
set untimed {}
set tied 0
foreach pin [concat [all_registers -data_pins] [all_registers -async_pins] [all_outputs]] {
  if {[get_property $pin slack_max] < 1e20 && [get_property $pin slack_min] < 1e20} {
    continue
  }
  set name [get_full_name $pin]
  if {[string first / $name] < 0} {
    set net [get_nets -quiet $name]
  } else {
    set net [get_nets -quiet -of_objects $pin]
  }
  set driver_cells [get_cells -quiet -of_objects \
    [get_pins -quiet -of_objects $net -filter "direction == output"]]
  if {[llength $driver_cells] == 1 && [string match TIE* [get_property $driver_cells ref_name]]} {
    incr tied
  } else {
    lappend untimed $name
  }
}
set untimed_file [open $::env(REPORTS_DIR)/6_untimed.rpt w]
puts $untimed_file "tied: $tied"
puts $untimed_file "untimed: [llength $untimed]"
foreach name [lrange $untimed 0 49] {
  puts $untimed_file "  $name"
}
close $untimed_file
puts "report_final: [llength $untimed] endpoints untimed, $tied more tied to a constant"

# Write every clock with its kind and sources
set clock_file [open $::env(REPORTS_DIR)/6_clocks.rpt w]
foreach clock [all_clocks] {
  set kind primary
  if {[get_property $clock is_generated]} {
    set kind generated
  }
  set sources {}
  foreach source [get_property $clock sources] {
    lappend sources [get_full_name $source]
  }
  puts $clock_file "clock [get_name $clock] $kind [join $sources]"
}
close $clock_file
puts "report_final: [llength [all_clocks]] clocks"

# Collect the port delays on clk_i of the constraints in force, as write_sdc
# gives them, by port, edge and min or max. A delay given without -min or
# -max sets both to one value, so it counts as neither.
set constraints_name $::env(REPORTS_DIR)/6_constraints.sdc
write_sdc -no_timestamp $constraints_name
set port_delays [dict create]
set unparsed {}
set constraints_file [open $constraints_name r]
while {[gets $constraints_file line] >= 0} {
  if {![regexp {^set_(input|output)_delay } $line -> direction]} {
    continue
  }
  if {![regexp {^(.*)\[get_ports \{([^\}]*)\}\]\s*$} $line -> options names]
      && ![regexp {^(.*)\[get_ports (\S+)\]\s*$} $line -> options names]} {
    lappend unparsed $line
    continue
  }
  if {![regexp {\-clock \[get_clocks \{([^\}]+)\}\]} $options -> clock]
      && ![regexp {\-clock \[get_clocks (\S+)\]} $options -> clock]} {
    lappend unparsed $line
    continue
  }
  if {$clock ne "clk_i"} {
    continue
  }
  set edges {rise fall}
  set bounds {}
  foreach word [regexp -all -inline {\S+} $options] {
    switch -- $word {
      -rise { set edges rise }
      -fall { set edges fall }
      -min { lappend bounds min }
      -max { lappend bounds max }
    }
  }
  foreach name $names {
    foreach edge $edges {
      foreach bound $bounds {
        dict set port_delays $direction $name $edge $bound 1
      }
    }
  }
}
close $constraints_file

# Write for every port but the clocks whether it has a min and a max delay
# on both edges
set data_inputs [lmap port [all_inputs -no_clocks] {get_full_name $port}]
set outputs [lmap port [all_outputs] {get_full_name $port}]
set clock_ports {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name ni $data_inputs} {
    lappend clock_ports $name
  }
}
set delay_file [open $::env(REPORTS_DIR)/6_port_delays.rpt w]
puts $delay_file "inputs: [llength $data_inputs]"
puts $delay_file "outputs: [llength $outputs]"
foreach name $clock_ports {
  puts $delay_file "clock $name"
}
set lacking 0
foreach direction {input output} names [list $data_inputs $outputs] {
  foreach name $names {
    set found {}
    foreach bound {min max} {
      if {[dict exists $port_delays $direction $name rise $bound]
          && [dict exists $port_delays $direction $name fall $bound]} {
        lappend found $bound
      } else {
        lappend found -
      }
    }
    if {"-" in $found} {
      incr lacking
    }
    puts $delay_file "$direction $name [join $found]"
  }
}
foreach line $unparsed {
  puts $delay_file "unparsed: $line"
}
close $delay_file
puts "report_final: [llength $data_inputs] inputs and [llength $outputs] outputs,\
  $lacking without a min or a max delay, [llength $unparsed] delays unparsed"

# Write the worst paths of the wrapper ports at each corner
set wrapper_file $::env(REPORTS_DIR)/6_wrapper_paths.rpt
set wrapper_groups [list \
  [get_ports -quiet wrck_o*] [get_ports -quiet {wso_i* wpo_i*}] \
  [get_ports -quiet {wrstn_o* selectwir_o* shiftwr_o* capturewr_o* updatewr_o* wsi_o* wpi_o* dcmp_o*}]]
close [open $wrapper_file w]
foreach corner $::env(CORNERS) {
  lassign $wrapper_groups clock_ports response_ports strobe_ports
  if {[llength $clock_ports]} {
    report_checks -corner $corner -path_delay min_max -to $clock_ports \
      -format full_clock_expanded >> $wrapper_file
  }
  if {[llength $response_ports]} {
    report_checks -corner $corner -path_delay min_max -from $response_ports \
      -format full_clock_expanded >> $wrapper_file
  }
  if {[llength $strobe_ports]} {
    report_checks -corner $corner -path_delay min_max -to $strobe_ports \
      -format full_clock_expanded >> $wrapper_file
  }
}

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
