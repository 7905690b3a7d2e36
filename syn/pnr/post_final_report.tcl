# Sign-off figures by corner

set figures [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  puts $figures [format "corner %s setup worst %.2f total %.2f" $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner]]
  puts $figures [format "corner %s hold worst %.2f total %.2f" $corner \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}
puts $figures [format "skew setup %.2f hold %.2f" [worst_clock_skew -setup] [worst_clock_skew -hold]]
close $figures

# Worst paths
report_checks -path_delay max -corner WC -group_path_count 20 -format end > $::env(REPORTS_DIR)/6_setup_wc.rpt
report_checks -path_delay max -corner WC -fields {slew cap fanout} >> $::env(REPORTS_DIR)/6_setup_wc.rpt
report_checks -path_delay min -corner BC -group_path_count 20 -format end > $::env(REPORTS_DIR)/6_hold_bc.rpt
report_checks -path_delay min -corner BC -fields {slew cap fanout} >> $::env(REPORTS_DIR)/6_hold_bc.rpt
