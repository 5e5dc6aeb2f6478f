# Slow-corner timing of the synthesized netlist
puts "sta: reading the liberty files"
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}

puts "sta: linking $::env(SYN_NETLIST)"
read_verilog $::env(SYN_NETLIST)
link_design aa_top
read_sdc $::env(SYN_SDC)

# Leave out the reset trees, which fan out unbuffered to every protected copy until placement
# buffers them, so their paths are timed after placement only.
set reset_sources [get_cells -hierarchical *u_reset_sync*stage_reg*1*]
if {[llength $reset_sources] != 3} {
  puts "sta: error: expected 3 reset synchronizer outputs, found [llength $reset_sources]"
  exit 1
}
set_false_path -from $reset_sources

# Write the summary and the worst paths in a fixed line format
set out [open $::env(SYN_RESULT) w]
puts $out "worst_slack [format %.1f [expr {[sta::worst_slack_cmd max] * 1e12}]]"
puts $out "tns [format %.1f [expr {[sta::total_negative_slack_cmd max] * 1e12}]]"
puts $out "hold_slack [format %.1f [expr {[sta::worst_slack_cmd min] * 1e12}]]"
set ends [find_timing_paths -path_delay max -group_path_count $::env(SYN_PATHS) \
  -endpoint_path_count 1 -sort_by_slack]
foreach end $ends {
  puts $out "path [format %.1f [get_property $end slack]]\
    [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]"
}
close $out

# Keep full reports of the worst paths for reading
puts "sta: writing the full path reports"
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 -fields {fanout cap slew} \
  > $::env(SYN_PATH_REPORT)
puts "sta: done"
