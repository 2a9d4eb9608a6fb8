# worst setup and hold ends at each corner, after extraction
foreach corner $::env(CORNERS) {
  set report $::env(REPORTS_DIR)/6_corner_$corner.rpt
  report_checks -corner $corner -path_delay max -format end -group_path_count 10 > $report
  report_checks -corner $corner -path_delay min -format end -group_path_count 10 >> $report
  report_checks -corner $corner -path_delay max -group_path_count 3 >> $report

  # ports
  foreach delay {min max} {
    report_checks -corner $corner -path_delay $delay -from [all_inputs -no_clocks] -format end \
      -group_path_count 3 >> $report
    report_checks -corner $corner -path_delay $delay -to [all_outputs] -format end \
      -group_path_count 3 >> $report
  }
}
