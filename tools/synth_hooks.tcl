# Synthesis hooks

# Keep every register in the polarity of the RTL, so that the equivalence
# check can pair stored values with the reference.
set_design_rules -same_polarity

# Report register data pins and outputs only, because the reset net is
# buffered in layout and its recovery paths are timed there.
proc after_synthesis {} {
  set report $::env(REPORTS_DIR)/synth_paths.txt
  set ends [concat [all_registers -data_pins] [all_outputs]]
  report_checks -to $ends -group_count 40 -format end > $report
  report_checks -to $ends -group_count 5 >> $report
}
