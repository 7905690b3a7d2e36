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

# Crossings between the clocks
# Every path between clk and smp_clk carries a maximum delay, so we list each
# crossing endpoint with its worst slack at both corners. The layout report
# fails when this list is missing or empty in either direction.
set crossings [open $::env(REPORTS_DIR)/6_crossings.rpt w]
foreach corner $::env(CORNERS) {
  foreach {launch capture} {clk smp_clk smp_clk clk} {
    set ends [find_timing_paths -from [get_clocks $launch] -to [get_clocks $capture] -path_delay max \
      -corner $corner -group_path_count 1000000 -endpoint_path_count 1 -unconstrained -sort_by_slack]
    foreach end $ends {
      set slack [get_property $end slack]
      if {![string is double -strict $slack] || abs($slack) > 1e20} {
        set slack unconstrained
      } else {
        set slack [format %.2f $slack]
      }
      puts $crossings [format "path %s %s %s %s %s %s" $corner $launch $capture $slack \
        [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]]
    }
    puts $crossings [format "count %s %s %s %d" $corner $launch $capture [llength $ends]]
  }
}
close $crossings
