# Corner slacks and routing state of the finished unit
puts "pnr: writing corner slacks to $::env(PNR_RESULT)"
set out [open $::env(PNR_RESULT) w]

# Time setup and hold at every corner of the flow
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner]
    if {[llength $paths] == 0} {
      puts $out "${check}_slack $corner none"
    } else {
      puts $out "${check}_slack $corner [format %.1f [get_property [lindex $paths 0] slack]]"
    }
  }
}

# Count signal nets with two or more pins and no routed wire
set unrouted 0
set signal 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "signal_nets $signal"
puts $out "unrouted_nets $unrouted"
puts $out "instances [llength [get_cells *]]"
puts $out "flops [llength [all_registers -cells]]"
close $out
