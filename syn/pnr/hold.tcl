# HOLD REPAIR
# The 60 ps clock uncertainty applies to hold as well, so a short path between
# two registers needs buffers. The resizer stops at a buffer limit of a fifth
# of the instances, so hold is repaired again here with a higher limit. Reaching that
# limit too is not an error here, because the final report still fails a
# layout that misses hold.
set hold_margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)]} {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}
if {[catch {repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 60 -verbose} message]} {
  if {![string match "*RSZ-0060*" $message] && ![string match "*Max buffer count*" $message]} {
    error $message
  }
  puts "hold repair stopped at the buffer limit: $message"
}
detailed_placement
check_placement -verbose
