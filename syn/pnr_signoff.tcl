set report [open [file join $::env(REPORTS_DIR) 6_signoff.rpt] w]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts $report [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}

# UNROUTED NETS
# A net with a single terminal has nothing to route, so it is left out of the count.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted nets $unrouted"

close $report

# CLOCK INSERTION PER CORNER
# Port delays are referred to one flop clock pin, so the spread of the tree shows how far a port
# path can sit from that reference.
foreach corner $::env(CORNERS) {
  report_clock_latency -scenes $corner > [file join $::env(REPORTS_DIR) 6_clock_latency_${corner}.rpt]
}

# WORST PATHS PER CORNER
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -corner $corner -path_delay $delay -format full_clock_expanded \
      > [file join $::env(REPORTS_DIR) 6_path_${corner}_$delay.rpt]
  }
}
