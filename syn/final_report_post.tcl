# Hook after the final report

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set channel [open $report_file w]
close $channel

# Worst setup and hold path at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $report_file a]
    puts $channel "corner $corner $check"
    close $channel
    report_checks -path_delay $delay -corner $corner -group_path_count 1 \
      -format full_clock -digits 3 >> $report_file
  }
}

# Signal nets with two pins or more but no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set channel [open $report_file a]
puts $channel "signal nets $signal_nets"
puts $channel "unrouted nets $unrouted"
close $channel
