# Slow-corner timing of the synthesized netlist
puts "sta: reading the liberty files"
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}

puts "sta: reading $::env(SYN_ODB)"
read_db $::env(SYN_ODB)
read_sdc $::env(SYN_SDC)
set_dont_use $::env(SYN_DONT_USE)

# Find the two chain outputs of each of the three reset synchronizers, whose votes drive the trees
set reset_sources [get_cells -hierarchical *u_reset_sync*u_chain*stage_reg*1*]
if {[llength $reset_sources] != 6} {
  puts "sta: error: expected 6 reset synchronizer chain outputs, found [llength $reset_sources]"
  exit 1
}
set reset_nets [get_nets rst_tree*]
if {[llength $reset_nets] != 3} {
  puts "sta: error: expected 3 reset tree nets, found [llength $reset_nets]"
  exit 1
}

# Leave the reset trees unbuffered and untimed, because only placement can build them sensibly
# and their paths are timed after placement.
set_false_path -from $reset_sources
set_dont_touch $reset_nets

# Group the registers by unit so that every unit lists its own worst paths
set units {u_ctl u_wts u_rx u_cal u_seed u_clus u_feat u_l1 u_l23 u_exp u_out}
foreach unit $units {
  set unit_flops($unit) {}
}
foreach flop [all_registers -cells] {
  set name [get_full_name $flop]
  foreach unit $units {
    if {[string match "${unit}\[./\]*" $name]} {
      lappend unit_flops($unit) $flop
      break
    }
  }
}
foreach unit $units {
  if {[llength $unit_flops($unit)] == 0} {
    puts "sta: error: no registers found in $unit"
    exit 1
  }
  group_path -name $unit -to $unit_flops($unit)
}

# Time once without buffers for comparison
set unbuffered_slack [sta::worst_slack_cmd max]
puts "sta: unbuffered worst slack [format %.1f [expr {$unbuffered_slack * 1e12}]] ps"

# Buffer and size by gain as the placement step would, without wire load
# This OpenROAD takes -buffer_gain only as an alias of -pre_placement and ignores its value.
puts "sta: buffering high-fanout nets"
set start [clock seconds]
repair_design -pre_placement
puts "sta: buffering took [expr {[clock seconds] - $start}] s"

# Write the summary and the worst paths in a fixed line format
set out [open $::env(SYN_RESULT) w]
puts $out "unbuffered_slack [format %.1f [expr {$unbuffered_slack * 1e12}]]"
puts $out "worst_slack [format %.1f [expr {[sta::worst_slack_cmd max] * 1e12}]]"
puts $out "tns [format %.1f [expr {[sta::total_negative_slack_cmd max] * 1e12}]]"
puts $out "hold_slack [format %.1f [expr {[sta::worst_slack_cmd min] * 1e12}]]"
puts $out "setup_violations [sta::endpoint_violation_count max]"
puts $out "slew_violations [sta::max_slew_violation_count]"
puts $out "cap_violations [sta::max_capacitance_violation_count]"
puts $out "fanout_violations [sta::max_fanout_violation_count]"
set ends [find_timing_paths -path_delay max -group_path_count $::env(SYN_PATHS) \
  -endpoint_path_count 1 -sort_by_slack]
foreach end $ends {
  puts $out "path [format %.1f [get_property $end slack]]\
    [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]"
}

# Name the driver and the load count of every reset tree
foreach net $reset_nets {
  set pins [get_pins -of_objects $net]
  set drivers [get_pins -of_objects $net -filter "direction == output"]
  if {[llength $drivers] != 1} {
    puts "sta: error: reset tree [get_full_name $net] has [llength $drivers] drivers"
    exit 1
  }
  puts $out "reset_tree [get_full_name $net] [get_full_name [lindex $drivers 0]] [expr {[llength $pins] - 1}]"
}

# Keep full reports of the worst paths and of every pin over its limit for reading
puts "sta: writing the full path reports"
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {fanout cap slew} \
  > $::env(SYN_PATH_REPORT)
report_check_types -max_capacitance -max_fanout -violators -no_line_splits > $::env(SYN_LIMIT_REPORT)

# Buffer the reset trees as well and time their paths, to show what placement has to build.
# The figures above stay the ones without them.
puts "sta: buffering the reset trees"
unset_dont_touch $reset_nets
set start [clock seconds]
repair_design -pre_placement
puts "sta: buffering took [expr {[clock seconds] - $start}] s"
unset_path_exceptions -from $reset_sources

# Read each slack before the next search, which frees the path ends of the last one
set reset_slack {}
foreach delay {max min} {
  set reset_ends [find_timing_paths -from $reset_sources -path_delay $delay]
  if {[llength $reset_ends] == 0} {
    puts "sta: error: no timed path leaves the reset synchronizers"
    exit 1
  }
  lappend reset_slack [get_property [lindex $reset_ends 0] slack]
}
puts $out "reset_setup_slack [format %.1f [lindex $reset_slack 0]]"
puts $out "reset_hold_slack [format %.1f [lindex $reset_slack 1]]"
puts $out "reset_slew_violations [sta::max_slew_violation_count]"
puts $out "reset_cap_violations [sta::max_capacitance_violation_count]"
puts $out "reset_fanout_violations [sta::max_fanout_violation_count]"
close $out
report_checks -from $reset_sources -path_delay min_max -fields {fanout cap slew} \
  >> $::env(SYN_PATH_REPORT)
puts "sta: done"
