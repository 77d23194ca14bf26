# ARGUMENTS
array set option {
  -top ""
  -filelist ""
  -sdc ""
  -out ""
  -threads 1
  -defines ""
  -params ""
  -libs ""
  -macro_libs ""
  -dont_use ""
  -paths 50
  -stages ""
}
foreach {key value} $argv {
  if {![info exists option($key)]} {
    puts stderr "synth.tcl: unknown option $key"
    exit 2
  }
  set option($key) $value
}
foreach key {-top -filelist -sdc -out -libs} {
  if {$option($key) eq ""} {
    puts stderr "synth.tcl: $key is required"
    exit 2
  }
}
set out $option(-out)
file mkdir $out

# FILE LIST
# Words as the simulators take them: sources, +incdir+, +define+ and nested -f lists.
proc read_filelist {path} {
  global sources includes defines
  set handle [open $path]
  set text [read $handle]
  close $handle
  regsub -all {//[^\n]*} $text "" text
  regsub -all {#[^\n]*} $text "" text
  set words [regexp -all -inline {\S+} $text]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {[string match "+incdir+*" $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} { lappend includes $dir }
      }
    } elseif {[string match "+define+*" $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} { lappend defines $define }
      }
    } elseif {$word eq "-f" || $word eq "-F"} {
      incr index
      set nested [lindex $words $index]
      if {$word eq "-F"} { set nested [file join [file dirname $path] $nested] }
      read_filelist $nested
    } elseif {[string match "-*" $word] || [string match "+*" $word]} {
      puts stderr "synth.tcl: $path: option $word is not taken"
      exit 2
    } else {
      lappend sources $word
    }
  }
}
set sources {}
set includes {}
set defines $option(-defines)
read_filelist $option(-filelist)

# LIBRARIES
foreach library [concat $option(-libs) $option(-macro_libs)] {
  read_liberty $library
}
if {$option(-dont_use) ne ""} {
  set_dont_use -quiet $option(-dont_use)
}

# DESIGN
set read_options [list -top $option(-top)]
foreach dir $includes { lappend read_options -include $dir }
foreach define $defines { lappend read_options -define $define }
foreach param $option(-params) { lappend read_options -parameter $param }
read_rtl {*}$read_options $sources

set_design_rules -same_polarity -keep_macros
set_reset_inputs rst
set_thread_count $option(-threads)
read_sdc $option(-sdc)

# The inner stages guide the equivalence check of this netlist and of its layout.
if {$option(-stages) ne ""} {
  synthesize -stages $option(-stages)
} else {
  synthesize
}

# REPORTS
# The estimate times the netlist with the buffers that layout will add, while
# report_checks times it as written, with wide nets still unbuffered.
report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count $option(-paths) > $out/timing.rpt
report_checks -path_count 1000 -format end > $out/endpoints.rpt
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_memories > $out/memories.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/design_rules.rpt
write_netlist $out/$option(-top).v

# SUMMARY
# A design that misses its clock by the estimate fails the step; the reports stay.
set handle [open $out/estimate.rpt]
set estimate [read $handle]
close $handle
set slacks [regexp -all -inline {slack (-?[0-9.]+)} $estimate]
if {[llength $slacks] == 0} {
  puts stderr "synth.tcl: $out/estimate.rpt names no timed path"
  exit 2
}
set estimate_slack 1e30
foreach {match value} $slacks {
  if {$value < $estimate_slack} { set estimate_slack $value }
}
set handle [open $out/results.rpt]
set results [read $handle]
close $handle
foreach name {cells registers area} {
  if {![regexp -line "^$name (\\S+)" $results match figure($name)]} {
    puts stderr "synth.tcl: $out/results.rpt gives no $name"
    exit 2
  }
}
set handle [open $out/summary.txt w]
puts $handle "top:                           $option(-top) $option(-params)"
puts $handle "clock period:                  [get_property [get_clocks clk] period] ps"
puts $handle "worst slack, layout estimate:  [format %.1f $estimate_slack] ps ($out/estimate.rpt)"
puts $handle "worst slack, unbuffered nets:  [format %.1f [worst_slack -max]] ps ($out/timing.rpt)"
puts $handle "cells:                         $figure(cells), $figure(registers) of them registers"
puts $handle "area:                          $figure(area) um2"
puts $handle "netlist:                       $out/$option(-top).v"
close $handle
if {$estimate_slack < 0} {
  puts stderr "synth.tcl: the clock is missed by [format %.1f [expr {-$estimate_slack}]] ps"
  exit 1
}
