# worst slack at each corner and the signal nets left without wires, for check.py
set report [open $::env(REPORTS_DIR)/6_checks.rpt w]

foreach corner [sta::corners] {
  set name [$corner name]
  puts $report "setup_ws $name [worst_slack -max -corner $name]"
  puts $report "hold_ws $name [worst_slack -min -corner $name]"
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
puts $report "unrouted_nets $unrouted"
close $report
