# worst setup and hold slack of each corner and the count of signal nets
# without a wire, written next to the flow reports
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack -group_path_count 1]
    if {[llength $paths] == 0} {
      close $report
      error "corners: no $check path at $corner"
    }
    set worst [get_property [lindex $paths 0] slack]
    puts $report [format "%s %s %.1f" $corner $check $worst]
    puts [format "corner %s worst %s slack %.1f ps" $corner $check $worst]
  }
}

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
puts $report "unrouted nets $unrouted"
puts "unrouted nets $unrouted"
close $report
