# SLACK PER CORNER
set report_file [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set wns [worst_slack $side -corner $corner]
    set tns [total_negative_slack $side -corner $corner]
    puts $report_file [format "slack %s %s wns %.4f tns %.4f" $corner $check $wns $tns]
  }
}

# UNROUTED SIGNAL NETS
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
puts $report_file "unrouted_nets $unrouted"
close $report_file
