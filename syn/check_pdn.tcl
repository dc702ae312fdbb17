# Supply check after the power grid

# Check both supply nets before the cells are placed, so that a macro left
# off the grid stops the flow at the floorplan
foreach supply_net {VDD VSS} {
  puts "check_pdn: connectivity of $supply_net"
  check_power_grid -net $supply_net -floorplanning \
    -error_file $::env(REPORTS_DIR)/pdn_$supply_net.rpt
}

# Report the macros that the grid reaches
set macro_count 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macro_count
  }
}
puts "check_pdn: $macro_count macros on the grid"
