# Timing constraints of the laid-out blocks, times in ps

set clk_period 3125

# System clock, 320 MHz
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Wrapper clocks
# Each WRCK output (wrck_o of sgi_top and sgi_chan) comes straight from a
# flop toggled by clk_i. Its divide is programmable from 2 to 16, and only
# the fastest (2) is timed here.
foreach wrck_port [get_ports -quiet wrck_o*] {
  create_generated_clock -name [get_full_name $wrck_port] -source [get_ports clk_i] \
    -divide_by 2 $wrck_port
}

# Port budgets in percent of the clock period
set input_max_pct 40
set input_min_pct 5
set output_max_pct 40
set output_min_pct 0

# Every port but the clock, so that each block is constrained whole
set input_ports [all_inputs -no_clocks]
set output_ports [all_outputs]

set_input_delay -clock clk_i -max [expr {$clk_period * $input_max_pct / 100.0}] $input_ports
set_input_delay -clock clk_i -min [expr {$clk_period * $input_min_pct / 100.0}] $input_ports
set_output_delay -clock clk_i -max [expr {$clk_period * $output_max_pct / 100.0}] $output_ports
set_output_delay -clock clk_i -min [expr {$clk_period * $output_min_pct / 100.0}] $output_ports
