# Figures for the layout check: the worst paths of each corner and the unrouted signal nets
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -digits 2 \
    > $::env(REPORTS_DIR)/6_timing_${corner}_setup.rpt
  report_checks -path_delay min -corner $corner -digits 2 \
    > $::env(REPORTS_DIR)/6_timing_${corner}_hold.rpt
}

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
set channel [open $::env(REPORTS_DIR)/6_unrouted.rpt w]
puts $channel "unrouted nets $unrouted"
close $channel
