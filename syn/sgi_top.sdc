# Timing constraints of sgi_top, times in ps

current_design sgi_top

set clk_period 3125

# System clock, 320 MHz
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Wrapper clocks
# Each wrck_o comes straight from a flop toggled by clk_i. Its divide is
# programmable from 2 to 16, and only the fastest (2) is timed here.
foreach wrck_port [get_ports wrck_o*] {
  create_generated_clock -name [get_full_name $wrck_port] -source [get_ports clk_i] \
    -divide_by 2 $wrck_port
}

# Port budgets in percent of the clock period
set input_max_pct 40
set input_min_pct 5
set output_max_pct 40
set output_min_pct 0

set input_ports [get_ports {
  rst_ni
  psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*
  m_axi_*_i*
  wso_i* wpo_i*
  occ_ack_i*
  prm_quiesce_ack_i* prm_isolate_ack_i*
}]

set output_ports [get_ports {
  prdata_o* pready_o pslverr_o
  irq_o
  m_axi_*_o*
  wrck_o* wrstn_o* selectwir_o* shiftwr_o* capturewr_o* updatewr_o* wsi_o* wpi_o*
  occ_req_o* occ_pulses_o* occ_spacing_o* occ_los_o*
  prm_quiesce_req_o* prm_isolate_req_o*
}]

set_input_delay -clock clk_i -max [expr {$clk_period * $input_max_pct / 100.0}] $input_ports
set_input_delay -clock clk_i -min [expr {$clk_period * $input_min_pct / 100.0}] $input_ports
set_output_delay -clock clk_i -max [expr {$clk_period * $output_max_pct / 100.0}] $output_ports
set_output_delay -clock clk_i -min [expr {$clk_period * $output_min_pct / 100.0}] $output_ports
