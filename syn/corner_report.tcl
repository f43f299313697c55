# worst setup, hold, recovery and removal slack at each corner, on the extracted parasitics
set report $::env(REPORTS_DIR)/6_corners.rpt
file delete $report
foreach corner $::env(CORNERS) {
  foreach kind {max_delay min_delay recovery removal} {
    set channel [open $report a]
    puts $channel "== $corner $kind"
    close $channel
    report_check_types -$kind -corner $corner -digits 1 >> $report
  }
}

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} continue
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} { incr unrouted }
}
set channel [open $report a]
puts $channel "unrouted nets $unrouted"
close $channel
