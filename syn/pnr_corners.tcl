# per-corner slack and open nets, after the final extraction
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup %.1f hold %.1f" $corner \
    [worst_slack -corner $corner -max] [worst_slack -corner $corner -min]]
}

# a signal net with two or more pins and no wire is left unrouted
set nets 0
set open 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr open
  }
}
puts $report "nets $nets unrouted $open"
close $report

# worst paths of each corner, for tracing
set paths $::env(REPORTS_DIR)/6_corner_paths.rpt
file delete $paths
foreach corner $::env(CORNERS) {
  foreach delay {min max} {
    report_checks -corner $corner -path_delay $delay -group_path_count 5 -endpoint_path_count 1 \
      -format full_clock_expanded -fields {slew cap fanout} -digits 1 >> $paths
  }
}
