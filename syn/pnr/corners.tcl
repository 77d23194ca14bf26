# CORNER REPORT
# The flow's own report gives one worst slack over both corners, so each
# corner and the routing status are written to 6_corners.rpt for the summary.
set handle [open $::env(REPORTS_DIR)/6_corners.rpt w]

foreach corner $::env(CORNERS) {
  puts $handle [format "corner %s setup %.2f" $corner [worst_slack -max -corner $corner]]
  puts $handle [format "corner %s hold %.2f" $corner [worst_slack -min -corner $corner]]
}

# UNROUTED NETS
# A signal net with two or more pins and no wire was left unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle "unrouted nets $unrouted"

close $handle
