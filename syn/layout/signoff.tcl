# WORST SLACK BY CORNER
set corner_report $::env(REPORTS_DIR)/6_corners.rpt
close [open $corner_report w]
foreach corner $::env(CORNERS) {
  set channel [open $corner_report a]
  puts $channel "corner $corner"
  close $channel
  report_checks -path_delay max -scenes $corner -format slack_only -digits 3 >> $corner_report
  report_checks -path_delay min -scenes $corner -format slack_only -digits 3 >> $corner_report
  report_checks -path_delay min_max -scenes $corner -format end -digits 3 >> $corner_report
}

# ROUTING STATE
# A signal net with two or more pins and no wire is counted as unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set channel [open $corner_report a]
puts $channel "routed [design_is_routed -verbose]"
puts $channel "unrouted nets $unrouted"
close $channel
