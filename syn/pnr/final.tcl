# Corner slacks, size and routing state of the finished unit
puts "pnr: writing corner slacks to $::env(PNR_RESULT)"
set out [open $::env(PNR_RESULT) w]
puts $out "size $::env(PNR_SIZE)"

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
  set tns 0.0
  foreach path [find_timing_paths -path_delay max -scenes $corner -slack_max 0.0 \
                  -group_path_count 1000000 -endpoint_path_count 1] {
    set tns [expr {$tns + [get_property $path slack]}]
  }
  puts $out "setup_tns $corner [format %.1f $tns]"
}

# Count signal nets with two or more pins and no routed wire
set unrouted 0
set signal 0
set block [ord::get_db_block]
foreach net [$block getNets] {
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

# Count standard cells and their area, leaving out fill and tap cells
set physical [find_physical_only_masters]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] >= 0} {
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] *
                  [ord::dbu_to_microns [$master getHeight]]}]
}
set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]

puts $out "signal_nets $signal"
puts $out "unrouted_nets $unrouted"
puts $out "cells $cells"
puts $out "area [format %.1f $area]"
puts $out "utilization [format %.1f [expr {100.0 * $area / $core_area}]]"
puts $out "flops [llength [all_registers -cells]]"
close $out
