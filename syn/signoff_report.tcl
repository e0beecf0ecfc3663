set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# signal nets with two or more pins, and those of them without wires
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "routed nets"
puts $report "nets $nets"
puts $report "unrouted $unrouted"

# worst setup and hold slack of each corner, in ps
puts $report "worst slack"
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set setup [expr {[sta::worst_slack_scene $scene max] * 1e12}]
  set hold [expr {[sta::worst_slack_scene $scene min] * 1e12}]
  puts $report [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}
close $report
