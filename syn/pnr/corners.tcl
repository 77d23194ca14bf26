# CORNER REPORT
# The flow's own report gives one worst slack over both corners, so each
# corner and the routing status are written to 6_corners.rpt for the summary.
set handle [open $::env(REPORTS_DIR)/6_corners.rpt w]

# CLOCKS
foreach clock [all_clocks] {
  puts $handle [format "clock %s period %.3f" [get_property $clock name] [get_property $clock period]]
}

# SLACK
# Three decimals, so that a slack a few femtoseconds below zero keeps its sign.
foreach corner $::env(CORNERS) {
  puts $handle [format "corner %s setup %.3f" $corner [worst_slack -max -corner $corner]]
  puts $handle [format "corner %s hold %.3f" $corner [worst_slack -min -corner $corner]]
}

# CONSTRAINTS
# Every endpoint must be timed and every port must have its delays, or the
# slacks above leave paths out.
sta::redirect_string_begin
check_setup -unconstrained_endpoints -no_clock -no_input_delay -no_output_delay \
  -multiple_clock -loops -generated_clocks
set findings [sta::redirect_string_end]
set unconstrained 0
foreach line [split $findings "\n"] {
  if {[regexp {^Warning: There (are|is) } $line]} {
    puts $handle "constraint finding $line"
    incr unconstrained
  }
}
puts $handle "constraint findings $unconstrained"

# UNROUTED NETS
# Every net but power and ground with two or more pins needs a wire, clock
# nets included.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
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
puts $handle "design routed [design_is_routed]"

close $handle
