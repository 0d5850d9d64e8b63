set report_dir $::env(REPORTS_DIR)

# SLACK BY CORNER
set figures [open $report_dir/6_signoff.txt w]
foreach corner $::env(CORNERS) {
  puts $figures [format "setup_slack %s %.3f" $corner [worst_slack -max -corner $corner]]
  puts $figures [format "hold_slack %s %.3f" $corner [worst_slack -min -corner $corner]]
  report_checks -path_delay max -corner $corner -group_path_count 10 -format end \
    > $report_dir/6_setup_$corner.txt
  report_checks -path_delay min -corner $corner -group_path_count 10 -format end \
    > $report_dir/6_hold_$corner.txt
  report_checks -path_delay max -corner $corner -fields {fanout cap slew} \
    > $report_dir/6_setup_path_$corner.txt
}

# ROUTED NETS
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $figures "signal_nets $signal_nets"
puts $figures "unrouted_nets $unrouted_nets"
close $figures
