# Runs after extraction in the final report step. Each check writes one line to 6_signoff.rpt,
# and the pnr target fails on any line that is not marked ok.
# the flow sources this file inside a procedure, so the summary is kept in global variables
global summary failed
set summary [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set failed 0

proc record {name value pass} {
  global summary failed
  if {$value eq ""} {
    set value "none"
    set pass 0
  }
  if {!$pass} {
    incr failed
  }
  puts $summary [format "%-28s %12s  %s" $name $value [expr {$pass ? "ok" : "FAIL"}]]
}

proc record_slack {name slack} {
  if {$slack eq ""} {
    record $name "" 0
  } else {
    record $name [format "%.2f" $slack] [expr {$slack >= 0}]
  }
}

# a path group that has no path at all fails, because the check could not run
proc worst_path_slack {delay corner args} {
  set worst ""
  foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 {*}$args] {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

# worst ends at each corner
foreach corner $::env(CORNERS) {
  set report $::env(REPORTS_DIR)/6_corner_$corner.rpt
  report_checks -corner $corner -path_delay max -format end -group_path_count 10 > $report
  report_checks -corner $corner -path_delay min -format end -group_path_count 10 >> $report
  report_checks -corner $corner -path_delay max -group_path_count 3 >> $report

  record_slack "setup $corner" [worst_slack -max -corner $corner]
  record_slack "hold $corner" [worst_slack -min -corner $corner]
}

# ports, against their budgets in the constraints
foreach corner $::env(CORNERS) {
  set report $::env(REPORTS_DIR)/6_ports_$corner.rpt
  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  foreach delay {max min} {
    set check [expr {$delay eq "max" ? "setup" : "hold"}]
    report_checks -corner $corner -path_delay $delay -from $inputs -format end -group_path_count 3 >> $report
    report_checks -corner $corner -path_delay $delay -to $outputs -format end -group_path_count 3 >> $report
    record_slack "$check $corner inputs" [worst_path_slack $delay $corner -from $inputs]
    record_slack "$check $corner outputs" [worst_path_slack $delay $corner -to $outputs]
  }
}

# reset release
# the clear pins are timed only once the hook before clock tree synthesis has taken their
# exception off, so a corner without a recovery or removal path fails
set clears [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  record_slack "recovery $corner" [worst_path_slack max $corner -to $clears]
  record_slack "removal $corner" [worst_path_slack min $corner -to $clears]
}

# wiring: every signal net with two or more pins carries wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
record "unrouted nets" $unrouted [expr {$unrouted == 0}]

# design rules of the routed database, checked again apart from the router's own report
drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt -marker_name signoff
set markers [[ord::get_db_block] findMarkerCategory signoff]
if {$markers eq "NULL"} {
  record "design rule violations" "" 0
} else {
  set violations [$markers getMarkerCount]
  record "design rule violations" $violations [expr {$violations == 0}]
}

puts $summary "layout checks failed: $failed"
close $summary
